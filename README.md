# Qufu-BTM

Qufu-BTM is a three-channel DBPSK transponder receiver for the safety ASIC of a
train-control unit. It decodes the 500 kbit/s uplink of a track transponder on three
antenna channels, votes the telegrams 2-out-of-3, and stamps every telegram and field
passage at the antenna plane. It is written in SystemVerilog and runs on one 320 MHz
clock.

## Block diagram

```
            ADC x3 (12 bit, 32 MS/s)
               |
   +-----------v------------+   per channel (x3)
   | front end              |   capture, stuck/clip/frozen checks, DC removal,
   |                        |   fs/8 mixer, decimate-by-4 FIR, gain
   +-----------+------------+
               | 16-bit I/Q, 8 MS/s
   +-----------v------------+        +---------------------------+
   | carrier recovery       |        | field profile (envelope,  |
   | z^2, CORDIC, PI, NCO/2 |        | thresholds, centroid)     |
   +-----------+------------+        +-------------+-------------+
               | derotated I/Q                     |
   +-----------v------------+                      |
   | symbol timing          |<-- time              |
   | transition counter,    |                      |
   | slaved strobe,         |                      |
   | carrier-phase stamps   |                      |
   +-----------+------------+                      |
               | soft bits, raw stamps             |
   +-----------v------------+                      |
   | repeat combiner        |  accumulator per     |
   | sync polarity, weight, |  bit position in a   |
   | step window            |  992-word RAM        |
   +-----------+------------+                      |
               | soft and combined bits            |
   +-----------v------------+                      |
   | detector and framer    |                      |
   | sync, 2 x CRC-32,      |                      |
   | 4 banks, delivery      |                      |
   +-----------+------------+                      |
               |                                   |
        latency compensation (raw stamp - path latency - analog delay)
               |                                   |
   +-----------v------------+        +-------------v-------------+
   | aligner and voter      |        | passage fusion            |
   | 2-out-of-3             |        | entry, exit, centre, stop |
   +-----------+------------+        +-------------+-------------+
               |                                   |
   +-----------v-----------------------------------v-------------+
   | host interface: record builder, 8-slot buffer, AXI4-Stream,  |
   | APB4 registers behind one configuration struct, interrupt    |
   +--------------------------------------------------------------+
   time base: 64-bit ticks of 3.125 ns, 1PPS discipline, odometer capture

   self-test injector: test telegram, 4 MHz carrier, split-output delta-sigma -> 15 DAC elements
   safety monitor: channel health -> vote mask, fault word, watchdog, safe state
```

## Features

- Three channel paths, each with ADC fault detection (early strobe, stuck bits, clipping,
  frozen word), DC removal, an fs/8 mixer without multipliers, and a 76-tap decimating FIR
  on two shared multipliers.
- Carrier recovery by squaring with a CORDIC phase detector, a PI loop on a 33-bit NCO,
  gear shift, an averaged lock detector, a slip flag that marks a sign change of the
  derotated signal between neighbouring pair sums of one bit, and a restart at the ends of a
  self-test.
- Symbol timing with the bit phase acquired from carrier reversals in parallel with the carrier
  loop, a crossing loop with interpolated crossings that steers the phase at the carrier loop's
  bit rate until carrier lock, and then a bit strobe slaved to the recovered carrier (exactly
  eight carrier cycles a bit), moved by the mean crossing and by an early-late gate over long
  windows. Its candidate is confirmed by the gate sums and the reversal estimate, and withdrawn
  by the gate, a move, a departure of the reference or a watch of the gate terms that catches a
  displaced strobe within a stated bound. Bit-boundary stamps are refined by the
  recovered carrier phase, with a configured carrier phase delay and crossing offset per
  channel, and each bit carries whether its stamp was formed under timing lock on a confirmed
  candidate.
- Framing with a two-error sync correlator, a 1,024-bit flywheel, confirmed and unconfirmed
  frame phases, CRC-32, a repeat check, a capture time-out on a bit gap, a fade or a restart,
  and a hold of the sync stamp's locked mark over the reversals that follow it.
- Repeat combining per channel (configured depth 1 to 8, off at the reset value): the coherent
  soft bits of the telegram's repeats are added by maximal ratio into an accumulator per bit
  position, turned to one polarity at each sync word and kept aligned through carrier slips by a
  step window with a correction of the accumulation. The framer decodes the combined bits beside
  the repeat's own and delivers the combined copy only when the single copy fails and the repeat
  carried the telegram itself (its own sync word, lock and open passage held, no restart, content
  within a set distance). Channels are never combined with each other, so the vote still rests on
  two independent channels, and a valid single copy outranks combined ones. Every record carries
  each member's depth.
