Safety monitor
==============

The safety monitor (``qf_safety_monitor``) watches the three channels and the telegram path, keeps
a latched fault word and drives ``safe_state_o``. A channel with any of its own fault bits latched
is taken out of the vote through the voter's ``chan_healthy_i``, and it returns only when you clear
those bits. The rules you can see at the ports, with every latency in cycles, are stated in the
interface specification, section Safety monitor.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``qf_safety_monitor``
     - Input registers and event qualifiers, record tracking on the stream, leak timing, fault
       word, health, safe state, status
   * - ``qf_mon_health``
     - The rules of one channel: five leaky counts, the content fault and the self-test run
   * - ``qf_mon_count``
     - One leaky count with its limit
   * - ``qf_mon_passage``
     - Open flags and stamps of each channel per passage, the evaluation after the passage ends
   * - ``qf_mon_timer``
     - A timeout in bit periods, used for the watchdog and for the overdue self-test

Event path
----------

Every input is registered once at the boundary, together with the condition that qualifies it, so a
lock loss is stored already gated by ``chan_open_i`` and a vote result already reduced to one bit
per channel and rule. The stamp count takes ``stamp_apart`` of an accepted result as it comes from
the voter, with no open-state gate. The content bit is registered only for a single copy
(``combined`` clear), because a combined copy can hold the content a transponder sent before a
change and is no evidence of a wrong decode. The counts and the fault word update in the next
cycle, and ``safe_state_o`` is registered from the fault word one cycle after that. The paths are
short, so every rule has a fixed latency, and an assertion at the end of ``qf_safety_monitor``
checks the latency of the single-event rules and of the safe state.

The front end folds its window faults and its dropped strobes into one ``ev_fault`` pulse. The
monitor separates them again from the status fields. A window fault is a stuck bit, ``frozen`` or
``clip_fault`` that was clear in the cycle before, and it counts against that channel. A dropped
strobe is a step of ``strobe_early_count``. The strobe is shared by the three ADCs, so it sets
the block bit FaultStrobe and leaves the channels healthy.

A count judges its limit on the level before a clear and then restarts from the event of the same
cycle. This keeps the rule that a clear meeting a set leaves the bit set, and it lets a channel
that you have cleared return to the vote with an empty count. A clear reaches a count only while
its fault bit is set, so clearing the whole word does not empty counts that are still below their
limits. The leak runs from a free-running
bit-period divider, so the leak steps fall at fixed cycles after reset whatever the events do.
The leak counter numbers the bit period in progress from 1 and is compared with ``leak_period``
in the tick cycle itself, so a period that you change in that cycle already decides its leak.
``make unit-monitor_leak_raise`` changes the period in the tick cycle and in the cycle before it.

A window result that stays set and a saturated strobe count give no new event, so a clear alone
would leave such a cause unreported for as long as it lasts. The monitor therefore fires FaultAdc
or FaultStrobe again in the cycle of its clear when the cause was present in the cycle before. It
reads the cause from the registers that already hold the last status for the edge detection, and
the clear then meets a firing, so the fault word needs no rule of its own for it.

Passage evaluation
------------------

The passage check waits 64 cycles after ``passage_active_i`` falls, because the last compensated
exit event reaches the monitor a few cycles after the fusion closes the passage. It then compares
the three pairs of entry stamps and the three pairs of exit stamps. Each 64-bit difference is
split into halves. The first cycle registers the low half with its borrow and the high half
without it, and the second cycle folds the borrow into the range test, which accepts a high half
of zero with a low half up to the limit, or a high half of all ones with a low half of at least
2^32 minus the limit. The third cycle blames the channels. The stamps are taken as they arrive,
so a new passage that starts during the evaluation keeps its own stamps.

With three stamps, a single outlier disagrees with both others and is the only channel blamed.
When the disagreements form a chain (the first and the last channel too far apart, each within
the limit of the middle one), no channel disagrees with all others, and both ends are blamed. With
two stamps that disagree there is no majority, so both channels are blamed, and the safe state
follows because fewer than two channels remain healthy.

Watchdog and overdue timer
--------------------------

The watchdog watches the stream at the block's own ports. It tracks the first word of each record
to know whether the record is a telegram, and it restarts on the TLAST handshake of a telegram
record. Records dropped at a full buffer and records held back by a host that does not take them
both leave the timer running, so both trip it. Passage and self-test records do not restart it.

A passage at 400 km/h lasts 9 ms, which is longer than the reset watchdog time of 6.1 ms but can
be shorter than a watchdog time that you configure. The timer therefore keeps running after the passage ends for as long as no
telegram record has ended since the passage opened, and an expiry after the end fires once and
stops it. A dead telegram path is then reported at any speed.

The overdue timer stands still while a passage is active, because no self-test can start then,
and a train standing over a transponder would otherwise raise FaultOverdue.

Both timers count a 10-bit phase within the bit period and a whole-bit count. A timer expires on a
bit-period boundary when the whole-bit count has reached its limit, and the greater-or-equal test
means that a limit lowered below the elapsed time expires at the next boundary instead of never.
An expiry restarts the timer, so a fault that you clear while its cause persists sets again one
period later.

Reset
-----

``safe_state_o`` comes from a flop that reset sets, so the output requests the safe state while
the block is held in reset and in the first cycle after it. From the second cycle it follows the
fault word and the health count. The fault word, the counts, the self-test runs, the passage
flags and both timers are cleared by reset.

Verification
------------

``make unit-monitor`` runs ``dv/unit/monitor``, whose transaction-level model is written from the
interface specification alone. It checks the fault word, health, safe state, levels and
``ev_fault`` in every cycle against the model, with directed sections for reset, each rule and its
latency, the self-test runs, the watchdog, the passage checks, a clear meeting a set and a clear
while the cause persists, followed by random event streams under changing configurations.
``make unit-monitor_stamp`` runs the stamp count alone, with expected values worked out from the
specification and compared with the model as well: the limit and FaultStamp, the health and safe
state latencies, rejected groups, two channels blamed at once, limit 0 with a saturated level,
self-test records, the leak on good telegrams and a clear swept across the update cycle.

The model has no field for combined copies. The testbench therefore hands it a channel whose
combined copy differs from the accepted telegram as a channel that is no member, which gives the
same outcome under the specification (no content fault and no good telegram). The directed section
for combined copies checks the fault word and the levels against values worked out from the
specification, and the random streams add combined copies and conflicts from a generator of their
own, so the other inputs follow the same stream as before. ``make unit-monitor_overdue_raise``
raises and lowers ``overdue_time`` in the cycle in which the timer would expire, and
``make unit-monitor_watchdog_raise`` changes ``watchdog_time`` in the cycle of an expiry and in
the cycle of its firing, zero included.

Synthesis
---------

Synthesis of the monitor alone (``make synth-unit UNIT=monitor``) gives 6,092 cells,
1,261 registers and a setup slack of +341.7 ps at the slow corner with ideal clocks (+482 ps with
the layout estimate) on the current RTL. ``make pnr-unit UNIT=monitor`` routes the unit with
positive setup and hold slack at both corners and proves the routed netlist equal to the RTL.
Both runs are listed in Synthesis and layout. These figures are from before the timer change
below. The watchdog timer registers its limit compare on the next count, because the
specification times its expiry one cycle before its firing. The overdue timer compares its count
with the limit as it arrives, in the cycle of the firing, as the specification states, and that
compare starts from a register, so the configured limit does not sit behind the count's increment.
