Channel front end
=================

The channel front end (``qf_chan_frontend``, one per channel) turns the 12-bit real ADC samples
at 32 MS/s into 16-bit complex baseband at 8 MS/s. It removes the DC offset, mixes the 4 MHz
carrier down by fs/8, filters and decimates by four, and scales by the channel gain. Beside the
data path it checks the strobe spacing and watches the ADC words for stuck bits, a frozen word
and clipping. Every output leaves a fixed number of cycles after the strobe of its newest
sample, so later stages can subtract the latency from their time stamps.

Data path
---------

The path is a chain of small modules, each with its own pipeline registers.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
     - Result
   * - ``qf_fe_capture``
     - Registers an accepted sample and counts accepted samples modulo 8
     - 12-bit sample, mixer phase
   * - ``qf_fe_adc_monitor``
     - Window statistics over 4,096 samples
     - stuck mask, frozen, clip count and fault
   * - ``qf_fe_dc_remove``
     - Leaky integrator with 18 fraction bits
     - 16-bit corrected sample, 3 fraction bits
   * - ``qf_fe_mixer``
     - Multiplies by exp(-jπk/4), with √2/2 as shifts and adds
     - 16-bit I and Q
   * - ``qf_fe_fir``
     - 76-entry delay line, two shared multipliers, rounding, gain and saturation
     - ``iq_o`` and the saturation count
   * - ``qf_fe_fir_coef``
     - Constant table of the 38 distinct taps (generated)
     - 16-bit coefficient, 17 fraction bits

The DC stage keeps its estimate in units of 2^-18 ADC LSB. The shifted error is registered before
it is added, so the estimate is written three cycles after the strobe, long before the next sample
reads it. The estimate is a convex combination of past samples, so the corrected value stays
within ±4,095 LSB and fits 16 bits with three fraction bits. The mixer uses √2/2 ≈ 11585/2^14
(error 1.5·10^-5) built from six shifted terms added over three register stages, and rounds the
product. The scaled rails are accurate to better than 2^-14 of full scale.

Multiplier schedule
-------------------

Each rail has one multiplier, and each multiplier gets ten cycles per input sample, which is
40 slots per output. The 76 symmetric taps need 38 pre-added products, and the gain takes one
more slot on the same multiplier, so one slot stays idle. An accepted sample starts a burst of
ten slots. The slots of one output period are numbered from the burst of the sample with phase 3
(k mod 4 = 3).

.. list-table::
   :header-rows: 1

   * - Slot
     - Work
   * - 0
     - Pair m = 0 of the current output (x'\ :sub:`4n+3` + x'\ :sub:`4n-72`), which completes it
   * - 1 to 3, 5 to 38
     - Pairs m = 37 down to 1 of the next output, oldest first
   * - 4
     - Gain multiply of the output completed in slot 0
   * - 39
     - Idle

A pair is only scheduled after both of its samples are in the delay line, so nothing waits for
the end of an output period. Because the line shifts on every accepted sample, each slot reads
two fixed positions that depend only on the slot, and a small decoder registers them one cycle
ahead of the read. The accumulator is loaded, not added, by the first product of each output,
in the same cycle that the finished sum is rounded into the gain operand.

The read, pre-add, multiply and accumulate each take one register stage. The finished sum is
rounded to 18 bits (one fraction bit), multiplied by the gain, rounded by 2^-9 and saturated.
The output of sample 4n+3 therefore leaves 15 cycles after its strobe. A strobe gap longer than
ten cycles only delays the next burst, because no slot depends on a later sample than the one
that started it.

Filter choice
-------------

The filter is designed by weighted least squares with the passband edge at 1.0 MHz and the
stopband edge at 3.0 MHz. The edges were chosen with the double-precision channel model in
``rtl/frontend/gen/fir_coef.py --study``. It sends 4,000 DBPSK bits through each candidate
filter and reports the integrate-and-dump loss from ISI at Eb/N0 = 5 dB, the rms error of a
carrier phase estimate from z² averaged over 16 bits at 10 dB, and the number of sign changes of
the coherent I rail inside bits without a reversal at 10 dB.

.. list-table::
   :header-rows: 1

   * - Pass edge (MHz)
     - Stop edge (MHz)
     - I&D loss at 5 dB
     - Phase rms at 10 dB
     - False crossings per bit at 10 dB
   * - 1.00
     - 2.50
     - 0.126 dB
     - 3.64°
     - 0.59
   * - 1.00
     - 3.00
     - 0.108 dB
     - 3.66°
     - 0.85
   * - 1.25
     - 3.50
     - 0.088 dB
     - 3.76°
     - 1.20
   * - 1.50
     - 4.00
     - 0.075 dB
     - 3.84°
     - 1.61
   * - 1.50
     - 5.00
     - 0.061 dB
     - 3.85°
     - 2.07
   * - 2.00
     - 6.00
     - 0.049 dB
     - 3.99°
     - 2.80

