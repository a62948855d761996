Connection store
================

The connection store holds the state of every connection and runs the
operation types on it: arrival (ENQ), release (REL), feedback (FB) and the
maintenance operations, which are connection commands (CMD) and the scrub of
stored times (SCRUB). Connections are spread over four banks by
``conn[1:0]``. Each bank has a record array, a queue array, a pacing array
and a path array, each a ``lcc_ram_1r1w`` of NUM_CONN / 4 entries. The pool
link array (NUM_REQ entries of next node and next length) is shared by all
banks.

Every operation type has one datapath that serves all four banks. Each cycle
every bank accepts at most one operation, so at most four operations issue
together, one of each type and each in its own bank. An operation reads all
four arrays of its bank in its issue cycle (stage 0) and receives the data in
stage 2. Each array is written at one fixed stage, the same for every
operation type, so an array sees at most one read and one write a cycle.

Structure
---------

``lcc_conn_store`` is the top of the store and has the ports of the whole
block. It connects five sub-modules and gathers their output records, freed
nodes and error counts onto its ports.

=======================  ===================  ==========================================
Module                   Instance             Contents
=======================  ===================  ==========================================
lcc_store_issue          u_issue              issue stage in four sub-modules (see Issue
                                              stage): client queues of ENQ, REL and FB,
                                              issue history and holds, maintenance
                                              choice, bank arbitration, issue and bank
                                              read address registers
lcc_store_datapath       u_datapath           bank arrays, FB, ENQ and REL pipelines and
                                              the field groups between them
lcc_store_maint          u_maint              command intake, CMD stages 1 to 3, SCRUB
                                              stages 1 and 2, refusals, read result and
                                              the close flush walker
lcc_store_insert         u_insert             wheel insert queue, merge of the four
                                              sources and the insert credit count
lcc_store_timeout        u_timeout            timer wheel, fired node waiting for issue,
                                              timeout operation stages 1 to 6
=======================  ===================  ==========================================

``lcc_store_datapath`` connects five modules of its own. The maintenance
pipeline and timeout operations read the bank arrays through its read data
ports and write the field groups through its ``cmd_`` and ``tmo_`` ports.
Two of its sub-modules hold the field groups, each an
``lcc_store_forward``, with the stored values that each reader searches,
the bounds that each reader's profile sets on the values it sees, and the
write data of their arrays.

=======================  ===================  ==========================================
Module                   Instance             Contents
=======================  ===================  ==========================================
lcc_store_banks          u_banks              reset sweep and the record, queue, pacing
                                              and path arrays of the four banks
lcc_store_feedback       u_feedback_pipeline  FB stage registers, validation, ECN and
                                              delay estimators, path slot update,
                                              control law, timer buckets and marks,
                                              wake step, pace, FB drop counters and
                                              wheel insert request
lcc_store_release        u_release_pipeline   ENQ and REL stage registers, queue check,
                                              release product, path selection, release
                                              time, pool link array, grant and reject
                                              records, freed nodes, their counters and
                                              wheel insert requests
lcc_store_record_fields  u_record_fields      record groups and the timer marks group,
                                              stored record values by reader stage,
                                              bounded cwnd and srtt, record write data
lcc_store_queue_fields   u_queue_fields       queue, pacing and path groups, their
                                              stored values by reader stage, bounded
                                              pace, write data of the three arrays
=======================  ===================  ==========================================

The two pipeline modules hold modules of their own.

============================  ===================  =====================================
Module                        Instance             Contents
============================  ===================  =====================================
lcc_store_window              u_feedback_pipeline  control law, window and live timer
                              .u_window            operands with the value of the
                                                   operation one stage ahead, timer
                                                   buckets and marks, apply counts
lcc_store_path_update         u_feedback_pipeline  path slot update of stage 4
                              .u_path_update
lcc_store_profiles            u_profiles in both   class profile of each stage, looked
                              pipelines            up a stage ahead and registered
lcc_store_release_records     u_release_pipeline   grant and reject records, freed
                              .u_records           nodes, their counters and the wheel
                                                   insert requests of ENQ and REL
============================  ===================  =====================================

The two pipeline modules and the two field modules meet at these ports,
whose directions are given from the pipeline side. Stage buses are flat,
with stage s at index s - 1, or s - 2 for the push conditions, whose stage 2
entry is the decision of that stage and not a register. The field modules
take the writes of the maintenance pipeline and of timeout operations on
ports of the same names, with a ``cmd_`` or ``tmo_`` prefix.

=========================  =========  =============================================
Port                       Direction  Meaning
=========================  =========  =============================================
stage_bank, \*_stage_bank  out        bank of the operation in each stage
stage_addr, \*_stage_addr  out        entry of the operation in each stage
stage_event                out        the FB event writes its groups, from stage 2
\*_stage_valid             out        an ENQ or REL is in the stage
enq_stage_accept           out        the ENQ passed its queue check
rel_stage_stale            out        the REL's node is stale
\*_value, \*_in, \*_now    in         forwarded value of a group at the reader's
                                      search stage, with the bounded field above
                                      it in the window, delay and pace groups
\*_new                     out        value the operation writes to a group
profile_N, \*_profile_N    out        class profile of the reader at stage N, which
                                      gives the bounds of the values it sees
=========================  =========  =============================================

The localparams of the stage plan and the record layout, the clamps of
stored values through a profile, and the functions shared by the pipelines
are in ``lcc_store_defs.vh``, which each store module includes after
``lcc_defs.vh``. Among them, ``profile_of`` gives the class profile that a
profile selection picks from the two profile buffers, which the caller
passes.

