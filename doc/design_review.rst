Design review
=============

Before any design work the plan was reviewed by reviewers who had no part in it and who had
only the requirements and the plan.
Each finding below comes with the case that fails, and the fix is now part of the design.
A second review of the plan added the findings SR-1 to SR-3.
A third review, of the self-test injector, the safety monitor and the reworked channel path,
added SR-4 to SR-17. The rows from SR-18 on are faults found while the units were designed.
A review of the symbol timing's slaved strobe, by a reviewer who did not design it, added TR-1 to
TR-9 in a table of their own before the RTL changed. TR-10 to TR-14 came from a review of the
gate confirmation and from faults found while it was built. A review of the watch of a confirmed
candidate, before its RTL was written, added TR-15 to TR-19, and the rows from TR-20 on are faults
found while the watch, the hold of the locked mark and the stamp comparison were built.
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
     - ``unit-voter``, ``top-flow_selftest_header`` (classification), ``top-selftest_abort``, ``top-selftest_passage_wait``, ``top-selftest_clean``, ``unit-passage`` (self-test drop)
   * - DR-3
     - The field is entered mid-telegram and the data holds a near-copy of the sync word. The framer fires on it, fails the CRC, and finds the same pattern 1,024 bits later every time, so the true sync is never examined.
     - high
     - A frame phase stays unconfirmed until a CRC-valid telegram is found at it. A failure at an unconfirmed phase sends the framer back to hunt and ignores that phase for one telegram period, when the failed capture saw a rival sync. The sync word keeps a distance of 5 to itself at shifts 1 to 16.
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
     - ``unit-record_path`` (overflow), ``unit-monitor`` (watchdog), ``top-monitor_stall``
   * - DR-9
     - A channel that couples 3 dB weaker loses lock and fails a CRC at every trailing field edge while the fused passage is still open, so it is masked after a few passages.
     - medium
     - Lock-loss and CRC events count only while that channel's own passage is open. Each channel reports its own open state.
     - ``unit-passage`` (open state), ``unit-monitor`` (open-state qualification), ``top-monitor_edges``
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
     - ``unit-frontend_fault``, ``top-flow_frozen`` (frozen word), ``top-monitor_frozen.0`` and ``.1``, ``top-monitor_noise``, ``top-monitor_silent``, ``top-monitor_two_failed``, ``top-selftest_blocked.0`` and ``.1``, ``top-selftest_channel_fault.0`` and ``.1``, ``unit-monitor``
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
   * - SR-4
     - A transponder aborts a self-test after a test copy has reached the voter but before its vote is decided. The decision sees the self-test inactive, flags the test telegram as outside a self-test, and that fault, which is in the reset safe-state mask, latches the safe state.
     - high
     - The voter takes the self-test state in the cycle that opens a group and keeps it for the group's decision.
     - ``unit-voter`` (self-test state changing within a group)
   * - SR-5
     - At 400 km/h a passage lasts 9 ms, while the watchdog allowed 16.4 ms and stopped at the passage end, so a telegram path that delivers nothing was never detected above 220 km/h.
     - high
     - The watchdog keeps running after the passage until a telegram record has ended since the passage opened, and its reset time is 3,072 bit periods (6.1 ms).
     - ``unit-monitor``, ``top-monitor_stall``
   * - SR-6
     - A train stands where a live transponder's field lies below the exit threshold. The quiet condition holds, self-tests collide with the real telegrams, every channel fails twice and is masked, and the safe state follows.
     - high
     - A real telegram accepted by the voter restarts the quiet time, and during a self-test it aborts the self-test uncounted. The reset quiet time (3,072 envelope samples) is longer than two telegram periods, so a live transponder keeps self-tests from starting at all (SR-26).
     - ``top-selftest_quiet_restart``, ``top-selftest_real_abort``
   * - SR-7
     - The DAC's element offset of 8 switches on in one cycle, so the first envelope sample of a self-test reads up to about 4 dB high and an injection set between the thresholds aborts every self-test.
     - medium
     - The eight offset elements are switched on one at a time before the first bit and off the same way after the last, ``inj.ramp_step`` cycles per level. With a step of 80 no envelope sample at either end is higher than the steady envelope, through a band-pass and a low-pass coupler model and a steered DAC. Without it the first samples rose by up to 3.2 dB above the steady envelope. The ramp is on at reset (80 cycles a step), and the 4 dB margin still applies to a step of 0. A self-test now also needs ``inj.abort_hold`` samples in a row above entry (2 at reset) to abort.
     - ``unit-dsm`` (ramp and envelope figures), ``unit-dsm_injector`` (ramp timing against the conventional modulator, abort during the ramp), every ``top-selftest_*`` test at the reset ramp
   * - SR-8
     - An aborted interval self-test was dropped and the interval restarted, so one ordinary abort could raise the overdue fault.
     - medium
     - An abort leaves the request pending, so the self-test is retried after the quiet time, and the interval restarts only when a self-test completes.
     - ``top-selftest_abort`` (retry)
   * - SR-9
     - A train standing over a transponder blocks every self-test, so the overdue fault latches at a platform.
     - medium
     - The overdue timer stands still while a passage is active.
     - ``unit-monitor``
   * - SR-10
     - A masked channel that stays enabled fails every self-test, so no self-test passes and the overdue fault fires although two good channels remain.
     - low
     - The monitor judges a finished self-test over the channels that are enabled and healthy in the cycle of its end. It is passed when none of them failed and at least two passed, which restarts the overdue timer.
     - ``unit-monitor_selftest_masked``, ``unit-monitor`` (random streams against the cycle model)
   * - SR-11
     - The settle time of a self-test is fixed while the vote window can be set far longer, which repeats SR-4.
     - low
     - Removed by the fix of SR-4.
     - ``unit-voter``
   * - SR-12
     - A clear-all write to FAULT also emptied the counts behind bits that read 0.
     - low
     - A clear empties a count or self-test run only while its fault bit is set.
     - ``unit-monitor``
   * - SR-13
     - The leak runs on time, so a channel that loses three of four telegrams per passage at 400 km/h leaks back to zero between passages and is never masked.
     - low
     - The counts of a channel leak on its own good telegrams, one step per ``mon.leak_telegrams`` (1 at reset). The time leak applies only when that field is 0.
     - ``unit-monitor_leak_passages`` (the case above masks the channel in its second passage, and the time leak never does), ``unit-monitor``
   * - SR-14
     - At 6.2 dB almost every copy fails its CRC, so the framer skips every other sync and the loss run needs about twice the telegrams.
     - low
     - The loss measurement is split into parts that reach 50,000 joined bits per channel, and the framer keeps a phase that saw no rival sync (SR-23).
     - ``top-targets_loss``
   * - SR-15
     - A read right after a FAULT clear or a CTRL.SELFTEST write returns the state before it, against the access rule.
     - low
     - The specification states the exception and the idle cycle that avoids it.
     - Specification only
   * - SR-16
     - The injector's frequency word allowed offsets that the receiver cannot track, so such a self-test failed on every channel.
     - low
     - The word is clamped to 4 MHz ± 5 kHz.
     - ``top-selftest_offset.plus``, ``.minus`` (within the clamp)
   * - SR-17
     - One early ADC strobe pulses the fault flag of all three front ends, and with an ADC limit of 1 all three channels are masked.
     - medium
     - A dropped strobe latches a block fault of its own (FaultStrobe), and only window faults count against a channel.
     - ``unit-monitor``
   * - SR-18
     - At 12 dB the stamp candidate was chosen from one crossing estimate 20 to 27 ticks off, so locked stamps landed 40 ticks off in bursts after timing lock.
     - high
     - The candidate is chosen from the boundary phase averaged over up to 128 bits since the last histogram.
     - ``unit-timing_chain_slip``
   * - SR-19
     - A carrier reference that jitters as the loop does at 12 dB was carried into the stamp through a single-sample prediction, up to 7.6 ticks off.
     - medium
     - The smoothed carrier phase moves by the mean reference step over up to 32 bits.
     - ``unit-timing_reset``, ``unit-timing_reset_offset``
   * - SR-20
     - The centroid weighted the rising flank from the entry threshold and the falling flank down to the exit threshold, so the centre landed about 1.1% of the contact late at 12 dB.
     - high
     - The window opens at the first sample above the exit threshold on both flanks and is dropped during a self-test.
     - ``unit-passage``, ``passage-model``, ``top-targets_centre``
   * - SR-21
     - The slip flag, taken from the averaged doubled-phase error, cannot tell a 170° step from a -10° step and a reversal, and it flagged 80° steps that do not slip the reference.
     - high
     - The flag marks a sign change of the derotated output between neighbouring pair splits of one bit, turned by the loop's move over the two bits after it, measured against a likelihood-ratio reference, armed only in tracking, with timing lock and above an SNR floor.
     - ``unit-carrier_step``, ``unit-carrier_slip``, ``unit-carrier_quiet``, ``carrier-slip-target``, ``top-flow_phase_step``
   * - SR-22
     - When bits stop in mid-telegram the capture stayed open until the next passage and ended in a CRC failure, which the monitor would count.
     - medium
     - A capture ends without a completion on a bit gap of more than 2,560 cycles, on a fade, or on a restart, and is counted apart.
     - ``unit-framer``, ``top-flow_capture_timeout``
   * - SR-23
     - A weak channel at the true phase fails its CRC at an unconfirmed phase, so the framer ignored every other copy.
     - medium
     - A failed phase is ignored only when the failed capture saw a rival sync.
     - ``unit-framer``
   * - SR-24
     - After an aborted self-test the framers stayed confirmed on the test telegram's phase and coasted through two CRC failures, so a real transponder lost its first two telegrams.
     - medium
     - Every framer returns to hunt when a self-test ends or is aborted by a field, and the carrier and timing loops restart with it.
     - ``top-selftest_abort``, ``unit-framer``, ``top-monitor_selftest``, ``top-selftest_loop_restart``
   * - SR-25
     - Through the Q = 4 winding at 0 Hz every reversal meets the sample grid at the same place, and at 7 of 40 sub-sample positions the step across the zero crossing stayed below the crossing threshold. Timing never acquired, the free-running unit still output bits and stamps, and a stamp 200.5 ticks late reached the fused median.
     - high
     - The winding path is specified with ``step_shift`` 2, and no bit or stamp leaves the symbol timing before the first handover after reset or a restart.
     - ``unit-timing_chain_winding_exact``, ``top-targets_stamp_winding_exact``
   * - SR-26
     - A real telegram that aborts a self-test restarted the loops and framers, so the transponder's next telegram, whose sync follows at once, was lost on every channel, and with the reset quiet time of one telegram period the retry started and aborted again.
     - medium
     - An abort by a real telegram alone restarts neither the loops nor the framers (``ev_abort_telegram``), and the reset quiet time is 3,072 samples.
     - ``top-selftest_real_abort``
   * - SR-27
     - A clear of FaultAdc took while a window result of the channel stayed set, and that result gave no new event, so a channel that stayed frozen read healthy again until the passage check caught it at the end of the next passage. A clear of FaultStrobe with a dropped-strobe count saturated at 65,535 hid every later dropped strobe in the same way.
     - medium
     - A clear of FaultAdc while a window result of its channel is set (with ``adc_limit`` not 0), or of FaultStrobe while a count is saturated, meets a firing of the rule, so the bit stays set and the FAULT interrupt cause is set again.
     - ``unit-monitor``, ``top-monitor_clear_held``, ``top-monitor_two_failed``
   * - SR-28
     - An ``inj.abort_hold`` written above ``pass.entry_hold`` was applied as written, so a real field could open a passage before it aborted a running self-test.
     - low
     - The apply loads the smaller of the two holds into the active configuration. The shadow keeps the written value, and CFG_STATUS.MATCH compares the active configuration with the clamped image.
     - ``unit-apb_regs``, ``top-regs_clamp``

