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
     - Through a winding tuned to 4 MHz with Q = 4 the noise-free stamps are within 0.65 tick, but at 12 dB timing lock is not held (no lock at +5 kHz, 15.1 ns RMS with six stamps beyond 20 ticks and one lock loss at -5 kHz), and at 0 Hz with the reversal at sub-sample position 0 the carrier does not lock. A faster timing loop (step shift 2) held lock at both offsets but gave 55 and 68 ns RMS.
   * - ``unit-carrier_slip``
     - The slip flag catches 29.0% of the slips caused by carrier steps of 100° to 170° at 12 dB, against 95%. The other checks of the test pass (no flag on 75 steps of 20° to 60°, none in the locked runs). A step within about two samples of a bit boundary looks like a data reversal, and the squared signal is the same for a step of x and of x - 180° with a reversal, so the loop cannot see it. Not met after two attempts: a window and threshold sweep on the doubled-phase error, then the present within-bit detector.
   * - ``top-monitor_selftest``
     - With one copy per self-test and a short quiet time, channel 2 finds no sync in the second and third self-test, so the monitor latches its self-test fault. The first self-test passes on every channel and channel 0 decodes the same waveform. The carrier and timing loops are most likely still locked to the previous self-test when the next preamble starts, because only the framers restart at the end of a self-test.

Targets
-------

The stated targets are measured at the top level by ``make targets``, which is not part of the
per-landing suite because it needs about 10⁹ simulated cycles. ``make targets-total`` adds the
raw sums that every part prints and judges each total. The figures are never changed.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Target
     - Figure
     - State
   * - Sync stamp, 25 ns RMS over 200 telegrams at 12 dB, ±5 kHz
     - 2.56 ns RMS
     - Met over all five parts (``make top-targets_stamp.0`` to ``.4``: 3.08, 2.78, 2.18, 2.38 and 2.27 ns), with carrier phase noise on.
   * - Noise-free sync stamp within one tick
     - 0.50 tick worst
     - Met on both parts (``make top-targets_stamp_exact.0`` and ``.1``).
   * - The same two stamp targets through the tuned Q = 4 winding
     - no telegram at 12 dB, 200.5 ticks worst noise-free
     - Missed. At 12 dB timing lock is lost 58 to 75 times per channel per part, so no telegram is delivered (``make top-targets_stamp_winding.0`` to ``.4``). Noise-free, 19 of 20 sub-sample positions are within 0.5 tick, but position 15 is 200.5 ticks late on two channels (``make top-targets_stamp_winding_exact.1``), cause not found.
   * - Implementation loss within 1.0 dB at Pb = 10⁻²
     - not measurable
     - Missed. At 6.2 dB the channel under test loses timing lock 3 to 11 times per part and none of its 75 copies per channel joins a vote (``make top-targets_loss.0`` to ``.8``), so no bit error rate can be formed. The runs were made before the framer kept phases without a rival sync, which should let copies join once timing lock holds. The timing lock metric cannot hold lock at 6.2 dB: in the double-precision model (``make timing-lock-study``) locked windows have a median quality of 280 against 382 on noise alone, with 59% of locked windows above the 256 threshold. A new exit rule or metric is needed.
   * - Carrier lock, timing lock and sync within 96 bits in 95% of 200 passages at 10 dB
     - 89.5% of 200 passages
     - Missed on all eight parts (``make top-targets_acquisition.0`` to ``.7``: 22, 24, 23, 24, 20, 24, 22 and 20 of 25). Every miss is one channel whose timing lock comes at 110 to 142 bits. The chain testbench reaches 97 of 100 with a 95th percentile of 88.8 bits (``make unit-timing_chain_lock``). Non-coherent timing acquisition in parallel with the carrier loop was not tried.
   * - Passage centre within 0.5% of contact duration RMS
     - 0.150% RMS
     - Met over all 25 parts, 100 passages from 40 to 400 km/h (``make top-targets_centre.0`` to ``.24``: 0.047% to 0.263% per part), with thresholds set for the test's field and noise. The double-precision model predicts 0.173% (``make passage-model``).

Planted test bugs
-----------------

These rows of the planted test bugs survive every test and are neither waived nor proved, so they stay open.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Row
     - State
   * - ``M32``
     - In the safety monitor the fault changes the reset value of the watchdog's flag of the previous cycle's passage state. The flag is rewritten in the first cycle after reset before it is read, so the fault is believed equivalent, but no proof has been run.

Cover points
------------

Five cover points of the test plan were not hit by any test in the last full coverage run (``make coverage``): a stuck ADC bit, an IRQ clear meeting a set, a passage with one complete profile, an outlier dropped from a vote, and both record sources in one cycle at the top level. The test plan names the test addition that closes each. The sequence-number wrap is excluded because it needs 65,536 records.

