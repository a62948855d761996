# Lermano-CC

Lermano-CC is a multipath congestion-control and pacing engine for an
800 Gb/s NIC. It tracks up to 8,192 connections, sprays each over up to 16
path slots, and makes one transmit decision and absorbs one feedback event
per 2.2 ns cycle. The transport offers one request per packet. The engine
queues it, admits it when the connection's window has room, releases it at
its pacing time on a chosen path, and answers with a grant or a reject.
ACK, ECN-echo and trim feedback update the connection's delay, ECN, window,
pace and path scores.

The RTL is hand-written Verilog-2005 in `rtl/`, with bound SystemVerilog
checkers in `dv/checkers/` and class-based SystemVerilog testbenches in
`dv/`, run in Verilator 5.052.

## Block diagram

```
 time_ns ------> engine time (lcc_engine_time, step credit) ------------> E to every unit
 s_axis_txreq -> skid -> intake (lcc_admit) --------------> ENQ --+
 s_axis_fb ----> skid (event time) -----------------------> FB ---+--> connection store (lcc_conn_store)
 pacing calendar -> class ready lists -> WRR -------------> REL --+    4 banks, forwarding, 4 pipelines
 CSR commands (lcc_csr) ----------------------------------> CMD --+         |
 timer wheel (lcc_timer_wheel, inside the store) -------> TMO --+         +--> pacing inserts -> lcc_calendar
 scrub walker (lcc_scrub_walk) ---------------------------> SCRUB +         +--> timer inserts -> lcc_timer_wheel
 m_axis_txgnt <- skid <- output merge (lcc_out) <- grants, probes, rejects -+
 s_axil <-> lcc_csr: profiles, commands, counters, connection read
```

## Features

- Four-bank connection store with per-field forwarding, so feedback for one
  connection can issue every cycle, and grant work and feedback alternate
  priority on a bank.
- Feedback validation with a counter for every reason, windowed minimum and
  EWMA RTT with floor and outlier rejection, ECN fraction, a fixed-point
  window law with at most one decrease per srtt, and pace from a table plus
  Newton reciprocal.
- Weighted random path selection over per-slot scores (MP_EN). A slot
  changes its entropy only on evidence against it: its own grant or probe
  left unanswered, or trims and NACKs on it. A slot that carries no grant
  for a timer period is taken out of the data draw and checked by a probe
  on its current entropy, so on a network that loses nothing no slot is
  ever recycled.
- A two-level pacing calendar (4,096 slots of 16 ns and 4,096 of 16.384 us)
  with an overflow list and per-class ready lists, served by weighted round
  robin.
- Engine time that follows a large forward step of `time_ns` in bounded
  increments, and a background scrub that visits every connection once in
  16 x NUM_CONN cycles and keeps its stored times within range.
- A timeout tracker whose timer wheel fires a retransmission timer for every
  open connection. A fire writes off lost bytes, backs off, sends a probe
  and checks idle path slots. Timeout operations share the store's
  maintenance pipeline with commands and the scrub, one operation a cycle.
- Eight class profiles with a staging copy and double-buffered active
  profiles, connection open, close and read commands, and 30 saturating
  error counters behind AXI4-Lite. `sw/lcc_regs.h` gives the register map.
- Build options MP_EN and TRIM_EN, and the sizes NUM_CONN, NUM_PATHS and
  NUM_REQ.

The interface specification, the architecture manual, the connection store
and pacing calendar manuals, the design review, the verification plan, the
formal proofs and the system results are in `doc/`.

## Build and test

The test command is

```
make -k -j<cores> --output-sync=target ci
```

