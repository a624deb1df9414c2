Qufu-BTM interface specification
================================

Qufu-BTM receives the uplink of a track transponder on three antenna channels.
Each channel is decoded on its own, the telegrams are voted 2-out-of-3, and every
accepted telegram and every field passage leaves the block as a record on a 64-bit
AXI4-Stream.
Each record carries timestamps that refer to the antenna plane.
The whole block runs on one 320 MHz clock and one active-low asynchronous reset.

This document states what you can see at the ports and registers of version 1.0 of the block,
whose VERSION register reads major 1 and minor 0.
It is the reference for the testbench and the transaction-level model.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Clock, 320 MHz (3.125 ns).
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low, asynchronous assertion. It is released inside the block two clock edges after the pin rises.
   * - ``adc_strobe_i``
     - in
     - 1
     - Sample strobe for all three ADCs, one cycle high every tenth cycle (32 MS/s).
   * - ``adc_data_i``
     - in
     - 3 x 12
     - ADC samples, two's complement, channel ``c`` in ``adc_data_i[c]``. Sampled in the cycle where ``adc_strobe_i`` is high.
   * - ``pps_i``
     - in
     - 1
     - 1PPS reference, asynchronous, rising edge active.
   * - ``odo_pulse_i``
     - in
     - 1
     - Odometer pulse, asynchronous, rising edge active.
   * - ``psel_i`` ... ``pslverr_o``
     - 
     - 
     - APB4 slave: ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i[11:0]``, ``pwdata_i[31:0]``, ``pstrb_i[3:0]``, ``pprot_i[2:0]``, ``pready_o``, ``prdata_o[31:0]``, ``pslverr_o``.
   * - ``tvalid_o``, ``tready_i``, ``tdata_o``, ``tlast_o``
     - 
     - 1, 1, 64, 1
     - AXI4-Stream master carrying records.
   * - ``irq_o``
     - out
     - 1
     - Interrupt, level, high while any enabled latched cause is set.
   * - ``dac_en_o``
     - out
     - 1
     - Self-test DAC enable, high while the injector sends (see Self-test injector).
   * - ``dac_unit_o``
     - out
     - 15
     - Self-test unit-element DAC controls, all low while ``dac_en_o`` is low (see Self-test injector).
   * - ``safe_state_o``
     - out
     - 1
     - Safe-state request, high in reset and while the safety monitor requests the safe state (see Safety monitor).

Clock, reset and timing of the ports
------------------------------------

Every input is sampled on the rising edge of ``clk_i``, and every output changes only after it.
``pps_i`` and ``odo_pulse_i`` are synchronized inside the block and may change at any time.
A pulse on either must stay high for at least two cycles and low for at least two cycles between
edges.

While ``rst_ni`` is low, and for two cycles after it rises, the block is in reset:
``pready_o``, ``tvalid_o``, ``irq_o`` and ``dac_en_o`` are low, ``safe_state_o`` is high,
strobes are ignored, and no transfer is accepted.
``safe_state_o`` stays high in the first cycle after reset and then follows the safety monitor,
so with no fault latched it is low from the second cycle after reset.
After reset the time base restarts at zero, the loops are in acquisition,
the framers hunt, the record buffer is empty, the sequence counter is zero,
and the configuration holds its reset values, which form a working receiver.
An APB transfer or a stream handshake in the first cycle after reset is served normally.
The block has one clock domain, so a reset always resets all of it.

ADC input
---------

The strobe must come every ten cycles.
A strobe that comes fewer than ten cycles after the last accepted one is dropped and counted,
because the multiplier schedule needs all ten cycles.
A late strobe is accepted and costs nothing but timing accuracy.
The "capture time" of an ADC sample is the value of the time base in the cycle where its strobe is high.

Air interface
-------------

The transponder answers on a 4 MHz carrier with differentially encoded BPSK at 500 kbit/s,
eight of its own carrier cycles per bit.
A logic 1 is sent as a 180° reversal of the carrier at the start of the bit, and a logic 0 keeps the phase.
Every bit boundary lies on a positive-going zero crossing of the transponder's carrier,
so the boundaries sit at a known carrier phase.
The carrier may be offset by up to ±5 kHz, and the bit clock follows it (±1250 ppm).

When it is powered, the transponder sends a preamble of 56 ones and then repeats its telegram
back to back with no gap.
Field onset is the start of the preamble.

.. list-table:: Telegram, in the order sent
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - Sync word
     - 32
     - ``0xCF74284F``, bit 31 first
   * - Header
     - 16
     - bit 15 first
   * - Data
     - 944
     - most significant bit first
   * - CRC
     - 32
     - bit 31 first

The header and data form the 960-bit payload ``P[959:0]``, sent ``P[959]`` first.
The CRC is CRC-32 with the IEEE 802.3 polynomial ``0x04C11DB7``, computed most significant bit first
(not reflected) over the 960 payload bits in the order sent, with initial value ``0xFFFFFFFF``
and a final inversion.
This equals CRC-32/BZIP2 over the payload taken as 120 bytes, most significant bit first.
Its check value for the ASCII string ``123456789`` is ``0xFC891918``.

Header values ``0xF000`` to ``0xFFFF`` (top four bits all ones) are reserved for the self-test telegram.
A transponder never sends them.

The sync word has a Hamming distance of at least 5 to every 32-bit window that spans the junction
between the preamble and the sync word, and a distance of at least 5 to itself over the overlap
at every shift from 1 to 16 bits.
Its distances are 13 and 11.
A correlator that accepts two errors therefore never fires early or late on a clean start.
The script ``doc/scripts/choose_sync_word.py`` chose it by these rules (seed 1).

Signal level and noise
~~~~~~~~~~~~~~~~~~~~~~

Eb/N0 is defined at the ADC input.
For a carrier of amplitude ``A`` in ADC codes, ``Eb = (A^2 / 2) * 2 us``.
``N0`` is the one-sided density of real white noise across the ADC Nyquist band (16 MHz),
so the noise added to each sample has variance ``N0 * 16 MHz = (A^2 / 2) * 32 / (Eb/N0)``.

Measuring the implementation loss
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The implementation loss is measured on one channel at a time, at the ports.
The channel under test receives the test Eb/N0 with a carrier offset of +5 kHz or -5 kHz,
and the other two channels receive the same telegrams without noise, so that they carry the vote.
The first telegram after field onset is left to acquisition and is not counted.
For every later telegram the copy of the channel under test is either joined or lost.
A joined copy (a member of the accepted vote) contributes 992 bits (payload and received CRC),
with its disagreement count from the record as bit errors, or none when it is in the agree mask.
A copy that is not a member (an outlier, a completion lost at the voter, no capture, or no record
for the telegram) is lost. Lost copies are reported with their cause and are never counted as
error-free bits.
The bit error rate is the sum of the errors over the sum of the bits of the joined copies,
over at least 50,000 bits per channel.
The requirement is a rate of at most 10^-2 on every channel at 1.0 dB above the theoretical
Eb/N0 of differentially encoded coherent BPSK at that rate (5.2 dB + 1.0 dB = 6.2 dB).
During the measurement the safety monitor's CRC-failure and missing-copy limits are 0, so that the
channel under test stays in the vote, and its carrier amplitude keeps the ADC out of clipping.
A copy that the framer skips by its rules (a CRC failure at an unconfirmed phase ignores the next
sync position for one telegram) is lost and reported with that cause.

Field profile of a passage
~~~~~~~~~~~~~~~~~~~~~~~~~~

The contact zone is 1 m long.
With ``x`` the distance of the antenna from the transponder centre along the track,
the uplink amplitude is ``A_p`` for ``|x| <= 0.25 m``, falls linearly to ``0.25 * A_p`` at ``|x| = 0.5 m``,
and is zero beyond.
The transponder starts its preamble at ``x = -0.5 m``, where the field steps from zero to a quarter of the plateau.
The contact duration is ``1 m / v``, and the true passage centre is the time at ``x = 0``.
Eb/N0 figures for passages refer to the plateau ``A_p``.
Acquisition figures refer to the level held from onset, and assume no field in the 512 bits before
onset. A field that arrives sooner can meet a channel still locked to the last one (see Symbol
timing) and can lose its first copy on that channel.

Timestamps
----------

The time base counts ticks of 3.125 ns in 64 bits, one tick per cycle nominally,
disciplined to the 1PPS input by a fractional increment.
Every timestamp in a record refers to the antenna plane.
The block takes a raw stamp where an event is seen, subtracts the fixed latency of its path in cycles
(one tick per cycle) and the configured analog group delay of its channel.

