Formal proofs
=============

The formal proofs cover the parts of the design where a rare collision of
requests decides the result and random simulation reaches the collision only
by chance. Each proof wraps one module in a small harness that drives free
inputs, keeps its own reference state and asserts the claim with immediate
assertions. SymbiYosys runs the proofs with ``read_slang`` as the front end.
``make formal`` runs every proof but the long ones, prints one line per
proof in a fixed order and exits non-zero when any proof is not proven. An
engine that stops undecided, or is stopped after its time limit of ten
minutes, fails the proof. The proofs that need more processor time than CI
gives ``make formal`` run in ``make formal-long`` instead, with a limit of
an hour each. A proof of a claim
that the design is known to break is listed as refuted. It is reported as a
known failure while the engine finds a counterexample, and fails the run
once it finds none, so that it is looked at again when the design changes.
A proof on a copy with a planted fault passes only when the engine finds a
counterexample.
Each proof is a make target of its own, so ``make -j4 formal`` runs four at
a time. Logs and traces go to ``build/formal/<name>``.

Results
-------

The table lists the result of the last run of each proof, in ``make
formal`` or, where the size says so, ``make formal-long``. A proof marked
unbounded holds in every reachable state. A bounded proof holds for the stated
number of cycles after reset, its depth, and says nothing beyond them. The
time is the wall time that make reports, on a machine with a load of about
20 from other work, and the processor time that SymbiYosys reports. The
proofs of ``make formal`` took 689 s of processor time in all, of which the
three added with the shared monitor, ``calendar_lost``, ``calendar_planted``
and ``store_timeout_stale``, took 192 s. The store issue rows come from a
later run of the whole of ``make formal`` with two jobs at a load of about
6, which took 426 s of processor time by ``/usr/bin/time`` and 241 s of
wall time. In that run the nine store issue proofs took 134 s of processor
time. The five bounded proofs that the first five of them replace took
128 s, run one after the other beside an earlier run.

============================  ====================================  =============  ==========  ==========  ========================  ====================
Proof                         Size                                  Engine         Kind        Depth       Result                    Time
============================  ====================================  =============  ==========  ==========  ========================  ====================
store_forward                 2 banks, 2 connections a bank, write  abc pdr        unbounded               proven                    106 s, 49 s
                              stage 3, 3 operation types, 1 bit,                                                                     processor
                              1-bit bounds
store_forward_mixed           2 banks, 2 connections a bank, write  smtbmc yices   bounded     20          no failure                12 s, 7 s processor
                              stage 4, 4 operation types, 2 data
                              bits, 2-bit bounds, zero kept
skid                          3 data bits                           abc pdr        unbounded               proven                    1 s, 0 s processor
fifo                          DEPTH 4, 4 data bits                  abc pdr        unbounded               proven                    3 s, 1 s processor
fifo_depth3                   DEPTH 3, 4 data bits                  abc pdr        unbounded               proven                    4 s, 1 s processor
out                           DEPTH 2, 4 sources                    abc pdr        unbounded               proven                    52 s, 25 s processor
calendar                      4 nodes, 8 fine and 4 coarse slots,   abc bmc3       bounded     64          no failure                120 s, 68 s
                              2 classes, time at the clock                                                                           processor
calendar_lost                 2 nodes, as calendar, inserts in 2    abc bmc3       bounded     100         no failure                192 s, 106 s
                              cycles, no pops                                                                                        processor
calendar_planted              as calendar_lost, drain dropping the  abc bmc3       planted     100         caught at step 90         150 s, 78 s
                              second sub-list                                                                                        processor
timer_wheel                   4 nodes, 16 slots, time at the clock  abc bmc3       bounded     120         no failure                353 s, 174 s
                                                                                                                                     processor
store_timeout_stale           8 connections, 2 paths, 16 wheel      smtbmc yices   unbounded   10, k-      proven                    20 s, 8 s processor
                              slots                                                            induction
store_issue                   8 connections, maintenance operation  abc bmc3       bounded     30          no failure                7 s, 8 s processor
                              kept by feedback
store_issue_command           as store_issue, command and timeout   smtbmc yices   unbounded   10, k-      proven                    13 s, 14 s
                              operation issue                                                  induction                             processor
store_issue_feedback          as store_issue, feedback bound        smtbmc yices   unbounded   5, k-       proven                    9 s, 10 s processor
                                                                                               induction
store_issue_feedback_16       16 connections, feedback bound        smtbmc yices   unbounded   5, k-       proven                    10 s, 11 s
                                                                                               induction                             processor
store_issue_grant             as store_issue, grant work bound      abc bmc3       bounded     30          no failure                12 s, 13 s processor
store_issue_latency           as store_issue, 12-cycle feedback     abc bmc3       bounded     30          no failure                12 s, 12 s processor
                              bound
store_issue_16                16 connections, maintenance kept by   abc bmc3       bounded     30          no failure                7 s, 8 s processor
                              feedback
store_issue_command_16        16 connections, command and timeout   abc bmc3       bounded     30          no failure                7 s, 8 s processor
                              operation issue
