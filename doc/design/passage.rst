Field profile and passage
=========================

The passage estimator tells when the train passed the transponder. Each channel
(``qf_passage_chan``, one per channel) follows the field strength on its own antenna. It opens
and closes on thresholds with hysteresis and reports the centroid of the profile. The fusion
(``qf_passage_fusion``, one instance) combines the three channels into one passage. It keeps
``passage_active`` high while the passage is open and writes entry, stopped and exit records.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``qf_passage_envelope``
     - Mean of I² + Q² over 16 samples, stamped with the first sample's time
   * - ``qf_passage_chan``
     - Thresholds, hold counts, stop limit, profile sums and the channel events
   * - ``qf_passage_divider``
     - Non-restoring shift-subtract divider, one quotient bit per cycle
   * - ``qf_passage_fusion``
     - Majority entry, membership, stop and exit rules, record queue
   * - ``qf_passage_fuse_time``
     - Median of three, mean of two or the single time, in four cycles

Envelope
--------

The envelope takes 16 consecutive I/Q samples, one bit period (640 cycles). The first sample
after reset starts the first group. The sample is registered, both rails are squared and
registered, the squares are added, and the sums are accumulated over the group. The envelope
sample is the sum divided by 16, 32 bits wide. Its raw stamp is ``time_i`` in the cycle in which
``iq_i.valid`` is asserted for the first sample of the group.

The raw stamp minus ``LatEnvelope`` is the capture time of the centre of the group. That centre
is the mean of the 16 filter delay centres, ADC sample 4n + 33 - (FirTaps - 1)/2 for a group
that starts with I/Q sample n. So

LatEnvelope = LatFrontEnd + (CyclesPerAdcSample · (FirTaps - 1) - CyclesPerIqSample ·
(SamplesPerBit - 1)) / 2,

which is 90 cycles with the present front end (15 cycles, 76 taps). The package computes it from
those constants, so it follows the front end.

Channel
-------

The channel registers its configuration on every cycle, because configuration reaches the unit
late in the cycle. The envelope sample is then compared with both thresholds, and the weight
w = envelope - ``exit_thresh`` (0 when negative) is formed.

A closed channel counts consecutive samples at or above ``entry_thresh``. When the count reaches
``entry_hold``, the channel opens and reports ``PassEntry``. The stamp is that of the first
sample of the run. An open channel counts consecutive samples below ``exit_thresh``. When that
count reaches ``exit_hold``, the channel closes and reports ``PassExit``, stamped with the first
sample of the exit run. A hold of 0 acts as 1. The entry threshold must not be below the exit
threshold.

The sample index k counts from 0 at the first sample of the entry run. When an open channel
reaches k ≥ ``stopped_limit`` before its exit completes, it reports ``PassStopped`` (stamped with
that sample) and freezes its sums. Its later ``PassExit`` then has no centre.

Centroid
~~~~~~~~

The centre index is ĉ = Σ w_k·k / Σ w_k over the samples from the entry run to the close.
Forming Σ w_k·k would need a 32 × 24-bit product per sample. Instead the channel keeps the
running weight S_k = Σ_{j≤k} w_j and the sum of running weights U = Σ_k S_k. With K + 1 samples
summed, Σ w_k·k = (K + 1)·S_K - U, so

ĉ = (K + 1) - U / S_K.

Only additions are needed per sample. S is 56 bits and U is 80 bits, and each is added in 32-bit
sections with registered carries over five cycles.

At the close, the divider forms Q = floor(64·U / S) in 31 cycles, one quotient bit per cycle. It
keeps the remainder in non-restoring form and adds or subtracts S by the sign of the last
remainder, which gives the same quotient bits as a trial subtraction. The carry out of the lower
29 bits of the remainder is added into the upper part in the next step, so no carry chain spans
the 57-bit remainder in one cycle. Q is at most 64·(K + 1), below 2^31, so the divider starts from
the top 55 bits of 64·U. With X the index of the first exit sample, the offset of the centre
before the exit is

