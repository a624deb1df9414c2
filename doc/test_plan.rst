Test plan
=========

The receiver is verified at two levels. Each unit has its own testbench, driven by a C++ harness
and checked against a model written from the interface specification. The top-level testbench
(``dv/top/harness``) drives ``qf_top`` at its pins with ADC samples from the stimulus generator,
1PPS and odometer pulses, APB transfers and a stream sink with random TREADY, and checks every
record against the transaction-level model. Every APB transfer it makes after reset must complete
in its first access cycle. On top of both, formal proofs cover the record path,
the vote and the bank protocol at small sizes, and the coverage flow measures line, branch and cover-point
coverage over every unit and top-level test.

Every test runs from a random initial state on a fixed seed, with assertions on, and ends with the
line ``N passed, N failed``. A test exits non-zero on any failed check or assertion.

Running the plan
----------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Command
     - What it runs
   * - ``make test``
     - Every top-level and unit test once, ``JOBS`` at a time, with the longest top-level tests
       first. The top-level tests of ``COV_TOP_TESTS`` (``dv/coverage/coverage.mk``) run on a
       Verilator build with line, branch and cover-point counters, and the others on the same build
       without counters, which runs them about 1.6 times as fast. Each unit test runs on its harness
       built by Verilator with the same counters, so that one run gives both its verdict and its
       coverage. The suite is judged from the closing line of each log against the failing tests of
       the known-issues list, and the ten longest tests and ``build/logs/times.txt`` give the time
       of each
   * - ``make coverage-report``
     - Merges the counters that ``make test`` left, one file for each unit test and each top-level
       test of ``COV_TOP_TESTS``, and reports lines and branches per RTL file and the hits of every
       cover point
   * - ``make coverage``
     - ``make test``, then ``make coverage-report``
   * - ``make mutants``
     - Every row of the planted test bug table, ``JOBS`` rows side by side (see Planted test bugs
       below)
   * - ``make mutants-ci``
     - The rows of the units named in ``MUTANT_UNITS``, or every row when it is empty, as in
       ``make ci``
   * - ``make formal``
     - Every task of every proof in ``formal/``, ``JOBS`` tasks side by side (see Proofs below)
   * - ``make targets``
     - The release runs, then the target measurements, split into parallel parts (see Targets
       below)
   * - ``make release-tests``
     - The release runs alone: the longer parts of the stamp comparison and chain ramp scenes, and
       the chain cases with ``step_shift`` 2, which run before a release and not on every landing
   * - ``make gate``
     - Synthesis of ``qf_top``, then the netlist from X through reset and three short top-level
       tests on the netlist (a release step, not part of ``make ci``, see Gate-level checks)

Each step ends with the line ``N passed, N failed`` and fails on any failed count.
``make coverage-report`` also fails when a run left no counters, when lines or branches are below
90 %, or when a cover point is missed without an exclusion.

A single test runs as ``make unit-<name>`` or ``make top-<name>`` on a build without counters. A
unit test then runs on the simulator's harness and a top-level test on the Verilator build. Add
``UNIT_COVERAGE=1`` or ``TOP_COVERAGE=1`` to run it on the counted build of ``make test``. Give
each run its own build folder with ``BUILD=build/<folder>``. ``SIM=verilator`` must pass the unit
tests as well.

Planted test bugs
~~~~~~~~~~~~~~~~~

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs, each a one-line change of the RTL.
A row with an equivalence proof in ``dv/mutants/equivalence`` is settled by that proof and runs no
test. Every other row is planted in its own copy of the committed tree, and the tests of the row
are tried in the table's order, the cheapest first, until one fails. Each test is built in the
copy when it is reached, so a row that is killed early builds nothing else. Every test of a row
runs with ``QF_STOP_ON_FAIL=1``, so that it ends at its first failed check, which is enough for a
kill. You can set the variable on any test run.

A row passes when a test fails on the copy, a stop by the testbench's cycle watchdog included, or
when its proof passes. A build error, a planted line that is no longer found, a failed proof, and
a build, test or proof that runs past the wall-clock limit of 900 s fail the row. A test named
among the failing tests of the known-issues list is skipped, because it cannot show a kill. A row
that survives passes only when ``dv/mutants/waivers.tsv`` waives it (two waivers at most). A
survivor that the known-issues list names is counted as open and does not fail the step. Any other
survivor fails it.

A passing proof removes its work folder in the temporary folder. A failed or unfinished proof
keeps it, and the step prints its path under the row.

Proofs
~~~~~~

