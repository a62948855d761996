Lermano-CC architecture
=======================

Lermano-CC is built as a set of units around one connection store. Requests
enter through the intake, feedback through the feedback skid, and both
become operations on the store. The store runs four operation pipelines that
share four banks of connection state. Pacing nodes move from the store into
the pacing calendar and come back as release operations once they are due.
Every record that leaves the block passes through one output merge. This
manual describes the units as built. The ports, records, registers and
arithmetic are defined in the interface specification.

Block diagram
-------------

::

  s_axis_txreq -> skid -> lcc_admit -----------> ENQ --+
                           (range, length,              |   lcc_conn_store
                            pool node)                  |   4 banks by conn[1:0]
  s_axis_fb ----> skid ----------------------------> FB --+-> record, queue, pacing and
                  (tagged with the event time)         |   path arrays, pool links
  lcc_calendar -> ready lists -> lcc_wrr ---------> REL -+   issue, forwarding, holds
  lcc_csr ----------------------------------------> CMD -+   ENQ, REL, FB, CMD pipelines
                                                             |
          wheel inserts <-----------------------------------+
          records (grants, rejects) -> lcc_out -> skid -> m_axis_txgnt
          intake rejects ------------> lcc_out
  s_axil <-> lcc_csr: profiles, commands, counters, connection read

Units
-----

==========================  =========================================================
Module                      Role
==========================  =========================================================
lcc_top                     reset register, skid buffers, sweep completion, wiring
lcc_engine_time             engine time with its step credit
lcc_scrub_walk              scrub walker, one SCRUB offered every 16 cycles
lcc_skid                    two-entry skid buffer with registered ready and valid
lcc_admit                   request intake checks, pool free map with a two-level
                            find-first, one node a cycle, and the requests still
                            in the intake from before a command's start
lcc_conn_store              top of the connection store, wiring of its sub-modules
                            and merge of their outputs
lcc_store_datapath          bank arrays, FB, ENQ and REL pipelines and field groups
lcc_store_feedback          FB pipeline from validation to pace and wheel insert
lcc_store_window            FB control law and window update, with the window and
                            live timer operands taken from the operation one stage
                            ahead, timer buckets and marks
lcc_store_path_update       FB path slot update
lcc_store_profiles          class profile lookups of the FB, ENQ and REL stages
lcc_store_release           ENQ and REL pipelines and the pool link array
lcc_store_release_records   grant and reject records, freed nodes, their counters
                            and wheel insert requests
lcc_store_issue             issue stage: candidates a cycle ahead, the pick, and
                            the issue and bank read address registers
lcc_issue_queues            ENQ and REL client queues and their next front entries
lcc_issue_history           issue history and the holds of the next candidates
lcc_issue_maint             maintenance candidates and the maintenance choice
lcc_issue_pick              grant candidates, feedback queue, the pick and the
                            issue registers
lcc_store_banks             bank arrays and their reset sweep
lcc_store_maint             CMD and SCRUB pipeline, refusals and the close flush
                            walker
lcc_store_insert            wheel insert merge and insert credits
lcc_store_forward           forwarding slots and search for one field group
lcc_store_record_fields     record field groups, the stored values each reader
                            searches, record write data
lcc_store_queue_fields      queue, pacing and path field groups, the stored values
                            each reader searches, their write data
lcc_fb_validate             stateless and stateful feedback checks
lcc_delay_est               windowed minimum, outlier filter, srtt average
lcc_ecn_est                 marked-fraction sample and average, each from
                            registered operands
lcc_ctrl_law                excess, terms, decision and window update steps, each
                            from registered operands
lcc_recip                   reciprocal of cwnd, table and one Newton step
lcc_pace                    pace from srtt and the reciprocal, clamped
lcc_sched                   ENQ, REL and wake decisions on the window rule
lcc_release_product         length times pace, two multiply stages
lcc_release_time            release time and next release time
lcc_path_sel                path selection pipeline, score update, entropy
lcc_calendar                pacing wheel with fine and coarse levels, overflow list,
                            ready lists (sub-modules lcc_cal_*)
lcc_slot_occupancy          occupancy bits of a wheel's two head tables and the count
                            of nodes held, in the calendar and the timer wheel
lcc_wrr                     weighted round robin over the class ready lists
lcc_out                     output merge of four sources with credits
lcc_csr                     AXI4-Lite registers, profiles, commands, counters, with
                            the register read and write multiplexers, LEAD and
                            RTT_HORIZON
lcc_csr_port                AXI4-Lite write and read channels, address decode
lcc_csr_commands            CMD_CONN fields, command start, refusal and status,
                            connection read data
