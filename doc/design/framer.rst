Differential detector and framer
================================

Each channel has one framer (``qf_framer``). It turns the soft bits of the
symbol timing into differential hard bits, finds the sync word and captures
each telegram twice: as the repeat's own decoded bits (the single copy) and as
the combined bits of the channel's combiner (the combined copy). Each copy has
its own CRC-32 check and its own bank, and the framer delivers one of them to
the voter. The rules that you can see at the ports are stated in the interface
specification, sections Framer and Repeat combining.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``qf_framer_detect``
     - Differential product, hard decision, ring of the last 32 stamps, lock
       flags and magnitudes, sliding magnitude sum, sync correlator
   * - ``qf_framer``
     - Frame state machine, distance count, delivery decision, completion,
       pulses to the combiner, hold of the locked mark and status
   * - ``qf_framer_copy``
     - Word shift register, bit-serial CRC and CRC check of one copy, built
       twice (``u_single`` and ``u_combined``)
   * - ``qf_framer_banks``
     - Four banks of 16 words in one ``qf_ram_2p`` (64 x 64, flops), bank
       choice, word writes, reference fetch and repeat compare

Detector pipeline
-----------------

A soft bit passes five register stages in ``qf_framer_detect`` and one in
``qf_framer`` before the frame decision is taken.

.. list-table::
   :header-rows: 1

   * - Cycle after ``bit_i.valid``
     - Work
   * - 1
     - Magnitude and sign of the level are registered
   * - 2
     - 16 x 16 unsigned product with the previous magnitude
   * - 3
     - Hard bit from the XOR of the signs and a non-zero product, magnitude
       scaled by 2^-15
   * - 4
     - Ring write at the bit index, ring read of the next entry (the oldest),
       window shift, sum delta
   * - 5
     - Sliding sum updated, mismatch popcount in four groups of eight
   * - 6
     - Error count complete, frame decision

The product is formed from the two magnitudes so that the multiplier is
unsigned and the sign logic stays out of the multiply stage. The ring is a
32 x 81 ``qf_ram_2p`` (flops). Its read address runs one entry ahead of the
write address, so each read returns the stamp and the ``bit_i.locked`` flag of
bit k-31 (the first bit of a sync word ending at bit k) and the magnitude that
leaves the window at the next bit. The flag is latched with the sync stamp at
the start of a capture and leaves as ``done_o.stamp_locked``. The correlator is enabled only once 32 differential bits have been
seen since reset, because the window holds reset zeros before that.

Frame control
-------------

The frame position counter runs modulo 1,024 from the last sync position, so
the expected next sync and the ignored phase after a failed unconfirmed
capture are both the position where the counter wraps. The three states of
``status_o.state`` are used as follows.

* ``FrameHunt`` accepts any window within two errors, except the one at the
  ignored position.
* ``FrameUnconfirmed`` covers the captures after a hunt detection until a
  repeat is valid. A failed repeat holds the phase (only the expected
  position is examined) until D repeats have failed there, D being the
  effective depth of ``comb_cfg_i.depth``. The D-th failure returns to hunt,
  and the phase is ignored for one period only when the correlator saw a
  rival sync during that capture. A sync-like pattern in the data always has
  one, because the true sync lies inside its capture. A weak channel at the
  true phase has none, so at 6.2 dB every copy is captured rather than every
  other one. With D = 1 the first failure is the D-th, as in version 1.0.
* ``FrameConfirmed`` looks only at the expected position. A missing sync there
  starts a coasted capture while fewer than two syncs in a row have been
  missed.

A repeat is valid when its delivered copy is CRC-valid. The failure count,
the held phase and the ignored position follow valid and failed repeats, so a
combined copy confirms and keeps a phase like a single one.

Capture time-out
----------------

When the field ends in the middle of a telegram, a capture would otherwise run
on through noise and end in a CRC failure, which the safety monitor would
count against the channel. The framer ends it early on either of two
conditions and reports it as a time-out instead.