.. list-table:: Fixed path latencies
   :header-rows: 1

   * - Path
     - Latency (cycles)
     - From, to
   * - Front end
     - ``LatFrontEnd`` = 15
     - strobe of ADC sample ``4n+3`` to front-end output ``n``
   * - Carrier recovery
     - ``LatCarrier`` = 21
     - front-end output to derotated output
   * - Bit boundary and sync stamp
     - ``LatBoundary`` = 411
     - as defined under symbol timing (the front-end and carrier latencies plus the filter's group delay of 375 cycles)
   * - Combined bit
     - ``CombLatency`` = 5
     - ``bit_i.valid`` of a soft bit to its combined bit at the framer. A combined copy reaches the
       voter in the same cycle as the single copy of its repeat, 9 cycles after the last CRC bit,
       with the same sync stamp.
   * - Envelope
     - ``LatEnvelope`` = 90
     - as defined under passage
   * - 1PPS
     - ``LatPps`` = 3
     - rising edge at ``pps_i`` to its capture
   * - Odometer
     - ``LatOdometer`` = 3
     - rising edge at ``odo_pulse_i`` to its capture
   * - Compensation
     - ``LatCompensation`` = 2
     - raw stamp to compensated stamp

Channel front end
-----------------

Each channel front end takes the channel's ADC word on every accepted strobe and delivers one
complex sample on ``iq_o`` for every fourth accepted sample. Its configuration is shared by the
three channels (``fe``) except for the gain (``chan[c].gain``).

Configuration
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``fe.dc_shift``
     - 4
     - 10
     - Leak shift s of the DC estimate. The estimate moves by 2^-s of the error on every
       accepted sample (time constant about 2^s samples).
   * - ``fe.clip_limit``
     - 12
     - 16
     - Number of full-scale samples per window that is still no fault. ``clip_fault`` is set
       when ``clip_count`` exceeds it.
   * - ``chan[c].gain``
     - 16
     - 0x0100
     - Unsigned gain in Q8.8 (0x0100 = 1.0) applied after the filter.

Each field is sampled where it is used. ``dc_shift`` is sampled two cycles after each accepted
strobe, ``clip_limit`` three cycles after the strobe that ends a window, and ``gain`` eleven
cycles after the strobe of sample 4n+3 of each output.

Sample acceptance
~~~~~~~~~~~~~~~~~

A strobe is accepted when it comes at least ten cycles after the last accepted strobe, or when
it is the first strobe since reset. A strobe fewer than ten cycles after the last accepted one
is dropped, ``strobe_early_count`` is incremented (it saturates at 0xFFFF) and ``ev_fault``
pulses in the next cycle. While ``rst_ni`` is low no strobe is accepted or counted. A strobe in
the first cycle after reset is accepted. The accepted samples are numbered k = 0, 1, 2, ... from
reset.

Output definition
~~~~~~~~~~~~~~~~~

The output is defined with integer arithmetic, and floor(v / 2^s) is written v >> s.

.. list-table::
   :header-rows: 1

   * - Step
     - Definition
   * - DC removal
     - e_k = x_k·2^18 - a_k, d_k = e_k >> 15, a_{k+1} = a_k + (e_k >> dc_shift), a_0 = 0
   * - Mixer
     - c_k = (d_k·11585 + 2^13) >> 14. For k mod 8 = 0 to 7, x'_k is (d, 0), (c, -c),
       (0, -d), (-c, -c), (-d, 0), (-c, c), (0, d), (c, c) as (I, Q).
   * - Filter
     - A_n = sum over m = 0 to 75 of h[m]·x'_{4n+3-m}, with x'_k = 0 for k < 0
   * - Rounding
     - w_n = (A_n + 2^15) >> 16
   * - Gain
     - y_n = saturate((w_n·gain + 2^8) >> 9) to -32,768 to 32,767, for I and Q separately

The taps h[m] = h[75-m] are the 16-bit integers of the generated coefficient table, with a sum
of exactly 2^17 (unity gain at DC). The group delay centre of output n is ADC sample
4n + 3 - 37.5.

Scaling
~~~~~~~

d_k is in units of 1/8 ADC LSB. At gain 1.0 the output is in the same units, so a 4 MHz tone of
amplitude A LSB at the ADC gives \|I/Q\| = 4·A (8,188 for a full-scale tone, about 2^13). A weak
field of 1/1000 of full scale (A = 2) gives \|I/Q\| = 8 at gain 1.0, and the gain can raise it
by up to 256. The DC high-pass raises a 4 MHz tone by about 2^-(dc_shift+1), which is 0.8 % at a
shift of 6.

Latency
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Constant
     - Cycles
     - Definition
   * - ``LatFrontEnd``
     - 15
     - ``iq_o.valid`` for output n is high exactly 15 cycles after the cycle in which the strobe
       of accepted sample 4n+3 was high.

``iq_o.valid`` is a one-cycle pulse, and ``iq_o.i`` and ``iq_o.q`` hold their values until the
next pulse. Strobe gaps longer than ten cycles do not change the latency.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``strobe_early_count``
     - 16
     - Dropped strobes since reset, saturating
   * - ``stuck_mask``
     - 12
     - Bit b set when bit b of the ADC word never changed in the last window although the
       span (maximum minus minimum, as signed values) was at least 2^(b+1) for b = 0 to 10,
       or at least 1,024 for the sign bit (b = 11)
   * - ``frozen``
     - 1
     - No bit of the ADC word changed in the last window
   * - ``clip_count``
     - 16
     - Samples at -2,048 or +2,047 in the last window
   * - ``clip_fault``
     - 1
     - ``clip_count`` > ``fe.clip_limit`` in the last window
   * - ``sat_count``
     - 16
     - Outputs in which I or Q (or both) saturated, since reset, saturating
   * - ``ev_fault``
     - 1
     - One-cycle pulse, see below

A window is 4,096 accepted samples, counted from reset. ``stuck_mask``, ``frozen``,
``clip_count`` and ``clip_fault`` change together, four cycles after the strobe of the last
sample of a window, and hold the result of the last completed window. A bit counts as changed
when it took both values in the window.

``ev_fault`` is high for one cycle, in the cycle in which the window results change, when a
window ends with a stuck bit, ``frozen`` or ``clip_fault`` that was not set in the previous result,
and in the cycle after a dropped strobe. When both happen in the same cycle, one pulse is given.

Reset
~~~~~

Reset clears the DC estimate, the delay line, the sample and window counters and every status
field, and sets ``iq_o`` to zero. Samples in flight are lost and give no output. After reset the
first accepted sample is k = 0 again.

Carrier recovery
----------------

Each channel has one carrier recovery block (``qf_carrier_recovery``). It takes the front end's I/Q samples, locks a second-order loop to the squared signal, and passes every sample on derotated by the halved reference phase, together with that phase.

Ports
~~~~~

================  =========  ==================  ===================================================
Port              Direction  Type                Meaning
================  =========  ==================  ===================================================
``clk_i``         in         ``logic``           320 MHz clock
``rst_ni``        in         ``logic``           Asynchronous reset, active low
``restart_i``     in         ``logic``           Return to acquisition, for one or more cycles (see Restart)
``cfg_i``         in         ``qf_cr_cfg_t``     Loop, lock and slip settings (``cfg.cr``)
``iq_i``          in         ``qf_iq_t``         Sample from the front end, one ``valid`` cycle each
``bit_strobe_i``  in         ``logic``           First sample of a bit, from the symbol timing
``bit_lock_i``    in         ``logic``           Timing lock, from the symbol timing
``ref_o``         out        ``qf_ref_iq_t``     Derotated sample and the reference phase used
``status_o``      out        ``qf_cr_status_t``  Lock, gear, metric, frequency, counters, events
================  =========  ==================  ===================================================

Samples and latency
~~~~~~~~~~~~~~~~~~~

``iq_i.valid`` must be asserted for one cycle per sample, with at least 40 cycles (``CyclesPerIqSample``) between two samples. Every sample produces exactly one ``ref_o.valid`` cycle, ``LatCarrier`` = 21 cycles after the cycle in which ``iq_i.valid`` was asserted. No other ``ref_o.valid`` cycles occur, and the other ``ref_o`` fields are defined only in the ``valid`` cycle.

``ref_o.phase`` is the 16-bit halved reference phase in force when the sample arrived (65536 units per turn). ``ref_o.i + j ref_o.q`` equals ``(iq_i.i + j iq_i.q) * exp(-j 2 pi phase / 65536)`` with unit gain, rounded to the nearest integer and saturated to the signed 16-bit range. The difference from the exact value is at most 3 LSB plus 2e-4 of the input magnitude.

The loop is updated from each sample before the next one arrives. The phase for sample n+1 is therefore the phase after the update by sample n.

Loop
~~~~

The loop measures the doubled-phase error e (the angle of z squared minus twice the reference phase, in 2^20 units per turn, wrapped to plus or minus half a turn). The error is scaled to the 32-bit doubled-phase word (e times 2^12) and then, per sample:

1. ``freq = clamp(freq + (e * 2^12 >>> ki_shift), -freq_clamp, +freq_clamp)``
2. ``nco = nco + freq + (e * 2^12 >>> kp_shift)``, modulo 2^33

``nco`` is 33 bits wide and ``ref_o.phase`` is ``nco[32:17]``. The shifts are the acquisition pair while ``status_o.tracking`` is low and the tracking pair while it is high. A doubled tone of f Hz corresponds to ``freq = f / 8e6 * 2^32``, and a carrier offset of Δf Hz to a doubled tone of 2Δf.

Lock and gear
~~~~~~~~~~~~~

The lock metric is the mean of cos(e) in Q1.15 over a block window of ``2^lock_window_log2`` bits (16 samples per bit). Windows run back to back from reset. At the end of each window:

* While unlocked, lock is declared when the metric has been at or above ``lock_enter_thresh`` in ``lock_enter_hold`` consecutive windows.
* While locked, lock is lost when the metric has been below ``lock_exit_thresh`` in ``lock_exit_hold`` consecutive windows. ``lock`` and ``tracking`` then fall together, ``ev_lock_loss`` is asserted for one cycle and ``lock_loss_count`` increments.
* While locked and not tracking, ``tracking`` is asserted once lock has held for ``gear_hold`` further windows. With ``gear_hold`` = 0 it is asserted together with lock.

A hold count of 0 acts as 1. Thresholds are signed.

Slip flag
~~~~~~~~~

The slip flag marks a 180 degree slip of the recovered reference against the received carrier, whatever its cause. After such a slip the derotated output has the opposite sign to the one it would have had without it. A carrier phase step of more than 90 degrees while tracking causes one, because the loop then moves the reference by the step minus 180 degrees. The doubled-phase error cannot tell a step of x from a step of x - 180 degrees with a data reversal, so the flag is taken from a sign change of the derotated output inside one bit, where the data cannot reverse.

The bit grid comes from the symbol timing. ``bit_strobe_i`` must be asserted for one cycle exactly two cycles after the ``ref_o.valid`` of the first sample of each bit, and never in another cycle (``bit_o.valid`` of the symbol timing meets this). ``bit_lock_i`` is the symbol timing's ``lock``. A bit is the run of samples from one strobed sample to the sample before the next.

The detector keeps two means of the derotated output, updated at every sample with s = min(``slip_window_log2`` + 4, 19):

* ``noise = floor(Nacc / 2^s)`` with ``Nacc <- Nacc - floor(Nacc / 2^s) + |ref_o.q|``
* ``level = floor(Racc / 2^s)`` with ``Racc <- Racc - floor(Racc / 2^s) + |ref_o.i|``

Both accumulators are zero after reset. A bit is armed when ``tracking`` and ``bit_lock_i`` are asserted at its first sample and stay asserted through the bit. At its first sample, with both means as updated by the sample before it, the bit takes the limit L = floor(noise x ``slip_thresh`` / 16), and it is above the floor when 16 x level >= ``slip_snr_floor`` x noise.

For each bit the detector sums ``ref_o.i + j ref_o.q`` over eight pairs of samples, P(0) over samples 0 and 1 up to P(7) over samples 14 and 15, counted from 0 at the strobed sample. Samples 16 and 17 of a longer bit are added to P(7), and later samples are left out. It also sums the unit vector cos e + j sin e of the doubled-phase error e of at most 18 samples, from the second sample of the bit to the first sample of the next. The cosine is read from the cosine table at index k = min(floor(\|e\| / 2^12), 127), the sine at index 63 - k for k < 64 and k - 64 otherwise with the sign of e, and both are shifted right by 4.

Bit k is tested when bit k+2 ends, provided that bits k, k+1 and k+2 were armed and bit k was above the floor and had 15 to 17 samples. The test turns the pairs back by the move the loop makes after a step:

* t is the angle of the sum of the unit vectors of bits k+1 and k+2, in 2^20 units per turn of doubled phase, from a 16-step CORDIC.
* The cosine and sine of t / 2 are read from the cosine table at index min(floor(\|t\| / 2^13), 63) and 63 minus that index, with the sign of t on the sine.
* ``R(p) = Re(P(p)) cos + Im(P(p)) sin`` with the Q1.15 table values, scaled by 2^-15 and floored.

For each split j = 1 to 7 the side before the split is B(j), the sum of Re(P(p)) for p < j, and the side after it is A(j), the sum of R(p) for p >= j. The margin M(j) of the split is min(\|B(j)\|, \|A(j)\|) when B(j) and A(j) have opposite signs and 0 otherwise. The bit holds a slip when M(j) + M(j+1) > 2L for some j from 1 to 6. ``ev_slip`` is then asserted for one cycle, 41 cycles after the ``bit_strobe_i`` that ends bit k+2, and ``slip_count`` increments. At most one flag is raised per bit.

The table gives the figures for the reset values at 12 dB and ±5 kHz, with the bit strobe placed as above. The noise is complex Gaussian at 8 MS/s, and signal and noise pass through a 31-tap Hamming-windowed low-pass filter with its cut-off at 1.5 MHz and unit gain at DC, which stands in for the front end's decimation filter. A step is counted as slipping when 30 bits later the reference has moved by more than a quarter turn against the carrier, and detection is the fraction of the slipping steps that are flagged. The reference is the best within-bit detector, described below, at the same false-flag rate.

.. list-table::
   :header-rows: 1
   :widths: 40 20 25 15

   * - Case
     - Requirement
     - Measured
     - Make target
   * - False flags in locked bits without a step, at 12 dB and at 6.2 dB (the detector is below its floor there)
     - below 1 in 10^5
     - 0 in 100,000 and 0 in 100,000 bits
     - ``unit-carrier_quiet``
   * - Detection of 4,936 slipping steps of 100 to 170 degrees at random samples of the bit
     - within 5 points of the reference
     - 60.1%, reference 64.1%
     - ``carrier-slip-target``
   * - Detection of slipping steps of 150 to 170 degrees at least four samples from a bit boundary (samples 4 to 12)
     - at least 90%
     - 91.6% of 1,200
     - ``carrier-slip-target``
   * - Flags on steps of 20, 30 and 45 degrees
     - none
     - 0 of 240
     - ``carrier-slip-target``
   * - Flags on steps of 50, 55 and 60 degrees
     - no more than the reference
     - 0 of 240, reference 2
     - ``carrier-slip-target``

The reference runs in double precision on the output of the double-precision loop model, from the same input samples. It decides bit k when bit k+2 ends, from the samples z(0) to z(n-1) of bit k alone. The step angle modulo 180 degrees is taken as half the angle of the sum of z squared over bits k+1 and k+2. With B(s) the sum of Re z over the s samples before split s, and A(s) the sum over the samples after it of Re z turned back by that angle, its statistic is the log-likelihood ratio of a slip against no slip, with the data sign unknown and the step equally likely at every split:

``ln sum_s cosh(g (B(s) - A(s))) - ln sum_s cosh(g (B(s) + A(s)))``, summed over s = 1 to n - 1.

The gain is g = 0.2 a / v, with a the amplitude and v the noise variance per real dimension of the white noise before the front-end filter. Of the factors from 0.1 to 1 that were tried, 0.2 gave the highest detection. The reference was the best of the detectors tried on the model, which also included the largest ratio over the splits instead of the sum, windows without the edge samples and turns taken from one bit. The reference flags a bit when the statistic exceeds 0.762. That threshold gives the reference the false-flag rate that the double-precision model of this detector has at the reset values, 6.0·10⁻⁶ per locked bit at 12 dB, both measured over 1.2·10⁷ bits (``make carrier-slip-model``). Detection is within 5 points when the hardware's and the reference's percentages, both taken over the same slipping steps, differ by at most 5.

Note that a slip within about two samples of a bit boundary looks like a data reversal and is seldom flagged, that the detector is not armed below its Eb/N0 floor, and that the figures need the bit strobe on the right sample. With the strobe one sample off, a data reversal at the boundary leaves part of the next bit in the outer pair, and the model of this detector flags about 4 in 10^4 locked bits at 12 dB.

Configuration (``cfg.cr``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  ======  =============  ==========================================================
Field                  Width   Reset value    Meaning
=====================  ======  =============  ==========================================================
``kp_acq_shift``       5       4              Proportional gain 2^-shift in acquisition
``ki_acq_shift``       5       9              Integral gain 2^-shift in acquisition
``kp_trk_shift``       5       7              Proportional gain 2^-shift in tracking
``ki_trk_shift``       5       14             Integral gain 2^-shift in tracking
``lock_window_log2``   4       4              Lock window of 2^n bits (16 bits)
``lock_enter_thresh``  16      0x2000         Lock entry level of the metric, Q1.15 (0.25)
``lock_exit_thresh``   16      0x0800         Lock exit level of the metric, Q1.15 (0.0625)
``lock_enter_hold``    8       2              Consecutive windows at or above entry level
``lock_exit_hold``     8       4              Consecutive windows below exit level
``gear_hold``          8       1              Windows of lock before the tracking gains apply
``slip_window_log2``   4       5              Slip detector level and noise means over about 2^n bits (32)
``freq_clamp``         32      0x00624DD3     Limit of the frequency integrator in doubled-tone units
                                              (6,442,451, a 6 kHz carrier offset). Values of 2^31 and
                                              above act as 2^31 - 1.
``slip_thresh``        8       102            Slip limit in sixteenths of the noise mean (6.375)
``slip_snr_floor``     8       38             Arming floor, level over noise mean in sixteenths (2.375)
=====================  ======  =============  ==========================================================

Status (``status.cr[c]``)
~~~~~~~~~~~~~~~~~~~~~~~~~

===================  ======  ===================================================================
Field                Width   Meaning
===================  ======  ===================================================================
``lock``             1       Carrier lock
``tracking``         1       Tracking gains in use (never asserted without ``lock``)
``lock_metric``      16      Metric of the last completed lock window, signed Q1.15
``freq_estimate``    32      Frequency integrator, signed, doubled-tone units per sample
``lock_loss_count``  16      Lock losses since reset, saturating at 0xFFFF
``slip_count``       16      Slip flags since reset, saturating at 0xFFFF
``ev_lock_loss``     1       One-cycle pulse at each lock loss
``ev_slip``          1       One-cycle pulse at each slip flag
===================  ======  ===================================================================

Restart
~~~~~~~

``restart_i`` returns the loop to acquisition when the field it was locked to has been replaced by another, which happens at both ends of a self-test (see Self-test injector). It may be high for one cycle or for many. Each cycle in which it is high takes effect two cycles later, so from the second cycle after it:

* ``lock`` and ``tracking`` are 0 and the acquisition gains apply. No ``ev_lock_loss`` is asserted and ``lock_loss_count`` does not change, because the lock was not lost to a fade.
* The frequency integrator (``freq_estimate``) and ``lock_metric`` are 0, and the counts of the lock and gear holds are cleared.
* The NCO phase keeps its value, so ``ref_o.phase`` does not step.
* The slip detector holds no bit and both of its means are 0, as after reset. No ``ev_slip`` is asserted for a bit that was held or under test, and ``slip_count`` does not change.

The integrator is cleared rather than kept because the next field comes from another source. The self-test carrier is set by ``inj.freq_word`` and a transponder can lie anywhere in ±5 kHz, so an old estimate could start the loop up to 10 kHz from the new carrier.

A lock decision, slip flag or loop update that completes in a cycle in which ``restart_i`` is high still stands, and a lock loss decided there is counted as usual. Any part of an update still in progress at the end of that cycle is dropped, so the NCO phase does not move by it, and a sample whose ``iq_i.valid`` comes in a cycle in which ``restart_i`` is high, or earlier, changes neither the loop nor the lock detector after it. Such a sample is still derotated and output as usual. The first sample after the last cycle with ``restart_i`` high opens a new lock window, so the first metric after a restart is formed from exactly the first ``16 · 2^lock_window_log2`` samples that follow it.

Reset
~~~~~

While ``rst_ni`` is low, ``ref_o.valid`` and both event pulses are low, and every status field reads zero. A sample in flight when reset is asserted is lost. After reset the NCO phase and frequency are zero, so the first sample is derotated with phase 0, the loop is in acquisition, and the lock window starts with the first sample. The first bit the slip detector can test is the one that starts at the first strobe, and it is tested when the second bit after it ends.

A sample whose ``iq_i.valid`` is asserted in the first cycle after ``rst_ni`` rises is handled like any later sample. It is derotated with phase 0 and output ``LatCarrier`` cycles later, its doubled-phase error updates the loop, so the second sample is derotated with the phase after that update, and it is the first sample of the first lock window.

Symbol timing
-------------

Each channel's symbol timing takes one derotated sample per ``ref_i.valid`` and emits one soft
bit per bit period on ``bit_o``. Samples must be at least 18 cycles apart. A unit
time is 1/16 of an IQ sample (2.5 ticks nominally), and 256 units make one bit.

Every bit boundary of the air interface lies on a positive-going zero crossing of the carrier,
and a bit lasts exactly eight carrier cycles. The bit phase is first found from the reversals of
the signal, and a crossing loop then steers its phase from the zero crossings, at the bit rate
that the carrier loop measures. Once the carrier loop is locked and the timing is locked with its
tracking gains, the strobe is slaved to the recovered carrier. It advances by eight recovered
carrier cycles per bit, and the timing only chooses which of the 16 candidates (one per IQ
sample) opens the bit. The unit takes the carrier loop's ``lock`` on the input
``carrier_lock_i``.

Configuration (``cfg.st``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
     - Reset value
   * - ``kp_acq_shift``, ``kp_trk_shift``
     - Gain of the crossing loop, the crossing error in units shifted right by this amount,
       applied to the bit phase once per counted crossing while the strobe is not slaved
       (acquisition, tracking)
     - 2, 4
   * - ``ki_acq_shift``, ``ki_trk_shift``
     - Not used. The crossing loop takes its bit rate from the carrier loop (see Crossing loop).
     - 11, 13
   * - ``step_shift``
     - A sign change counts as a crossing when the step between the two samples exceeds the
       running mean of \|``ref_i.i``\| (weight 1/16 per sample) shifted right by this amount
     - 1
   * - ``window_half``
     - Outside acquisition, only crossings within ±``window_half`` units of the expected
       boundary steer the loop, and crossings within ±2·``window_half`` enter the quality
     - 24
   * - ``hist_crossings``
     - 0 skips acquisition. Any other value enables it, and the value is not otherwise used.
     - 16
   * - ``quality_window_log2``
     - Quality window length, 2^n bits
     - 4
   * - ``lock_thresh``
     - A window is good when ``quality`` is below this value (1/256-sample units)
     - 0x0100
   * - ``lock_hold``
     - Consecutive good windows to declare lock (0 acts as 1)
     - 2
   * - ``gear_hold``
     - Bits of lock before the tracking gains apply
     - 16
   * - ``acquire_shift``
     - Leak of the reversal sum, 2^-n of the sum per sample
     - 8
   * - ``acquire_thresh``
     - Length of the reversal sum at which acquisition ends, in 1/256 of its full scale
     - 48
   * - ``exit_window_log2``
     - Exit window length, 2^n bits
     - 8
   * - ``exit_far``
     - A measured crossing is far when its \|e\| exceeds this value (units)
     - 16
   * - ``exit_thresh``
     - An exit window is bad when it holds at least this many far crossings
     - 180
   * - ``exit_hold``
     - Consecutive bad exit windows to drop lock (0 acts as 1)
     - 1
   * - ``reacquire_thresh``
     - While unlocked, a bad window returns the unit to acquisition only when ``quality`` is at
       or above this value (1/256-sample units)
     - 0x0100
   * - ``confirm_window_log2`` (4 bits)
     - Confirmation window length, 2^n bits of slaved strobe
     - 5
   * - ``move_window_log2`` (4 bits)
     - Move window length, 2^n bits of slaved strobe
     - 7
   * - ``move_margin`` (8 bits)
     - Margin of a gate sum, in 1/64 of the running mean of \|``ref_i.i``\| per counted
       reversal
     - 8
   * - ``watch_log2`` (4 bits)
     - Limit of a watch sum of a confirmed strobe, 2^n quarters of the running mean of
       \|``ref_i.i``\|
     - 5
   * - ``watch_margin`` (8 bits)
     - Margin subtracted from a watch sum at each counted reversal, in 1/64 of the running mean
       of \|``ref_i.i``\|
     - 0

Three channel fields are used (``cfg.chan[c]``), all in ticks and all with reset value 0:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``analog_delay``
     - Group delay τg of the analog path from the antenna plane to the ADC. It is subtracted
       downstream, and the symbol timing uses it to choose the candidate boundary.
   * - ``phase_delay``
     - Carrier phase delay τp of the same path: the carrier phase at the ADC equals the
       transponder's carrier phase τp earlier. For a pure delay it equals ``analog_delay``.
       Only its value modulo 40 ticks matters.
   * - ``crossing_offset``
     - Signed. It is added to the crossing estimate of each boundary before the candidate
       boundary is chosen. Set it to τg - τx, where τx is the delay from a reversal at the
       antenna plane to the zero crossing of the envelope at the ADC. It is 0 for a pure delay.

Configuration changes take effect on the next sample. A change of ``analog_delay``,
``phase_delay`` or ``crossing_offset`` reaches the stamps of bits that start at least 30 cycles
after the change, and a slaved strobe is moved onto the new grid (see Slaved strobe).

Analog paths
~~~~~~~~~~~~

The receiver is specified for the two kinds of analog path below, from the antenna plane to
the ADC input. Every channel is configured with the group delay τg and the phase delay τp of
its own path at 4 MHz and with the crossing offset that the next subsection derives, each
rounded to the nearest whole tick. ``step_shift`` is set for the kind of path. It is one field
for all three channels.

.. list-table::
   :header-rows: 1

   * - Path
     - ``analog_delay``
     - ``phase_delay``
     - ``crossing_offset``
     - ``step_shift``
   * - Anti-alias low-pass with a cutoff of 11 MHz or more (the testbenches use a
       fourth-order Butterworth at 11 MHz) and a cable or pure delay
     - τg
     - τp
     - τg - τx, within a tick of 0
     - 1
   * - The same in cascade with a receive winding tuned to 4 MHz with a quality factor of at
       most 4 (the winding alone adds τg = 102 ticks and τp = 0 at Q = 4)
     - τg
     - τp
     - τg - τx, about 31 ticks at Q = 4
     - 2

The winding slows each reversal, so the step between the two samples around its zero crossing
can be as small as a third of the running mean of \|``ref_i.i``\|. With a ``step_shift`` of 1 no
crossing of such a reversal is counted. On a carrier with no offset every reversal falls at the
same place on the sample grid, so at some places no crossing is counted at all and timing lock
is never declared.

Setting the crossing offset
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The symbol timing finds each boundary first from the zero crossings of the envelope and then
moves it to the nearest point of the carrier-phase grid, which repeats every 40 ticks. The grid
is placed at the group delay τg, so the crossing estimate must lie within 20 ticks of
``antenna time + τg``. In a pure delay the envelope crosses zero at τg. A path whose envelope
crosses zero elsewhere gives stamps that are wrong by a multiple of 40 ticks unless you set
``crossing_offset``.

τx is the time from a reversal at the antenna plane to the zero crossing of the in-phase
component of the received carrier at the ADC input, taken against the steady carrier phase
before the reversal. You can obtain it in one of two ways:

* Compute it from the transfer function H(s) of the analog path. The in-phase envelope after a
  reversal at t = 0 is the real part of ``(H(jω) - 2·g(t))·conj(H(jω)) / |H(jω)|``, where
  ``g(t)`` is the step response of ``H(s + jω)`` and ω the carrier frequency. Ignore the
  component at twice the carrier. For a single winding tuned to the carrier the envelope
  relaxes exponentially with time constant τg, so τx = τg·ln 2 and
  ``crossing_offset = τg·(1 - ln 2)``, which is 31 ticks for τg = 102 ticks.
* Measure it. Drive the antenna plane with a carrier that makes one reversal, record the ADC
  input, mix it down with the steady carrier phase and take the time at which the in-phase
  component crosses zero.

Round the result to whole ticks. Errors of a few ticks are harmless, because the stamp itself
comes from the carrier phase and only the choice of candidate depends on this value.

Acquisition
~~~~~~~~~~~

The bit phase is first found from the reversals of the carrier, which show whatever the
carrier phase, so acquisition runs alongside the carrier recovery and does not wait for it.
For every sample n, with ``i`` and ``q`` from ``ref_i``, the unit forms

``d(n) = i(n)·i(n-8) + q(n)·q(n-8)``,

the real part of x(n)·conj(x(n-8)). It is negative when a reversal lies within the half bit
before the sample. Its sign is summed against the bit phase into a complex sum with a leak:

``S(n) = S(n-1) - (S(n-1) >>> acquire_shift) + s(n)·E(p(n))``

where s(n) is +1 when d(n) is negative and -1 otherwise, p(n) is the integer bit phase of
sample n in units, and ``E(p) = round(256·cos(2πm/64)) + j·round(256·sin(2πm/64))`` with
``m = floor((p + 2) / 4) mod 64``. The shift is arithmetic and applies to each part. The sum is
zero after reset and after ``restart_i``, and the first eight samples after either do not
enter it. Over the preamble the sum points a quarter bit (64 units) past the boundary and its
length approaches 0.64 of its full scale, ``256 · 2^acquire_shift``. Over random data it keeps
the direction at about half that length, because only the ones reverse.

In acquisition the bit phase advances by exactly 16 units per sample and the loop does not
run. At each sample the unit takes the length L and the angle A (256 units per turn) of the
sum as it stood before that sample. When ``L >= acquire_thresh · 2^acquire_shift`` the estimate
is handed over: that sample advances the bit phase by 16 - P units instead of 16, where
``P = round(A - 64) mod 256`` is the boundary in units, and acquisition ends. The loop and the
quality windows start with the next sample. The sum is then set to (0, L), so that it points at
the new boundary. L and A are formed by a 12-step CORDIC, so the threshold is met to within
0.2% and P to within one unit. An ``acquire_thresh`` of 0 hands over at the first sample.

The sum keeps running outside acquisition, against the loop's bit phase. Every return to
acquisition (see below) therefore takes the estimate at the next sample when the sum is still
long enough, and the move is then small. On noise alone the sum stays short, so acquisition
does not end and no quality window is formed.

The estimate agrees with the loop when, at the last sample, ``L >= acquire_thresh ·
2^acquire_shift`` and P lies within one sample of the loop's boundary (P ≤ 16 or P ≥ 240).
While it agrees, a single good quality window declares timing lock, whatever ``lock_hold``.

Crossing loop
~~~~~~~~~~~~~

From the handover on, while the strobe is not slaved, every sample advances the bit phase by

``16 + r - c`` units,

where c is the crossing error e (in units) of a crossing counted at that sample, shifted right
arithmetically by ``kp_acq_shift`` or ``kp_trk_shift`` with the bits shifted out kept as a
fraction of the bit phase, and 0 at a sample without one. The term
``c - r`` is limited to ±15 units. r is the mean reference step, the average of d / 2048 (d as in
Slaved strobe) with a weight of 2^-8 per sample. It runs at every sample from reset, whatever
the state of either loop.

The loop therefore follows the carrier loop's measure of the bit rate, which a bit of exactly
eight carrier cycles allows, and steers only the phase. The carrier loop holds the right
frequency well before its lock detector declares lock at 6.2 dB, while an integrator of the
crossing error random-walks off over the same time. The phase excursions of the carrier loop in
that time enter r only through its average.

Slaved strobe
~~~~~~~~~~~~~

The strobe is slaved at the first sample at which ``carrier_lock_i`` (taken with
``ref_i.valid``) and ``tracking`` of the status are both 1. The crossing loop has then held
timing lock for ``gear_hold`` bits, so its boundary has settled. From then on every sample advances the bit phase
by exactly

``16 + d / 2048`` units,

where d is the change of ``ref_i.phase`` from the previous sample to this one, taken as a signed
16-bit value. The first sample after reset has d = 0. A carrier turn of the halved reference is 32 units, so a bit is exactly eight
recovered carrier cycles, and the carrier frequency offset measured by the carrier loop is the
bit-rate offset (5 kHz is 1,250 ppm, d = 40.96 per sample). The bit phase keeps 24 fraction bits
and d / 2048 needs 11, so the sum of the advances follows the reference phase exactly. The
crossing loop does not act on a slaved strobe.

At the sample at which it is slaved, the strobe is moved onto the candidate nearest its present
bit phase. The bit phase p (in units) that a sample reaches lies on a candidate when

``p · 2048 = P + G + C - D`` modulo 2^15,

where P is ``ref_i.phase`` of the sample before it, ``G = 16384 + (7 - FirTaps) · 4096``, and C
and D are ``crossing_offset`` and ``analog_delay - phase_delay`` times 4096/5, rounded (phase
units of 2^15 per 40 ticks). These are the candidates of the stamp, moved by the crossing offset.
The move is less than half a sample, so the running bit is only lengthened or shortened by it.
The strobe is not slaved at a sample at which the unit returns to acquisition.

A confirmation window of ``2^confirm_window_log2`` bits then opens. It sums the error e of every
crossing counted by the crossing rule (within ±``window_half``) and counts them. At its end, with
n crossings and the sum E:

* E ≥ 8n (the mean crossing lies half a sample or more later) moves the strobe one sample later,
* E ≤ -8n moves it one sample earlier,
* otherwise the strobe stays,

and move windows follow. A window with no counted crossing is followed by another confirmation
window. The confirmation window moves the strobe but does not confirm the candidate. At 10 and
12 dB its mean sees an offset of one sample clearly, but at 6.2 dB the noise crossings of the
counted window often dilute the mean of a strobe one sample off below the bound, and an offset of
several samples is not seen at all, because no true crossing reaches the counted window.

Every move window checks the strobe with an early-late gate at every bit boundary whose two
bits have soft values of opposite sign. With f the bit phase at the strobed sample divided by
16, the real part is interpolated linearly between samples half a sample after the boundary
(x_new, at ``0.5 - f`` samples from the strobed sample) and half a sample before it (x_old, at
``-0.5 - f``), with a weight of 8 fraction bits. With s the sign of the soft value of the bit after
the boundary, the gate sums are

* ``G_late = Σ (-x_new · s)``, which grows when the boundary lies a sample or more later than the strobe,
* ``G_early = Σ (x_old · s)``, which grows when it lies a sample or more earlier.

Both sums are taken over a move window of ``2^move_window_log2`` bits, together with A, the sum of
the running mean of \|``ref_i.i``\| (see the crossing rule) at each counted reversal. At the end
of each window, with ``M = move_margin · A / 64``, the strobe moves by one candidate:

* one sample later when ``G_late >= M`` and ``G_late > G_early``,
* otherwise one sample earlier when ``G_early >= M``,

provided the window holds counted reversals at a quarter of its bits or more (32 of 128 at
reset). A window with fewer does not move the strobe. A run of zeros sends no reversal, and with
none both sums and M would be zero, so a window would move the strobe earlier every time.

The margin therefore scales with the number of reversals in the window. The first move window
opens at the end of the confirmation window. Every window opens with its sums cleared, and the
window lengths and the margin are taken when it opens, so a new value takes effect at the next
window. A move is
applied at the first sample of the next bit whose bit phase is 128 units or more, so that the
bit in progress lasts 17 samples (later) or 15 (earlier). That bit's stamp was formed before the
move, so it lies a candidate from the next one. No bit is dropped or repeated by a move.

The candidate is confirmed at a counted reversal of a move window at which both gate sums of the
window so far lie at or below ``-8·a``, where a is the running mean of \|``ref_i.i``\| at that
reversal, while the reversal estimate P of Acquisition, as last formed before that reversal, lies
within two samples of the bit phase (P < 32 or P > 224), and while the window so far holds
counted reversals at a quarter of its bits or more. The confirmation is withdrawn at once in
each of these cases:

* at a counted reversal at which either gate sum of the window so far reaches ``+8·a``,
* at the end of a move window that moves the strobe,
* at a counted reversal at which a watch sum reaches its limit (see Watch of a confirmed
  candidate),
* when the departure of the reference, the sum of ``d / 2048 - r`` over the samples of the running
  bit and the bit before it, reaches a quarter sample (4 units) either way, with r the mean
  reference step of Crossing loop as it stood before each sample. A confirmation window then opens
  at the next sample and any pending move is cleared, as after a change of the delays, but the
  strobe is not snapped,
* when the strobe is released (see below).

On the right candidate both gate sums fall with every reversal, the larger by about 21/64 of a
at 6.2 dB and 27/64 at 12 dB (see the table below), so a confirmation takes some 20 to 40
reversals. On a candidate one sample off one of the sums rises by about as much, so it does not
reach the confirming level. Near half a bit off both sums stay close to zero, and the reversal
estimate rules such a strobe out. The departure follows the reference, and with it the slaved
strobe, against the mean bit rate, so a walk of the reference by half a turn within about six
bits withdraws the confirmation before the strobe lies half a sample off, where the stamps would
change candidate. A slower walk is partly absorbed by r and can stay below the limit, and the
watch of the confirmed candidate withdraws the confirmation instead.

.. list-table:: Slaved strobe with the reset values (``make timing-strobe-study``, double-precision model, three channels at each of +5 and -5 kHz)
   :header-rows: 1

   * - Case
     - Locked stamps
     - Locked stamps a candidate or more off
     - Withdrawals on the right candidate by the gate or a departure
     - Withdrawals on the right candidate by the watch
     - Larger gate sum per reversal on the right candidate, mean and sigma (1/64 amplitude)
     - Moves on the right candidate
   * - 6.2 dB, 52,000 bits
     - 305,418
     - none
     - none
     - 11
     - -21.5 and 4.3 (6.9 sigma below the margin)
     - none
   * - 6.2 dB, eight passages of 4,000 bits
     - 156,016
     - none
     - none
     - 9
     - -21.5 and 4.2 (7.0 sigma)
     - none
   * - 10 dB, 20,000 bits
     - 119,200
     - none
     - none
     - none
     - -25.9 and 3.1 (10.9 sigma)
     - none
   * - 12 dB, 20,000 bits
     - 119,207
     - none
     - none
     - none
     - -27.2 and 2.6 (13.8 sigma)
     - none
   * - 12 dB through the Q = 4 winding, 8,000 bits
     - 46,203
     - none
     - none
     - 1
     - -10.7 and 3.7 (5.0 sigma)
     - none
   * - 12 dB through the Q = 4 winding, four passages of 4,000 bits
     - 90,163
     - none
     - none
     - 2
     - -10.9 and 3.5 (5.4 sigma)
     - none

No departure of the reference withdrew a confirmation in these runs. The first locked stamp came
a median of 90 to 97 bits after slaving at 10 and 12 dB, 98 and 100 bits at 6.2 dB (24 slavings,
at most 992 bits) and 114 and 129 bits through the winding (12 slavings, at most 278 bits).

The same target displaced a locked strobe on the right candidate by one sample every 500 bits,
without a move of the reference, as only a fault would do. All 220 displacements at 6.2 dB and
228 at 12 dB were moved back by the first move of a confirmation or move window, with a median
delay of 190 bits at 6.2 dB and 66 bits at 12 dB and at most 249 bits, and no first move went
the wrong way. The watch withdrew each confirmation first (see Watch of a confirmed candidate).

A window of 2^7 bits keeps a false move beyond six standard deviations at 6.2 dB (below 10^-9
per window for a Gaussian sum) while a strobe one sample off is moved back within two windows.
In the model, seven carrier steps of 180 degrees per channel at 12 dB and ±5 kHz gave 21 errors
within two bits of a step over three channels and no slipped bit.

The strobe stays slaved while ``carrier_lock_i`` is asserted:

* When the carrier loop loses lock (``carrier_lock_i`` 0 at a sample), the strobe is released
  at that sample. The crossing loop takes it from where it stands, at the mean reference step
  and with the gains in force. The average of the stamp restarts. Timing lock is not dropped by
  this, because the exit rule of Status decides it. The strobe is slaved again at the next sample
  at which carrier lock and tracking hold, and its candidate is confirmed again as above.
* Every return to acquisition releases the strobe, and the strobe is slaved again only after the
  next handover, timing lock and tracking.
* A change of ``analog_delay``, ``phase_delay`` or ``crossing_offset`` while slaved moves the
  strobe at the next sample from its present bit phase onto the nearest candidate of the new
  grid, clears any pending move, withdraws the confirmation and opens a confirmation window.
* ``restart_i`` releases the strobe at once and clears both windows and any pending move.
* A 180 degree step of the received carrier does not move the strobe, because the doubled phase,
  and with it ``ref_i.phase`` modulo a half turn, is continuous. The step costs one differential
  bit error and no bit. A step of x degrees below 90 moves the reference, and with it the strobe,
  by x (at most 8 units).
* A cycle slip of the carrier loop itself (a 180 degree walk of the reference against an
  unchanged carrier, from noise or a tracked phase ramp) adds a half turn to the sum of d, which
  moves the strobe by one sample while the boundaries stay. A walk within about six bits
  withdraws the confirmation by the departure before the strobe lies half a sample off. A slower
  walk is seen by the watch, which withdraws the confirmation within the bound of Watch of a
  confirmed candidate. The confirmation window or the gate then moves the strobe back, and the
  candidate is confirmed again. A carrier phase ramp that the bit boundaries follow and that the
  carrier loop follows the other way displaces the strobe in the same way and is caught by the
  watch too.
* At 6.2 dB the strobe can be slaved with the crossing loop's boundary one or more samples from
  the true one. Such a candidate is not confirmed, because one gate sum rises for an offset of
  one to six samples and the reversal estimate lies more than two samples away near half a bit.
  The confirmation window or the gate moves the strobe back by one candidate per window before
  the candidate is confirmed.

Watch of a confirmed candidate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The move window's gate sums start from zero at its open and fall over up to 128 bits, so a strobe
displaced late in a window needs many bits to raise them to the withdrawal level. While the
candidate is confirmed, two watch sums therefore follow the gate terms of every counted reversal,
each with a floor at zero:

``W_late = max(0, W_late - x_new · s - watch_margin · a / 64)``

``W_early = max(0, W_early + x_old · s - watch_margin · a / 64)``

where x_new, x_old and s are those of the move window and a is the running mean of
\|``ref_i.i``\| at that reversal. The confirmation is withdrawn at the counted reversal at which
either sum, so updated, reaches ``2^watch_log2 · a / 4`` (8·a at reset), and ``watch_count`` adds
one. A confirmation window then opens at the next sample and any pending move is cleared, as after
a departure of the reference. Both sums are zero while the candidate is not confirmed, and a
withdrawal by any rule, a release or a restart clears them. The fields are read at each counted
reversal.

At one counted reversal the gate acts first. The reversal that confirms the candidate does not
enter the watch sums, and neither does one at which the gate withdraws the confirmation, so
``watch_count`` does not change then. When the strobe that ends a move window with a move is also
a counted reversal, the move acts first: it withdraws the confirmation, the watch does not act,
and the move is applied. A withdrawal by the watch and a departure of the reference at one sample
count as a withdrawal by the watch. ``restart_i`` in the cycle of a watch decision cancels it.

On the right candidate both gate terms have a mean of about -26/64 of a per reversal at 6.2 dB
and -30/64 at 12 dB, with a sigma of 51/64 and 30/64, so each sum stays near zero. A strobe
displaced by one candidate turns one term positive by about as much, and that sum climbs to the
limit in about 20 counted reversals at reset. The watch therefore clears the locked mark within a
bound after a displacement of the slaved strobe, whatever moved it: a cycle slip of the carrier
loop, a carrier phase ramp that the loop tracks, or a wrong move. The mark returns only when the
candidate is confirmed again on the corrected strobe. With the reset values, no bit is marked
locked with its stamp a candidate off more than 128 reversals on air (bits sent as 1) after the
first bit whose stamp lies a candidate off, and on random data more than 256 bits after it.
Without reversals the watch sums do not change, so over a run of zeros no bound in bits holds.
The framer's hold of the sync stamp's mark (see Hold of the locked mark) spans H = 4 ·
2^``watch_log2`` reversals, 128 at reset, which covers this bound. The table gives the measured
delays.

.. list-table:: Watch with the reset values (``make timing-strobe-study``, double-precision model, three channels at each of +5 and -5 kHz, one event at a random point of every 500 bits, 16,000 bits, delays in bits from the first stamp a candidate off)
   :header-rows: 1

   * - Case
     - Events that put a stamp a candidate off
     - Clear of the mark, median and worst
     - Last locked stamp a candidate off, worst, in bits and in reversals on air
   * - Reference walk of half a turn over 4 bits, 12 dB
     - 186 of 186
     - 0 and 0 (the departure withdrew every one)
     - none
   * - Reference walk over 16 bits, 12 dB
     - 186 of 186
     - 34 and 68
     - 67 and 28
   * - Reference walk over 64 bits, 12 dB
     - 186 of 186
     - 46 and 80
     - 79 and 36
   * - Reference walk over 16 bits, 6.2 dB
     - 186 of 186
     - 32 and 84
     - 83 and 40
   * - Carrier-only ramp of 180° over 16 bits, 12 dB
     - 72 of 186
     - 29 and 54
     - 53 and 27
   * - Carrier-only ramp over 64 bits, 12 dB
     - 186 of 186
     - 47 and 84
     - 83 and 40
   * - Carrier-only ramp over 16 bits, 6.2 dB
     - 11 of 186
     - 34 and 58
     - 57 and 31
   * - Carrier-only ramp over 64 bits, 6.2 dB
     - 174 of 186
     - 34 and 394
     - 110 and 57
   * - Carrier ramp of 135° over one bit that the boundaries follow, 12 dB
     - 144 of 144
     - 34 and 58
     - 57 and 29
   * - The same, 6.2 dB
     - 144 of 144
     - 35 and 84
     - 83 and 40
   * - The same through the Q = 4 winding, 12 dB
     - 144 of 144
     - 58 and 182
     - 181 and 91
   * - Carrier-only ramp over 16 bits through the winding, 12 dB
     - 50 of 186
     - 64 and 145
     - 144 and 64
   * - Displacement of the strobe by one sample, 6.2 dB (20,000 bits)
     - 220 of 220
     - 35 and 127
     - 126 and 55
   * - The same, 12 dB (20,000 bits)
     - 228 of 228
     - 33 and 67
     - 66 and 29

A carrier-only ramp over 4 bits (62.5 kHz) put no stamp off in 186 events at 12 dB, and most
ramps over 16 bits put none off either, because the carrier loop does not follow them as a slip.
The one clear after 394 bits came after the strobe had returned to within half a sample of the
boundaries by itself. In the runs without events, the watch withdrew a confirmation on the right
candidate 11 times in 305,418 locked bits at 6.2 dB (3.6 per 10^5), 9 times in 156,016 in the
eight passages at 6.2 dB (5.8 per 10^5), never in 238,407 at 10 and 12 dB, and 3 times in 136,366
through the winding at 12 dB (2.2 per 10^5). A false withdrawal costs the locked mark of the bits
until the candidate is confirmed again, about 90 bits. At 6.2 dB over 52,000 bits the watch cost
1,013 of 306,431 locked stamps (0.33%). A limit of 4 running means halves the delays, but it
withdrew 170 times per 10^5 locked bits at 6.2 dB. Blocks of 32 counted reversals, each judged
against zero, cleared the mark a median of 51 bits after a walk over 16 bits and withdrew about 40
times per 10^5 locked bits through the winding.

Status (``status.st[c]``)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
     - Reset value
   * - ``lock``
     - Timing lock
     - 0
   * - ``tracking``
     - Tracking gains in use. It is never 1 while ``lock`` is 0.
     - 0
   * - ``quality``
     - floor(16 · mean \|e\|) over the crossings of the last quality window that lay within
       ±2·``window_half``, with e in units, so the value is in 1/256-sample units. It reads
       0xFFFF after a window with no such crossing and saturates there.
     - 0xFFFF
   * - ``lock_loss_count``
     - Lock losses since reset, saturating
     - 0
   * - ``watch_count``
     - Confirmations withdrawn by the watch since reset, saturating
     - 0
   * - ``ev_lock_loss``
     - One-cycle pulse in the cycle ``lock`` falls
     - 0

Lock is declared at the end of a quality window that is good and follows ``lock_hold - 1``
good windows. While ``lock`` is 0, a bad window whose ``quality`` is at or above
``reacquire_thresh`` returns the unit to acquisition unless the window before it was good. Any
other bad window only resets the count of good windows.

While ``lock`` is 1, the quality windows no longer decide. The unit counts the far crossings,
those of the measured crossings (within ±2·``window_half``) whose \|e\| exceeds ``exit_far``,
over exit windows of 2^``exit_window_log2`` bits. The first exit window starts at the strobe
after lock is declared, and each one ends on the strobe that completes it. An exit window with at
least ``exit_thresh`` far crossings is bad, and lock is dropped at the end of the
``exit_hold``-th bad exit window in a row. The count of a window does not carry into the next.
With the reset values, noise alone puts about 231 far crossings into an exit window and a loop
on track at 6.2 dB about 119 (``make timing-lock-study``), so lock is dropped at the end of the
first whole exit window after the field ends, at most 512 bits later. Every lock loss returns
the unit to acquisition.

The input ``restart_i`` restarts acquisition at both ends of a self-test (see Self-test
injector). It may be high for one cycle or for many. From the cycle after every cycle in which
it is high, ``lock`` and ``tracking`` are 0, the count of good windows, the exit window and
the count of bad exit windows are cleared and ``quality`` reads 0xFFFF. No ``ev_lock_loss`` is
asserted and ``lock_loss_count`` does not change. From the cycle after every cycle in which it
is high, the reversal sum is zero. At the next sample, and at every sample while ``restart_i``
stays high, the unit returns to acquisition, and the quality window and the carrier-phase
average of the stamp restart. A quality window whose mean is still
being formed in a cycle in which ``restart_i`` is high is discarded: ``quality`` keeps 0xFFFF and
the window counts toward no lock decision. Acquisition then proceeds as after reset.

A locked unit must not lose timing lock over the 50,000 bits per channel of the implementation
loss run at 6.2 dB and ±5 kHz, and must hold it at 10 and 12 dB. While locked with the strobe
slaved, no bit may be lost or repeated.

Bit output and stamp
~~~~~~~~~~~~~~~~~~~~

``bit_o.valid`` is asserted for one cycle, two cycles after the ``ref_i.valid`` of the first
sample of the next bit. ``bit_o.level`` is the sum of ``ref_i.i`` over the samples of the bit,
shifted right arithmetically by 4 and saturated to ±32,767, so a 16-sample bit carries the mean
of its real part.

``bit_o.locked`` is 1 when the bit's stamp was formed under timing lock on a confirmed
candidate: at the ``ref_i.valid`` of the bit's first sample, ``lock`` was 1 and the strobe was
slaved with its candidate confirmed (see Slaved strobe), and the confirmation was not withdrawn
at that sample. It is 0 for every other bit, including the bits stamped while the strobe is
released or its candidate is being confirmed. Such bits reach
the framer like any other, and their stamps may lie a candidate or more from the boundary. The
framer passes the flag of the sync word's first bit on with its stamp, and the telegram record
marks the copy (see the record layout under Host interface).

``bit_o.stamp`` is the raw stamp of the boundary at the start of the bit whose soft value
``bit_o.level`` carries. The antenna-plane time of that boundary is
``bit_o.stamp - LatBoundary - analog_delay`` (one tick per cycle), with

``LatBoundary = LatFrontEnd + LatCarrier + CyclesPerAdcSample · (FirTaps - 1) / 2``

in cycles (411 with the current package). It is the time from the group-delay centre of an IQ
sample, at the ADC, to the ``ref_i.valid`` of that sample. The raw stamp is the value of
``time_i`` in the cycle in which ``ref_i.valid`` of the bit's first sample is asserted, plus a
signed offset given by the carrier phase, the averaged boundary phase and ``crossing_offset``.
The carrier phase is estimated from the eight samples three to ten before the bit's second-last
sample and smoothed over the preceding bits. Between bits the smoothed value advances by the
mean step of that window's reference phase, and each bit's estimate then moves it a quarter of
the way towards it. The mean step restarts at each handover and is formed like the average of
the boundary phase below, with ``k`` at most 5, so that a step enters it with a weight of no less
than 1/32. The offset places the boundary on the candidate
(a point of the carrier-phase grid, which repeats every 40 ticks) nearest the averaged boundary
phase. That is the crossing estimate plus ``crossing_offset``, counted in half carrier periods
modulo one bit and averaged over the bits since the last handover. The first bit after a
restart is taken as it is, and each later bit adds ``(v - a) · 2^-k`` to the average ``a``,
where ``2^k`` is the largest power of two not above the number of bits taken so far including
this one, and ``k`` is at most 7. The estimate of the bit itself is moved by at most
80 ticks towards the average. The average restarts at each handover and at each change of
``analog_delay``, ``phase_delay`` or ``crossing_offset``, and when the strobe is released. A bit
stamped while the strobe is slaved on a confirmed candidate takes the strobe's own candidate:
its estimate is taken as it is, with no average, so a move of the strobe moves the stamp by
exactly one candidate. While the strobe is slaved the average holds, so that a bit stamped during
the confirmation takes the crossing loop's averaged candidate. An average restarted while the
strobe is slaved takes its first bit and then holds. The offset lies between -177 and
+140 ticks plus ``40 · floor(crossing_offset / 40)`` ticks. The stamp is exact to one tick on a
noise-free stimulus when the averaged boundary phase lies within 20 ticks of the antenna time
plus ``analog_delay``. The stamp stays within one tick while the reference phase is within
22.5° of the carrier, because that is the range of the residual angle that corrects it.
A reference that moves further from the carrier, as in a cycle slip of the carrier loop, also
enters the mean step, which forgets it by 31/32 a bit. After a walk of half a turn, a stamp lies
within ``1 + 5.54·(31/32)^n + 21·(3/4)^n`` ticks of its boundary, where n counts the bits since the
last bit whose estimate window held a sample more than 22.5° from the carrier. With the strobe
free that puts the stamps back within one tick about 50 bits after the walk.

After reset, and after each restart (``restart_i``), no bit is output until acquisition has
handed over. The first bit output is the one that opens at the first strobe after the handover,
so a channel that never acquires outputs no bit and no stamp. A handover move of less than one
sample (16 units) is taken like a loop correction. A larger move takes the bit phase to the
nearest boundary, later when the estimate P of Acquisition is 128 or more and earlier otherwise.
A later move that carries the bit phase past 256 units strobes the sample and keeps only the part
of the bit phase below one sample (16 units), because the stamp needs the strobe within the first
sample. The loop or the next handover then takes up the rest. An earlier move that
takes it back across the last strobe drops the running bit, because that bit belongs to the bit
already output. In every other case the running bit is output with its stamp, which lies on the
bit phase before the move. A reacquisition during a telegram therefore neither drops nor repeats
a bit while the bit phase has drifted by less than half a bit.

Framer
------

Each channel has one framer. It takes one soft bit per bit period on
``bit_i``, finds the telegram, stores it in its banks and reports
the completion on ``done_o``. Bits must be at least 10 cycles apart (the
symbol timing delivers them about 640 cycles apart).
A one-cycle pulse on ``restart_i`` returns the framer to hunt, as described
under Capture time-out.

Detection
~~~~~~~~~

Bits are numbered k = 0, 1, 2, ... from reset or from the last time-out. For bit k with soft value
l(k), the soft differential value is l(k) x l(k-1), with l(-1) = 0. The hard
bit h(k) is 1 when that product is negative. The magnitude used for quality
is m(k) = floor(\|l(k)\| x \|l(k-1)\| / 2^15), which lies in 0 to 32,768.

The window ending at bit k holds h(k-31) as its bit 31 and h(k) as bit 0. Its
sync error count is the number of bits in which it differs from SyncWord
(0xCF74284F). A window qualifies as a sync when k >= 32 and the count is at
most 2. The sync position is k, and the telegram at position k holds payload
bits k+1 to k+960 (P[959] first) and CRC bits k+961 to k+992 (bit 31 first).
The next sync position is k+1,024.

Framing rules
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Behaviour
   * - ``FrameHunt``
     - Every qualifying window starts a capture and the state becomes
       ``FrameUnconfirmed``. After a CRC failure at an unconfirmed phase
       the window at position s+1,024 (s the failed sync position) is
       ignored, once, if the failed capture saw a rival.
   * - ``FrameUnconfirmed``
     - The first capture after hunting. A CRC-valid telegram moves to
       ``FrameConfirmed``. A CRC failure returns to ``FrameHunt``, and sets
       the ignored position when a rival was seen. A rival is a qualifying
       window at any capture position from 1 to 992.
   * - ``FrameConfirmed``
     - Only the window at the expected position is examined. If it
       qualifies, a capture starts. If it does not and fewer than two syncs
       in a row have been missed, a capture starts there anyway (coasted).
       A third missing sync in a row returns to ``FrameHunt``. A CRC failure
       after a CRC failure (two in a row) also returns to ``FrameHunt``,
       without an ignored position.

No window is examined while a capture is in progress (positions 1 to 992). A
found sync clears the count of missing syncs, and a CRC-valid telegram clears
the count of CRC failures.

Capture time-out
~~~~~~~~~~~~~~~~

A capture must not stay open when the field is gone. Three conditions end it,
and all act in the same way.

* Bit gap. If no ``bit_i.valid`` comes in the ``FramerIdleCycles`` = 2,560
  cycles (four bit periods) after a bit, the framer times out in the last of
  those cycles. A bit exactly 2,560 cycles after the previous one is taken
  normally.
* Fade. At every bit while a capture is in progress or the state is
  ``FrameConfirmed``, the sum of m(i) over the last 32 bits (over the bits
  since the last restart when there are fewer) is compared with
  F = floor(S / 16) (``FramerFadeShift`` = 4), where S is that sum
  at the last sync position that started a capture without coasting (F is 0
  after reset). When the sum is below F, that is when the soft magnitude has
  fallen about 12 dB below the sync's, the bit is not used and the framer
  times out at it.
* Restart. A pulse on ``restart_i`` acts as a bit-gap time-out in the first
  cycle, from the pulse on, that is at least 10 cycles after the last
  ``bit_i.valid`` and has no ``bit_i.valid``. A telegram whose last CRC bit
  came before the pulse therefore still completes.

At the time-out:

* A capture in progress ends. It gives no ``done_o.valid`` and no
  ``ev_crc_fail``, it is not counted in ``crc_fail_count``, and nothing of it
  reaches the voter. ``timeout_count`` increments.
* The state returns to ``FrameHunt`` with no ignored position and the counts
  of missing syncs and CRC failures cleared.
* Detection restarts as after reset. The next bit is numbered 0, its previous
  soft level is taken as zero, and windows qualify again from the 33rd bit.
* The banks and the reference bank are kept, so a repeat of the last
  CRC-valid telegram still matches after the gap.

The new state is seen from the cycle after a gap or restart time-out and 7
cycles after the bit of a fade. A time-out with no capture in progress (for instance within
a sync word) changes the state and restarts detection in the same way but
does not count. Coasting needs ``FrameConfirmed``, so no coasted capture
starts after a time-out until a CRC-valid telegram has confirmed a phase again.

Banks and repeat check
~~~~~~~~~~~~~~~~~~~~~~

Each bank holds 16 words. Words 0 to 14 carry P[959:0] with P[959] at word 0
bit 63. Word 15 is {received CRC[31:0], 32'b0}. The computed CRC (polynomial
0x04C11DB7 MSB-first, initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF, over the
960 payload bits) is compared with the received one.

The framer has four banks. Each capture writes its single copy into one bank and its combined
copy into another, and the reference bank holds the last delivered CRC-valid copy of the channel.
The choice of banks and the repeat check are described under Combining below. After reset there
is no reference, and the first capture writes its single copy into bank 0 and its combined copy
into bank 1.

Voter read port and holds
~~~~~~~~~~~~~~~~~~~~~~~~~

``read_data_o`` carries the word addressed by ``read_i`` in the cycle after
``read_i.enable``. In any other cycle it may change, because the framer uses
the port for its repeat compare when ``read_i.enable`` is low.

The repeat compare fetches one reference word between two bank words, so
``read_i.enable`` must be low in at least one cycle of every 300. The voter
never reads a channel for more than 16 cycles in a row. A port kept busy for
longer can clear ``repeat_match`` of that telegram, and the assertion
``a_reference_fetched`` reports it as a protocol error.

``hold_i[b]`` high means the voter holds bank b. The voter must raise it within
600 cycles of ``done_o`` (before the next bit), never hold more than one bank, and
never raise it for a bank that is being written. A word write into a held bank
is suppressed and that telegram then gives no ``done_o.valid``, but the
assertion ``a_held_bank_write`` reports it as a protocol error.

Completion
~~~~~~~~~~

``done_o.valid`` is a one-cycle pulse exactly 9 cycles after the cycle in
which ``bit_i.valid`` carries the last CRC bit (position 992). Its fields
are valid in that cycle.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``depth``
     - Repeats in the delivered copy, 1 for the single copy (see Combining)
   * - ``bank``
     - Bank holding the delivered copy
   * - ``crc_ok``
     - Computed CRC of the delivered copy equals its received CRC
   * - ``repeat_match``
     - See above
   * - ``sync_errors``
     - Error count of the sync window (0 to 2), or 3 for a coasted capture
   * - ``quality``
     - floor(sum of m(i) for i = s-31 to s+992, divided by 1,024), s the sync
       position
   * - ``stamp``
     - Raw stamp of bit s-31, the first bit of the sync word
   * - ``stamp_locked``
     - ``bit_i.locked`` of bit s-31, so 1 when ``stamp`` was formed under timing lock
   * - ``stamp_held``
     - 1 when ``bit_i.locked`` was 1 on every bit from s-31 up to and including the bit that
       carries the H-th hard 1 counted from bit s-31 (h(s-31) included), with H = 4 ·
       2^``watch_log2_i``, limited to 1,023 (so H is 1,023 for ``watch_log2_i`` of 8 and above),
       and ``watch_log2_i`` taken in the cycle of the ``bit_i.valid`` of the sync position s. It
       is 0 when the capture completes or ends before that bit. See Hold of the locked mark below.

Hold of the locked mark
~~~~~~~~~~~~~~~~~~~~~~~

A stamp that is marked locked can still lie a candidate off, because the symbol timing clears the
mark of a displaced strobe only within a bound counted in reversals (see Watch of a confirmed
candidate). The framer therefore holds the sync stamp's mark over the reversals that follow it
and reports the result as ``stamp_held``. A displacement of the strobe before or during the sync
word is seen by the watch within the bound, so its sync stamp is never held. The hold ends long
before the completion, so it adds no latency. H counts hard 1s, which are the reversals on air,
because the watch counts reversals, and a telegram whose data has too few reversals after its sync
word is not held. ``watch_log2_i`` is ``cfg.st.watch_log2``, used as it arrives.

Combining
~~~~~~~~~

The framer drives its channel's combiner on ``comb_ctl_o`` and takes the combined bits on
``comb_i`` (see Repeat combining). ``comb_cfg_i`` is ``cfg.comb``. Below, D is the effective depth
(``comb_cfg_i.depth``, 0 acting as 1 and values above 8 as 8). With D = 1 the framer behaves
exactly as described in the sections above, and the combined copy is never delivered.

``comb_ctl_o.start`` pulses in the cycle in which a capture starts, with ``coasted`` set for a
coasted capture and ``same_phase`` set when the capture starts at the position where a sync is
expected a whole number of telegrams after the last capture start (the framer's bit count since
that start is a multiple of 1,024, and ``same_phase`` is clear for the first capture after a
time-out). ``comb_ctl_o.drop`` pulses at every time-out (bit gap, fade or
restart, see Capture time-out), because the frame phase is then lost. ``comb_ctl_o.finish``
pulses in the cycle of ``done_o.valid`` of every completion, with ``combined`` and ``content`` as
below.

For every captured bit at position p the framer takes the single decoded bit h and the combined
bit b(p). It computes a second CRC over b(0) to b(959), with the same polynomial, initial value
and final XOR, and compares it with b(960) to b(991). It writes the combined bits into a bank of
their own in the layout of a single copy, and it counts the distance, the number of positions from
0 to 991 at which h and b(p) differ.

At the end of a repeat the copies are decided:

* The single copy is delivered when its CRC is valid.
* Otherwise the combined copy is delivered when its CRC is valid, ``comb_i.depth`` >= 2,
  ``comb_i.voided`` is 0, the capture was not coasted and the distance is at most
  ``comb_cfg_i.distance``.
* Otherwise the single copy is delivered with ``crc_ok`` clear, as in version 1.0.

The content rule trips (``comb_ctl_o.content``) when ``comb_i.depth`` >= 2 and either the
distance exceeds ``comb_cfg_i.distance`` or the single copy is CRC-valid and the distance is not
zero. A repeat whose content differs from the accumulation therefore restarts it, and so does a
valid single copy that the combined decisions do not match.

``done_o.crc_ok`` is the CRC result of the delivered copy, ``done_o.bank`` its bank and
``done_o.depth`` its depth (1 for a single copy, ``comb_i.depth`` for a combined one). A repeat is
valid when its delivered copy is CRC-valid.

Banks
^^^^^

The framer has four banks (``NumBanks``). The reference bank holds the last delivered CRC-valid
copy. At the start of a capture the single copy takes the lowest-numbered bank that is neither the
reference nor held by the voter, and the combined copy the next such bank. There are always two,
because the voter holds at most one bank of a channel. At the completion the delivered copy's bank
becomes the reference when that copy is CRC-valid. ``repeat_match`` is 1 when the delivered copy
is CRC-valid, a reference existed at the start of the capture, and all 16 words of the delivered
copy equal the reference's words.

Phase rules with combining
^^^^^^^^^^^^^^^^^^^^^^^^^^

The framing rules above hold with "CRC-valid telegram" read as a valid repeat and "CRC failure" as
a repeat that is not valid, so a phase is confirmed by a valid combined copy and a confirmed phase
returns to hunt only after two repeats in a row in which neither copy was valid. One rule is added
for an unconfirmed phase:

* A repeat at an unconfirmed phase that is not valid returns to ``FrameHunt`` only when it is the
  D-th such repeat since the phase was found. Before that the phase is held: the state stays
  ``FrameUnconfirmed`` and only the window at the expected position is examined. If it qualifies,
  a capture starts there. If it does not, the state returns to ``FrameHunt`` with no ignored
  position. The D-th failure returns to ``FrameHunt`` and sets the ignored position when its
  capture saw a rival, as in version 1.0.

With D = 1 this is the version 1.0 rule. A capture in hunt that lands on the phase of the
accumulation (``same_phase``) restarts nothing, so a phase lost and found again keeps its repeats.

The false sync of design review DR-3 (a sync-like pattern inside the repeating telegram) is held
for at most D repeats, because none of its copies is ever CRC-valid. The D-th failure sets the
ignored position, and the true sync is found within the next telegram. The framer therefore
escapes a false sync within D + 1 telegram periods (1,024 · (D + 1) bits) of its first capture,
against one telegram period plus the rest of the first at D = 1.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``state``
     - ``FrameHunt``, ``FrameUnconfirmed`` or ``FrameConfirmed``
   * - ``sync_count``
     - Qualifying windows that started a capture (coasted captures not counted)
   * - ``crc_ok_count``
     - Completions whose delivered copy, single or combined, is CRC-valid
   * - ``crc_fail_count``
     - Completions in which neither copy was delivered CRC-valid
   * - ``repeat_count``
     - Completions with ``repeat_match``
   * - ``ev_crc_fail``
     - One-cycle pulse in the cycle of ``done_o.valid`` when the delivered copy is not CRC-valid
   * - ``timeout_count``
     - Captures ended by a time-out (bit gap or fade)

The counters are 16 bits and saturate at 65,535. The state changes 7 cycles
after the bit that starts a capture or misses a sync, and 9 cycles after the
last CRC bit (with ``done_o``).

Reset
~~~~~

Reset returns the framer to ``FrameHunt`` with all counters zero, no
capture, no ignored position and no reference. The previous soft level is
taken as zero, and windows qualify again only from the 33rd bit after reset.
The bank contents are kept but are not used for the repeat check.

Repeat combining
----------------

A transponder repeats its telegram back to back for as long as it is powered, so a channel sees the
same 992 header, data and CRC bits again every 1,024 bits. Each channel has one combiner
(``qf_combiner``) that adds the coherent soft bits of these repeats, weighted by the channel's
amplitude, into one accumulator per bit position. This is maximal-ratio combining of the repeats
of one channel, and N repeats of equal level gain up to 10·log10(N) dB. The framer decodes the
combined bits beside the bits of the repeat itself and can deliver either copy to the voter.

Channels are never combined with each other. A copy that depended on several channels could let a
fault of one channel make a second copy agree with it, and the vote's rule that two independent
channels must hold identical CRC-valid copies would no longer hold. The voter is therefore
unchanged in what it accepts, and the combiner only gives each channel a better copy of its own.

At 6.2 dB a coherent soft bit has the wrong sign with a probability of about 0.2%. A wrong sign
costs two neighbouring decoded bits, so a single copy of 992 bits is CRC-valid in only about 15% of
the repeats, while the combination of two repeats is valid in about 98%. A passage of a few
telegrams at that level therefore still gives accepted records with a depth of 2 to 4.

Combining is off at the reset value (``comb.depth`` = 1). The block then behaves exactly as
version 1.0 did, and every combining count stays at zero.

Configuration (``cfg.comb``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fields are applied with the rest of the configuration, outside a passage, and the load is a
restart of every combiner (see Restarts).

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 64

   * - Field
     - Width
     - Reset
     - Meaning
   * - ``depth``
     - 4
     - 1
     - Repeats combined at most, 1 to 8. A value of 0 acts as 1 and values above 8 act as 8.
       Depth 1 turns combining off.
   * - ``distance``
     - 8
     - 32
     - Content distance in bits. A combined copy is delivered only when the repeat's own decoded
       bits differ from the combined decoded bits in at most this many positions.
   * - ``step_thresh``
     - 5
     - 12
     - Disagreements among the last 16 bits of a repeat that declare a polarity step (see
       Polarity). Values below 9 act as 9 and values above 16 act as 16.

The reset values of ``distance`` and ``step_thresh`` are set from the double-precision model of
the combiner (see Model figures).

Positions and repeats
~~~~~~~~~~~~~~~~~~~~~

A repeat is one capture of the framer, from the first bit of its sync word to its last CRC bit.
Its bit at position p (0 to 991) is the framer's bit s + 1 + p, with s the sync position, so
positions 0 to 959 carry P[959:0] and positions 960 to 991 the received CRC. The framer tells the
combiner where each repeat starts and ends on ``ctl_i`` (see Framer, Combining), and the combiner
counts the positions itself.

The accumulation holds the repeats added since the last restart. Its depth n is the number of
repeats in it, the one in progress included, and reads 0 after reset.

Soft bits, polarity and weight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The combiner takes the symbol timing's soft bit ``bit_i.level`` (l), the same bit that the framer
takes. A soft bit carries the coherent sign of the received symbol times the reference's 180°
ambiguity, so every repeat is first turned to a common polarity at its sync word.

The sync pattern ``CombSyncPattern`` = 0x75A7CF8A holds the coherent signs of the 32 sync bits
relative to the last one. Bit i is set where the bit i places before the last sync bit has the
opposite sign, so bit 0 is clear and bit i+1 equals bit i XOR ``SyncWord``\ [i]. At the start of a
repeat the combiner takes the signs of the soft bits of the sync word, g(i) = 1 when l(s - i) < 0,
and counts D = the number of i in 0 to 31 with g(i) different from ``CombSyncPattern``\ [i]. The
repeat's polarity is σ = +1 when D <= 16 and σ = -1 when D > 16. Its corrected soft bit at
position p is u(p) = σ · l(s + 1 + p). After this correction the last sync bit is positive in
every repeat, whatever the polarity of the reference.

The weight of a bit is the channel's running amplitude. With A the amplitude sum, zero after
reset, every bit of the channel (inside a repeat or not) updates

``A <- A - floor(A / 16) + |l|``

and the weight w of a bit is floor(A / 16) as it was before that bit's update, or 0 while the
channel's own passage is closed (``open_i`` low with the bit). The passage closes when the
channel's envelope has stayed below its exit threshold for the exit hold. A single envelope
sample below the threshold does not zero the weight, because at 6.2 dB the noise alone takes one
sample in a few hundred below it at a usual level (see Model figures), and a rule on single
samples would void nearly every repeat. The term of the bit is

``t(p) = floor(u(p) · w / 2^10)``,

a signed value. The symbol timing saturates l to ±32,767, so w is at most 32,767 and every term
lies within ±1,048,513, which fits 21 bits (``CombTermWidth``). The accumulator of each position is
24 bits (``CombAccWidth``), which holds eight terms at full scale (8 · 1,048,513 < 2^23) without
overflow.

Accumulation and combined bits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first repeat after a restart is written: its terms replace the stored values, so no clearing
pass is needed. Every later repeat is added. With a correction at position f stored (see
Polarity), the effective value of position p is the stored value negated for p >= f and the stored
value otherwise, and a term is stored negated at those positions. In the following, S(p) is the
effective value before the repeat's own term.

The combined decision of position p is d(p) = 1 when t(p) < 0 for a written repeat, and when
S(p) + t(p) < 0 for an added one. With d(-1) = 0 (the last sync bit, positive after the
correction), the combined bit is

``b(p) = d(p) XOR d(p-1)``.

It is the differential decode of the combined decisions and equals the telegram bit when the
accumulation holds that telegram and the noise does not flip a decision. The combiner reports
b(p) on ``comb_o`` exactly ``CombLatency`` = 5 cycles after the ``bit_i.valid`` of that bit, so
it reaches the framer with the bit's own decision, and the combined copy is complete at the same
cycle as the single copy.

A term joins the stored value unless a polarity step is declared while it lies in the step window
(the 16 most recent bits of the repeat). When the window moves past it, or the repeat ends, it is
stored. A term discarded by a step is never stored. Note that the decision d(p) of a bit is taken
with the polarity in force at that bit, so a step costs the combined copy of its own repeat the
bits before its declaration.

Polarity
~~~~~~~~

A 180° slip of the reference against the carrier inverts the soft bits from the slip on. The sync
word fixes the polarity once per repeat, and within a repeat the combiner compares the signs of an
added repeat with the accumulation.

For every bit of an added repeat, the bit disagrees when u(p) < 0 and S(p) >= 0, or u(p) >= 0 and
S(p) < 0. The step window holds the disagreement flags of the most recent 16 bits of the repeat
since its start or the last step (fewer at first). When the number of disagreements in it reaches
the effective ``step_thresh``, a step is declared at that bit p:

#. The terms in the window, p included, are discarded.
#. The change point j is found in the window, oldest bit first: for each split k from 0 to the
   window length W, the score is the number of agreeing bits before the split plus the number of
   disagreeing bits from the split on, and j is the position of the first bit after the split
   with the highest score (the earliest split on a tie; a split at W gives j = p + 1).
#. If the previous repeat of the accumulation declared its last step at the same change point j,
   the accumulation, not the repeat, holds the step. When no correction is stored, a correction
   at f = j is stored and the repeat keeps its polarity. When a correction is already stored, the
   combiner restarts with cause Step.
#. Otherwise the repeat's polarity σ is inverted for its remaining bits.
#. The window is emptied, the change point is kept as this repeat's last step, and
   ``step_count`` rises by 1 (``correct_count`` too when a correction was stored).

A slip in a repeat that is added therefore costs at most the 16 bits of the step window of that
repeat's contribution. Its own combined copy may fail, because its decisions before the
declaration used the old polarity, and the next repeat's copy is whole again.

A slip in the first repeat after a restart is written into the accumulation. Every later repeat
then steps against the accumulation at the slip's position. The second repeat declares a step and
is inverted from there on, which keeps the accumulation consistent but leaves its combined bit at
the slip wrong. The third repeat declares a step at the same change point, and the accumulation is
corrected from it. The combined copies of the second and third repeats can therefore fail, and
from the fourth repeat on no combined bit is left wrong by the slip. The same holds for a slip in
any added repeat that the next two repeats see at the same change point.

Delivery
~~~~~~~~

At the end of a repeat the framer decides which copy goes to the voter (see Framer, Combining).
The single copy comes first, as in version 1.0. The combined copy is delivered only when the
single copy is not CRC-valid and every condition below holds:

* its CRC is valid,
* the accumulation holds at least two repeats (n >= 2),
* the repeat's own sync word was found at the expected position (a coasted repeat delivers no
  combined copy),
* no restart cause was seen while it was in progress (see Restarts), so carrier lock, timing
  lock and the channel's open passage held on every bit, with a weight above zero (a lost lock or
  passage in its sync word makes the repeat a written one, which gives no combined copy),
* the repeat's own decoded bits differ from the combined bits in at most ``distance`` positions.

Either copy reaches the voter in the same cycle, with the repeat's own sync stamp, locked mark and
hold, and with its depth: 1 for the single copy and n for the combined one. A combined copy
vouches only for content that was sent within its repeats, and its depth tells the reader how many
repeats that spans.

When the transponder changes its content, the first repeat of the new content trips the content
rule if it differs in more than ``distance`` bits, so the new content is combined from the next
repeat on. A change within ``distance`` bits cannot be told from noise at the operating level, and
the depth restart clears the old content at the latest, so every channel combines the new content
alone within D repeats of the change (D the effective depth). A valid single copy of the new
content restarts the accumulation at once and outranks combined copies in the vote.

Restarts
~~~~~~~~

A restart ends the accumulation, and the next repeat is written. Each cause below is seen in a
cycle. A repeat is in progress from the cycle after its start to its finish or drop, both
included. A cause seen while a repeat is in progress voids that repeat's combined copy, and
``comb_o.voided`` reads 1 until the next start. A cause seen in the cycle of a start belongs to
that start (it makes the repeat a written one) and does not void it.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Index
     - Cause
     - Seen
   * - 0
     - Frame
     - ``ctl_i.drop`` (the frame phase is lost to a time-out, a fade or a framer restart), or
       ``ctl_i.start`` with ``same_phase`` clear
   * - 1
     - Loop
     - ``restart_i``, the restart of the carrier and timing loops at the start and end of a
       self-test
   * - 2
     - Config
     - ``apply_i``, a load of the active configuration
   * - 3
     - Lock
     - A bit with ``carrier_lock_i`` or ``timing_lock_i`` low
   * - 4
     - Passage
     - A bit with ``open_i`` low or with a weight of zero
   * - 5
     - Content
     - ``ctl_i.finish`` with ``content`` set
   * - 6
     - Step
     - A second correction was needed (see Polarity)
   * - 7
     - Depth
     - A start with n equal to the effective depth and no other cause seen

A start takes a restart when any cause was seen since the previous start or in its own cycle,
when n has reached the effective depth, or when n is 0 (the first start after reset). The repeat that starts is then written and n becomes 1, the stored
correction and step records are cleared, and the restart is counted in ``restart_count`` of its
cause. The cause is the first one seen since the previous start, the lowest index among several
seen in one cycle, or Depth when none was seen. A restart is counted only when the effective
depth is 2 or more and the accumulation held at least one repeat. Otherwise the repeat that
starts is added and n rises by 1.

Note that a bit with lock or passage lost is a cause wherever it falls, so a repeat whose sync word
holds such a bit is written and gives no combined copy. The self-test injects below the entry
threshold and holds no channel open, so combining never forms a copy of a test telegram, and the
loop restarts at the start and end of a self-test restart every accumulation.

At depth 1 every repeat is written, no combined copy is delivered and no count changes.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 8 18 56

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cfg_i``
     - in
     - ``qf_comb_cfg_t``
     - ``cfg.comb``
   * - ``restart_i``
     - in
     - 1
     - Loop restart pulse (cause Loop)
   * - ``apply_i``
     - in
     - 1
     - Configuration load pulse (cause Config)
   * - ``carrier_lock_i``, ``timing_lock_i``
     - in
     - 1, 1
     - The channel's carrier lock and timing lock, sampled with each ``bit_i.valid``
   * - ``open_i``
     - in
     - 1
     - The channel's own passage is open, sampled with each ``bit_i.valid``
   * - ``bit_i``
     - in
     - ``qf_bit_t``
     - Soft bits of the symbol timing, as the framer takes them
   * - ``ctl_i``
     - in
     - ``qf_comb_ctl_t``
     - Repeat start and end from the framer
   * - ``comb_o``
     - out
     - ``qf_comb_bit_t``
     - Combined bit and the state of the accumulation
   * - ``status_o``
     - out
     - ``qf_comb_status_t``
     - Status

``ctl_i`` carries one-cycle pulses from the framer, each with its qualifiers in the same cycle:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ``start``
     - A repeat starts. It comes in the cycle of the framer's capture start, after the
       ``bit_i.valid`` of the sync position s and before the next one.
   * - ``coasted``
     - With ``start``, no sync word was found for the repeat
   * - ``same_phase``
     - With ``start``, the sync position lies a whole number of telegrams after the last start
   * - ``drop``
     - The frame phase is lost
   * - ``finish``
     - The repeat's copies are decided, in the cycle of the framer's completion
   * - ``combined``
     - With ``finish``, the combined copy was delivered
   * - ``content``
     - With ``finish``, the content rule tripped (see Framer, Combining)

``comb_o.valid`` is a one-cycle pulse exactly ``CombLatency`` cycles after every ``bit_i.valid``,
and ``comb_o.bit_value`` is b(p) for a bit at position p of a repeat (its value outside a repeat is
not specified). ``comb_o.depth`` is n and ``comb_o.voided`` the void state of the repeat in
progress, both valid in every cycle. ``comb_o.depth`` is final from the cycle after a start, and
``comb_o.voided`` shows a cause from the cycle after it is seen. A ``bit_i.valid`` comes at least
10 cycles after the previous one, and a start, drop or finish never meets a ``bit_i.valid`` or
``comb_o.valid``.

Status (``status.comb[c]``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Field
     - Width
     - Meaning
   * - ``depth``
     - 4
     - Repeats in the accumulation (n)
   * - ``flip``
     - 1
     - A correction is stored
   * - ``combined_count``
     - 16
     - Combined copies delivered (``finish`` with ``combined``)
   * - ``step_count``
     - 16
     - Polarity steps declared
   * - ``correct_count``
     - 16
     - Corrections of the accumulation
   * - ``restart_count[k]``
     - 8 x 16
     - Counted restarts of cause k (index as in Restarts)

The counters are 16 bits and saturate at 65,535.

Reset
~~~~~

Reset empties the accumulation (n = 0, no correction, no step records, no cause seen), clears the
amplitude sum and every counter. The accumulator memory keeps its contents, and the first repeat
after reset is written, so they are never read. A repeat in progress when reset is asserted is
lost.

Model figures
~~~~~~~~~~~~~

The double-precision model of the combiner (``make combine-model``) runs the front end, loops and
symbol timing in floating point on the same stimulus as the testbench and combines the repeats
by the rules above. Its figures set the reset values of ``distance`` and ``step_thresh``, and
the design notes of the combiner give them in full.

.. list-table:: Model figures at 6.2 dB per repeat, ±5 kHz (``make combine-model``)
   :header-rows: 1
   :widths: 45 55

   * - Figure
     - Model
   * - Pb of the combined bits of two repeats
     - 7.9·10⁻⁵ over 709,280 bits (2.8·10⁻⁴ is reached at 5.52 dB per repeat)
   * - Reception at depth 4, six telegrams, 100 passages
     - 100 accepted, 8 on single copies alone
   * - Content distance of an unchanged telegram
     - mean about 5 bits, none above 20, probability above 32 of 2.9·10⁻⁸ per repeat
   * - Content distance of a changed telegram of random content
     - 307 or more
   * - False polarity steps at ``step_thresh`` 9 to 16
     - none over 709,280 added bits
   * - Declaration of a 180° step at ``step_thresh`` 12
     - all 45 declared, a median of 11 and at most 12 bits after the step

The reset value 32 of ``distance`` keeps false content trips below 10⁻⁶ per repeat down to
5.7 dB per repeat, while a changed telegram trips at once. The reset value 12 of ``step_thresh``
declares a step within 12 bits and keeps false steps below 10⁻⁶ per repeat down to about 1.5 dB.

Voter
-----

The voter collects the compensated completions ``done_i`` (the framers'
``done_o`` delayed by ``LatCompensation`` cycles, stamps referred to the
antenna plane) into groups and votes each group.

Configuration
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Reset
     - Meaning
   * - ``vote.window_cycles``
     - 3,840
     - Cycles, counted from the first completion of a group, during which
       completions join (six bit periods)
   * - ``vote.join_tolerance``
     - 2,880
     - Largest distance in ticks of a member's stamp from the group centre
       (4.5 bit periods)
   * - ``vote.stamp_tolerance``
     - 16
     - Largest distance in ticks between two locked members' stamps that agree (see Stamp
       comparison). Keep it below 20 ticks, half a candidate.

Groups
~~~~~~

A channel is eligible in a cycle when ``chan_enable_i`` and
``chan_healthy_i`` are both set for it. The first eligible completion, in
cycle t0, opens a group. An eligible completion in cycle t joins when its
channel has not joined yet and t - t0 < ``window_cycles`` (t = t0 always
joins). The group closes in the cycle in which every eligible channel has
joined, or in cycle t0 + ``window_cycles`` - 1, whichever is first. The vote
starts in the next cycle.

Completions are ignored (not joined, bank not held) when the channel is not
eligible, when it has already joined the open group, and from the close of a
group until its vote has ended.

An ignored completion of an eligible channel is lost and adds 1 to
``lost_count``. This covers a completion in cycle t when its channel has
already joined the open group, or when t lies from the first cycle of the vote
up to and including the cycle in which the last record word is accepted (for a
rejected group, up to the cycle before ``ev_reject``). Completions of several
channels in one cycle add one each. Completions of a channel that is not
eligible are never counted. A vote whose record waits for ``rec_ready_i``
therefore counts every completion that arrives while it waits.

``hold_o[c][b]`` is set in the cycle after channel c joins with bank b and is
cleared in the cycle after the last record word is accepted, or in the cycle
of ``ev_reject`` for a rejected group. Every joined channel is held,
outliers included. A channel never has more than one bank held.

Members and centre
~~~~~~~~~~~~~~~~~~

The centre of a set of stamps is the median of three, the mean of two rounded
down (first + floor((second - first) / 2) with the difference taken as a
signed 64-bit value), or the single stamp. Stamps are ordered by the sign of
their 64-bit difference, which is correct across the wrap of the time base.

A joined channel is a member when its stamp lies within ``join_tolerance``
ticks of the centre of the joined stamps (distance <= ``join_tolerance``).
Otherwise it is an outlier. With two joined channels further apart than twice
the tolerance both are outliers and the group is rejected. This test takes
every joined stamp, whatever its ``stamp_locked``. A stamp formed before timing
lock that is one candidate (40 ticks) off lies far inside the tolerance, so its
channel stays a member and its copy still votes.

Decision
~~~~~~~~

The words of all members are compared in full (16 words). The telegram is
accepted when two members have ``crc_ok`` set and identical copies. The agree
mask holds the members whose copy equals the accepted copy.

A member's copy is combined when its completion has ``depth`` of 2 or more, and single
otherwise. A CRC-valid single copy outranks combined copies. When a member with a CRC-valid single
copy and a member with a CRC-valid combined copy hold different copies, the group is in conflict
and is decided on its single copies alone: the telegram is accepted only when two members with
CRC-valid single copies are identical. A combined copy vouches only for content sent within its
repeats, so after a content change a combined copy can hold the old content while a single copy
holds the new one. The conflict then costs at most a rejected group, and neither copy is counted
as a fault of its channel (see Safety monitor). Without a conflict every CRC-valid copy votes as
above, combined or single. The disagreement
count of a member is the number of bits, over all 16 words, in which its copy
differs from the bitwise majority of the members' copies. With two members the
lower channel's bit counts as the majority.

A header ``P[959:956]`` of 4'hF makes the record a self-test record
(``RecSelfTest``). If ``selftest_active_i`` was low in the cycle that opened the
group (its first completion, t0), the record also sets ``flags[FlagSelfTestOutside]``
and ``ev_selftest_outside`` pulses. The state at the open is used because a self-test
that is aborted while its last copy is being voted must not make that copy an
outside one. Other accepted telegrams are ``RecTelegram``. A rejected group leaves
no record and pulses ``ev_reject``.

``odo_i`` is latched in the first cycle of the vote.

Stamp comparison
~~~~~~~~~~~~~~~~

The locked members of an accepted telegram are its agreeing members whose completion has
``stamp_locked`` set. A locked member is also held when its completion has ``stamp_held`` set
(framer section, Hold of the locked mark). The locked members' stamps are compared in pairs. Two
locked stamps agree when their distance (the magnitude of their signed 64-bit difference) is at most
``stamp_tolerance`` ticks. Stamps on their candidate lie within a few ticks of each other, and the
tolerance stays below half a candidate, so a stamp a candidate (40 ticks) off never agrees with
one on its candidate.

A locked member is apart when the comparison leaves its stamp out:

.. list-table::
   :header-rows: 1

   * - Locked members
     - Agreeing pairs among them
     - Apart
   * - 3
     - 3 or 2
     - none
   * - 3
     - 1
     - the member outside the agreeing pair
   * - 3
     - 0
     - all three
   * - 2
     - 1
     - none
   * - 2
     - 0
     - the member that is not held when exactly one of the two is held, otherwise both
   * - 1 or 0
     - (no comparison)
     - none

A member apart from an agreeing pair is decided by the majority of the locked members. Between two
locked members that disagree, the held one decides, because the other one's mark did not hold
over the reversals that follow its sync word. Where nothing decides, both are apart. The apart members are in the
header's ``stamp_apart`` mask and in ``stamp_apart`` of the vote result, from which the safety
monitor counts a stamp disagreement against each of them.

Fused stamp
~~~~~~~~~~~

The fused stamp of an accepted telegram (record word W2) is the centre of the stamps of the held
locked members that are not apart, when there is one. The record then says that the fused stamp
is trusted. When there is none, the fused stamp is the centre of all the agreeing members'
stamps, and the record says that it is not trusted (``flags[FlagStampUntrusted]`` of the header
and ``stamp_untrusted`` of the vote result). This covers a telegram whose members were all
stamped before timing lock, as the first telegram after field onset is, a telegram whose locked
stamps were not held, as after a carrier phase ramp common to all channels, and a comparison that
nothing decides.

.. list-table::
   :header-rows: 1

   * - Held locked members that are not apart
     - Fused stamp
     - Trusted
   * - 3
     - Median of the three
     - yes
   * - 2
     - Mean of the two
     - yes
   * - 1
     - Its own stamp
     - yes
   * - 0
     - Median of three or mean of two over every agreeing member, or the single one
     - no

A stamp formed before timing lock, or not held, can lie a candidate off, and a mean of two moves
by half of any error, so such stamps are left out while a held one is at hand. Use W2 for
odometry only when the untrusted flag is clear. The header's ``prelock`` mask holds the members
that are not held locked (``stamp_locked`` or ``stamp_held`` clear), and W3 to W5 still carry
every joined channel's own stamp, so you can form another estimate from the record if you need
one.

Result and expected words
~~~~~~~~~~~~~~~~~~~~~~~~~

Every decided group, accepted or rejected, gives one cycle of ``result_o.valid``, in the cycle
after the decision (the cycle of ``ev_reject`` for a rejected group). The other fields hold their
values in that cycle only.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``accepted``
     - The telegram was accepted
   * - ``selftest``
     - Accepted with a header in the self-test range (a ``RecSelfTest`` record)
   * - ``eligible``
     - Channels with ``chan_enable_i`` and ``chan_healthy_i`` set in the cycle that opened the group
   * - ``joined``
     - Channels that joined the group, outliers included
   * - ``member``
     - Joined channels that are not outliers
   * - ``crc_ok``
     - Joined channels whose completion had ``crc_ok`` set
   * - ``agree``
     - The agree mask of an accepted telegram, 0 for a rejected group
   * - ``expect_match``
     - Members with ``crc_ok`` whose 16 words all equal the expected words
   * - ``stamp_apart``
     - The apart members of an accepted telegram (see Stamp comparison), 0 for a rejected group
   * - ``stamp_untrusted``
     - The accepted telegram's fused stamp is not trusted (see Fused stamp), 0 for a rejected
       group
   * - ``combined``
     - Joined channels whose copy is combined (``depth`` of 2 or more)
   * - ``conflict``
     - The group was in conflict and was decided on its single copies (see Decision)

In every cycle of the first pass in which the members' words are read, ``expect_read_o.enable``
is high and ``expect_read_o.word`` carries the same word number as the members' reads, 0 to 15.
``expect_data_i`` must hold that word of the expected telegram, in the bank layout, in the next
cycle, as a framer bank answers a read. It is read in every vote, whether or not a self-test is
running, and ``expect_match`` is meaningful only while the source of ``expect_data_i`` holds the
telegram it expects.

A channel that turns unhealthy while a group is open keeps its place when it has already joined.
If it has not joined, its later completions are ignored and the close of the group no longer
waits for it, because ``chan_healthy_i`` is sampled in every cycle.

Timing
~~~~~~

With ``rec_ready_i`` high a vote takes about 75 cycles from its start to the
last record word (73 in the unit test), and it always ends within 4,500
cycles, not counting cycles in which a record word waits for ready. A rejected
group's ``ev_reject`` is high in cycle s + 29, where s is the first cycle of its
vote. While a
record waits, the voter keeps its holds and starts no other vote.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``accepted_count``
     - Accepted telegrams, self-test records included
   * - ``rejected_count``
     - Rejected groups
   * - ``selftest_count``
     - Accepted self-test records
   * - ``outlier_count``
     - Joined channels dropped as outliers, one per channel
   * - ``disagree_count[c]``
     - Accepted telegrams in which channel c was a member and not in the
       agree mask
   * - ``lost_count``
     - Completions of eligible channels that were lost (see Groups)
   * - ``stamp_apart_count``
     - Apart members of accepted telegrams, one per channel
   * - ``stamp_untrusted_count``
     - Accepted telegrams whose fused stamp is not trusted
   * - ``ev_reject``
     - One-cycle pulse per rejected group
   * - ``ev_selftest_outside``
     - One-cycle pulse per self-test record of a group that opened with
       ``selftest_active_i`` low

The counters are 16 bits and saturate at 65,535.

Reset
~~~~~

Reset clears every hold, the record output, the open group and the counters.
A vote in progress is abandoned and leaves no record.

Field profile and passage
-------------------------

Each channel forms an envelope from its own I/Q samples and opens and closes on two thresholds.
The fusion combines the channels into one passage, drives ``passage_active`` and writes passage
records. All passage stamps are compensated by ``LatEnvelope`` and the channel's
``chan[c].analog_delay``, so they refer to the antenna plane.

Configuration
~~~~~~~~~~~~~

The three channels share ``pass``. Each channel registers it on every cycle, so a change applies
one cycle later.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``pass.entry_thresh``
     - 32
     - 0x0010_0000
     - Envelope level (mean of I² + Q², in LSB² of the 16-bit I/Q) above which a sample counts
       toward entry. It must not be below ``exit_thresh``.
   * - ``pass.exit_thresh``
     - 32
     - 0x0008_0000
     - Envelope level below which a sample counts toward exit. It is also the level from which
       the profile window and the centroid weight are taken.
   * - ``pass.entry_hold``
     - 8
     - 4
     - Consecutive samples above ``entry_thresh`` needed to open a channel (0 acts as 1)
   * - ``pass.exit_hold``
     - 8
     - 4
     - Consecutive samples below ``exit_thresh`` needed to close a channel, and to end the profile
       window of a closed channel (0 acts as 1)
   * - ``pass.stopped_limit``
     - 24
     - 500,000
     - Envelope samples (2 µs each) from the first sample of the profile window after which an
       open channel is stopped. The reset value is one second.

Envelope and LatEnvelope
~~~~~~~~~~~~~~~~~~~~~~~~

After reset, the I/Q samples of each channel are taken in groups of 16, the first sample after
reset starting the first group. The envelope sample of a group is floor(Σ (I² + Q²) / 16) over
its 16 samples. Its raw stamp is ``time_i`` in the cycle in which ``iq_i.valid`` is asserted for
the first sample of the group. Envelope samples are numbered k = 0, 1, ... from the first sample
of the current profile window.

``LatEnvelope`` is the distance in cycles from the capture of the centre of a group to its raw
stamp. The centre is ADC sample 4n + 33 - (FirTaps - 1)/2 for a group that starts with I/Q sample
n. Then

LatEnvelope = LatFrontEnd + (CyclesPerAdcSample · (FirTaps - 1) - CyclesPerIqSample ·
(SamplesPerBit - 1)) / 2,

which is 90 cycles with LatFrontEnd = 15 and FirTaps = 76.

Channel rules
~~~~~~~~~~~~~

Each envelope sample is compared with both thresholds. It is above entry when it is greater than
``entry_thresh`` and below exit when it is less than ``exit_thresh``.

A closed channel opens when ``entry_hold`` consecutive samples are above entry. It then reports
``PassEntry``, stamped with the first sample of that run. An open channel closes when
``exit_hold`` consecutive samples are below exit. It then reports ``PassExit``, stamped with the
first sample of that run (sample X). An open channel whose sample index reaches
k ≥ ``stopped_limit`` before its exit completes reports ``PassStopped``, stamped with that
sample. Its later ``PassExit`` has ``centre_valid`` = 0.

The profile window decides which samples the centre is formed from. Both flanks are treated
alike, so the centre does not depend on the hysteresis between the two thresholds. While the
channel is closed, each sample either drops the window or belongs to it.

- A sample drops the window when it is not above entry and it ends a run of at least
  ``exit_hold`` consecutive samples below exit. Reset and a close count as such a run, so a
  channel has no window after either until a sample belongs to one.
- A sample that is not above entry also drops the window when the channel's ``selftest_i`` is
  high in the cycle in which that sample's ``level_o.valid`` is high. ``selftest_i`` is high while
  the self-test injector drives its field, which may lie between the thresholds for the whole
  self-test.
- Any other sample belongs to the window. It starts a new window, as k = 0, when the sample before
  it dropped the window, or when its own index in the current window would be k ≥
  ``stopped_limit``.
- The window that holds the entry run stays open with the channel and ends with the closing
  sample.

A passage that starts during a self-test therefore keeps only the part of its rising flank that
comes after the self-test ends, which is normally once the field is above entry. Its centre can
be late by up to about 1 % of the contact duration.

The weight of a sample is w_k = max(envelope_k - ``exit_thresh``, 0). The weights are summed over
the window from k = 0 through the closing sample, and the centre index is
ĉ = Σ w_k·k / Σ w_k. ``PassExit`` carries

``centre_before`` = 10 · floor(64 · (X - ĉ)) ticks,

which lies between 0 and 10 ticks below the exact value 640 · (X - ĉ). ``centre_valid`` is 0
when the channel had stopped, when every weight was 0, or when the value does not fit 32 bits.

``open_o`` is high from ``PassEntry`` to the decision to close. Each event is a one-cycle pulse on
``event_o``. Counted from the cycle in which ``iq_i.valid`` is asserted for the last I/Q sample of
the deciding envelope sample, ``PassEntry`` and ``PassStopped`` come 6 cycles later, ``PassExit``
without a centre 12 cycles later and ``PassExit`` with a centre 47 cycles later. ``open_o``
changes 6 cycles after the same reference.

Each channel also shows its comparisons on ``level_o`` (``qf_env_level_t``), which the self-test
injector uses. ``level_o.valid`` is high for one cycle per envelope sample, 5 cycles after the same
reference, with ``above_entry`` and ``below_exit`` as defined above for that sample. It is low
in reset and in every other cycle, and the two flags are then 0.

Fusion rules
~~~~~~~~~~~~

A channel that reports ``PassEntry`` while enabled (``chan_enable``) becomes a member.

- With no passage open, a member that reports ``PassExit`` stops being a member. A member whose
  channel is disabled also stops being one.
- A passage opens when the members number at least 2 of 2 or 3 enabled channels, or 1 of 1
  enabled channel. With no channel enabled no passage opens. The opening writes an entry record
  and adds 1 to ``passage_count``.
- While the passage is open, a channel that enters joins the members. Every member's events
  count until the passage ends, whatever its enable.
- A member has a complete profile when its ``PassExit`` has ``centre_valid`` = 1.
- The first ``PassStopped`` from a member while the passage is open writes a stopped record.
- The passage stays open (``passage_active`` = 1) until every member has reported ``PassExit`` or
  ``PassStopped``. Channels that never entered are not waited for.
- If no member stopped, the exit record is written when the passage closes.
- If a member stopped, ``passage_active`` falls when every member has left or stopped. The exit
  record, with no centre, is written when every member has reported ``PassExit``.

A fused time over a set of channels is the median of three values, the mean of two rounded down
to whole ticks, or the single value. The values are ordered, and the mean is taken, across the wrap
of the time base, as the voter's centre takes them (voter section, Members and centre), because
the compensated stamps of an entry soon after reset can lie before time zero. Each channel's centre time is its compensated exit stamp
minus ``centre_before``. The odometer count and stamp are taken from the time base in the cycle of
each decision.

Passage records
~~~~~~~~~~~~~~~

Every passage record has ``PassageRecordWords`` (8) words, sent on the record stream in decision
order.

.. list-table::
   :header-rows: 1

   * - Word
     - Entry and stopped record
     - Exit record
   * - 0
     - Header, ``flags`` = 0, ``agree`` = 0
     - Header, ``agree`` = members with a complete profile, ``flags[FlagCentreValid]`` = 1 when
       ``agree`` is not 0
   * - 1
     - Fused entry time of the members
     - Fused exit time of the members
   * - 2
     - 0
     - Fused centre time of the ``agree`` channels, or 0
   * - 3, 4, 5
     - Entry time of channel 0, 1, 2, or 0 for a non-member
     - Centre time of channel 0, 1, 2, or 0 outside ``agree``
   * - 6
     - {32'b0, odometer count}
     - {32'b0, odometer count}
   * - 7
     - Odometer last-pulse stamp
     - Odometer last-pulse stamp

In the header, ``rec_type`` is ``RecPassEntry``, ``RecPassStopped`` or ``RecPassExit``,
``length`` is 8, and ``member`` holds the members at the time of the record. ``seq_num``,
``crc_ok``, ``repeat_match``, ``outlier``, ``prelock`` and ``reserved`` are 0. In the exit record
of a passage that was stopped, ``agree``, the flag and words 2 to 5 are 0.

The fusion holds up to two records. Each word is held on ``rec_o`` until ``rec_ready_i`` takes it,
and ``last`` marks word 7. A record that finds both places taken is dropped and adds 1 to
``pass.drop_count``, and ``ev_passage`` does not pulse for it. A place is free from the cycle after
the one in which its last word is taken, so a record completed in that same cycle is still dropped.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``pass.active``
     - Equal to ``passage_active``
   * - ``pass.chan_open``
     - Each channel's ``open_o``, one cycle late
   * - ``pass.stopped``
     - High from the stopped record to the exit record
   * - ``pass.passage_count``
     - Passages opened since reset, wrapping at 16 bits
   * - ``pass.drop_count``
     - Records dropped because both places of the queue were taken, saturating at 65,535
   * - ``pass.ev_passage``
     - One-cycle pulse for each record that enters the fusion's queue

Reset
~~~~~

Reset closes every channel, restarts the envelope groups, ends any passage without a record,
empties the record queue (``rec_o.valid`` is low in reset) and clears the status. A passage in
progress at reset is seen afresh afterwards: a channel that is still in the field enters again
after ``entry_hold`` samples.

Time base and event capture
---------------------------

The time base counts ticks of 3.125 ns. It adds a fractional increment near one tick on every
cycle and trims the increment so that the count follows the 1PPS pin. It also counts and stamps
odometer pulses.

Configuration
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``tb.pps_enable``
     - 1
     - 1
     - Uses the 1PPS pin. When 0, the pin is ignored, the phase reference is forgotten,
       ``holdover`` and ``pps_valid`` are 0, and the increment and counters hold.
   * - ``tb.nominal_second``
     - 32
     - 320,000,000
     - Ticks in one second (N). It must be at least 16,384. Every window below derives from it.
   * - ``tb.kp_shift``
     - 5
     - 4
     - Proportional gain 2^-kp_shift of the normalized phase error
   * - ``tb.ki_shift``
     - 5
     - 10
     - Integral gain 2^-ki_shift of the normalized phase error

Time
~~~~

``time_o`` is the integer part of a 96-bit count with 32 fraction bits. On every cycle the count
grows by 1 + d/2^32 ticks, where d is ``tb.increment`` as a signed number. d stays within
±4,294,967 (±1000 ppm), so ``time_o`` grows by 0, 1 or 2 per cycle and never shows one value in
three consecutive cycles. After reset ``time_o`` is 0 for three cycles and then counts from 1, with
d = 0.

LatPps and LatOdometer
~~~~~~~~~~~~~~~~~~~~~~

Let cycle j be the cycle at whose closing clock edge the pin is first sampled high after being
sampled low. The edge's stamp is ``time_o`` in cycle j + 3 minus ``LatPps`` (3) for the 1PPS, or
minus ``LatOdometer`` (3) for the odometer. ``odo_o.count`` (edges since reset) and ``odo_o.stamp``
change together in cycle j + 6.

1PPS rules
~~~~~~~~~~

Let N be ``nominal_second``, W = floor(N/1024) and I the stamp of a pulse minus the stamp of the
last accepted pulse.

- The first pulse after reset or after ``pps_enable`` rises seeds the phase reference.
- A pulse with \|I - N\| ≤ W is good. A pulse with \|I - 2N\| ≤ W is good and counts one missing
  pulse (``missing_count``).
- Any other pulse is an outlier. It adds 1 to ``outlier_count``, pulses ``ev_pps_fault`` and is
  not used.
- Outliers form a chain while each lies within N ± W of the previous outlier. The third outlier
  of a chain (still counted as an outlier) re-seeds the phase reference at itself and adds 1 to
  ``reseed_count``. A good pulse ends the chain.
- A pulse within 14 cycles of the last pulse not rejected by this rule is an outlier that joins
  no chain. A pulse before a clear of ``pps_enable`` does not count here.
- The phase error e is the sum of I - N over good pulses (I - 2N for a missing pulse) since the
  last seed, saturated at ±(2^31 - 1). With L the bit length of N and s = min(32 - L, 20), the
  loop sets integral = clamp(integral - ((e·2^s) >>> ki_shift)) and
  d = clamp(integral - ((e·2^s) >>> kp_shift)), both clamps at ±4,294,967. It runs for each good
  pulse, and with e = 0 for each seed and re-seed. The time is never stepped.
- A good pulse whose edge is sampled in cycle j updates the integral only if ``pps_enable`` is
  still set in cycle j + 16. Clearing it earlier drops the pulse. A good pulse changes d in cycle
  j + 20, and ``time_o`` grows by the new step from cycle j + 23. A pulse taken in cycle j + 16
  still changes d when ``pps_enable`` is cleared after that cycle. Otherwise d holds while
  ``pps_enable`` is clear, and the seed after it is set again makes d equal to the integral.
- ``holdover`` is set, with ``ev_pps_fault``, when no pulse has been accepted (good, seeding or
  re-seeding) for N + floor(N/2) cycles. It rises in cycle j + 14 + N + floor(N/2), where j
  belongs to the last accepted pulse. d then holds. The next good pulse or a re-seed clears it.
- ``pps_valid`` is set at the fourth consecutive good pulse with \|e\| ≤ V, where
  V = max(floor(N/65536), 4). Outliers do not break the run. It is cleared by a good pulse with \|e\| > 4V, by holdover, by a
  re-seed and when the pin is disabled.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``tb.holdover``
     - No accepted pulse for 1.5 nominal seconds
   * - ``tb.pps_valid``
     - The loop is locked to the 1PPS
   * - ``tb.increment``
     - d, the signed increment offset in units of 2^-32 tick per cycle
   * - ``tb.outlier_count``
     - Outliers since reset, wrapping at 16 bits
   * - ``tb.missing_count``
     - Missing pulses since reset, wrapping at 16 bits
   * - ``tb.reseed_count``
     - Re-seeds since reset, wrapping at 16 bits
   * - ``tb.ev_pps_fault``
     - One-cycle pulse on each outlier and on entering holdover

Reset
~~~~~

Reset sets ``time_o``, d, the odometer count and stamp, every counter and every flag to 0, and
forgets the phase reference. An edge whose pin is still high when reset ends is taken as an edge
in the first cycle after reset.

Records
-------

Records leave on the stream as 64-bit words, first word first, with ``tlast_o`` on the last word.
Every record starts with a header word.

.. list-table:: Header word (W0)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 63:60
     - type
     - 1 telegram, 2 self-test telegram, 3 passage entry, 4 passage exit, 5 passage stopped
   * - 59:54
     - length
     - words in the record, header included
   * - 53:38
     - sequence
     - record sequence number, counting every record built, dropped ones included
   * - 37:32
     - flags
     - telegram: bit 0 set for a self-test telegram outside a self-test, bit 1 set when the fused stamp is not trusted (voter section, Fused stamp). Passage: bit 0 set when the centre is valid.
   * - 31:29
     - member
     - channels in the vote, or channels that entered the passage
   * - 28:26
     - crc_ok
     - members whose copy had a valid CRC
   * - 25:23
     - agree
     - members whose copy equals the accepted telegram, or channels with a complete profile
   * - 22:20
     - repeat
     - members whose copy repeats their previous valid telegram
   * - 19:17
     - outlier
     - channels that joined but lay outside the join tolerance
   * - 16:14
     - prelock
     - telegram: members whose sync stamp is not held locked (``stamp_locked`` or ``stamp_held`` clear, voter section, Fused stamp). Passage: zero.
   * - 13:11
     - stamp_apart
     - telegram: locked members whose stamp the comparison left out (voter section, Stamp comparison). Passage: zero.
   * - 10:8
     - combined
     - telegram: members whose copy is combined from two or more repeats (see Repeat combining). Passage: zero.
   * - 7:0
     - reserved
     - zero

Channel ``c`` is bit ``c`` of each three-bit mask.

.. list-table:: Telegram and self-test record (25 words)
   :header-rows: 1

   * - Word
     - Content
   * - W0
     - header
   * - W1
     - bits 63:32 the received CRC of the accepted copy, bits 27:16 the depth of channels 2, 1, 0 (four bits each, channel 0 in bits 19:16, 1 for a single copy, 2 to 8 for a combined one, zero for a channel that did not join), bits 10:8 the channels whose sync stamp is not held locked (channel c in bit 8 + c, zero for a channel that did not join), bits 5:0 the sync errors of channels 2, 1, 0 (two bits each, channel 0 in bits 1:0)
   * - W2
     - fused timestamp of the sync word's first bit boundary, from the held locked members that are not apart when there is one (voter section, Fused stamp)
   * - W3 to W5
     - timestamps of channels 0, 1 and 2 (zero for a channel that did not join)
   * - W6
     - soft quality of channels 0, 1 and 2 in bits 15:0, 31:16 and 47:32
   * - W7
     - disagreeing bits of channels 0, 1 and 2 in bits 15:0, 31:16 and 47:32 (zero for non-members)
   * - W8
     - odometer count in bits 31:0, latched when the vote starts
   * - W9
     - stamp of the last odometer pulse, latched with the count
   * - W10 to W24
     - payload words 0 to 14: word ``j`` holds ``P[959-64j : 896-64j]``, so the header is in bits 63:48 of W10

Passage records have eight words, laid out as the passage section describes under
Passage records.

Record stream
-------------

Records leave the block on a 64-bit AXI4-Stream master (``tvalid_o``, ``tready_i``, ``tdata_o``, ``tlast_o``). The record builder takes telegram records from the voter and passage records from the passage fusion, stamps each with a sequence number and writes it into one of eight slots of the record buffer. The egress sends complete records in the order in which they were completed, one word per beat, with TLAST on the last word of each record.

Sources
~~~~~~~

Each source offers its record as a stream of ``qf_rec_word_t`` words with a ready handshake, and a word moves in a cycle where ``valid`` and ready are both high. A source holds its first word, with ``valid`` high, until it is granted. The builder grants one source at a record boundary. It samples the requests in a cycle where no record is in progress and raises the granted source's ready in the next cycle. When both sources request in the same cycle, the voter is granted first. Ready then stays high until the word with ``last`` is accepted, and the builder returns to the boundary in the following cycle. A granted source may leave cycles with ``valid`` low inside a record, which only delay it. The voter's telegram record has such cycles between its words.

Sequence numbers
~~~~~~~~~~~~~~~~

The builder overwrites ``seq_num`` in the first word of every record (16 bits starting at bit ``RecSequenceLsb``, bit 38) with its sequence counter and then advances the counter. The counter starts at 0 after reset, wraps at 65,536 and advances for every record, including dropped ones, so a gap in the numbers on the stream shows how many records were lost.

Slots and overflow
~~~~~~~~~~~~~~~~~~

A slot holds one record of up to 32 words. The decision to keep or drop a record is made in the cycle its first word is accepted. If all eight slots then hold complete records that the stream has not released, the record is dropped. Its words are still accepted and discarded, BUF_STATUS.OVERFLOW and IRQ_STATUS.OVERFLOW read 1 and BUF_STATUS.LOST counts the drop from the second cycle after the cycle of its first word. A record is complete, and counts as a held slot, from the second cycle after the cycle its last word was accepted. A slot is released at the edge that ends the cycle of its TLAST handshake, so it is free from the next cycle. A slot released by a TLAST handshake in the same cycle as a record's first word is not yet free for that record. IRQ_STATUS.RECORD is set when a record is completed.

A slot becomes visible to the egress only when its record is complete. A slot is written only while it is invisible and is reused only after its TLAST handshake, so a read and a write never address one RAM row in the same cycle. Words of a record beyond the 32nd are discarded and an assertion reports the overrun. No source produces such a record (telegram records have 25 words and passage records 8).

Stream
~~~~~~

The egress presents complete records in slot order. ``tdata_o`` and ``tlast_o`` are stable while ``tvalid_o`` is high and ``tready_i`` is low. While ``tready_i`` stays high and complete words are waiting, one word moves in every cycle, also across record boundaries. When the stream is idle, the first word of a record appears (``tvalid_o`` high) in the fourth cycle after the cycle in which the source's last word was accepted.

Reset
~~~~~

While ``rst_ni`` is low, ``tvalid_o`` is low and both source readies are low. Reset empties the buffer, clears the sequence counter, BUF_STATUS and IRQ_STATUS, and returns the builder to the record boundary. A record that was partly sent on the stream when reset was asserted is never completed, so the sink sees a packet without TLAST and must discard it. The first record after reset carries sequence number 0.

Registers
---------

You reach the block through an APB4 target with a 12-bit byte address (``paddr_i``) and 32-bit registers at word-aligned addresses. Every field of the configuration struct is a register field, every field of the status struct can be read, and the host interface adds its own control, interrupt, buffer and time registers. The map is listed in full at the end of this section. The C header ``sw/qf_regs.h`` gives the same offsets, field positions, access types and reset values, because both are generated by ``sw/regmap.py`` from one table and the package reset values.

Access
~~~~~~

The target has no wait states. Once reset is released, ``pready_o`` is high in every access phase. While ``rst_ni`` is low, ``pready_o`` and ``pslverr_o`` are low and no transfer has any effect. A transfer whose setup phase falls in the first cycle after reset is served normally. If a transfer was already in its access phase when reset was released, it sees one wait state and then completes normally.

Read data is sampled at the end of the setup phase and presented in the access phase. A read therefore returns the state of the setup cycle, including any write that completed in an earlier cycle. Writes take effect at the clock edge that ends the access phase.

.. list-table:: Transfer outcomes
   :header-rows: 1
   :widths: 40 15 45

   * - Transfer
     - PSLVERR
     - Effect
   * - Read of a mapped register
     - low
     - Register value, reserved bits read 0
   * - Write to a register with at least one RW, W1C or W1S field
     - low
     - Strobed bytes are written, writes to RO and reserved bits are ignored
   * - Write to a register whose fields are all RO
     - high
     - None
   * - Any access to an unmapped address
     - high
     - None, read data 0
   * - Any access with ``paddr_i[1:0]`` not zero
     - high
     - None, read data 0

``pstrb_i`` selects the bytes that a write changes. Bits of a W1C or W1S field in a byte whose strobe is low count as written with 0. A write with all strobes low changes nothing, and it gives an error only where the table above gives one for any write (a register whose fields are all RO, an unmapped or unaligned address). ``pstrb_i`` is ignored on reads. ``pprot_i`` is ignored, so every access is served whatever its protection attributes.

Configuration and apply
~~~~~~~~~~~~~~~~~~~~~~~

The configuration registers are shadow registers. Writes change only the shadow, and reads of a configuration register return the shadow. The units see the active configuration (``cfg_o``), which takes the whole shadow at once when you write 1 to CTRL.APPLY. After reset both hold the package reset values, which form a working configuration.

The active configuration is loaded at the clock edge that ends a cycle in which the apply request is pending and both ``passage_active_i`` and ``selftest_active_i`` are low. The request is pending from the edge that ends the write to CTRL.APPLY, so the earliest load is one cycle after that write. While a passage or a self-test runs, the request waits and CFG_STATUS.APPLY_PENDING (and CTRL.APPLY) read 1. It cannot be withdrawn. Each load also raises ``cfg_load_o`` of the host interface for one cycle, the first cycle in which ``cfg_o`` holds the loaded values, and this pulse restarts every combiner (cause Config). Note the following cases:

* If ``passage_active_i`` rises in the cycle in which a pending apply would be taken, the load does not happen and waits for the end of the passage. The active configuration therefore never changes at an edge that ends a cycle with ``passage_active_i`` high.
* Shadow writes made while the request is pending are taken by that same load. A shadow write that completes at the same edge as the load takes effect in the shadow only, so the active configuration keeps the value from before the write and CFG_STATUS.MATCH reads 0.
* A write of 1 to CTRL.APPLY at the same edge as a load leaves the request pending, and a second load follows.

One rule joins two fields at the load. The active ``inj.abort_hold`` is loaded as
min(``inj.abort_hold``, ``pass.entry_hold``) of the shadow, so that a real field aborts a
self-test no later than it opens a passage (see Self-test injector). The shadow keeps the value you
wrote, and INJ_RAMP.ABORT_HOLD reads it back. Only the active configuration holds the clamped
value, and a later apply clamps again against the ``pass.entry_hold`` of its own shadow. Both
fields act as 1 when they are 0, and the clamp of the raw values gives the same hold as a clamp of
the values they act as.

CFG_STATUS.MATCH reads 1 when the active configuration equals, bit for bit, the shadow as a load
would take it (with the clamp above), so it reads 1 after an apply also when the clamp changed
the abort hold.

IRQ_ENABLE is not part of the configuration. It is a host register that takes effect at the clock edge that ends its write, also while a passage or a self-test holds an apply back, because a train stopped over a transponder can keep a passage open for a long time. The apply neither loads nor compares it, so it plays no part in CFG_STATUS.MATCH.

Interrupts
~~~~~~~~~~

IRQ_STATUS holds one latched bit per cause. A bit is set at the clock edge that ends the cycle in which its event is high, and you clear it by writing 1 to it. When an event of a cause occurs in the same cycle as a write of 1 to its bit, the bit stays set, so no event is lost. ``irq_o`` is a register that is high when any latched cause is also enabled in IRQ_ENABLE. It rises one cycle after the bit is set or enabled and falls one cycle after the last enabled bit is cleared or masked. IRQ_ENABLE is 0 after reset, so every cause is masked until you enable it.

.. list-table:: Interrupt causes
   :header-rows: 1
   :widths: 10 25 65

   * - Bit
     - Cause
     - Event
   * - 0
     - RECORD
     - A record was completed in the record buffer, two cycles before its first word is offered on
       an idle stream
   * - 1
     - OVERFLOW
     - A record was dropped because all eight slots were full
   * - 2
     - REJECT
     - ``status.vote.ev_reject``
   * - 3
     - ADC_FAULT
     - ``status.fe[c].ev_fault`` of any channel
   * - 4
     - LOCK_LOSS
     - ``status.cr[c].ev_lock_loss`` or ``status.st[c].ev_lock_loss`` of any channel
   * - 5
     - PPS
     - ``status.tb.ev_pps_fault``
   * - 6
     - SELFTEST_OUTSIDE
     - ``status.vote.ev_selftest_outside``
   * - 7
     - PASSAGE
     - ``status.pass.ev_passage``
   * - 8
     - FAULT
     - ``status.mon.ev_fault``, a fault bit newly latched by the safety monitor
   * - 9
     - SELFTEST
     - ``status.inj.ev_done`` or ``status.inj.ev_abort``, a self-test ended with a result or was aborted

Self-test requests and fault clears
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

CTRL.SELFTEST and FAULT act at once and are not part of the shadow configuration.
A write of 1 to CTRL.SELFTEST reaches the injector as a request pulse (``request_i``) that is high
for one cycle, the cycle after the access phase of the write. CTRL.SELFTEST reads 0, and a waiting
request shows in INJ_STATUS.PENDING.
FAULT reads the monitor's latched fault word. A write to FAULT reaches the monitor as a clear pulse
(``fault_clear_i``) holding the written ones of the strobed bytes, high for one cycle, the cycle
after the access phase of the write. The monitor's rules decide what a clear does, including a clear
that meets a new set of the same bit and a clear of a bit whose cause persists (see Safety monitor).
A write whose strobes leave out the byte of a bit has no effect on that bit.
Because the pulse comes one cycle after the write, these two registers are the exception to the
Access rule. A read of FAULT or INJ_STATUS whose setup phase is the cycle right after the access
phase of such a write still shows the state before the write took effect. One idle cycle between
the write and the read avoids it.

Buffer status and sequence
~~~~~~~~~~~~~~~~~~~~~~~~~~

BUF_STATUS.SLOTS gives the number of complete records held in the record buffer and not yet released by the stream. BUF_STATUS.OVERFLOW latches when a record is dropped and is cleared by writing 1, with the same rule as IRQ_STATUS when a drop meets the clear. BUF_STATUS.LOST counts dropped records and saturates at 65,535. It is cleared only by reset. REC_SEQ.NEXT is the sequence number that the next record will carry.

Time and 64-bit values
~~~~~~~~~~~~~~~~~~~~~~

TIME_LO returns bits 31 to 0 of ``time_i`` in the setup cycle of the read, and the same read latches bits 63 to 32 of that value. A later read of TIME_HI returns the latched word, so the pair TIME_LO then TIME_HI gives one consistent 64-bit time. TIME_HI keeps its value until the next TIME_LO read and reads 0 after reset. TIME_LO and TIME_HI are the only latched pair, because no other register holds a 64-bit value.

Status
~~~~~~

Status registers show the unit status fields as they are in the setup cycle of the read. Fields whose names begin with ``EV_`` are one-cycle event pulses, so a read rarely sees them high. Their latched form is the matching IRQ_STATUS bit where one exists. Counters are the units' own, with their own widths and wrap rules.

Register map
~~~~~~~~~~~~

Addresses are byte addresses. Reset values marked live are status values supplied by the units. Per-channel registers repeat at the given stride for channels 0 to 2. Bits that no field names are reserved, read 0 and ignore writes. The tables are generated by ``sw/regmap.py --rst``.





.. list-table:: Host registers
   :header-rows: 1
   :widths: 14 18 20 7 7 12 42

   * - Address
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ID
     - VALUE
     - 31:0
     - RO
     - 0x51464254
     - Block identifier, ASCII QFBT
   * - 0x004
     - VERSION
     - MINOR
     - 15:0
     - RO
     - 0x0
     - Register map minor version
   * -
     -
     - MAJOR
     - 31:16
     - RO
     - 0x1
     - Register map major version
   * - 0x008
     - CTRL
     - APPLY
     - 0
     - W1S
     - 0x0
     - Write 1 to apply the shadow configuration. Reads 1 until the shadow is taken
   * -
     -
     - SELFTEST
     - 1
     - W1S
     - 0x0
     - Write 1 to request a self-test. Reads 0, the request shows in INJ_STATUS.PENDING
   * - 0x00C
     - CFG_STATUS
     - APPLY_PENDING
     - 0
     - RO
     - 0x0
     - An apply request waits for the passage or self-test to end
   * -
     -
     - MATCH
     - 1
     - RO
     - 0x1
     - The active configuration equals the shadow as an apply would load it
   * - 0x010
     - IRQ_STATUS
     - RECORD
     - 0
     - W1C
     - 0x0
     - A record was written into the buffer
   * -
     -
     - OVERFLOW
     - 1
     - W1C
     - 0x0
     - A record was dropped because all slots were full
   * -
     -
     - REJECT
     - 2
     - W1C
     - 0x0
     - The voter rejected a telegram group
   * -
     -
     - ADC_FAULT
     - 3
     - W1C
     - 0x0
     - A channel front end reported an ADC fault
   * -
     -
     - LOCK_LOSS
     - 4
     - W1C
     - 0x0
     - A channel lost carrier or timing lock
   * -
     -
     - PPS
     - 5
     - W1C
     - 0x0
     - The time base reported a 1PPS fault
   * -
     -
     - SELFTEST_OUTSIDE
     - 6
     - W1C
     - 0x0
     - A self-test telegram was accepted outside a self-test
   * -
     -
     - PASSAGE
     - 7
     - W1C
     - 0x0
     - A passage event was reported
   * -
     -
     - FAULT
     - 8
     - W1C
     - 0x0
     - The safety monitor latched a new fault bit
   * -
     -
     - SELFTEST
     - 9
     - W1C
     - 0x0
     - A self-test ended with a result or was aborted
   * - 0x014
     - IRQ_ENABLE
     - ENABLE
     - 9:0
     - RW
     - 0x0
     - Interrupt enable per cause, bit positions as IRQ_STATUS. Takes effect at once
   * - 0x020
     - BUF_STATUS
     - SLOTS
     - 3:0
     - RO
     - 0x0
     - Complete records held in the buffer, 0 to 8
   * -
     -
     - OVERFLOW
     - 8
     - W1C
     - 0x0
     - A record was dropped since the last clear
   * -
     -
     - LOST
     - 31:16
     - RO
     - 0x0
     - Dropped records, saturating at 65,535
   * - 0x024
     - REC_SEQ
     - NEXT
     - 15:0
     - RO
     - 0x0
     - Sequence number that the next record will carry
   * - 0x030
     - TIME_LO
     - VALUE
     - 31:0
     - RO
     - live
     - Current time bits 31 to 0. A read latches bits 63 to 32
   * - 0x034
     - TIME_HI
     - VALUE
     - 31:0
     - RO
     - 0x0
     - Time bits 63 to 32 latched by the last TIME_LO read
   * - 0x040
     - FAULT
     - CHAN0
     - 7:0
     - W1C
     - 0x0
     - Latched fault causes of channel 0: bit 0 ADC, 1 lock loss, 2 CRC, 3 missing copy, 4 content, 5 self-test, 6 passage, 7 stamp (status.mon.fault). Acts at once
   * -
     -
     - CHAN1
     - 15:8
     - W1C
     - 0x0
     - Latched fault causes of channel 1, bit positions as CHAN0
   * -
     -
     - CHAN2
     - 23:16
     - W1C
     - 0x0
     - Latched fault causes of channel 2, bit positions as CHAN0
   * -
     -
     - BLOCK
     - 31:24
     - W1C
     - 0x0
     - Latched block faults: bit 24 watchdog, 25 overflow, 26 self-test overdue, 27 self-test telegram outside a self-test, 28 early ADC strobe

.. list-table:: Configuration registers (shadow)
   :header-rows: 1
   :widths: 14 18 20 7 7 12 42

   * - Address
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x100
     - CHAN_ENABLE
     - MASK
     - 2:0
     - RW
     - 0x7
     - Channels taking part in the vote and passage fusion (cfg.chan_enable)
   * - 0x104
     - FE_CFG
     - DC_SHIFT
     - 3:0
     - RW
     - 0xA
     - DC removal integrator shift (cfg.fe.dc_shift)
   * -
     -
     - CLIP_LIMIT
     - 27:16
     - RW
     - 0x10
     - Full-scale samples per window that flag clipping (cfg.fe.clip_limit)
   * - 0x110 + 0x10 c
     - CHAN_GAIN
     - GAIN
     - 15:0
     - RW
     - 0x100
     - Front-end gain, 0x0100 is unity (cfg.chan[c].gain)
   * - 0x114 + 0x10 c
     - CHAN_DELAY
     - ANALOG
     - 15:0
     - RW
     - 0x0
     - Analog group delay in ticks (cfg.chan[c].analog_delay)
   * -
     -
     - PHASE
     - 31:16
     - RW
     - 0x0
     - Carrier phase delay (cfg.chan[c].phase_delay)
   * - 0x118 + 0x10 c
     - CHAN_CROSSING
     - OFFSET
     - 15:0
     - RW
     - 0x0
     - Signed ticks added to the crossing estimate before the boundary candidate is chosen (cfg.chan[c].crossing_offset)
   * - 0x140
     - CR_GAIN
     - KP_ACQ_SHIFT
     - 4:0
     - RW
     - 0x4
     - Proportional gain shift in acquisition (cfg.cr.kp_acq_shift)
   * -
     -
     - KI_ACQ_SHIFT
     - 12:8
     - RW
     - 0x9
     - Integral gain shift in acquisition (cfg.cr.ki_acq_shift)
   * -
     -
     - KP_TRK_SHIFT
     - 20:16
     - RW
     - 0x7
     - Proportional gain shift in tracking (cfg.cr.kp_trk_shift)
   * -
     -
     - KI_TRK_SHIFT
     - 28:24
     - RW
     - 0xE
     - Integral gain shift in tracking (cfg.cr.ki_trk_shift)
   * - 0x144
     - CR_WINDOW
     - LOCK_WINDOW_LOG2
     - 3:0
     - RW
     - 0x4
     - Lock detector window, log2 of bits (cfg.cr.lock_window_log2)
   * -
     -
     - SLIP_WINDOW_LOG2
     - 11:8
     - RW
     - 0x5
     - Slip detector level and noise averaging, log2 of bits (cfg.cr.slip_window_log2)
   * -
     -
     - SLIP_THRESH
     - 23:16
     - RW
     - 0x66
     - Slip threshold in sixteenths of the mean magnitude of the derotated quadrature part (cfg.cr.slip_thresh)
   * -
     -
     - SLIP_SNR_FLOOR
     - 31:24
     - RW
     - 0x26
     - Slip detector armed only while the mean magnitude of the derotated in-phase part is at least this many sixteenths of that of the quadrature part (cfg.cr.slip_snr_floor)
   * - 0x148
     - CR_LOCK_THRESH
     - ENTER
     - 15:0
     - RW
     - 0x2000
     - Lock entry threshold (cfg.cr.lock_enter_thresh)
   * -
     -
     - EXIT
     - 31:16
     - RW
     - 0x800
     - Lock exit threshold (cfg.cr.lock_exit_thresh)
   * - 0x14C
     - CR_HOLD
     - LOCK_ENTER_HOLD
     - 7:0
     - RW
     - 0x2
     - Windows above the entry threshold to declare lock (cfg.cr.lock_enter_hold)
   * -
     -
     - LOCK_EXIT_HOLD
     - 15:8
     - RW
     - 0x4
     - Windows below the exit threshold to lose lock (cfg.cr.lock_exit_hold)
   * -
     -
     - GEAR_HOLD
     - 23:16
     - RW
     - 0x1
     - Locked windows before the tracking gains apply (cfg.cr.gear_hold)
   * - 0x150
     - CR_FREQ_CLAMP
     - VALUE
     - 31:0
     - RW
     - 0x624DD3
     - Frequency integrator clamp (cfg.cr.freq_clamp)
   * - 0x160
     - ST_GAIN
     - KP_ACQ_SHIFT
     - 4:0
     - RW
     - 0x2
     - Proportional gain shift in acquisition (cfg.st.kp_acq_shift)
   * -
     -
     - KI_ACQ_SHIFT
     - 12:8
     - RW
     - 0xB
     - Integral gain shift in acquisition (cfg.st.ki_acq_shift)
   * -
     -
     - KP_TRK_SHIFT
     - 20:16
     - RW
     - 0x4
     - Proportional gain shift in tracking (cfg.st.kp_trk_shift)
   * -
     -
     - KI_TRK_SHIFT
     - 28:24
     - RW
     - 0xD
     - Integral gain shift in tracking (cfg.st.ki_trk_shift)
   * - 0x164
     - ST_WINDOW
     - STEP_SHIFT
     - 3:0
     - RW
     - 0x1
     - Strobe step shift (cfg.st.step_shift)
   * -
     -
     - QUALITY_WINDOW_LOG2
     - 11:8
     - RW
     - 0x4
     - Quality window, log2 of bits (cfg.st.quality_window_log2)
   * -
     -
     - WINDOW_HALF
     - 23:16
     - RW
     - 0x18
     - Half width of the crossing window (cfg.st.window_half)
   * -
     -
     - HIST_CROSSINGS
     - 29:24
     - RW
     - 0x10
     - 0 skips acquisition, other values enable it (cfg.st.hist_crossings)
   * - 0x168
     - ST_LOCK
     - LOCK_THRESH
     - 15:0
     - RW
     - 0x100
     - Timing lock threshold (cfg.st.lock_thresh)
   * -
     -
     - LOCK_HOLD
     - 23:16
     - RW
     - 0x2
     - Windows below the threshold to declare lock (cfg.st.lock_hold)
   * -
     -
     - GEAR_HOLD
     - 31:24
     - RW
     - 0x10
     - Locked windows before the tracking gains apply (cfg.st.gear_hold)
   * - 0x16C
     - ST_ACQUIRE
     - ACQUIRE_THRESH
     - 7:0
     - RW
     - 0x30
     - Reversal estimate magnitude, in 1/256 of full scale, at which its bit phase is handed to the loop (cfg.st.acquire_thresh)
   * -
     -
     - ACQUIRE_SHIFT
     - 11:8
     - RW
     - 0x8
     - Leak of the reversal sum, 2^-n per sample (cfg.st.acquire_shift)
   * - 0x170
     - ST_EXIT
     - EXIT_WINDOW_LOG2
     - 3:0
     - RW
     - 0x8
     - Exit window, log2 of bits, counted from lock entry (cfg.st.exit_window_log2)
   * -
     -
     - EXIT_FAR
     - 15:8
     - RW
     - 0x10
     - A measured crossing further than this from the boundary is far, in 1/16 sample (cfg.st.exit_far)
   * -
     -
     - EXIT_HOLD
     - 23:16
     - RW
     - 0x1
     - Bad exit windows in a row that drop timing lock, 0 acts as 1 (cfg.st.exit_hold)
   * - 0x174
     - ST_EXIT_THRESH
     - EXIT_THRESH
     - 15:0
     - RW
     - 0xB4
     - Far crossings per exit window at or above which the window reads bad (cfg.st.exit_thresh)
   * -
     -
     - REACQUIRE_THRESH
     - 31:16
     - RW
     - 0x100
     - Quality at or above which a bad window with no good one before it restarts acquisition while unlocked (cfg.st.reacquire_thresh)
   * - 0x178
     - ST_MOVE
     - CONFIRM_WINDOW_LOG2
     - 3:0
     - RW
     - 0x5
     - Confirmation window of the slaved strobe, log2 of bits (cfg.st.confirm_window_log2)
   * -
     -
     - WATCH_LOG2
     - 7:4
     - RW
     - 0x5
     - Watch limit of a confirmed strobe, log2 of quarter running mean magnitudes (cfg.st.watch_log2)
   * -
     -
     - MOVE_WINDOW_LOG2
     - 11:8
     - RW
     - 0x7
     - Move window of the slaved strobe, log2 of bits (cfg.st.move_window_log2)
   * -
     -
     - MOVE_MARGIN
     - 23:16
     - RW
     - 0x8
     - Gate sum margin in 1/64 of the running mean magnitude per counted reversal (cfg.st.move_margin)
   * -
     -
     - WATCH_MARGIN
     - 31:24
     - RW
     - 0x0
     - Watch margin subtracted per counted reversal, in 1/64 of the running mean magnitude (cfg.st.watch_margin)
   * - 0x17C
     - VOTE_CFG
     - WINDOW_CYCLES
     - 15:0
     - RW
     - 0xF00
     - Group window in cycles (cfg.vote.window_cycles)
   * -
     -
     - JOIN_TOLERANCE
     - 31:16
     - RW
     - 0xB40
     - Join tolerance in ticks (cfg.vote.join_tolerance)
   * - 0x198
     - VOTE_STAMP
     - TOLERANCE
     - 7:0
     - RW
     - 0x10
     - Largest distance in ticks between two locked member stamps that agree (cfg.vote.stamp_tolerance)
   * - 0x180
     - PASS_ENTRY_THRESH
     - VALUE
     - 31:0
     - RW
     - 0x100000
     - Envelope entry threshold (cfg.pass.entry_thresh)
   * - 0x184
     - PASS_EXIT_THRESH
     - VALUE
     - 31:0
     - RW
     - 0x80000
     - Envelope exit threshold (cfg.pass.exit_thresh)
   * - 0x188
     - PASS_HOLD
     - ENTRY_HOLD
     - 7:0
     - RW
     - 0x4
     - Envelope samples above entry to open (cfg.pass.entry_hold)
   * -
     -
     - EXIT_HOLD
     - 15:8
     - RW
     - 0x4
     - Envelope samples below exit to close (cfg.pass.exit_hold)
   * - 0x18C
     - PASS_STOPPED_LIMIT
     - VALUE
     - 23:0
     - RW
     - 0x7A120
     - Envelope samples before a passage counts as stopped (cfg.pass.stopped_limit)
   * - 0x190
     - TB_CTRL
     - PPS_ENABLE
     - 0
     - RW
     - 0x1
     - Discipline the time base to 1PPS (cfg.tb.pps_enable)
   * -
     -
     - KP_SHIFT
     - 12:8
     - RW
     - 0x4
     - Proportional gain shift (cfg.tb.kp_shift)
   * -
     -
     - KI_SHIFT
     - 20:16
     - RW
     - 0xA
     - Integral gain shift (cfg.tb.ki_shift)
   * - 0x194
     - TB_NOMINAL_SECOND
     - VALUE
     - 31:0
     - RW
     - 0x1312D000
     - Ticks in one nominal second (cfg.tb.nominal_second)
   * - 0x1A0
     - INJ_INTERVAL
     - VALUE
     - 31:0
     - RW
     - 0x0
     - Bit periods from the end of a self-test to the next automatic one, 0 for requests only (cfg.inj.interval)
   * - 0x1A4
     - INJ_CTRL
     - QUIET_TIME
     - 15:0
     - RW
     - 0xC00
     - Envelope samples below the exit threshold before a self-test starts (cfg.inj.quiet_time)
   * -
     -
     - REPEAT_COUNT
     - 19:16
     - RW
     - 0x4
     - Test telegrams per self-test, 0 acts as 1 (cfg.inj.repeat_count)
   * -
     -
     - HEADER_LOW
     - 31:20
     - RW
     - 0x0
     - Low 12 bits of the test telegram header (cfg.inj.header_low)
   * - 0x1A8
     - INJ_AMPLITUDE
     - VALUE
     - 15:0
     - RW
     - 0x1000
     - Peak of the modulator input in LSBs (cfg.inj.amplitude)
   * - 0x1AC
     - INJ_FREQ
     - VALUE
     - 31:0
     - RW
     - 0x3333333
     - Carrier phase step per cycle in 2^-32 turns (cfg.inj.freq_word)
   * - 0x1B0
     - INJ_SEED
     - VALUE
     - 30:0
     - RW
     - 0x7FFFFFFF
     - Data PRBS seed, zero acts as all ones (cfg.inj.prbs_seed)
   * - 0x1B4
     - INJ_RAMP
     - RAMP_STEP
     - 11:0
     - RW
     - 0x50
     - Cycles between two steps of the DAC offset ramp, 0 switches the offset in one cycle (cfg.inj.ramp_step)
   * -
     -
     - ABORT_HOLD
     - 23:16
     - RW
     - 0x2
     - Envelope samples in a row above the entry threshold that abort a self-test, 0 acts as 1. An apply loads at most PASS_HOLD.ENTRY_HOLD (cfg.inj.abort_hold)
   * - 0x1C0
     - MON_LIMIT
     - ADC
     - 7:0
     - RW
     - 0x1
     - ADC fault level that latches the channel's ADC fault, 0 off (cfg.mon.adc_limit)
   * -
     -
     - LOCK
     - 15:8
     - RW
     - 0x4
     - Lock-loss level that latches a fault, 0 off (cfg.mon.lock_limit)
   * -
     -
     - CRC
     - 23:16
     - RW
     - 0x4
     - CRC-failure level that latches a fault, 0 off (cfg.mon.crc_limit)
   * -
     -
     - MISSING
     - 31:24
     - RW
     - 0x4
     - Missing-copy level that latches a fault, 0 off (cfg.mon.missing_limit)
   * - 0x1C4
     - MON_LEAK
     - PERIOD
     - 15:0
     - RW
     - 0x2000
     - Bit periods between two decrements of every health level, used while TELEGRAMS is 0 (cfg.mon.leak_period)
   * -
     -
     - TELEGRAMS
     - 23:16
     - RW
     - 0x1
     - Good telegrams of a channel per decrement of its health levels, 0 for the time leak (cfg.mon.leak_telegrams)
   * - 0x1C8
     - MON_WATCHDOG
     - TIME
     - 23:0
     - RW
     - 0xC00
     - Bit periods allowed between telegram records during a passage (cfg.mon.watchdog_time)
   * - 0x1CC
     - MON_SPREAD
     - LIMIT
     - 31:0
     - RW
     - 0x30D400
     - Largest spread of the channels' entry or exit stamps in ticks (cfg.mon.spread_limit)
   * - 0x1D0
     - MON_OVERDUE
     - TIME
     - 31:0
     - RW
     - 0x0
     - Bit periods allowed without a passed self-test, 0 off (cfg.mon.overdue_time)
   * - 0x1D4
     - MON_SAFE_MASK
     - MASK
     - 31:0
     - RW
     - 0x9000000
     - Latched faults that assert the safe state, bit positions as FAULT (cfg.mon.safe_mask)
   * - 0x1D8
     - MON_STAMP
     - LIMIT
     - 7:0
     - RW
     - 0x4
     - Stamp disagreement level that latches a fault, 0 off (cfg.mon.stamp_limit)
   * - 0x1E0
     - COMB_CFG
     - DEPTH
     - 3:0
     - RW
     - 0x1
     - Repeats combined at most, 1 turns combining off (cfg.comb.depth)
   * -
     -
     - DISTANCE
     - 15:8
     - RW
     - 0x20
     - Largest content distance in bits at which a combined copy is delivered (cfg.comb.distance)
   * -
     -
     - STEP_THRESH
     - 20:16
     - RW
     - 0xC
     - Disagreements among the last 16 bits of a repeat that declare a polarity step (cfg.comb.step_thresh)

.. list-table:: Channel status registers (c = 0 to 2)
   :header-rows: 1
   :widths: 14 18 20 7 7 12 42

   * - Address
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x400 + 0x40 c
     - FE_STATUS
     - STUCK_MASK
     - 11:0
     - RO
     - live
     - ADC bits found stuck (status.fe[c].stuck_mask)
   * -
     -
     - FROZEN
     - 16
     - RO
     - live
     - ADC output frozen (status.fe[c].frozen)
   * -
     -
     - CLIP_FAULT
     - 17
     - RO
     - live
     - Clipping fault (status.fe[c].clip_fault)
   * -
     -
     - EV_FAULT
     - 18
     - RO
     - live
     - Fault event, one cycle (status.fe[c].ev_fault)
   * - 0x404 + 0x40 c
     - FE_STROBE_EARLY
     - COUNT
     - 15:0
     - RO
     - live
     - Early strobes (status.fe[c].strobe_early_count)
   * - 0x408 + 0x40 c
     - FE_COUNT
     - CLIP
     - 15:0
     - RO
     - live
     - Full-scale samples (status.fe[c].clip_count)
   * -
     -
     - SAT
     - 31:16
     - RO
     - live
     - Saturated outputs (status.fe[c].sat_count)
   * - 0x40C + 0x40 c
     - CR_STATUS
     - LOCK
     - 0
     - RO
     - live
     - Carrier lock (status.cr[c].lock)
   * -
     -
     - TRACKING
     - 1
     - RO
     - live
     - Tracking gains in use (status.cr[c].tracking)
   * -
     -
     - EV_LOCK_LOSS
     - 2
     - RO
     - live
     - Lock loss event, one cycle (status.cr[c].ev_lock_loss)
   * -
     -
     - EV_SLIP
     - 3
     - RO
     - live
     - Slip event, one cycle (status.cr[c].ev_slip)
   * -
     -
     - LOCK_METRIC
     - 31:16
     - RO
     - live
     - Lock metric (status.cr[c].lock_metric)
   * - 0x410 + 0x40 c
     - CR_FREQ
     - ESTIMATE
     - 31:0
     - RO
     - live
     - Frequency estimate (status.cr[c].freq_estimate)
   * - 0x414 + 0x40 c
     - CR_COUNT
     - LOCK_LOSS
     - 15:0
     - RO
     - live
     - Lock losses (status.cr[c].lock_loss_count)
   * -
     -
     - SLIP
     - 31:16
     - RO
     - live
     - Cycle slips (status.cr[c].slip_count)
   * - 0x418 + 0x40 c
     - ST_STATUS
     - LOCK
     - 0
     - RO
     - live
     - Timing lock (status.st[c].lock)
   * -
     -
     - TRACKING
     - 1
     - RO
     - live
     - Tracking gains in use (status.st[c].tracking)
   * -
     -
     - EV_LOCK_LOSS
     - 2
     - RO
     - live
     - Lock loss event, one cycle (status.st[c].ev_lock_loss)
   * -
     -
     - QUALITY
     - 31:16
     - RO
     - live
     - Timing quality (status.st[c].quality)
   * - 0x41C + 0x40 c
     - ST_COUNT
     - LOCK_LOSS
     - 15:0
     - RO
     - live
     - Lock losses (status.st[c].lock_loss_count)
   * -
     -
     - WATCH
     - 31:16
     - RO
     - live
     - Confirmations withdrawn by the watch (status.st[c].watch_count)
   * - 0x420 + 0x40 c
     - FR_STATUS
     - STATE
     - 1:0
     - RO
     - live
     - Framer state: 0 hunt, 1 unconfirmed, 2 confirmed (status.fr[c].state)
   * -
     -
     - EV_CRC_FAIL
     - 2
     - RO
     - live
     - CRC failure event, one cycle (status.fr[c].ev_crc_fail)
   * -
     -
     - SYNC
     - 31:16
     - RO
     - live
     - Sync words found (status.fr[c].sync_count)
   * - 0x424 + 0x40 c
     - FR_CRC
     - OK
     - 15:0
     - RO
     - live
     - CRC-valid telegrams (status.fr[c].crc_ok_count)
   * -
     -
     - FAIL
     - 31:16
     - RO
     - live
     - CRC failures (status.fr[c].crc_fail_count)
   * - 0x428 + 0x40 c
     - FR_REPEAT
     - COUNT
     - 15:0
     - RO
     - live
     - Repeated telegrams that matched (status.fr[c].repeat_count)
   * -
     -
     - TIMEOUT
     - 31:16
     - RO
     - live
     - Captures dropped because no bit came for 2,560 cycles (status.fr[c].timeout_count)

.. list-table:: Shared status registers
   :header-rows: 1
   :widths: 14 18 20 7 7 12 42

   * - Address
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x500
     - VOTE_COUNT
     - ACCEPTED
     - 15:0
     - RO
     - live
     - Accepted telegrams (status.vote.accepted_count)
   * -
     -
     - REJECTED
     - 31:16
     - RO
     - live
     - Rejected groups (status.vote.rejected_count)
   * - 0x504
     - VOTE_CLASS
     - SELFTEST
     - 15:0
     - RO
     - live
     - Self-test records (status.vote.selftest_count)
   * -
     -
     - OUTLIER
     - 31:16
     - RO
     - live
     - Members dropped as outliers (status.vote.outlier_count)
   * - 0x508
     - VOTE_EVENTS
     - EV_REJECT
     - 0
     - RO
     - live
     - Reject event, one cycle (status.vote.ev_reject)
   * -
     -
     - EV_SELFTEST_OUTSIDE
     - 1
     - RO
     - live
     - Self-test telegram outside a self-test, one cycle (status.vote.ev_selftest_outside)
   * - 0x50C
     - VOTE_LOST
     - COUNT
     - 15:0
     - RO
     - live
     - Completions the voter could not take (status.vote.lost_count)
   * - 0x510 + 0x4 c
     - VOTE_DISAGREE
     - COUNT
     - 15:0
     - RO
     - live
     - Disagreeing bits of channel c (status.vote.disagree_count[c])
   * - 0x51C
     - VOTE_STAMP_COUNT
     - APART
     - 15:0
     - RO
     - live
     - Locked member stamps marked apart, one per channel (status.vote.stamp_apart_count)
   * -
     -
     - UNTRUSTED
     - 31:16
     - RO
     - live
     - Records whose fused stamp is not trusted (status.vote.stamp_untrusted_count)
   * - 0x520
     - PASS_STATUS
     - ACTIVE
     - 0
     - RO
     - live
     - Passage active (status.pass.active)
   * -
     -
     - STOPPED
     - 1
     - RO
     - live
     - Passage reported as stopped (status.pass.stopped)
   * -
     -
     - EV_PASSAGE
     - 2
     - RO
     - live
     - Passage event, one cycle (status.pass.ev_passage)
   * -
     -
     - CHAN_OPEN
     - 6:4
     - RO
     - live
     - Channels with an open passage (status.pass.chan_open)
   * -
     -
     - COUNT
     - 31:16
     - RO
     - live
     - Passages (status.pass.passage_count)
   * - 0x524
     - PASS_DROP
     - COUNT
     - 15:0
     - RO
     - live
     - Passage records dropped with the fusion queue full (status.pass.drop_count)
   * - 0x540
     - TB_STATUS
     - HOLDOVER
     - 0
     - RO
     - live
     - No 1PPS for 1.5 s (status.tb.holdover)
   * -
     -
     - PPS_VALID
     - 1
     - RO
     - live
     - 1PPS accepted (status.tb.pps_valid)
   * -
     -
     - EV_PPS_FAULT
     - 2
     - RO
     - live
     - 1PPS fault event, one cycle (status.tb.ev_pps_fault)
   * - 0x544
     - TB_INCREMENT
     - VALUE
     - 31:0
     - RO
     - live
     - Fractional increment per cycle (status.tb.increment)
   * - 0x548
     - TB_PPS_COUNT
     - OUTLIER
     - 15:0
     - RO
     - live
     - 1PPS outliers (status.tb.outlier_count)
   * -
     -
     - MISSING
     - 31:16
     - RO
     - live
     - Missing 1PPS pulses (status.tb.missing_count)
   * - 0x54C
     - TB_RESEED
     - COUNT
     - 15:0
     - RO
     - live
     - Phase re-seeds (status.tb.reseed_count)
   * - 0x560
     - INJ_STATUS
     - STATE
     - 2:0
     - RO
     - live
     - Injector state: 0 idle, 1 quiet, 2 prepare, 3 send, 4 settle (status.inj.state)
   * -
     -
     - ACTIVE
     - 4
     - RO
     - live
     - Self-test active (status.inj.active)
   * -
     -
     - PENDING
     - 5
     - RO
     - live
     - A self-test request waits (status.inj.pending)
   * -
     -
     - LAST_ABORTED
     - 6
     - RO
     - live
     - The last self-test was aborted (status.inj.last_aborted)
   * -
     -
     - EV_DONE
     - 7
     - RO
     - live
     - Self-test result event, one cycle (status.inj.ev_done)
   * -
     -
     - EV_ABORT
     - 8
     - RO
     - live
     - Self-test abort event, one cycle (status.inj.ev_abort)
   * -
     -
     - EV_ABORT_TELEGRAM
     - 9
     - RO
     - live
     - The abort event was caused by an accepted real telegram alone, one cycle (status.inj.ev_abort_telegram)
   * -
     -
     - LAST_PASS
     - 18:16
     - RO
     - live
     - Channels that passed the last completed self-test (status.inj.last_pass)
   * -
     -
     - LAST_FAIL
     - 22:20
     - RO
     - live
     - Channels that failed the last completed self-test (status.inj.last_fail)
   * - 0x564
     - INJ_COUNT
     - PASS
     - 15:0
     - RO
     - live
     - Self-tests passed by every enabled channel (status.inj.pass_count)
   * -
     -
     - FAIL
     - 31:16
     - RO
     - live
     - Self-tests failed by at least one channel (status.inj.fail_count)
   * - 0x568
     - INJ_ABORT
     - COUNT
     - 15:0
     - RO
     - live
     - Self-tests aborted by a real field (status.inj.abort_count)
   * - 0x580
     - MON_STATUS
     - HEALTHY
     - 2:0
     - RO
     - live
     - Healthy channels (status.mon.healthy)
   * -
     -
     - SAFE_STATE
     - 4
     - RO
     - live
     - Safe state asserted (status.mon.safe_state)
   * -
     -
     - EV_FAULT
     - 5
     - RO
     - live
     - New fault event, one cycle (status.mon.ev_fault)
   * - 0x590 + 0x4 c
     - MON_LEVEL
     - ADC
     - 7:0
     - RO
     - live
     - ADC fault level of channel c (status.mon.level[c].adc)
   * -
     -
     - LOCK
     - 15:8
     - RO
     - live
     - Lock-loss level of channel c (status.mon.level[c].lock)
   * -
     -
     - CRC
     - 23:16
     - RO
     - live
     - CRC-failure level of channel c (status.mon.level[c].crc)
   * -
     -
     - MISSING
     - 31:24
     - RO
     - live
     - Missing-copy level of channel c (status.mon.level[c].missing)
   * - 0x59C
     - MON_STAMP_LEVEL
     - CHAN0
     - 7:0
     - RO
     - live
     - Stamp disagreement level of channel 0 (status.mon.level[0].stamp)
   * -
     -
     - CHAN1
     - 15:8
     - RO
     - live
     - Stamp disagreement level of channel 1 (status.mon.level[1].stamp)
   * -
     -
     - CHAN2
     - 23:16
     - RO
     - live
     - Stamp disagreement level of channel 2 (status.mon.level[2].stamp)

.. list-table:: Combiner status registers (c = 0 to 2)
   :header-rows: 1
   :widths: 14 18 20 7 7 12 42

   * - Address
     - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x600 + 0x20 c
     - COMB_STATUS
     - DEPTH
     - 3:0
     - RO
     - live
     - Repeats in the accumulation (status.comb[c].depth)
   * -
     -
     - FLIP
     - 4
     - RO
     - live
     - A polarity correction is stored (status.comb[c].flip)
   * - 0x604 + 0x20 c
     - COMB_COUNT
     - COMBINED
     - 15:0
     - RO
     - live
     - Combined copies delivered (status.comb[c].combined_count)
   * -
     -
     - STEP
     - 31:16
     - RO
     - live
     - Polarity steps declared (status.comb[c].step_count)
   * - 0x608 + 0x20 c
     - COMB_CORRECT
     - COUNT
     - 15:0
     - RO
     - live
     - Corrections of the accumulation (status.comb[c].correct_count)
   * - 0x60C + 0x20 c
     - COMB_RESTART01
     - FRAME
     - 15:0
     - RO
     - live
     - Restarts of cause Frame (status.comb[c].restart_count[0])
   * -
     -
     - LOOP
     - 31:16
     - RO
     - live
     - Restarts of cause Loop (status.comb[c].restart_count[1])
   * - 0x610 + 0x20 c
     - COMB_RESTART23
     - CONFIG
     - 15:0
     - RO
     - live
     - Restarts of cause Config (status.comb[c].restart_count[2])
   * -
     -
     - LOCK
     - 31:16
     - RO
     - live
     - Restarts of cause Lock (status.comb[c].restart_count[3])
   * - 0x614 + 0x20 c
     - COMB_RESTART45
     - PASSAGE
     - 15:0
     - RO
     - live
     - Restarts of cause Passage (status.comb[c].restart_count[4])
   * -
     -
     - CONTENT
     - 31:16
     - RO
     - live
     - Restarts of cause Content (status.comb[c].restart_count[5])
   * - 0x618 + 0x20 c
     - COMB_RESTART67
     - STEP
     - 15:0
     - RO
     - live
     - Restarts of cause Step (status.comb[c].restart_count[6])
   * -
     -
     - DEPTH
     - 31:16
     - RO
     - live
     - Restarts of cause Depth (status.comb[c].restart_count[7])


Requests that meet
------------------

The table collects the cases in which two requests meet on one register, resource or
cycle, with the outcome that the sections above fix for each.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A write of 1 to an IRQ_STATUS bit in the cycle in which its cause sets
     - The bit stays set, so no event is lost.
   * - A write of 1 to BUF_STATUS.OVERFLOW in the cycle of a drop
     - The bit stays set, as for IRQ_STATUS.
   * - CTRL.APPLY pending in the cycle in which a passage or a self-test starts
     - The active configuration does not change. It is loaded after both have ended.
   * - A shadow write at the edge that loads the active configuration
     - The load takes the old shadow value, and CFG_STATUS.MATCH reads 0 afterwards.
   * - A write of 1 to CTRL.APPLY at the edge of a load
     - The request stays pending and a second load follows.
   * - Telegram and passage records offered in the same cycle
     - The telegram record is granted first, and the passage record follows it.
   * - A record's first word in the cycle in which TLAST frees a slot
     - The freed slot counts as used for that record.
   * - A write and a read of one buffer slot
     - They cannot meet, because a slot is written only while it is invisible to the stream and is reused only after its TLAST handshake.
   * - A framer completion while the voter is busy with a vote or its record
     - The completion is not taken and is counted in VOTE_LOST.
   * - Two completions of one channel within one group
     - The second is not taken and is counted in VOTE_LOST.
   * - A third passage record while the fusion holds two, or a record completed in the cycle in
       which a place is freed
     - The record is dropped and counted in PASS_DROP.
   * - A write of 1 to a FAULT bit in the cycle in which the monitor sets it
     - The bit stays set, and the count or run behind it restarts from the new event.
   * - A write of 1 to FaultAdc while a window result of its channel is set, or to FaultStrobe
       while a dropped-strobe count is saturated
     - The bit stays set, and the FAULT interrupt cause is set again.

The cases that meet inside the injector are listed under Self-test injector (Requests during a
self-test), and the order of a gate withdrawal, a move, the watch and a departure at one strobe
under Symbol timing (Watch of a confirmed candidate).

Self-test injector
------------------

The self-test injector (``qf_selftest_injector``) sends a test telegram between passages through
the loop coupler into all three antenna channels and checks that every channel decodes it. It
synthesizes the 4 MHz carrier at 320 MHz, modulates it with the preamble and the telegram as a
transponder does, and drives the unit-element DAC from a second-order error-feedback modulator
in the split-output form of Complexity and Power Reduction in Digital Delta-Sigma Modulators,
Chapter 4.2. The voter compares every accepted self-test telegram with the injected one, and the
injector turns those comparisons into a pass or a fail per channel.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 22 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``
     - in
     - ``logic``
     - 320 MHz clock
   * - ``rst_ni``
     - in
     - ``logic``
     - Asynchronous reset, active low
   * - ``cfg_i``
     - in
     - ``cfg_t`` (``qf_inj_cfg_t``)
     - ``cfg.inj``
   * - ``chan_enable_i``
     - in
     - ``qf_chan_mask_t``
     - ``cfg.chan_enable``
   * - ``request_i``
     - in
     - ``logic``
     - Self-test request, one-cycle pulse (CTRL.SELFTEST)
   * - ``level_i``
     - in
     - ``level_t [2:0]`` (``qf_env_level_t``)
     - Envelope level of each channel against its thresholds, one ``valid`` cycle per envelope
       sample
   * - ``expect_read_i``
     - in
     - ``expect_read_t`` (``qf_expect_read_t``)
     - Voter's read of the injected telegram
   * - ``expect_data_o``
     - out
     - ``logic [63:0]``
     - Word ``expect_read_i.word`` of the injected telegram, in the cycle after
       ``expect_read_i.enable``
   * - ``result_i``
     - in
     - ``result_t`` (``qf_vote_result_t``)
     - Outcome of each vote
   * - ``active_o``
     - out
     - ``logic``
     - Self-test active, to the voter and to the configuration apply
   * - ``dac_en_o``
     - out
     - ``logic``
     - DAC enable, high while the injector sends
   * - ``dac_unit_o``
     - out
     - ``logic [14:0]``
     - Unit-element controls, all zero while ``dac_en_o`` is low
   * - ``framer_restart_o``
     - out
     - ``logic``
     - Restart of every framer (see Abort)
   * - ``loop_restart_o``
     - out
     - ``logic``
     - ``restart_i`` of every carrier recovery, symbol timing and combiner (see Abort)
   * - ``status_o``
     - out
     - ``status_t`` (``qf_inj_status_t``)
     - ``status.inj``

The type parameters ``cfg_t``, ``level_t``, ``expect_read_t``, ``result_t`` and ``status_t``
default to the package types named in the table.

Configuration (``cfg.inj``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The injector reads ``cfg.inj`` and ``cfg.chan_enable`` directly. Because an apply waits while
``active_o`` is high, both are constant from the first cycle of a self-test to its end.

.. list-table::
   :header-rows: 1
   :widths: 20 8 16 56

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``inj.interval``
     - 32
     - 0
     - Bit periods (640 cycles) from the end of one self-test to the request of the next. 0
       turns the interval off, so self-tests run only on request.
   * - ``inj.quiet_time``
     - 16
     - 3,072
     - Envelope samples (2 µs each) in a row below ``pass.exit_thresh`` that every enabled
       channel must show before a self-test starts (0 acts as 1). An accepted real telegram also
       clears the counts, so a value above two telegram periods (2,048 samples) keeps a
       self-test from starting while a transponder below the exit threshold is received.
   * - ``inj.repeat_count``
     - 4
     - 4
     - Copies of the test telegram sent after the preamble (0 acts as 1)
   * - ``inj.header_low``
     - 12
     - 0x000
     - Low 12 bits of the test telegram's header
   * - ``inj.amplitude``
     - 16
     - 4,096
     - Peak of the modulator input ``X`` in LSBs. Values above 24,575 act as 24,575.
   * - ``inj.freq_word``
     - 32
     - 53,687,091
     - Phase increment per cycle of the 32-bit carrier phase (2^32 is one carrier period).
       Values below 53,619,982 act as 53,619,982 and values above 53,754,200 act as
       53,754,200, which is 4 MHz ± 5 kHz.
   * - ``inj.prbs_seed``
     - 31
     - 0x7FFF_FFFF
     - Start state of the data PRBS. An all-zero seed acts as all ones.
   * - ``inj.ramp_step``
     - 12
     - 80
     - Cycles that each of the seven levels of the offset ramp lasts (see Offset ramp). 0
       switches the offset in one cycle.
   * - ``inj.abort_hold``
     - 8
     - 2
     - Envelope samples in a row above ``pass.entry_thresh`` on one enabled channel that abort a
       running self-test (0 acts as 1). An apply loads at most ``pass.entry_hold``.

The reset frequency word gives 4 MHz to within 0.02 Hz, 80 cycles per carrier period. An offset
of ±5 kHz is 53,687,091 ± 67,109, the limits of the clamp, because the receiver's carrier loop
cannot follow a larger offset.

You must choose the amplitude, with the coupling of the loop coupler, so that the steady injected
envelope stays below ``pass.entry_thresh`` on every channel. With ``inj.ramp_step`` of 80 or more,
the envelope samples at the start and the end of a self-test are no higher than the steady
envelope, so the margin only has to cover the tolerance of your coupling. With ``inj.ramp_step``
at 0 the 8-element offset switches on and off in one cycle. That step passes the coupler in part
and lifts the first envelope samples by up to about 3.5 dB at the reset amplitude, so the steady
envelope must then stay at least 4 dB below ``pass.entry_thresh``, which with the reset
thresholds is at least 1 dB below ``pass.exit_thresh``. The figures come from ``make unit-dsm``,
which drives the modulator through three models of the coupler.

Sequence
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Behaviour
   * - ``InjIdle``
     - Nothing is sent. A request moves to ``InjQuiet`` in the next cycle.
   * - ``InjQuiet``
     - A request is pending. When every enabled channel shows the quiet condition below, the
       injector moves to ``InjPrepare`` in the next cycle.
   * - ``InjPrepare``
     - The test telegram is built in the first 961 cycles and the offset ramps on at the end.
       The state lasts exactly 961 + 7 · ``ramp_step`` cycles. ``active_o`` is high from the
       first cycle of this state. The carrier and timing loops are held in restart (see Abort).
   * - ``InjSend``
     - The preamble and the copies of the telegram are sent. The state lasts from the first
       cycle of the first bit to the last cycle of the last bit, as counted by the carrier
       phase below.
   * - ``InjSettle``
     - The offset ramps off, and the injector waits for the votes of the last copies. The state
       ends in the cycle before ``active_o`` falls.

``active_o`` is high in ``InjPrepare``, ``InjSend`` and ``InjSettle``. A self-test ends either
completed, at the end of ``InjSettle``, or aborted. In the cycle after a completion the state is
``InjQuiet`` if a request is pending and ``InjIdle`` otherwise. After an abort the state is always
``InjQuiet`` with the request pending, so the self-test is retried once the field has gone.

A request comes from ``request_i`` or from the interval. The interval count restarts from zero
in cycle ``r``, the first cycle after reset or after a self-test completes. It then counts whole
bit periods of 640 cycles in ``InjIdle`` and ``InjQuiet``, whatever the value of ``interval``,
so it reads ``k`` from cycle ``r + 640k`` when no self-test runs in between, and it saturates at
2^32 - 1. It holds its value while ``active_o`` is high, and an abort does not restart it. In
the first cycle in which ``interval`` is not 0 and the count is at least ``interval``, one
request is raised and taken like a pulse on ``request_i``. Without a restart no second request
follows. An apply that sets ``interval`` at or below the count already reached therefore raises
the request at once.

Quiet condition
~~~~~~~~~~~~~~~

For each channel the injector counts the envelope samples in a row with ``below_exit`` set.
Every ``level_i[c].valid`` with ``below_exit`` adds one (saturating at 65,535), and every
``level_i[c].valid`` without it clears the count. A ``result_i`` with ``valid`` and ``accepted``
set and ``selftest`` clear (a real telegram accepted by the voter) clears the counts of all
channels, because a transponder can be received while its envelope is still below the exit
threshold. It takes precedence over a level sample in the same cycle. The counts run in every
state from reset. A channel is quiet when its count is at least ``quiet_time`` and at least 1,
and the quiet condition holds in a cycle in which at least one channel is enabled and every enabled
channel is quiet. With no channel enabled a request therefore waits in ``InjQuiet``, because a
self-test would have no channel to judge. A request that
arrives after a long quiet time therefore starts at once, and a request during a passage waits
until every enabled channel has stayed below its exit threshold for ``quiet_time`` samples.

Abort
~~~~~

Each channel counts its envelope samples in a row with ``above_entry`` set. Every
``level_i[c].valid`` with ``above_entry`` adds one (saturating at 255), and every
``level_i[c].valid`` without it clears the count. The counts run in every state from reset. A
self-test in ``InjPrepare``, ``InjSend`` or ``InjSettle`` is aborted by a cycle in which
``level_i[c].valid`` and ``level_i[c].above_entry`` are both set on an enabled channel whose count,
with this sample, reaches ``inj.abort_hold`` (0 acting as 1), or by a real telegram accepted by
the voter as defined above. The hold keeps a single sample lifted by noise from aborting a
self-test, and it never exceeds ``pass.entry_hold``, so that a real field aborts the self-test
no later than it opens a passage. The apply enforces this by loading the smaller of the two
values (see Configuration and apply). From the next cycle
``dac_en_o`` and ``active_o`` are low, ``dac_unit_o`` is all zero, ``ev_abort`` pulses,
``last_aborted`` is 1 and ``abort_count`` rises by one. An aborted self-test is neither passed
nor failed, ``last_pass``, ``last_fail``, ``pass_count`` and ``fail_count`` keep their values,
and ``ev_done`` does not pulse. The state is ``InjQuiet`` with ``pending`` set. An above-entry
sample in ``InjIdle`` or ``InjQuiet`` does not abort anything, but it clears that channel's quiet
count.

When the abort is caused by a real telegram alone (no channel reached ``inj.abort_hold``),
``ev_abort_telegram`` pulses with ``ev_abort``. Such an abort restarts neither the framers nor
the loops described below, because the channels already hold that transponder and its next sync
word follows at once, so a restart would lose the next telegram on every channel.

A real transponder that stays below ``pass.entry_thresh`` and brings no accepted telegram does not
abort a self-test. While the injector sends it is not received, and the self-test can fail on
every channel.

After any other abort, and after ``ev_done``, ``framer_restart_o`` is high for one cycle, with
the event, and every framer returns to ``FrameHunt`` in the next cycle, exactly as at its time-out, so a capture in progress is dropped and counted in its
``timeout_count``. Without this, a framer that confirmed the test telegram's phase would
capture the next real telegrams at that phase, fail their CRC twice and only then hunt, which
loses the first two telegrams of a transponder that caused the abort.

The carrier recovery and the symbol timing of every channel restart in the same way, through
their ``restart_i`` inputs (see the Restart subsection of Carrier recovery and the status rules of
Symbol timing). ``restart_i`` is ``loop_restart_o``, which is high in the cycle in which ``ev_done`` pulses, in
the cycle in which ``ev_abort`` pulses without ``ev_abort_telegram``, and in every cycle in
``InjPrepare``. Each self-test preamble and the first real field after a
self-test are therefore acquired from the acquisition state, with empty frequency integrators. A
loop that was still locked to the last field, or locked falsely to noise, would otherwise meet
the next preamble with its tracking gains and narrow crossing window and could miss the sync.
A restart is not counted as a lock loss, so the safety monitor does not see it.

Test telegram
~~~~~~~~~~~~~

The telegram is built in ``InjPrepare`` and held from the end of ``InjPrepare`` until the next
self-test enters ``InjPrepare``. Every copy of one self-test is identical.

* The header is ``{4'hF, inj.header_low}``, so the telegram lies in the self-test range.
* The 944 data bits come from a 31-bit PRBS with the polynomial x^31 + x^28 + 1. Its state
  ``s[30:0]`` is loaded with ``inj.prbs_seed`` in the first cycle of ``InjPrepare``. For each
  data bit, ``b = s[30] ^ s[27]`` and then ``s = {s[29:0], b}``. The first ``b`` is the first
  data bit sent (``P[943]``).
* The CRC is computed over the 960 payload bits exactly as the framer checks it (see Air
  interface), with initial value 0xFFFFFFFF and a final inversion.

``expect_data_o`` holds the telegram in the framer's bank layout (see Framer, Banks and repeat
check). Word ``j`` for ``j`` = 0 to 14 is ``P[959-64j : 896-64j]``, and word 15 is
``{CRC[31:0], 32'b0}``. The word addressed by ``expect_read_i.word`` in a cycle with
``expect_read_i.enable`` high appears in the next cycle, and ``expect_data_o`` keeps it until the
next read. After reset every word reads as zero until the first telegram is built. Words read
during ``InjPrepare`` are undefined.

Bits on air
~~~~~~~~~~~

Bit ``n`` of a self-test (``n`` = 0 is the first bit sent) is:

* 1 for ``n`` < 56 (the preamble),
* otherwise, with ``j = (n - 56) mod 1024``, ``SyncWord[31-j]`` for ``j`` < 32, ``P[991-j]``
  for 32 <= ``j`` < 992, and ``CRC[1023-j]`` for ``j`` >= 992.

A self-test sends ``N = 56 + 1024 · R`` bits, where ``R`` is ``inj.repeat_count`` (0 acting as
1). The preamble and the copies follow each other with no gap.

Carrier and DAC waveform
~~~~~~~~~~~~~~~~~~~~~~~~

The carrier phase is a 32-bit accumulator ``p``. In the first cycle of ``InjSend``, t = 0, it is
zero, and in cycle ``t`` it is ``p(t) = (t · F) mod 2^32``, where ``F`` is ``inj.freq_word``
after its clamp. A wrap is a cycle with ``p(t) < p(t-1)``. Bit ``n`` starts at the 8n-th wrap,
in cycle ``t_n = ceil(8n · 2^32 / F)`` (so ``t_0 = 0``), and ends in cycle ``t_(n+1) - 1``.
``InjSend`` ends with cycle ``t_N - 1``. Every bit is therefore eight carrier periods long and
begins just after a positive-going zero crossing of the carrier, and the bit rate follows the
frequency word exactly as a transponder's bit rate follows its carrier.

The sign ``σ(t)`` of the transmitted carrier is -1 before bit 0 and is inverted at the start of
every bit whose value is 1, so it is +1 during the first preamble bit. The sine value of a phase
is

``S(p) = round(32767 · sin(2π · (k + 0.5) / 1024))`` with ``k = p[31:22]``,

which lies in -32,767 to 32,767 and is never 0. It is stored as a 256-entry quarter-wave table,
which the design section describes. The modulator input in cycle ``t`` is

``X(t) = σ(t) · sign(S) · floor((|S| · A + 16384) / 32768)`` with ``S = S(p(t))``,

where ``A`` is ``inj.amplitude`` after its clamp. ``|X|`` never exceeds 24,575.

``LatInject`` is 4 cycles, the distance from the first cycle of a bit at the phase accumulator
(cycle ``t_n``) to the first DAC cycle of that bit. With ``R = 7 · inj.ramp_step``, ``dac_en_o``
rises in cycle ``t_0 + LatInject - R``, which is 965 cycles after the first cycle of
``InjPrepare``. It stays high for exactly ``t_N + 2R`` cycles. For ``0 <= t < t_N``,
``dac_unit_o`` in cycle ``t + LatInject`` is the modulator's answer to ``X(t)``, and the offset
ramp fills the ``R`` DAC cycles before and after. Bit ``n`` therefore starts on the DAC
``t_n + R`` cycles after ``dac_en_o`` rises. The modulator starts from zero state (``e = 0``) with
the first sample of every self-test.

Modulator
~~~~~~~~~

The modulator is the module ``qf_selftest_efm``, which the unit testbench can instantiate alone.

.. list-table::
   :header-rows: 1
   :widths: 16 8 22 54

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``
     - in
     - ``logic``
     - 320 MHz clock
   * - ``rst_ni``
     - in
     - ``logic``
     - Asynchronous reset, active low
   * - ``run_i``
     - in
     - ``logic``
     - The modulator takes ``x_i`` in this cycle
   * - ``x_i``
     - in
     - ``logic signed [15:0]``
     - Input sample ``X``, -28,672 to 24,575
   * - ``ramp_i``
     - in
     - ``logic``
     - Ramp cycle. With ``run_i`` low the modulator rests and sets the ramp level.
   * - ``ramp_level_i``
     - in
     - ``logic [2:0]``
     - Ramp level ``L``, 1 to 7 elements
   * - ``enable_o``
     - out
     - ``logic``
     - ``run_i`` or ``ramp_i`` of the previous cycle (drives ``dac_en_o``)
   * - ``units_o``
     - out
     - ``logic [14:0]``
     - Unit-element controls (drives ``dac_unit_o``)

The conventional modulator that ``qf_selftest_efm`` must match has a 16-bit input ``X``, splits
off ``l`` = 12 LSBs and uses the loop filter ``H(z) = 2z^-1 - z^-2``. For every cycle ``n`` with
``run_i`` high:

* ``v[n] = X[n] + 2 · e[n-1] - e[n-2]``
* ``Y[n] = floor(v[n] / 4096)``
* ``e[n] = v[n] - 4096 · Y[n]``, which lies in 0 to 4,095.

``e[n-1]`` and ``e[n-2]`` are 0 in the first cycle with ``run_i`` high after reset or after a
cycle with ``run_i`` low. In the cycle after a cycle ``n`` with ``run_i`` high, ``enable_o`` is
high and exactly ``Y[n] + 8`` bits of ``units_o`` are set. In the cycle after a cycle with
``run_i`` low and ``ramp_i`` high, ``enable_o`` is high and ``units_o`` holds exactly bits 0 to
``L - 1``, which is ``Y + L`` with the resting modulator's ``Y = 0``. In the cycle after a cycle
with both low, ``enable_o`` is low and ``units_o`` is all zero (the idle code). ``run_i`` takes
precedence over ``ramp_i``. ``units_o`` is
the split form of the same sum, with no output adder. With ``M = floor(X[n] / 4096)``,
``xl = X[n] mod 4096``, ``r = 2 · (e[n-1] mod 2048)``, and ``fl = (r - e[n-2]) mod 4096``:

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Bits
     - Term
     - Value
   * - ``units_o[11:0]``
     - Bypassed MSBs
     - Thermometer code of ``M + 7``: bit ``i`` is set when ``M + 7 > i``
   * - ``units_o[12]``
     - Carry
     - Carry of ``xl + fl`` (set when ``xl + fl >= 4096``)
   * - ``units_o[13]``
     - Loop filter term ``2e[n-1]``
     - ``e[n-1]`` bit 11
   * - ``units_o[14]``
     - Loop filter term ``-e[n-2]``
     - Set when ``r >= e[n-2]``

The loop filter's output ``2 · e[n-1] - e[n-2]`` has the integer part ``Q = units_o[13] +
units_o[14] - 1``, so ``Y[n] = M + Q + carry`` and the sum of the elements is
``(M + 7) + carry + (Q + 1) = Y[n] + 8``.

The element count thus carries a constant offset of 8 elements while the modulator runs, and 0
while ``enable_o`` is low. The ramp below moves between the two one element at a time. The loop
coupler passes no DC, so your coupler model should remove the offset (a band-pass reconstruction
does) rather than add it to the ADC input.

Offset ramp
~~~~~~~~~~~

While the modulator runs, its elements carry the offset of 8 elements. With ``S`` =
``inj.ramp_step`` not 0, the injector switches these elements on one at a time before the first
bit and off one at a time after the last, so that the offset reaches the loop coupler one element
at a time. Counting DAC cycles from the rise of ``dac_en_o``, level ``L`` = 1 to 7 holds in
cycles ``(L - 1) · S`` to ``L · S - 1``, and the first modulated cycle follows in cycle ``7S``.
Its first sample lies in 0 to 4,095 and the modulator starts from zero state, so the eighth
offset element (``units_o[14]``) switches on with it and nothing else changes. After the last
modulated cycle, levels 7 down to 1 hold for ``S`` cycles each, and ``dac_en_o`` falls after the
last cycle of level 1. The ramp levels use ``units_o[6:0]``, the elements that carry the offset
in the modulator's rest code. An abort or a reset ends a ramp at once, as it ends the rest of the
self-test.

With ``S`` = 80 the eight switching steps are spread over one envelope sample of 640 cycles,
eight carrier periods, so their sum has a null at the carrier. The measurement of ``make
unit-dsm`` also showed that shorter ramps (``S`` of 10 and 40) lift the first envelope samples
by 0.8 to 2.7 dB on a DAC that steers every element between the two sides of the winding,
because that DAC already carries no offset.

Range and input scaling
~~~~~~~~~~~~~~~~~~~~~~~

With the integer coefficients of ``H(z)`` the positive and negative coefficient sums are 2 and
-1, so the loop filter contributes ``Q`` in -1 to +1 (Complexity and Power Reduction in Digital Delta-Sigma Modulators, Section 3.4, eq. 3.11). The output
range relation (eq. 3.12) then gives ``Y`` in ``floor(X- / 4096) - 1`` to ``floor(X+ / 4096) +
2``. For the output range -8 to +7 (16 levels, 15 unit elements, offset 8) the input must
therefore lie in -28,672 to 24,575, which is the input-scaling relation of Section 3.5 (eq.
3.18 gives ``l`` = 12 for a 16-bit input, and eq. 3.19 gives the scale of about 0.75 on the
positive side). A sine must keep ``|X| <= 24,575``, which is why ``inj.amplitude`` is clamped
there. Within that input range ``M`` lies in -7 to +5, so twelve elements carry the bypassed
MSBs. ``qf_selftest_efm`` asserts that ``x_i`` lies in the input range whenever ``run_i`` is
high.

The noise transfer function is ``(1 - z^-1)^2``. Taking the quantization error as white with
variance 1/12 (in output LSBs), the predicted in-band SNR over 3 to 5 MHz for a sine near 4 MHz
of amplitude ``A`` is 70.5 dB at ``A`` = 4,096 and 86.1 dB at ``A`` = 24,575. At these
amplitudes a measurement should come within 1 dB of the prediction. The shaped noise lies more
than 80 dB below a full-scale tone, which is below the leakage of the usual windows, so measure
with a whole number of sine periods in the record and a rectangular window (for example 13,117
periods in 2^20 cycles, 4.00299 MHz). A sine whose period is a small whole number of cycles,
such as exactly 4 MHz, gives periodic error and should not be used.

Results
~~~~~~~

During ``InjSend`` and ``InjSettle``, every ``result_i`` with ``valid`` set marks the channels in
``result_i.expect_match`` with ``result_i.combined`` clear as seen, so a channel passes only on a
single CRC-valid copy of the injected telegram. When the self-test completes, in the first cycle after
``InjSettle``:

* ``last_pass`` is the enabled channels that were seen and ``last_fail`` the enabled channels
  that were not,
* ``pass_count`` rises by one if ``last_fail`` is zero and at least one channel is enabled, and
  ``fail_count`` rises by one otherwise,
* ``last_aborted`` is 0 and ``ev_done`` pulses for one cycle.

``active_o`` falls in the cycle in which these take effect, which is exactly 12,800 cycles (20
bit periods) after the last cycle with ``dac_en_o`` high. That covers the path from the DAC to
the framers, a vote window of the reset ``vote.window_cycles`` and a vote of 4,500 cycles, so
the last copy's vote sees the self-test active. A channel passes on any one exact copy, so a
channel that missed some copies still passes. The results hold until the next self-test
completes.

Status (``status.inj``)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 8 72

   * - Field
     - Bits
     - Meaning
   * - ``state``
     - 3
     - ``InjIdle``, ``InjQuiet``, ``InjPrepare``, ``InjSend`` or ``InjSettle``
   * - ``active``
     - 1
     - Equal to ``active_o``
   * - ``pending``
     - 1
     - A request waits for its self-test to enter ``InjPrepare``
   * - ``last_pass``
     - 3
     - Channels that passed the last completed self-test
   * - ``last_fail``
     - 3
     - Enabled channels that failed the last completed self-test
   * - ``last_aborted``
     - 1
     - The last self-test that ended was aborted
   * - ``pass_count``, ``fail_count``, ``abort_count``
     - 16 each
     - Completed self-tests passed by every enabled channel, other completed self-tests, and
       aborted self-tests, saturating at 65,535
   * - ``ev_done``
     - 1
     - One-cycle pulse when a self-test completes
   * - ``ev_abort``
     - 1
     - One-cycle pulse when a self-test is aborted

Requests during a self-test
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A request in ``InjIdle``
     - ``InjQuiet`` and ``pending`` from the next cycle
   * - A request in ``InjQuiet``, or a second request while one is pending
     - No further effect. Requests do not add up.
   * - A request in ``InjPrepare``, ``InjSend`` or ``InjSettle``
     - The running self-test is not disturbed. The request is pending and a new self-test follows
       through ``InjQuiet`` when this one ends.
   * - A request in the cycle in which an abort is seen
     - The self-test is aborted as usual. The request merges with the retry that every abort
       leaves pending, and the next self-test waits in ``InjQuiet`` for the quiet time.
   * - A request during a passage
     - The injector waits in ``InjQuiet`` until every enabled channel has stayed below its exit
       threshold for ``quiet_time`` samples, and at least one.
   * - A request from ``request_i`` and the interval in the same cycle
     - One request
   * - A request in the last cycle of ``InjSettle``
     - The self-test completes and the request is pending, as above
   * - An abort in the last cycle of ``InjSettle``
     - The self-test is aborted and not completed. ``ev_abort`` pulses, ``ev_done`` does not, and
       the results and counts of a completion do not change.
   * - ``request_i`` while ``rst_ni`` is low
     - Ignored. A request in the first cycle after reset is taken.

Reset
~~~~~

Reset returns the injector to ``InjIdle`` with no request pending, the quiet counts, the interval
count and all results and counters at zero, and the telegram words at zero. ``dac_en_o`` and
``active_o`` are low and ``dac_unit_o`` is all zero during reset and until the next self-test
sends. A reset in the middle of a self-test stops it at once, and it is counted neither as an
abort nor as a failure.

Invariants
~~~~~~~~~~

The RTL asserts these in every cycle:

* While ``dac_en_o`` is high, the number of set bits of ``dac_unit_o`` equals ``Y + D``, where
  ``Y`` is the output of the conventional modulator fed with the same input and ``D`` is the
  offset in force: 8 in a modulated cycle, and the ramp level ``L`` in a ramp cycle, in which the
  modulator rests and ``Y`` = 0. ``Y`` lies in -8 to 7 and the sum in 0 to 15.
* A ramp cycle that follows an idle or a ramp cycle differs from it in at most one element, and
  the first modulated cycle after level 7 differs from it in exactly one element.
* While ``dac_en_o`` is low, ``dac_unit_o`` is all zero, so no element toggles.
* The first DAC cycle of every bit comes exactly ``LatInject`` cycles after the first cycle of
  that bit at the phase accumulator.

Safety monitor
--------------

The safety monitor (``qf_safety_monitor``) keeps a health state for each channel, runs the
cross-channel and telegram-path checks, and holds the latched fault word that drives
``safe_state_o``. A channel with any of its fault bits latched is unhealthy and is removed from
the vote through the voter's ``chan_healthy_i``. It becomes healthy again only when you clear
those bits in the FAULT register.

Ports
~~~~~

Every struct port is a type parameter that defaults to the package type named here.

.. list-table::
   :header-rows: 1
   :widths: 22 6 22 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cfg_i``
     - in
     - ``qf_mon_cfg_t``
     - Monitor configuration (``cfg.mon``), used as it arrives
   * - ``chan_enable_i``
     - in
     - ``qf_chan_mask_t``
     - ``cfg.chan_enable``
   * - ``fe_status_i``, ``cr_status_i``, ``st_status_i``
     - in
     - per channel
     - Front end, carrier and timing status. The monitor uses the window faults (``stuck_mask``, ``frozen``, ``clip_fault``), ``strobe_early_count`` and ``ev_lock_loss``.
   * - ``chan_open_i``
     - in
     - ``qf_chan_mask_t``
     - Each channel's own open state (``open_o`` of its passage channel)
   * - ``passage_active_i``
     - in
     - 1
     - ``passage_active`` of the fusion
   * - ``pass_event_i``
     - in
     - ``qf_pass_event_t`` x 3
     - Compensated channel events, stamps at the antenna plane
   * - ``result_i``
     - in
     - ``qf_vote_result_t``
     - Outcome of each vote (see Voter)
   * - ``selftest_outside_i``
     - in
     - 1
     - ``status.vote.ev_selftest_outside``
   * - ``inj_status_i``
     - in
     - ``qf_inj_status_t``
     - Injector status. ``ev_done``, ``ev_abort``, ``last_pass`` and ``last_fail`` are used.
   * - ``ev_drop_i``
     - in
     - 1
     - A record dropped at a full buffer, one cycle
   * - ``tvalid_i``, ``tready_i``, ``tlast_i``, ``tdata_i``
     - in
     - 1, 1, 1, 64
     - The record stream at the block's ports, observed only
   * - ``fault_clear_i``
     - in
     - 32
     - Write-1-to-clear pulse of the FAULT register, one cycle
   * - ``healthy_o``
     - out
     - ``qf_chan_mask_t``
     - Channel health, to the voter's ``chan_healthy_i``
   * - ``safe_state_o``
     - out
     - 1
     - Safe-state request
   * - ``status_o``
     - out
     - ``qf_mon_status_t``
     - Fault word, health, safe state, levels and ``ev_fault``

Configuration (``cfg.mon``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Times are counted in bit periods of 640 cycles.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Reset
     - Meaning
   * - ``adc_limit``
     - 8
     - 1
     - Level of the ADC count that latches FaultAdc (0 turns the rule off)
   * - ``lock_limit``
     - 8
     - 4
     - Level of the lock-loss count that latches FaultLock (0 off)
   * - ``crc_limit``
     - 8
     - 4
     - Level of the CRC-failure count that latches FaultCrc (0 off)
   * - ``missing_limit``
     - 8
     - 4
     - Level of the missing-copy count that latches FaultMissing (0 off)
   * - ``stamp_limit``
     - 8
     - 4
     - Level of the stamp count that latches FaultStamp (0 off)
   * - ``leak_telegrams``
     - 8
     - 1
     - Good telegrams of a channel per leak step of that channel's counts (0 leaks on time
       instead, by ``leak_period``)
   * - ``leak_period``
     - 16
     - 8,192
     - Bit periods between two leak steps of every count, used only while ``leak_telegrams`` is 0
       (0 turns this leak off)
   * - ``watchdog_time``
     - 24
     - 3,072
     - Bit periods allowed between telegram records during a passage (0 off). The reset value
       (6.1 ms) covers a first telegram cut off at the field edge and fits a passage at 400 km/h.
   * - ``spread_limit``
     - 32
     - 3,200,000
     - Largest distance in ticks between two channels' entry stamps, or exit stamps, of one
       passage
   * - ``overdue_time``
     - 32
     - 0
     - Bit periods allowed without a passed self-test (0 off)
   * - ``safe_mask``
     - 32
     - 0x0900_0000
     - Fault bits that assert ``safe_state_o`` (reset value: FaultWatchdog and
       FaultSelfTestOutside)

Fault word
~~~~~~~~~~

Channel c owns bits ``8c`` to ``8c + 7`` of the fault word, and the block bits start at 24. Bits
that the table does not name always read 0.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 8c + 0
     - FaultAdc
     - ADC count of channel c reaching ``adc_limit``
   * - 8c + 1
     - FaultLock
     - Lock-loss count of channel c reaching ``lock_limit``
   * - 8c + 2
     - FaultCrc
     - CRC-failure count of channel c reaching ``crc_limit``
   * - 8c + 3
     - FaultMissing
     - Missing-copy count of channel c reaching ``missing_limit``
   * - 8c + 4
     - FaultContent
     - One CRC-valid copy from channel c that differs from an accepted telegram
   * - 8c + 5
     - FaultSelfTest
     - Two failed self-tests of channel c in a row
   * - 8c + 6
     - FaultPassage
     - Channel c disagreeing with the others on a passage
   * - 8c + 7
     - FaultStamp
     - Stamp count of channel c reaching ``stamp_limit``
   * - 24
     - FaultWatchdog
     - No telegram record on the stream in time during a passage
   * - 25
     - FaultOverflow
     - ``ev_drop_i``
   * - 26
     - FaultOverdue
     - No passed self-test in time
   * - 27
     - FaultSelfTestOutside
     - ``selftest_outside_i``
   * - 28
     - FaultStrobe
     - A dropped ADC strobe

A bit latches when its rule fires and stays set until you write 1 to it in the FAULT register.
``fault_clear_i`` acts in the cycle in which it is high, so a cleared bit reads 0 from the next
cycle. If a rule fires for a bit in the same cycle in which that bit is cleared, the bit stays
set. FaultAdc and FaultStrobe also stay set through a clear while their cause persists (see
Clears while a cause persists). ``healthy_o[c]`` is low exactly while any of bits ``8c`` to
``8c + 7`` is set.

Timing of the rules
~~~~~~~~~~~~~~~~~~~

The monitor registers its inputs once. An input seen in cycle t therefore acts in cycle t + 1,
its "update cycle". A rule that fires in update cycle u sets its bit so that it reads 1 in
``status_o.fault`` from cycle u + 1, and ``ev_fault`` is high in cycle u + 1 when the firing set a
bit that was clear or was being cleared in cycle u. ``healthy_o`` and ``status_o`` follow the
fault word in the same cycle. ``safe_state_o`` is registered once more (see Safe state).

A FAULT write and a rule firing meet when the ``fault_clear_i`` pulse falls in the rule's update
cycle u. For the rules that follow a single input event this is cycle t + 1 after the event.

Counted events
~~~~~~~~~~~~~~

Five counts per channel hold an 8-bit level each, shown in ``status_o.level[c]``. In its update
cycle an event adds 1 to the level, which saturates at 255. An event is counted at most once per
cycle and channel for each count.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Count
     - Event of channel c in input cycle t
   * - adc
     - A window result of channel c that was not set in the cycle before: a bit of
       ``fe_status_i[c].stuck_mask``, ``frozen`` or ``clip_fault`` that is 1 in cycle t and was 0
       in cycle t - 1. These are the window faults of ``ev_fault``. A dropped strobe is not
       counted here (see Block inputs).
   * - lock
     - ``cr_status_i[c].ev_lock_loss`` or ``st_status_i[c].ev_lock_loss``, with
       ``chan_open_i[c]`` high in the same cycle
   * - crc
     - ``result_i.valid`` with ``joined[c]`` set and ``crc_ok[c]`` clear, ``chan_open_i[c]`` high
       in the same cycle, and ``crc_ok`` set for at least one other channel. Accepted and rejected
       groups both count.
   * - missing
     - ``result_i.valid`` and ``accepted``, with ``eligible[c]`` set, ``chan_open_i[c]`` high in
       the same cycle, and no CRC-valid copy from c (``joined[c]`` and ``crc_ok[c]`` not both set)
   * - stamp
     - ``result_i.valid`` and ``accepted``, with ``stamp_apart[c]`` set, whatever
       ``chan_open_i[c]``

A joined channel with a failed CRC in an accepted group adds to both crc and missing. The stamp
count follows the voter's apart mask (voter section, Stamp comparison), so a locked stamp left out
by the majority or by the other member's hold counts against its own channel only, while locked
stamps that nothing decides between count against every one of them. The stamp
count does not wait for the channel's open state, because a locked stamp comes only from a channel
that decodes. Lock loss
and CRC events outside the channel's own open state are never counted, because a channel that
couples more weakly than the others loses lock at every field edge (design review DR-9). A
self-test holds no channel open, so self-test telegrams never add to crc or missing. A self-test
record with apart stamps does add to the stamp count, which takes every accepted result.

A channel that fails to noise above its entry threshold opens and never closes, and it adds 1 to
missing for every accepted telegram. It delivers no good telegram, so its counts do not leak, and
it is unhealthy from the ``missing_limit``-th accepted telegram of the passage (the fourth at the
reset values). Noise
that stays between the exit and the entry threshold never opens the channel, so it is not counted
as missing. Such a channel is caught by the passage check when the passage ends, and by the
overdue check when ``overdue_time`` is set, because its envelope keeps every self-test waiting.

In a leak cycle of channel c, each nonzero level of c drops by 1. The leak cycles follow the
channel's own good telegrams, so that the time between passages never empties a count and a
channel that loses most of its telegrams reaches its limit over a few passages (design review
SR-13). A good telegram of channel c is a ``result_i.valid`` with ``accepted`` set, ``selftest``
clear, ``member[c]``, ``crc_ok[c]`` and ``agree[c]`` set, and ``stamp_apart[c]`` clear. A result
that counts a stamp disagreement against a channel is therefore never a leak cycle of that
channel, so that its stamp count can reach ``stamp_limit``. Each channel counts its good
telegrams. In the update cycle of a good telegram with which the count, including it, reaches
``leak_telegrams`` or more, the count returns to 0 and that cycle is a leak cycle of the channel.
The count holds 0 while ``leak_telegrams`` is 0. At the reset value every good telegram is a leak
cycle, so a channel whose counted failures outnumber its good telegrams reaches its limit in
time, while the levels of one that loses fewer than half of its telegrams drift back to 0 unless
it loses ``missing_limit`` of them in a row. A masked channel delivers no good
telegram, so its counts below their limits stay until its fault bit is cleared.

While ``leak_telegrams`` is 0 the counts leak on time instead, and every ``leak_period`` bit
periods is a leak cycle of every channel. Counting cycles n = 0, 1, 2, ...
from the first cycle after reset, a bit tick falls in every cycle with
n mod 640 = 639. A leak counter adds 1 at each bit tick, and at the tick where it reaches or passes
``leak_period`` it returns to 0 and that cycle is a leak cycle. With a constant ``leak_period``
of P, the leak cycles are n = 640·P·k - 1 for k = 1, 2, 3, ... A ``leak_period`` of 0 holds the
leak counter at 0.

In an update cycle, with L the level, e the event (0 or 1), d = 1 in a leak cycle of the channel
when L > 0 (else 0), and C the clear of the count's fault bit:

- The rule fires when e = 1, the limit is not 0, and min(255, L + e - d) >= limit.
- The new level is min(255, B + e - d'), where B is 0 when C is high while the count's fault bit
  is set, and L otherwise, and d' is 1 in a leak cycle of the channel when B > 0.

The firing is judged on the level before the clear, so a clear that meets an event at the limit
leaves the bit set, and the level restarts from that event alone. Clearing a latched counted fault
bit therefore also empties its count, and the channel returns to the vote with a fresh count. A
write of 1 to a bit that reads 0 changes nothing, so a count below its limit survives a clear of
the whole word.

Content and self-test
~~~~~~~~~~~~~~~~~~~~~

A ``result_i.valid`` with ``accepted`` in which channel c has ``member[c]`` and ``crc_ok[c]`` set
and ``agree[c]`` and ``combined[c]`` clear fires FaultContent of c at once. This is the most
serious channel fault, because a CRC-valid single copy with other content means the channel
decoded a different transponder. A combined copy vouches only for content sent within its repeats
and can hold the content that a transponder sent before a change, so its disagreement is never a
content fault. A group in conflict (``conflict``) is decided on single copies, so the single copy
that caused the conflict is never outvoted by combined copies.

Each channel keeps a one-bit run of failed self-tests. An ``inj_status_i.ev_done`` with
``ev_abort`` low in the same cycle is a finished self-test. For each channel c of it:

- With ``last_fail[c]`` set, FaultSelfTest of c fires when the run is set, and the run is set.
- With ``last_pass[c]`` set, the run is cleared.
- With neither, the run is kept.

An aborted self-test (``ev_abort``) counts as neither and leaves the run as it is. The run is
judged before a clear of FaultSelfTest in the same update cycle. A clear of a set FaultSelfTest
empties it, so that after a clear two new failures are needed. A clear of the bit while it reads 0
leaves the run as it is.

Passage checks
~~~~~~~~~~~~~~

The monitor keeps, for each channel, whether it was seen open during the passage, its last entry
stamp and its last exit stamp:

- Seen: set by any cycle with ``chan_open_i[c]`` and ``passage_active_i`` both high.
- Entry stamp: taken from ``pass_event_i[c]`` with ``valid`` and ``kind`` = ``PassEntry``. It also
  discards the channel's exit stamp.
- Exit stamp: taken from ``pass_event_i[c]`` with ``valid`` and ``kind`` = ``PassExit``.
  ``PassStopped`` is not used.

The passage is evaluated in cycle E = f + 64, where f is the first cycle in which
``passage_active_i`` is low after it was high. The evaluation uses the inputs of cycles up to
E - 1, and the included channels are those with ``chan_enable_i`` and ``healthy_o`` high in cycle
E. In cycle E the seen flags and stamps are discarded. An event in cycle E or later belongs to the
next evaluation.

FaultPassage of an included channel c fires when either holds:

- c was not seen open during the passage.
- c disagrees on its entry stamps or on its exit stamps, judged for each kind on its own.

Two stored stamps of one kind disagree when they differ by more than ``spread_limit`` ticks (the
difference is taken as a signed 64-bit value). Among the included channels that hold a stamp of
that kind, a channel that disagrees with every other one is at fault. If no channel disagrees with
every other one, every channel that disagrees with at least one other is at fault. With two such
channels that disagree, both are therefore at fault. FaultPassage fires in update cycle E + 2
and reads 1 from cycle E + 3.

Watchdog
~~~~~~~~

The watchdog times the telegram path at the block's own stream ports, so that records dropped at
a full buffer or held back by a host that does not take them trip it (design review DR-8). A
record starts with the first word handshake after reset or after a word with ``tlast_i``. It is a
telegram record when ``tdata_i[63:60]`` of its first word is ``RecTelegram``. Its end is the
handshake (``tvalid_i`` and ``tready_i``) of its word with ``tlast_i``.

Let W be ``watchdog_time``. The timer restarts in every cycle r in which a telegram record ends
and in every cycle r in which ``passage_active_i`` is high and either was low in cycle r - 1 or
the watchdog expires in cycle r. It runs while ``passage_active_i`` is high, and after the passage
has ended for as long as no telegram record has ended since the passage opened, so that a
passage too short for W still fires when it delivered no telegram record. It expires in cycle
r + 640·W when it ran through cycles r + 1 to r + 640·W and no telegram record ended in them. A
telegram record that ends in exactly cycle r + 640·W is in time. FaultWatchdog fires in update
cycle r + 640·W + 1 and reads 1 from r + 640·W + 2. An expiry after the passage has ended stops
the timer, so it fires at most once for a passage that has ended. A telegram record that ends
after the passage, before the expiry, also stops it. While the timer does not run, and while W is
0, it holds no time.

Overdue self-test
~~~~~~~~~~~~~~~~~

A finished self-test (``ev_done`` with ``ev_abort`` low) is a passed self-test when, among the
judged channels, none is in ``last_fail`` and at least two are in ``last_pass``. The judged
channels are those with ``chan_enable_i`` and ``healthy_o`` high in the cycle of ``ev_done``. A
masked channel that stays enabled therefore cannot hold back the timer while two healthy
channels pass (design review SR-10), and a self-test that fewer than two healthy channels pass
never restarts it. Note that the injector's ``pass_count`` counts by its own rule, over every
enabled channel. Let V be ``overdue_time``. This timer is stated in update cycles, and cycle 0 (the first
cycle after reset) is its first restart. It also restarts in the update cycle of
every passed self-test (one cycle after its ``ev_done``) and in every cycle in which it expires.
It expires in the first cycle u after the last restart r for which u - r is a multiple of 640 and
at least 640·V, provided that no passed self-test has its update cycle in r + 1 to u. FaultOverdue
fires in that same cycle u and reads 1 from u + 1. With a constant V, a block that never passes a
self-test therefore shows FaultOverdue from cycle 640·V + 1 after reset, again 640·V cycles after
each expiry, and from cycle p + 640·V + 2 after a passed self-test whose ``ev_done`` came in cycle p.
While V is 0 the timer is held at zero, which makes the first cycle with V not 0 a restart.

The timer also stands still in every update cycle whose input cycle had ``passage_active_i``
high, because no self-test can run during a passage. It keeps its time through the passage and
does not expire in such a cycle. With passages, the distance u - r above counts only the cycles
from r to u - 1 in which the timer did not stand still.

Block inputs
~~~~~~~~~~~~

``ev_drop_i`` fires FaultOverflow and ``selftest_outside_i`` fires FaultSelfTestOutside, each in
the update cycle after the input. FaultStrobe fires in the update cycle after a cycle t in which
``fe_status_i[c].strobe_early_count`` of any channel differs from its value in cycle t - 1. The
strobe is common to the three ADCs, so a dropped strobe is a block fault and never counts against
a channel's health. A strobe dropped while the count stays saturated at 65,535 is not seen, so
a saturated count holds FaultStrobe instead (see Clears while a cause persists).
In the first cycle after reset the value of cycle t - 1 is taken as zero, which the front end's
status also holds in reset, so no fault fires there.

Clears while a cause persists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two causes are states that can last without giving the monitor a new event. While they last, a
write of 1 does not clear their bits. When a ``fault_clear_i`` pulse in cycle t meets one of these
bits set, and its cause holds in cycle t - 1, the rule of the bit fires again in update cycle t.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bit
     - Cause that holds it
   * - FaultAdc of c
     - A window result of channel c is set (a bit of ``fe_status_i[c].stuck_mask``, ``frozen`` or
       ``clip_fault``) and ``adc_limit`` is not 0
   * - FaultStrobe
     - ``strobe_early_count`` of any channel is 65,535

As for any clear that meets a firing, the bit reads 1 in every cycle, ``healthy_o[c]`` stays low
for FaultAdc of c, and ``ev_fault`` is high in cycle t + 1, so the FAULT interrupt cause is set
again. The clear still empties the adc count. A clear in cycle t takes when the cause no longer
holds in cycle t - 1. The front end changes its window results only at the end of a window, so a
result that has gone reads 0 from the end of the first window (4,096 samples) without it. The
strobe count is cleared only by reset, so FaultStrobe stays set from the first saturation until
reset, because the monitor cannot see any further dropped strobe.

Every other rule fires on events, and a clear of its bit always takes. A cause that persists goes
on producing events, and they set the bit again:

- FaultLock, FaultCrc, FaultMissing and FaultStamp count from the emptied level, so the bit
  returns after ``lock_limit``, ``crc_limit``, ``missing_limit`` or ``stamp_limit`` more events. A channel that stays unlocked
  gives no new lock loss, but it adds to missing on every accepted telegram while it is open.
- FaultContent fires on the next differing copy, FaultSelfTest after two more failed self-tests
  and FaultPassage at the evaluation of the next passage.
- FaultWatchdog fires again ``watchdog_time`` bit periods after each expiry while the passage
  lasts, and once after it has ended. FaultOverdue fires again ``overdue_time`` bit periods after
  each expiry.
- FaultOverflow, FaultSelfTestOutside and FaultStrobe (below saturation) fire on every dropped
  record, every self-test report outside a self-test and every dropped strobe.

Safe state
~~~~~~~~~~

``safe_state_o`` is high in cycle u + 1 when, in cycle u, the fault word has a bit set that is
also set in ``safe_mask``, or fewer than two channels have both ``chan_enable_i`` and
``healthy_o`` high. It is therefore asserted one cycle after the fault bit first reads 1.

.. list-table::
   :header-rows: 1

   * - Cause in cycle t
     - ``safe_state_o`` high from
   * - Event of a per-channel rule, ``ev_drop_i``, ``selftest_outside_i`` or a dropped strobe
     - t + 3
   * - Watchdog expiry in cycle x
     - x + 3
   * - Passage evaluation in cycle E
     - E + 4
   * - ``chan_enable_i`` or ``safe_mask`` change
     - t + 1
   * - ``fault_clear_i`` pulse that clears the last cause
     - low from t + 2

An assertion in the monitor checks each of these latencies. ``safe_state_o`` stays high until you
clear every latched bit that caused it and at least two enabled channels are healthy again.

While ``rst_ni`` is low, ``safe_state_o`` is high, so that a block held in reset requests the safe
state. It is still high in the first cycle in which ``rst_ni`` is high and follows the rule above
from the second cycle. With no fault latched and at least two channels enabled, it is therefore
low from the second cycle after reset.

Health and the vote
~~~~~~~~~~~~~~~~~~~

``healthy_o`` drives the voter's ``chan_healthy_i``. A channel that turns unhealthy during an
open group is handled as the voter section states under Result and expected words, so a group it
has already joined is still voted with it.

Status (``status.mon``)
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``fault``
     - The latched fault word
   * - ``healthy``
     - Equal to ``healthy_o``
   * - ``safe_state``
     - Equal to ``safe_state_o``
   * - ``level[c]``
     - The five counts of channel c (``adc``, ``lock``, ``crc``, ``missing``, ``stamp``)
   * - ``ev_fault``
     - One-cycle pulse when a rule sets a bit that was clear or was being cleared, for the
       interrupt cause FAULT

Reset
~~~~~

Reset clears the fault word, every count, the self-test runs, the passage flags and stamps, and
both timers. The leak counter and the bit tick restart with cycle 0.
