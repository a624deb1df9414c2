Channel aligner and voter
=========================

The voter (``qf_voter``) gathers the three framers' completions of one
telegram into a group, drops channels whose sync stamp is out of line, reads
the copies from the framers' banks, and accepts the telegram only when two
CRC-valid copies are identical. An accepted telegram leaves as a 25-word
record. The rules you can see at the ports are stated in the interface
specification, section Voter.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``qf_voter``
     - Vote sequence, members and outliers, first pass, decision with the conflict rule,
       ``result_o``, counters and status
   * - ``qf_voter_group``
     - Joins, window and close of the group, bank holds, the fields of each joined completion, lost
       completions
   * - ``qf_voter_record``
     - Record layout (header and W1 to W9) and the second pass to ``rec_o``
   * - ``qf_voter_centre``
     - Median of three, mean of two or single stamp, two cycles
   * - ``qf_voter_stamps``
     - Pair distances of the stamps against ``stamp_tolerance``, apart mask,
       untrusted flag and the channels of the fused stamp
   * - ``qf_voter_compare``
     - First pass pipeline: bitwise majority, pairwise equality,
       disagreement popcount, equality with the expected telegram

Vote sequence
-------------

.. list-table::
   :header-rows: 1

   * - State
     - Work
   * - ``VoteIdle``, ``VoteCollect``
     - ``qf_voter_group`` joins completions, holds their banks and counts the window
   * - ``VoteCentre``
     - Latch the odometer, centre of the joined stamps, pair distances of
       the stamps
   * - ``VoteSpread``, ``VoteTrim``
     - Distances to the centre in both directions, members and outliers
   * - ``VoteRead``, ``VoteDrain``
     - Read 16 words from every member in lockstep, wait for the compare
       pipeline, register the conflict flag and the copies that vote
   * - ``VoteDecide``
     - Accept or reject, agree mask, stamp comparison, fused mask,
       classification, counters
   * - ``VoteFuse``
     - Centre of the stamps in the fused mask
   * - ``VoteRecord``
     - ``qf_voter_record`` sends 25 words to ``rec_o``

The group unit sees the sequence only through two signals. ``collect_i`` is high in ``VoteIdle``
and ``VoteCollect``, and a pulse on ``release_i`` (the rejection in ``VoteDecide`` or the last
record word taken) clears the joined mask and the holds. In return it reports the first join
(``open_o``) and the close (``close_o``) in the cycle in which they happen, so the sequence moves
to ``VoteCollect`` or ``VoteCentre`` at the same edge as the single state machine did before the
split. The state encoding is unchanged. The record writer starts on the cycle in which the fused
stamp arrives and reports the last word taken on ``end_o``.

Every wide add or compare has a register after it. The centre unit compares
stamps by the sign of their 64-bit difference, so an order across the wrap of
the time base still comes out right. The mean of two is the halved 65-bit sum
of the two stamps, built in 32-bit halves. The first cycle registers the halves
of the sum and of the difference with their carry and borrow, and the second
adds the carry into the upper half. When the stamps lie more than half the
time range apart, the top bit of the halved sum is inverted, which gives the
first stamp plus half the signed difference.

Each join also keeps the completion's ``stamp_locked`` and ``stamp_held``. The
membership centre in ``VoteCentre`` takes every joined stamp. A channel counts
as held locked only with both flags set. The header's ``prelock`` field is the
member mask with the held locked channels cleared, and W1 bits 10:8 are the
joined mask with the same channels cleared.

The stamp comparison does not need the agree mask to measure the pairs, so it
runs at the start of the vote and only its table waits for the decision. In
the second cycle of ``VoteCentre`` it takes the centre unit's registered copy of
the stamps and subtracts the low halves of every pair both ways, testing each
low half against the tolerance (bits 31:8 clear, bits 7:0 at most
``stamp_tolerance``). In the next cycle the high halves are subtracted with the
registered borrows, and a pair is near when the high half is zero in either
direction with its low half within the tolerance. The copy is taken instead of
``stamp_q`` because the extra load on ``stamp_q`` pushed the centre's 64-bit
order path past the clock.

In ``VoteDecide`` the agree mask is ANDed with the ``stamp_locked`` flags, and
the near pairs among those locked members give the apart mask. With two or more
locked members, a locked member that is in no near pair is apart. The one
exception is two locked members without a near pair of which exactly one is
held, where only the other one is apart. The held locked members that are not
apart form the fused mask. When there is none, the fused mask is the agree mask
and the untrusted flag is set. ``VoteFuse`` hands the fused mask register to the
centre unit, so the selection sits a register ahead of the median and mean
stages and adds no logic to them. The apart mask and the untrusted flag are
registered for the header and driven on ``result_o`` with the decision.

