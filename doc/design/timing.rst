Symbol timing
=============

The symbol timing unit (``qf_symbol_timing``, one per channel) finds the bit boundaries in the
derotated baseband from the carrier recovery, integrates each bit into a soft value and stamps
the boundary that opens it. The boundary is first placed to about a sixteenth of a sample by
zero crossings and a timing loop. The stamp is then refined by the recovered carrier phase,
because every boundary lies on a positive-going zero crossing of the transponder's carrier.
The refinement is a constant multiply and a wrap, with no search.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``qf_symbol_timing``
     - Sample schedule, crossing detection and division, bit phase and loop, histogram,
       integrate-and-dump, bit output
   * - ``qf_st_phase``
     - Carrier phase of the sample before the anchor, from the window's mean reference and
       residual angle, smoothed across bits with the mean reference step
   * - ``qf_st_refine``
     - Delay and crossing-offset terms from the channel configuration, averaged boundary
       phase, candidate choice and stamp
   * - ``qf_st_quality``
     - Quality windows, serial divider for the mean, lock, gear and lock-loss count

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
     - Gains, frequency integrator and clamp, correction and clamp, advance
   * - 17
     - Bit phase update, strobe for the next sample, histogram and reacquisition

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

After reset, and whenever the lock detector asks for it, the unit collects a 16-bin histogram
of the positions of the first ``hist_crossings`` crossings within the free-running bit phase
(bins one sample wide). The peak is tracked as each bin is written, so no search is needed.
When the last crossing has been counted, the bit phase is shifted so that the crossing that
last raised the peak lands on the boundary. A shift of one sample or more drops the bit that was
running at the shift, because its length and stamp belong to neither phase. A smaller shift
moves the strobe by at most one sample, as the loop does, so the running bit is kept. A
reacquisition that finds the phase where it was therefore loses no bit. A ``hist_crossings`` of
zero skips the histogram.

From then on the second-order loop runs on every crossing within ±``window_half`` of the
expected boundary. The proportional term is ``e >> kp_shift`` units, applied once. The
frequency integrator adds ``e >> ki_shift`` units per sample and is applied on every sample,
so it absorbs the ±1250 ppm bit-rate offset (0.02 units per sample) with no steady-state
phase error. It is clamped to ±0.064 units per sample (4000 ppm), so noise alone cannot walk
it away. The acquisition gains apply until lock has been held for ``gear_hold`` bits, and
the tracking gains apply after that until lock is lost. Note that the window applies from the
moment the histogram sets the phase, not only once locked, because a false crossing far from
the boundary would otherwise throw the loop by up to 15 units at 10 dB.

Soft bit
--------

The real parts of the samples from one anchor up to the sample before the next anchor are
summed. The soft bit is that sum shifted right by four (arithmetic) and saturated to
±32,767, so a bit of 16 samples carries the mean of its real part. A bit lasts 15 to 17
samples in tracking.

Quality and lock
----------------

Every crossing within ±2·``window_half`` of the expected boundary enters the quality window,
which is 2^``quality_window_log2`` bits long and starts when the histogram sets the phase.
At its end a serial divider (17 cycles) forms ``quality = floor(16 · Σ|e| / N)``, the mean
absolute crossing error in 1/256-sample units, saturated to 0xFFFF. A window with no crossing
reads as 0xFFFF. The wider quality window keeps a lost loop visible. With a narrow loop window
a lost loop would still see small errors from noise crossings.

A window is good when ``quality < lock_thresh``. Lock is declared after ``lock_hold`` good
windows in a row, and dropped after ``2 · lock_hold`` bad windows in a row. At 12 dB about one
locked window in forty reads 256 or more (median 126, 99th percentile 280 over 9,790 locked
windows in ``unit-timing_chain_slip``), and with an exit hold of two windows the loop lost lock
about once in 24,000 bits although its phase was right. Each such loss restarted the histogram,
which dropped a bit, and the telegram in flight failed its CRC. While unlocked, a bad
window that follows another bad window (or the histogram) restarts the histogram and clears
the frequency integrator, and so does a lock loss. A bad window that follows a good one only
resets the count of good windows. At 10 dB about one window in eight reads bad although the
phase is right (in ``unit-timing_chain_lock`` with ``+quality=1``, locked windows gave a
median quality of 185 with 10% above 268, and noise alone 385), and restarting the histogram
on such a window cost a whole acquisition. A lock loss also pulses ``ev_lock_loss`` and
increments ``lock_loss_count`` (saturating).