``make formal`` runs each task in its own folder under ``build/formal`` and writes the prover's
output to ``build/formal/<proof>_<task>.log``. A task passes when the prover ends with PASS. The
``fault`` task of ``bank_hold`` plants a fault and passes when the proof ends FAIL or UNKNOWN with
a trace. A task that cannot start, crashes, leaves no status or runs past ``FORMAL_TIMEOUT``
(600 s) fails, and its solvers are stopped with it.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - What it checks
   * - ``unit-frontend``
     - Random ADC words, gains (saturating ones included), every DC shift, random strobe gaps,
       early strobes and a reset in mid-traffic, then tones up to full scale. Every I/Q output is
       compared with the bit-true model in value and cycle (``LatFrontEnd``)
   * - ``unit-frontend_fault``
     - Early strobes at gaps 1 to 9, each ADC bit stuck at 0 and at 1, clipping at, below and
       above the limit, frozen words, and a small signal that must not be flagged
   * - ``unit-frontend_fir``
     - Passband ripple and image rejection measured on the RTL outputs with tones
   * - ``unit-carrier_lock``
     - Acquisition at 10 dB and at ±5 kHz from noise, lock within 96 bits in 95 % of passages,
       lock time against the loop model
   * - ``unit-carrier_step``
     - Noise-free carrier steps near mid-bit while tracking: steps of 20°, 60° and 80° keep the
       reference and raise no flag, steps of 120° and 170° slip it and are flagged every time, also
       at samples 5 and 12 of the bit
   * - ``unit-carrier_slip``
     - At 12 dB and ±5 kHz, no flag on steps of 20° to 45°, steps of 50° to 60° flagged no more
       often than the likelihood-ratio reference, slips from steps of 100° to 170° at random places
       detected within 8 points of the reference over at least 400 slips, and 85 % of the slips of
       150° to 170° at samples 4 to 12 flagged. ``make carrier-slip-target`` runs the same over about
       5,000 slips with the stated 5 points and 90 %, outside the per-landing suite
   * - ``unit-carrier_quiet``
     - 100,000 locked bits each at 12 dB and 6.2 dB with no slip flag, and runs with the strobe one
       sample off and at 10 dB that flag exactly as the hardware model
   * - ``unit-carrier_loss``
     - Locked run at 6.2 dB and ±5 kHz without a lock loss, slip flag or drop out of tracking
   * - ``unit-carrier_wrap``
     - Reference phase across NCO wraps at ±5 kHz
   * - ``unit-carrier_reset``
     - Resets in mid-traffic at every pipeline depth, status in reset, lock after it
   * - ``unit-carrier_reset_first``
     - A reset of an idle block and twelve resets in mid-traffic, cut 1 to 39 cycles after a sample
       and 1 to 3 cycles long, each with a sample in the first cycle after reset. From that sample
       to the 1,024th, every output phase, derotated value, frequency, lock metric, flag and counter
       against the model, the first loop update included
   * - ``unit-carrier_restart``
     - Restarts while tracking at ±5 kHz, between samples, with a sample in flight, held for 961
       cycles and just before a sample. State cleared with no loss or slip counted, NCO phase
       kept, first update with acquisition gains, new lock window, lock on the opposite offset
       against the model, and no slip flag across a restart
   * - ``unit-timing``
     - Symbol timing alone behind a carrier stand-in, noise-free stamps within one tick, the
       tuned path, acquisition at 10 dB, stamp error at 12 dB, restarts in mid-traffic and the
       lock drop within 512 bits after a fade. With the strobe slaved, the crossing offset is
       changed from 31 to 0 at bit 200, and carrier lock is dropped from bit 200 to 250 and
       regained, with no bit dropped or repeated. The crossing-offset case runs 500 bits. A run of
       2,400 zero bits, which send no reversal, must drop or repeat no bit. The watch of a
       confirmed candidate is checked against the timing model with a slow walk of the reference,
       a walk inside a run of zeros, and a restart and a delay change while its sums rise
   * - ``unit-timing_preslave``, ``unit-timing_preslave_reset``
     - Symbol timing with carrier lock held low, so that only the crossing loop steers the bit
       phase. The stimulus has a constant reference phase, reversals on exact sixteenths of a
       sample, a bit-rate offset, jitter up to 30 units, phase steps of up to 26 units, bounces and
       mid-bit sign changes. The loop runs with a gain of one up to bit 48, which leaves one bit
       phase whatever the handover gave, and then with kp 2, 4 and 0. From bit 48 every strobe,
       soft value and quality window must equal an integer loop written from the specification.
       ``_reset`` presents a sample half a turn away before the reset, and nothing may change
   * - ``unit-timing_chain_clean``, ``_noise``, ``_lock``, ``_winding``, ``_winding_exact``,
       ``_slip``, ``_hold``
     - Front end, carrier recovery, symbol timing and compensation in a chain from ADC stimulus,
       with every stamp compared with the true antenna-plane boundary. A stamp is scored as locked
       when its bit carries the locked flag (``bit_o.locked``). ``_lock`` runs 160 passages
       at 10 dB and requires the share in time, cubed for three channels, to be at least 95 %.
       ``_slip`` requires no candidate error over at least 20,000 locked stamps at 12 dB and
       ±5 kHz. ``_winding_exact`` sweeps 40 positions one tick apart at 0 Hz and 5 at ±5 kHz
       through the low-pass and Q = 4 winding and scores every stamp from the first sync bit,
       locked or not. ``_hold`` runs 8,000 bits at 6.2 dB and ±5 kHz, then noise, with no lock loss
       under signal, bit error rate at most 10⁻² over the bits decided under timing lock, lock
       dropped within 512 bits of the field end, and no locked stamp a candidate or more off (a
       50,000-bit run is made by hand with ``+bits=50000``). ``_noise``, ``_slip`` and
       ``_winding`` also require no locked stamp a candidate off. The noise-free passages of
       ``_clean`` and ``_winding_exact`` are 320 bits long, because the first locked stamp comes
       only after the gate confirms the candidate, and ``_winding`` runs 1,000 bits
   * - ``unit-timing_chain_ramp.plus0``, ``.plus1``, ``.minus0``, ``.minus1``,
       ``unit-timing_chain_ramp_weak.plus0`` to ``.plus3``, ``.minus0`` to ``.minus3``, ``.fast``
     - Carrier-only ramps of 180° against the held bit timing through the chain, at 12 dB (52 per
       offset, over 16 to 48 bits) and 6.2 dB (56 per offset, over 48 to 128 bits), both
       directions, each after the locked mark has returned. No locked stamp may lie a candidate off
       more than the watch bound of the specification (128 reversals or 256 bits) after the first
       stamp off, or with no ramp under way. The mark must return on its candidate after each
       ramp, and no bit may be lost or repeated while locked and slaved. ``.fast`` takes faster
       ramps at 6.2 dB, which drop carrier lock under a confirmed strobe. The delay of the clear,
       the clears made by the watch and the false clears are reported and not judged. The parts
       ``.plus1``, ``.minus1`` and the weak ``.plus1`` to ``.plus3`` and ``.minus1`` to ``.minus3``
       run in ``make release-tests``
   * - ``unit-timing_chain_noise_step2``, ``_slip_step2``, ``_lock_step2``, ``_hold_step2``
     - The noise, slip, lock and hold cases of the chain on the low-pass path with ``step_shift`` 2,
       as a block whose other channels have a winding runs it, with the checks and limits of their
       twins (in ``make release-tests``)
   * - ``unit-timing_reset``, ``unit-timing_reset_offset``
     - Resets in mid-traffic, and stamps under a carrier reference that jitters as the carrier
       loop records it at 12 dB (``dv/tests/cases/timing_reference_jitter.txt``, written by
       ``make timing-jitter-record``), at 1.8 times that, in steps of ±4,000 phase units, and
       through a 180° reference walk. The walk and a jitter of ±2,500 units are repeated with the
       strobe slaved, the walk over four and over 16 bits, and every locked stamp a candidate off
       must lie within the watch bound after the first stamp off. A restart comes while a quality
       window is still being divided. The jitter
       and walk cases require no dropped or repeated bit. The 180° walk with the strobe free runs
       as ``unit-timing_reset_slip`` and ``unit-timing_reset_slip_offset``, whose stamps must lie
       within one tick before the walk and within the settling bound of the specification after it
   * - ``unit-timing_reset_release``
     - Carrier lock dropped under a confirmed strobe at eight points of a bit, and 48 times under a
       strobe displaced by a half-turn walk over 16 bits. No bit may be marked locked while the
       strobe is released, the mark returns no sooner than a confirmation after the regain, the
       stamps stay within the settling bound, and no bit is lost or repeated
   * - ``unit-framer``
     - Every completion, stored word and status field against the bit-true framer model, with
       sync errors, false syncs, missing syncs, CRC failures, long bank holds and resets, bit
       gaps, fades, restarts and failures before a phase is confirmed. The timing-lock flag of
       the sync stamp is checked, with lock rising inside the sync word. The hold of the sync
       stamp's mark (``stamp_held``) is checked against hand-worked cases for ``watch_log2`` 0 to
       15: lock flags cleared before, on and after the H-th hard 1, inside and after the sync word,
       data with too few reversals, sync errors, coasted captures, the limit of 1,023, a change of
       ``watch_log2`` between captures, and restarts and bit gaps after a held mark
   * - ``unit-framer_combining``
     - The framer with its combined input driven by the testbench: each delivery path (single copy
       valid, combined copy valid at depth 2 or more, combined copy refused at depth 1, voided,
       coasted and over the content distance), the content rule, an unconfirmed phase held for D
       failed repeats and then hunt with the ignored position, a confirmed phase kept by combined
       copies, two repeats in a row with neither copy valid, ``same_phase`` at the old and at a new
       phase, the bank choice with a held bank, ``repeat_match`` of a combined copy, and the cycles
       of the pulses to the combiner
   * - ``unit-combiner``, ``unit-combiner_causes``, ``_slip``, ``_polarity``, ``_scale``,
       ``_content``, ``_weight``, ``_reset``, ``_depth1``, ``_random``
     - The combiner against its bit-true model, every combined bit in value and cycle, depth,
       voided and every status field: each restart cause and its count, the written first repeat,
       the sync-word polarity, depth 8 at full scale, a 180° slip in the first and in a later
       repeat with the correction, a second correction, the change-point tie, a content change of
       one bit and of many, zero weight, reset in the middle of a repeat, depth 1 with no count
       changing, and random noisy repeats on eight seeds
   * - ``unit-comb_chain``, ``unit-comb_chain_noise``, ``_carrier``, ``_content``, ``_coast``,
       ``_drops``, ``_timeout``, ``_distance``, ``_phase``
     - The framer and the combiner wired as at the top, fed with noisy soft bits of repeated
       telegrams: every completion (cycle, copy, depth, bank words, ``repeat_match``) and both
       status structs against the model, with carrier steps, a content change, coasted repeats,
       lock and passage drops, time-outs, the content distance and the phase rules
   * - ``unit-voter``
     - Every record word, rejection and status field against the bit-true voter model, with
       skew, outliers, corrupted and CRC-invalid copies, self-test headers, backpressure and reset.
       The stamp comparison is checked against values worked out by hand for every row of its
       table and of the fused-stamp table: two locked members that disagree with one, both or
       none held, two and three locked agreeing members with part or none of them held, a held
       member outvoted by two that are not held, the ``prelock`` mask and W1 bits 10:8 with
       members that are not held, outliers and channels that did not join, distances at the
       tolerance and one beyond, the wrap of the time base, self-test records, rejected groups and
       both stamp counts, and against the model on 800 random stamp clusters with random lock and
       hold flags
   * - ``unit-passage``
     - Channel events, centres and passage records against the passage model, with stopped
       trains, split exits, a silent channel, drops on a held stream and resets. The window is
       checked against the profile's axis on ramps, a field held between the thresholds restarts
       a closed window, a self-test drops it, and the level flags are checked on every envelope
       sample
   * - ``unit-dsm``
     - The self-test modulator alone against a conventional error-feedback modulator with the
       same loop filter: element count equal to its output plus 8 and the exact element map in
       every cycle over 2^20 cycles each of two sines and of random input over the legal range,
       the idle code, bursts and reset in mid-run, and the in-band SNR over 3 to 5 MHz against
       the order-2 prediction. It also measures the first and last envelope samples of a
       self-test through three coupler models, with and without the offset ramp
   * - ``unit-dsm_injector``
     - The injector alone: DAC element counts against the modulator model for ramp steps of 0,
       1, 80 and 4,095 cycles, abort holds of 2 and 0, an abort in mid-ramp, a request with no
       channel enabled, and requests in the cycle of an abort, in reset and in the first cycle
       after it
   * - ``unit-monitor``, ``unit-monitor_restart``, ``_overdue_on``, ``_watchdog_on``,
       ``_leak_passages``, ``_selftest_masked``
     - The safety monitor alone against its cycle model in every cycle, with each rule's
       latency, leak, clears meeting sets, resets in mid-traffic and 2M random cycles, and
       directed runs for a restart during a passage and for timers switched on from zero.
       Clears while a cause persists are checked for each window result at ADC limits 1 and 3,
       with the rule switched off, and with a saturated strobe count.
       ``_leak_passages`` loses three of four telegrams per passage and must be masked in its
       second passage (design review SR-13), and ``_selftest_masked`` keeps a masked channel
       enabled while the others pass their self-tests (SR-10)
   * - ``unit-monitor_stamp``
     - The stamp count alone, with hand-derived values and the model in every cycle: the limit and
       FaultStamp with health two cycles after the input, rejected and invalid results not
       counted, two channels blamed by one untrusted result, a masked stamp fault and the safe
       state, limit 0 with a saturated level, self-test records counted, an apart telegram that is
       no good telegram of its channel, the leak at ``leak_telegrams`` 1 and 2, and a clear swept
       across the update cycle
   * - ``unit-timebase``
     - Time step and counter against a 96-bit model, 1PPS lock, missing, early, late and jumping
       pulses, re-seed, holdover and odometer stamps, and ``pps_enable`` cleared at every cycle
       from 0 to 20 after a good edge, with the integral (read as d after the next seed) and d
       checked together bit for bit against the loop formula, d in every cycle up to 39 cycles
       after the clear
   * - ``unit-event_comp``
     - Compensated stamp and fixed latency of the compensation stage, across the wrap below zero
   * - ``unit-apb_regs``
     - Reset value and access of every field, PSLVERR cases, apply against a passage, every
       interrupt cause and the register header against the package. The abort hold is clamped
       to the entry hold at apply, with the read-back of INJ_RAMP and CFG_STATUS.MATCH checked
   * - ``unit-record_path``
     - Builder, buffer and egress against the host record model, with both sources at once,
       overflow, random TREADY and reset in mid-record. The ``prelock`` mask is kept through the
       builder and is zero in passage headers, and the sequence number wraps over 65,544 short
       records
   * - ``unit-formal_props_record_order``, ``_record_stream``, ``_vote_agree``, ``_bank_hold``
     - The formal harnesses run in simulation under random traffic, so that their concurrent
       assertions and cover properties are also checked there
   * - ``unit-perf``
     - Top-level simulation speed on a tone, with the identity and status registers read back