The distance test uses both ``stamp - centre`` and ``centre - stamp`` and
checks that one of them has its top 48 bits clear and its low 16 bits within
the tolerance. The lower halves are taken in the cycle in which the centre
arrives and the upper halves in ``VoteSpread`` with the registered borrows, so
the split costs the vote no cycle.

The compare pipeline has five stages after the read data is registered:
majority and word equality, XOR with the majority, eight 8-bit popcounts, the
word sum, and the accumulator. For a missing member the lowest member's word
stands in, so the majority of two copies follows the lower channel. That only
matters for rejected groups, which leave no record.

The expected telegram is read in the same lockstep. ``expect_read_o`` carries
the members' word number in every cycle of ``VoteRead``, and the compare
pipeline registers ``expect_data_i`` beside the members' words and keeps one
running equality flag per channel, cleared and set like the pairwise ones.
Each channel's own word is compared, not the stand-in of a missing member, and
``expect_match`` is masked with the members that have ``crc_ok`` in the
decision. ``result_o`` is registered from the decision cycle, so it comes with
``ev_reject`` for a rejected group and before the first record word for an
accepted one. The channels eligible at the open of the group are kept in a
register of their own, because ``chan_healthy_i`` may change while the group
collects. The self-test state is latched in the same cycle and decides the
outside flag, so a self-test aborted while its last copy is voted does not
turn that copy into an outside one.

The second pass keeps one word in the output register and fetches the next
one behind it, so a record moves at about one word every two cycles while
``rec_ready_i`` is high. Payload words are read from the framer only when the
fetch register is free, and the read data is taken in the cycle right after
the read, because the framer may use its port for its own compare in any
other cycle.

Banks
-----

Each framer has four banks, so a hold is a one-hot word of four bits per channel and the bank
number in ``done_i`` and ``read_o`` has two bits (``BankWidth``). A join sets the hold of its bank
alone, and a channel never holds more than one bank, which leaves the framer two free banks for
the single and the combined copy of its next capture.

Single and combined copies
--------------------------

Each join keeps the completion's ``depth``. A joined channel with a depth of 2 or more is
combined. The conflict rule needs only the equality flags of the three pairs, the CRC flags and
the combined mask, all of which are final when the compare pipeline has drained. In every cycle
of ``VoteDrain`` the voter forms, for each pair, whether one member is a CRC-valid single copy and
the other a CRC-valid combined copy, and flags a conflict when such a pair is not equal. It
registers the flag and the mask of the copies that vote: the CRC-valid single members in a
conflict, and every CRC-valid member otherwise. ``VoteDecide`` then looks for an equal pair within
that mask, exactly as it looked within the CRC-valid members before. The conflict therefore costs
neither a cycle nor logic on the decision path, and the agree mask, the source of the payload,
the disagreement counts and the stamp comparison are formed as before.

A group in conflict is accepted only on two identical CRC-valid single copies, and the record
then carries one of them. Note that one differing combined copy is enough for a conflict, even
when another combined copy equals the single one, so a group with one single and two combined
copies of different content is rejected.

``result_o.combined`` is the combined mask of the joined channels and ``result_o.conflict`` the
registered flag. The header's ``combined`` field is the combined mask of the members, and W1 bits
27:16 carry the depth of every joined channel as it arrived, four bits each, with zero for a
channel that did not join.

Completions that cannot join
----------------------------

A completion is ignored (not joined, bank not held) when its channel is not
enabled and healthy, when its channel has already joined the open group, or
when it arrives after the group has closed and before the vote has ended. A
framer completes at most one telegram per 992 bits, so this happens only when
the record builder holds ``rec_ready_i`` low for longer than about one
telegram. Ignoring it keeps each channel's hold to one bank, which the framer
relies on.