``centre_before`` = 10 · (Q - 64·(K + 1 - X)) = 10 · floor(64·(X - ĉ)) ticks.

One step is 1/64 of an envelope sample, which is 10 ticks. The error against the exact centroid
lies between -10 and 0 ticks. The target for the passage centre is 0.5 % of the contact duration
RMS, at least 45 µs (14,400 ticks) for the 9 ms contact at 400 km/h, so the step takes well under
0.1 % of it. ``centre_before`` counts 640 ticks per envelope sample. A time base off its nominal
rate by up to 1000 ppm changes it by that fraction. When the offset does not fit 32 bits (more
than about 13 s) or no sample had any weight, ``PassExit`` has ``centre_valid`` = 0.

Event timing
~~~~~~~~~~~~

Every event is a one-cycle pulse on ``event_o``. Count from the cycle in which ``iq_i.valid`` is
asserted for the last sample of the deciding envelope sample.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycles later
   * - ``PassEntry``, ``PassStopped``
     - 6
   * - ``PassExit`` without a centre
     - 12
   * - ``PassExit`` with a centre
     - 47

``open_o`` rises in the same cycle as ``PassEntry`` and falls 6 cycles after the reference of the
closing sample, before ``PassExit``.

Fusion
------

The fusion sees the channel events after the compensation stage, so its stamps refer to the
antenna plane. It registers them twice. The second register stage finishes the subtraction of
``centre_before`` from the exit stamp, which is split into two 32-bit halves.

Each enabled channel that reports ``PassEntry`` becomes a member. It needs a majority of the
enabled channels to open a passage.

.. list-table::
   :header-rows: 1

   * - Enabled channels
     - Entries needed to open
   * - 3
     - 2
   * - 2
     - 2
   * - 1
     - 1
   * - 0
     - never opens

While no passage is open, a member that reports ``PassExit`` leaves the member set, so a lone
channel that enters and leaves again opens nothing. Disabling a channel then also removes it.
Once the passage is open, a channel that enters later joins as a member, and every member's
events are kept even if its enable changes.

The passage stays open until every member has reported ``PassExit`` or ``PassStopped``. Channels
that never entered play no part. If no member stopped, the exit record is written and the
passage ends. A member has a complete profile when its ``PassExit`` carried a centre. The fused
centre is the median of the complete profiles, their mean when two are complete, and the one
value when only one is.

The first ``PassStopped`` from a member of an open passage writes a stopped record. The passage
then stays open until every member has left or stopped. It then waits with ``passage_active``
low until every member has left, and writes an exit record with no centre. This keeps
configuration updates and self-tests possible while a train stands over a transponder for a long
time.

Fused times are formed with whole ticks. The median is exact and the mean of two is rounded
down.

Records
~~~~~~~

Each record has eight words. The odometer count and stamp are latched in the cycle of the
decision.