Top-level tests
---------------

The top-level tests are registered in the ``.mk`` files of ``dv/top/tests``. Each one checks every record on
the stream for its type, length, sequence, header masks, stamps, payload and CRC, and the
invariants listed further below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - What it checks
   * - ``top-flow_clean``, ``top-flow_clean.backpressure``
     - Three channels on a clean stimulus, every telegram delivered with all three agreeing, the
       second run with TREADY high on 30 % of cycles
   * - ``top-flow_phase_step``
     - A 180 degree carrier step on one channel inside the second telegram, disagreement counts
   * - ``top-flow_phase_step_bits.plus``, ``.minus``
     - Noise-free 180 degree steps 4, 8 and 12 samples into a payload bit at ±5 kHz, on one
       channel per telegram. The stepped copy is a member with one disagreeing bit and a failed
       CRC, every later copy is valid and agrees at a found sync, its stamp stays within one tick
       and on the candidate of the other channels, and each channel counts one slip flag and no
       lock loss
   * - ``top-stamp_truth.plus``, ``.minus``
     - 12 dB at ±5 kHz with carrier phase noise, three channels, three telegrams. Every member stamp
       outside the header's prelock mask, and every trusted fused stamp, lies within 21 ticks of
       the true sync boundary taken from the stimulus, the fused stamp follows the held locked
       members, their RMS is within 25 ns, and every telegram from the second on gives exactly one
       record
   * - ``top-stamp_truth_masked``
     - The same at -5 kHz with channel 1 disabled, so that the fused stamp is a mean of two
   * - ``top-stamp_truth_weak.plus0``, ``.plus1``, ``.minus0``, ``.minus1``
     - One channel at 6.2 dB (channel 0 at +5 kHz, channel 2 at -5 kHz), the others noise-free,
       one passage each that starts at a random bit of a telegram, with the same stamp checks
   * - ``top-stamp_truth_ramp.plus``, ``.minus``
     - A carrier phase ramp of +135° or -135° over one bit, 48 bits before a sync word, which the
       carrier loop follows by slipping the other way, on all three channels. The bit boundaries
       follow the carrier. No held stamp may lie a candidate off, and a record without a held
       member must be untrusted
   * - ``top-stamp_compare.plus0``, ``.plus1``, ``.minus0``, ``.minus1``
     - Three channels at 12 dB, ±5 kHz, carrier phase noise, 16 telegrams. Before about every
       other sync word one channel's carrier alone is ramped by ±180° over 16 to 48 bits while the
       bit boundaries stay, and a quarter of the ramps end beyond the watch bound. No held stamp
       lies a candidate off, no trusted fused stamp lies 20 ticks or more off, the trusted fused
       stamps stay within 25 ns RMS, each record's ``stamp_apart`` and untrusted flag follow from
       its own stamps, MON_STAMP_LEVEL and FaultStamp (with ``stamp_limit`` 1) follow the monitor
       model after every record, and VOTE_STAMP_COUNT equals the record sums. ``.plus1``,
       ``.minus1`` and the masked and paired scenes below run in ``make release-tests``
   * - ``top-stamp_compare_masked.plus``, ``.minus``
     - The same with channel 2 or 1 disabled, so that two channels decide
   * - ``top-stamp_compare_pair.plus``, ``.minus``
     - The two-channel scene with an earlier ramp of the other channel before the same sync word,
       so that the fused stamp rests on one held stamp or on none
   * - ``top-stamp_compare_clean.plus``, ``.minus``
     - Noise-free at ±5 kHz with no ramp. No ``stamp_apart``, no stamp count or FaultStamp, and no
       untrusted record that has a held member
   * - ``top-stamp_truth_onset.0``, ``.1``
     - Field onset 40 or 56 bits before a sync word in mid-stream. That sync word's stamps are all
       in the prelock mask, and the next telegram's are checked as above
   * - ``top-stamp_truth_word1``
     - As the onset test at 48 bits, with W1 bits 10:8 compared with the header's prelock mask
   * - ``top-stamp_truth_selftest``
     - A noise-free transponder arrives half a copy into a self-test. The abort restarts the
       channels, the first sync word after onset is in the prelock mask, and the later stamps are
       checked against the transponder's own boundaries as above
   * - ``top-flow_entry_mid``
     - Field onset mid-telegram, so the first sync is cut off
   * - ``top-flow_false_sync``
     - A near-copy of the sync word in the data, entered ahead of it
   * - ``top-flow_skew``, ``top-flow_skew.two_late``
     - Four bits of skew at -5 kHz with noise, with one and with two channels late
   * - ``top-flow_overflow``
     - A stalled host. The buffer fills, later records are dropped and counted, and the sequence
       numbers show the gap
   * - ``top-flow_reset``
     - Reset with a record half sent and an APB transfer open, then a fresh run
   * - ``top-flow_first_cycle``
     - An APB access in the first cycle after reset
   * - ``top-flow_selftest_header``
     - A telegram with a header in the self-test range while no self-test runs, classified as a
       self-test record with the outside flag and interrupt cause
   * - ``top-flow_stopped``
     - A train stopped over the transponder, then moving off
   * - ``top-flow_passage_split``
     - Channel C silent, A leaves three envelope samples before B
   * - ``top-flow_frozen``
     - A channel frozen at mid-code, the ADC fault cause latched
   * - ``top-flow_tuned``, ``top-flow_tuned.offset``
     - A tuned winding whose phase delay differs from its group delay, at 0 Hz and at -5 kHz
   * - ``top-flow_pps.missing``, ``.jump``, ``.stop``, ``.fast``
     - 1PPS with one missing pulse, a phase jump of 0.4 s, pulses that stop, and a source
       500 ppm fast, on a short nominal second
   * - ``top-flow_pps.enable_clear``
     - ``pps_enable`` cleared by an apply in each cycle from j + 13 to j + 20 around a good pulse,
       one scene each, with the integral and d checked together against the model, and d read in
       cycles j + 19 to j + 22 and while the pin stays disabled
   * - ``top-flow_pps.chain_rules``
     - Outlier chains ended by a good pulse and by a pulse that counts a missing one, pulses within
       14 cycles after an outlier and after a good pulse, and such pulses inside a chain that
       still re-seeds at its third member, against the model and hand-worked counts
   * - ``top-flow_faults.0`` to ``.11``
     - A frozen channel, a noise-only channel, or both at once, on every channel
   * - ``top-flow_random.0`` to ``.7``
     - Random scenes: offset, entry, skew, one faulted channel, noise and backpressure
   * - ``top-flow_random.8``
     - A random scene as above at depth 4, every record also under the integrity check
   * - ``top-combine_off``
     - A clean flow at the reset configuration (depth 1): every combining status register reads
       zero counts and every record carries depth 1
   * - ``top-combine_weak.plus``, ``.minus``
     - 6.2 dB on every channel at ±5 kHz, depth 4, six telegrams of constant field: an accepted
       record of the right telegram with combined members (the second with backpressure)
   * - ``top-combine_false_sync``
     - The false sync of ``top-flow_false_sync`` at depth 4: the false groups are rejected and the
       true telegram is accepted within D + 1 telegram periods of the first false capture
   * - ``top-combine_exit``, ``top-combine_exit.weak``
     - Depth 4 at 12 dB and at 6.2 dB: no record stamped after the field ends
   * - ``top-combine_coast``
     - Three carrier steps in one channel's sync word give a coasted capture at depth 3, which
       delivers no combined copy
   * - ``top-combine_selftest``
     - A self-test of three repeats at depth 4: no self-test record outside it and no fault after it
   * - ``top-combine_lone``
     - One channel disabled and another turned to noise in mid-passage at depth 4: no record
       vouched by one receiving channel
   * - ``top-combine_switch.many``, ``.one``, ``.many_strong``, ``.one_strong``
     - Content switched from A to B between repeats, by many bits and by one, at 6.2 dB on every
       channel and with one channel at 12 dB: no record of content not sent within its members'
       repeats, no content fault against the channel with the valid single copy, B accepted within
       the bound of the specification, and a group in conflict in ``.one_strong``
   * - ``top-combine_step.weak``, ``.strong``
     - A 180° carrier step in the first repeat after a restart and in a later one, depth 8, at
       6.2 dB and 12 dB: the step and correction counts, valid combined copies again within the
       stated number of repeats, and no record with a wrong payload
   * - ``top-regs_spec``
     - The register header against the register tables of the interface specification
   * - ``top-regs_reset``, ``top-regs_access``
     - Reset values, read-write fields, writes refused on read-only registers, PSLVERR on
       unmapped addresses
   * - ``top-regs_shadow``
     - A configuration applied during a passage waits for its end, and each ST_MOVE field is held
       in the shadow until an apply
   * - ``top-regs_clamp``
     - An abort hold of 9 over an entry hold of 3 is applied, reads back as written and leaves
       CFG_STATUS.MATCH set. A new entry hold then clears MATCH until the next apply
   * - ``top-regs_latch``
     - Reading the low time word latches the high word. The time stays below 2\ :sup:`32` ticks in
       a short run, so the high word reads 0 and only ``unit-apb_regs`` checks the latch across a
       carry
   * - ``top-host_reset_access``
     - An APB write and read held in their access phase through a reset. PREADY stays low with the
       pin low and in the two release cycles, the first cycle after reset is one wait state, and the
       transfer completes with its effect
   * - ``top-host_apply_edge``
     - A shadow write and a write to CTRL.APPLY at the edge that loads a pending apply at the end of
       a passage. The write at that edge stays in the shadow with MATCH 0, the apply written there
       leaves a second load, and writes one edge earlier are taken by the load
   * - ``top-host_overflow_clear``
     - A stalled host with records of short passages. BUF_STATUS.OVERFLOW is cleared only by a
       strobed 1 and set again by the next drop, LOST and the sequence numbers count every drop,
       dropped records do not set RECORD, held records leave one word per cycle once the host takes
       them, and reset clears the buffer and the host registers
   * - ``top-host_irq_causes``
     - The PPS, REJECT and LOCK_LOSS causes latch from a 1PPS outlier, a rejected group and a lock
       loss after a field, raise ``irq_o`` through their enable bits and fall one cycle after their
       clear
   * - ``top-host_strobe_none``
     - Writes with every byte strobe low change no register, request no apply or self-test and clear
       no fault or cause, with no error, while the same writes to VERSION and to an unmapped address
       return PSLVERR
   * - ``top-host_clear_read``
     - A read of FAULT or INJ_STATUS right after a FAULT clear or a CTRL.SELFTEST write shows the
       state before the write, and one idle cycle lets it show the new state
   * - ``top-host_abort_clamp``
     - A self-test aborted by a field with ``inj.abort_hold`` written above ``pass.entry_hold`` stops
       the DAC in the same cycle as with the two equal, and a smaller hold stops it exactly that many
       envelope samples earlier
   * - ``top-host_vote_lost``
     - A completion that arrives after the vote window has closed, while the voter is busy with the
       vote of the other two channels, is lost and counted in VOTE_LOST, with no rejected group
   * - ``top-regs_irq``
     - Interrupt causes latch, gate the pin through the enable, and clear on a written one
   * - ``top-harness_smoke``
     - Identity register and one clean run
   * - ``top-flow_capture_timeout``, ``top-flow_capture_timeout.first``
     - One channel's field drops in mid-telegram. The capture ends on a time-out and no CRC
       failure is counted
   * - ``top-selftest_clean``
     - A self-test at the reset configuration through the loop-coupler model. Every DAC cycle
       against the model, four exact self-test records, every channel passes
   * - ``top-selftest_offset.plus``, ``.minus``
     - A self-test at ±5 kHz passes, and an apply during it waits until it ends
   * - ``top-selftest_channel_fault.0``, ``.1``
     - A noise-only or frozen channel fails its self-test while the others pass
   * - ``top-selftest_abort``
     - A transponder entering mid-self-test aborts it uncounted, its telegrams leave as
       transponder records, the framers restart, and the retry passes (design review DR-2)
   * - ``top-selftest_passage_wait``, ``top-selftest_blocked.0``, ``.1``
     - A request during a passage, or with a channel noisy above its exit threshold, waits for
       the quiet time
   * - ``top-selftest_reset``, ``top-selftest_interval``, ``top-selftest_request_during``
     - Reset in mid-self-test and a request in the first cycle after it, self-tests started by
       the interval alone, and a request while one runs
   * - ``top-monitor_frozen.0``, ``.1``, ``top-monitor_noise``, ``top-monitor_silent``
     - A frozen, noise-only or silent channel becomes unhealthy by the stated rule while the
       other two keep delivering telegrams
   * - ``top-monitor_two_failed``, ``top-monitor_content``, ``top-monitor_strobe``
     - Two frozen channels give the safe state, which a clear of both faults leaves in place
       while they stay frozen. A CRC-valid copy with other content is an immediate fault, and an
       early strobe is a block fault that leaves every channel healthy
   * - ``top-monitor_stall``, ``top-monitor_edges``
     - A host stall during a passage trips the watchdog and the overflow fault (design review
       DR-8), and a channel 3 dB weaker stays healthy over eight passages (DR-9)
   * - ``top-monitor_clear``, ``top-monitor_reset``, ``top-monitor_first_cycle``
     - A clear meeting a set, reset in mid-passage with faults latched, and an access in the
       first cycle after reset
   * - ``top-monitor_clear_held``
     - A frozen channel's ADC fault, cleared through FAULT, stays set with the channel masked
       from the first cycle after the clear, and the FAULT interrupt cause is set again
   * - ``top-monitor_selftest``, ``top-monitor_selftest_abort``, ``top-monitor_overdue_on``
     - Two failed self-tests in a row give the self-test fault, an abort between a copy and its
       vote leaves no outside fault (SR-4), and the overdue check switched on starts from zero.
       ``top-monitor_selftest`` sends one copy per self-test, so each self-test must be acquired
       afresh after the loop restart
   * - ``top-selftest_quiet_restart``
     - A transponder below the exit threshold holds a pending self-test back, because each
       accepted telegram restarts the quiet time. The self-test starts a quiet time after the last
       accepted telegram and passes (design review SR-6)
   * - ``top-selftest_real_abort``
     - A telegram of such a transponder accepted during a self-test aborts it uncounted, with
       ``ev_abort_telegram`` and without restarting the loops or framers. Every later telegram is
       delivered, the retry waits a quiet time after the last one and passes, and no fault
       latches (SR-6, SR-26)
   * - ``top-selftest_loop_restart``, ``.swap``
     - Two self-tests back to back at the shortest quiet time, then a transponder 10 kHz away from
       the self-test carrier. The loops are in acquisition while each self-test prepares and after
       it ends, no lock loss is counted, both self-tests pass, and every telegram decodes on all
       channels
   * - ``top-cover_stuck_bit``
     - A stuck ADC bit on one channel flags that bit alone, latches the ADC fault in the stated
       cycle, and the channel leaves the vote
   * - ``top-cover_irq_clear``
     - A write of 1 to IRQ_STATUS.ADC_FAULT from two cycles before to two cycles after the event
       leaves the bit set unless the write comes after it
   * - ``top-cover_one_profile``
     - A passage with one enabled channel ends with one complete profile, and the fused centre
       equals that channel's centre. With the fusion waiting for every entered member, one
       enabled channel is the only route to this case at the pins
   * - ``top-cover_sources_together``
     - At the vote window where both records are offered in the same cycle the telegram record
       leads, and one window later the exit record leads
   * - ``top-cover_outlier.skew``, ``.delay``
     - A member 3,360 ticks from the median, placed by skew or by analog delay, is an outlier in
       the header and VOTE_CLASS and stays healthy