The symbol timing keeps delivering bits when the field is gone, so the main
condition is a fade. When a capture starts at a found sync, the framer keeps
1/16 of the sync window's magnitude sum as a floor. While it captures or waits
at a confirmed phase, the sliding 32-bit magnitude sum that
``qf_framer_detect`` already keeps for the quality is compared with that floor
at every bit. The magnitude is the product of two soft levels, so 1/16 is a
12 dB drop of the signal. With soft levels of amplitude A and noise sigma,
noise alone gives a mean magnitude of (2/pi) sigma^2 against A^2, which is
0.32 / (Eb/N0), about 1/50 of the sync's sum at 12 dB and 1/13 at 6.2 dB.
The fade therefore catches a field exit from a sync at about 8 dB or better,
and a weaker exit still ends in a CRC failure. A 6 dB fade never ends a capture. A coasted capture keeps the floor
of the last found sync, so a dead channel cannot coast on its own noise.

The second condition is a gap in the bit stream. A 12-bit counter measures
the cycles since the last ``bit_i.valid`` and times out when it reaches
``FramerIdleCycles`` (2,560 cycles, four bit periods) with no bit. Four bit
periods leave a wide margin over the longest normal gap. The symbol timing
spaces bits 600 to 680 cycles apart, and a handover that moves its bit phase
back across a strobe drops one bit, which makes a gap of about 1,300 cycles. The counter stops one past the
limit, so a silent input gives one time-out.

Either time-out drops the capture with no completion, no CRC event and no CRC
count, counts it in ``timeout_count``, and returns to hunt. The same pulse
restarts ``qf_framer_detect`` (previous level, window fill and magnitude sum),
so the first sync after it is never built from bits on both sides of it.

Hold of the locked mark
-----------------------

``qf_framer_detect`` keeps the 32 lock flags beside the sync window and counts, in three
registered steps, the hard 1s of the window before its first unlocked bit. At the capture start
the framer takes that count and H (4 << ``watch_log2_i``, or 1,023 from 8 on), then counts the
hard 1s of the captured bits until a bit is unlocked (not held) or the H-th hard 1 arrives on a
locked bit (held). The result waits in a flag until the completion, so the hold adds no latency.
The watch of the symbol timing clears the mark of a displaced strobe within 128 reversals on air,
and H is 128 at reset, so a sync stamp that lies a candidate off is never held.

Two copies
----------

The combiner gives the combined bit of every bit on ``comb_i`` five cycles
after its ``bit_i.valid``, one cycle ahead of the detector's bit. The framer
registers it, so both copies shift their bit in the same cycle and share the
word and CRC strobes. The distance counter adds 1 at every captured bit at
which the hard bit and the combined bit differ. It counts at most 992
positions, so its limit of 1,023 is never reached and it needs no saturation.

.. list-table::
   :header-rows: 1

   * - Cycle after ``bit_i.valid``
     - Work at a word end
   * - 6
     - Both shift registers take the bit, distance updated
   * - 7
     - Single word written, both words compared with the reference word,
       CRC checks and distance against ``comb_cfg_i.distance`` after the last
       CRC bit
   * - 8
     - Combined word written, word index advanced, next reference word
       requested, delivery decided after the last CRC bit
   * - 9
     - ``done_o`` and ``comb_ctl_o.finish``

The RAM has one write port, so the combined word follows the single word by
one cycle. Word 15 holds the received CRC in its upper half in both copies.
The repeat compare fetches each reference word once, into a register, while
the next words are assembled, and compares it with both new words. It needs
one free cycle of the read port in every 64 bits. The voter always has the port
first. When the reference word has not arrived by the time its words are
written, repeat match is cleared for that telegram rather than stalling.

Delivery
--------

The delivery is decided in the cycle before the completion, from the two CRC
results, the registered distance flags and the accumulation state on
``comb_i``, which is taken in that cycle. The single copy is delivered when it
is CRC-valid. The combined copy is delivered only when the single copy is not,
its own CRC is valid, ``comb_i.depth`` is 2 or more, ``comb_i.voided`` is 0,
the capture was not coasted and the distance is within the limit. The framer
also requires D >= 2 itself, so that a combiner that reports a depth of 2 with
combining off still gives no combined copy. Otherwise the single copy is
delivered with ``crc_ok`` clear. ``done_o.depth`` is 1 for a single copy and
``comb_i.depth`` for a combined one.

The content rule is evaluated in the same cycle and leaves as
``comb_ctl_o.content``.

Bank choice
-----------

The reference bank holds the last delivered CRC-valid copy. At the capture
start the single copy takes the lowest bank that is neither the reference nor
held, and the combined copy the next one. Because the voter holds at most one
bank, two banks are always free, and a capture never has to give up the
reference as it did with two banks. After reset no reference exists, so the
first capture writes banks 0 and 1. At the completion the delivered copy's
bank becomes the reference when that copy is CRC-valid.