Every ignored completion of an eligible channel adds 1 to ``lost_count``,
one per channel and cycle, saturating at 65,535. A completion is lost exactly
when ``done_i[c].valid`` is high, the channel is eligible and it does not join
in that cycle. Completions of disabled or unhealthy channels are left out,
because the voter ignores them by choice.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``a_two_valid_agree``
     - A record word is only offered with two agreeing CRC-valid members
   * - ``a_read_held``, ``a_one_bank``, ``a_hold_joined``
     - Only held banks are read, a channel holds at most one bank, and it holds one exactly while
       it is in the group
   * - ``a_release_closed``
     - The group is released only after it has closed
   * - ``a_depth_range``
     - Every completion has a depth from 1 to 8
   * - ``a_conflict_members``, ``a_conflict_singles``, ``a_conflict_source``
     - A conflict has a CRC-valid single and a CRC-valid combined member, an accepted group in
       conflict has two agreeing CRC-valid single copies, and its record carries a single one
   * - ``a_depth_word``
     - W1 carries the depth of every joined channel, and the header's combined mask is the members
       with a depth of two or more
   * - ``a_record_stable``
     - ``rec_o`` stays stable while it waits for ``rec_ready_i``
   * - ``a_vote_duration``
     - A vote takes fewer than 4,500 cycles, leaving out cycles in which a
       record word waits for ready
   * - ``a_result_per_decision``
     - ``result_o.valid`` is high exactly in the cycle after each decision
   * - ``a_fuse_locked``
     - The fused mask is a non-empty part of the agree mask and holds only
       held locked members when the fused stamp is trusted
   * - ``a_near_split``
     - The split pair test equals the test on the full signed 64-bit
       difference
   * - ``a_apart_locked``, ``a_apart_within_locked``
     - Apart members are locked agreeing members, and a rejected group marks
       none
   * - ``a_untrusted_kept``
     - The fused stamp is untrusted exactly when no held locked agreeing member
       is left after the apart ones (in both modules)
   * - ``a_stamps_ready``
     - The pair test has finished in the decision cycle
   * - ``a_fused_kept``
     - With a held locked member that is not apart, the fused stamp is the
       centre of the stamps of those members
   * - ``a_record_marks``, ``a_header_marks``
     - The record header carries the apart mask and untrusted flag of the
       decision
   * - ``a_count_saturates``, ``a_count_rises``
     - Every counter holds at 65,535 and never steps back outside reset

The trackers that only feed assertions (the outgoing word index, the header's
prelock and combined masks, the vote cycle count, the reference centre and the counter
history) stand under ``ifndef SYNTHESIS``, so synthesis drops them together
with the assertions that read them.

Verification
------------

``make unit-voter`` runs ``dv/unit/voter``. Three framer stand-ins in C++
answer the read ports one cycle late and drive the port with random data in
other cycles, as a framer's own reads would. Each stand-in writes a new completion into a random
bank other than its last one. The bit-true model ``dv/model/voter_model.h`` forms the group from
the arrival cycles and predicts every record word, the rejections and the status. The testbench
applies the conflict rule around the model: it finds the members from a trial vote, and in a
conflict it votes with the CRC flags of the combined copies cleared and restores the reported CRC
fields afterwards. It adds the combined mask to the header and the depths to W1 itself.