which `.ci/run` runs with the machine's core count. It runs lint,
elaboration, the tests, the coverage check, the proofs and the planted
faults as one parallel make, starts the longest jobs first, and prints the
summaries of the tests, the coverage, the proofs and the planted faults at
the end.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the four shipped builds (`rtl/lcc.f`, `rtl/lcc_mp0.f`, `rtl/lcc_trim0.f`, `rtl/lcc_pnr.f`) and on the tiled RAM; waivers with their reasons in `rtl/lint_waivers.vlt` and `mk/lint.mk` |
| `make elab` | Yosys `read_slang` of each build; fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit, top-level and system test; `make test T=name` runs one, `SEED=n` changes the seed, `TEST_DIR=dir` moves the results; the tests in `dv/known_fail.mk` run but do not fail the target |
| `make formal` | SymbiYosys proofs at reduced sizes, listed in the formal proofs manual; `make -j4 formal` runs four at a time |
| `make mutants` | applies each planted fault of `dv/mutants/table.tsv` (deliberate test bugs) to a copy of the tree and runs its unit tests, `MUTANT_JOBS` rows at a time (four unless set), with the equivalence proof of each waived row; the copy holds the files git tracks, so commit or add a new file first; the summary gives the kill rates of the unit tests and of the top-level suite |
| `make mutants-top` | runs the same rows against the top-level tests that reach their units; not run in CI |
| `make ci` | lint, elaboration, tests, coverage check, proofs and the planted faults of `MUTANT_CI_ROWS` in one make, longest jobs first; the top-level tests run once, on the coverage build; the three tests of `LCC_CI_LEFT_OUT` do not run; run by `.ci/run` |
| `make test-long` | the three tests that CI leaves out for its processor-time budget: `top_release_beyond_horizon` and `top_idle_stored_times`, which need about 8.4 million cycles each, and `system_throughput_full_size` |
| `make coverage` | every top-level test on the coverage build under `build/coverage`, then the coverage check: RTL line and branch points with the exclusions of `dv/coverage/exclusions.tsv` and the 73 cover points of `dv/checkers/lcc_top_cover.sv`; fails below 90% of line or branch points, on a stale exclusion, on a test without coverage data or on a cover point never hit; report in `build/coverage/coverage_report/`; `T=` selects tests |
| `make synth` | OpenROAD-flow-scripts hierarchical synthesis on ASAP7 from `syn/` at full size, then OpenSTA at the slow corner and 2.2 ns through `syn/synth_timing.tcl`, which prints WNS, TNS, the ten worst paths, each unit's area, flops and macros, and the RAM wrappers left in flops, and fails if any of these is missing; `make synth SYNTH_VARIANT=pnr` does the same at 1,024 connections with 8 paths, and `make synth SYNTH_TOP=<module>` maps one module alone at full size; not run in CI |
| `make pnr` | OpenROAD-flow-scripts floorplan, placement, CTS, global and detailed route and final report on ASAP7 from `syn/` at 1,024 connections with 8 paths, both corners (WC, BC) and 2.2 ns, then `syn/pnr_report.py`, which prints for each stage (floorplan, place, cts, grt, route, finish) whether it was reached and, if so, setup WNS and TNS and hold slack at each corner, area, utilization, macro count, the DRC count and the worst path of each corner, and fails on a stage not reached or a figure missing; `make pnr PNR_TOP=<module>` lays out one module alone at full size, sharing the synthesis of `make synth SYNTH_TOP=<module>`; `NUM_CORES=n` sets the threads; not run in CI, and the whole block does not fit a 24 GB machine (results manual, Layout) |
| `make pnr_report` | the report of `make pnr` alone, from the results already there; `PNR_TOP=<module>` as for `make pnr`, `PNR_WORK=<dir>` reads another tree's `build/orfs` |
| `make gate_reset` | the netlist of `make synth SYNTH_TOP=lcc_store_feedback` in Icarus Verilog with the platform's RVT cell models, from every flop at X: holds reset 16 cycles with the other inputs at 0, then fails if a control output (`GATE_CONTROL`) has an X or Z bit in any of the next 16 cycles; `GATE_TOP=<module> GATE_CONTROL="<outputs>"` checks another unit; not run in CI |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
GNU make, g++ and Python 3. `.ci/run` installs from Debian whichever of
make, g++, Verilator, Yosys and Python is missing, and stops with a message
if slang, SymbiYosys or a Yosys with `read_slang` is missing, since Debian
packages none of these.

## Measured results

