Formal proofs
=============

The formal proofs cover the parts of the design where a rare collision of
requests decides the result and random simulation reaches the collision only
by chance. Each proof wraps one module in a small harness that drives free
inputs, keeps its own reference state and asserts the claim with immediate
assertions. SymbiYosys runs the proofs with ``read_slang`` as the front end.
``make formal`` runs every proof, prints one line per proof in a fixed
order and exits non-zero when any proof is not proven. A proof of a claim
that the design is known to break is listed as refuted. It is reported as a
known failure while the engine finds a counterexample, and fails the run
once it finds none, so that it is looked at again when the design changes.
Each proof is a make target of its own, so ``make -j4 formal`` runs four at
a time. Logs and traces go to ``build/formal/<name>``.

Results
-------

The table lists the result of the last run of each proof. A proof marked
unbounded holds in every reachable state. A bounded proof holds for the stated
number of cycles after reset and says nothing beyond them.

====================  =====================================  ================  ===============  ==========
Proof                 Size                                   Engine            Kind             Result
====================  =====================================  ================  ===============  ==========
store_forward         2 banks, 2 connections a bank, write   abc pdr           unbounded        proven
                      stage 3, 3 operation types, 1 bit,
                      1-bit bounds
store_forward_mixed   2 banks, 2 connections a bank, write   smtbmc yices      bounded, 20      no failure
                      stage 4, 4 operation types, 2 data                       cycles
                      bits, 2-bit bounds, zero kept
skid                  3 data bits                            abc pdr           unbounded        proven
fifo                  DEPTH 4, 4 data bits                   abc pdr           unbounded        proven
fifo_depth3           DEPTH 3, 4 data bits                   abc pdr           unbounded        proven
out                   DEPTH 2, 4 sources                     abc pdr           unbounded        proven
calendar              2 connections, 8 fine and 4 coarse     abc bmc3          bounded, 64      no failure
                      slots, 2 classes, time at the clock                      cycles
calendar_bound        as calendar, release bound only        abc bmc3          bounded, 88      no failure
                                                                               cycles
timer_wheel           2 connections, 16 slots, time at the   abc bmc3          bounded, 120     no failure
                      clock                                                    cycles
store_issue           8 connections, maintenance operation   abc bmc3          bounded, 30      no failure
                      kept by feedback                                         cycles
store_issue_command   as store_issue, command and timeout    abc bmc3          bounded, 30      no failure
                      operation issue                                          cycles
store_issue_feedback  as store_issue, feedback bound         abc bmc3          bounded, 30      no failure
                                                                               cycles
store_issue_grant     as store_issue, grant work bound       abc bmc3          bounded, 30      no failure
                                                                               cycles
store_issue_latency   as store_issue, 12-cycle feedback      abc bmc3          bounded, 30      no failure
                      bound                                                    cycles
====================  =====================================  ================  ===============  ==========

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
tracked item, whose identity is a free input in the first cycle and held
from then on, so that a proof holds for every item. A small monitor follows
the item's insert, its release and its removal, and counts the cycles it
waits. Every claim is an immediate assertion of one expression on the
monitor's registers, so a bound is a comparison of a counter. Reset is the
first cycle of the harness rather than an assumption on an input, and time
follows a fixed line, so that every reset register and the time are
constants in each cycle of the unrolled model, which the bounded engine
uses to simplify it.

All three proofs are bounded. ``abc bmc3`` checks them on the bit-level
model after ``flatten`` and ``techmap``, where ``setundef -anyseq`` turns the
undefined values of out-of-range selects into free inputs, which can only
add behaviours. Each proof states its depth, that is the number of cycles
after reset it covers, and says nothing beyond it.

Pacing calendar
---------------

The harness ``lcc_calendar_proof`` drives ``lcc_calendar`` with
``NUM_CONN`` 2, so 4 nodes, 8 fine slots and 4 coarse slots. A fine slot is
still 16 ns, so a coarse slot is 2 fine slots, or 32 ns, the fine wheel spans
128 ns and the coarse wheel 128 ns more, and nodes further ahead go to the
overflow list. Every array has the flip-flop form of ``lcc_ram_1r1w`` at
this size and starts with arbitrary contents.

Each cycle the harness may insert any node it does not hold, in class 0 or 1,
at the present time plus a free signed offset of 11 bits, so within 1,024 ns
either side of the present, which reaches the due list, both wheels and the
overflow list. It may pop any class whose ``ready_nonempty`` bit is high.
LEAD is 64 ns. On the steady time line time advances by 3, 2, 2, 2 and 2 ns
in turn, as at a 2.2 ns clock. On the jump time line it also steps forward by
96 ns in every eighth cycle once ``init_done`` is high, so it passes the fine
wheel in about ten cycles.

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
                           released meanwhile (steady time line only)
popped in order            a pop of the tracked node finds it released, of the
                           popped class, with no node of its class ahead of it
ready flags                ``ready_nonempty[c]`` is high exactly when class c
                           holds a released node that is not yet popped
node count                 ``node_count`` equals the nodes held
=========================  =====================================================

