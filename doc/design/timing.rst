Symbol timing
=============

The symbol timing unit (``qf_symbol_timing``, one per channel) finds the bit boundaries in the
derotated baseband from the carrier recovery, integrates each bit into a soft value and stamps
the boundary that opens it. The bit phase is acquired from the reversals of the carrier, which
show whatever the carrier phase, so acquisition runs while the carrier loop pulls in. A crossing
loop then places the boundary to about a sixteenth of a sample from the zero crossings. Once the
carrier loop is locked and timing lock holds with its tracking gain, the strobe is slaved to the
recovered carrier and an early-late gate confirms its candidate. The stamp is refined by the
recovered carrier phase, because every boundary lies on a positive-going zero crossing of the
transponder's carrier. The refinement is a constant multiply and a wrap, with no search.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``qf_symbol_timing``
     - Sample schedule, crossing detection and division, bit phase and loop, handover,
       integrate-and-dump, bit output
   * - ``qf_st_acquire``
     - Reversal detector, reversal sum against the bit phase, its angle and length
   * - ``qf_st_phase``
     - Carrier phase of the sample before the anchor, from the window's mean reference and
       residual angle, smoothed across bits with the mean reference step. The residual angle is
       divided by the shared ``qf_divider``.
   * - ``qf_st_refine``
     - Delay and crossing-offset terms from the channel configuration, averaged boundary
       phase, candidate choice and stamp
   * - ``qf_st_quality``
     - Quality windows and their mean through the shared ``qf_divider``, lock entry and exit,
       gear and lock-loss count
   * - ``qf_st_strobe``
     - Mean reference step, slaved strobe, confirmation and move windows with the early-late
       gate, departure of the reference, watch of the confirmed candidate and watch count

Every ``ref_i.valid`` starts a fixed schedule of 17 cycles, one register stage per step, so
no step holds more than one adder. Samples must therefore arrive at least 18 cycles apart
(they arrive every 40). The schedule is:

.. list-table::
   :header-rows: 1

   * - Cycle after ``ref_i.valid``
     - Work
   * - 1
     - Sample step, magnitudes, expected position, integrate-and-dump, bit output, start of the
       stamp refinement when the sample opens a bit
   * - 2
     - Step magnitude, threshold, divisor
   * - 3 to 8
     - Crossing decision, running amplitude, six shift-subtract steps
   * - 9 to 10
     - Crossing error, window tests
   * - 11 to 16
     - Proportional term, correction by the mean reference step and its clamp, advance
   * - 17
     - Bit phase update, strobe for the next sample, handover and reacquisition

Bit phase and crossings
-----------------------

The bit phase counts 1/16-sample units (256 per bit) with 24 fraction bits. It advances by
16 units per sample less the loop correction, and the bit strobe falls on the sample at which
it wraps. That sample opens the new bit, and it is called the anchor below. The correction is
clamped to ±15 units per sample, so the counter repeats a sample (advance near 0) or skips one
(advance near 2) but never runs backwards.

A zero crossing is a sign change of ``ref_i.i`` between two samples whose step is larger than
the running mean of \|``ref_i.i``\| shifted right by ``step_shift``. The running mean follows
each sample with a weight of 1/16. The crossing is placed at ``|r[n-1]| / (|r[n-1]| + |r[n]|)``
of the sample interval by a six-step restoring division, rounded to 1/16 sample. Its error
against the expected boundary is ``e = q + f - 16`` in 1/16-sample units, where ``q`` is the
bit phase at sample n read as a signed value and ``f`` the crossing fraction. Positive
``e`` means the crossing came late.

Acquisition and loop
--------------------

Acquisition does not use the crossings. Before the carrier loop has pulled in, the derotated
real part crosses zero wherever the reference happens to lie, and a histogram of those crossings
could not start before carrier lock (about 42 bits after onset at 10 dB). ``qf_st_acquire``
instead marks reversals with the sign of ``Re{x[n]·conj(x[n-8])}``, the product of samples
half a bit apart. The product is negative for the half bit after each reversal whatever the
carrier phase, and the slowly moving derotation turns it by very little over eight samples. The
sign, taken as ±1, is summed against the bit phase as a complex phasor with a leak of
2^-``acquire_shift`` per sample. Over the preamble the sum points a quarter bit past the
boundary. Over random data it keeps that direction at about half the length, because only the
ones reverse.

The unit works once per sample, in its own 14 steps:

.. list-table::
   :header-rows: 1

   * - Cycle after ``ref_i.valid``
     - Work
   * - 0
     - Delay line of eight samples, CORDIC loaded with the sum as it stood before this sample
   * - 1 and 2
     - ``i[n]·i[n-8]`` and ``q[n]·q[n-8]`` on one shared multiplier
   * - 3 to 6
     - Sign of the sum of products, leak, phasor from a 17-entry quarter-wave table, new sum
   * - 1 to 12
     - Twelve CORDIC steps, one shift-add per step
   * - 13 and 14
     - Length scaled by 0.6074 with shifts, threshold test, boundary position and agreement