.. list-table:: Slaved strobe of the symbol timing
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TR-1
     - Slaving while timing lock was already up took the wrong candidate. At 10 dB in the model the stamps were 40 ticks off from bit 37 to bit 164, the first sync included.
     - high
     - The strobe is slaved once carrier lock and tracking hold, onto the candidate nearest its bit phase, and the reversals do not override that choice. The confirmation window moves the strobe on the mean crossing error, and the candidate is confirmed only when both gate sums of a move window lie eight running amplitudes below zero while the reversal estimate lies within two samples. The stamp average holds while the strobe is slaved, and a bit is marked locked only after the confirmation.
     - ``unit-timing_chain_lock``, ``unit-timing_chain_slip``, ``unit-timing_chain_winding``
   * - TR-2
     - A return of timing to acquisition while carrier lock held re-slaved the strobe at once, with an empty boundary average. Through the Q = 4 winding at -5 kHz one channel was re-slaved four times and bits 88 to 201 were 40 ticks off.
     - high
     - Every return to acquisition releases the strobe. It is slaved again only after the next handover, with timing lock, tracking and carrier lock, and its candidate is confirmed again.
     - ``unit-timing`` (restarts in mid-traffic)
   * - TR-3
     - The move window was held across a drop of carrier lock, so an old gate sum moved a correct candidate after the strobe was slaved again.
     - medium
     - Both windows and any pending move are cleared at every slaving, every move onto a new grid and every confirmation.
     - ``unit-timing`` (carrier lock dropped from bit 200 to 250)
   * - TR-4
     - A cycle slip of the carrier loop from noise, or a tracked 180° phase ramp, adds half a carrier cycle to the summed reference phase. That is one sample of strobe, while the true boundary has not moved.
     - medium
     - A departure of the reference from its mean rate by a quarter sample within two bits withdraws the confirmation at once, and the gate confirms the candidate again. A slower walk is caught by the watch of the confirmed candidate (TR-20).
     - ``unit-timing_reset``, ``unit-timing_reset_offset`` (slaved reference walk, every locked stamp checked)
   * - TR-5
     - A move of one sample or more at slaving dropped the running bit, which is a bit slip in the framer while lock is up.
     - medium
     - The move at slaving is less than half a sample, and a later move is applied in mid-bit, so the bit in progress lasts 17 or 15 samples and no bit is dropped or repeated.
     - ``unit-timing_chain_slip``, ``unit-timing_chain_hold``, ``unit-timing`` (carrier lock dropped from bit 200 to 250)
   * - TR-6
     - The move margin was a fixed number of amplitudes while the window length varies, and the new fields had no register.
     - medium
     - The margin is counted per reversal in the window, and the window lengths and the margin are taken when a window opens. Register ST_MOVE (0x178) holds the three fields.
     - ``make timing-strobe-study``, ``unit-apb_regs``, ``top-regs_shadow``
   * - TR-7
     - A change of ``analog_delay``, ``phase_delay`` or ``crossing_offset`` while slaved left the strobe between candidates.
     - medium
     - At the next sample the strobe moves onto the nearest candidate of the new grid, any pending move is cleared, and the candidate is confirmed again.
     - ``unit-timing`` (crossing offset changed from 31 to 0 at bit 200 while slaved)
   * - TR-8
     - A pre-lock stamp one candidate off moved a mean of two by 62.5 ns, and nothing showed it.
     - medium
     - The framer passes the lock flag on with the sync stamp (``stamp_locked``), and ``bit_o.locked`` is defined. The voter fuses only the locked agreeing stamps when there is one, the header's ``prelock`` mask (W0 bits 16:14) shows the pre-lock members, and W3 to W5 keep every joined stamp.
     - ``unit-framer``, ``unit-voter``, ``unit-record_path``, ``make tlm-check``
   * - TR-9
     - The model and the specification differed on the stamp average at release, and the initial value of the slaved rate was not stated.
     - low
     - The crossing loop takes the mean reference step as its bit rate at all times, so nothing is loaded at slaving or release, and the stamp average restarts at release.
     - ``unit-timing`` (carrier lock dropped from bit 200 to 250)
   * - TR-10
     - The departure check misses a walk of the reference by half a turn over seven bits or more. In the model at 12 dB and ±5 kHz a walk over 16 bits left about 125 locked stamps a candidate off per walk and channel, and a walk that ends late in a move window leaves that window confirming.
     - high
     - No departure rule was found that catches the walks without false withdrawals, and none catches the 135° ramps, where the boundaries move about 12 units within one bit before the reference departs at all. The watch of the confirmed candidate (TR-20) withdraws the confirmation within a stated bound after any displacement, and the framer's hold of the sync stamp's mark (TR-18) keeps the stamps within that bound out of a trusted fused stamp.
     - ``make timing-strobe-study``, ``unit-timing_chain_ramp``, ``top-stamp_truth_ramp.plus``, ``.minus``
   * - TR-11
     - A move window with no counted reversal moved the strobe one sample earlier, because its margin is 0 and a gate sum of 0 meets it. All-zero data sends no reversal, and at 12 dB the strobe stepped every 128 bits and bits slipped.
     - high
     - A window moves or confirms only when its counted reversals reach a quarter of its bits. A window with fewer withdraws the confirmation.
     - ``unit-timing`` (2,400 zero bits, no dropped or repeated bit)
   * - TR-12
     - The crossing loop no longer has a frequency integrator, so ``ki_acq_shift`` and ``ki_trk_shift`` do nothing, while the specification still described them.
     - low
     - The specification states that the fields are unused and kept in the register map with their reset values.
     - Review of the specification against the model
   * - TR-13
     - The crossing loop's integrator random-walked at 6.2 dB before carrier lock. At -5 kHz, with carrier lock at bit 997, 579 boundaries lay beyond one sample and the bit error rate was 1.85·10⁻².
     - high
     - The crossing loop keeps its proportional path only and advances at the mean reference step of the carrier loop.
     - ``unit-timing_chain_hold``
   * - TR-14
     - The mean crossing confirmed a slaved candidate one or more samples off at 6.2 dB, because noise crossings dilute the mean and an offset of several samples is not seen at all. 525 locked stamps were a candidate off in the strobe study.
     - high
     - Confirmation by the gate sums guarded by the reversal estimate, and withdrawal by the gate, a move or a departure of the reference.
     - ``make timing-strobe-study``, ``unit-timing_chain_hold``, ``unit-timing_chain_winding``, ``top-stamp_truth_weak``
   * - TR-15
     - The watch's block of 16 counted reversals has four times the spread of a move window, so with a margin of 0 it withdrew a correct confirmation in 3.8% of blocks at 6.2 dB (about once per 1,000 bits and channel) and in 7.5% through the Q = 4 winding at 12 dB. Locked stamps fell by 10% and by a quarter.
     - high
     - ``watch_log2`` is reset to 5, and the specification states the false-clear rate with the bound.
     - ``make timing-strobe-study`` (6.2 dB and winding runs with the watch)
   * - TR-16
     - ``watch_margin`` was unsigned and lowered the threshold below zero, so no setting could make the watch less sensitive.
     - medium
     - The threshold is ``+watch_margin · A_w / 64``, a margin above zero.
     - ``unit-apb_regs``, ``make timing-strobe-study``
   * - TR-17
     - No bound was stated. After a one-sample displacement the mark stayed up for as many as 82 bits (80 locked stamps off) at 6.2 dB and about 31 stamps per walk or ramp at 12 dB, and in a run of zeros a displacement is never seen.
     - high
     - The bound is stated in counted reversals, with the stamps off per event that the model measured, and the specification says that no bound in bits holds over data without reversals.
     - ``make timing-strobe-study`` (displacement, walk and ramp runs), ``unit-timing_chain_ramp``
   * - TR-18
     - A transponder phase ramp displaces all three strobes together, so three locked stamps 40 ticks off agree and the fused stamp is trusted. A false clear of two channels could also leave a displaced third channel as the only locked member.
     - high
     - The framer reports ``stamp_held`` only when the mark holds from the sync word's first bit to the 4·2^``watch_log2``-th reversal after it, and the voter fuses and trusts only held locked stamps. A record with none says that its fused stamp is not trusted. A held displaced stamp needs the watch to miss beyond its bound, so the check of a single locked member against pre-lock stamps that the review also proposed was not taken, because pre-lock stamps may lie a candidate off.
     - ``top-stamp_truth_ramp.plus``, ``.minus``, ``unit-framer``, ``unit-voter``, ``make timing-strobe-study`` (hold runs)
   * - TR-19
     - At a late displacement the watch withdraws at a reversal at which the move window still meets the confirmation rule, and the order of the two was not given, so the displaced strobe could be confirmed again at once. The order against a gate withdrawal and a move at the same strobe was also open.
     - medium
     - A withdrawal ends the move window at its reversal and no confirmation follows in that window. A move decided at the same strobe is applied, and a confirmation window that moves the strobe withdraws the confirmation.
     - ``unit-timing`` (displacement late in a move window)
   * - TR-20
     - The watch as first specified (blocks of 16 counted reversals judged against zero) withdrew a correct confirmation about 120 times per 10^5 locked bits at 6.2 dB, and its margin could only make it more sensitive.
     - high
     - Two sums of the gate terms with a floor at zero, which withdraw at 2^``watch_log2``/4 running means (8 at reset), with ``watch_margin`` subtracted per reversal. In the model this gave 3.6 false withdrawals per 10^5 locked bits at 6.2 dB, 2.2 through the winding, none at 10 and 12 dB, and a bound of 128 reversals (256 bits of random data) after the first stamp off.
     - ``make timing-strobe-study``, ``unit-timing`` (walk, walk in zeros, restart and delay change during a walk)
   * - TR-21
     - The strobe's early gate sum missed the ideal clock by 1.7 ps, from the level's sign through a 41-bit add.
     - low
     - Both signs of each gate sum are registered a cycle ahead, and the sign only selects.
     - ``make synth-unit UNIT=timing``, assertion ``a_gate_sums_ahead``
   * - TR-22
     - A gate confirmation decided just before carrier lock fell set the confirmation after the release, so a released strobe was marked confirmed and one bit was marked locked with carrier lock low.
     - high
     - A candidate is confirmed only while the strobe is slaved.
     - ``unit-timing_reset_release``, assertion ``a_confirmed_slaved``
   * - TR-23
     - The first reference step after reset was taken against the phase of the last sample seen before the reset, so a half turn there started the mean reference step at 1/16 unit per sample and moved the crossing loop's bit phase after reset.
     - medium
     - The first sample after reset has a reference step of zero, as the specification now states.
     - ``unit-timing_preslave_reset``
   * - TR-24
     - A telegram that puts a channel's stamp apart was also a good telegram of that channel, so its stamp event and a leak step met in one update cycle and FaultStamp could never latch at the reset values.
     - high
     - A result with ``stamp_apart[c]`` set is not a good telegram of channel c.
     - ``unit-monitor_stamp``, ``make tlm-check``, ``top-stamp_compare*``
   * - TR-25
     - The passage fusion ordered and averaged channel times as unsigned values, so an entry soon after reset, whose compensated stamps lie on both sides of time zero, gave a fused entry time half a turn of the time base away.
     - medium
     - Passage times are ordered and averaged across the wrap, as the voter's centre does.
     - ``top-flow_faults.6`` to ``.11``
   * - TR-26
     - The framer's hold as first specified spanned 3·2^``watch_log2`` reversals (96 at reset), which covered the worst measured clear through the Q = 4 winding (91 reversals) but not the stated bound of 128.
     - medium
     - The hold spans 4·2^``watch_log2`` reversals, 128 at reset.
     - ``unit-framer``, ``make tlm-check``