A node waits from the later of its insert and the first cycle in which
``now_ns + LEAD`` reaches the start of its slot. Checking the bound in every
waiting cycle, not only at the release, is what makes a lost node fail the
proof. The first insert is accepted in cycle 34, so a lost node can first
break the bound in cycle 83.

``make formal`` runs two tasks of ``calendar.sby``.

==============  ===========  ==================  =====  ==============================
Proof           Time line    Claims              Depth  Covers
==============  ===========  ==================  =====  ==============================
calendar        steady       all                 64     releases up to cycle 63, 29
                                                        cycles after the first insert
calendar_bound  steady       never lost          88     the bound of nodes due by
                                                        cycle 38
==============  ===========  ==================  =====  ==============================

Both passed, ``calendar`` in 297 s, of which 74 s of processor time, on a
machine with a load of about 35 from other work, and ``calendar_bound`` in
174 s, of which 98 s of processor time. A turn of the fine wheel takes 58 cycles at
this size and 2.2 ns a cycle, a node inserted beyond the fine wheel falls
due about 50 cycles after its insert, and one on the overflow list about
100 cycles after. So the two depths reach neither a whole wheel turn nor a
release through the cascade or the overflow list, and the claims are shown
for nodes placed straight in the fine wheel only. The bounded engine spent over
seven minutes of processor time on cycle 89 of ``calendar_bound`` without
closing it, and the release claims ran into the same wall near cycle 66, so
deeper runs do not fit the time budget of ``make formal``. An unbounded
proof was not tried.

The tasks ``jump``, ``reach_coarse`` and ``reach_overflow`` of
``calendar.sby`` step time forward by 96 ns every eighth cycle, which brings
nodes beyond the fine wheel and on the overflow list due within a few
dozen cycles. The reachability tasks claim that no node inserted to a coarse
slot or to the overflow list is ever released, so that a failing trace
would show the first release through the cascade and the rescan. None of
them was run to completion, so they are not part of ``make formal`` and
the cascade and the overflow list remain covered by simulation only.

Two altered copies of the calendar in a scratch tree show that the proofs
fail where they should.

=================================================  =====================================
Copy                                               Result
=================================================  =====================================
drain takes a fine slot as due two slots early     ``calendar`` fails at step 50, a
(``drain_limit`` plus 2)                           release of a node that is not held
drain drops the first direct sub-list of each      ``calendar_bound`` fails at step 83,
slot it loads                                      the first cycle in which a lost node
                                                   can break the bound
=================================================  =====================================