Targets
-------

The targets are the requirements' figures. ``make targets`` runs them as the parts below. Their
results belong in the README, and a missed target goes into the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 42 38 20

   * - Target
     - Condition
     - Parts
   * - Sync stamp within 25 ns RMS of the true boundary
     - 200 telegrams at 12 dB and ±5 kHz, carrier phase noise on
     - ``top-targets_stamp.0`` to ``.4``
   * - Noise-free sync stamp exact to one tick
     - Sub-sample positions over a whole ADC sample
     - ``top-targets_stamp_exact.0``, ``.1``
   * - The same two stamp targets through the tuned Q = 4 winding
     - As above, with an 11 MHz anti-alias filter and the winding
     - ``top-targets_stamp_winding.0`` to ``.4``, ``top-targets_stamp_winding_exact.0``, ``.1``
   * - The winding stamp target with one channel disabled
     - As above, with the disabled channel taken in turn, so the fused stamp is the mean of two
     - ``top-targets_stamp_winding_masked.0`` to ``.4``
   * - A 180° carrier step costs one differential bit error, the next copy is valid, and the
       stamps after it stay on their candidate within 25 ns RMS
     - 100 steps at random places in a payload bit, at 12 dB and ±5 kHz, carrier phase noise on
     - ``top-targets_slip.0`` to ``.4``
   * - Implementation loss within 1.0 dB of DE-BPSK theory at Pb = 10⁻²
     - 50,000 bits per channel at ±5 kHz
     - ``top-targets_loss.0`` to ``.8``
   * - Carrier lock, timing lock and a valid sync within 96 bit periods of onset in 95 %
     - 200 passages at 10 dB
     - ``top-targets_acquisition.0`` to ``.7``
   * - Passage centre within 0.5 % of contact duration RMS
     - 100 passages from 40 to 400 km/h at 12 dB
     - ``top-targets_centre.0`` to ``.24``
   * - Locked sync stamps on their candidate at 6.2 dB
     - One channel at 6.2 dB, the others noise-free, eight passages for each channel at each
       offset of ±5 kHz
     - ``top-stamp_truth_weak.long0`` to ``.long5``
   * - Locked sync stamps on their candidate at 12 dB
     - 20 telegrams at ±5 kHz with phase noise, and at -5 kHz with channel 1 disabled
     - ``top-stamp_truth.long_plus``, ``.long_minus``, ``top-stamp_truth_masked.long``
   * - 90 % of RTL lines and branches, and every cover point below
     - Every unit test and the top-level tests of ``COV_TOP_TESTS``
     - ``make coverage``

