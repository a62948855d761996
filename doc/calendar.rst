Pacing calendar
===============

The pacing calendar holds each scheduled pacing node until its release time
is due and then appends it to the ready list of its class, from which the
weighted round robin pops one node a cycle. A node index is the connection
number with the incarnation bit above it, so the calendar holds up to
``2 * NUM_CONN`` nodes. It accepts one insert and makes one node ready every
cycle, and it pops one node every cycle, all at the same time.

Structure
---------

Time is counted in fine slots of 16 ns, the engine time in nanoseconds
shifted right by four. A coarse slot is 1,024 fine slots, or 16.384 us.

===================  =========  ==================  =================
Wheel                Slots      Slot width          Span
===================  =========  ==================  =================
Fine wheel           4,096      16 ns               65.5 us
Coarse wheel         4,096      16.384 us           67.1 ms
Overflow list        one list   any                 beyond the coarse
===================  =========  ==================  =================

The slot counts are the parameters ``FINE_SLOTS`` and ``COARSE_SLOTS`` of
``lcc_calendar``, 4,096 each by default, and every slot and position width
follows from them. A coarse slot always spans a quarter of the fine wheel.
The block uses the defaults, and smaller counts serve proofs at reduced
size. The figures in this manual are for the defaults.

Three pointers place the wheels in absolute time. The drain slot is the next
fine slot the drain will load, and the cascade slot is the next coarse slot
whose nodes are moved into the fine wheel. The first future slot is the first
fine slot whose start is later than ``now_ns + lead_ns``. The fine wheel
holds the fine slots from the drain slot up to the end of the cascade slot,
and the coarse wheel holds the 4,095 coarse slots after the cascade slot. The
cascade slot stays at most three coarse slots ahead of the drain slot, so
neither wheel ever holds two slots at one position.

Each slot keeps its nodes in linked lists whose links are stored per node.
A list is split into four sub-lists filled in rotation, and the head of each
sub-list is kept in a head table entry per slot together with the rotation
and a bit that is set once every sub-list holds a node. Sub-list i is
non-empty when that bit is set or i is below the rotation, so an entry needs
three bits besides its heads.
An insert pushes its node on the head of the next sub-list, so an entry is
read and written once per insert and the sub-lists of a slot differ in length
by one at most. Since a drain link read takes four cycles before the next
read of the same sub-list can be issued, four sub-lists let the drain release
one node a cycle from one slot.

Fine slots are filled from two sides with separate arrays. The direct side
takes inserts from the port, and the engine side takes the nodes moved by the
cascade and by the rescan. A fine slot therefore has up to eight sub-lists,
four direct and four from the engine. A coarse slot has one head table entry
of four sub-lists, shared by inserts and by rescan placements. An insert
always has the coarse head table, and a rescan placement waits for a cycle
in which no insert uses it. An occupancy bit per head table entry marks the
entries that are in use. The bits of the two fine head tables and the count
of nodes held are kept in ``lcc_slot_occupancy``, which the timer wheel uses
for its own two head tables. No RAM content needs clearing after reset, because
every entry that is read is qualified by an occupancy bit, a list head or a
lane register, all of which are reset.

Inserts
-------

The insert time is the low 32 bits of an absolute time. The calendar adds the
signed difference ``s_insert_time - now_ns[31:0]`` to ``now_ns`` to get the
absolute time and its fine slot. The node then goes to the first place in
this table whose condition holds.

==============================================  ============================
Condition on the fine slot F                    Destination
==============================================  ============================
F is due and the first future slot is beyond    due list
the fine wheel
F is due                                        fine slot at the first
                                                future slot
F is before the end of the cascade slot         fine slot F
F is within 4,095 coarse slots after the        coarse slot of F
cascade slot
otherwise                                       overflow list
==============================================  ============================

A due node is thus placed in the first slot that is not yet due, and reaches
its ready list one fine slot and a few cycles later. The due list only takes
nodes while the wheels lag behind time after a forward jump, and the drain
takes it in turns with due slots.

Drain
-----