The counts that the feedback pipeline's apply stage decides on the forwarded
window, FB_ACKED_CLAMP and FB_WRITTEN_OFF, reach the counters from a
register one cycle later.

Arrays
------

============  =====================================================  ======  ============
Array         Fields                                                 Width   Write stage
============  =====================================================  ======  ============
record        active, generation, class, incarnation, min_rtt,        308     10
              min_start, srtt, ecn_fraction, last_decrease, cwnd,
              inflight, ai_count, state, two linked flags, and the
              timer fields in two groups
queue         head, head length, tail, pending                       50      9
pacing        pace, next_release                                     64      19
path          NUM_PATHS slots of 16 bits, with the dormant, exposed  256     5
              and heard marks
pool link     next node, next length, by node                        26      ENQ stage 2
============  =====================================================  ======  ============

Widths are for NUM_REQ = 4096 and NUM_PATHS = 16.

Record layout
^^^^^^^^^^^^^

The record holds the fields below, from bit 0 up, in the groups that the
forwarding network keeps apart. Each width is the least that holds the
field's range in the interface specification, or the range that a
comparison against engine time needs.

=============  =====  ===========  =============================================
Field          Bits   Group        Reason for the width
=============  =====  ===========  =============================================
active         1      ident        open or closed
generation     8      ident        the grant and feedback generation field
class          3      ident        eight traffic classes
incarnation    1      ident        two timer and pacing nodes per connection
min_rtt        20     min          RTT samples are below 2^20 ns
min_start      16     min          1,024 ns units, a window expires at 2^15
srtt           24     delay        Q20.4 ns
ecn_fraction   16     delay        Q0.16
last_decrease  14     decrease     1,024 ns ticks, kept by the scrub within 2^13
cwnd           22     window       windows are below 2^22 bytes
inflight       22     window       the new bucket, below 2^22 bytes
ai_count       22     window       counts up to a window
state          2      sched        IDLE, SCHEDULED, PARKED
pacing linked  2      sched        one flag per incarnation's pacing node
inflight_old   22     timer live   the old bucket, below 2^22 bytes
backoff        3      timer live   BACKOFF_MAX is at most 7
progress       1      timer live   one flag
carried        16     timer live   one mark per slot
boundary       32     timer fixed  compared with a 32-bit echo within 2^31 ns
boundary_old   32     timer fixed  as boundary
fire_count     2      timer fixed  0, 1 or 2 valid boundaries
due            20     timer fixed  the wheel's 20-bit tick
probe_next     4      timer fixed  one of 16 slots
timer linked   2      timer fixed  one flag per incarnation's timer node
probed         1      timer fixed  one flag, its slot is ``probe_next - 1``
=============  =====  ===========  =============================================

The record is 308 bits, 173 outside the timer groups, 42 in the live timer
group and 93 in the fixed one, and takes five 64-bit macro words. The
``dormant``, ``exposed`` and ``heard`` marks of each path slot sit in the
path row, so they cost the record no bits. A path slot holds these fields,
from bit 0 up.

=========  ====  ==================================================
Field      Bits  Written by
=========  ====  ==================================================
score      4     feedback, timeout operations, OPEN
epoch      4     feedback (recycle), timeout operations, OPEN
dormant    1     feedback (recycle), timeout operations, OPEN
exposed    1     feedback, timeout operations, OPEN
heard      1     feedback, timeout operations, OPEN
unused     1     stays 0
bad count  3     feedback, timeout operations, OPEN
probing    1     feedback, timeout operations, OPEN
=========  ====  ==================================================

Feedback sets the heard mark of its slot and clears the exposed mark in the
slot update of stage 4, from the echo tests that the window makes at stage
3 for the buckets, and pushes the row there as before. A timeout operation
sets ``exposed`` to ``carried`` and clears ``heard`` in the checked row
that it pushes at stage 3, or clears both with ``dormant`` at an idle fire.
READ gathers the two marks from the path row of its data stage. The
``carried`` mark stays in the live timer group, since releases set it at
stage 8, after their slot is chosen, and the path array is written at
stage 5.

``last_decrease`` keeps bits 23:10 of engine time, the tick of the last
decrease. The control law takes the start of that tick and raises its
threshold ``srtt_pre >> 4`` by 1,023 ns (its DECREASE_ROUNDING parameter),
so two decreases still lie at least ``srtt_pre >> 4`` apart. Testing the
tick's start keeps the age of an event in the decrease's own tick from
wrapping to a large value. The feedback pipeline stores bits 23:10 of the
law's result and passes the event one stage ahead to the next in the same
form, so the chained value is the stored one.

The record still exceeds the budget of 256 bits, four macro words, by 52
bits. These changes would reach it, each a change of the interface
specification as well as of the design.

====================================  =====  ====================================  ======================================
Change                                Saves  Rule of the interface specification   Files
====================================  =====  ====================================  ======================================
``carried`` into bit 11 of the slot   16     none, the connection state table      lcc_store_release.v,
                                             places the mark                       lcc_store_queue_fields.v,
                                                                                   lcc_store_defs.vh, lcc_store_issue.v,
                                                                                   lcc_timeout_op.v, lcc_store_maint.v
