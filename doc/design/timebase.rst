Time base and event capture
===========================

The time base (``qf_timebase``) keeps the receiver's clock of record. It counts 64-bit ticks of
3.125 ns with a 32-bit fraction, and adds a fractional increment near 1.0 on every cycle. A PI
loop trims that increment so that the count follows an external 1PPS, and the 1PPS phase is
slewed in, never stepped. The unit also counts odometer pulses and stamps each one. Both pins
are asynchronous and enter through two-flop synchronizers.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``qf_time_counter``
     - 96-bit accumulator in three 32-bit sections with registered carries
   * - ``qf_pps_discipline``
     - Pulse classification, phase error, PI loop, holdover and the 1PPS status
   * - ``qf_event_comp`` (two instances)
     - Subtracts ``LatPps`` and ``LatOdometer`` from the captured stamps
   * - ``qf_sync_2ff`` (two instances)
     - Synchronizes ``pps_i`` and ``odo_pulse_i``

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``cfg_i``
     - in
     - ``qf_tb_cfg_t``
     - 1PPS enable, nominal second and loop gains
   * - ``pps_i``
     - in
     - logic, asynchronous
     - 1PPS pin, rising edge active
   * - ``odo_pulse_i``
     - in
     - logic, asynchronous
     - Odometer pin, rising edge active
   * - ``time_o``
     - out
     - ``qf_time_t``
     - Current time in ticks, distributed to every unit as ``time_i``
   * - ``odo_o``
     - out
     - ``qf_odo_t``
     - Count of odometer edges and the compensated stamp of the last one
   * - ``status_o``
     - out
     - ``qf_tb_status_t``
     - Increment, holdover, 1PPS valid, counters and the fault event

Counter
-------

The accumulator is 96 bits wide, a 64-bit tick count above a 32-bit fraction. The increment is
1 + d/2^32 ticks per cycle, where d is the signed offset reported in ``status_o.increment``.
Because d is clamped to ±4,294,967 (±1000 ppm), the 33-bit step is formed without an adder. Its
low 32 bits are d itself, and bit 32 is the inverted sign of d.

A 96-bit add does not fit one cycle, so each 32-bit section adds the carry of the section below
one cycle late. The fraction adds the step, the low tick section adds the fraction's carry and
bit 32 of the step, and the high section adds the low section's carry. The low tick section is
then delayed by one more register, so both halves of ``time_o`` belong to the same cycle. The
exported time therefore lags the fraction by two cycles. This lag is inside the unit and has no
effect on stamps, because every unit stamps with ``time_o`` itself.

``time_o`` advances by 0, 1 or 2 ticks per cycle and never holds one value for three cycles
running. The full 96-bit value is strictly increasing. After reset ``time_o`` is 0 for the first
three cycles and then counts from 1.

1PPS discipline
---------------

A rising edge on the synchronized pin is registered and the current ``time_o`` is taken as its
raw stamp. The compensation stage subtracts ``LatPps`` (3 cycles) with an analog delay of zero,
so the stamp refers to the cycle in which the pin was first sampled high. The stamp then runs
through a pipeline of 14 register stages. Each stage does one 32-bit operation, because a pulse
comes only once a second.

With N the nominal second (``cfg.nominal_second``) and W = floor(N/1024), every pulse is
classified against the stamp of the last accepted pulse.

.. list-table::
   :header-rows: 1

   * - Interval I since the last accepted pulse
     - Class
     - Effect
   * - first pulse after reset or enable
     - seed
     - Sets the phase reference, phase error 0
   * - \|I - N\| ≤ W
     - good
     - Phase error updated, loop runs, holdover cleared
   * - \|I - 2N\| ≤ W
     - missing
     - As good, with ``missing_count`` + 1
   * - anything else
     - outlier
     - ``outlier_count`` + 1, ``ev_pps_fault``, not used by the loop
   * - third outlier in a chain
     - re-seed
     - Phase reference moved to this pulse, ``reseed_count`` + 1

Outliers form a chain when each lies within N ± W of the previous outlier. A good or missing
pulse breaks the chain. The third outlier of a chain is still counted as an outlier, and it
re-seeds the phase. It also clears holdover and ``pps_valid``, and keeps the loop's integrator,
so the frequency learned so far is kept. A pulse that arrives while the previous one is still in
the pipeline (within 14 cycles of it) is counted as an outlier and dropped.

The phase error e is the sum of (I - N) over good pulses and (I - 2N) over missing ones since the
last seed. It is saturated at ±(2^31 - 1) ticks. The loop normalizes it with s = 32 - L, where L
is the bit length of N (s is limited to 20), so that one tick of error has nearly the same weight
for any nominal second.

.. list-table::
   :header-rows: 1

   * - Step
     - Operation
   * - Scale
     - e_s = e · 2^s
   * - Integrate
     - integral = clamp(integral - (e_s >>> ``ki_shift``))
   * - Combine
     - d = clamp(integral - (e_s >>> ``kp_shift``))

