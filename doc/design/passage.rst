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
   * - ``qf_divider``
     - Non-restoring shift-subtract divider, one quotient bit per cycle, shared with the symbol
       timing (``rtl/common``)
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
w = envelope - ``exit_thresh`` (0 when negative) is formed. The two comparisons also leave the
channel on ``level_o`` for the self-test injector, one valid cycle per envelope sample.

A closed channel counts consecutive samples above ``entry_thresh``. When the count reaches
``entry_hold``, the channel opens and reports ``PassEntry``. The stamp is that of the first
sample of the run. An open channel counts consecutive samples below ``exit_thresh``. When that
count reaches ``exit_hold``, the channel closes and reports ``PassExit``, stamped with the first
sample of the exit run. A hold of 0 acts as 1. The entry threshold must not be below the exit
threshold.

Profile window
~~~~~~~~~~~~~~

The centre is summed over a profile window whose edges follow the same rule on both flanks.
While the channel is closed it keeps tentative sums from the first sample that is not below
``exit_thresh``. A run of ``exit_hold`` samples below ``exit_thresh`` drops them, which mirrors
the exit rule, and the next sample that is not below the threshold starts a new window. The
entry run only decides when the channel opens. By then the window already holds the rising
flank from the exit level upward, and it runs on to the close. The weight of either flank is
therefore taken against the same level from its first sample above it, and the centre does not
depend on which threshold opened the channel.

The sample index k counts from 0 at the first sample of the window. A closed window that reaches
k ≥ ``stopped_limit`` starts again, so that a field held between the two thresholds cannot run
the index into its limit. When an open channel reaches k ≥ ``stopped_limit`` before its exit
completes, it reports ``PassStopped`` (stamped with that sample) and freezes its sums. Its later
``PassExit`` then has no centre.

A self-test needs one exception. The injected field is set below ``entry_thresh`` but may lie
above ``exit_thresh`` for the whole self-test, several thousand samples. A passage that starts
meanwhile would weight that stretch far ahead of its own flank and move the centre by a large
share of the contact. While ``selftest_i`` is high, every sample that is not above
``entry_thresh`` therefore drops the window. Such a passage keeps its rising flank only from the
end of the self-test, normally once the field has crossed ``entry_thresh``, and its centre can be
late by up to about 1 % of the contact.

Note that the window normally starts a few samples before the entry run. When a noise peak
crosses ``exit_thresh`` less than ``exit_hold`` samples before the field rises, the window also
holds those few noise samples. Their weights are small and the trailing flank has the same
exposure, so they add to the scatter of the centre but not to its mean.

Centroid
~~~~~~~~

The centre index is ĉ = Σ w_k·k / Σ w_k over the samples of the window up to the close.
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
asserted for the last sample of the deciding envelope sample. ``level_o`` carries the flags of
every envelope sample, whether or not it decides anything, and its flags are 0 outside the valid
cycle.

.. list-table::
   :header-rows: 1

   * - Output
     - Cycles later
   * - ``level_o.valid``
     - 5
   * - ``PassEntry``, ``PassStopped``
     - 6
   * - ``PassExit`` without a centre
     - 12
   * - ``PassExit`` with a centre
     - 47

``open_o`` rises in the same cycle as ``PassEntry`` and falls 6 cycles after the reference of the
closing sample, before ``PassExit``.

Centre accuracy
~~~~~~~~~~~~~~~

The window rule was chosen on a double-precision model of the channel (``dv/model/passage_study.cpp``,
``make passage-model``), which needs no RTL. It builds 100 passages from 40 to 400 km/h at 12 dB
with ±5 kHz offset on three channels, the same spread as the top-level centre target. Each
channel runs through the mixer, the decimation filter with its real coefficients and the
envelope. The thresholds and holds are those of the top-level target (2.0 and 1.85 times the
noise envelope, holds of 10). At 12 dB the plateau envelope is 2.13 times the noise envelope, so
the field's quarter-amplitude edges lie well below the noise and the thresholds are crossed on
the ramps. The fused centre is formed as the fusion forms it.

.. list-table::
   :header-rows: 1

   * - Channel rule
     - RMS error (% of contact)
     - Mean error (%)
   * - Window from the start of the entry run
     - 1.148
     - +1.094
   * - Window from the first sample above ``exit_thresh`` (the present rule)
     - 0.173
     - -0.007
   * - As above, with negative weights kept in the window
     - 0.184
     - -0.016
   * - As above, weights taken from the noise floor instead of ``exit_thresh``
     - 0.324
     - -0.025
   * - As above, 16-sample moving average, holds of 10
     - 30.9
     - -25.9
   * - As above, 16-sample moving average, holds of 26
     - 0.148
     - +0.001
   * - The unit's reference model on the same envelopes in whole LSB
     - 0.173
     - -0.007