store_issue_grant_16          16 connections, grant work bound      abc bmc3       bounded     30          no failure                14 s, 15 s processor
calendar_bound                as calendar, release bound only,      abc bmc3       bounded     88          no failure                892 s, 601 s
                              make formal-long                                                                                       processor
calendar_turn                 2 nodes, time at 5 ns a cycle, make   abc bmc3       bounded     115         no failure                775 s, 362 s
                              formal-long                                                                                            processor
timer_wheel_turn              2 nodes, time at a tick a cycle,      abc bmc3       bounded     115         no failure                367 s, 263 s
                              make formal-long                                                                                       processor
============================  ====================================  =============  ==========  ==========  ========================  ====================

The output merge was also proven once at DEPTH 4 in 145 s. That run is not
part of ``make formal`` because of its time. The mixed forwarding
configuration did not close with abc pdr within 500 s, nor with k-induction
at depth 12, whose induction step fails on unreachable slot contents. It is
therefore run as a bounded check.

Store forwarding
----------------

The harness ``lcc_store_forward_proof`` models the operation pipeline of one
field group. Each cycle every operation type may issue one operation with a
free bank, connection, write choice and data value. Two operations never
issue to the same bank in one cycle. Each type has a read stage and a write
stage, either of which may be absent, and the harness drives the module's
push and search ports from the operation at that stage. The read data of the
bank array comes from a model of ``lcc_ram_1r1w`` that is written by the
module's write port, read at issue and returns the old value when a read and
a write of one entry meet.

The reference is a single-port array with one value per connection. An
operation reads it at issue and a writing operation writes its data into it
at issue, so the array holds every connection's value in issue order. The
claim is that the value the module hands to each reader at its read stage
equals the value the reader saw in the reference at issue. The claim covers
both the value forwarded from the youngest older writer in flight and the
value read from the bank array when no writer is in flight.

The issue holds of the store are the only assumption on the operations. A
reader does not issue while an older operation of its connection would push
its value after the reader searches the slots.

===========  ===========================  ==============================
Type         store_forward stages         store_forward_mixed stages
===========  ===========================  ==============================
0            writes at 1, like CMD        writes at 1, like CMD
1            reads at 1, writes at 2      reads at 1, writes at 3, like
                                          REL on the queue groups
2            reads at 1, writes at 1      reads at 1, writes at 1, like
                                          ENQ on the queue groups
3                                         reads at 2, writes at 2
===========  ===========================  ==============================

This rule gives exactly the holds listed in the store document, section Issue
holds, for the field groups that forward between operation types.

Each operation also draws its own low and high bound at issue, as an
operation takes them from its own class profile, and the proof claims that
the bounded field the module hands to the reader equals the reference value
bounded by the reader's bounds. A writer's bounds play no part, so the proof
covers readers and writers that sampled different profile selections. The
mixed configuration keeps a zero field at zero, as the srtt bound does, and
the small one bounds every value, as the cwnd and pace bounds do.

Three altered copies of the module in ``build/formal`` showed that the
harness fails where it should. A search window that stops one stage short of
the write stage failed at cycle 5, and a search that prefers the oldest slot
over the youngest failed at cycle 4. A copy whose bounded field always came
from the array value rather than from the slot that matched failed the mixed
configuration at step 3.

Skid buffer and FIFO
--------------------

The harnesses ``lcc_skid_proof`` and ``lcc_fifo_proof`` drive every accepted
input with the number of its transfer and count the outputs. The claims are
these.

* The number of held records never exceeds the capacity, 2 for the skid
  buffer and DEPTH for the FIFO, and ``count`` of the FIFO equals it.
* ``m_valid`` is high exactly when a record is held.
* ``m_data`` always shows the number of the oldest record not yet delivered,
  so no record is lost, repeated or reordered.
* The FIFO's ``s_ready`` is high exactly when it is not full, from the second
  cycle after reset.
* ``s_ready`` has no combinational path from ``m_ready``. This is checked on
  the netlist with a Yosys selection of the input cone of ``s_ready`` that
  stops at flip-flops, and the proof stops with an error when the cone holds
  ``m_ready``.

A copy of the skid buffer with ``m_ready`` added to ``s_ready`` was stopped
by the netlist check.

The DEPTH 3 proof first failed: the pointers wrapped at the next power of
two, so after three pushes, one pop and one more push the fourth record was
written at pointer 3, which has no entry. The pointers now wrap at the last
entry, and the proof holds at DEPTH 3 and DEPTH 4.

Output merge credits
--------------------

The harness ``lcc_out_proof`` tags every record with its source and its
number within the source. Sources 1 to 3 reserve only while ``credit_ok`` is
high and push or cancel only reservations made in an earlier cycle. Source 0
reserves and pushes in one cycle through ``s0_valid`` and ``s0_ready``. The
claims are these.

* For every source, open reservations plus records held in the source's
  buffer never exceed DEPTH. The record in the output register has left the
  buffer and is not counted.
* Every record on ``m_data`` is the oldest undelivered record of its source.

A copy of the merge that grants a credit when the count reaches DEPTH failed
at cycle 8.