While the unit is in acquisition the bit phase runs free at 16 units per sample. When the
length of the sum reaches ``acquire_thresh`` (in 1/256 of full scale), the symbol timing takes
the boundary position, the angle less a quarter bit, in the step-16 advance of that sample.
A shift of one sample or more goes to the nearest boundary. A later shift strobes the sample
when it carries the bit phase past a whole bit, keeping the bit phase within that first sample for
the stamp's coarse phase, and an earlier one drops the running bit only
when it goes back across the last strobe, because that bit is then the tail of the bit already
output. The bit count is therefore kept through a reacquisition inside a telegram, where the
free-running phase drifts by 32 units per 100 bits at 5 kHz. A smaller shift moves the strobe
by at most one sample, as the loop does, so the running bit is kept. At the handover the sum is
set to its length on the imaginary axis, which is the same vector seen from the new bit phase.

The sum keeps running after the handover, against the loop's bit phase. A reacquisition (a bad
first window, a lock loss or ``restart_i``) therefore takes the estimate at the next sample when
the sum is still long enough, and the shift is then small, so no bit is lost. ``restart_i``
also clears the sum, because the next field comes from another source. On noise alone the sum
stays short, so the unit stays in acquisition and forms no quality window. A
``hist_crossings`` of zero skips acquisition.

The reset values were chosen with ``make timing-acquisition-study`` (see Acquisition time). A
leak of 2^-8 averages over about 16 bits, and the threshold of 48 (0.1875 of full scale) lies
below the length that random data gives at 10 dB, so a reacquisition inside a telegram also
ends. A first choice of 2^-7 and 0.375 met the preamble equally well, but inside a telegram at
10 dB half of the channels took 100 bits or more to hand over, and after a lock loss the unit
could have stayed in acquisition for the rest of the passage. With the reset values the
handover comes 9.0 bits after onset in half of the channels and within 12.8 bits in 95%. On
noise alone the length passed the threshold 3 times in 540,000 bits, and no lock followed.

From then on the crossing loop runs on every crossing within ±``window_half`` of the expected
boundary. The proportional term is ``e >> kp_shift`` units, applied once. The loop does not
integrate the crossing error. Every sample advances the bit phase by 16 units plus the mean
reference step of the carrier loop, averaged with a weight of 2^-8 per sample, less the
correction. A bit is exactly eight carrier cycles, so that step carries the ±1,250 ppm bit-rate
offset. An integrator of the
crossing error random-walked off at 6.2 dB before carrier lock (design review TR-13), so
``ki_acq_shift`` and ``ki_trk_shift`` are no longer used. The acquisition gain applies until lock
has been held for ``gear_hold`` bits, and the tracking gain applies after that until lock is
lost. Note that the window applies from the
moment of the handover, not only once locked, because a false crossing far from
the boundary would otherwise throw the loop by up to 15 units at 10 dB.

Soft bit
--------

The real parts of the samples from one anchor up to the sample before the next anchor are
summed. The soft bit is that sum shifted right by four (arithmetic) and saturated to
±32,767, so a bit of 16 samples carries the mean of its real part. A bit lasts 15 to 17
samples in tracking.

Quality and lock
----------------

Every crossing within ±2·``window_half`` of the expected boundary enters the quality window, which
is 2^``quality_window_log2`` bits long and starts at the handover. At its end the shared
``qf_divider`` (16 steps, 18 cycles in all) forms ``quality = floor(16 · Σ|e| / N)``, the mean
absolute crossing error in 1/256-sample units. A quotient that would not fit in 16 bits, and a
window with no crossing, read as 0xFFFF, and the divider then runs on 0 / 1 so that the latency is
the same. The wider quality window keeps a lost loop visible. With a narrow loop window a lost loop
would still see small errors from noise crossings.

Lock is declared after ``lock_hold`` good windows in a row, a window being good when
``quality < lock_thresh``. While unlocked, a bad window that follows another bad window (or the
handover) returns the unit to acquisition, unless its quality is below ``reacquire_thresh``. A bad
window that follows a good one only resets the count of good windows. At 10 dB about one window in
eight reads bad although the phase is right, and restarting the histogram on such a window cost a
whole acquisition. ``reacquire_thresh`` is reset to the lock threshold, which keeps that rule as it
was. With the earlier crossing histogram, a value of 448 left the histogram on a phase taken from
noise before carrier lock and cut the 10 dB acquisition of ``unit-timing_chain_lock`` from 97 to 63
of 100 passages.