fire tick, due and the fire before    34     Period, Timer state, Feedback         lcc_timeout_op.v, lcc_store_window.v,
it in ticks, in place of                     bucket, Path marks, Probe             lcc_store_maint.v, lcc_defs.vh,
``boundary``, ``boundary_old``,              acknowledgement, the probe            sw/lcc_regs.h, lcc_tb_pkg.sv,
``fire_count`` and ``due``                   record's release time, READ           tb_store.sv, lcc_tests_timeout.sv
``active`` and ``incarnation`` from   2      Connection state (the two become      every reader of the ident group
``generation``                               functions of generation)
====================================  =====  ====================================  ======================================

The first needs a release writer of the path group. A release chooses its
slot at stage 8, so the path array's write stage would move from 5 to at
least 9, and the release would search the row at stage 8 and push it with
its mark set (see Forwarding). Feedback issued behind a release of its
connection would then wait for that push, which the issue holds do not
give today. The second keeps the tick of the last fire (20 bits), ``due``
as an offset from it (16 bits, one period at most once a fire that comes
before its due tick restarts the phase), and the ticks from the fire before
the last to the last (16 bits, saturating, with two codes for a
``fire_count`` of 0 and 1). A boundary then becomes the start of the tick
after the fire, so the echo tests and the probe acknowledgement compare
tick-aligned times, a grant released in the rest of the fire's tick counts
for the period before it, and a probe leaves up to 1,024 ns later than
``T + 64``. The model keeps boundary ranges in ticks. The third rests on ``generation`` being odd exactly while the connection is
open, and on ``incarnation`` being bit 1 of it exclusive-or bit 0, since
only OPEN and CLOSE change either. Together they save 52 bits and give 256.

The record, queue, pacing and path arrays of every bank are built with both
the write stage and the read stage of ``lcc_ram_1r1w`` (architecture manual,
RAM budget). Register copies of the read address and row selects, each
driving about eight macros, stand between the issue logic and the macros, so
the bank read address no longer reaches every macro pin of a bank. The
stage plan is unchanged. An operation still reads in stage 0 and receives
its data in stage 2, and a read sees every write of an earlier cycle. The
stage-2 readers now take the data straight from the macros through the row
multiplexer, 218 ps of clock-to-output plus the multiplexer into their
cycle, and each forwarding group therefore joins the stored value only at
the last select of its slot search. Each bank's slots are searched for the
reader's connection on their own, and the reader's bank picks one bank's
result just before that select. The bank register therefore drives only
that last multiplexer and no address compare. In the whole-block synthesis
of commit e80ba5c, where the bank still selected the slots' valid flags and
addresses, the release's stage-8 bank went through a buffer tree of about
500 ps before the window group's compares, on the block's worst path.

===========================================  =========  =========  ==========================
Figure at 2.2 ns, full size                  Before     After      Measured by
===========================================  =========  =========  ==========================
WNS of the bank arrays alone, ps             855.2      1,176.5    bank array synthesis
worst read address path of the bank arrays,  -5,905.9   1,872.6    flop-driven check of the
ports driven by a DFFHQNx1 flop, ps                                bank array netlist
worst path from a bank macro in the whole    not run    248.7      whole store synthesis and
store, ps                                                          OpenSTA on its netlist
flops of the bank arrays                     9,953      4,785      bank array synthesis
===========================================  =========  =========  ==========================

The bank array synthesis is ``make synth SYNTH_TOP=lcc_store_banks`` and the
whole store synthesis is
``make synth SYNTH_TOP=lcc_conn_store SYNTH_HIERARCHICAL=1`` (System
results manual, Timing by unit). Before is the tree at commit 087efde. The
OpenSTA checks are not make targets. The flop-driven one loads the netlist of
``make synth SYNTH_TOP=lcc_store_banks`` and the flow's constraints, sets
the input delay of every data port to zero and gives each a
``DFFHQNx1_ASAP7_75t_R`` driving cell, so the unbuffered read address net
carries its full macro pin load. Before the read stage the worst path ran
from ``bank_rd_addr`` to the bypass compare of a path array. After it the
worst read path ends at a read address copy, and the worst path of the
module is the row select register through the row multiplexer to
``path_rd_data``, whose output delay of 30 percent of the cycle stands for
the stage-2 logic. With the stronger ``DFFHQx4_ASAP7_75t_R`` as driver the
same check gave 13.6 ps before and 1,895.9 ps after on the read address.

Forwarding
----------

The fields are split into groups. Each operation type reads a group in one
stage and, if it writes the group, writes it in one stage. When an operation
finishes a group it places the value in the group's slot for its bank and
stage, and the value moves with the operation until the array write stage
and on for as many stages as the write stage. A reader searches the slots of
its bank from its own stage + 1 to its stage + the write stage and takes the
nearest one of its connection, which is the youngest older writer. Without a
match the RAM value is current, because every older writer not in the slots
wrote before the reader's RAM read. The RAM write data is the content of the
slots at the write stage, so the write needs no selection by operation type.

Operations that write a group without changing it (ENQ and REL on the delay
fields, for example) pass on the value they read. The slots hold stored
values only, exactly as the arrays would hold them.

Three groups also give each reader one field through the reader's own class
profile, as the specification's bounds define it: cwnd_eff in the window
group, srtt_eff in the delay group and pace_eff in the pace group. The reader
passes its low and high bound with its search, and the group bounds the
array value and every slot that can match before it picks one, so the bound
runs beside the slot match and adds no step after the forwarding multiplexer
on the one-cycle recurrences of cwnd, inflight and srtt. A reader therefore
sees the same value whether it takes it from a slot or from the array, also
when the writer issued under another profile selection, and a profile apply
holds no operation at issue.