Narrowing the filter costs little ISI loss (about 0.1 dB against a 1.0 dB budget) and brings the
squared-carrier noise down slightly, but it cuts the false zero crossings that the transition
counter of the symbol timing has to reject. The narrowest candidate (2.5 MHz stop edge) leaves
only 2 dB of margin on the 60 dB rejection limit before quantization. The 1.0/3.0 MHz filter
keeps most of the crossing benefit and about 79 dB of designed rejection.

The script quantizes the taps to 16 bits with a DC gain of exactly 2^17, checks rejection and
ripple on the quantized taps, and writes both ``rtl/frontend/qf_fe_fir_coef.sv`` and the
model's ``dv/model/frontend_fir_coef.h``. If you change ``FirTaps`` or the band edges, you must
run the script again and commit both files. The schedule supports an even tap count from 60
to 78, and elaboration stops on any other value or on a table built for another length.

ADC monitor
-----------

The monitor collects the minimum, maximum, the bits seen at one and at zero, and the number of
full-scale codes over each window of 4,096 accepted samples. A bit counts as changed when it
took both values in the window. Two cycles after the last sample of a window, the result is
judged and published.

A magnitude bit b (0 to 10) is flagged when it never changed although the span (maximum minus
minimum) was at least 2^(b+1). A stuck sign bit keeps every code on one side of zero, so the
span rule alone can never flag it. The sign bit is flagged instead when it never changed over a
span of at least 1,024 codes. A stuck sign folds any signal that crosses zero into a span near
2,047, while a healthy signal that spans 1,024 codes without crossing zero needs an offset of a
quarter of full scale. A frozen word has no span at all, so it is detected separately as a
window in which no bit changed.

Verification
------------

Three unit tests share one harness (``dv/unit/frontend/tb_frontend.cpp``) and the bit-true model
``dv/model/frontend_model.h``, which is written from the output definition, not from the RTL.
Every test checks every cycle: each output's value and exact cycle, that the outputs hold
between pulses, every status field and every ``ev_fault`` pulse. The harness decides on its own
which strobes are accepted.

.. list-table::
   :header-rows: 1

   * - Target
     - Content
     - Result (both simulators)
   * - ``make unit-frontend``
     - Random words, random gains (saturating ones included), all DC shifts, random strobe
       gaps, early strobes and a reset in mid-traffic in each of six segments, then nine
       tones from 2 LSB to full scale
     - 3,194,799 passed, 0 failed
   * - ``make unit-frontend_fault``
     - Early strobes at gaps 1 to 9, each of the 12 bits stuck at 0 and at 1, clipping at,
       below and above three limits, three frozen words, a small signal that must not flag
     - 7,934,846 passed, 0 failed
   * - ``make unit-frontend_fir``
     - Rejection and flatness measured on the RTL outputs with tones
     - 9,808,852 passed, 0 failed

A full-scale 4 MHz tone at gain 1.0 gives a mean \|I/Q\| of 8,251 (``make unit-frontend``). This
is 2^13 raised by 0.8 %, which is the gain of the DC high-pass at 4 MHz with a DC shift of 6.

The filter measurement drives tones of 2,000 LSB at gain 4.0 and correlates the output with the
expected baseband frequency over 3,200 outputs. The image of a tone at 4 MHz + δ lands at -δ
after decimation, and the two components of a tone at 12 MHz + ε land at +ε and -ε, so the
±1.5 MHz bands around -8, +8 and 16 MHz are all measured separately from the wanted signal.

.. list-table::
   :header-rows: 1

   * - Figure (``make unit-frontend_fir``)
     - Measured
     - Limit
   * - Passband ripple, 0 to 1 MHz
     - 0.0015 dB
     - 0.1 dB
   * - Worst rejection, ±1.5 MHz around 8 and 16 MHz
     - 75.9 dB
     - 60 dB

The measured rejection is a few dB below the designed 78.8 dB because the quantization spurs of
the ADC tone and the output rounding fall into the correlation.

The RTL passes ``verilator --lint-only -Wall`` and slang. Two waivers sit in
``qf_chan_frontend`` with their reasons (the unused delay fields of ``chan_cfg_i``, and the reset
read by ``disable iff``), and Verilator still reports ``UNUSEDPARAM`` on package constants that
this unit does not use. The structural lint of the synthesis tool finds no latch, loop or
undriven net.

On the current RTL ``make synth-unit UNIT=frontend`` gives 14,051 cells, 3,349 of them
registers, at the slow corner. ``make pnr-unit UNIT=frontend`` routes the unit with positive
setup and hold slack at both corners and proves the routed netlist equal to the RTL. Both runs
are listed in Synthesis and layout. The unit's lines and branches are counted by
``make coverage`` with the rest of the design, and no formal proof covers it.