Lock margin
~~~~~~~~~~~

The threshold and holds were checked against the double-precision loop model, which forms the
quality windows as the RTL does (crossings within ±3 samples, mean \|e\| in 1/256 sample over
16 bits) with the RTL's loop gains. ``make timing-lock-study`` runs 20 passages of three
channels over 2,000 bits at each level, ±5 kHz at random, and keeps the windows from the
twelfth on while the model holds lock. Noise alone is run with the histogram free to fire on
noise crossings, as it does in the RTL.

.. list-table::
   :header-rows: 1

   * - Input
     - Windows
     - Median
     - 90%
     - 99%
     - Reads bad (≥ 256)
     - Four bad in a row
   * - 12 dB
     - 6,612
     - 112
     - 165
     - 223
     - 0.32%
     - never
   * - 10 dB
     - 6,595
     - 142
     - 216
     - 294
     - 3.28%
     - never
   * - 6.2 dB
     - 3,028
     - 280
     - 445
     - 0xFFFF (no crossing)
     - 59.3%
     - 201 times
   * - Noise alone
     - 6,774
     - 382
     - 1% at 225, 10% at 298
     -
     - 97.0%
     - two good in a row 3 times

At 10 and 12 dB the threshold of 256 holds lock with margin. The ninety-ninth percentile at
10 dB is 294, but four bad windows in a row never occurred. On noise alone two good windows in
a row occur about once in 2,300 windows, so timing lock can be declared on noise between
passages. Thresholds of 224, 288 and 320 gave 0, 30 and 159 false entries on the same noise
windows against 314, 129 and 84 false exits at 6.2 dB, so 256 is kept. At 6.2 dB the metric
does not separate a locked loop from noise, so lock is lost and regained within a passage and
the requirement of no lock loss in the 6.2 dB loss run is not met.
Note that the RTL reads higher than the model, with a median of 185 at 10 dB in
``unit-timing_chain_lock``.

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
first bits and settles to a gain of 1/128 after 128 bits. It restarts when the histogram sets
the phase and when ``analog_delay``, ``phase_delay`` or ``crossing_offset`` changes, because the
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
* the mean residual angle ``Σ q·sgn(i) / Σ |i|``, scaled by 10430 (65536/2π) and formed by a
  12-step shift-subtract division, which is the carrier's own phase against the reference,
* 13/32 of the mean reference step per bit (see below), which carries the estimate from the
  window centre, 6.5 samples back, to the sample before the anchor.

The residual is clamped to ±4095 units (22.5°). One sample is exactly π of carrier, so the
grid modulo one sample is the same for every sample.

Eight samples are too few at 12 dB. Their estimate scatters by about 3 ticks RMS. The estimate
is therefore smoothed across bits. From one anchor to the next the smoothed phase advances by
the mean step of the window's reference phase, and each new eight-sample estimate then pulls it
a quarter of the way (``TrackShift`` = 2). The mean step is a growing mean over up to 32 bits,
restarted at each histogram so that the carrier loop's pull-in is forgotten by the time timing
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
   * - ``cfg_i``
     - in
     - ``qf_st_cfg_t``
     - Loop, window, histogram, quality and lock settings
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
     - Derotated sample and reference phase (``q`` is not used)
   * - ``bit_o``
     - out
     - ``bit_t`` (``qf_bit_t``)
     - Soft bit and raw stamp of its opening boundary
   * - ``status_o``
     - out
     - ``qf_st_status_t``
     - Lock, tracking, quality, lock-loss count and event

Measured results
----------------

