Repeat combiner
===============

Each channel has one combiner (``qf_combiner``). It weights every soft bit of a repeat by the
channel's running amplitude, adds it to the accumulator of its position, and hands the framer the
differential decode of the accumulated decisions 5 cycles after the bit. It also detects
polarity steps inside a repeat, keeps the restart causes and reports the state of the
accumulation. The rules that you can see at the ports are stated in the interface specification,
section Repeat combining.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``qf_combiner``
     - Bit pipeline, amplitude sum, sync-word polarity, accumulator memory and its schedule, step
       decision, correction and step records, restart causes, status
   * - ``qf_comb_window``
     - Step window (flags and values of the last 16 bits), disagreement count, step
       declaration, change-point search, eviction and flush writes
   * - ``qf_ram_1p``
     - Single-port RAM wrapper. The accumulator (992 x 24 bits) maps to four 256 x 32 one-port
       macros, with the top eight bits of each word unused. Arrays of 4,096 bits or fewer stay
       in flops, and a width above 32 is refused at elaboration.

Bit pipeline
------------

A bit passes five register stages to ``comb_o``. Only one bit is in the pipeline at a time, so
its position, its take flag (the bit belongs to a repeat) and the repeat state are held in single
registers rather than carried along the stages.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - 0
     - ``bit_i.valid``. The level and the weight (``floor(A / 16)``, or zero while ``open_i`` is
       low) are registered. The sign enters the 32-bit sync register, the Lock and
       Passage causes are seen, and the position is counted.
   * - 1
     - The level is turned to the repeat's polarity (u, 17 bits) and its magnitude is formed.
   * - 2
     - 17 x 16 signed multiply, registered as the term ``floor(u · w / 2^10)``. The amplitude sum
       is updated. The stored value is turned to its effective value (negated at or after a
       stored correction, zero in a written repeat) and the disagreement flag is formed.
   * - 3
     - 25-bit sum of the effective value and the term. The flag enters the step window, the
       disagreements are counted and a step is declared. The entry that leaves the window is
       written to memory.
   * - 4
     - Decision (sign of the sum) and combined bit ``d(p) XOR d(p-1)``. The value to store is
       formed (the sum, negated behind a correction). The next position is read. After a
       declaration, the running scores of the window are registered.
   * - 5
     - ``comb_o.valid`` with the combined bit. The value enters the window. The earliest best
       split is registered. After the last position the flush starts.
   * - 6
     - A declared step is decided. The polarity is inverted, a correction is stored, or cause
       Step is seen. The step record and the counts are updated.

The decision of cycle 6 is visible from cycle 7, so the unit needs bits at least 7 cycles apart.
The specification guarantees 10. The assertion ``a_bit_spacing`` checks that a bit never enters
while the previous one or its step decision is in flight.

Accumulator memory
------------------

The memory is read and written at most once per bit. An added repeat reads the stored value of
each position ahead of its bit, and the value is kept with the bit through the window. The
window entry therefore already holds the new stored value when it leaves, and the write needs no
second read. A written repeat stores its terms without reading.

.. list-table::
   :header-rows: 1

   * - Access
     - Cycle
   * - Write of position p - 16 (entry leaving the window)
     - Cycle 3 of bit p
   * - Read of position p + 1, added repeats only
     - Cycle 4 of bit p, data taken in cycle 5
   * - Read of position 0 after an added start
     - The cycle after the start, data taken in the next cycle
   * - Flush of positions 976 to 991 (entries still in the window)
     - One per cycle, from cycle 6 of position 991 for 16 cycles

The bit accesses are one cycle apart, and the flush runs only after the last position. An added
start comes at least 32 bits after the end of the last repeat, so the flush is over by then. A
start that restarts cancels the flush, because the next repeat is written. The assertion
``a_one_access`` checks that a read and a write never meet, and ``a_added_stored`` that an added
start finds the window empty.

The macro leaves its read port unknown after a write cycle, so the read data are taken into a
register in the cycle after the read, before any later write.

Step window and change-point search
-----------------------------------

The window is a shift register of 16 entries, oldest at index 0, each with a disagreement flag,
a valid bit and the value to store. An insertion shifts it by one, and the entry at index 0
leaves it and is written. A declaration clears every valid bit, and the value of the declaring
bit, which arrives two cycles after its flag, lands in an invalid entry. The flush shifts the
window once per cycle and writes the valid entries in position order.

At a declaration the flags and valid bits are copied, the newest at index 15. An agreeing entry
scores +1 and a disagreeing one -1. The score of the split before entry m is then the
disagreement count plus the running sum of the first m entries, so the best split is the one with
the highest running sum. The running sums are formed in four levels of additions in the cycle
after the declaration. In the next cycle a tree of 32 leaves (splits 0 to 16, the rest below any
score) keeps the left leaf on a tie and so returns the earliest best split. In a window shorter
than 16 the invalid entries score zero. The result is therefore raised to the first valid entry,
and the change point is ``j = p - 15 + split``.

