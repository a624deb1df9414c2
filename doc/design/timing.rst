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
   * - ``qf_st_refine``
     - Delay term from the channel configuration, candidate choice and stamp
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
last raised the peak lands on the boundary. The bit that was running at the shift is not
output. A ``hist_crossings`` of zero skips the histogram.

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
windows in a row, and dropped after ``lock_hold`` bad windows in a row. A bad window while
unlocked restarts the histogram and clears the frequency integrator, and so does a lock loss.
A lock loss also pulses ``ev_lock_loss`` and increments ``lock_loss_count`` (saturating).

Boundary stamp
--------------

The time base is sampled in the cycle in which ``ref_i.valid`` of the anchor is asserted
(``T``). The stamp of the boundary that opens the bit is ``T + offset``, where the offset (in
ticks, from -62 to +20) places the boundary relative to the group-delay centre of the anchor
sample. ``LatBoundary`` is the time from that centre to ``ref_i.valid`` of the same sample:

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

The coarse estimate is ``-p`` units from ``tc``, where ``p`` is the integer bit phase at the
anchor (0 to 31), that is ``-p · 2^11`` phase units. The refinement takes
``d = (D - P - C0 + p · 2^11) mod 2^15`` as a signed value in [-2^14, 2^14), which is the
nearest candidate relative to the coarse estimate, and forms ``R = d - p · 2^11`` and
``offset = floor((5R + 2^11) / 2^12)`` ticks. The delay correction is applied before the
candidate is chosen, so a tuned winding (τg = 318 ns, τp = 0 modulo 125 ns) picks the
candidate nearest ``antenna time + τg``.

``P`` is taken from the sample before the anchor. A phase detector that ignores amplitude
gets a large error when a reversal drives the sample through zero with a carrier offset, and
the reference of the anchor sample already carries that kick. One sample is exactly π of
carrier, so the grid modulo one sample is the same. The carrier offset moves it by
``2π · Δf · 40`` ticks, 0.05 tick at 5 kHz.

The candidate is chosen correctly while the crossing estimate lies within ±20 ticks of
``antenna time + τg``. That holds the envelope crossing of the analog path to within that
distance of its group delay. A path whose envelope crossing sits far from its group delay
shifts the stamp by whole multiples of 40 ticks.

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
     - ``analog_delay`` and ``phase_delay`` (``gain`` is not used here)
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

All figures come from ``make unit-timing`` (seed 1), which drives the unit with ADC samples
built in double precision, filtered by the front end's FIR coefficients and derotated by a
squaring carrier loop stand-in (``dv/model/timing_model.cpp``).

.. list-table::
   :header-rows: 1

   * - Case
     - Target
     - Result
   * - Noise-free, 0 Hz, ten sub-sample positions over one ADC sample
     - within 1 tick
     - worst 0.38 tick
   * - Noise-free, ±5 kHz and ±2.5 kHz with four delay pairs, from bit 56
     - within 1 tick
     - worst 1.33 tick, 5 of about 2,100 stamps over 1 tick (fails)
   * - Crossing estimate minus stamp at ±5 kHz, last 350 bits
     - no steady-state error
     - mean 0.07 and 0.05 tick
   * - 12 dB, ±5 kHz, 1,500 boundaries each
     - 25 ns RMS
     - 7.0 ns and 7.1 ns RMS, worst 120 ns
   * - Timing lock at 10 dB from field onset, 20 passages, ±5 kHz
     - 95% within 96 bits
     - 18 of 20, median bit 50 (fails)
   * - Reset for 53 cycles in mid-traffic
     - no output in reset, relock
     - no output, relock after 66 bits

The 12 dB figure covers every boundary, not only the first boundary of the sync word over 200
telegrams. The carrier loop in the testbench is a stand-in, so the figures must be measured
again through the real front end and carrier recovery.