===========  ============  ====================================  ==================
Group        Field         Bounds                                Readers
===========  ============  ====================================  ==================
window       cwnd          CWND_MIN to CWND_MAX                  FB at stage 7, ENQ
                                                                 and REL at stage 8
delay        srtt          ``16 * max(RTT_FLOOR, 1)`` and up,    FB at stage 4
                           0 kept
pace         pace          PACE_MIN to PACE_MAX                  REL at stage 3
===========  ============  ====================================  ==================

The feedback and release pipelines look up each stage's class profile from
stage 3 on in the stage before and register it, so the class multiplexer of
``profile_of`` is not in the logic of the stage that uses the profile. Both
use ``lcc_store_profiles``, which takes a class and a profile selection for
each lookup. A REL's profile for stage 3 comes from the class in its stored
identity in stage 2. The profile of an operation in flight cannot change in
between, because a profile apply writes only the buffer that no operation
in flight selects. A stage-2 profile, such as the PATH_COUNT of the
feedback checks, is still looked up in its own stage.

Feedback updates three groups in a one-cycle recurrence, srtt and the ECN
fraction at stage 5, last_decrease at stage 7 and the window with the live
timer fields at stage 8. It searches each of them one stage early and
registers the result, so that the search and the step that uses it are in
different cycles. The search misses only the operation one stage ahead in
the same bank, which writes the group at the end of the cycle of the
search. When that operation is a feedback event of the same connection,
its new values are taken in place of the search, and for the window and
live groups so are those of a REL of the same connection. ENQ passes on
the values it read, a timeout operation the delay and decrease fields it
read, and a command or a timeout operation there has already pushed the
window. A value taken this way is bounded through the reader's own profile,
as the group bounds its slots. The store checker compares the window that
feedback applies at stage 8 with the last one written for its connection.

===========  ===============  ==========  ==========================  ==========
Group        Fields           FB search   Value taken from the        Step
                                          operation one stage ahead
===========  ===============  ==========  ==========================  ==========
delay        srtt, ECN        4           FB                          5
             fraction
decrease     last_decrease    6           FB                          7
window       cwnd, inflight,  7           FB, REL                     8
             ai_count
timer, live  old bucket,      7           FB, REL                     8
             marks
===========  ===============  ==========  ==========================  ==========

The other fields that a profile governs need no bounded copy. Each reader
compares min_start with its own MIN_WINDOW, uses the path slots below its
own PATH_COUNT, and checks pending against its own PENDING_LIMIT, all on the
stored values. Timeout operations and commands read the arrays after every
older operation of their connection has written them, and apply their own
profile there.

Stage plan
----------

=====  =====================================  ===========================  ===================
Stage  FB                                     ENQ                          REL
=====  =====================================  ===========================  ===================
0      issue, RAM read                        issue, RAM read              issue, RAM read
1      stateless checks, ECN sample
2      identity, stateful checks              identity, queue check and    identity, stale
                                              append, pool link write      check, head, pool
                                                                           link read
3      min step                               reject record, free          pace_eff
4      outlier step, path slot update,                                     path selection
       delay read                                                          starts, link data,
                                                                           release product
                                                                           starts
5      srtt step, ECN average, excess step
6      terms, decrease read                                                product done
7      decide, window read                                                 path selected
8      apply, ``fb_window_valid``             window read                  window step
9      wake, pace starts                      schedule step                release time, state
10     insert                                 insert                       record, insert,
                                                                           free
18     pace final
=====  =====================================  ===========================  ===================

The control law, ``lcc_ctrl_law``, and the ECN estimator, ``lcc_ecn_est``,
register the operands of each of their steps, which the pipeline gives
them in the stage before the step. The ECN sample takes the record at
stage 0 and is ready in stage 1 as before.

REL registers pace_eff at the end of stage 3 and starts the release
product from the register in stage 4, because the bound and the forwarding
pick of pace take most of stage 3. The product is ready in stage 6, three
stages before the release time uses it.

CMD reads the RAM values in stage 2 and writes every group there. A CLOSE
with pending requests hands the detached list to the flush walker, which
reads the pool link array in cycles where REL does not, one request every
three cycles, and sends a CLOSED reject and a freed node for each.

A SCRUB reads the RAM values in stage 2 as a command does and applies the
rules of the specification (Scrub) to next_release, last_decrease and
min_rtt, with the engine time of its issue cycle. When it changes a field it
writes the record groups and the pacing groups at stage 2, with every other
field as read, the two timer groups included, and it leaves the queue and
path groups alone. A SCRUB that changes nothing writes nothing. A READ
passes next_release and min_rtt through the same rules, at the command's
time, before it returns them.

Commands reach the maintenance pipeline through an operation interface. A
SCRUB is chosen by ``lcc_store_issue``, which sees the pending SCRUB of
every bank, and reaches the pipeline on the ``scrub_issue`` inputs.

==================  =========  ===================================================
Port                Direction  Meaning
==================  =========  ===================================================
op_pending          out        an accepted operation waits to issue
op_conn             out        its connection
op_issue            in         the issue stage started it in this cycle
\*_rd_data          in         bank array read data of all banks, taken at stage 2
scrub_issue         in         the issue stage started a SCRUB in this cycle
scrub_issue_bank    in         its bank
scrub_issue_addr    in         its entry
count_raised        out        a SCRUB changed a stored time (SCRUB_RAISED)
write_record        out        stage 2 writes the record groups
write_queue         out        stage 2 writes the queue groups
write_pacing        out        stage 2 writes the pacing groups
write_row           out        stage 2 writes the path group
write_bank          out        bank of the write
write_addr          out        entry of the write
\*_new              out        value of each field group pushed at stage 2
link_busy           in         REL reads the pool link array in this cycle
walk_read           out        the flush walker reads the pool link array
walk_data           out        the walker's link data arrives, and the walker
                               sends the CLOSED reject and frees the node