- A 2-out-of-3 voter that accepts a telegram only from two identical CRC-valid copies,
  with a median-based join tolerance, content classification of self-test telegrams, a
  comparison of the members' locked stamps that leaves out or marks a stamp that disagrees, and a
  fused stamp formed from held locked stamps only, whose record says when it cannot be trusted.
- Field-profile passage estimation per channel and fused, with a stopped-train report. The
  centroid weights both flanks from the exit level.
- A disciplined time base with missing-pulse, outlier, re-seed and holdover handling,
  odometer capture, and latency compensation of every stamp.
- APB4 registers, shadowed configuration applied outside a passage, an eight-record
  buffer on a 64-bit AXI4-Stream with overflow and sequence numbers, and an interrupt.
- A self-test injector that sends a seeded test telegram on a synthesized 4 MHz carrier
  (offset up to ±5 kHz) through a second-order error-feedback modulator in split-output form,
  which drives 15 unit DAC elements with no output adder, and ramps the DAC's offset on and off
  one element at a time. It starts after a quiet time, aborts and retries on a held real field or an accepted
  real telegram, and passes a channel only on an exact CRC-valid copy.
- A safety monitor with per-channel health from ADC faults, lock losses and CRC failures in the
  channel's own passage, missing and disagreeing copies, disagreeing stamps and self-test results,
  health levels
  that leak per good telegram, a latched write-1-to-clear fault word whose ADC and strobe causes
  keep their bit through a clear while they persist, a watchdog on the delivered telegram
  records, passage and overdue checks, health masking of the vote, and a safe-state output.

The block is release 1.0, whose VERSION register reads major 1 and minor 0, with repeat combining
added. Every feature of the first release is built and every stated target of it was met on the
release 1.0 RTL. Repeat combining, the first feature of the later work, is built and passes its
unit and top-level tests, and its combiner is laid out with the other units, but it is not yet
signed off: its targets (combined-copy loss, reception at 6.2 dB, integrity) and its planted test
bugs have not been run, and the VERSION register still reads minor 0. The other later features are not built. The interface
specification (`doc/interface.rst`) describes the block as it is. The known-issues list
(`doc/known_issues.rst`) keeps the remaining weaknesses, each with the reason why it is neither
data corruption nor a hang, the figures not yet measured again on the current RTL, and the limits
of the verification.

## Layout

| Folder | Content |
| --- | --- |
| `rtl/` | RTL by unit, with `.f` file lists (`rtl/qf_top.f` for synthesis, `rtl/qf_sim.f` for simulation) |
| `dv/` | unit and top-level testbenches, models, stimulus generator, mutant scripts, coverage |
| `formal/` | formal proofs |
| `doc/` | specification (`interface.rst`), design notes, design review, known issues, test plan |
| `sw/` | register header `qf_regs.h` and its generator |
| `syn/` | constraints and layout settings |
| `tools/` | everything specific to the team's synthesis, layout and simulation tools, see `tools/README.rst` |

## Building and testing

The test command is:

```
make ci
```

It runs the checks of every landing: `make lint` (Verilator `-Wall` and slang on the shipped
build), `make elab` (the whole design read by synthesis, which refuses latches, loops, undriven
and multiply driven nets), `make test` (every unit and top-level test once, fixed seeds,
assertions on, random initial state), `make coverage-report` (lines, branches and cover points
over the unit tests and the top-level tests chosen for counting), `make mutants-ci` (every planted
test bug of the table) and `make formal` (every proof task in `formal/`). Each step ends with a
line `N passed, N failed`, and the test plan (`doc/test_plan.rst`) describes them.

A release adds `make targets`, which runs the release runs (`make release-tests`, the longer parts
of some scenes) and then the target measurements of the specification, and `make synth`,
`make pnr`, `make pnr-top` and `make gate` (see Synthesis and layout in `syn/README.rst`). The tools and their
versions are listed in `tools/README.rst`.

A clean-clone run of `.ci/run` with an empty HOME passed in 30 minutes (1,829 s) on 8 cores on
this tree, apart from the documents brought up to date with its figures.
Release 1.0 passed in 75 minutes (4,509 s) pinned to 2 cores (`taskset -c 6,7`) and in 47 minutes
(2,832 s) on 6 cores, side by side with other runs. The 2-core time was not measured again. The
39 tests added with repeat combining and the monitor fixes took 1,500 of the 7,213 seconds that
the tests of `make test` summed in the 8-core run.

## Measured results