A fine slot is due when its start is at or before ``now_ns + lead_ns``. The
drain compares slots against the first future slot of eight cycles earlier.
This delay is what keeps the drain away from slots that are still being
written, since an insert never targets a slot below the first future slot of
its own cycle and finishes its writes three cycles later.

When the drain slot is due and occupied, the drain reads its two head table
entries and gives the up to eight sub-list heads to a bank of eight lanes.
There are eight banks, loaded in rotation. A bank stays busy from its load
until the link read of its last node returns, which is about nine cycles for
a slot of one node, so eight banks let the next slots load while earlier ones
finish and keep the drain busy through a run of slots of a few nodes each.
Each cycle the drain picks a lane in round robin in the oldest bank that has
a ready lane, reads the node's link and class and appends the node to its
ready list four cycles later. An empty drain slot is skipped up to the next
occupied slot using a two-level search over the occupancy bits, 64 groups of
64, which takes four cycles and is never trusted beyond the delayed first
future slot.

Cascade
-------

The engine loads the cascade slot once it is at most three coarse slots ahead
of the drain slot and four cycles have passed since the cascade slot moved. It
reads each node's link and fine offset and places the node in the fine wheel
by the insert rules, one node a cycle. The cascade slot then moves on by one
slot, or, when the drain slot has reached it, straight to the next occupied
coarse slot, never beyond the delayed first future slot.

Cascaded and rescanned nodes wait for placement in separate queues of eight.
A cascaded node always goes to the fine wheel and has the engine's fine side
first. A rescanned node bound for the coarse wheel or the overflow list uses
other arrays, so it is placed in the same cycle as a cascaded node and never
holds one up.

A coarse slot may start its cascade three coarse slot times before the drain
slot reaches it, which is 49.152 us or 22,341 cycles of 2.2 ns. The worst
case is every node in one coarse slot. The cascade then takes at most 16,384
cycles for the nodes, at most 3,072 cycles in which the drain reads the
engine-side fine head table, and a fixed 20 cycles or so, 19,476 in all. The
wait for the coarse head table read, which inserts to occupied coarse slots
take first, only delays it by one cycle per node inserted into a later coarse
slot, and those nodes are then missing from the crowded slot, so the total
stays within 16,384 node cycles.

Overflow
--------

The overflow list holds nodes more than one coarse turn ahead. It is kept as
four sub-lists filled in rotation, and its links share one array with the
coarse slot lists. A rescan takes the whole list and sorts every node again
by the insert rules, one node a cycle, when the earliest overflow node comes
within 2,048 coarse slots of the cascade slot or is already due. Nodes still
beyond the coarse wheel go back on a new overflow list. A rescan thus runs at
most once per half coarse turn in steady operation and has 33.5 ms to finish.

A link keeps the low 32 bits of its node's fine slot. The cascade takes the
upper bits from the cascade slot, and the rescan from the earliest coarse
slot of the list, which is kept in full and which no node of the list
precedes. An insert time lies within 2^31 ns of the present, so the nodes of
one list span less than 2^28 fine slots in steady operation, far inside the
2^32 that the link can tell apart.

Cascade link reads come before rescan link reads. A rescan placement to the
coarse wheel or back to the overflow list waits while an insert to either is
in the same pipeline stage, since both write the coarse head table or the
shared link array. In steady operation the cascade slot is three coarse
slots ahead of the drain slot, so a node inserted beyond the fine wheel is
held for at least 49 us, or 22,341 cycles, and a node is inserted there, or
cascaded, at most once in any 22,341 cycles. With 16,384 nodes at full size
the rescan keeps at least 5,957 of any 22,341 cycles for its reads and as
many for its placements, and it places a full list within 3 * 22,341
cycles, or 148 us, well inside its 33.5 ms.

Ready lists and pops
--------------------