Writes to a held bank are gated off and the telegram is then not reported,
although the voter protocol never lets this happen. The assertion
``a_held_bank_write`` fails on the attempt.

Pulses to the combiner
----------------------

``comb_ctl_o`` is registered. The pulses come in these cycles.

.. list-table::
   :header-rows: 1

   * - Pulse
     - Cycle
     - Qualifiers
   * - ``start``
     - 7 cycles after the ``bit_i.valid`` of the sync position
     - ``coasted``, ``same_phase``
   * - ``drop``
     - The cycle after a gap or restart time-out, 7 cycles after the bit of a
       fade
     - none
   * - ``finish``
     - With ``done_o.valid``, 9 cycles after the last CRC bit
     - ``combined``, ``content``

``same_phase`` is set when the frame position counter wraps at the start,
which means the start lies a whole number of telegrams after the previous one.
A time-out clears the counter, so the first start after it never has
``same_phase``, even when it falls 1,024 bits after the time-out. ``finish``
comes with every completion, also one whose ``done_o.valid`` was suppressed by
a write into a held bank, and ``combined`` only with a delivered combined
copy.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_held_bank_write``
     - No word is written into a bank while ``hold_i`` holds it
   * - ``a_one_bank_held``
     - ``hold_i`` holds at most one bank
   * - ``a_two_free_banks``, ``a_write_banks``
     - A capture finds two distinct free banks, and neither copy writes the
       reference or a held bank
   * - ``a_reference_fetched``, ``a_word_pair``
     - Each reference word arrives before its words are written, and the
       combined word follows the single word by one cycle
   * - ``a_combined_bit_early``, ``a_combined_bit_present``
     - A combined bit comes exactly one cycle ahead of every detector bit
   * - ``a_combined_delivery``, ``a_combined_allowed``, ``a_single_depth``
     - A combined copy is CRC-valid, not coasted, not voided, has depth 2 or
       more and needs D >= 2, and a single copy has depth 1
   * - ``a_finish_done``, ``a_ctl_qualifiers``, ``a_ctl_pulses``,
       ``a_ctl_quiet``
     - Every completion finishes its repeat, qualifiers come only with their
       pulse, start, drop and finish never coincide, and no start or finish
       meets a bit
   * - ``a_distance_bound``, ``a_held_fails``
     - The distance stays at or below 992, and a held phase has failed fewer
       than eight repeats
   * - ``a_done_pulse``
     - ``done_o.valid`` lasts one cycle
   * - ``a_bit_spacing``, ``a_bit_after_close``
     - A new bit arrives only when the previous one has left the pipeline
   * - ``a_timeout_quiet``, ``a_restart_idle``
     - A gap time-out never meets a bit in the pipeline, a word write or a
       completion, and a restart of the detector never meets a bit in it

Verification
------------

``make unit-framer`` and ``make unit-framer_combining`` run the two parts of
``dv/unit/framer`` against the bit-true model ``dv/model/framer_model.h``. The
model is written from the interface rules and predicts every completion (depth,
bank, CRC result, repeat match, sync errors, quality, stamp and its lock flag),
the stored words, every pulse on ``comb_ctl_o`` with its cycle and the status
after every bit. The testbench stands in for the combiner: it drives a scripted
combined bit five cycles after every bit, and the depth and void state of the
accumulation. A voter stand-in holds each completed bank for a random number of
bits, sometimes across the next capture, and reads it back in a burst and at
random.

``unit-framer`` runs the version 1.0 cases with combining off (depth 1), where
the combined bit repeats the bit sent.