The previous repeat's last step and the current one are kept as valid bit and position, and
the stored correction as ``flip`` and its position. The decision compares j with the previous
repeat's last step in cycle 6.

Accumulator width
-----------------

The symbol timing saturates its levels at ±32,767. The amplitude sum then stays at or below
16 · 32,767 + 15, so the weight is at most 32,767 and a term lies between -1,048,513 and
1,048,512. Eight terms reach at most 8,388,104 in magnitude, which is below 2^23 - 1. Every
stored value and its negation therefore fit in 24 bits. The assertion ``a_sum_range`` checks
that each sum lies strictly above -2^23, so a correction can negate any stored value.

The term is kept in 22 bits, one above ``CombTermWidth``. A level of -32,768, which the symbol
timing never sends, inverted at full weight gives a term of +2^20. The wider term keeps it
exact, and eight such terms at one position would fail ``a_sum_range``. The amplitude sum is 20
bits wide and holds its largest value (16 · 32,768 + 15) in either case.

Restarts and the void flag
--------------------------

Causes are taken in the cycle in which they arise at the ports: the pulse itself, the
``bit_i.valid`` of a bit with lock or passage lost or a weight of zero, and the cycle of the
step decision (6 cycles after its bit) for cause Step. The first cause since the last start is
kept with its index, lowest index first within a cycle. A start takes a restart when a cause is
kept, when a cause arises in its own cycle, or when n has reached the effective depth. It also
takes a restart when n is zero, so the first repeat after reset is written. The restart is counted
under the kept cause, under the lowest cause of its own cycle, or under Depth.

``comb_o.voided`` rises in the cycle after a cause that arises while a repeat is in progress, and
clears at the next start. A repeat is in progress from the cycle after its start up to and
including the cycle of its finish or drop.

.. list-table::
   :header-rows: 1

   * - Output
     - Final for a repeat from
   * - ``comb_o.depth``
     - The cycle after its start
   * - ``comb_o.voided``
     - The cycle after a cause, and 7 cycles after the last bit's ``bit_i.valid`` for a step
       declared at the last position
   * - ``comb_o.bit_value``
     - Cycle 5 of its bit, together with ``comb_o.valid``

Choices within the specification
--------------------------------

The following points are not fixed by the specification, and the unit behaves as stated here.

* A cause in the cycle of a start belongs to that start. It makes the start restart and is
  counted there, and it does not void the repeat that starts.
* A cause in the cycle of a finish (Content, for instance) sets ``comb_o.voided`` from the
  next cycle, because the repeat is still in progress in that cycle.
* A drop in the same cycle as a ``bit_i.valid`` ends the repeat first, so that bit is not taken.
* The weight uses the last envelope sample before the cycle of the bit. A sample in the same
  cycle counts for the next bit. Before the first sample after reset the weight is not forced to
  zero.
* After cause Step the repeat runs on with its polarity and without a second correction. Its
  terms are still stored, but the next start restarts the accumulation.
* ``comb_o.bit_value`` reads 0 for a bit outside a repeat.
* A start may come in any cycle after the ``bit_i.valid`` of the sync position and before the
  next bit, the cycle of that bit's ``comb_o.valid`` excepted. That bit is outside the repeat
  and still in the pipeline, which does not disturb the start.
* ``cfg_i`` is used as it arrives. A load changes it in the cycle of ``apply_i``, so a lowered
  depth is never seen without the Config cause that restarts the accumulation (assertion
  ``a_depth_lowered``).

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_latency``, ``a_latency_source``
     - ``comb_o.valid`` comes exactly 5 cycles after each ``bit_i.valid`` and at no other time
   * - ``a_bit_spacing``
     - A bit enters only when the previous bit and its step decision have left the pipeline
   * - ``a_control_apart``
     - A start or finish never meets ``bit_i.valid`` or ``comb_o.valid``
   * - ``a_start_closed``, ``a_finish_whole``
     - A start comes after the last repeat closed and its bits left the pipeline. A finish
       closes a repeat whose 992 bits were taken
   * - ``a_added_stored``, ``a_one_access``
     - An added start finds the window stored, and the memory sees one access per cycle
   * - ``a_sum_range``, ``a_amplitude_range``
     - The accumulation and the amplitude sum stay within their widths
   * - ``a_depth_bound``, ``a_depth_lowered``
     - After a start n lies between 1 and the effective depth it saw. n exceeds the effective
       depth only while a restart is pending
   * - ``a_step_added``, ``a_flip_depth``, ``a_previous_depth``, ``a_written_clean``
     - Steps, records and corrections come only from added repeats, at the depths that can hold
       them
   * - ``a_flip_position``
     - A corrected position is kept only while a correction is stored
   * - ``a_insert_quiet``, ``a_value_apart``, ``a_count_bound``, ``a_valid_length``,
       ``a_split_range``
     - Window: no insertion during a flush or search, counts within the window, valid entries
       contiguous, change point within the window