The target parts are not part of ``make coverage``, so their lines and cover points do not count
there. Every part prints its raw sums, and ``make targets-total`` adds them and judges each
total, so that a figure over several parts is exact. The implementation loss is measured by the
rule of the interface specification (Measuring the implementation loss).

Gate-level checks
-----------------

``make gate`` runs the synthesized netlist in the simulator with the PDK's cell models.
``dv/gate/tb_gate.sv`` starts it from X, holds the reset pin low for eight cycles with the clock
running and the inputs idle, and checks that the control outputs are known in every cycle up to
about 2,000 cycles after release. It also reads the identity register and an unmapped address
from the first cycle after reset. The top-level tests ``regs_reset``, ``regs_access`` and
``flow_first_cycle`` then run on the netlist through the C++ harness. You can choose others
with ``GATE_TESTS``.

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Invariant
     - Where it is checked
   * - No telegram leaves without two agreeing CRC-valid channels
     - ``a_two_valid_agree`` in the voter, the formal proof ``vote_agree``,
       ``a_telegram_vouched`` at the top (every telegram or self-test record that starts on the
       stream or is dropped at a full buffer answers its own accepted vote), and the record check
       of every top-level test (agree and CRC masks, payload against the CRC)
   * - Latencies are constant
     - ``a_output_latency`` (front end), ``a_latency`` (carrier recovery, envelope, compensation),
       ``a_stamp_time`` and ``a_stamp_anchor`` (symbol timing), and the cycle checks of every unit
       testbench against its model
   * - Timestamps are monotonic
     - ``a_time_step`` and ``a_time_moves`` in the time base, ``a_stamp_rises`` at the top
       (telegram and self-test records share one order, each passage record type keeps its own),
       and the top-level record check, which requires the telegram and passage stamps to increase
   * - Records are neither lost nor duplicated on the stream
     - The formal proofs ``record_order`` and ``record_stream``, the sequence check of every
       top-level test, and ``unit-record_path``
   * - A bank held by the voter is never written
     - ``a_held_bank_write`` in the framer and the formal proof ``bank_hold``
   * - The stream holds a stalled beat
     - ``a_tdata_stable`` in the egress and the harness check on every stalled cycle
   * - Configuration changes only outside a passage
     - ``a_active_gated`` in the register block, ``top-regs_shadow``
   * - Injector unit outputs sum to the modulator output and stay within its range
     - ``a_unit_sum`` and ``a_output_range`` in the modulator, ``unit-dsm`` in every cycle, and the
       whole DAC stream against the model in every ``top-selftest_*`` test
   * - The DAC elements are off while the DAC is disabled
     - ``a_idle_dac`` in the injector, the idle check of ``unit-dsm``, ``a_dac_idle`` at the top,
       and the loop-coupler check in the ``top-selftest_*`` tests
   * - The active abort hold never exceeds the active entry hold
     - ``a_abort_within_entry`` in the register block, ``unit-apb_regs``, ``top-regs_clamp``