Tracked nodes and bounds
------------------------

The proofs of the pacing calendar, the timer wheel and the store's issue
logic claim that something happens within a bound. Each harness follows one
tracked item chosen by a free input, so that a proof holds for every item.
The calendar and timer wheel harnesses take its identity in the first cycle
and hold it from then on, and the store issue harness takes the feedback
record whose handshake falls in the first cycle in which its input is
high. Every claim is an
immediate assertion of one expression, so a bound is a comparison of a
counter. Reset is the first cycle of the harness rather than an assumption
on an input, and time follows a fixed line, so that every reset register
and the time are constants in each cycle of the unrolled model, which the
bounded engine uses to simplify it.

The calendar and timer wheel harnesses and their simulation checkers follow
the tracked node with one monitor, ``lcc_tracked_node`` in
``dv/checkers/lcc_tracked_node.svh``. It is told of the node's insert, with
its due time and a tag, of its release to its list, of other releases, and
of takes from the list, and keeps these registers.

==============  ==============================================================
Register        Meaning
==============  ==============================================================
held            inserted and not yet taken from its list
released        on its list
waiting         due, or inserted due, and not yet released
bounded         held to the bound, cleared by any cycle of unsteady time
                while held and not released
due_time        the due time of the insert, the slot or the tick
tag             the class of the insert
wait_count      cycles waited, from the later of the insert and the due time
between         other nodes released while it waited
ahead           nodes ahead of it on its list
==============  ==============================================================

Its output ``within_bound`` is low only when a bounded node has waited more
than 48 cycles plus 6 for each node in ``between``, the release bound of the
calendar and the append bound of the timer wheel. The harness names the
tracked node with its free input. A checker follows the first node inserted
while the monitor holds none, so that it follows one node after another
through a test.

All calendar and timer wheel proofs are bounded. ``abc bmc3`` checks them on
the bit-level model after ``flatten`` and ``techmap``, where ``setundef
-anyseq`` turns the undefined values of out-of-range selects into free
inputs, which can only add behaviours. Each proof states its depth, that is
the number of cycles after reset it covers, and says nothing beyond it.
The calendar's claim that a node is released once, and only after its
insert, was tried by k-induction with ``smtbmc yices`` at the size of
``calendar_lost``. The induction step failed at depth 10, after 25 s of
processor time, from a state in which the drain releases the tracked node
while the harness holds it as never inserted, so the slot lists and the
drain held a node that no insert put there. Excluding such states needs
invariants over the slot heads, the link array and the drain's stages, and
their 60-bit slot and 64-bit time registers would need invariants tying
every pointer to the time. The harnesses do not state them, and the timer
wheel was not tried.

Pacing calendar
---------------

The harness ``lcc_calendar_proof`` drives ``lcc_calendar`` with 8 fine slots
and 4 coarse slots, and ``NUM_CONN`` 2 or 1, so 4 or 2 nodes. A fine slot is
still 16 ns, so a coarse slot is 2 fine slots, or 32 ns, the fine wheel spans
128 ns and the coarse wheel 128 ns more, and nodes further ahead go to the
overflow list. Every array has the flip-flop form of ``lcc_ram_1r1w`` at this
size and starts with arbitrary contents. LEAD is 64 ns.

Each cycle the harness may insert any node it does not hold, in class 0 or
1, at the present time plus a free signed offset, and may pop any class
whose ``ready_nonempty`` bit is high. These are the guarantees of the
calendar's user, the store, which inserts a node only while the calendar
does not hold it, within 2^31 ns of the present, and pops only a class that
is not empty. The offset, the time line, the window of cycles in which
inserts are taken and whether pops are made are parameters of the harness.

=============  ===========================================================
Parameter      Meaning
=============  ===========================================================
OFFSET_BITS    width of the signed insert offset, in ns or, with
               SLOT_OFFSETS, in whole 16 ns slots
STEP_NS        time advances by this many ns a cycle, or, at 0, by 3, 2, 2,
               2 and 2 ns in turn, as at a 2.2 ns clock
INSERT_WINDOW  inserts are taken in the first this many cycles after
               ``init_done`` rises
POPS           at 0 nothing is popped, so every node is inserted at most
               once
=============  ===========================================================

The release is the append to a ready list. The block has no port for it, so
the harness takes ``release_valid``, ``release_node`` and ``release_class``,
the wires between the drain and the ready lists in ``lcc_calendar``. The
reachability tasks also read the destination of the tracked node's insert
from the last stage of the insert pipeline. Nothing else inside the block is
named, and in particular no array.

=========================  =====================================================
Claim                      Assertion
=========================  =====================================================
released once, only after  at a release of the tracked node it is held and not
an insert                  yet released
in its class               the release carries the class of the insert
never before drain time    at the release, ``now_ns + LEAD`` has reached the
                           start of the node's slot
never lost                 in every cycle in which the node waits, it has
                           waited at most 48 cycles plus 6 for each other node
                           released meanwhile
popped in order            a pop of the tracked node finds it released, of the
                           popped class, with no node of its class ahead of it