Synthesis
---------

The unit synthesized at the slow corner (ASAP7 RVT, SS) with the one-port macro's library has
4,987 cells and 1,064 registers in 2,095 µm², of which the four macros take 1,376 µm². The worst
setup slack is 277 ps with ideal clocks and 405 ps by the layout estimate. The worst path runs
from ``bit_i.valid`` through the restart decision to the restart counters. The multiplier stage
keeps 365 ps and the split tree 863 ps.

Model figures
-------------

The double-precision model of combining (``dv/model/combine_model.cpp``) follows the rules of the
interface specification, section Repeat combining, with the framer's detection, phase rules and
delivery, in floating point and without the 21-bit term or the 24-bit accumulator. It bounds what
the RTL should reach and does not predict its rounding. ``make combine-model`` feeds it from the
front-end, carrier-loop and symbol-timing models on the testbench's stimulus, and
``make combine-model-check`` checks its rules on constructed soft bits (105 checks). At its
default size the study takes about four minutes on two threads.

Each passage has three channels at one Eb/N0 with carrier amplitudes of 1.0, 0.9 and 0.8 times
209 codes, ±5 kHz, 10 Hz of phase noise, the default low-pass path, gain 1.0 and the reset
passage thresholds. Every passage is decoded twice from the same soft bits, once with the weight
rule of the specification (zero while the channel's passage is closed) and once with a rule that
zeroes the weight after a single envelope sample below the exit threshold, which was the first
plan and is not used.

.. list-table:: Two-repeat copies at 6.2 dB per repeat (``make combine-model``)
   :header-rows: 1

   * - Offset
     - Single copy Pb
     - Two-repeat Pb
     - Copies (bits)
     - Single copies valid
     - Two-repeat copies valid
   * - +5 kHz
     - 5.26·10⁻³
     - 9.0·10⁻⁵ ± 2.4·10⁻⁵
     - 358 (355,136)
     - 5.6%
     - 95.5%
   * - -5 kHz
     - 4.96·10⁻³
     - 6.8·10⁻⁵ ± 2.1·10⁻⁵
     - 357 (354,144)
     - 6.7%
     - 96.9%

Over both offsets the two-repeat rate of 7.9·10⁻⁵ is the theory of differentially encoded coherent
BPSK at 8.92 dB, 0.29 dB short of ideal combining and inside the target of 2.8·10⁻⁴ (the theory at
8.2 dB). The rate reaches 2.8·10⁻⁴ at 5.52 dB per repeat (5.40 to 5.66 dB within one standard
error), 0.38 dB inside the limit of 5.9 dB that the model must show. The single copies here are
valid less often than the theoretical figure of the specification's introduction, because their
rate of 5.1·10⁻³ is the theory at 5.93 dB, a loss of 0.27 dB that the loss target allows.

.. list-table:: Reception at 6.2 dB, depth 4, six telegrams after onset, 100 passages (``make combine-model``)
   :header-rows: 1

   * - Decoding
     - Passages accepted
   * - Weight rule as specified
     - 100
   * - Weight zeroed after single samples below the exit threshold (not used)
     - 12
   * - Single copies alone (depth 1)
     - 8

No passage accepted a wrong telegram. At 6.2 dB and gain 1.0 the three channels' envelopes sit
3.6, 2.9 and 2.3 times above the exit threshold, and 0.12%, 0.48% and 1.97% of their samples fall
below it, so a rule on single samples voids nearly every repeat (cause Passage). The channel's
own close, which needs the exit hold, is the rule that the specification states.

The content distance of an unchanged telegram has a mean of about 5 bits at 6.2 dB with a
dispersion of about 2 (errors come in pairs). The probability of a distance above 32 is
2.9·10⁻⁸ per repeat at depth 2 and below 2·10⁻⁷ at depths 3 and 4, and no unchanged telegram
exceeded 20. A changed telegram of random content gave 307 or more. False trips pass 10⁻⁶ per
repeat only below 5.7 dB per repeat, so the reset value 32 suits the targets. A larger distance
reaches weaker repeats (64 moves that point to 4.2 dB) but lets a partial content change of up to
about 48 bits pass when the single copy fails.

No polarity step was declared over 709,280 added bits at 6.2 dB against an accumulation of one
repeat, for any ``step_thresh`` from 9 to 16, and the binomial rate at 12 is below 10⁻²⁴ per bit.
A 180° carrier step in an added repeat was declared in 45 of 45 trials, a median of 11 and at most
12 bits after the step, with the change point on the step's bit or the next. A step in the first
repeat after a restart left the second and third repeats without a valid combined copy, and from
the fourth repeat the copies were valid in 43 of 45 trials at 6.2 dB (45 from the fifth) and 45 of
45 at 12 dB. At 12 dB the second repeat's valid single copy restarts the accumulation through the
content rule instead of a correction. At 6.2 dB the carrier loop slips a few times shortly after
lock, and every step declared in the reception runs lay at such a slip.