The chain figures come from ``make unit-timing_chain_clean``, ``unit-timing_chain_noise``,
``unit-timing_chain_lock``, ``unit-timing_chain_slip`` and ``unit-timing_chain_winding``
(seed 1), run with the default simulator. That testbench drives ADC samples from the
project's stimulus generator (analog path in continuous time, noise as the specification
defines it, amplitude 700 codes) through ``qf_chan_frontend``, ``qf_carrier_recovery``,
``qf_symbol_timing`` and ``qf_event_comp`` with the reset configuration. The pure delay is 57
ticks (``analog_delay`` = ``phase_delay`` = 57). Every stamp output while timing lock is
asserted is compared with the true antenna-plane boundary. The harness prints every quality
window when it is run with ``+quality=1``.

.. list-table::
   :header-rows: 1

   * - Case
     - Target
     - Result
   * - Noise-free, pure delay, 10 positions over one ADC sample, 0 and ±5 kHz
     - within 1 tick
     - worst 0.61 tick over 4,668 stamps
   * - 12 dB, ±5 kHz, 1,500 boundaries each, from bit 100
     - 25 ns RMS
     - 3.74 and 3.86 ns RMS, worst 12.9 ns, no stamp beyond 20 ticks
   * - 12 dB, six passages of 4,000 bits (±273 Hz, ±5 kHz and two at random)
     - no candidate error over at least 20,000 locked stamps
     - none over 23,664 locked stamps. The averaged boundary phase lay 2.61 ticks RMS and
       at worst 10.85 ticks from the boundary, against the 20-tick limit. The raw crossing
       estimate was beyond 20 ticks twice. No lock loss and no dropped bit.
   * - 10 dB from field onset, 100 passages, ±5 kHz at random
     - carrier lock, timing lock and sync within 96 bits in 95%
     - 97 of 100, 95th percentile 88.8 bits (carrier lock 42.8, timing lock 74.8). In the three
       misses timing lock was not declared within 110 bits, although the sync was correct.
   * - Tuned winding (τg = 102 ticks, τp = 0, ``crossing_offset`` = 30), noise-free, 0 and
       ±5 kHz, 4 positions
     - within 1 tick
     - worst 0.65 tick over 1,673 stamps, but no lock at 0 Hz position 0 (fails)
   * - Tuned winding, 12 dB, ±5 kHz, 700 boundaries each, from bit 100
     - 25 ns RMS, lock held
     - no timing lock at +5 kHz. At -5 kHz lock from bit 265, 432 locked stamps at 15.1 ns RMS
       with 6 beyond 20 ticks and one lock loss (fails)

In the winding case at 0 Hz and the first stimulus position the carrier recovery never locks.
At 12 dB the winding slows every reversal to a time constant of 2.5 samples. The step across a
true crossing is then about a third of the amplitude, close to the step threshold of half the
running amplitude, and the slow slope lets noise move the crossing further. The quality
windows read about 300, so lock comes late or not at all, and while locked at -5 kHz the
crossing estimate lay 8.4 ticks RMS from the boundary. A ``step_shift`` of 2, tried with
``+step_shift=2``, gave lock at both offsets, but the crossing estimate scattered by 21 and 26
ticks RMS and the stamps by 55 and 68 ns RMS, so the reset value stays.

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
   * - Reference walking by 180° over 64 samples at bit 200
     - 0.30 and 0.75, and no stamp beyond 1 tick during the walk

``make unit-timing`` drives the unit alone with the carrier loop stand-in of
``dv/model/timing_model.cpp``. All of its noise-free cases pass (worst 0.61 tick at ±5 kHz,
0.38 tick over the sub-sample sweep). They include envelopes delayed apart from the group
delay with a matching ``crossing_offset`` (71 against 102 ticks, 185 against 330, 113 against
40), the same winding without the offset, whose stamps move exactly one candidate early, and
offsets of 32,767 and -32,768 ticks, which move the stamps by 32,760 and -32,760 ticks. At
10 dB 19 of 20 passages acquire within 96 bits. Its 12 dB case gives 3.92 and 4.06 ns RMS with
a worst stamp of 14.6 ns, against 6.9 ns in the model.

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