==================  =========  ===================================================

Final stages of the field groups:

===============================  ====  ====  ====  ===  =====
Group                            FB    ENQ   REL   CMD  SCRUB
===============================  ====  ====  ====  ===  =====
active, generation, class, inc.  2     2     2     2    2
min_rtt, min_start               3     3     3     2    2
srtt, ecn_fraction               5     5     5     2    2
last_decrease                    7     7     7     2    2
cwnd, inflight, ai_count         8     8     8     2    2
state, linked flags              9     9     9     2    2
head, head length                      2     8     2
tail                                   2     8     2
pending                                2     8     2
pace                             18          3     2    2
next_release                     9           9     2    2
timer, live                      8     8     8     2    2
timer, fixed                     6     2     2     2    2
path slots                       4                 2
===============================  ====  ====  ====  ===  =====

Timeout operations
------------------

``lcc_store_timeout`` holds the timer wheel. A node the wheel hands on waits
in a register as the pending timeout operation (TMO). A second register
holds the next node, so that the fire list pops whenever that register is
empty and the pop does not wait for the issue flag. When the TMO issues,
the next node becomes the pending one, or the node popped in that cycle
does when none was waiting. The issue logic registers a pending TMO as its
candidate in the next cycle and picks it at the earliest in the cycle after
(see Issue stage), so TMOs issue at most once in four cycles.
``lcc_store_issue`` issues the TMO like a command: after every older operation of
its connection has passed stage 19, with requests and releases of the
connection held behind it and its feedback held once it has waited 64
cycles in which it had its credits. Its share of the maintenance pipeline
and of the banks is set out under Issue and credits. It issues only with an
output credit on source 3, at least 3 free insert credits, as feedback, no
close flush running and no CLOSE at stages 1 and 2, whose flush may be about
to start, and
the flush walker reads no link while a TMO is in flight, so the probe and
the close rejects never meet on source 3.

The TMO reads the arrays at stage 2 and runs ``lcc_timeout_op`` over four
more stages. It pushes the checked path row at stage 3 and every record
group at stage 6, the ones it does not change with the values it read, so
the record write at stage 10 is whole. The probe, the pacing insert of a
woken connection and the next timer insert leave at stage 6, and an open's
first timer insert is delayed to the same stage so that the wheel takes one
insert a cycle. Arrivals and releases of the connection issued after a TMO
wait until it has passed stage 4, so that they read its values. Feedback
does not wait. It reads the fixed timer group at stage 6, where a TMO issued
in the cycle before it has already pushed it, and the other groups that a
TMO changes at stage 4 or later. The echo tests at stage 3 need
boundary, boundary_old and fire_count, which are final when the TMO reads
the arrays, so the TMO also pushes these three at stage 2 into a separate
forwarding group, ``u_timer_marks``, that feedback searches at stage 2.
Commands push it too. This group has no array of its own, since the fixed
timer group writes the same fields. The live timer group (old bucket,
backoff, progress and the carried marks) is written by feedback and
releases at stage 8 beside the window. Feedback clears the carried mark of
its slot there when its echo falls in the new bucket. The same test sets
the slot's heard mark, and the test of fire_count below 2 or an echo at or
after boundary_old clears its exposed mark, both in the path slot update of
stage 4. Both tests are made at stage 3 with the bucket's. The fixed group
(boundaries, fire count, due tick, probe cursor, timer linked flags and the
flag of the last slot probe) is written only by TMO and commands, and the
other operations pass it through. The dormant, exposed and heard marks are
in the path row, which the TMO pushes at stage 3.

The record keeps the new bucket as inflight and the old bucket in the live
timer group. Every window test adds the two, and feedback credits the
bucket its echo selects.

Issue stage
-----------

``lcc_store_issue`` picks the operations of each cycle in the cycle before
and issues them from registers: the issue flags, the operations' data, the
bank read enables and the bank read addresses all leave registers, and the
RAM wrapper's read stage registers the address once more in front of the
macros, so the stage plan is unchanged. The picks rest on candidates
registered a cycle ahead, so that no path crosses more than one cycle's
decisions. Four sub-modules, one a file, hold the work.

=================  ===========  ============================================
Module             Instance     Contents
=================  ===========  ============================================
lcc_issue_queues   u_queues     ENQ and REL queues of each bank, their two
                                front entries of the next cycle, the ENQs
                                that a command waits for, with those that
                                arrive marked as earlier
lcc_issue_history  u_history    issue history of each bank, and the holds
                                of the next cycle's candidates
lcc_issue_maint    u_maint      command, TMO and SCRUB candidates, the waits
                                that hold feedback, and the maintenance
                                operation chosen for the next pick
lcc_issue_pick     u_pick       grant candidates, FB queue, the pick, the
                                issue registers and the bank read address
                                registers
=================  ===========  ============================================

An operation passes three cycles at issue.

- Candidate. At the end of a cycle the two front entries of each bank's ENQ
  and REL queue in the next cycle are registered, each with its holds for an
  issue two cycles on. The command, the pending TMO and the pending SCRUB of
  each bank are registered in the same way, with their holds for an issue
  three cycles on, and in the next cycle ``u_maint`` chooses one of them and
  registers it for the pick. Queued feedback records are registered with
  their match against the command and TMO candidates.