Once locked, the quality windows no longer decide. At 6.2 dB the mean crossing error of a
locked window (median about 320) overlaps that of noise (about 388), so any exit on a few bad
windows loses lock several times per telegram, as the earlier rule of ``2 · lock_hold`` bad
windows did. The count of far crossings separates the two far better, because a locked loop
at 6.2 dB has both fewer crossings in the span and more of them near the boundary. The unit
counts the measured crossings with ``|e| > exit_far`` over exit windows of
2^``exit_window_log2`` bits that start with the lock, and drops lock after ``exit_hold`` bad exit
windows in a row, a window being bad when it holds ``exit_thresh`` or more far crossings. The
count needs one counter and one compare, and the divider stays with the quality windows. A lock
loss pulses ``ev_lock_loss``, increments ``lock_loss_count`` (saturating) and returns the unit to
acquisition.

Lock margin
~~~~~~~~~~~

The thresholds come from the double-precision loop model run with the front end's own
decimation filter, the RTL's loop gains and the RTL's lock decision, so that every loss
returns to acquisition as it does in the RTL. ``make timing-lock-study`` runs 20 passages of
three channels over 2,000 bits at 6.2, 10 and 12 dB with ±5 kHz at random, four passages at
each of +5 and -5 kHz over the 26,000 bits of a loss-target part, and noise alone. Noise alone
is run once with the histogram free to restart, for false locks, and once with it never
restarted, for the far count of a loop that chases noise. A window is on track when the loop's
boundary is within 0.75 sample of the true one.

.. list-table:: Far crossings (beyond one sample) per exit window of 256 bits
   :header-rows: 1

   * - Input
     - Exit windows
     - Mean
     - Sigma
     - Worst
     - Margin to 180
   * - 6.2 dB on track
     - 795
     - 118.6
     - 12.2
     - 165
     - 5.0 sigma
   * - 10 dB on track
     - 360
     - 40.8
     - 6.7
     - 60
     - 20.9 sigma
   * - Noise alone
     - 420
     - 230.7
     - 12.9
     - 198 (least)
     - 3.9 sigma

With an exit threshold of 180 a loop on track at 6.2 dB is five standard deviations from a
false exit in any one window, and noise alone is 3.9 below it. A noise window that reads good
only delays the drop by one exit window. The study measured the drop at most 441 bits after the
field ended (bound 512). In the loss-target parts of the model every lock loss came with the
loop more than 0.75 sample off the true boundary (4 losses in 519,244 locked bits), so the exit
rule itself caused none. The far count does not see a loop that has walked off track while the
signal is present, because the crossings in the span are then few. Such a walk ended in a bit
slip, and it was the main loss at 6.2 dB while the crossing loop had a frequency integrator (see
below). The model's loop walked more often than the RTL's, and a smaller integral gain in tracking
(``ki_trk_shift`` 14), which halved the walks in the model, made the RTL far worse (bit error rate
13% at +5 kHz in ``unit-timing_chain_hold``), so the model was not used to choose loop gains.

The entry rule is unchanged, so acquisition at 10 dB is as before. It is the weak part at
6.2 dB. Two good windows in a row are rare there (88% of windows on track read bad), so the
first lock came after a median of 1,911 bits in the model and after 800 to 3,500 bits in
``unit-timing_chain_hold``, and the first telegrams of a loss-target part are lost.

.. list-table:: Loss target with the crossing loop's former frequency integrator (``make top-targets_loss.0`` to ``.8``, then ``make targets-total``)
   :header-rows: 1

   * - Channel
     - Pb
     - Copies lost
     - Copies with a bit slip
   * - 0
     - 1.90·10⁻² (959 / 50,592)
     - 3 of 54
     - 2
   * - 1
     - 1.29·10⁻² (652 / 50,592)
     - 2 of 53
     - 1
   * - 2
     - 4.18·10⁻² (2,114 / 50,592)
     - 4 of 55
     - 6

No part lost timing lock and every channel reached its 50,592 bits, but the target was missed.
Nine of the 153 counted copies carried 106 to 480 bit errors each, because the tracking loop
walked off and slipped a bit while locked. The other 144 copies gave 806 errors in 142,848 bits
(5.6·10⁻³). With the reversal-sum acquisition and its assist, lock came within the first
telegram. With the crossing histogram alone, one to 13 telegrams per part were lost before the
first lock, and the same kind of slip was seen.

Two remedies for the walk were tried and not kept. Tracking gains of 3/13, 5/13 and 4/14
(``kp_trk_shift``/``ki_trk_shift``) in place of 4/13 gave no consistent gain in
``unit-timing_chain_hold``. Taking the bit phase again from the reversal sum, without a lock loss
and without clearing the bit-rate integrator, whenever the mean window quality over an exit
window reached 360, cut the error rate of a 50,000-bit chain run from 2.7·10⁻² to 6.6·10⁻³
(+5 kHz) and from 2.3·10⁻² to 9.2·10⁻³ (-5 kHz), but the loss target still had nine slipped
copies (2.6·10⁻², 1.4·10⁻² and 2.8·10⁻² on the three channels).

