Qufu-BTM interface specification
================================

Qufu-BTM receives the uplink of a track transponder on three antenna channels.
Each channel is decoded on its own, the telegrams are voted 2-out-of-3, and every
accepted telegram and every field passage leaves the block as a record on a 64-bit
AXI4-Stream.
Each record carries timestamps that refer to the antenna plane.
The whole block runs on one 320 MHz clock and one active-low asynchronous reset.

This document states what you can see at the ports and registers.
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
     - Self-test DAC enable. The self-test injector is not built yet, so this output is held low.
   * - ``dac_unit_o``
     - out
     - 15
     - Self-test unit-element DAC controls. Held low until the injector is built.
   * - ``safe_state_o``
     - out
     - 1
     - Safe-state request. The safety monitor is not built yet, so this output is held low.

Clock, reset and timing of the ports
------------------------------------

Every input is sampled on the rising edge of ``clk_i``, and every output changes only after it.
``pps_i`` and ``odo_pulse_i`` are synchronized inside the block and may change at any time.
A pulse on either must stay high and then low for at least three clock cycles each.

While ``rst_ni`` is low, and for two cycles after it rises, the block is in reset:
``pready_o``, ``tvalid_o``, ``irq_o``, ``dac_en_o`` and ``safe_state_o`` are low,
strobes are ignored, and no transfer is accepted.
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

Field profile of a passage
~~~~~~~~~~~~~~~~~~~~~~~~~~

The contact zone is 1 m long.
With ``x`` the distance of the antenna from the transponder centre along the track,
the uplink amplitude is ``A_p`` for ``|x| <= 0.25 m``, falls linearly to ``0.25 * A_p`` at ``|x| = 0.5 m``,
and is zero beyond.
The transponder starts its preamble at ``x = -0.5 m``, where the field steps from zero to a quarter of the plateau.
The contact duration is ``1 m / v``, and the true passage centre is the time at ``x = 0``.
Eb/N0 figures for passages refer to the plateau ``A_p``.
Acquisition figures refer to the level held from onset.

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
     - ``LatFrontEnd``
     - strobe of ADC sample ``4n+3`` to front-end output ``n``
   * - Carrier recovery
     - ``LatCarrier``
     - front-end output to derotated output
   * - Bit boundary and sync stamp
     - ``LatBoundary``
     - as defined under symbol timing
   * - Envelope
     - ``LatEnvelope``
     - as defined under passage
   * - 1PPS
     - ``LatPps``
     - rising edge at ``pps_i`` to its capture
   * - Odometer
     - ``LatOdometer``
     - rising edge at ``odo_pulse_i`` to its capture
   * - Compensation
     - ``LatCompensation``
     - raw stamp to compensated stamp (2)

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
     - telegram: bit 0 set for a self-test telegram outside a self-test. Passage: bit 0 set when the centre is valid.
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
   * - 16:0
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
     - bits 63:32 the received CRC of the accepted copy, bits 5:0 the sync errors of channels 2, 1, 0 (two bits each, channel 0 in bits 1:0)
   * - W2
     - fused timestamp of the sync word's first bit boundary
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

.. list-table:: Passage record (8 words)
   :header-rows: 1

   * - Word
     - Content
   * - W0
     - header
   * - W1
     - fused entry time (entry and stopped records) or fused exit time (exit record)
   * - W2
     - fused centre time, zero unless the centre is valid
   * - W3 to W5
     - per-channel entry time (entry and stopped records) or centre time (exit record) of channels 0, 1 and 2, zero where there is none
   * - W6
     - odometer count in bits 31:0, latched at the event
   * - W7
     - stamp of the last odometer pulse, latched with the count