- Pick. The pick sees the operations that issue in its own cycle, which it
  picked in the cycle before, through a small correction: a queue whose
  front entry issues or rotates now offers its second entry, every
  candidate is checked against the operation issuing now in its bank, and
  the chosen maintenance operation is dropped if it issues now. The record
  on ``s_fb`` is the only candidate that comes straight from a port.
- Issue. The picked operations leave the registers in the next cycle, which
  is their stage 0. Queues pop the issued entries at its end, and the
  history takes them.

An operation picked in a cycle reserves its output place and its insert
credit when it issues, in the next cycle. The output merge gives the store,
beside the room for one record of sources 1 and 2, the room for two
(``out_credit_two``), which an ENQ or REL picked beside one that issues now
needs. ``lcc_store_insert`` gives the insert credits left free after the
operations that issue now. The output merge, the insert queue, the timeout
unit and the scrub walker take the issue flags from these registers.

Issue holds
-----------

An operation waits at issue while an older operation of the same connection
in its bank would not have finished a group that the newer one reads by the
time it reads it. Operations of other connections in other banks issue past
it. The holds are these.

=================  ===================  ==========================================
Younger            Older                Held while the older one is at stage
=================  ===================  ==========================================
ENQ                REL                  1 to 6 (pending, head, tail)
REL                REL                  1 to 6 (head)
REL                FB                   1 to 15 (pace)
CMD, TMO           any                  1 to 19 (all fields read from the RAM)
SCRUB              any                  1 to 19 (as CMD)
FB                 CMD not yet issued   from the command's 64th counted cycle
FB                 TMO not yet issued   from the TMO's 64th waiting cycle
ENQ, REL           TMO                  1 to 4 (groups it writes at stage 6)
=================  ===================  ==========================================

A change of the profile selection holds nothing, since every reader bounds
the values it reads through its own profile (see Forwarding). A candidate is
checked against the history when it is registered and against the
operations issued after that when it is chosen and picked, so the history of
each bank holds the 16 cycles before the operation issuing now, which with
the three issue cycles reach back the 19 stages of the longest hold.

A command first waits for the ENQs of its connection that were already in
its bank's queue in the first cycle it was pending, because such a request
can precede the CMD_CTRL write by more than the 16 cycles in which the two
may pass each other. It waits for every one of them, however long they wait
for an output credit. Requests taken at ``s_axis_txreq`` before the
command's handshake on ``s_cmd`` may not have reached the queue yet. Up to
four of them wait in the request skid, for a pool node, and in the ENQ
buffer of ``lcc_admit``, for as long as the pool has no free node or a full
queue of any bank keeps every arrival out of the store. ``lcc_admit`` takes
them at the handshake, those in the skid and those in the buffer apart, each
with a flag that says whether it is of the command's connection, which it
compares with every entry of the skid and the buffer. It drops them as they
are rejected at intake or reach the store, marks each arrival that is one of
them (``s_enq_earlier``), and shows while one of the command's connection is
left (``intake_earlier``). The command waits until none is left, and counts
a marked arrival in its bank as one of the ENQs ahead of it, of whichever
connection. Every entry ahead of a marked arrival came before the command,
so the ENQs it counts stay at the front of the queue, and a later ENQ of its
connection, which waits behind it, is never among them.

While a command waits at issue, later ENQs and every REL of its connection
wait too, so that a steady stream of requests cannot hold the command back.
The RELs wait only from the first cycle in which ``intake_earlier`` is low.
Until then they issue, since the request that the command waits for may wait
for a pool node that only a release of the command's connection frees, and
holding them could leave it waiting for good. Feedback of the connection
keeps issuing, to keep its latency, until the command has waited 64 counted
cycles, counted from the second cycle after its handshake on ``s_cmd``, when
the issue logic first sees it. A cycle does not count while an earlier ENQ
holds the command and either ENQs have no output credit or the ENQ at the
head of the bank's queue waits behind the TMO candidate of its connection.
Nor does a cycle in which ``intake_earlier`` is high. From the 64th counted
cycle FB of the connection waits at issue as well, except in cycles that do
not count, until the command issues. A held record could not free an output
credit, a pool node or speed the TMO, and two of them would stop ``s_fb``
for every connection for as long as the output stalls, so no hold lasts
through such a cycle.

Nothing that a command waits for waits for the command. An earlier ENQ waits
for credits, a bank, the holds of the table and a TMO of its connection, and
a TMO waits for its credits and the holds. An earlier request in the intake
waits for a pool node, which a release frees, and the releases of the
command's connection do not wait for the command while such a request is in
the intake. When every node is held by parked connections, one comes free
once feedback, which the command does not hold in those cycles, or a timer
fire wakes one of them. A command is chosen only once it can issue, which is
after its earlier ENQs, and a TMO never waits for a command that has not
issued. The CSR block adds 2 cycles from the CMD_CTRL write to ``s_cmd``,
and the store checker holds every command to the remaining 98 counted cycles
of the 100 in the specification. It also keeps its own copy of each bank's
ENQ queue, and checks that ENQs issue in queue order, that no command issues
while an ENQ of its connection that reached ``s_enq`` before it, or arrived
marked, is still queued, and that none issues while ``intake_earlier`` is
high. The issue checker checks that a REL passes a waiting command of its
connection only while ``intake_earlier`` is high.
``lcc_intake_order_checker``, bound to ``lcc_top``, follows every request
from ``s_axis_txreq`` to its intake reject or its ENQ, checks the marks and
``intake_earlier`` against that, and checks that no command issues while a
request of its connection taken more than 16 cycles before its CMD_CTRL
write is still in the intake or in its bank's queue.