Design review cases
-------------------

The cases are those of the design review. A finding whose fix is not built is listed in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Id
     - Covered by
     - Not covered
   * - DR-1
     - ``unit-timing``, ``unit-timing_chain_clean``, ``top-targets_stamp_exact``,
       ``top-targets_stamp``
     -
   * - DR-2
     - ``unit-voter`` (self-test header), ``top-flow_selftest_header``, cover point
       ``c_vote_selftest_header``, ``top-selftest_abort``, ``top-selftest_passage_wait``,
       ``top-selftest_clean``, ``unit-passage`` (self-test drop)
     -
   * - DR-3
     - ``unit-framer`` (sync-like pattern in the data), ``top-flow_false_sync``,
       ``top-flow_entry_mid``, cover point ``c_framer_ignored_phase``
     -
   * - DR-4
     - ``unit-voter`` (skew of 2,563 ticks), ``top-flow_skew``, ``top-flow_skew.two_late``
     -
   * - DR-5
     - ``unit-carrier_loss``, ``top-targets_loss``
     -
   * - DR-6
     - ``top-targets_acquisition``, ``unit-timing_chain_lock``
     -
   * - DR-7
     - ``unit-timebase`` and ``top-flow_pps`` on a short nominal second, target parts in parallel
     -
   * - DR-8
     - ``unit-record_path`` (overflow), ``top-flow_overflow``, cover point
       ``c_record_dropped_full``, ``unit-monitor`` (watchdog), ``top-monitor_stall``
     -
   * - DR-9
     - ``unit-passage`` (open state per channel), ``unit-monitor``, ``top-monitor_edges``
     -
   * - DR-10
     - ``unit-carrier_wrap``
     -
   * - DR-11
     - ``unit-frontend_fir``
     -
   * - SR-1
     - ``unit-frontend_fault`` (frozen words), ``top-flow_frozen``, ``top-flow_faults``, cover
       point ``c_adc_frozen``, ``unit-monitor``, ``top-monitor_frozen.0``, ``.1``,
       ``top-monitor_noise``, ``top-monitor_silent``, ``top-selftest_channel_fault.0``, ``.1``,
       ``top-selftest_blocked.0``, ``.1``
     -
   * - SR-2
     - ``unit-timing`` (tuned path), ``unit-timing_chain_winding``, ``top-flow_tuned``,
       ``top-flow_tuned.offset``
     -
   * - SR-3
     - ``unit-passage`` (silent channel), ``top-flow_passage_split``, cover point
       ``c_passage_one_profile``
     -
   * - SR-4 to SR-28, TR-1 to TR-7, TR-9 to TR-14, TR-20 to TR-26
     - The design review table names the test of each finding
     - SR-15 (specification only), TR-12 (review of the specification)
   * - TR-8
     - ``unit-framer`` (lock flag of the sync stamp), ``unit-voter`` (pre-lock members),
       ``unit-record_path`` (``prelock`` mask), ``make tlm-check``
     - The top-level tests compare neither the ``prelock`` mask nor the W1 pre-lock bits with the
       model, and check them against the true boundaries instead (``top-stamp_truth*``)
   * - TR-15 to TR-19
     - ``make timing-strobe-study`` (watch runs), ``unit-timing`` (watch cases),
       ``unit-timing_chain_ramp``, ``unit-timing_chain_ramp_weak``, ``unit-timing_reset``,
       ``unit-framer`` (hold of the locked mark), ``unit-voter`` (held members),
       ``top-stamp_truth_ramp.plus``, ``.minus``, ``top-stamp_compare*``
     -
   * - DR-14 to DR-17
     - The tests named for each in the design review's table of repeat combining: the
       ``top-combine_*`` tests, ``top-flow_random.8``, ``unit-framer_combining``,
       ``unit-combiner*``, ``unit-comb_chain*``, ``unit-voter``, ``unit-monitor``, and the top's
       assertion ``a_combined_has_sync``
     - The coasted rule is reached inside the field (``top-combine_coast``), because after a field
       exit the fade and time-out rules end every coasted capture before it completes
   * - DR-18
     - ``make combine-model``
     - The combining targets have not run on the RTL (see the known-issues list)