``make coverage`` is not part of ``make ci``. It runs the whole suite a second time with coverage counters and took about 22 minutes on eight cores, which together with the suite, the planted test bugs and the proofs would take the per-landing run well past its half-hour aim. Its figures are therefore measured by hand (see the test plan).

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Ramp of the DAC offset
     - The 8-element offset of the self-test DAC switches on and off in one cycle, which can lift the first envelope sample of a self-test by up to about 4 dB. The specification therefore requires the steady injected envelope to stay at least 4 dB below the entry threshold (design review SR-7).
   * - Loop restart after a self-test
     - Only the framers restart when a self-test ends. The carrier and timing loops keep their state, which is the likely cause of the ``top-monitor_selftest`` failure above.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - Carrier recovery
     - The slip detector is disarmed below its SNR floor, so at 6.2 dB it flags nothing by design. A bit strobe two samples off gives about one false flag in 2,000 bits. The margin at 12 dB depends on the front end's noise filtering, and the first settings, which passed every model run, gave two false flags in about 120,000 bits at the top level.
   * - Carrier recovery
     - The loss run in the suite covers 10,000 bits per offset. The 50,000-bit run passes but is run by hand.
   * - Carrier recovery
     - At 6.2 dB the loop locks within 96 bits in only 67% of passages. This is not a target.
   * - Symbol timing
     - Timing lock can be declared on noise alone between passages: two good windows in a row occur about once in 2,300 noise windows.
   * - Symbol timing
     - In a random top-level run at 12 dB one timing lock loss remains on one channel, most likely at the field exit. It costs no telegram, and its cause is not proven.
   * - Symbol timing
     - If the carrier-phase estimate jumps by more than a quarter carrier period between two bits, the wrap count of the averaged boundary phase goes wrong and stamps can sit one candidate off until the next histogram. No test reaches this.
   * - Framer
     - A field exit from a sync below about 8 dB still ends in a CRC failure, because the fade rule compares with the level at the last sync.
   * - Framer
     - The repeat check needs one free cycle on the bank read port every 64 bits. If the voter never left one, the repeat match would be cleared instead of stalling. The voter always leaves gaps, so this path is not tested.
   * - Front end
     - The sign bit is flagged as stuck when it never changed over a span of at least 1,024 codes, which can raise a false alarm for a healthy signal with an offset of a quarter of full scale or more.
   * - Front end and monitor
     - The ADC range must hold the noise. At 12 dB the noise per sample has a sigma about equal to the carrier amplitude, so amplitudes above about 500 codes clip more than ``fe.clip_limit`` samples per window, and the monitor masks the channel. An input that reads one constant code for a whole window (a silent input with no noise at all) is flagged as frozen for the same reason.
   * - Passage
     - A passage that starts during a self-test keeps its rising flank only from the end of the self-test, so its centre can be up to about 1% late.
   * - Passage
     - The centre is truncated to steps of 10 ticks, and the centre offset counts 640 nominal ticks per envelope sample, so a time base steered by up to 1,000 ppm scales it by that fraction.
   * - Self-test injector
     - A single envelope sample above the entry threshold aborts a self-test, with no hold count. With no channel enabled the injector counts a self-test as failed while the monitor sees no failed channel.
   * - Self-test injector
     - The rules of design review SR-6 (a real telegram restarts the quiet time and aborts a running self-test) are built but have no top-level test. A request in the same cycle as an abort and a request during reset are stated but not tested at the pins, because the register bus cannot place them on an exact cycle.
   * - Safety monitor
     - A masked channel that stays enabled fails every self-test, so no self-test counts as passed and the overdue fault can fire although two good channels remain (design review SR-10).
   * - Safety monitor
     - The health levels leak on time, not per telegram, so a channel that loses three of four telegrams per passage at 400 km/h can leak back to zero between passages (design review SR-13). The passage spread limit is an absolute time, so a slow passage can exceed it on entry. Two disagreeing stamps blame both channels.
   * - Safety monitor
     - Once a frozen channel's fault is cleared, its ADC fault is not raised again until the frozen flag is newly set, and the channel never opens, so only the passage check catches it at the end of the next passage.
   * - Host interface
     - A record cut by reset on the stream leaves a packet without TLAST, which the sink must discard.
   * - Formal
     - The record-path proofs are bounded (depths 16 and 24) and the vote proof is bounded at depth 40 with data narrowed to 8 bits. The drop on a full buffer is reached only in the shallower stream proof.
   * - Simulation
     - The team simulator runs the full top level at about 13,000 cycles per second, against 150,000 for Verilator, so the top-level tests and target runs use Verilator.