.. list-table::
   :header-rows: 1

   * - Word
     - Entry and stopped record
     - Exit record
   * - 0
     - Header, ``agree`` = 0, flags 0
     - Header, ``agree`` = complete profiles, ``FlagCentreValid`` when any
   * - 1
     - Fused entry time of the members
     - Fused exit time of the members
   * - 2
     - 0
     - Fused centre time, or 0
   * - 3 to 5
     - Entry time of channels 0 to 2, or 0 for a non-member
     - Centre time of channels 0 to 2, or 0 without a complete profile
   * - 6
     - {32'b0, odometer count}
     - {32'b0, odometer count}
   * - 7
     - Odometer last-pulse stamp
     - Odometer last-pulse stamp

In every header, ``rec_type`` is ``RecPassEntry``, ``RecPassStopped`` or ``RecPassExit``, and
``length`` is 8. ``member`` holds the members at the time of the record. ``seq_num``,
``crc_ok``, ``repeat_match``, ``outlier`` and ``reserved`` are 0. In the exit record of a stopped
passage, ``agree``, the flag and words 2 to 5 are 0.

Records leave in decision order through a queue of two. The head record is offered word by word
on ``rec_o`` and each word is held until ``rec_ready_i`` takes it. A record that finds both slots
full is dropped. Records are at least one envelope sample apart, except that a stopped record can
come within a few tens of cycles of the record before or after it. The record builder drains the
queue without waiting for the host, so in the receiver a drop needs a stall longer than one
envelope sample.
``ev_passage`` pulses once for every record that enters the queue, and ``drop_count`` counts the
dropped ones, saturating at 65,535. A record done in the cycle in which the head record's last
word is taken still finds the queue full, because the place is freed at the end of that cycle.

Status
~~~~~~

``active`` equals ``passage_active``. ``chan_open`` is the channels' ``open_o``, registered.
``stopped`` is high from the stopped record until the exit record. ``passage_count`` counts the
passages opened and wraps at 16 bits. Reset clears every channel and the fusion, empties the
queue and drops any record in flight.

Verification
------------

The testbench (``dv/unit/passage``) drives three channels, their compensation stages (analog
delays 0, 37 and 1,234 ticks) and the fusion. Each channel gets piecewise-linear power profiles
with random phase and Gaussian noise of 20 LSB per rail. The model (``dv/model/passage_model.h``)
computes the envelope bit for bit, runs the channel rules with the centroid in double
precision, applies the fusion rules to predict every record, and follows the two-record queue to
predict the drops. The testbench checks every channel event (kind, stamp, centre and cycle),
every record word, and the open states and status once per envelope sample. The stream is held back at random throughout (ready low on 20 %
of cycles and stalls of up to 150 cycles).

.. list-table::
   :header-rows: 1

   * - Part
     - Checked
   * - Symmetric and asymmetric profiles on three channels
     - Events, centres within (-10, 0] ticks of the model, records
   * - Profiles near full scale
     - Carries between the 32-bit sections of both sums
   * - Channel C silent, A leaves three samples before B
     - The passage closes after B's exit, and the centre is the mean of A and B
   * - Train stopped (480 samples against a limit of 300), then moving off
     - Entry, stopped and exit records, no centre
   * - Level between the thresholds, a three-sample burst, a dip between the thresholds and a
       two-sample drop
     - Exactly one passage
   * - Reset in mid-passage
     - Outputs idle in reset, a new entry afterwards
   * - One enabled channel, then two with one silent
     - One passage, then none
   * - Stream held across two passages
     - The first two records pass, two are dropped, and ``drop_count`` counts 2
   * - Stream held across a stopped passage
     - Entry and stopped records pass, the exit record is dropped, and ``drop_count`` counts 1
   * - Reset with records queued
     - No record after reset
   * - Eight random passages
     - As above, with a random silent channel

.. list-table::
   :header-rows: 1

   * - Target
     - Result (the simulator and Verilator)
   * - ``make unit-passage``
     - 36,798 passed, 0 failed

Over 50 centres the largest error against the double-precision centroid is 9.99 ticks, within
the 10-tick step. Seeds 2 to 6 also pass. The centre error of a whole passage at 12 dB is a top-level target and is not
measured here.

The RTL is clean in Verilator ``-Wall`` and slang except one waiver. ``cfg_i`` of the fusion is
not read, because the stop rule follows the channels' own events. Verilator's waiver sits at the
port with this reason, and slang still reports ``-Wunused-port`` on it. The structural lint of
synthesis finds no latch, loop or undriven net. At the slow corner with ideal clocks,
``make synth-unit UNIT=passage`` gives 5,010 cells (1,244 registers) per channel with 184 ps of
slack. ``make synth-unit UNIT=qf_passage_fusion`` gives 13,398 cells (4,054 registers) with
509 ps. Coverage, formal proofs and layout have not been run for this unit.