Cover points
------------

The cover points are ``cover property`` statements in ``dv/coverage/qf_cover_points.sv``, which is
bound into ``qf_top`` in every coverage build whose top is the receiver (the top-level tests and
``unit-perf``). The record builder's points are in ``dv/coverage/qf_cover_record.sv``, which is
bound into ``qf_record_builder`` in those builds and in ``unit-record_path``. In the same way the
combiner's points (``dv/coverage/qf_cover_combiner.sv``) are bound into ``qf_combiner`` in those
builds and in the ``unit-combiner*`` and ``unit-comb_chain*`` runs, and the voter's
(``dv/coverage/qf_cover_voter.sv``) into ``qf_voter`` there and in ``unit-voter``. Each point is sampled
on the rising clock edge while the internal reset is released. A point that is never hit fails
``make coverage`` unless ``dv/coverage/exclusions.txt`` lists it as ``cover:<name>`` with a reason.
The report lists every point with its hit count.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Name
     - Meaning
     - Sampled in
   * - ``c_vote_three_agree``
     - A telegram accepted with three agreeing members
     - Voter, decision cycle
   * - ``c_vote_two_agree``
     - A telegram accepted with exactly two agreeing members
     - Voter, decision cycle
   * - ``c_vote_one_valid_rejected``
     - A group rejected with one CRC-valid member
     - Voter, decision cycle
   * - ``c_vote_invalid_majority_refused``
     - A group rejected although two members hold identical CRC-invalid copies
     - Voter, decision cycle
   * - ``c_vote_outlier_dropped``
     - A joined channel dropped as an outlier while others stay members
     - Voter, trim cycle
   * - ``c_vote_selftest_header``
     - An accepted telegram classified by its self-test header
     - Voter, decision cycle
   * - ``c_framer_coasted``
     - A capture started at the expected position without a sync (coasted)
     - Framer, any channel
   * - ``c_framer_ignored_phase``
     - A sync found at the phase that a failed unconfirmed capture blocks, and ignored
     - Framer, any channel
   * - ``c_framer_sync_two_errors``
     - A capture started on a sync word with two bit errors
     - Framer, any channel
   * - ``c_framer_repeat_match``
     - A completed telegram equal to the stored reference
     - Framer, any channel
   * - ``c_record_dropped_full``
     - A record dropped because the buffer is full
     - Record builder
   * - ``c_sequence_wrap``
     - A record takes sequence number 65,535, so the next one wraps
     - Record builder, also in ``unit-record_path``
   * - ``c_sources_together``
     - Voter and passage fusion both offer a record while no source is granted
     - Record builder
   * - ``c_stream_stall``
     - TVALID high with TREADY low
     - Stream pins
   * - ``c_apply_after_passage``
     - A configuration apply held by a passage and taken after it
     - Register block
   * - ``c_pslverr_unmapped``
     - PSLVERR on an unmapped address
     - Register block
   * - ``c_pslverr_read_only``
     - PSLVERR on a write to a read-only register
     - Register block
   * - ``c_irq_clear_meets_set``
     - A write-1-to-clear meets a new event of the same cause
     - Register block
   * - ``c_pps_missing``
     - A 1PPS pulse classified as following a missing one
     - 1PPS discipline
   * - ``c_pps_outlier``
     - A 1PPS pulse classified as an outlier
     - 1PPS discipline
   * - ``c_pps_reseed``
     - The third outlier of a chain re-seeds the phase
     - 1PPS discipline
   * - ``c_pps_holdover``
     - Holdover entered after 1.5 seconds without an accepted pulse
     - 1PPS discipline
   * - ``c_passage_stopped_exit``
     - Exit record written after a stopped record
     - Passage fusion
   * - ``c_passage_one_profile``
     - Exit record with exactly one complete profile
     - Passage fusion
   * - ``c_carrier_lock_loss``
     - Carrier lock lost on any channel
     - Carrier status
   * - ``c_carrier_slip``
     - Slip flag raised on any channel
     - Carrier status
   * - ``c_timing_lock_loss``
     - Timing lock lost on any channel
     - Symbol timing status
   * - ``c_adc_strobe_early``
     - An early ADC strobe dropped on any channel
     - Front-end capture
   * - ``c_adc_stuck_bit``
     - A stuck ADC bit flagged on any channel
     - Front-end status
   * - ``c_adc_frozen``
     - A frozen ADC word flagged on any channel
     - Front-end status
   * - ``c_adc_clipping``
     - Clipping fault raised on any channel
     - Front-end status
   * - ``c_vote_conflict_accepted``, ``c_vote_conflict_rejected``
     - A group in conflict accepted on two single copies, and one rejected
     - Voter result (bound into ``qf_voter``)
   * - ``c_comb_restart_frame`` to ``c_comb_restart_depth``
     - A counted restart of each of the eight causes
     - Combiner status (bound into ``qf_combiner``)
   * - ``c_comb_delivered``, ``c_comb_delivered_full_depth``
     - A combined copy delivered, and one of depth 8
     - Combiner control inputs at a finish
   * - ``c_comb_refused_voided``, ``c_comb_content_trip``
     - A voided repeat at depth 2 or more closes, and the content rule trips
     - Combiner control inputs at a finish
   * - ``c_comb_correction``
     - The accumulation corrected at a change point
     - Combiner status
   * - ``c_comb_full_scale``
     - A decision at depth 8 with the accumulation beyond a quarter of its range
     - Combiner bit pipeline