.. list-table::
   :header-rows: 1

   * - Case
     - Result checked
   * - Three agreeing copies
     - Record, agree mask 7
   * - Two agreeing, one corrupted copy
     - Record, five disagreeing bits counted
   * - CRC-valid copy of another telegram
     - Record, disagree count of that channel
   * - One valid copy
     - Rejection
   * - Two identical CRC-invalid copies and one valid copy
     - Rejection
   * - Skew of 2,563 ticks (four bits at the slowest bit rate)
     - All members kept, with three channels and with two
   * - Stamp 2,881 and 2,880 ticks from the median
     - Outlier, member
   * - Two members, either one pre-lock and 40 ticks off
     - Fused stamp equal to the locked member's stamp, ``prelock`` 2 or 1,
       both stamps in W3 and W4
   * - Three members with one, two and three pre-lock, and with none
     - Mean of the two locked, the one locked stamp, median of all three
       (untrusted), and with none the mean of the agreeing pair (one stamp a candidate
       off, apart), ``prelock`` 2, 5, 7 and 0
   * - Two members, both pre-lock
     - Mean of the two, untrusted, ``prelock`` 5
   * - The only locked member holds a different telegram
     - Mean of the two agreeing pre-lock stamps, untrusted
   * - Pre-lock stamp 2,881 and 2,880 ticks from the median of the joined
       stamps
     - Outlier left out of ``prelock``, member kept in it
   * - Locked outlier that is not held, locked member that is not held beside
       a channel that is not enabled
     - Outlier only in W1 bits 10:8, the member in both masks, the missing
       channel in neither
   * - Completion one cycle after the window, unhealthy channel, repeated
       completion
     - Not joined
   * - Self-test header with and without an active self-test
     - Record type, flag and event, ``expect_match`` of all three channels
   * - Expected telegram that differs in one bit of word 15
     - ``expect_match`` clear for every channel
   * - Matching copies in a rejected group and from an outlier
     - Reported for the rejected group's member, never for the outlier
   * - Channel 2 turns unhealthy in the cycle in which channel 1 joins
     - Group closes on two channels, ``eligible`` still shows all three
   * - Self-test state flips five cycles after the group opens
     - Outside flag and event follow the state at the open
   * - Reset during the record under backpressure
     - Holds and output cleared, next vote accepted
   * - A second telegram completes on all three channels while ready is held
       low for 3,000 cycles, and a repeated completion in the collect phase
     - First record intact, ``lost_count`` up by 3 and by 1
   * - 300 random groups with random backpressure, stamps across the wrap,
       one completion in three pre-lock and one in four not held
     - Model, word by word, and the result of every group against the model
   * - Stamp comparison: every row of both tables, a chain of two agreeing
       pairs, distances of exactly ``stamp_tolerance`` and one more (at 16, 0
       and 255), stamps across the wrap of the time base and across bit 32,
       untrusted with two and with three locked members, one and no locked
       member, a locked member outside the agree mask
     - W0 bits 16:14 and 13:11, flags bit 1, W1 bits 10:8, W2 and
       ``result_o`` against values worked out by hand, and the rise of both
       stamp counts
   * - Hold: two locked members that disagree with either one held, both and
       none held (also at the tolerance, across the wrap and across bit 32),
       two agreeing with one and none held, three locked agreeing with none,
       one and two held, three with one pair and none held, one of the pair
       held or only the apart member held, one locked member not held, and a
       hold mark without the lock
     - The same fields, against values worked out by hand
   * - Self-test records with no agreeing pair (outside a self-test), with
       one (inside), and with three agreeing members none of them held
     - Outside and untrusted flags side by side, apart mask, fused stamp
   * - Rejected groups with locked stamps 40 ticks apart, one of them not
       held
     - No apart mask, no untrusted flag, counts unchanged
   * - 800 random groups of locked and pre-lock stamps within 24 ticks,
       some a candidate off, random hold flags, tolerance and enables
     - Model, word by word, and every row of both tables, the held member
       deciding between two and the untrusted record of three agreeing
       members reached at least 10 times each
   * - 65,536 groups with three locked stamps 40 ticks apart
     - ``stamp_apart_count`` and ``stamp_untrusted_count`` saturate at 65,535
   * - All three channels complete on every cycle for 22,000 cycles behind a
       held record
     - ``lost_count`` saturates at 65,535
   * - One single copy against two combined copies of other content
     - Rejected in conflict, ``combined`` 6
   * - Two single copies against one combined copy of other content
     - Accepted in conflict with the single content, combined channel outside the agree mask and
       counted as disagreeing, header ``combined`` 1, depths 2, 1, 1 in W1
   * - A combined copy equal to the single ones, with three and with two channels
     - Accepted without conflict, combined copy in the agree mask
   * - Three combined copies, equal and with one of other content
     - Accepted without conflict, depths 2, 3 and 8 in W1
   * - CRC-invalid combined copies beside valid single ones, and a CRC-invalid single copy beside
       two valid combined ones
     - No conflict, accepted or rejected by the CRC-valid copies alone
   * - A combined outlier of other content, and a channel that does not join
     - No conflict, ``result_o.combined`` with the outlier and the header without it, the outlier's
       depth in W1 and zero for the missing channel
   * - One single copy, one combined copy equal to it and one combined copy of other content
     - Rejected in conflict
   * - Groups on banks 0, 1 and 0, then 2, 3 and 3, then 3, 2 and 2
     - Holds on those banks only, payload read from them
   * - 800 random groups of single and combined copies (depth 2 to 8) of the content before and
       after a change, with CRC failures, outliers and random enables
     - Model with the conflict rule, word by word, and at least 10 groups each accepted in
       conflict, rejected in conflict, with a combined copy in the agree mask, with a valid
       combined copy outvoted without conflict, and with two members

Every group is also checked for exactly one ``result_o``, its ``combined`` and ``conflict``
fields, and 16 reads of the expected telegram in step with the members' reads.

Both simulators pass. The last run of ``make unit-voter`` ended with
``17266347 passed, 0 failed``, and the longest vote took 73 cycles without the
stalled cycles, as before the split.

Synthesis of the voter alone (``make synth-unit UNIT=voter``) gives 12,452 cells and 2,803
registers, with a setup slack of +133.0 ps at the slow corner with ideal clocks (+193 ps in the
layout estimate), on a path from ``chan_enable_i`` into ``lost_count``. The paths through the
stamp comparison and the decision keep 920 ps or more. The record invariant of
``a_two_valid_agree`` and the rule that a record in conflict carries two identical CRC-valid single
copies are also checked by the formal proof ``vote_agree`` of ``make formal``, bounded at depth 40
with the data narrowed to 8 bits, as the known-issues list states. Its cover task reaches a record
decided in a conflict within the same depth.