ready flags                ``ready_nonempty[c]`` is high exactly when class c
                           holds a released node that is not yet popped
node count                 ``node_count`` equals the nodes held
=========================  =====================================================

A node waits from the later of its insert and the first cycle in which
``now_ns + LEAD`` reaches the start of its slot. Checking the bound in every
waiting cycle, not only at the release, is what makes a lost node fail the
proof, since a node that is never released fails in the first cycle after
its bound. The first insert is accepted in cycle 34, so a lost node can
first break the bound in cycle 83, and in cycle 89 when it shares its slot
with a node that is released.

==============  ==============================  =========================  =====
Proof           Harness parameters              Claims                     Depth
==============  ==============================  =========================  =====
calendar        4 nodes, clock line, offsets    all                        64
                of 11 bits in ns
calendar_bound  as calendar                     never lost                 88
calendar_lost   2 nodes, clock line, offsets    all but the pop claims     100
                of -8 to 7 slots, inserts in
                the first 2 cycles, no pops
calendar_turn   2 nodes, 5 ns a cycle, offsets  all but the pop claims     115
                of 0 to 15 slots, inserts in
                the first 2 cycles, no pops
==============  ==============================  =========================  =====

``calendar`` covers releases up to cycle 63, 29 cycles after the first
insert, and ``calendar_bound`` the bound of the nodes due by cycle 38.
``calendar_bound`` passed in 98 s of processor time with a monitor of its
own, and in 100 s again in a run of that harness beside the runs listed
here. With the shared monitor, which makes the same claims, the engine had
not passed step 86 when ``make formal`` stopped it after 600 s, on a machine
with a load of about 24, so it now runs in ``make formal-long``, where it
passed in 892 s, of which 601 s of processor time. A copy
whose bound claim restated the old assertion on the monitor's registers
also slowed down at step 86. At
2.2 ns a cycle a turn of the fine wheel takes 58 cycles, and a node placed
beyond it falls due 50 to 100 cycles after its insert, so these two depths
show the claims only for nodes placed straight in the fine wheel.

``calendar_lost`` inserts both nodes in cycles 34 and 35 at most 8 slots
behind and 7 slots ahead of the present, so each goes to the due list or
one of the first fine slots, and two nodes can share a slot. A node is due
by cycle ``35 + (16 k - 64) / 2.2`` for an offset of k slots, and a node
that is never released breaks its bound of 54 cycles 55 cycles after it is
due. So for the nodes of offsets up to 5 slots, due by cycle 43, the depth
of 100 holds their whole bound, which catches a node that the drain loads
and drops. A node further ahead is held to its bound up to cycle 99. In a
simulation at 5 ns a cycle, nodes 5 to 7 slots ahead went to a coarse slot,
so this proof may also reach the cascade, but no task shows that it does.

``calendar_turn`` makes time run at 5 ns a cycle, faster than the 3 ns of
steady operation, so that the wheels turn within the depth, and still
claims the steady release bound, which is a stronger claim than the
specification makes for that pace. The specification holds the calendar to
the catch-up bound while time runs faster than the clock, which is 4,042
cycles for 2 nodes and far beyond any depth in reach. At 4 ns a cycle and
slower the calendar at this size raises ``init_done`` in cycle 34 and at 6 ns
in cycle 58. At 8 ns it had not raised it after 120 cycles in a simulation,
since the cascade needs at least five cycles for a coarse slot of 32 ns,
which then passes in four. The depth of 115 is argued from the parameters.

* Time advances by 405 ns between the first insert and the last cycle,
  more than three turns of the coarse wheel of 128 ns, each of which takes
  26 cycles.
* An offset of 4 bits raised by 4 places a node from 4 slots behind to 11
  slots ahead of the present slot. In a simulation of the harness with
  ``yosys sim``, a node inserted in cycle 34 3 slots ahead went to the due
  list, 5 to 7 slots ahead to a coarse slot, and 8 slots or more ahead to
  the overflow list, since the cascade slot has only just caught
  up with the present. A node on the overflow list needs a rescan, which
  sorts it to a slot of the coarse or the fine wheel, and one in a coarse
  slot a cascade. In that simulation a node 5 slots ahead fell due in cycle
  38 and was released in cycle 63, and one 8 slots ahead in cycles 47 and
  63.
* A node inserted in cycle 34 or 35 with an offset of k slots is due by
  cycle ``35 + (16 k - 64) / 5``, so the latest, 11 slots ahead, is due by
  cycle 58, and a node that is never released breaks its bound of 54
  cycles in cycle 113 at the latest, within the depth. Every node of the
  proof thus lives its whole life, insert, wait and release, within the
  depth.

The tasks ``turn_reach_coarse`` and ``turn_reach_overflow`` of
``calendar.sby`` replace the claims with one claim that no node inserted to
a coarse slot, or to the overflow list, is ever released, so that the step
of their counterexample shows the first such release within the depth.
Both failed at step 63, in 56 and 57 s of processor time, so
``calendar_turn`` reaches a release through the cascade and one through the
rescan. They are not part of ``make formal``.