Each class has a ready list of four sub-lists in registers, appended and
popped in the same rotation, so each class list is first in first out. A pop
takes the head of the class's current sub-list, and the next head of that
sub-list is read in the three cycles before the rotation comes back to it.
Pops of one class can thus follow each other every cycle.
``ready_nonempty[c]`` is high exactly when class c holds a released node
that has not been popped, from the cycle after its release. ``pop_node`` is
the head of the popped class in the same cycle, taken from registers.

Arrays and port use
-------------------

Every array is an ``lcc_ram_1r1w`` with one read and one write a cycle. W is
the node index width and N the number of nodes.

==============================  ===============  ====================  =========================
Array                           Size             Write per cycle       Read per cycle
==============================  ===============  ====================  =========================
Fine direct heads, insert copy  4,096 x (4W+3)   insert                insert
Fine direct heads, load copy    4,096 x (4W+3)   insert                drain load
Fine engine heads               4,096 x (4W+3)   engine placement      drain load, else engine
                                                                       placement
Coarse heads                    4,096 x (4W+3)   insert, else rescan   insert, else engine load,
                                                 placement             else rescan placement
Fine direct links               N x (W+4)        insert                drain
Fine engine links               N x (W+4)        engine placement      drain
Coarse and overflow links       N x (W+36)       insert, else rescan   cascade, else rescan
                                                 placement
Ready links                     N x W            release               pop
==============================  ===============  ====================  =========================

Where a port is shared, the side named first has it, and the other waits
without stalling the insert port. A cascade placement always goes to the
fine wheel, so it never waits for an insert.

The fine direct heads are kept twice because both the insert and the drain
read them every cycle, and the calendar pays 30 macros at full size and 24
at 1,024 connections for the second copy. Neither reader can give way. An
insert is taken every cycle and its read cannot be put off. A slot cannot
be loaded early either, since inserts reach it until it is due, and a run
of due inserts all goes to the first future slot for the seven cycles of a
slot. A table banked by slot bits would therefore let the inserts of such a
run hold a load back, and a run of due inserts to slots of one bank could
hold it for as long as it lasts. The timer wheel avoids the copy by sending
an insert whose read meets a load to its other head table (see Timer
wheel). In the calendar that table is the engine's, and every such insert
would hold a cascade placement back. A slot load of either fine table then
costs the cascade a cycle, 6,144 cycles in the three coarse slot times of a
cascade in place of 3,072, and a cascade of 16,384 nodes would need 22,548
of its 22,341 cycles. The copy keeps the cascade within its time.

The link arrays have 32 to 128 macro rows at full size with one entry to a
macro word, and a net from logic to all of them misses the 2.2 ns cycle by
several nanoseconds (results manual, Timing by unit). The coarse, overflow
and ready links and both fine link arrays therefore have the input stage of
``lcc_ram_1r1w``, a register stage in front of the macros whose address,
data and lane registers are copied so that each copy drives about eight
macros. A cascade or rescan link read returns three cycles after it is
issued. The ready list issues its fetch one cycle earlier, in the cycle of
the pop, so its next head arrives as before. The drain's link read also
returns three cycles after it is issued, which keeps each bank busy a cycle
longer. With four banks that cycle held ``system_throughput`` to 0.853
grants a cycle, so the drain has eight. The engine side's fine link array
sits beside the drain, which reads it and writes the engine's placements
into it through ports of its own, so that the timer wheel can share that
array with its overflow list.

The head tables have no input stage. An insert's entry comes from the
table or from one of the two writes still in flight to its slot. The source
is chosen a cycle ahead and the push is made on every source at once, so the
write data is only a push and a select away from registers. It reaches the
macros through the write stage of ``lcc_ram_1r1w``, whose copies each drive
a few macros and whose bypass keeps the cycles in which a table's writes
land and its reads return.

The fine engine heads and the coarse heads have one read port each, which a
slot load shares with placements, and in the coarse heads with inserts too.
The address of a read is chosen between the two late in the cycle, so these
two tables also have the read stage of ``lcc_ram_1r1w``. It registers the
read address and row selects in copies that each drive a few macros, and
passes the macros' data to the table through the row multiplexer without an
output register. A read still returns two cycles after it is issued and sees
every write of an earlier cycle, and the table's readers take its data only
in that cycle. The timer wheel's head tables are built the same way.

