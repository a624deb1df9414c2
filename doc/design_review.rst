Design review
=============

Before any design work the plan was reviewed by reviewers who had no part in it and who had
only the requirements and the plan.
Each finding below comes with the case that fails, and the fix is now part of the design.
A second review of the plan added the findings SR-1 to SR-3.
The last column names the test or run that covers each finding.
Where that test does not yet pass, the known-issues list says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - On a noise-free input at zero offset, shifting the stimulus by 15 ns leaves the ADC samples of an abrupt reversal unchanged, and the loop derotates the phase change away, so a stamp taken from crossings does not move. Interpolation adds a filter-dependent bias of up to 2.3 ticks.
     - high
     - Bit boundaries lie on a positive-going zero crossing of the transponder's carrier. The stamp is refined by the recovered carrier phase modulo 40 ticks, and the crossing estimate picks the candidate. The testbench places reversals off the sample grid.
     - ``unit-timing_chain_clean``, ``top-flow_clean``, ``top-targets_stamp_exact``
   * - DR-2
     - A self-test starts just before a real transponder. Real telegrams would leave as self-test records, the centre would be milliseconds off, and every channel would fail its self-test. The last test telegram, voted after a time window closes, would leave as a transponder telegram.
     - high
     - Records are classified by content (the reserved self-test header range). The passage estimator runs during a self-test, the injected level stays below the entry threshold, and a self-test starts only after a quiet time and aborts uncounted on a real field.
     - ``unit-voter``, ``top-flow_selftest_header`` (classification). The injector is not built yet.
   * - DR-3
     - The field is entered mid-telegram and the data holds a near-copy of the sync word. The framer fires on it, fails the CRC, and finds the same pattern 1,024 bits later every time, so the true sync is never examined.
     - high
     - A frame phase stays unconfirmed until a CRC-valid telegram is found at it. A failure at an unconfirmed phase sends the framer back to hunt and ignores that phase for one telegram period. The sync word keeps a distance of 5 to itself at shifts 1 to 16.
     - ``unit-framer``, ``top-flow_false_sync``, ``top-flow_entry_mid``
   * - DR-4
     - Four bits of skew at -5 kHz is 2,563 ticks against a 2,560-tick join tolerance, so the late channel never joins and, at 12 dB, about half the telegrams at exactly four bits are rejected.
     - medium
     - The join tolerance is 4.5 bit periods (2,880 ticks) around the group's median stamp, in a six-bit window.
     - ``unit-voter``, ``top-flow_skew``
   * - DR-5
     - At 10 dB the one-bit mean of the doubled-phase cosine is 0.30 ± 0.17 when locked and 0.00 ± 0.28 when not, so a locked loop reports about 45 losses per telegram, and the slip flag fires falsely in a 6.2 dB run.
     - high
     - Lock and slip are averaged over a configured window of many bits (16 by default), with hold counts on entry and exit. Thresholds come from the double-precision model, and the loss run must show no false loss or slip.
     - ``unit-carrier_loss``, ``top-targets_loss``
   * - DR-6
     - With acquisition referred to the profile plateau and onset 10 dB below it, a sync within two errors is found in only 26% of passages within 96 bits.
     - high
     - The acquisition target holds 10 dB over the whole window from onset. The plateau reference stays for the passage targets, whose ramps the specification defines.
     - ``unit-timing_chain_lock``, ``top-targets_acquisition``
   * - DR-7
     - The targets total about 9.3e8 cycles, and 1PPS cases with a real second need 2.2e9 more, which exceeds the CI time.
     - high
     - The nominal second is a configuration field, so 1PPS cases run with a short second. The time base has its own testbench, and the target runs are split into parallel jobs.
     - ``unit-timebase``, ``top-flow_pps.missing``, ``top-flow_pps.jump``
   * - DR-8
     - The host stalls, the eight slots fill, every accepted telegram is dropped, and a watchdog fed by the voter stays quiet.
     - medium
     - The watchdog is fed by the record handshake at the egress, and overflow is a latched fault that the safe-state mask can select.
     - ``unit-record_path`` (overflow). The safety monitor is not built yet.
   * - DR-9
     - A channel that couples 3 dB weaker loses lock and fails a CRC at every trailing field edge while the fused passage is still open, so it is masked after a few passages.
     - medium
     - Lock-loss and CRC events count only while that channel's own passage is open. Each channel reports its own open state.
     - ``unit-passage`` (open state). The safety monitor is not built yet.
   * - DR-10
     - Halving a wrapped 32-bit doubled phase steps the reference by 180° about every 50 bits at full offset.
     - high
     - The NCO keeps one extra bit above its doubled phase and halves the 33-bit value.
     - ``unit-carrier_wrap``
   * - DR-11
     - Mixing at fs/8 moves the carrier's negative-frequency image to -8 MHz, and decimation by 4 folds it onto the signal.
     - high
     - The FIR rejects ±1.5 MHz around 8 MHz and 16 MHz by at least 60 dB.
     - ``unit-frontend_fir`` (measured rejection)
   * - SR-1
     - A channel fails to noise above its exit threshold without clipping. It never locks and finds no sync, so it raises no lock-loss, CRC or disagreement event and stays healthy, while its envelope blocks every self-test. An ADC frozen at mid-code has zero span, so no stuck bit is flagged. Two frozen channels leave only one channel entering, so the fused passage never opens and the watchdog never runs.
     - high
     - The front end flags an ADC word that never changes over a window (frozen). The specification adds these rules for the safety monitor: a channel that delivers no CRC-valid copy of an accepted telegram raises a health event, channels that disagree on a passage raise a fault, and an overdue self-test is a fault.
     - ``unit-frontend_fault``, ``top-flow_frozen`` (frozen word). The safety monitor and injector are not built yet.
   * - SR-2
     - A winding tuned to 4 MHz with Q = 4 has a group delay of 318 ns but no carrier phase shift. The carrier phase allows only candidates 125 ns apart, so the stamp lands on T + 375 ns, and subtracting 318 ns leaves 57 ns on every telegram.
     - high
     - A configured carrier phase delay per channel shifts the candidate grid before the candidate is chosen, and the group delay stays for the final subtraction. A configured crossing offset per channel moves the crossing estimate to the group delay, because through a tuned winding a reversal's envelope crosses zero before it.
     - ``unit-timing_chain_winding``, ``top-flow_tuned``, ``top-flow_tuned.offset``
   * - SR-3
     - Channel C is silent but enabled. A and B enter, and A leaves three envelope samples before B. A close on "fewer than two open" would end the passage with one complete profile, for which no centre was defined, and would drop passage-active while B still accumulates.
     - medium
     - The passage stays active until every channel that entered has left or has been reported stopped. Channels that never entered are ignored, and the centre is the median of three, the mean of two or the single complete profile.
     - ``unit-passage`` (silent channel), ``top-flow_passage_split``
