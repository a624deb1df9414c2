Differential detector and framer
================================

Each channel has one framer (``qf_framer``). It turns the soft bits of the
symbol timing into differential hard bits, finds the sync word, checks the
CRC-32 and stores the telegram in one of two banks, where the voter reads it.
The rules that you can see at the ports are stated in the interface
specification, section Framer.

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
     - Frame state machine, payload shift register, bit-serial CRC, bank
       writes, repeat compare, completion and status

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
* ``FrameUnconfirmed`` covers the first capture after a hunt detection. If
  its CRC fails, the phase is ignored for one period only when the
  correlator saw a rival sync during the capture. A sync-like pattern in the
  data always has one, because the true sync lies inside its capture. A weak
  channel at the true phase has none, so at 6.2 dB every copy is captured
  rather than every other one.
* ``FrameConfirmed`` looks only at the expected position. A missing sync there
  starts a coasted capture while fewer than two syncs in a row have been
  missed.

The CRC register takes the 960 payload bits. The 64-bit shift register writes
a word to the bank every 64 bits, and word 15 is written after the last CRC
bit. The repeat compare reads the same word of the reference bank into a
register while the word is assembled, so it needs one free cycle of the read
port in every 64 bits. The voter always has the port first. When the
reference word has not arrived by the time its word is written, repeat match
is cleared for that telegram rather than stalling.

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

Bank choice
-----------

The reference bank holds the last CRC-valid telegram. A capture writes the
other bank. If the voter still holds that bank, the capture writes the
reference bank instead and the reference is dropped, so the telegram cannot
report a repeat match. Writes to a held bank are gated off and the telegram is
then not reported, although the voter protocol never lets this happen. The
assertion ``a_held_bank_write`` fails on the attempt.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_held_bank_write``
     - No word is written into a bank while ``hold_i`` holds it
   * - ``a_one_bank_held``
     - ``hold_i`` never holds both banks
   * - ``a_done_pulse``
     - ``done_o.valid`` lasts one cycle
   * - ``a_bit_spacing``, ``a_bit_after_close``
     - A new bit arrives only when the previous one has left the pipeline
   * - ``a_timeout_quiet``, ``a_restart_idle``
     - A gap time-out never meets a bit in the pipeline, a word write or a
       completion, and a restart of the detector never meets a bit in it

Verification
------------

``make unit-framer`` runs ``dv/unit/framer`` against the bit-true model
``dv/model/framer_model.h``. The model is written from the interface rules
and predicts every completion (bank, CRC result, repeat match, sync errors,
quality, stamp and its lock flag), the stored words and the status after every
bit. A voter
stand-in holds each completed bank for a random number of bits, sometimes
across the next capture, and reads it back in a burst and at random.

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
   * - 24 random rounds with resets in mid-traffic, long holds, forced banks,
       gaps of 2,558 to 6,562 cycles, fades inside telegrams and a lock flag
       that flips on one bit in 40
     - Model, cycle by cycle, completions with both flag values
   * - Three telegrams at 600 to 700 cycles per bit
     - Model

Bits are spaced 10 to 30 cycles apart in most of the test to keep it short.
The framer needs only 10, and the last section runs at the system's spacing.
The last run of ``make unit-framer`` in the default simulator, on the current
RTL, ended with ``15486078 passed, 0 failed``. In the random rounds 9 captures
ended on a time-out, 7 phases were dropped on a fade and 15 captures on a
restart, and 179 completions carried a locked sync stamp (129 of them held) and
42 a pre-lock one.

``make synth-unit UNIT=framer`` and ``make pnr-unit UNIT=framer`` have been run on the current
RTL, and their figures are in Synthesis and layout. The bank hold is also proved by the formal
proof ``bank_hold`` of ``make formal``. No formal proof covers the hold of the locked mark.