A window that starts with the entry run is late by about 1 %, because the rising flank is then
weighted only from the entry threshold and the falling flank down to the exit threshold. Once both flanks are cut at the same
level the mean error is gone, so the noise floor leaves no bias that needs removing, and taking
the weights from the floor only adds noise from the window's far ends. A moving average
correlates neighbouring samples, so that a run of ``exit_hold`` samples below the threshold
follows soon after entry and closes the channel on the rising flank. With holds lengthened by the
averaging length it gains about 15 % in RMS, which is not worth tying the holds to the average.
The envelope is therefore used without further smoothing. The last row runs the reference model
that the unit testbench holds the RTL to, so it is the figure expected from the RTL, and
``make passage-model`` fails when it misses 0.5 %.

At the top level the centre target runs 4 passages in each of 25 parts. All 25 parts together
gave 0.150 % RMS over 100 passages (``make top-targets_centre.0`` to ``.24``, then
``make targets-total``), on an RTL before the latest symbol timing, voter, monitor and fusion
changes, as the known-issues list states. The first five parts, run on their own when the present
rule was chosen, gave the figures below.

.. list-table::
   :header-rows: 1

   * - Make target
     - Passages
     - RMS error (% of contact)
   * - ``make top-targets_centre.0``
     - 4
     - 0.157
   * - ``make top-targets_centre.1``
     - 4
     - 0.105
   * - ``make top-targets_centre.2``
     - 4
     - 0.133
   * - ``make top-targets_centre.3``
     - 4
     - 0.121
   * - ``make top-targets_centre.4``
     - 4
     - 0.228
   * - The five parts together
     - 20
     - 0.155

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
down. Times are ordered and averaged across the wrap of the time base, as the voter's centre
takes them, because the compensated stamps of an entry soon after reset can lie before time zero.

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
``length`` is 8. ``member`` holds the members at the time of the record. ``seq_num``, ``crc_ok``,
``repeat_match``, ``outlier``, ``prelock``, ``stamp_apart`` and ``reserved`` are 0. In the exit
record of a stopped passage, ``agree``, the flag and words 2 to 5 are 0.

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
every record word, the level flags of every envelope sample with their cycle, and the open
states and status once per envelope sample. The stream is held back at random throughout (ready
low on 20 % of cycles and stalls of up to 150 cycles).

.. list-table::
   :header-rows: 1

   * - Part
     - Checked
   * - Symmetric and asymmetric profiles on three channels
     - Events, centres within (-10, 0] ticks of the model, records
   * - Long symmetric ramps through both thresholds (ramps of 50 to 70 samples)
     - Each channel's centre within 60 ticks of the profile's axis, computed from the profile
       alone. The noise moves it by at most 10 ticks RMS. A window that starts with the entry
       run puts it 150 to 380 ticks late.
   * - Profiles near full scale
     - Carries between the 32-bit sections of both sums
   * - Channel C silent, A leaves three samples before B
     - The passage closes after B's exit, and the centre is the mean of A and B
   * - Train stopped (480 samples against a limit of 300), then moving off
     - Entry, stopped and exit records, no centre
   * - Level between the thresholds, a three-sample burst, a dip between the thresholds and a
       two-sample drop
     - Exactly one passage
   * - Level between the thresholds for 700 samples against a stop limit of 300, then a passage
     - The closed window restarts, so one passage with a centre and no stopped record
   * - Field between the thresholds for 400 samples with ``selftest_i`` high, then a passage that
       rises through it, with ``selftest_i`` falling after entry
     - Each channel's centre within 0.5 sample of the noise-free centroid from the first sample
       above ``entry_thresh``. Without the self-test rule it lands 8 samples early.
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
     - 85,989 passed, 0 failed

Over 59 centres the largest error against the double-precision centroid is under the 10-tick
step, and 18,087 level flags are checked. Seeds 2 to 8 also pass. The centre error
of a whole passage at 12 dB is a top-level target and is not measured here.

The RTL is clean in Verilator ``-Wall`` and slang except one waiver. ``cfg_i`` of the fusion is not
read, because the stop rule follows the channels' own events. Verilator's waiver sits at the port
with this reason, and slang still reports ``-Wunused-port`` on it. The structural lint of synthesis
finds no latch, loop or undriven net. At the slow corner with ideal clocks,
``make synth-unit UNIT=passage`` gives 5,127 cells (1,256 registers) per channel with 338 ps of
slack. ``make synth-unit UNIT=qf_passage_fusion`` gives 13,493 cells (4,070 registers) on the
current RTL, and the slack of that run was not recorded. ``make pnr-unit`` routes both units with
positive setup and hold slack at both corners and proves each routed netlist equal to its RTL.
Both runs are listed in Synthesis and layout. The lines and branches of both units are counted by
``make coverage`` with the rest of the design, and no formal proof covers them.