Each figure below was measured by the make target named beside it. Figures from `make test`
come from its run on the committed tree, and so do the coverage, formal and planted test bug
figures of `make ci`. Synthesis, layout and target figures come from separate runs, as noted,
and are not repeated by `make ci`. The synthesis, gate-level and layout runs (`make synth`,
`make gate`, `make pnr`, `make pnr-top`) ran on the current RTL. The target parts ran on the
release 1.0 RTL and have not run again since repeat combining was added, so they describe release
1.0. At the reset configuration (depth 1) the block behaves as release 1.0 did, apart from the
monitor's overdue and leak timers, which now take a changed limit in the cycle it arrives, and a
1PPS pulse that is now taken whole when `pps_enable` is cleared after its decision cycle, and
every release 1.0 test passes again in `make test`.

| Result | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Lint of the shipped build, Verilator `-Wall` and slang | no warning | 2 passed, 0 failed | `make lint` |
| Elaboration by synthesis, chip rules | no latch, loop, undriven or multiply driven net | 1 passed, 0 failed | `make elab` |
| Unit and top-level tests, fixed seeds, assertions on, random initial state | every test passes | 209 tests (76 unit, 133 top-level), all passing | `make test` |
| Filter image rejection, ±1.5 MHz around 8 and 16 MHz | at least 60 dB | 75.9 dB worst | `make unit-frontend_fir` |
| Filter passband flatness to 1 MHz | within 0.1 dB | 0.0015 dB | `make unit-frontend_fir` |
| Carrier lock at 10 dB, -5, 0 and +5 kHz, 30 passages each | (part of acquisition) | 95th percentile 41 to 44 bits | `make unit-carrier_lock` |
| False lock loss or slip at 6.2 dB, ±5 kHz | none | none in 10,000 bits per offset (and in 50,000 run by hand) | `make unit-carrier_loss` |
| Carrier lock after a restart, 10 dB, from ±5 kHz to ∓5 kHz | (part of acquisition) | 32 of 32 restarts locked after 32 bits, as the model | `make unit-carrier_restart` |
| Slip flag false flags, locked, 12 dB and 6.2 dB, ±5 kHz | below 1 in 10⁵ bits | none in 100,000 locked bits at each | `make unit-carrier_quiet` |
| Slip detection, carrier steps of 100° to 170° at random places, 12 dB | within 5 points of the best within-bit detector (likelihood-ratio reference at the same false-flag rate) | 60.1% against 64.1% over 4,936 slips (−4.0 points) | `make carrier-slip-target` |
| Slips of 150° to 170° at least four samples from a boundary | 90% | 91.6% of 1,200 (reference 92.3%) | `make carrier-slip-target` |
| Slip flags on steps up to 45°, and on steps of 50° to 60° | none, and no more than the reference | 0 of 240, and 0 of 240 (reference 2) | `make carrier-slip-target` |
| Per-landing slip check, over 411 slips | within 8 points, 85% (the stated figures widened by twice the sampling spread) | −6.3 points, 90.8% | `make unit-carrier_slip` |
| Noise-free boundary stamps through front end, carrier recovery and symbol timing | within one tick | worst 0.61 tick over 5,496 locked stamps at 0 and ±5 kHz | `make unit-timing_chain_clean` |
| Noise-free stamps through the Q = 4 winding, 40 positions at 0 Hz and 5 at ±5 kHz | within one tick | worst 0.66 tick over 13,150 stamps | `make unit-timing_chain_winding_exact` |
| Boundary stamps at 12 dB, ±5 kHz, through the same chain | 25 ns RMS | 3.74 and 3.88 ns RMS, no locked stamp a candidate off | `make unit-timing_chain_noise` |
| Stamp candidate errors at 12 dB, ±5 kHz | none over 20,000 locked stamps | none over 23,122 locked stamps | `make unit-timing_chain_slip` |
| Stamp candidate errors through the Q = 4 winding at 12 dB, ±5 kHz | none | none over 831 and 853 locked stamps (4.03 and 3.61 ns RMS) | `make unit-timing_chain_winding` |
| Carrier lock, timing lock and sync at 10 dB from onset, through the same chain | 95% within 96 bits | 160 of 160 passages, 95th percentile 88.8 bits | `make unit-timing_chain_lock` |
| Timing lock and bit errors at 6.2 dB, ±5 kHz, 8,000 bits | no lock loss, Pb at most 10⁻², no locked stamp a candidate off | lock held, Pb 4.90·10⁻³ at +5 kHz and 7.68·10⁻³ at -5 kHz (carrier lock at bit 997), none of 7,642 and 6,911 locked stamps a candidate off | `make unit-timing_chain_hold` |
| Sync stamp at 12 dB, ±5 kHz, carrier phase noise on, at the top level | 25 ns RMS over 200 telegrams | 2.56 ns RMS (five parts of 40: 3.02, 2.75, 2.28, 2.45, 2.25 ns) | `make top-targets_stamp.0` to `.4`, `make targets-total` |
| Noise-free sync stamp at the top level | within one tick | worst 0.50 tick over 40 telegrams | `make top-targets_stamp_exact.0`, `.1` |
| Sync stamp through the tuned Q = 4 winding | 25 ns RMS, and one tick noise-free | 2.79 ns RMS over 200 telegrams, worst 0.61 tick noise-free | `make top-targets_stamp_winding.0` to `.4`, `_exact.0`, `.1`, `make targets-total` |
| The same with one channel disabled, fused stamp a mean of two | 25 ns RMS | 7.30 ns RMS over 200 telegrams (see the known-issues list for parts 2 and 4) | `make top-targets_stamp_winding_masked.0` to `.4`, `make targets-total` |
| Noise-free 180° carrier steps 4, 8 and 12 samples into a bit, ±5 kHz | one differential error, no lost bit | one disagreeing bit per stepped copy, every later copy valid, stamps on their candidate | `make top-flow_phase_step_bits.plus`, `.minus` |
| Carrier steps of 180° at 12 dB at the top level | one differential error and no lost bit | 100 of 100 steps, each followed by a valid copy, later stamps 3.78 ns RMS with none off its candidate | `make top-targets_slip.0` to `.4`, `make targets-total` |
| Locked sync stamps against the true boundary, one channel at 6.2 dB, and 12 dB over 20 telegrams | none a candidate off | none off, and every trusted fused stamp on its candidate | `make top-stamp_truth_weak.long0` to `.long5`, `top-stamp_truth.long_plus`, `.long_minus`, `top-stamp_truth_masked.long` |
| Watch of a confirmed candidate after a displacement of the slaved strobe (double-precision model, ±5 kHz) | the locked mark cleared within the stated bound | none beyond 128 reversals; clear a median of about 33 bits and at most 126 bits after the first stamp off at 6.2 dB, 181 bits (91 reversals) through the Q = 4 winding; false withdrawals 3.6 per 10⁵ locked bits at 6.2 dB, 2.2 through the winding, none at 10 and 12 dB | `make timing-strobe-study` |
| Carrier-only ramps of 180° through the front end, carrier recovery and symbol timing, ±5 kHz | no locked stamp a candidate off beyond the watch bound | none over 104 ramps at 12 dB and 116 at 6.2 dB; clear a median of 32 to 38 bits and at most 97 bits after the first stamp off | `make unit-timing_chain_ramp.plus0` to `.minus1`, `unit-timing_chain_ramp_weak.plus0` to `.minus3`, `.fast` (all but `.plus0`, `.minus0` and `.fast` of each in `make release-tests`) |
| Noise, slip, lock and hold cases of the chain on the low-pass path with `step_shift` 2, as a block with a winding on its other channels runs it | the limits of the `step_shift` 1 cases | all pass; the 12 dB and 10 dB figures equal those of `step_shift` 1, and at 6.2 dB and +5 kHz timing lock came at bit 2,483 instead of 245 (see the known-issues list) | `make unit-timing_chain_noise_step2`, `_slip_step2`, `_lock_step2`, `_hold_step2` (in `make release-tests`) |
| Carrier ramps of one channel at the top level, 12 dB, ±5 kHz, 16 telegrams per part | no held stamp and no trusted fused stamp a candidate off, fused stamp 25 ns RMS | none; 18 records with a stamp a candidate off in the four three-channel parts, none held, 8 left out of the fused stamp by the other two channels; trusted fused stamps 2.0 to 3.0 ns RMS per part; stamp levels, FaultStamp and the stamp counts as the model | `make top-stamp_compare.plus0` to `.minus1`, `_masked`, `_pair`, `_clean` (all but `.plus0`, `.minus0` and `_clean` in `make release-tests`) |
| A 135° carrier ramp over one bit on all three channels, 48 bits before a sync word | no trusted fused stamp off | the record after the ramp is untrusted with every member pre-lock, and no held stamp is off | `make top-stamp_truth_ramp.plus`, `.minus` |
| Acquisition at 10 dB at the top level | 95% of 200 passages within 96 bits | 199 of 200 passages (99.5%) | `make top-targets_acquisition.0` to `.7`, `make targets-total` |
| Implementation loss at Pb = 10⁻², 50,592 bits per channel | Pb at most 10⁻² at 6.2 dB, no copy with a bit slip | 5.18·10⁻³, 4.96·10⁻³ and 5.14·10⁻³ on channels 0, 1 and 2, no copy lost, no slipped copy | `make top-targets_loss.0` to `.8`, `make targets-total` |
| Passage centre, 40 to 400 km/h at 12 dB | 0.5% of contact RMS | 0.150% RMS over 100 passages (25 parts, 0.047% to 0.263% each) | `make top-targets_centre.0` to `.24`, `make targets-total` |
| Self-test modulator in-band SNR, 3 to 5 MHz | order-2 shaping | 70.6 dB at amplitude 4,096 and 86.0 dB at 24,575, within 0.1 dB of the prediction | `make unit-dsm` |
| First and last envelope samples of a self-test with the offset ramp (80 cycles a step) | no rise above the steady envelope (design review SR-7) | no first or last sample above the steady envelope on three DAC and coupler models (at most 0.68 dB below it), against up to 3.24 dB above it without the ramp | `make unit-dsm` |
| Combined copies of two repeats at 6.2 dB, ±5 kHz, double-precision model | Pb at most 2.8·10⁻⁴, the model 0.3 dB inside | Pb 7.9·10⁻⁵ over 709,280 bits, the limit reached at 5.52 dB per repeat (0.38 dB inside); the RTL target part has not run | `make combine-model` |
| Reception at 6.2 dB, depth 4, six telegrams, double-precision model | 95% of 100 passages | 100 of 100, and 8 of 100 on single copies alone; the RTL target part has not run | `make combine-model` |
| Repeat combining at the top level, one or more tests per design-review finding | every test passes, no record of content not sent within its members' repeats | all pass: an accepted record at 6.2 dB on every channel with combined members, no record after field exit or a self-test, none vouched by one channel, content switches without a wrong record or content fault, carrier steps corrected as stated | `make top-combine_weak.plus` and the other `top-combine_*` tests, `top-flow_random.8` |
| Combiner and framer-combiner chain against the bit-true model | every combined bit, completion and status field | all 19 tests pass | `make unit-combiner`, `unit-combiner_*`, `unit-comb_chain`, `unit-comb_chain_*` |
| Formal proofs | | bank hold proved by induction at depth 4, and record order, record stream and vote agreement hold to bounded depths 16, 24 and 40 (vote data narrowed to 8 bits), 8 of 8 tasks | `make formal` |
| Planted test bugs | 30, at most two waived | 46 rows: 37 killed, 8 proved equivalent, 1 waived; no rows drawn yet on the combiner or the lines that combining changed | `make mutants-ci` |
| Full-design synthesis, slow corner | 320 MHz | 334,970 cells, +207 ps estimated slack after layout; on ideal clocks one endpoint misses by 16.9 ps (a ripple chain in the channel 2 slip detector, which its unit's layout meets by +633.8 ps), see `syn/README.rst` (release 1.0 RTL: 294,808 cells, +171 ps and +52.1 ps) | `make synth` |
| Synthesized netlist from X through reset, and top-level tests on it | every control output known after reset, one top-level test passes | 60 of 60 checks, every control output known from the first cycle after reset; `regs_reset`, `regs_access` and `flow_first_cycle` pass on the netlist | `make gate` |
| Line and branch coverage | 90% | 98.4% of lines and 97.4% of branches over the unit tests and the top-level tests chosen for counting, 58 of 58 cover points hit (47 of the test plan and 11 of the formal harnesses) | `make coverage` |
| Layout unit by unit, WC and BC corners, and equivalence of each routed netlist | no violation, no negative slack, equal to the RTL | all 13 units (the combiner and the glue included) routed with no DRC, slew or capacitance violation and positive setup, hold, recovery and removal slack at both corners against budgets that chain between units (worst setup +133.8 ps WC in the voter, worst hold +5.6 ps BC in the front end), each proved equal to the current RTL from reset. The per-unit table and the budgets are in `syn/README.rst` | `make pnr` |
| Paths across unit borders and the synchronized reset, on the assembled routed units | no negative slack at WC or BC | 33,691 border paths and 33,359 reset pins: setup +592.5 ps WC, hold +16.0 ps BC, recovery +1,638.4 ps WC, removal +60.8 ps BC, with the top-level allowances as uncertainty and no top-level layout | `make pnr-top` |

The layout runs unit by unit from one configuration and one constraint file, because the full
design has about 335,000 cells (`syn/README.rst`). The port budgets of the units chain, so that a
path between two units is timed by the two unit runs together, given stated allowances for the
top-level clock skew, routes and reset tree, which the top-level layout must keep. The top level
itself is not laid out. The equivalence proofs treat an unknown value of the RTL as any value,
from a reset of two cycles.