The walk went away when the crossing loop took its bit rate from the carrier loop instead of an
integrator and the strobe was slaved to the recovered carrier once both loops are locked. On the
current RTL ``make top-targets_loss.0`` to ``.8`` with ``make targets-total`` gave Pb 5.18·10⁻³,
4.96·10⁻³ and 5.14·10⁻³ on channels 0, 1 and 2, with no copy lost and no copy with a bit slip,
as the known-issues list states.

Acquisition time
----------------

``make timing-acquisition-study`` runs the loops in double precision from field onset: the
project's stimulus generator, the bit-true front-end model, the carrier loop model with the
hardware's lock windows, and the symbol timing model of ``dv/model/timing_model.cpp``. The
passages are drawn as the top-level acquisition target draws them (three channels, onset 20 to
22 µs after reset, the default anti-alias path), 100 at each of -5, 0 and +5 kHz at 10 dB, and
each channel is decoded differentially and searched for the sync word as the framer does. The
same 300 passages run with three acquisitions: the crossing histogram that this design
replaces, the reversal estimate, and the reversal estimate with the lock assist described
below.

.. list-table::
   :header-rows: 1

   * - Acquisition
     - Handover, median and 95%
     - Timing lock, 95%
     - Both locks within 96 bits
     - Three channels, locks alone
     - All three within 96 bits, channels and passages
   * - Crossing histogram
     - none
     - 83.6 bits
     - 864 of 900 (96.0%)
     - 88.5%
     - 854 (94.9%), 257 of 300
   * - Reversal estimate
     - 9.0 and 12.8 bits
     - 57.6 bits
     - 889 of 900 (98.8%)
     - 96.4%
     - 881 (97.9%), 281 of 300
   * - Reversal estimate and lock assist
     - 9.0 and 12.8 bits
     - 38.6 bits
     - 900 of 900 (100%)
     - 100%
     - 891 (99.0%), 291 of 300

The model takes the lock entry and reacquisition rules of the RTL, including
``reacquire_thresh``, which keeps the unit out of acquisition after a bad window that reads
below it. Its exit rule is still two bad windows in a row, which seldom acts within the first
96 bits. The carrier locks at 38.0 bits in 95% of the channels in the model, against 43.7 bits
in the RTL chain. In 8 to 10 channels of each run the model's carrier loop lost the phase for a
few bits inside the sync word, so the sync was missed although both loops had locked. That
happens equally with every acquisition, and the RTL runs show no such miss, so the
three-channel share on the two locks is the figure that the acquisition must raise to 95%.