Repeat combining
----------------

Repeat combining changed the architecture after version 1.0, so its plan was reviewed in the same
way before its RTL was written, by a reviewer who had no part in it and had the requirements and
the whole plan. DR-14 to DR-18 are its findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-14
     - At 6.2 dB and depth 4 the first telegram at an unconfirmed phase fails its single CRC, as over 97% do. The framer hunts again, ignores the phase for a period and restarts the accumulation, and the same happens at every later sync, so no combined copy ever forms and reception stays near 16% against 95%. A confirmed phase also drops to hunt after two single failures.
     - high
     - A valid combined copy confirms a phase. An unconfirmed phase whose next sync is found is held for up to depth failed repeats, a repeat counts as a failure only when neither copy is valid, and a capture that finds the same phase again restarts nothing. The false-sync escape of DR-3 takes at most depth + 1 telegram periods.
     - ``top-combine_weak.plus``, ``.minus``, ``top-combine_false_sync``, ``top-flow_random.8``, ``unit-framer_combining``, ``unit-comb_chain_noise``, ``unit-comb_chain_phase``
   * - DR-15
     - At 12 dB and depth 4 the field ends, the framer coasts a period on noise, and the accumulator still holds one to three copies, so every channel delivers a valid old copy and a record leaves stamped 2 ms after the field ended. The same happens after a self-test (a self-test telegram outside a self-test and a latched fault) and with a channel that turns to noise (a record vouched by one receiving channel).
     - high
     - A combined copy is delivered only for a repeat whose own sync word was found, with carrier lock, timing lock and the channel's open passage held through it, no restart cause in it, and its own decoded bits within the content distance of the combined ones. The weight is zero while the channel's own passage is closed (its envelope held below the exit threshold). A rule on single envelope samples was tried in the double-precision model and voided nearly every repeat at 6.2 dB, so it was not used.
     - ``top-combine_exit``, ``.weak``, ``top-combine_coast``, ``top-combine_selftest``, ``top-combine_lone``, ``unit-comb_chain_coast``, ``unit-comb_chain_drops``, ``unit-combiner_causes``, assertion ``a_combined_has_sync``
   * - DR-16
     - A switchable transponder changes its telegram from A to B at 6.2 dB and depth 4. Accumulators holding 2A + B or 3A + B give a valid A with the stamp of a B repeat on every channel. Where one channel is at 12 dB, its valid single B disagrees with the accepted A, which is the monitor's most serious fault. The first plan compared coherent signs, which a single changed bit inverts from there on.
     - high
     - The content rule counts decoded bits, and the repeat that trips it delivers no combined copy. A valid single copy that differs from the combined bits also restarts the accumulation. In the voter a valid single copy outranks combined copies, a group in conflict is decided on single copies, and a combined copy is never a content fault. A combined copy vouches for content sent within its repeats, and the record carries each member's depth.
     - ``top-combine_switch.many``, ``.one``, ``.many_strong``, ``.one_strong``, ``unit-voter``, ``unit-monitor``, ``unit-combiner_content``, ``unit-comb_chain_content``
   * - DR-17
     - At depth 8 a 180° slip at position j of the first repeat after a restart is written into the accumulation. Every later repeat is realigned to the stored step, so the combined bit at j is wrong in every copy for up to seven repeats (14 ms).
     - medium
     - When two repeats in a row step against the accumulation at the same change point, the accumulation, not the new repeat, is corrected from that position on. A slip costs at most the 16 bits of the step window of its repeat's contribution, and from the third repeat after a stored slip no combined bit is left wrong.
     - ``top-combine_step.weak``, ``.strong``, ``unit-combiner_slip``, ``unit-comb_chain_carrier``
   * - DR-18
     - Rerunning every release target at depth 4 and the two new targets adds about 1.9·10⁹ cycles. The loss target over 100,000 bits holds about 14 error pairs at its limit, so a design 0.2 dB inside it fails its fixed seed one time in eight.
     - medium
     - At depth 4 only the runs that combining touches are repeated, the single-copy rate comes from the same reception runs, the loss target is pooled over three channels (300,000 bits), and the double-precision model must show it 0.3 dB inside the limit.
     - ``make combine-model`` (the model's margin). The combining targets themselves are measured by the release runs, which the known-issues list says have not run yet.