A copy of the drain that drops the second direct sub-list of every slot it
loads, which ``formal/plant_drain.py`` writes to ``build/formal/planted``,
runs as ``calendar_planted``, the configuration of ``calendar_lost``. It
fails at step 90 on the claim that a node is never lost. Its
lost node shares a slot with the node that is released, so it breaks a
bound of 54 cycles. The earlier proofs did not catch this copy, since their
depth ended before that cycle. Two copies altered in a scratch tree before
these proofs were added failed the earlier ones. A drain that takes a fine
slot as due two slots early (``drain_limit`` plus 2) failed ``calendar`` at
step 50, on a release of a node that is not held, and a drain that drops
the first direct sub-list failed ``calendar_bound`` at step 83.

Timer wheel
-----------

The harness ``lcc_timer_wheel_proof`` drives ``lcc_timer_wheel`` with
``NUM_CONN`` 2, so the 4 nodes are the two incarnations of two connections,
and 16 slots. The module keeps its slot count in the localparam ``SLOTS`` of
4,096 and does not pass it to its head tables and occupancy search, so it
cannot be reduced by a parameter. ``formal/reduce_timer_wheel.py`` therefore
writes a copy of ``rtl/lcc_timer_wheel.v`` to ``build/formal/src`` with
``SLOTS`` set to 16, the position and rescan period widths derived from it,
and ``SLOTS`` handed to the two head tables and the search. Each of its
edits must match exactly as often as expected, or the script stops. At 16
slots the rescan starts whenever the drain tick reaches a multiple of 8, and
nodes 16 or more ticks ahead go to the overflow list. At 4,096 slots the
proof did not get past cycle 7 in several minutes.

Each cycle the harness may insert any node it does not hold, with a due tick
of the present tick plus a free signed offset, and may take the fire port's
node or not. The timeout tracker, the wheel's user, inserts a node only
while the wheel does not hold it, and every insert tick within 2^19 ticks
of the present. On the clock line time runs at 2.2 ns a cycle from 80 ns
before the start of a tick, so that the nodes inserted in the first cycles
after ``init_done`` fall due together in cycle 36. With ``STEP_NS`` set it
runs by that many ns a cycle, and ``INSERT_WINDOW`` limits the inserts to
the first cycles after ``init_done``, as for the calendar. The append to the
fire list is taken from ``release_valid`` and ``release_node`` in
``lcc_timer_wheel``, the wires between the drain and the fire list.

=========================  =====================================================
Claim                      Assertion
=========================  =====================================================
appended once after each   at an append of the tracked node it is held and not
insert                     yet appended
never before its tick      at the append, ``now_ns`` has reached the start of
                           the node's due tick, resolved as the specification
                           resolves the insert tick
never lost                 in every cycle in which the node waits, it has
                           waited at most 48 cycles plus 6 for each other node
                           appended meanwhile
fired once, in order       a fire of the tracked node finds it appended, with
                           no node appended before it still on the fire list
fire port held             a node offered and not taken is offered again
fire valid                 ``m_fire_valid`` is high exactly when the fire list
                           holds a node
node count                 ``node_count`` equals the nodes held
=========================  =====================================================

A node waits from the later of its insert and the start of its due tick. Two
incarnations of one connection are two nodes, so the proof covers an old
incarnation held beside the new one. The wheel does not know incarnations
and never drops a node. A stale node is dropped by the timeout operation,
which the store timeout proof below covers.

=================  =====================================  =====
Proof              Harness parameters                     Depth
=================  =====================================  =====
timer_wheel        clock line, offsets of 7 bits in       120
                   ticks
timer_wheel_turn   2 nodes, 1,024 ns a cycle,             115
                   offsets of 0 to 23 ticks, inserts
                   in the first 2 cycles, every fire
                   taken
=================  =====================================  =====

In ``timer_wheel`` the nodes inserted in cycles 34 and 35 fall due in cycle
36, so the depth covers their whole life, appends and fires included, up to
the bound of 48 plus 6 for each of the other three nodes. A node inserted
from cycle 36 on falls due at the next tick, 465 cycles later, so for those
the proof shows only that nothing is appended early, twice or out of order.

``timer_wheel_turn`` moves time by one tick a cycle, so the 16 slots turn
every 16 cycles and the rescan starts every 8. Like ``calendar_turn`` it
claims the steady append bound at a pace the specification does not hold
the wheel to. It has ``NUM_CONN`` 1, so its 2 nodes are the two
incarnations of one connection, and it takes every fire at once, so the
claim that the fire port holds an untaken node is not exercised. The
offset of 5 bits is raised by 8 ticks, and a node whose tick is at or before
the present goes to the next tick, so a node inserted in cycle 34 or 35
falls due from 1 to 23 ticks ahead, by cycle ``35 + k`` for an offset of k
ticks. A node 16 or more ticks ahead goes to the overflow list and returns
through a rescan. With the one other node its bound is 54 cycles, which a
node that is never appended breaks 55 cycles after it is due, by cycle
113 for the latest. So every node lives its whole life within the depth of
115, which takes in nodes on the overflow list, five turns of the wheel
and ten rescans. In a simulation of the harness with ``yosys sim`` a node
inserted in cycle 41 with an offset of 20 ticks fell due in cycle 62 and
was appended in cycle 81. The task ``turn_reach_overflow`` claims that no
node inserted 16 or more ticks ahead is ever appended, so that its
counterexample shows the first such append. It failed at step 68, in 29 s
of processor time, and is not part of ``make formal``.