The formal harnesses carry cover properties of their own (a written bank that is then held, a
record that reaches the stream, the stall bound reached, a full buffer that drops a record).
They are counted in the same list, from the ``unit-formal_props`` runs.

Results
-------

The figures below were measured by the coverage step of ``make ci`` (seed 1) over the counted runs
of the suite, every unit test and the top-level tests of ``COV_TOP_TESTS`` (72 runs), in a run of
all 168 tests, all passing.

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
     - Target
   * - RTL lines
     - 1,349 of 1,372 (98.3 %)
     - 90 %
   * - RTL branches
     - 1,533 of 1,578 (97.1 %)
     - 90 %
   * - Test plan cover points
     - 40 of 40 hit (31 in the bound test plan set)
     - every point

.. list-table:: Least covered files
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``qf_pps_discipline.sv``
     - 79.2 %
     - 88.8 %
   * - ``qf_selftest_carrier.sv``
     - 80.0 %
     - 94.4 %
   * - ``qf_cr_cordic.sv``
     - 81.8 %
     - 100 %
   * - ``qf_safety_monitor.sv``
     - 90.9 %
     - 100 %
   * - ``qf_record_builder.sv``
     - 92.9 %
     - 100 %

``make ci`` runs the coverage steps, ``make formal`` and ``make mutants-ci``. ``make targets`` was run part by part
with the figures in the README.