.. list-table::
   :header-rows: 1

   * - Case
     - Checked against
   * - Clean passage with four repeats
     - Model and directed expectation (repeat match from the second copy)
   * - Sync with 0 to 4 errors while hunting
     - Detection exactly up to two errors, reported count
   * - Sync-like pattern with 0 to 2 errors in the data, entry mid-telegram
     - One failed capture, then the true phase
   * - Three missing syncs at a confirmed phase
     - Two coasted captures with sync errors 3, hunt on the third
   * - One, then two CRC failures in a row
     - Phase kept after one, hunt after two
   * - Bits stop for more than 2,560 cycles after 1, 40, 500, 991 and 1,000
       bits of a telegram, then a new passage
     - No completion and no CRC failure at the time-out, one time-out when a
       capture was open, hunt, and two good telegrams with a repeat match
       afterwards
   * - A gap of exactly 2,560 cycles inside a capture
     - Capture kept, CRC-valid telegram with repeat match
   * - The field drops after 400 bits of a telegram, with 1,200 bits of zero
       levels, of noise up to 200 and of noise up to 1,000 after it
     - No completion and no CRC failure, one dropped capture, hunt, and the
       next passage decodes
   * - Soft levels halved (6 dB) from bit 500 of a telegram on
     - Capture kept, CRC-valid telegrams
   * - Timing lock rising at sync bit 0, 1, 16 and 31, and the first sync bit
       alone locked or unlocked
     - ``stamp_locked`` equal to the flag of the first sync bit
   * - Lock flags cleared before, on and after the H-th hard 1 for
       ``watch_log2`` 0 to 15, data with too few reversals, coasted captures,
       the limit of 1,023 and a change of ``watch_log2`` between captures
     - ``stamp_held`` against hand-worked cases
   * - 24 random rounds with resets in mid-traffic, long holds, held banks
       skipped by the bank choice, gaps of 2,558 to 6,562 cycles, fades inside
       telegrams and a lock flag that flips on one bit in 40
     - Model, cycle by cycle, completions with both flag values
   * - Three telegrams at 600 to 700 cycles per bit
     - Model

``unit-framer_combining`` runs the combining cases. Their expected values are
worked by hand from the rules, besides the model.

.. list-table::
   :header-rows: 1

   * - Case
     - Checked against
   * - Eleven repeats at a confirmed phase with D = 4 and a limit of 32: single
       copy valid, combined copy at depth 2 and 8 and at the distance limit,
       refused at depth 1, voided, coasted and one bit over the limit, a valid
       single copy at distance 1, and two failures in a row
     - Delivered copy, ``crc_ok``, depth, ``combined`` and ``content``, repeat
       match, state, then ``same_phase`` of the next capture in hunt
   * - Configured depth 1 and 0 with an accumulation of depth 2
     - No combined copy, hunt after two failures
   * - Bank 1 held over two captures
     - Banks 0, 2, 3 (combined) and 0, repeat match of each
   * - Six combined copies at depths 2 to 7
     - Phase stays confirmed, each copy matches the one before
   * - First capture valid only as a combined copy
     - Phase confirmed at depth 2
   * - Sync-like pattern in the data, entry mid-telegram, D = 2, 3 and 8
     - D failed captures with the phase held, then the true phase, and
       ``same_phase`` of every start
   * - Held phase whose next sync is missing
     - Hunt with no ignored position, next copy taken at the old phase
   * - Failed copies at configured depths 15 and 0
     - Hunt after every eighth and every failure
   * - New phase after hunt, time-out with the next sync 1,024 bits after it
     - ``same_phase`` of eight starts
   * - Two telegrams, a gap, a restart and a fade
     - Cycle of each start, finish and drop against its bit
   * - 40 random rounds at depths 0 to 15 and limits 0 to 255, with single and
       combined copies in error, coasted and voided repeats, restarts, gaps and
       fades
     - Model, cycle by cycle

Bits are spaced 10 to 30 cycles apart in most of the test to keep it short.
The framer needs only 10, and the last section of ``unit-framer`` runs at the
system's spacing. The last runs in the default simulator, on the current RTL,
ended with ``15486813 passed, 0 failed`` (``unit-framer``) and ``12165323 passed,
0 failed`` (``unit-framer_combining``). In the random rounds of ``unit-framer``
9 captures ended on a time-out, 7 phases were dropped on a fade and 15 captures
on a restart, and 179 completions carried a locked sync stamp (129 of them
held) and 42 a pre-lock one. ``unit-framer_combining`` delivered 27 combined
copies, tripped the content rule 53 times and held an unconfirmed phase 30
times.

``make synth-unit UNIT=framer`` on the current RTL gives 28,711 cells, 7,910
registers and 4,276 um2 at the slow corner, with a setup slack of 641 ps
(layout estimate). The worst path is still the detector's multiplier. The
layout has not been run on this RTL, and the figures in Synthesis and layout
are those of version 1.0. The bank hold is also proved by the formal proof
``bank_hold`` of ``make formal``, with the combiner inputs free and any number
of banks held. No formal proof covers the hold of the locked mark.