A waiting SCRUB holds no other operation. The scrub walker
(``lcc_scrub_walk``, outside the store) offers one SCRUB per bank on
``s_scrub_valid`` with its entry on ``s_scrub_addr``, for 61 cycles, and
drops it after 64 cycles if it has not issued, so the walker never stalls on
a busy connection, which it visits again one pass later. The store takes a
SCRUB on ``s_scrub_ready`` three cycles after the last cycle in which it saw
it offered, which is therefore at the latest in the 64th cycle. The walker
registers ``s_scrub_ready``, masks the taken SCRUB from ``s_scrub_valid`` in
the next cycle until its pending bit clears, and counts a dropped SCRUB from
the registered ready in the cycle after the next one starts.

FB is never held by FB, ENQ or REL, nor by a TMO in flight. It waits behind
a command of its connection that has waited 64 counted cycles, or a TMO of
its connection that has waited 64 cycles. Records of other connections issue
past a held record, but two held records fill the feedback queue and lower
``s_fb_ready`` until one of them issues. A REL waits while a record of its
connection is in the feedback queue, since that record may already be past
the point from which the release must see it applied.

A record whose connection is at or above NUM_CONN is dropped at stage 1 and
belongs to no connection. Below full size its low connection bits name an
entry of the store, but it waits behind no command or TMO of that entry, and
it does not enter the issue history, so no operation waits for it.

Issue and credits
-----------------

ENQ and REL have a sixteen-entry queue per bank, so that each usually has
work in more than one bank and can turn to another bank when it loses one.
One full ENQ queue stops the intake for every bank, since the intake takes
requests in order, so the depth also absorbs the runs in which a heavily
loaded bank loses more cycles than it wins. A
REL held at the front of its queue moves to the back when another REL waits
behind it, so a REL held behind feedback of its connection for up to 15
cycles does not stop the releases of other connections in its bank. ENQ
keeps its order, since the requests of one connection are queued in arrival
order. FB has a two-entry queue for all banks and is also picked straight
from ``s_fb``. ``s_fb_ready`` is low while two records are queued. A record
held behind a command, a TMO or insert credit stays queued, and records of
other connections issue past it. The oldest record that can issue goes
first unless it gives its bank up.

The maintenance client starts at most one operation a cycle. ``u_maint``
chooses it a cycle before the pick from the candidates that can issue: a
command, then a TMO, then a SCRUB, urgent ones (``s_scrub_urgent``) first
and then the lowest bank. A TMO is not chosen in the two cycles after a
command is picked, since a CLOSE at stage 1 or 2 may start a close flush
while it is in flight. A command or a TMO takes its bank from grant work and
feedback, and so does a SCRUB that ``s_scrub_urgent`` shows has waited 32
cycles (``m_takes_fb``), except from a feedback record that keeps it. Grant
work then never gets that bank. Another SCRUB takes its bank only when
neither feedback nor grant work does, since SCRUBs are the most frequent
maintenance operations and each bank taken from feedback costs a feedback
cycle. A command, or a TMO while no command can issue, therefore issues by
the fourth cycle in a row in which it can issue: chosen in the first, picked
from the second, and kept from its bank in at most two picks.

FB and grant work alternate priority on a bank. Grant work needs a bank when
taking that bank away would issue fewer ENQ and REL operations in the cycle,
so a bank that grant work could replace by another is never a conflict. When
the oldest FB record that can issue (the candidate) wants a bank that grant
work needs, the side that lost the last conflict on that bank wins it. Only
the candidate's bank counts as a conflict. When the candidate gives its bank
up, to grant work or to a maintenance operation, the oldest other record
that can issue on a bank that grant work does not need and the maintenance
operation does not take issues in its place (the stand-in). Records of one
connection share a bank, so the stand-in is always of another connection,
and grant work loses nothing by it. Without a stand-in no FB issues in that
cycle.

The candidate keeps its bank against every client (``fb_cand_keeps``), and
the maintenance operation waits, in two cases.

- It has lost a cycle before (``fb_queue_lost_reg``): it gave its bank up,
  it could issue and stayed in a cycle in which no record issued, or it was
  held at issue. It issues in its next pick therefore.
- Giving the bank up would make a record late (``fb_cand_late``). Each
  record carries the cycles since its ``s_axis_fb`` handshake
  (``fb_queue_age_reg``, ``fb_port_age_reg`` and ``fb_skid_age_reg``), and
  one that is not excused must be picked within 3 cycles of it. A loss with
  a stand-in delays the candidate and the records between it and the
  stand-in by a cycle, and a loss without one delays every record in the
  queue, on ``s_fb`` and in the skid's second entry. A loss without a
  stand-in is also refused while another record that could issue has lost
  a cycle, and while a record whose handshake may fall in the cycle would
  come third behind two records left at issue.

A record is excused when a record no younger than it that was held at
issue, by a command, a TMO or insert credit, issued after its handshake or
has yet to issue. Such records are outside the 12-cycle bound (see
Latency). Each queued record carries a mark that it was held
(``fb_queue_held_reg``) and one that it is excused
(``fb_queue_excused_reg``), and registers keep the excuse of the record on
``s_fb`` and of the one in the skid's second entry.