Both clamps are ±4,294,967. Because the integral never leaves its clamp, both subtractions are
done in 33 bits. When a term does not fit 32 signed bits, the difference is replaced by ±2^31,
which the clamp limits to the same value as the exact difference. The loop runs once for each
good, missing, seed and re-seed pulse, with e = 0 for a seed. A clock that runs ahead of the 1PPS
gives a positive e and a smaller increment. Per second, the proportional gain is 2^-kp_shift ·
N/2^L and the integral gain is 2^-ki_shift · N/2^L, where N/2^L lies between 0.5 and 1. The reset
gains (4 and 10) give a damping of about 0.8 and a time constant of about 50 s. Gains 2 and 6
settle about four times faster.

Holdover is entered when 1.5 nominal seconds (N + floor(N/2) cycles) pass without an accepted
pulse. It rises 14 + N + floor(N/2) cycles after the pin edge of the last accepted pulse. The increment then holds its last value, ``pps_valid`` falls and ``ev_pps_fault`` pulses
once. A good, missing or re-seeding pulse ends holdover.

``pps_valid`` rises at the fourth accepted pulse in a row whose phase error is within
V = max(floor(N/65536), 4) ticks. It falls when an accepted pulse is more than 4V off, at
holdover, at a re-seed and when the pin is disabled. With ``pps_enable`` low the pin is ignored,
the seed is forgotten, and the increment and counters hold.

A clear of ``pps_enable`` empties the pipeline only up to stage 10, which holds a pulse in cycle
j + 16 of its edge. A pulse that has passed stage 10 with the enable set runs on through the
integral (stage 11) and the increment (stages 12 and 13), so it updates both or neither, and d
changes in cycle j + 20. Two assertions check that a pulse in stage 11 came from stage 10 with the
enable set and reaches stage 13.

N must be at least 16,384 ticks so that the window is wider than the cycle quantization of the
edges. The reset value 320,000,000 gives W = 312,500 ticks (977 µs).

Odometer
--------

Odometer edges take the same path as the 1PPS, with ``LatOdometer`` (3 cycles). Each edge also
takes a running count at capture, and the count travels through the compensation stage with its
stamp, so ``odo_o.count`` and ``odo_o.stamp`` always describe the same edge. They change together
six cycles after the cycle in which the pin is first sampled high. The pin must be high for at
least two cycles and low for at least two cycles between edges.

Verification
------------

The testbench (``dv/unit/timebase``) runs a nominal second of 20,000 ticks. Every cycle it checks
the time step and that time never stands for three cycles. A second counter started just below a
section carry is compared bit for bit with a 96-bit model under a random increment on every
cycle. Random odometer pulses run throughout, and each update is checked against the expected
count and the stamp taken from ``time_o`` three cycles after the edge.

.. list-table::
   :header-rows: 1

   * - Case
     - Checked
   * - 1PPS 500 ppm slow, gains 2 and 6, 120 s
     - Increment within 25 ppm of the exact value, ten seconds of N ± 3 ticks, valid, no faults
   * - One pulse missing
     - ``missing_count``, holdover exactly 14 + 1.5 N cycles after the last edge and cleared by
       the next pulse, one fault event
   * - Early pulse at 0.3 s
     - One outlier, no missing pulse, still valid
   * - Late pulse (200 cycles)
     - One outlier and one missing pulse
   * - Jump forward by one second
     - Missing pulse, no re-seed, lock kept
   * - Phase moved by 0.4 s
     - Three outliers, one re-seed, valid lost and regained, lock kept
   * - Five seconds without pulses
     - Holdover with frozen increment, re-seed on return, holdover ends at the re-seed
   * - Second edge 3 cycles behind a good one
     - Counted as an outlier
   * - Pin disabled
     - Pulses ignored, increment held
   * - Reset in mid-traffic, then 1PPS 500 ppm fast
     - State cleared, lock
   * - Reset gains, 300 ppm, 400 s
     - Lock within 25 ppm, no outliers

.. list-table::
   :header-rows: 1

   * - Target
     - Result (default simulator, current RTL)
   * - ``make unit-timebase``
     - 47,500,052 passed, 0 failed

``make test`` also runs the test on Verilator. In both lock cases the increment settles within
0.1 ppm of the exact value. Seeds 2 to 6 also
pass. The RTL is clean in Verilator ``-Wall`` (with the team waiver for the reset read by
``disable iff``) and in slang. The structural lint of synthesis finds no latch, loop or undriven
net. ``make synth-unit UNIT=timebase`` gives 7,192 cells, 1,768 of them registers, at the slow corner
on the current RTL, and the slack of that run was not recorded. ``make pnr-unit UNIT=timebase``
routes the unit with positive setup and hold slack at both corners and proves the routed netlist
equal to the RTL. Both runs are listed in Synthesis and layout. The unit's lines and branches are
counted by ``make coverage`` with the rest of the design, where ``qf_pps_discipline.sv`` is the
least covered file (79.2 % of lines and 88.8 % of branches, see the test plan). No formal proof
covers the unit.