A copy of the wheel that places a node whose tick is at or before the present
in the present tick, in place of the next one, failed ``timer_wheel`` at
step 57 on the claim that nothing is appended before its tick.

Store timeout
-------------

The timer wheel hands a due node to ``lcc_store_timeout``, which issues a
timeout operation (TMO) for it. Step 0 of the specification's Timeout
operation drops a node whose connection is closed or whose incarnation
differs from the connection's. The node's linked flag is cleared, nothing
else changes, and the node is not put back in the wheel. The harness
``lcc_store_timeout_proof`` drives the whole glue, with its wheel reduced to
16 slots as above and ``NUM_CONN`` 8, 2 paths and 16 requests. The record,
queue, pacing and path row read data, the profiles, the opens' inserts and
the issue are free inputs, and time advances by a free step of up to 8
ticks a cycle. The only rule kept is the issue stage's, which issues an
operation only while one is pending.

The harness reads the issued node from ``pending_node_reg`` at the issue,
since its incarnation bit is on no port, and the record that the operation
reads at its data stage from the read data of its bank. At the result stage
it asserts the claims below for an operation whose record is closed or of
the other incarnation.

=====================  ==========================================================
Claim                  Assertion
=====================  ==========================================================
written back           the record of the node's connection is written
not put back           the wheel's insert is exactly the open's insert that
                       reaches that stage, if any
linked flag cleared    the timer field written equals the one read with the
                       node's linked bit cleared
nothing else changes   the window, the state and linked bits, and the identity
                       written equal those read
no effect              no probe, no schedule, no timeout or probe count and no
                       path timeout
=====================  ==========================================================

``store_timeout_stale`` proves the claims by k-induction with ``smtbmc
yices`` at depth 10, which holds in every reachable state, since the claims
rest only on the operation's pipeline of 6 stages. The harness makes no
assumption, so the proof cannot hold by a contradiction among its inputs,
but it does not show that a stale operation is reached. The tasks
``reach_closed`` and ``reach_incarnation`` claim that no such operation
reaches its result stage, closed or of the other incarnation, so that a
counterexample would show one. A wheel fire needs about 60 cycles, and
``abc bmc3`` spent 82 s on step 54 of ``reach_incarnation`` alone, so
neither was run to completion and neither is part
of ``make formal``.

A copy of ``lcc_timeout_op`` that puts every fired node back in the wheel,
stale or not, fails the induction step of ``store_timeout_stale`` on the
claim that the node is not put back. That result is undecided rather than
a reachable counterexample. The same copy in the top-level harness stopped
``top_timer_close_reopen`` after 9,012 ns, in
``lcc_store_timeout_formal_checker``, on the same claim, which shows that
the test makes stale operations and the checker sees them.

Store issue
-----------

The harness ``lcc_store_issue_proof`` drives ``lcc_store_issue`` with
``NUM_CONN`` 8, so two connections in each of the four banks, or 16, and
free clients that keep the protocols of the blocks that drive it in
``lcc_conn_store`` and ``lcc_top``. Arrivals and releases are free streams.
Feedback comes through a copy of the intake skid buffer of ``lcc_top``,
which gives ``s_fb_behind``. As in ``lcc_top``, ``s_fb_hold`` stops the
``s_axis_fb`` handshake in front of that skid for a cycle, both its ready
and its valid. A command and a timeout operation stay pending with their
connection until they issue, as in ``lcc_store_maint`` and
``lcc_store_timeout``. The marks of the intake (``s_enq_earlier`` and
``intake_earlier``) are free, except that a marked arrival never comes
after an unmarked one while the same command is pending, since the intake
is one queue. A SCRUB of each bank keeps its connection, turns urgent
after 32 cycles and is dropped after 64, as in ``lcc_scrub_walk``. The
credits, ``insert_free`` and the timeout operation's credit are free.

The harness asserts the starvation bounds of the specification's Ordering
section for feedback, grant work and the maintenance client, and the
12-cycle feedback bound. They are about decisions that the ports do not
show, so the claims read a few signals inside the module. Whether an
operation then issued is taken from the issue ports in the next cycle.

========  ===================================================================
Instance  Signals the claims read
========  ===================================================================
u_pick    ``fb_valid``, ``fb_ok``, ``fb_sequence`` and ``fb_data`` of the
          feedback candidates, ``m_ok`` and ``grant_needs``
u_maint   ``cmd_ok`` and ``tmo_ok``
u_issue   ``m_takes_fb``
========  ===================================================================