The store stops the ``s_axis_fb`` handshake for a cycle through the
register ``s_fb_hold``, which ``lcc_top`` uses to take ``s_axis_fb_tready``
low and keep ``s_axis_fb_tvalid`` from the skid, so that no record passes
its handshake and then waits in the skid. It does so in the cycle after the
candidate kept a bank that grant work or the maintenance operation would
otherwise have taken: grant work needed it and lost the last conflict
there, or a command, a TMO or an urgent SCRUB could take it. Each stop
costs one feedback cycle, since the port takes no record in it.

Without held records the rules come to this. At most one record that
passed its handshake in an earlier cycle is left at issue after a pick,
beside the one whose handshake falls in it, since a third is refused. After
a kept bank that is owed the handshake stops for a cycle, so the pick after
the next one sees at most one record, which passed its handshake two
cycles before, has not lost a cycle and may give its bank up. A maintenance
operation is therefore kept from its bank in at most two picks in a row.
Grant work loses at most two conflicts in a row, one won by feedback in its
turn and one kept bank that is owed. A record never keeps its bank from
grant work because the grant work is of its own connection: the order of
feedback and grant work of one connection is free within the window of the
Ordering section. REL and ENQ alternate the first choice of the banks FB and
the maintenance operation leave, rotate over banks, and the first one
leaves the other its only free bank whenever it has another.

==================  ===================================================
Side                Longest wait for the other side on one bank
==================  ===================================================
FB                  1 cycle for each record
grant work          2 cycles in a row in which it needs the bank
maintenance         2 picks in a row
==================  ===================================================

Under feedback that targets one bank in every cycle, grant work therefore
still gets that bank in at least one cycle in three, counting the cycles in
a row in which it needs the bank and feedback wants it. A cycle in which a
maintenance operation takes the bank is not one of them.

The walker offers one SCRUB every 16 cycles, so the scrub uses at most one
cycle in 64 of each bank, and at the timer rate limit TMOs use at most one
cycle in 32 of all banks together.

ENQ and REL issue only with an output credit (sources 1 and 2) and with at
least 15 free wheel insert credits, which keeps 12 for FB. FB needs 3 free
insert credits, and so does a TMO. The insert queue holds 64 entries. The
issue flags reach ``lcc_store_insert`` from registers. It subtracts them from
its held count in the next cycle, and ``insert_free`` is the held count less
the operations issued in the cycle before and in the present one, which are
the credits the operations picked in the present cycle may take. The output
merge counts the store's reserves a cycle later in the same way, and picks
each source's credit between the room for one, two and three records with
the registered reserve. Each operation holds its credit from issue to stage
10, so with all three pipelines issuing every cycle about 30 credits are held
in flight. Every unused reservation is cancelled in the operation's final
stage.

Latency
-------

With no waiting, a record accepted on ``s_fb`` is picked in the same cycle
and issues in the next, and ``fb_window_valid`` rises 9 cycles after the
record is accepted, 10 cycles after the ``s_axis_fb`` handshake. A record
waits at issue for a bank given to grant work or taken by a maintenance
operation, behind an older record that issues first, while a stand-in
issues in place of an older record, behind a command or TMO of its
connection that has waited 64 cycles, or for insert credit. The
specification's held cases are those behind a command or TMO, and the issue
stage counts a record held for insert credit as well. A record is excused
from the bound once a held record no younger than it is queued or issues
after its handshake, and such a record can issue more than 4 cycles after
its handshake while the held record still waits, as the specification
allows.

Outside the held cases the issue stage picks every record at most 3 cycles
after its handshake, so its window update comes at most 12 cycles after the
handshake. Records wait in handshake order in the FB queue, on ``s_fb`` and
in the skid's second entry, and each pick issues the oldest of them unless
the candidate gives its bank up. The candidate does so only when the record
ages show that no record that is not excused would then be picked more than
3 cycles after its handshake. Since a third record left at issue is
refused, a record meets at most one older record at issue, and it loses a
cycle at most once. The port stop falls before the handshake, so a record
that it keeps out has not started its count.

The store checker holds every record to 10 cycles from ``s_fb`` to the
window update, plus one cycle for each older record that issues while it
waits at issue, one for each stand-in that issues past it while its
connection is not held, and the cycles it spends held. It tells each
record's handshake from the records that appear on ``s_fb`` and
``s_fb_behind``, and holds every record to 12 cycles from the handshake
unless it was held, or a held record no younger than it issued after its
handshake or has yet to issue at its window update. The issue checker
holds every record to 4 cycles from its handshake to its issue in the same
way, unless it is excused, and checks that no record passes its handshake
while ``s_fb_hold`` is high. ``make test T=store_fb_takes`` crowds one bank
with feedback and grant work while a command and a SCRUB wait to take it,
and measured at most 12 cycles from the handshake, and a maintenance
operation kept from its bank in at most 2 picks in a row, both bounds
reached. ``make test T=store_fb_takes_timers`` runs the same with a timer
period of about 1,300 cycles, so that timeout operations take the bank as
well, and ``store_maint_takes`` and ``store_grant_share`` require the
command and timeout operation runs of 4 cycles and the grant work run of 2
cycles to be reached (verification plan, Issue stage bounds).
``store_stand_in`` spreads the feedback over three banks and requires a
stand-in, and ``store_port_stop`` requires a record kept from its handshake
by the port stop.

Reset
-----

After reset ``lcc_store_banks`` writes zeros to every entry of the four bank
arrays, all banks in parallel, and raises ``init_done`` after NUM_CONN / 4 cycles.
The pool link array needs no clearing, since a link is always written before
it is read.
