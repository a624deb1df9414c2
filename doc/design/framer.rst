Differential detector and framer
================================

Each channel has one framer (``qf_framer``). It turns the soft bits of the
symbol timing into differential hard bits, finds the sync word, checks the
CRC-32 and stores the telegram in one of two banks, where the voter reads it.
The rules that you can see at the ports are stated in the interface
specification, section Framer. This note explains how the block is built.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``qf_framer_detect``
     - Differential product, hard decision, ring of the last 32 stamps and
       magnitudes, sliding magnitude sum, sync correlator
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
32 x 80 ``qf_ram_2p`` (flops). Its read address runs one entry ahead of the
write address, so each read returns the stamp of bit k-31 (the first bit of a
sync word ending at bit k) and the magnitude that leaves the window at the
next bit. The correlator is enabled only once 32 differential bits have been
seen since reset, because the window holds reset zeros before that.

Frame control
-------------

The frame position counter runs modulo 1,024 from the last sync position, so
the expected next sync and the ignored phase after a failed unconfirmed
capture are both the position where the counter wraps. The three states of
``status_o.state`` are used as follows.

* ``FrameHunt`` accepts any window within two errors, except the one at the
  ignored position.
* ``FrameUnconfirmed`` covers the first capture after a hunt detection.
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

Verification
------------

``make unit-framer`` runs ``dv/unit/framer`` against the bit-true model
``dv/model/framer_model.h``. The model is written from the interface rules
and predicts every completion (bank, CRC result, repeat match, sync errors,
quality, stamp), the stored words and the status after every bit. A voter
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
   * - 24 random rounds with resets in mid-traffic, long holds and forced banks
     - Model, cycle by cycle
   * - Three telegrams at 600 to 700 cycles per bit
     - Model

Bits are spaced 10 to 30 cycles apart in most of the test to keep it short.
The framer needs only 10, and the last section runs at the system's spacing.
Both simulators pass (``SIM=verilator`` as well as the default). The last
run of ``make unit-framer`` ended with ``10006168 passed, 0 failed``.

Not done yet: block timing through the project's synthesis target, and a formal proof of
the hold property.