The banks that feedback wants are those of the candidates in ``fb_ok``,
which the harness works out from ``fb_data``. The invariants below read
registers of ``u_queues``, ``u_maint`` and ``u_pick`` and of the skid copy
besides, the feedback queue, its count, ready, ``fb_queue_lost_reg`` and
the age registers among them. The tracked feedback record
is the one whose ``s_axis_fb`` handshake falls in the first cycle in which
the free input ``track_now`` is high. The harness sets one payload bit of
that record and another of every record whose handshake comes after it.
The store carries these bits without reading them, so the harness knows the
tracked record and the records younger than it wherever they wait. A record
is held when it is valid at issue and cannot issue, for want of insert
credit or behind a command or timeout operation that has waited 64 cycles.
The harness marks a held record no younger than the tracked one by the low
five bits of its number from the cycle it is held until it issues. The
bits tell records apart while no record waits at issue behind 32 younger
ones, so the mark is exact within the depth of the bounded proofs but not
beyond it. Each claim is an immediate assertion of one expression.

==================  ==========================================================
Claim               Assertion
==================  ==========================================================
feedback            when the oldest record that could issue does not issue in
                    the next cycle, the tracked record has not lost its bank
                    before
latency             the tracked record issues at most 4 cycles after its
                    ``s_axis_fb`` handshake, so that its window update comes
                    at most 12 cycles after it, unless a held record no
                    younger than it issued since the handshake or has yet
                    to issue
maintenance kept    a command, timeout operation or urgent SCRUB that could
                    take its bank is kept from it by feedback in at most 2
                    picks in a row
command issue       a command, and a timeout operation while no command can,
                    could issue in at most 4 cycles in a row
grant work          in a cycle in which grant work needs a bank that feedback
                    wants, grant work gets it or the bank was contended in
                    fewer than 2 cycles in a row before without grant work
                    getting it
==================  ==========================================================

An induction step starts from any state in which the assertions held for
the cycles of its depth, and the claims alone allow states that no run
reaches, such as a queue count that disagrees with its pointers. The
harness therefore asserts the invariants below beside the claims, each as
one expression over the registers of the module and the harness. The
unbounded proofs prove them with their claims, and the induction step
takes them as given in the cycles before the one it checks. The bounded
tasks set ``INVARIANTS`` to 0 and leave them out.

==================  ==========================================================
Invariant           Assertion
==================  ==========================================================
client queues       every arrival and release queue holds at most 16 entries,
                    its write pointer leads its read pointer by its count,
                    and ``s_enq_ready`` and ``s_rel_ready`` are high only
                    while every queue has room
candidates          the command and timeout operation candidates of
                    ``u_maint`` are the pending ones, with their connections
command arrivals    a command counts earlier arrivals only while it is the
                    pending one, never more than its bank's queue holds,
                    and every entry of that queue until an unmarked arrival
                    has come, and ``cmd_enq_before`` says whether one of
                    them is of its connection
waits               the waits of the command and the timeout operation stay
                    within 64, and are 0 without a candidate
intake skid         the second entry holds a record only behind a first one,
                    and ``s_ready`` is high only while it is empty
feedback queue      it holds at most 2 records, and ``s_fb_ready`` is high
                    only while it holds at most 1
tracked record      at most one record in the skid and the feedback queue
                    carries the tracked bit, none before the tracked
                    handshake, and once the tracked record has lost its bank
                    it either issues or waits in the feedback queue marked
                    in ``fb_queue_lost_reg``
record ages         the age of every waiting record in the feedback queue,
                    on ``s_fb`` and in the second entry of the skid is at
                    least 1, and no record is older than one ahead of it
==================  ==========================================================

The feedback claim rests on the tracked record invariant, since a record
marked lost keeps its bank. The table at the top of this manual gives the
size, kind, result and time of each proof.

At 8 connections the maintenance kept claim fails its induction step at
depths 5 and 10 and the grant work claim at depth 10, and at 16
connections the command claim fails its step at depth 10, so those proofs
stay bounded. In the
maintenance counterexample at depth 5 a maintenance operation takes bank 2
from two excused feedback records while no other record can issue, which
marks both records lost. Each then keeps bank 2 as the candidate, and the
record after them keeps it in a third pick because a record behind it that
is not excused would otherwise miss its last pick. No run from reset has
been found to reach such a state. A bounded run of the maintenance claim
at 8 connections found no failure to 45 cycles, in 812 s of processor
time, and one of the grant work claim was stopped undecided at 43 cycles
after 900 s. A command holds feedback only after 64 counted cycles, which
is beyond both runs.

Copies of ``lcc_issue_pick`` with a planted fault, written in ``build/``
only, show that the unbounded proofs fail where they should.

=======================================  ========================  ==================
Fault                                    Proof                     Result
=======================================  ========================  ==================
a record that has lost a cycle no        store_issue_feedback      induction step
longer keeps its bank                                              fails, a bounded
                                                                   run fails at step 6
same copy                                store_issue_feedback_16   induction step
                                                                   fails
feedback keeps its bank from every       store_issue_command       base case fails at
maintenance operation                                              step 7, on the
                                                                   timeout operation
=======================================  ========================  ==================