lcc_csr_profiles            staging profile, apply check and drain, double-buffered
                            class profiles and their register words
lcc_csr_counters            saturating error counters
lcc_ram_1r1w                RAM wrapper, behavioural or tiled from macros
lcc_fifo                    flop FIFO
==========================  =========================================================

Clock, reset and start-up
-------------------------

There is one clock of 2.2 ns and one synchronous reset. The top level
registers ``rst`` once in ``reset_reg`` and resets every unit from that
register, so the reset fan-out starts at a flop and the units leave reset
one cycle after ``rst`` falls. A reset of one cycle is enough.

The engine time register follows ``time_ns`` forward by at most its step
credit in a cycle, which grows by 8 ns a cycle up to 2^17 ns, and without
that bound until the reset sweep has ended. A backward step pulses the
TIME_BACKWARD counter and a step held back by the credit pulses
TIME_STEP_LIMITED. The feedback skid stores each record with the low 32 bits
of the engine time of the next cycle, which is the event time the
specification gives.

After reset the store writes zeros over its four bank arrays, all banks in
parallel, in NUM_CONN / 4 cycles. The calendar qualifies every RAM entry by
reset flops and is ready after 32 cycles, and the pool free map resets to
all free in flops. The top level ANDs the three done signals into one
registered init_done, which opens the request and feedback skids and is
STATUS.init_done. With the cycle of the reset register, the stream readies
rise ``NUM_CONN / 4 + 3`` cycles after ``rst`` falls from 256 connections
up, and 36 cycles after it below, where the calendar's 32 cycles take
longer.

The three stream skids are reset by ``rst || reset_reg`` and gate their
ready with that reset, so no stream transfer is taken while ``rst`` is high.
The AXI4-Lite port, ``lcc_csr_port``, is reset by ``rst`` itself and gates
its three readies and its two response valids with ``!rst``. It therefore
takes no transfer and completes no response while ``rst`` is high, and
takes transfers from the first cycle after ``rst`` falls. The register
write or read of such a transfer acts in the cycle after, when the rest of
the block has left reset.

The port drives AWREADY and WREADY from one register, gated with ``!rst``.
The register is set after a cycle in which AWVALID and WVALID are both high,
no write is taken and any accepted write is made by the end of that cycle,
and it clears after the handshake. It samples the valids in reset as well. A
master holds each valid until its handshake, so both valids are high
whenever the readies are, and a write is taken whole or not at all. A write
that the master holds across a reset is taken whole in the first cycle after
``rst`` falls. Every AXI4-Lite output comes from a register of the port, and
the gating with ``rst`` is the only path from an input port to one of them.
The port delays of the constraints leave that path 40 percent of the cycle.

Operation flow
--------------

A request that passes intake holds a pool node and becomes an ENQ operation.
ENQ appends the node to the connection's queue and writes the pool link of
the old tail in its stage 2, so any later REL of the connection reads the
new link from the RAM. An idle connection is scheduled, and its pacing node
goes to the calendar through the store's insert queue.

The calendar appends a due node to its class's ready list. The weighted
round robin pops one node a cycle and hands it to the store as a REL
operation. REL pops the head request, checks the window, selects the path,
computes the release time and writes the grant or WINDOW reject to the
output merge. It then reschedules or parks the connection.

A feedback record issues as an FB operation straight from the skid when its
bank is free. Its stateless checks run in stages 0 and 1, and its state
updates run as one-cycle recurrences from stage 3 to stage 8. The new cwnd
and inflight are final in stage 8, nine cycles after the handshake without
waiting. The pace follows through the reciprocal pipeline and is final in
stage 18.

The stage plan, the field groups with their final stages, the forwarding
slots and the issue holds are given in the Connection store manual. The
wheel structure, the port use of each calendar array and the release bound
are given in the Pacing calendar manual.

Flow control
------------

Pipelines never stall after issue. ENQ and REL issue only with an output
credit and with wheel insert credits in hand, and FB needs insert credits
only, so a stalled output stops grant work and never feedback. The output
merge keeps a FIFO of 16 records and a credit counter for each store source,
and the intake's rejects enter it through valid and ready. The feedback
client accepts a record only while fewer than two wait for their bank, and
the store stops the ``s_axis_fb`` handshake for a cycle through a register
(``s_fb_hold``) after a record kept a bank that grant work or a maintenance
operation would otherwise have taken. Each record carries its age since
the handshake, and the store gives no bank away that would delay a record
past its last pick, which bounds the issue wait of any feedback event.

RAM budget
----------

Every array is a ``lcc_ram_1r1w``. In synthesis an array of more than 4,096
bits is tiled from the platform's 128 x 64 register-file macros, and smaller
arrays stay in flops. The counts below are from Yosys elaboration of the
wrapper with the sizes listed. They were not taken from a synthesis of the
whole block, which was not run.