Packing
-------

In synthesis every array is tiled from 128 x 64 register-file macros. The
calendar and the timer wheel build every array with the wide lanes of
``lcc_ram_1r1w``. A macro row then holds a power of two of entries side by
side, an entry may run from one macro column into the next, and the wrapper
takes the lane count of fewest macros, the smaller one on a tie. Each array
thus comes to its bits over the macro size, rounded up to whole rows and
columns. The low bits of the node or slot choose the lane. A write puts its
entry in every lane of the word and sets only its own lane's bits of the
write mask, and a read picks its lane in the row multiplexer, whose one-hot
select is registered with the lane. A row of more than eight macro columns
is cut into chunks of at most eight, each with its own copies of the stage
registers, and a chunk takes only the reads and writes of lanes with bits
in it, so no stage register drives more than about eight macros. Both
ports keep one read and one write a cycle and their timing.

The tables give each wrapper instance at full size (8,192 connections,
W = 14, N = 16,384) and at 1,024 connections (W = 11, N = 2,048). Used
bits are depth times width. The macro counts at both sizes were computed
from the wrapper's lane and tile choice and agree with a Yosys elaboration
of ``lcc_calendar`` and ``lcc_timer_wheel`` alone with ``SYNTHESIS``
defined, which holds 320 and 212 macros at full size and 119 and 65 at
1,024 connections. ``make synth SYNTH_TOP=lcc_calendar`` maps the full-size
calendar with the same 320 macros and a worst slack of 386.7 ps at 2.2 ns,
on the ready list's path from ``pop_class`` to ``pop_node``, and of 401.3 ps
inside the calendar, from the engine's rescan queue to a read address copy
of the fine engine heads. ``make synth SYNTH_TOP=lcc_timer_wheel`` maps the
full-size timer wheel with the same 212 macros and a worst slack of
255.3 ps, from the walk state through the hold of the drain's rescan lanes
and the lane pick to a read address copy of the overflow links, at a logic
depth of 40.

================================  ===========  =====  ======  =========  ===========  =====  ======  =========
Pacing calendar                   Full size    Lanes  Macros  Used bits  1,024 conns  Lanes  Macros  Used bits
================================  ===========  =====  ======  =========  ===========  =====  ======  =========
Fine direct heads, insert copy    4,096 x 59   16     30      241,664    4,096 x 47   4      24      192,512
Fine direct heads, load copy      4,096 x 59   16     30      241,664    4,096 x 47   4      24      192,512
Fine engine heads                 4,096 x 59   16     30      241,664    4,096 x 47   4      24      192,512
Coarse heads                      4,096 x 59   16     30      241,664    4,096 x 47   4      24      192,512
Fine direct links                 16,384 x 18  32     36      294,912    2,048 x 15   4      4       30,720
Fine engine links                 16,384 x 18  32     36      294,912    2,048 x 15   4      4       30,720
Coarse and overflow links         16,384 x 50  32     100     819,200    2,048 x 47   4      12      96,256
Ready links                       16,384 x 14  32     28      229,376    2,048 x 11   16     3       22,528
Total                                                 320     2,605,056                      119     950,272
================================  ===========  =====  ======  =========  ===========  =====  ======  =========

================================  ===========  =====  ======  =========  ===========  =====  ======  =========
Timer wheel                       Full size    Lanes  Macros  Used bits  1,024 conns  Lanes  Macros  Used bits
================================  ===========  =====  ======  =========  ===========  =====  ======  =========
Insert heads                      4,096 x 59   16     30      241,664    4,096 x 47   4      24      192,512
Rescan heads                      4,096 x 59   16     30      241,664    4,096 x 47   4      24      192,512
Insert links                      16,384 x 15  64     30      245,760    2,048 x 12   16     3       24,576
Overflow and rescan links         16,384 x 47  64     94      770,048    2,048 x 44   16     11      90,112
Fire links                        16,384 x 14  32     28      229,376    2,048 x 11   16     3       22,528
Total                                                 212     1,728,512                      65      522,240
================================  ===========  =====  ======  =========  ===========  =====  ======  =========

