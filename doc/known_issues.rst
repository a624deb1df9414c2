Known issues
============

This list holds every failing test, missed or unmeasured target, unbuilt feature and known
weakness of the block, one line and a reason each.
The test suite reads the failing tests named in the first table and expects them to fail, so that
a listed failure does not stop the suite, while any other failure does.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``unit-timing_chain_winding``
     - Through a winding tuned to 4 MHz with Q = 4, every noise-free stamp is one candidate (40 ticks) early and timing lock is not held at 12 dB. A reversal's envelope crosses zero about 31 ticks before the group delay, so the coarse estimate picks the wrong candidate. An area-balance correction met the noise-free case but scattered at 12 dB.
   * - ``unit-timing_chain_slip``
     - Over six passages of 4,000 bits at 12 dB, two locked stamps are one candidate (40 ticks) off. They come in short bursts, mostly in the first 50 bits after timing lock while the acquisition gains still act, where the crossing estimate is 20 to 27 ticks off.
   * - ``unit-timing_reset_offset``
     - With the carrier reference stepping by up to ±4,000 phase units every two samples at +5 kHz, stamps are off by up to 7.6 ticks. The bit-to-bit smoothing of the boundary phase assumes a smooth reference.

Targets
-------

The stated targets are measured at the top level by ``make targets``, which is not part of the
per-landing suite because it needs about 10⁹ simulated cycles. The figures are never changed.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Target
     - Figure
     - State
   * - Sync stamp, 25 ns RMS over 200 telegrams at 12 dB, ±5 kHz
     - 3.0 ns RMS
     - Met over all five parts (200 telegrams, ``make top-targets_stamp.0`` to ``.4``). The carrier's phase noise is off in this run, because the stimulus generator keeps bit boundaries on a fixed grid while the noisy carrier drifts, which the air interface does not allow. The measurement with phase noise waits for that fix to the generator.
   * - Noise-free sync stamp within one tick
     - 0.76 tick worst
     - Met on both parts (``make top-targets_stamp_exact.0`` and ``.1``, 0.76 and 0.64 tick worst).
   * - Implementation loss within 1.0 dB at Pb = 10⁻²
     - not measured
     - The bit errors of a noisy channel are visible at the ports only through the disagreeing-bit counts of its CRC-failed copies, and at 6.2 dB its copies never joined a vote. The specification needs a rule for this measurement.
   * - Carrier lock, timing lock and sync within 96 bits in 95% of 200 passages at 10 dB
     - 90% of 50 passages
     - Missed on the two parts run (``make top-targets_acquisition.0`` 96%, ``.1`` 84%). Counted per channel, 145 of 150 channels (96.7%) acquire. In the misses one channel's timing lock comes at 113 to 150 bits although its carrier locked at 38 bits and telegram 0 was still voted on all three channels. The chain testbench reaches 88.8 bits at the 95th percentile over 40 passages. The other six parts were not run.
   * - Passage centre within 0.5% of contact duration RMS
     - 0.99% and 1.18% RMS
     - Missed on the two parts run (``make top-targets_centre.0``, ``.1``, four passages each), with thresholds set for the test's field and noise. The centre lands late: the 2 µs envelope swings by 0.3 to 0.5 times the noise floor, so a channel opens only once the envelope is above the entry threshold and closes only once it is below the exit threshold, which lengthens the trailing side. A noise-free run gives 0.02%. The other 23 parts were not run.

Planted test bugs
-----------------

Two rows of the planted test bugs survive every test and are neither waived nor proved, so they stay open.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Row
     - State
   * - ``M14``
     - Not equivalent. In the 1PPS discipline the widened condition writes a pending integral one cycle later when ``pps_enable`` falls in the cycle in which an accepted pulse updates the integral, and a bounded search shows the difference on the increment after the next seed pulse. The specification does not yet say which behaviour is wanted there, so no directed test has been written.
   * - ``M18``
     - In the filter, the first-word flag set at reset travels with an idle slot and is read only for pair slots. A k-induction proof from reset passed, but the check that the same proof fails on a killed row of that file did not finish, so the proof is not counted.

Cover points
------------

Eight cover points of the test plan are not hit by any test (``make coverage``): an early ADC strobe, a stuck ADC bit, a carrier lock loss, a sync with two errors, an IRQ clear meeting a set, a passage with one complete profile, an outlier dropped from a vote, and both record sources in one cycle at the top level. The test plan names the test addition that closes each. The sequence-number wrap is excluded because it needs 65,536 records.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Self-test injector
     - Not built. ``dac_en_o`` and ``dac_unit_o`` are held low, and the voter sees no self-test as active, so every self-test telegram is flagged as outside a self-test.
   * - Safety monitor
     - Not built. ``safe_state_o`` is held low, every channel counts as healthy in the vote, and there is no telegram-path watchdog, no latched fault word and no cross-channel health comparison.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - Carrier recovery
     - The slip flag catches an 80° carrier step every time without noise, but only 7 of 20 times at 12 dB, because averaging the wrapped doubled-phase error dilutes the step. Shorter windows raise false slips at 6.2 dB.
   * - Carrier recovery
     - The loss run in the suite covers 10,000 bits per offset. The 50,000-bit run passes but takes about five minutes per offset in the team simulator and is run by hand.
   * - Carrier recovery
     - At 6.2 dB the loop locks within 96 bits in only 67% of passages. This is not a target.
   * - Symbol timing
     - The lock decision has little margin against noise alone (quality about 326 against a threshold of 256). Lock is now dropped only after twice ``lock_hold`` bad windows, so a loop that is really lost needs at least 64 bits to drop lock.
   * - Symbol timing
     - In a random top-level run at 12 dB one timing lock loss remains on one channel. It no longer costs a telegram, and its cause has not been found.
   * - Symbol timing
     - Through a tuned winding the stamps are exact on a noise-free input once the crossing offset is configured, but at 12 dB the crossing estimate scatters by about 22 ticks RMS, so timing lock comes late and stamps can land one candidate off.
   * - Framer
     - The repeat check needs one free cycle on the bank read port every 64 bits. If the voter never left one, the repeat match would be cleared instead of stalling. The voter always leaves gaps, so this path is not tested.
   * - Framer
     - There is no capture time-out. If bits stop in mid-telegram, the capture stays open until bits resume and then ends in a CRC failure.
   * - Front end
     - The sign bit is flagged as stuck when it never changed over a span of at least 1,024 codes, which can raise a false alarm for a healthy signal with an offset of a quarter of full scale or more.
   * - Passage
     - The centre is truncated to steps of 10 ticks, and the centre offset counts 640 nominal ticks per envelope sample, so a time base steered by up to 1,000 ppm scales it by that fraction.
   * - Host interface
     - A record cut by reset on the stream leaves a packet without TLAST, which the sink must discard.
   * - Formal
     - The record-path proofs are bounded (depths 16 and 24) and the vote proof is bounded at depth 40 with data narrowed to 8 bits. The drop on a full buffer is reached only in the shallower stream proof.
   * - Simulation
     - The team simulator runs the full top level at about 13,000 cycles per second, against 150,000 for Verilator, so the top-level tests and target runs use Verilator.