The reversal estimate alone leaves little margin (96.4% on the locks, 93.7% of the passages
with the model's sync misses). At 10 dB about one quality window in eight reads bad with the
phase right, so two good windows in a row still take 32 to 64 bits after the handover. The lock
assist therefore declares lock on a single good window while the reversal estimate agrees with
the loop (the ``agree`` output of ``qf_st_acquire``, asserted while the sum is at least
``acquire_thresh`` long and its boundary lies within one sample of the loop's). The rule is
part of ``qf_st_quality``. On noise alone the study ran 270 channels of 2,000 bits with 3
handovers and no timing lock.

At the top level ``make top-targets_acquisition.0`` to ``.7`` acquired 199 of 200 passages
(99.5 %) on the current RTL, as the known-issues list states. An earlier RTL acquired 200 of 200,
with the 95th percentile of timing lock between 27.9 and 41.9 bits per part and that of carrier
lock between 37.9 and 38.1 bits.

The study also enters 300 passages inside a telegram, with no preamble, and runs 300 bits. Only
the locks are judged there, because the first sync is not on air.

.. list-table::
   :header-rows: 1

   * - Acquisition
     - Both locks within 96 bits
     - Timing lock, median and 95%
   * - Crossing histogram
     - 623 of 900 (69.2%), some channels not within 300 bits
     - 76.6 and 189.6 bits
   * - Reversal estimate
     - 720 of 900 (80.0%)
     - 62.6 and 142.6 bits
   * - Reversal estimate and lock assist
     - 869 of 900 (96.6%)
     - 46.6 and 92.6 bits

Slaved strobe
-------------

Once the carrier loop reports lock and timing lock has held with its tracking gain,
``qf_st_strobe`` slaves the strobe to the recovered carrier. Every sample then advances the bit
phase by 16 units plus the change of the reference phase divided by 2,048, so a bit is exactly
eight recovered carrier cycles, and the crossing loop no longer acts. At slaving the strobe moves
onto the nearest candidate of the stamp's grid, which is less than half a sample away.

A confirmation window of 2^``confirm_window_log2`` bits moves the strobe by one sample when the
mean crossing lies half a sample or more away, and move windows of 2^``move_window_log2`` bits
follow. A move window sums an early and a late gate term at every boundary between bits of opposite
sign and moves the strobe by one candidate when a sum reaches ``move_margin``/64 of the running
amplitude per counted reversal. The candidate is confirmed when both gate sums lie eight running
amplitudes below zero while the reversal estimate lies within two samples of the strobe, and only a
bit stamped on a confirmed candidate under timing lock carries ``bit_o.locked``. A move, a gate sum
that rises to eight running amplitudes, a departure of the reference by a quarter sample within two
bits, the watch below, a release or a restart withdraws the confirmation. A drop of carrier lock
releases the strobe, and the crossing loop takes it from where it stands. The interface
specification (Symbol timing, Slaved strobe) states the rules with the measured false moves and
confirmation times.

The margin product (``window_margin_q`` times ``amp_sum_q``) is formed from the two 4-bit halves
of the margin, which are added one cycle later, and the window is decided one step after that.
This keeps the product off the worst paths of the unit.

Watch of the confirmed candidate
--------------------------------

The gate's move window starts its sums from zero, so a strobe displaced late in a window takes up
to a window to withdraw. The watch keeps two further sums of the same gate terms while the
candidate is confirmed, each floored at zero and reduced by ``watch_margin`` per counted
reversal, and withdraws the confirmation when either reaches 2^``watch_log2``/4 running means.
On the right candidate both terms are negative on average, so the sums stay near zero, while a
strobe a sample off turns one term positive and its sum climbs to the limit in about 20 counted
reversals. Blocks of counted reversals judged against zero were tried first and withdrew a
correct confirmation about 120 times per 10^5 locked bits at 6.2 dB, against 3.6 for the floored
sums. The terms are taken at the decide step of a counted reversal on a confirmed candidate, and
the margin product is formed in two nibbles over two steps, so the decision falls at the shift
step, after the gate's own rules and a move at that strobe, which act first. Both signs of each
gate sum are registered a cycle ahead, and the bit's sign only selects between them, which took
the gate sums off the worst paths of the unit.

Boundary stamp
--------------

The time base is sampled in the cycle in which ``ref_i.valid`` of the anchor is asserted
(``T``). The stamp of the boundary that opens the bit is ``T + offset``, where the offset (in
ticks, from -177 to +140 before the whole samples of ``crossing_offset``) places the boundary
relative to the group-delay centre of the anchor sample. ``LatBoundary`` is the time from that
centre to ``ref_i.valid`` of the same sample:

``LatBoundary = LatFrontEnd + LatCarrier + CyclesPerAdcSample · (FirTaps - 1) / 2``

which is 411 cycles with 15, 21 and 76. The antenna-plane time is then
``stamp - LatBoundary - analog_delay``, converted at one tick per cycle.

The offset is derived as follows. Output n of the front end has its group-delay centre at ADC
sample ``kc = 4n + 3 - (FirTaps - 1)/2``, at ADC time ``tc = T - LatBoundary``. With the carrier
at the ADC written as ``sin(φ(t))``, the mixer gives the baseband phase
``ψ = φ(tc) - π/2 - π·kc/4``, and the carrier recovery reports ``ψ`` modulo π as
``ref_i.phase`` (65536 = 2π). Modulo π the term ``π·4n/4 = nπ`` drops out, so

``φ(tc) = ψ + π/2 + π·(3 - (FirTaps - 1)/2)/4  (mod π)``.

The transponder's carrier is zero at the antenna-plane boundary. At the ADC the envelope is
late by ``τg`` (``analog_delay``) and the carrier phase by ``τp`` (``phase_delay``), so the
boundary reaches the ADC where ``φ`` equals ``ω·(τg - τp)`` modulo π (ω = π/40 per tick).
The candidates, in phase units of 2^15 per sample (one sample is 40 ticks, half a carrier
period), lie at ``D - P - C0`` modulo 2^15 from ``tc``, where

* ``P`` is ``ref_i.phase[14:0]``,
* ``D = (analog_delay - phase_delay) · 4096/5``, a constant multiply built as
  ``768 · (1 + 2^-4)(1 + 2^-8)(1 + 2^-16)`` over four register stages and rounded,
* ``C0 = (2^14 + (7 - FirTaps) · 2^12) mod 2^15``, 28,672 for 76 taps.

The crossings give ``-p`` units from ``tc``, where ``p`` is the integer bit phase at the
anchor (0 to 31), that is ``-p · 2^11`` phase units. The configured ``crossing_offset`` is
added to that before the choice. It is converted to phase units as
``X = round(crossing_offset · 4096/5)`` by the same constant multiply as ``D`` and split into
whole samples ``W = floor(X / 2^15)`` and a fraction ``F = X mod 2^15``. The crossing estimate
is then ``c = F - p · 2^11``. The whole samples are added to the anchor time, 40 ticks each, in
the cycle in which the refinement starts, so no adder is chained.

The candidate is not chosen from ``c`` itself. At 12 dB the loop's bit phase wanders by about
4.4 ticks RMS in tracking and more with the acquisition gains, and a single estimate reached
20 to 27 ticks now and then, which picked a neighbouring candidate. The unit therefore averages
the boundary phase over many bits. Because a bit is exactly 16 half periods of the transponder's
carrier, the boundary keeps its place among those 16 half periods for the whole passage. The
refinement places each estimate on that count as

``v = (n + W - w) · 2^15 + c - G - 2^10  (mod 2^19)``

where ``n`` is the index of the anchor sample modulo 16 (a free-running count of ``ref_i.valid``),
``G = (D - P - C0) mod 2^15`` is the nearest grid position and ``w`` counts the wraps of ``G``
modulo 16. A step of ``G`` by more than a quarter period between two bits is read as a wrap. The
``2^10`` removes the half unit by which the truncated bit phase ``p`` overstates the estimate.
The average ``a`` of ``v`` is a growing mean, ``a += (v - a) · 2^-k`` with ``k`` the largest
power of two not above the number of bits since the restart, so it is the plain mean of the
first bits and settles to a gain of 1/128 after 128 bits. It restarts at the handover and
when ``analog_delay``, ``phase_delay`` or ``crossing_offset`` changes, because the
grid then moves under it.

The estimate is then moved onto the average, ``c' = c + (a - v)``, with the move limited to two
samples (80 ticks). The refinement takes ``d = (G - c') mod 2^15`` as a signed value in
[-2^14, 2^14), which is the candidate nearest the averaged boundary phase, and forms
``R = c' + d`` and ``offset = floor((5R + 2^11) / 2^12) + 40·W`` ticks. The rounded part lies
between -177 and +140 ticks. The refinement takes 13 cycles after the phase estimate.

The configuration terms ``D``, ``F`` and ``40·W`` are formed continuously over six register
stages and sampled when the refinement starts.

``P`` is the carrier phase of the sample before the anchor, estimated by ``qf_st_phase``.
The reference phase alone is not good enough, because the carrier loop's phase detector ignores
amplitude and is kicked by every reversal when the carrier is offset. Through the real front
end and carrier recovery that kick moved noise-free stamps by up to 1.5 ticks at ±5 kHz. The
estimate uses the eight samples from three to ten before the sample ahead of the anchor, which
lie clear of both the reversal at the anchor and the one a bit earlier. It adds three terms
(all modulo 2^15):

* the mean reference phase of the window,
* the mean residual angle ``Σ q·sgn(i) / Σ |i|``, scaled by 10430 (65536/2π) and divided by
  ``qf_divider`` in 12 cycles, which is the carrier's own phase against the reference,
* 13/32 of the mean reference step per bit (see below), which carries the estimate from the
  window centre, 6.5 samples back, to the sample before the anchor.

The residual is clamped to ±4095 units (22.5°). A quotient of 4096 or more, or an empty window,
is detected before the divide, and the divider is then given 4095 over one, so that the clamped
value comes out with the usual latency. One sample is exactly π of carrier, so the grid modulo
one sample is the same for every sample.

Eight samples are too few at 12 dB. Their estimate scatters by about 3 ticks RMS. The estimate
is therefore smoothed across bits. From one anchor to the next the smoothed phase advances by
the mean step of the window's reference phase, and each new eight-sample estimate then pulls it
a quarter of the way (``TrackShift`` = 2). The mean step is a growing mean over up to 32 bits,
restarted at each handover so that the carrier loop's pull-in is forgotten by the time timing
lock is declared. The first estimate after reset is taken as it is.

Note that neither the prediction nor the carry to the anchor uses a single reference sample or
the slope inside the window. At 12 dB the carrier loop's reference wanders against the carrier
by 759 units RMS (4.2°) with steps of up to 288 units over two samples, and any single-sample
term passed that wander into the stamp. A reference stepping by ±4,000 units every two samples
at +5 kHz moved stamps by up to 7.6 ticks before this change. The residual removes the
reference's error from each window as long as it stays within the clamp, so the bound on
reference error is 22.5°, about 1.9 times the recorded worst.

The candidate is chosen correctly while the averaged boundary phase plus ``crossing_offset``
lies within ±20 ticks of ``antenna time + τg``. In a pure delay the envelope crosses zero at τg
and the offset is 0. A winding tuned to the carrier responds to a reversal like a first-order
low-pass with a time constant equal to τg, so its envelope crosses zero at τg·ln 2, about 31
ticks early for τg = 102 ticks. Without the offset every stamp of such a path lands one
candidate (40 ticks) early. You set ``crossing_offset = τg - τx`` for the path, where τx is the
delay from a reversal at the antenna plane to the zero crossing of the in-phase envelope at the
ADC. The interface specification describes how to compute or measure it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - Clock and active-low asynchronous reset
   * - ``carrier_lock_i``
     - in
     - logic
     - Carrier lock of the channel's carrier recovery, which the slaved strobe needs
   * - ``restart_i``
     - in
     - logic
     - Return to acquisition with the reversal sum cleared, when the input changes source
   * - ``cfg_i``
     - in
     - ``qf_st_cfg_t``
     - Loop, window, acquisition, quality and lock settings
   * - ``chan_cfg_i``
     - in
     - ``qf_chan_cfg_t``
     - ``analog_delay``, ``phase_delay`` and ``crossing_offset`` (``gain`` is not used here)
   * - ``time_i``
     - in
     - ``qf_time_t``
     - Time base, sampled for the stamp
   * - ``ref_i``
     - in
     - ``ref_t`` (``qf_ref_iq_t``)
     - Derotated sample and reference phase
   * - ``bit_o``
     - out
     - ``bit_t`` (``qf_bit_t``)
     - Soft bit and raw stamp of its opening boundary
   * - ``status_o``
     - out
     - ``qf_st_status_t``
     - Lock, tracking, quality, lock-loss count, watch count and event

Measured results
----------------

The chain figures come from ``make unit-timing_chain_clean``, ``unit-timing_chain_noise``,
``unit-timing_chain_lock``, ``unit-timing_chain_slip``, ``unit-timing_chain_hold``,
``unit-timing_chain_winding`` and ``unit-timing_chain_winding_exact`` (seed 1), run with the
default simulator. That testbench drives ADC samples from the project's stimulus generator (analog
path in continuous time, noise as the specification defines it, amplitude 700 codes) through
``qf_chan_frontend``, ``qf_carrier_recovery``, ``qf_symbol_timing`` and ``qf_event_comp`` with the
reset configuration, except that the winding cases set ``step_shift`` to 2 as the winding path
requires. The pure delay is 57 ticks (``analog_delay`` = ``phase_delay`` = 57). Every stamp is
compared with the true antenna-plane boundary, and a stamp counts as locked when its bit carries
``bit_o.locked``. The harness prints every quality window when it is run with ``+quality=1``.

.. list-table::
   :header-rows: 1

   * - Case
     - Target
     - Result
   * - Noise-free, pure delay, 10 positions over one ADC sample, 0 and ±5 kHz
     - within 1 tick
     - worst 0.61 tick over 5,496 locked stamps
   * - 12 dB, ±5 kHz, 1,500 boundaries each, from bit 100
     - 25 ns RMS
     - 3.74 and 3.88 ns RMS, no locked stamp a candidate off
   * - 12 dB, six passages of 4,000 bits (±273 Hz, ±5 kHz and two at random)
     - no candidate error over at least 20,000 locked stamps
     - none over 23,122 locked stamps. The averaged boundary phase lay at worst 16.9 ticks from
       the boundary while the carrier loop pulled in, against the 20-tick limit.
   * - 10 dB from field onset, 300 passages (``+passages=300``), ±5 kHz at random
     - carrier lock, timing lock and sync within 96 bits, three-channel equivalent (the
       share cubed) of 95%
     - 300 of 300, 95th percentile 88.8 bits (carrier lock 43.7, timing lock 29.8). The
       suite runs 160 passages to stay within four minutes, and they gave 160 of 160.
   * - Tuned winding (τg = 102 ticks, τp = 0, ``crossing_offset`` = 30, ``step_shift`` 2),
       noise-free, 0 and ±5 kHz, 4 positions
     - within 1 tick
     - worst 0.92 tick over 2,136 stamps
   * - Tuned winding, 12 dB, ±5 kHz, 1,000 bits
     - 25 ns RMS, no locked stamp a candidate off
     - none of 831 and 853 locked stamps a candidate off, 4.03 and 3.61 ns RMS
   * - 6.2 dB, ±5 kHz, 8,000 bits, then noise
     - no lock loss under signal, Pb at most 10⁻² over the locked bits, no locked stamp a
       candidate off, lock dropped within 512 bits of the field end
     - lock held, Pb 4.90·10⁻³ at +5 kHz and 7.68·10⁻³ at -5 kHz (carrier lock at bit 997),
       none of 7,642 and 6,911 locked stamps a candidate off
   * - Low-pass and Q = 4 winding (``analog_delay`` 115, ``phase_delay`` 13,
       ``crossing_offset`` 31, ``step_shift`` 2), noise-free, 40 positions one tick apart over
       an IQ sample at 0 Hz and 5 at ±5 kHz, every stamp from the first sync bit, locked or not
     - within 1 tick, lock at every position
     - lock at all 50 positions, worst 0.66 tick over 13,150 stamps

At 12 dB the winding slows every reversal to a time constant of 2.5 samples, and the slow slope
lets noise move the crossing. Before the strobe was slaved, the crossing estimate at -5 kHz lay
17.7 ticks RMS from the boundary with a mean of -4.8 ticks, and 73 of 699 stamps taken under
timing lock took a neighbouring candidate. A locked stamp now takes the candidate of the
confirmed strobe, so that scatter no longer reaches it.

The winding path is run with ``step_shift`` = 2, as the interface specification requires for
it. At 0 Hz every reversal meets the sample grid at the same place, so the step across its zero
crossing is the same in every bit. With ``step_shift`` = 1 that step falls below the crossing
threshold at some places (480 against 510 at the failing top-level position), and then no
crossing is counted in any bit. The loop gets no error and no quality window can be good, so
timing lock never comes, at 6 of the 40 positions of the sweep above (65.6 to 81.3 ns). The
bits still decode on a clean input, and their stamps reach the framer unlocked, up to 40 ticks
off. With the histogram acquisition of the previous design the histogram never filled either,
the strobe ran free and the stamps sat whole samples off. That was the 200.5-tick sync stamp
at position 15 of ``make top-targets_stamp_winding_exact.1`` on channels 1 and 2. The smallest
step through a Q = 4 winding is about a third of the running mean of \|``ref_i.i``\|, and a
``step_shift`` of 2 puts the threshold at a quarter.

``make unit-timing_reset`` and ``unit-timing_reset_offset`` drive the unit alone and rotate
the reference against the carrier. The recorded reference jitter comes from ``make
timing-jitter-record``, which runs the chain at 12 dB and +5 kHz and at the same seed without
noise, and writes the difference of the two reference phases from bit 300 for 8,192 samples
to ``dv/tests/cases/timing_reference_jitter.txt``. Its RMS is 759 units and its worst 2,181
units (65,536 per turn).

.. list-table::
   :header-rows: 1

   * - Reference error at 0 and +5 kHz
     - Worst locked stamp, ticks
   * - ±1,000, ±2,500 and ±4,000 units, stepping every two samples
     - 0.30 and 0.75
   * - Recorded 12 dB jitter
     - 0.70 and 0.69
   * - Recorded 12 dB jitter scaled by 1.8 (worst 3,926 units)
     - 0.70 and 0.77
   * - Reference walking by 180° over 64 samples at bit 200, strobe free (``make unit-timing_reset_slip``, ``_slip_offset``)
     - 0.30 and 0.61 before the walk, up to 1.70 and 4.09 in the three stamps whose window held
       the walk, and afterwards within the settling bound of the specification with a least margin
       of 0.71 and 0.48 tick

``make unit-timing`` drives the unit alone with the carrier loop stand-in of
``dv/model/timing_model.cpp``. All of its noise-free cases pass (worst 0.64 tick at ±5 kHz,
0.83 tick over the sub-sample sweep). They include envelopes delayed apart from the group
delay with a matching ``crossing_offset`` (71 against 102 ticks, 185 against 330, 113 against
40), the same winding without the offset, whose stamps move exactly one candidate early, and
offsets of 32,767 and -32,768 ticks, which move the stamps by 32,760 and -32,760 ticks. At
10 dB 20 of 20 passages acquire within 96 bits (median 26 bits, slowest 32). Its 12 dB case
gives 3.93 and 4.06 ns RMS with a worst stamp of 14.6 ns, against 6.9 ns in the model. A
``restart_i`` at bit 180, held for one cycle and for 130 cycles, drops lock without a lock-loss
event, and lock returns 38 and 33 bits later with every locked stamp within 0.60 tick. The
sub-sample sweep read 0.38 tick at worst while timing lock came after carrier lock. Lock now
comes while the carrier loop is still pulling in, and the first locked stamps are less exact.

Envelope crossing and group delay
---------------------------------

The candidate choice needs the coarse estimate within 20 ticks of ``antenna time + τg``, and the
crossings give the envelope's zero crossing instead. For the tuned winding the two are 31 ticks
apart. An area-balance estimate, whose delay through any linear path is its group delay, was
tried as a slowly averaged correction to the coarse estimate. It sums the sixteen samples
around each reversal and divides by the level of the four farthest samples before it. On the
noise-free winding it brought every stamp within 0.9 tick. At 12 dB, however, a single reversal
scatters by about 22 units (1.4 samples) and the ratio is biased by the noise in its level.
Averaged over the reversals that a 96-bit acquisition allows, it moved pure-delay stamps by
whole candidates (181 and 701 of 1,500 beyond 20 ticks in ``unit-timing_chain_noise``), so it
is not in the design. A usable
correction needs either averaging over several hundred reversals with a value held across
passages, or a configured value for the path.