| Measurement | Target | Measured | Make target |
|---|---|---|---|
| grants a cycle, 200,000 cycles, random connections, 10% back-to-back | 0.95 | 0.989 | `make test T=system_throughput` |
| feedback events a cycle, same run | 0.95 | 0.983 | `make test T=system_throughput` |
| feedback handshake to new window, every event of that run | at most 12 cycles | 11 | `make test T=system_throughput` |
| the same three at full size | 0.95, 0.95, 12 cycles | 0.994, 0.989, 11 | `make test T=system_throughput_full_size` |
| the same three with every timer armed at the RTO_MIN floor, one fire in 32 cycles | 0.95, 0.95, 12 cycles | 0.980, 0.985, 11, with acknowledgements at most 667 ns late and 5.2% back-to-back (known issues) | `make test T=system_throughput_timers` |
| feedback handshake to new window with profile applies every 100 to 500 cycles | at most 12 cycles | 11 cycles over 29,042 events and 67 applies | `make test T=top_apply_latency` |
| feedback handshake to new window with two maintenance takes aimed at one waiting record | at most 12 cycles | 12 (13 before the rule that a record loses its bank once at most) | `make test T=store_fb_takes` |
| paced releases within 32 ns at 80% grant load, release time exact | 99%, every one | every one of 48,037 exact | `make test T=system_pacing` |
| Jain's index, 16 connections, 8 paths, shared 800 Gb/s bottleneck, 5% malformed feedback, one path blackholed at RTT 50 | 0.9 within 50 RTTs and in every later window | 0.9543 at RTTs 5 to 10; lowest later window 0.8004 at RTTs 55 to 60, 2 of the 20 below 0.9 (known issues); bottleneck 74% to 99% busy by window | `make test T=system_noisy` |
| data packets on the blackholed path more than three timer periods after it died | 0 | 0 in `system_dead_path`, 0 in `system_noisy` | `make test T=system_dead_path`, `make test T=system_noisy` |
| reciprocal relative error, every cwnd from 1 to 2^22 - 1 | 2^-12 | 6.1e-5 (2^-14) | `make test T=fbmath_recip_exhaustive` |
| planted faults killed, 118 rows over all 41 RTL files | 95% | 94 of the 100 rows run (94.0%): M01 to M43 from the last CI run (39 killed, M15 waived), and 55 of the 60 new rows run (M59 waived on its proof, M46, M58 and M92 changes the specification allows, M94 without a test yet); 18 new rows not run | `make mutants MUTANT_JOBS=2` |
| planted faults killed by the top-level suite alone | none | 2 of the 2 rows run (M44, M65) | `make mutants-top` |
| top-level tests at random initial values of seeds 2 and 3 | every one passes | 60 of 60 default-build tests passed at each seed; the other seven not run | `make test T=... SEED=2 TEST_DIR=build/seed2` |
| RTL line and branch points hit, all 74 top-level tests, 3 points excluded, tree at 81cee36 | 90% | 98.4% and 97.1% | `make coverage` |
| the same, the 72 top-level tests of the CI check, last CI run | 90% | 96.9% (438 of 452) and 94.7% (864 of 912) | `make ci` |
| test plan cover points hit | every one | 73 of 73 | `make coverage` |
| WNS and TNS at 2.2 ns, full size, tree at commit 81cee36 | 0 | -457.1 ps, -487,837.6 ps | `make synth` |
| cell area, flops and macros at full size, same run | none | 701,444 um2 in 1,047,803 cells, 139,108 flops, 2,048 `fakeregfile_128x64` macros (16.8 Mbit, 563,585 um2): calendar 640, store 1,408 of which timer wheel 608 | `make synth` |
| WNS and TNS at 2.2 ns, 1,024 connections and 8 paths, tree at the start of these changes (087efde) | 0 | -1,091.8 ps, -1,262,433.2 ps | `make synth SYNTH_VARIANT=pnr` |
| cell area, flops and macros at that size, same run | none | 240,129 um2, 118,513 flops, 440 macros, every one of the 32 RAM wrappers in macros: calendar 192, store 248 of which timer wheel 160 | `make synth SYNTH_VARIANT=pnr` |
| macros with narrow arrays packed two or four entries a word, computed from the RAM wrapper's parameters, not synthesized | none | calendar 416 and timer wheel 384 at full size, 156 and 124 at 1,024 connections; whole block 1,600 and 368 | results manual, Packed link arrays |
| WNS at 2.2 ns of modules mapped alone, full size | 0 | whole calendar 364.6 ps, head table 846.4 ps, timer wheel 442.7 ps, store bank arrays 1,176.5 ps, `lcc_sched` 10.9 ps; whole store -836.7 ps, `lcc_store_issue` -1,166.2 ps, `lcc_store_feedback` 139.8 ps (-310.7 ps before this round), `lcc_ctrl_law` 376.1 ps (-178.1 ps), `lcc_ecn_est` 297.2 ps (-203.3 ps), `lcc_store_window` 156.2 ps, `lcc_store_path_update` 73.6 ps, `lcc_store_profiles` 1,169.4 ps, `lcc_store_release_records` 475.8 ps, `lcc_store_release` -135.4 ps (next_release recurrence, first run), `lcc_delay_est` 120.6 ps, `lcc_recip` 693.4 ps, `lcc_pace` 671.0 ps, all with 30% port delays | `make synth SYNTH_TOP=<module>` |