Simulation checkers
-------------------

Each proven claim is restated as concurrent assertions in a bound checker so
that it also runs in simulation. The checkers keep counters of transfers
instead of tags, because simulation data is not numbered. Record order in the
skid buffer, the FIFO and the output merge is left to their existing
checkers, which keep a queue of the records.

==================================  ===============================================
Checker                             Assertions
==================================  ===============================================
lcc_store_forward_formal_checker    every search result equals the push of the
                                    youngest operation that issued before the
                                    reader and at most the write stage before it,
                                    or the stored value when there is none
lcc_skid_formal_checker             held records within 2, valid when holding,
                                    no ready while full and not draining
lcc_fifo_formal_checker             held records within DEPTH, count equals held
                                    records, valid when holding, ready when not
                                    full
lcc_out_formal_checker              reservations plus buffered records within
                                    DEPTH for every source
lcc_calendar_formal_checker         every calendar claim above but the node count,
                                    which lcc_calendar_checker asserts, for every
                                    node, and again for the node that its
                                    lcc_tracked_node follows, with the release
                                    bound only in steady operation
lcc_timer_wheel_formal_checker      every timer wheel claim above, for every node
                                    and for the tracked node, with the append
                                    bound only in steady operation
lcc_store_timeout_formal_checker    every store timeout claim above
lcc_store_issue_formal_checker      the feedback and latency bounds of the
                                    store issue proof, and with
                                    LCC_STORE_ISSUE_BOUNDS the maintenance,
                                    command and grant work bounds instead
==================================  ===============================================

The store forwarding checker is bound to every ``lcc_store_forward``
instance, which are the fifteen field groups in ``lcc_store_record_fields``
and ``lcc_store_queue_fields``. It learns the issue cycle of each push and
read from the port's stage in the module parameters. It does not check the
bank array value when no writer is in flight. With a search window one stage
short in a copy of the module it stopped the store test at cycle 68.

The calendar checker follows each node by its drain time in a map ordered by
slot, and keeps the waiting node nearest its bound first, so that it costs
little per cycle at 16,384 nodes. It treats operation as steady from reset,
and again once the catch-up bound of ``18 * min(4096, N) + 3 * N + 4000``
cycles has passed since time last moved back, moved forward by more than
3 ns in a cycle, or LEAD changed. Only nodes that start waiting in steady
operation, and release before the next such change, are held to the
release bound. With a
drain that drops the second direct sub-list of every slot in a copy of the
calendar, it stopped ``calendar_random`` after 233 cycles.

LEAD may be written at any time, and a node drained under a higher LEAD is
released after LEAD is lowered. The checker therefore counts a node as due,
for its claim that no node is released early, from the first cycle since
its insert in which ``now_ns`` plus the LEAD of that cycle reaches the start
of its slot, and the tracked node's claim takes the monitor's ``waiting``
register in the same way. With a constant LEAD, as in the proofs, this is
the proofs' claim. The release bound still counts from that first cycle.
The unit tests ``calendar_lead_lowered`` and ``calendar_lead_lowered_256``
lower LEAD from between 2,000 and 10,000 ns to 0 and 256 ns while the node
that the monitor follows is due and not yet released, among sixteen paced
connections whose ready lists are popped in about 7 cycles of 8. With the
claims measured from the present LEAD alone, both stopped at that node's
release.

Each of the two checkers also follows one node at a time with the
proofs' monitor, ``lcc_tracked_node``, and restates the proofs' claims on
its registers as concurrent assertions. Its bound is waived, as the
checker's own, for a node that is held through a cycle of unsteady time or
within the catch-up bound after one.

The timer wheel checker follows every node as the calendar checker does,
with a queue of the fire list in append order. The store issue formal
checker keeps the records that have lost their bank, the handshake cycle of
each record and the records held at issue by number, tells handshakes from
the records that appear on ``s_fb`` and ``s_fb_behind``, and reads the same
decisions inside the module as the proof. It reports a feedback record's
loss one cycle after the proof would. Every claim of the store issue proof
is also a concurrent assertion of ``lcc_store_issue_checker``, which every
test that holds the store binds, the latency claim with the same
bookkeeping.

The tests ``formal_skid``, ``formal_fifo``, ``formal_out`` and
``formal_store_forward`` run the existing unit testbenches with these
checkers added. The calendar checker is bound in every ``calendar_`` unit
test, and like every checker in the top-level and system tests. The timer
wheel checker is bound in ``formal_timer_wheel_bound``, ``_random``,
``_overflow`` and ``_reopen``, which run the timer wheel unit tests, and in
the top-level and system tests, and so is the store timeout checker. The
store issue checker is bound only where its define is set, in
``formal_store_issue``,
``_timers``, ``_scrub`` and ``_takes``, which run the store, SCRUB and
maintenance take unit tests, with the feedback and latency bounds.
``formal_store_issue_bounds`` and ``formal_store_issue_takes_bounds``, which
were ``formal_store_issue_refuted`` and ``formal_store_issue_takes_refuted``
and keep their stimulus, check the maintenance, command and grant work
bounds.
