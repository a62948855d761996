Formal proofs
=============

The formal proofs cover the parts of the design where a rare collision of
requests decides the result and random simulation reaches the collision only
by chance. Each proof wraps one module in a small harness that drives free
inputs, keeps its own reference state and asserts the claim with immediate
assertions. SymbiYosys runs the proofs with ``read_slang`` as the front end.
``make formal`` runs every proof, prints one line per proof in a fixed
order and exits non-zero when any proof is not proven. Each proof is a make
target of its own, so ``make -j4 formal`` runs four at a time. Logs and
traces go to ``build/formal/<name>``. Run one at a time, the proofs take
about four minutes in all, three of them for the two calendar proofs.

Results
-------

The table lists the results of the last run of ``make formal``. A proof marked
unbounded holds in every reachable state. A bounded proof holds for the stated
number of cycles after reset and says nothing beyond them.

===================  =====================================  ================  ===============  ==========
Proof                Size                                   Engine            Kind             Result
===================  =====================================  ================  ===============  ==========
store_forward        2 banks, 2 connections a bank, write   abc pdr           unbounded        proven
                     stage 3, 3 operation types, 1 bit,
                     1-bit bounds
store_forward_mixed  2 banks, 2 connections a bank, write   smtbmc yices      bounded, 20      no failure
                     stage 4, 4 operation types, 2 data                       cycles
                     bits, 2-bit bounds, zero kept
skid                 3 data bits                            abc pdr           unbounded        proven
fifo                 DEPTH 4, 4 data bits                   abc pdr           unbounded        proven
fifo_depth3          DEPTH 3, 4 data bits                   abc pdr           unbounded        proven
out                  DEPTH 2, 4 sources                     abc pdr           unbounded        proven
calendar             4 connections, 16 fine and 16 coarse   smtbmc yices      bounded, 58      no failure
                     slots, time at the clock                                 cycles
calendar_jump        as calendar, time also stepping 160    smtbmc yices      bounded, 58      no failure
                     ns every fourth cycle                                    cycles
===================  =====================================  ================  ===============  ==========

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

Pacing calendar conservation
----------------------------

The harness ``lcc_calendar_proof`` drives ``lcc_calendar`` at a reduced size
of 4 connections, so 8 nodes, with 16 fine slots and 16 coarse slots. A fine
slot is still 16 ns, so a coarse slot is 64 ns, the fine wheel spans 256 ns,
the coarse wheel 1,024 ns, and nodes further ahead go to the overflow list.
Each cycle the harness may insert any node it does not hold, with any class
and any 32-bit insert time, and may pop any class whose ``ready_nonempty``
bit is high. At this size every calendar array is small enough for the
flip-flop form of ``lcc_ram_1r1w``, which serves as the RAM model. The arrays
start with arbitrary contents, so the proofs also show that none of them
needs clearing after reset.

Time is not a free input. It starts at a fixed value and advances by 3, 2, 2,
2 and 2 ns in turn, as at a 2.2 ns clock, with LEAD at 200 ns. The
``calendar_jump`` proof adds a forward step of 160 ns in every fourth cycle
once ``init_done`` is high, so time passes a whole fine wheel in seven
cycles. With a free start time or a free LEAD the solver did not get past
the first releases, near cycle 45, in several minutes, so each proof follows
one time line and the free insert times place the nodes anywhere relative
to it.

For each node the harness keeps whether it is held, from its insert to its
pop, and whether it is released, that is appended to its ready list inside
the calendar. It also keeps the node's class, its fine slot, the number of
nodes of its class ahead of it in the ready list, and the cycles it has
waited and the releases of other nodes since it started waiting. A node
starts waiting in the later of its insert cycle and the first cycle in which
``now_ns + LEAD`` reaches the start of its slot.

=========================  =====================================================
Claim                      Assertion
=========================  =====================================================
released once, only after  a released node is held and not already released
an insert
in its class               the release carries the class of the insert
never before drain time    in the release cycle, ``now_ns + LEAD`` has reached
                           the start of the node's slot
popped in order            a popped node is released, of the popped class, and
                           has no node of its class ahead of it
ready flags                ``ready_nonempty[c]`` is high exactly when class c
                           holds a released node that is not yet popped
node count                 ``node_count`` equals inserts less pops
release bound              at its release, and in every cycle while it waits,
(``calendar`` only)        a node has waited at most 48 cycles plus 6 for each
                           other node released meanwhile
=========================  =====================================================

The bound in every waiting cycle is stronger than the specification, which
states it at the release, but it is what catches a node that is never
released. ``init_done`` rises at cycle 34, so the first insert is in cycle
34, and a lost node breaks the bound no earlier than cycle 83.

Both proofs are bounded at 58 cycles. Cover statements in the harness, run
with the ``cover`` task of ``calendar.sby`` on the ``calendar_jump`` time
line, show what that depth reaches. The cascade moves a node from a coarse
slot into the fine wheel at cycle 46, and a node whose slot lies a whole
fine wheel beyond ``now_ns + LEAD`` of cycle 34 is released at cycle 56. A
release of a node that was inserted beyond the fine wheel was not reached up
to cycle 57, and the cover run was stopped while it searched cycle 58.

What the proofs do not show follows from their depth and their time lines.

* Loss. No node can break the bound within either depth, so the proofs do
  not show that every node is released. They show that nothing is released
  twice, early, in the wrong class or without an insert, and that pops
  follow the ready lists.
* The release bound holds for every release within the depth, but all of
  those come at most 23 cycles after the first insert, well inside the
  fixed 48 cycles.
* Each proof follows one time line. Backward steps, changes of LEAD and
  steps larger than 160 ns are not covered.
* The overflow list and its rescan are not shown to be reached.
* An unbounded proof was not tried, since the bounded check already takes
  over a minute a cycle beyond cycle 60.

Altered copies of the calendar in ``build/formal`` show where the harness
fails and where it does not.

=================================================  ===============  ===============
Copy                                               calendar         calendar_jump
=================================================  ===============  ===============
drain takes a fine slot as due two slots early     fails, cycle 48  not run
drain drops the second direct sub-list of each     no failure       not run
slot it loads
cascade drops the second sub-list of each coarse   no failure       no failure
slot
cascade dates its nodes one coarse slot early      not run          no failure
cascade puts every node in the first future slot   not run          no failure
=================================================  ===============  ===============

The early drain breaks the drain time claim. The dropped sub-lists lose
nodes and break no other claim, and a lost node can break the bound only
from cycle 83. The misdated cascaded nodes are not released by cycle 57, so
the proofs do not check where the cascade puts a node.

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

The tests ``formal_skid``, ``formal_fifo``, ``formal_out`` and
``formal_store_forward`` run the existing unit testbenches with these
checkers added. The calendar checker is bound in every ``calendar_`` unit
test, and like every checker in the top-level and system tests.