The system results manual defines each measurement. Every proof of
`make formal` holds: the store's forwarding slots (unbounded, and bounded at
20 cycles in a mixed configuration), the skid buffer, the FIFO, the output
merge's credits, and the calendar's conservation bounded at 58 cycles.
In the last run of `.ci/run`, on a clean clone of the tree before these
notes, lint and elaboration were clean on every build, 148 tests passed and
`system_noisy` failed as listed below, the coverage check passed, every
proof held, and 39 planted faults were killed with M15 waived. The run took
25 minutes on an 8-core machine shared with one synthesis run.

## Known issues

| Issue | Kind | Reason |
|---|---|---|
| Fewer back-to-back feedback records with timers at the floor | weakness | In `system_throughput_timers` the engine's request pool grows to about 500 requests, and each acknowledgement then covers one grant. The test's feedback source keeps up with the feedback port only because it sends an acknowledgement that is more than 500 ns late as one record and never splits it into a back-to-back pair. So in the last CI run 5.2% of its acknowledging records repeated the connection of the record before, against 9.8% in `system_throughput` and the 10% of the requirement, and the worst lag was 667 ns against the test's own limit of 1 us. Before this rule the test failed that limit with 1,097 ns. |
| Fairness after a black hole | failing test | `system_noisy` sends no data packet on the blackholed path after three timer periods, but its Jain's index falls to 0.8762 and 0.8004 in the two windows after the black hole (RTTs 50 to 60), against 0.9 required, with no scoreboard error. Run once each with `+SEED=5` and `+SEED=6` in place of 3 the lowest later window was 0.7790 and 0.8764. Connections that had much of their window on slots of the dead path keep those bytes in inflight until the write-off two fires after they were sent and make few grants meanwhile. With the silent-slot rule taken out of the same RTL the index was 0.9241 at seed 3 and 0.7993 at seed 5, so the rule costs margin at some seeds, and the windows after a black hole were below 0.9 at some seeds before it too. |
| Store issue starvation bounds | failing test | Three bounds of the specification's Ordering section do not hold in the issue stage. A stream of feedback records, one a cycle for one bank, keeps a command from its bank in three picks in a row where two are allowed, so the command can issue in five cycles in a row where four are allowed, since each record has a younger one behind it. Feedback does not yield a bank to grant work whose queue head has the record's entry, even when the queue is empty and the head is stale, so grant work can lose three conflicts in a row. The proofs `store_issue`, `store_issue_command` and `store_issue_grant` are listed as refuted, and `formal_store_issue_refuted` and `formal_store_issue_takes_refuted` fail on the grant work bound. The formal proofs manual gives the counterexamples. |
| Path probing | weakness | A probing slot comes back only through its connection's probe, one a fire, and a probe acknowledged after the next active fire is ignored. A slot that carries no grant in a timer period while another slot does is silent and drops to score 0, so a connection that makes fewer grants in a period than it has slots recycles and probes its unused slots over and over, one probe a fire, and `top_timer_path_check` runs on one slot for that reason. ECN marks lower a slot's score but never recycle it, so a path that only marks keeps its entropy until timer charges at score 0 recycle it. The last live slot of several is never recycled by NACKs. |
| Timer edge cases | weakness | A probe's acknowledgement is matched by its echo, not its epoch, so if NACKs recycle a probing slot while its probe is out, the acknowledgement ends the probing of the new epoch. A grant issued just before a fire but released after its boundary is credited by its echo to the other bucket. A stalled output delays fires without bound, because a timeout operation waits for an output credit. |
| Feedback behind a long-waiting timeout operation or command | weakness, specified | Feedback of a connection whose command has waited 64 counted cycles, or whose timeout operation has waited 64 cycles, is held, and other connections' feedback can then wait at the port up to 20 cycles behind a timeout operation and up to 34 counted cycles behind a command. The store checker allows 3 cycles for such a hold, and credits one cycle to a timeout operation's connection in each cycle a timeout operation issues. |
| Command behind a held request | weakness, specified | A command waits for every earlier request of its connection, so it waits as long as the output holds back such a request's arrival operation, or as long as a timeout operation holds the request at the head of its bank's queue. Those cycles do not count toward its 100-cycle start bound, and its connection's feedback is not held in them. No test reaches a command that has waited 64 counted cycles and then has an earlier request held back, so a copy of the design that held feedback in such cycles passed `store`, `store_command_wait` and `store_timers`. |
| Scrub of a busy connection | weakness, specified | A SCRUB is dropped (SCRUB_SKIPPED) when operations of its connection keep it in flight through its 64-cycle window. After about 11 dropped visits in a row at 8,192 connections a stored time can be misjudged once, with the bounded effects given in the specification (Limits). A minimum window more than 2^16 - 2^8 units old (about 67 ms) is not cleared by a READ or the scrub, which at full size needs about 230 missed visits in a row. |
| Lag after a forward time step | weakness, specified | Engine time follows a step beyond 2^17 ns at 8 ns a cycle, so a one-second step takes about 0.38 s to follow. Meanwhile RTT samples are dropped as FB_TS_FUTURE and the release time field lags the transport's clock. `top_release_beyond_horizon` therefore needs about 8.4 million cycles to reach a release 67.5 ms ahead, just beyond the coarse wheel, and `top_idle_stored_times` as many to idle past the 2^26 ns range of min_start. They took 688 s and 546 s in the last CI run, the first with its release then 72 ms ahead, and each has its own time-out of 1,800 s. On a shared machine the release test at 67.5 ms took 638 s of processor time and the idle test 473 s (`make test T=top_release_beyond_horizon`, `make test T=top_idle_stored_times`). |
| Out-of-range feedback below full size | weakness | Feedback for a connection at or above NUM_CONN no longer waits behind, or holds, the connection that shares its low bits, but releases of that connection still wait while such a record is queued. |
| Feedback latency margin | weakness | A feedback record loses its bank at most once, to grant work or to a forced command, TMO or SCRUB, so a record that is not held reaches its window update at most 12 cycles after its handshake, and the store checker asserts 9 cycles from `s_fb` and 12 from the handshake. `store_fb_takes` and `store_fb_takes_timers` reach 12 and the throughput tests 11, so the worst case has no cycle to spare. Feedback now searches its window, decrease and delay groups a stage early and takes the values of the operation one stage ahead from that operation, which keeps the window final at stage 8 but wins no cycle either. |
| Reference model | weakness | The model pins a fire's boundary only through a probe or a READ. A feedback event whose echo falls inside a boundary's range splits the candidate states, and with every timer at the floor most fires send no probe, so the split candidates go on to differ in inflight and ai_count. Candidates that differ only in ai_count are kept as one with a list of its values. A list that would hold more than 2,048 values is dropped, at the size where the same states kept apart would have left exact checking, and a READ then does not check that candidate's ai_count. The scoreboard counts such READs at the end of the test. A late fire's due tick is kept as a range, so only the explicit check of `top_timer_late_fire` and the later probe catch a wrong due tick. That test makes a fire late only by filling the 16-deep output buffer for probes and close rejects. |
| Planted faults of free order | weakness | M46 and M58 change the order in which due calendar nodes leave, across banks of the drain and within a slot. The specification bounds each release but leaves that order free, so no test from it can kill them, and by reading neither copy is equivalent. They count as not killed. |
| Reset in the test environment | weakness | `lcc_env::reset` marks the reset before it waits for the falling edge, so a reset called at a falling edge drops the stream valids a cycle before `rst` rises, which the stream checkers report. `top_reset_mid_traffic` waits for a clock edge first. |
| Planted fault waivers | weakness | The waivers of M15 and M59 rest on a SymbiYosys miter (`formal/cal_ready_planted.sby`) that assumes, as both users of the ready list guarantee, that a pop names a class that is not empty. The calendar takes that from its port contract, which the calendar checker asserts in simulation but no proof shows at the top level. CI does not run the waivers' proofs. |
| RAM and record size | weakness | The record is 349 bits with the timer fields, against about 170 in the requirements. The pacing calendar had 640 macros at full size and 192 at 1,024 connections, and the timer wheel 608 and 160, in the synthesized netlists. The RAM wrapper now packs arrays of up to half a macro word two or four entries a word, which by its parameters gives 416, 156, 384 and 124. These packed counts were not synthesized. The store's pool links have no register stage at the RAM and are not packed, and no test packs an array without a stage. |
| Close flush | weakness | A close rejects its pending requests at one every three cycles. |
| Connection store size | weakness | The field groups are in `rtl/lcc_store_record_fields.v` and `rtl/lcc_store_queue_fields.v`. `rtl/lcc_conn_store.v` is still 835 lines, above the house limit of about 600, although all but about 30 of them are port lists, wire declarations and the named port connections of its nine sub-modules. `rtl/lcc_store_issue.v` grew to 764 lines with the per-outcome picks of the issue logic, and `rtl/lcc_store_feedback.v` to 717 before its control law and window update, path slot update and profile lookups went into modules of their own (605 lines now, and `rtl/lcc_store_release.v` 574 with its records apart). |
| Calendar proof | weakness | The calendar proof is bounded at 58 cycles on two fixed time lines. It does not show that every node is released, where the cascade places a node, or the overflow rescan, so a fault that loses a node is caught only in simulation. |
| Calendar engine checker | weakness | The engine checker's queue overrun check reported one overrun in `calendar_all_pnr` when bound to an expression, which a check of the same values found to be false. Bound to plain registers it passes, which points to a Verilator evaluation order effect, not a design fault. |
| Timing and area | failing | `make synth` now completes at full size with hierarchical synthesis, in 62 minutes for the tree at the start of these changes and 88 minutes on a loaded machine for 81cee36. The first gave WNS -8,205.8 ps, from the store's bank read address, which came from the issue logic of `lcc_store_issue` without a register and reached every macro of a bank. The RAM wrapper's read stage now registers the address and row selects in front of the macros and returns the macros' data through the row multiplexer two cycles after the read, as before, and the head tables of the calendar and the timer wheel with one read port use it too. The run of 81cee36 gave WNS -457.1 ps and TNS -487,837.6 ps over 2,304 failing endpoints, worst from the maintenance operation's connection through the issue decisions into the timer wheel's fire list. Its other groups end at the feedback error counters (-453.1 ps), in the release product (-433.2 ps), at the window, delay and timer slots of the record fields (-427.0 ps), at the insert credits (-294.3 ps), inside the feedback pipeline (-240.1 ps), at the bank arrays' read address registers (-204.5 ps), and at the output merge and the scrub walker (-51.0 ps and less). After that run the feedback error counts, the bounded pace in front of the release product and the apply step's results got registers, and the insert credit count, the fire list pop, the output merge's credits and the scrub walker's ready took the issue results a cycle later from registers. `make synth SYNTH_TOP=lcc_conn_store` then gave -836.7 ps against its 30% port delays, worst from `s_scrub_addr` through the issue decisions to `s_scrub_ready` and `out_reserve`, and -577.2 ps to the bank arrays' read address registers. The issue history in `lcc_store_issue` still ends paths from the maintenance pipeline (-155.1 ps in the first run). In the feedback pipeline the window update did the window group's forwarding search and the control law's apply step in one cycle. The search now runs a stage earlier into the law's operand registers, and `lcc_store_feedback` mapped alone gives 139.8 ps where it gave -310.7 ps, but the whole store has not been synthesized with it. Mapped alone, `lcc_store_release` fails by 135.4 ps in its next_release recurrence, from the pacing group's value through the release time to the value it pushes, and by 54.8 ps from the live timer fields through the grant decision to their new marks. The release product's bounded pace view failed by 394.2 ps in a whole-store run before the pace register. The tree as it stands was not synthesized as a whole, and `make pnr` was not run. The results manual gives the figures by unit (Timing by unit). |
| Coverage run time | weakness | On the coverage build `top_release_beyond_horizon` and `top_idle_stored_times` take about 1,450 s and 1,400 s of processor time, so CI runs them on the plain build and leaves them out of its coverage check. `make coverage` runs every top-level test, those two included. Without them the calendar's overflow list and cascade are reached only by unit tests. |
| Timer wheel overflow walk | weakness | No top-level test runs the walk of the timer wheel's overflow list, so `lcc_timer_wheel.v` has 19 of 24 line points and 44 of 56 branch points in the coverage of the top-level tests. The unit test `timer_wheel_overflow` runs it. |