A copy that drops the second direct sub-list in place of the first passed
``calendar_bound`` up to step 84, where the run was stopped. Its lost node
shares a slot with a node that is released, which raises the lost node's
bound to 54 cycles, so it can first break the bound in cycle 90, beyond the
depth.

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
of the present tick plus a free signed offset of 7 bits, and may take the
fire port's node or not. The steady time line runs at 2.2 ns a cycle from
80 ns before the start of a tick, so that the nodes inserted in the first
cycles after ``init_done`` fall due together in cycle 36. The jump time line
also steps forward by 3 ticks in every eighth cycle once ``init_done`` is
high. The append to the fire list is taken from ``release_valid`` and
``release_node`` in ``lcc_timer_wheel``, the wires between the drain and
the fire list.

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
                           appended meanwhile (steady time line only)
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
and never drops a node. A stale node is dropped by the timeout operation
(step 0 of the specification's Timeout operation), which this proof does
not cover.

``timer_wheel`` runs the steady time line to 120 cycles. It passed in 269 s,
of which 136 s of processor time. The
nodes inserted in cycles 34 and 35 fall due in cycle 36, so the depth covers
their whole life, appends and fires included, up to the bound of 48 plus 6
for each of the other three nodes. A node inserted from cycle 36 on falls
due at the next tick, 465 cycles later, so for those the proof shows only
that nothing is appended early, twice or out of order. The overflow list,
the rescan and a turn of the wheel are reached only with time steps, in the
tasks ``jump`` and ``reach_overflow`` of ``timer_wheel.sby``, which were not
run to completion and are not part of ``make formal``. With a start 100 ns
before the tick, so that nodes inserted up to cycle 45 fall due together,
the engine had not passed cycle 79 after more than five minutes of
processor time.

A copy of the wheel that places a node whose tick is at or before the present
in the present tick, in place of the next one, failed ``timer_wheel`` at
step 57 on the claim that nothing is appended before its tick.

Store issue
-----------

The harness ``lcc_store_issue_proof`` drives ``lcc_store_issue`` with
``NUM_CONN`` 8, so two connections in each of the four banks, and free
clients that keep the protocols of the blocks that drive it in
``lcc_conn_store`` and ``lcc_top``. Arrivals and releases are free streams.
Feedback comes through a copy of the intake skid buffer of ``lcc_top``,
which gives ``s_fb_behind``. A command and a timeout operation stay pending
with their connection until they issue, as in ``lcc_store_maint`` and
``lcc_store_timeout``. A SCRUB of each bank keeps its connection, turns
urgent after 32 cycles and is dropped after 64, as in ``lcc_scrub_walk``.
The credits, ``insert_free`` and the timeout operation's credit are free.

The harness asserts the starvation bounds of the specification's Ordering
section for feedback, grant work and the maintenance client, and the
12-cycle feedback bound. They are about decisions that the ports do not
show, so the harness reads six of them inside the module. From ``u_pick``
it reads which feedback candidates are valid (``fb_valid``) and could issue
(``fb_ok``) and their numbers (``fb_sequence``), whether the chosen
maintenance operation could take its bank (``m_ok``, with ``m_takes_fb`` of
the issue stage), and which banks grant work needs and feedback wants
(``grant_needs`` and ``fb_wants``). From ``u_maint`` it reads whether the
command and the timeout operation could issue (``cmd_ok`` and ``tmo_ok``).
Whether an operation then issued is taken from the issue ports in the next
cycle. The tracked feedback record is given by its number in
``s_axis_fb`` handshake order, which the module carries as
``fb_issue_sequence``. A record is held when it is valid at issue and
cannot issue, here for want of insert credit, since commands and timeout
operations hold feedback only after 64 cycles. Each claim is an immediate
assertion of one expression. The timeout wait and SCRUB bounds of the
harness for the earlier issue stage are not restated.

==================  ==========================================================
Claim               Assertion
==================  ==========================================================
feedback            when the oldest record that could issue does not issue in
                    the next cycle, the tracked record has not lost its bank
                    before
latency             the tracked record issues at most 4 cycles after its
                    ``s_axis_fb`` handshake, so that its window update comes
                    at most 12 cycles after it, unless a held record no
                    younger than it issued since the handshake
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

Each of ``store_issue_feedback``, ``store_issue_latency``, ``store_issue``
(maintenance kept), ``store_issue_command`` and ``store_issue_grant`` passed
to 30 cycles, in 172 s, 174 s, 63 s, 64 s and 85 s, run side by side on a
shared machine.

The three bounds other than the feedback bound were refuted on the earlier
issue stage, with counterexamples at steps 8, 8 and 7.

* Maintenance kept and command issue. A record held for want of insert
  credit let a second one in, so that when the credit came back, feedback
  for bank 0 came as a stream in which each record had a younger one
  behind it, in the feedback queue, on ``s_fb`` or in the second entry of
  the intake skid, and kept its bank. A command was kept from bank 0 in
  three picks in a row, and could issue in five cycles in a row. Those
  records had waited behind a held record, so the 12-cycle bound does not
  hold for them, and now they are excused and no longer make a record
  keep its bank. In a stream without held records the earlier argument
  holds: the record that lost its bank keeps it once, the next one keeps
  it while the one after it waits in the skid, and that one is alone.
* Grant work. A feedback record did not yield its bank when the head of
  the bank's arrival or release queue had the record's entry. That check
  read the head whether or not the queue held an entry, and in the second
  conflict the arrival queue was empty and its stale head had the record's
  entry. In the third the queued arrival was of the record's own
  connection. The check is gone: the order of feedback and grant work of
  one connection is free within the window of the Ordering section, so
  nothing needed it.

The grant work claim counted the conflicts on a bank whether or not other
cycles came between them. Counted that way it does not hold under these
rules. A copy of the harness that counts so, with no command, no timeout
operation, no SCRUB and insert credit always there, failed at step 12:
grant work got bank 0 in cycle 5, lost it in cycle 6 to the record that had
given it up and in cycle 7 to a record with another in the skid behind it,
and after conflicts on bank 1 in cycles 8 to 10, where a record gave bank 1
up, the next record for bank 0 again had one behind it in cycle 11. A loss
on any bank leaves the records behind it bunched, and the conflicts on
another bank can fall on such records. A rule that let such a record give
its bank up would pass its wait on to the record behind it, which would
then reach the 12-cycle bound and keep its bank in turn. The claim and the
specification now count the cycles in a row in which grant work needs the
bank and feedback wants it, and a cycle in which a maintenance operation
takes the bank is not one of them.

Two copies of ``lcc_issue_pick`` show the proofs to be sharp. In one a
record that has waited at issue no longer keeps its bank, and
``store_issue_feedback`` failed at step 6. In the other a record gives its
bank up whatever record waits behind it, and ``store_issue_latency`` failed
at step 10, on a record issued more than 4 cycles after its handshake.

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
                                    which lcc_calendar_checker asserts, with the
                                    release bound only in steady operation
lcc_timer_wheel_formal_checker      every timer wheel claim above, with the append
                                    bound only in steady operation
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
wheel and store issue checkers are bound only where their define is set,
in ``formal_timer_wheel_bound``, ``_random``, ``_overflow`` and ``_reopen``,
which run the timer wheel unit tests, and in ``formal_store_issue``,
``_timers``, ``_scrub`` and ``_takes``, which run the store, SCRUB and
maintenance take unit tests, with the feedback and latency bounds.
``formal_store_issue_bounds`` and ``formal_store_issue_takes_bounds``, which
were ``formal_store_issue_refuted`` and ``formal_store_issue_takes_refuted``
and keep their stimulus, check the maintenance, command and grant work
bounds.