===========================  ================  =======  ===============  =======
Array                        Full size         Macros   Place and route  Macros
===========================  ================  =======  ===============  =======
store records                8,192 x 308       320      1,024 x 308      40
store queues                 8,192 x 50        64       1,024 x 50       8
store pacing words           8,192 x 64        64       1,024 x 64       8
store path rows              8,192 x 256       256      1,024 x 128      16
pool links                   4,096 x 26        32       1,024 x 26       8
pacing calendar, 8 arrays    2.61 Mbit         320      0.95 Mbit        119
timer wheel, 5 arrays        1.73 Mbit         212      0.52 Mbit        65
===========================  ================  =======  ===============  =======

The four store arrays of the banks come to 704 macros at full size and 72
at 1,024 connections. The record of 350 bits, which held the exposed and
heard marks that now sit in the path rows and a last_decrease of 24 bits,
took 64 and 8 more (connection store manual, Record layout). These counts
are from a Yosys elaboration of ``lcc_store_banks`` alone at each size with
``SYNTHESIS`` defined, which is not a make target. The record still takes five macro words against the
budget of four.

The calendar needs more RAM than the plan's single node array, because each
writer and reader pair of its lists has an array of its own so that inserts,
cascade, rescan and drain never share a port. Wide lanes let an entry of
every wheel array cross macro columns, so a macro row holds as many entries
as its bits allow. The wheel counts at full size are those of
``make synth SYNTH_TOP=lcc_calendar`` and ``make synth SYNTH_TOP=lcc_timer_wheel``,
and at place-and-route size they were computed from the wrapper parameters
and agree with a Yosys elaboration of each unit alone. The Pacing calendar
manual lists the arrays.

A wrapper read returns its data two cycles after ``rd_en``. A wrapper built
with INPUT_STAGE set registers both ports in front of the macros, in copies
that each drive about eight macros, and returns its data in three cycles.
A write then lands one cycle later too, so reads and writes keep their
order. Five arrays of 128 macro rows at full size use it, the calendar's
coarse and overflow links, its two fine link arrays, its ready links and the
timer wheel's overflow links.

A wrapper built with WRITE_STAGE set, and without INPUT_STAGE, registers only
the write port. Its address copies each drive about eight macros and its
data copies about eight macro rows, and a write lands one cycle later. A
read of the entry whose write waits in the stage takes the staged data, so
reads still return their data in two cycles and see every write of an
earlier cycle. The head tables of the calendar and the timer wheel use it.

A wrapper built with READ_STAGE set as well registers the read address and
row selects too, in copies that each drive about eight macros, and sends
the macros' read data through the row multiplexer to ``rd_data`` without
the output register. Reads still return their data in two cycles. Since a
read and a write both reach the array a cycle late, a read sees every write
of an earlier cycle and none of its own without a bypass. The reader two
cycles on takes the macro's clock-to-output of 218 ps and the multiplexer
into its cycle. The record, queue, pacing and path arrays of the store's
four banks use both stages. Read data is then valid only in the cycle two
after ``rd_en`` and is zero in every other cycle, since the row multiplexer
passes no row without a read. The flop build, used in simulation and for
arrays of at most 4,096 bits, gives zero in those cycles too, so a reader
that relies on held data fails in simulation as it would on the macros.
``make test T=ram`` and ``make test T=ram_macro`` check those cycles, and
``make test T=store_macro`` runs the store on the macro models.

A tiled array with either stage whose entries fit two or four to a macro
word packs that many entries into each word, in lanes chosen by the low
address bits. The wrapper takes the macro kind and lane count of least
macro area, and keeps two lanes in place of four, or one in place of two,
where that needs no more macro rows. A write puts its entry in every lane
of the word and sets only its own lane's bits of the macro's write mask,
from a lane register that each macro row keeps and that loads with the
write's stage. A read's lane is registered with its row select as one bit
for each lane of each row, so the row multiplexer picks the lane as it
picks the row, and a packed array of R rows and L lanes has the
multiplexer of an array of R x L rows with one lane. The ports, the read
latency and the behaviour of a read beside a write stay as they are,
including the bypass of the write stage, which compares whole entry
addresses. An array without a stage keeps one entry a word, because its
lane decode would reach the mask pins of every macro from the caller's
address in the cycle of the write. The pacing calendar's fine and ready
links and the timer wheel's fine links and fire list have lanes (Pacing
calendar manual, Arrays and port use). ``make test T=ram_macro`` runs
arrays of two and four lanes with each stage, at depths that do not fill
their last row.