Together the two wheels hold 532 macros and 4.33 Mbit at full size, against
800 macros before the wide lanes, the three-bit sub-list state and the
timer wheel's changes below, and 184 macros at 1,024 connections, against
280. The rest is state that the ports need. In the calendar an insert, an
engine placement and a release each write a node array, and the drain, the
engine and a pop each read one, all in the same cycle, so a node keeps a
word in each of the four node arrays. The 32-bit slot of the coarse and
overflow links is what tells overflow nodes apart after a forward step of
time of up to about a minute.

Timer wheel
-----------

The timer wheel is built from the calendar's head tables, sub-lists,
occupancy search, drain and ready list, with one class, ticks of 1,024 ns
in place of fine slots and an overflow list in place of the coarse wheel.
Its links keep no class. Each slot has an insert side and a rescan side,
each with a head table of one copy with the read stage. The drain loads one
head table a cycle, the rescan side first, so a slot with nodes on both
sides takes two loads, and the drain moves on with the second.

An insert whose slot read meets a load of the insert heads in the same
cycle is sent to the rescan heads instead. It pushes its node on that
slot's rescan side and links it in the rescan side's array, and the rescan
walk makes no placement in that cycle. The insert thus never waits, and
neither head table is read twice in a cycle. A diverted insert only holds
the walk, which has about 954,000 cycles for each node, and each slot load
of the insert heads diverts at most one insert.

A node is on one list at a time, so the overflow list and the rescan
sub-lists share one link array, whose word holds the next node and its
valid bit above the 32-bit tick of an overflow node. Its writers never meet.
An insert writes it in its fifth stage, to push its node on the overflow
list or to link a diverted node. A repush waits for a cycle in which no
insert does, and a placement, whose link follows two cycles later, waits
for an insert in its third stage that is bound for the overflow list or
diverted. The walk reads the array only in its placing cycles and in the
cycle in which a rescan starts, and in those cycles the drain issues no
read from its rescan lanes, so it loses at most one cycle of those lanes
for each node that the walk reads.

Release bound
-------------

In steady operation, with ``now_ns`` following the clock and ``lead_ns``
constant, a node is appended to its ready list no later than 48 cycles plus
6 cycles for each node appended to any ready list in the meantime, counted
from the cycle in which it becomes due or is inserted, whichever is later.
The fixed part is the due pipeline, the delay of eight cycles, the search and
the two reads. The drain is busy whenever it holds a due node, so the second
part covers the nodes ahead of it. In a crowded slot these follow one a
cycle, and a run of slots with one node each takes up to six cycles a slot.
With every node ahead of it, a node is ready within 48 + 6 * 16,384 cycles,
or 216 us.

After a forward step of ``now_ns`` the wheels catch up by visiting every
occupied slot once, and every node held is ready within
``18 * min(4096, N) + 3 * N + 4000`` cycles, 126,000 cycles at 8,192
connections.

The calendar unit tests (the ``calendar_`` tests of ``make test``) check
every release against these bounds. In their last run a release came at most
27 cycles after the part for the nodes ahead of it, and the longest catch-up
was 48,794 cycles, in ``calendar_overflow`` with time running at 4 us a
cycle. In the timer wheel's ``timer_wheel_bound`` a node was handed on at
most 22 cycles after the part for the nodes ahead of it.

Reset
-----

After reset the calendar waits 32 cycles for its time pipeline to fill and
for the pointers to reach the present, then raises ``init_done`` and
``s_insert_ready``, both from flops. Inserts are accepted every cycle from
then on.

Notes
-----

``node_count`` is ``NODE_WIDTH + 1`` bits wide, since both nodes of every
connection can be held at once. Lowering ``lead_ns`` takes effect once time
has passed the slots already made due, since the due slot never moves back.
The nodes of those slots are still released, and a node inserted meanwhile to
one of those slots goes to the first future slot and waits for it.
