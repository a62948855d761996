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
  that times out, that carries no grant for a whole timer period while
  another slot does, or that trims recycle to a new entropy, carries only a
  probe until that probe is acknowledged.
- A two-level pacing calendar (4,096 slots of 16 ns and 4,096 of 16.384 us)
  with an overflow list and per-class ready lists, served by weighted round
  robin.
- Engine time that follows a large forward step of `time_ns` in bounded
  increments, and a background scrub that visits every connection once in
  16 x NUM_CONN cycles and keeps its stored times within range.
- A timeout tracker whose timer wheel fires a retransmission timer for every
  open connection. A fire writes off lost bytes, backs off, sends a probe
  and times out silent path slots. Timeout operations share the store's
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
make lint elab test formal mutants
```

CI runs the same checks through `.ci/run` as one parallel make,
`make -k -j<cores> --output-sync=target ci`, which starts the longest jobs
first and prints the summaries of the tests, the proofs and the planted
faults at the end.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the four shipped builds (`rtl/lcc.f`, `rtl/lcc_mp0.f`, `rtl/lcc_trim0.f`, `rtl/lcc_pnr.f`) and on the tiled RAM; waivers with their reasons in `rtl/lint_waivers.vlt` and `mk/lint.mk` |
| `make elab` | Yosys `read_slang` of each build; fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit, top-level and system test; `make test T=name` runs one, `SEED=n` changes the seed, `TEST_DIR=dir` moves the results; the tests in `dv/known_fail.mk` run but do not fail the target |
| `make formal` | SymbiYosys proofs at reduced sizes, listed in the formal proofs manual; `make -j4 formal` runs four at a time |
| `make mutants` | applies each planted fault of `dv/mutants/table.tsv` (deliberate test bugs) to a copy of the tree and runs its tests, `MUTANT_JOBS` rows at a time (four unless set); the copy holds the files git tracks, so commit or add a new file first |
| `make ci` | lint, elaboration, tests, proofs and planted faults in one make, longest jobs first; run by `.ci/run` |
| `make coverage` | Verilator line and toggle coverage of every top-level test, merged into `build/coverage/merged.dat`, with a table by RTL file in `build/coverage/by_file.txt`; not run in CI |
| `make synth` | OpenROAD-flow-scripts synthesis on ASAP7 from `syn/` at full size, then OpenSTA at the slow corner and 2.2 ns through `syn/synth_timing.tcl`, which prints WNS, TNS, the ten worst paths and each unit's area, flops and macros, and fails if any of these is missing; `make synth SYNTH_VARIANT=pnr` does the same at 1,024 connections with 8 paths, and `make synth SYNTH_TOP=<module>` maps one module alone at full size; not run in CI |
| `make pnr` | OpenROAD-flow-scripts place and route at 1,024 connections with 8 paths; not run in CI and not yet run on the whole block |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
GNU make, g++ and Python 3. `.ci/run` installs from Debian whichever of
make, g++, Verilator, Yosys and Python is missing, and stops with a message
if slang, SymbiYosys or a Yosys with `read_slang` is missing, since Debian
packages none of these.

## Measured results

| Measurement | Target | Measured | Make target |
|---|---|---|---|
| grants a cycle, 200,000 cycles, random connections, 10% back-to-back | 0.95 | 0.989 | `make test T=system_throughput` |
| feedback events a cycle, same run | 0.95 | 0.984 | `make test T=system_throughput` |
| feedback handshake to new window, every event of that run | at most 12 cycles | 11 | `make test T=system_throughput` |
| the same three at full size | 0.95, 0.95, 12 cycles | 0.994, 0.989, 11 | `make test T=system_throughput_full_size` |
| the same three with every timer armed at the RTO_MIN floor, one fire in 32 cycles | 0.95, 0.95, 12 cycles | 0.980, 0.984, 11 (the test fails on its acknowledgement lag, known issues) | `make test T=system_throughput_timers` |
| feedback handshake to new window with profile applies every 100 to 500 cycles | at most 12 cycles | 12 cycles over 28,839 events and 67 applies | `make test T=top_apply_latency` |
| paced releases within 32 ns at 80% grant load, release time exact | 99%, every one | every one of 48,047 exact | `make test T=system_pacing` |
| Jain's index, 16 connections, 8 paths, shared 800 Gb/s bottleneck, 5% malformed feedback, one path blackholed at RTT 50 | 0.9 within 50 RTTs and in every later window | 0.9543 at RTTs 5 to 10; lowest later window 0.8004 at RTTs 55 to 60, 2 of the 20 below 0.9 (known issues); bottleneck 74% to 99% busy by window | `make test T=system_noisy` |
| data packets on the blackholed path more than three timer periods after it died | 0 | 0 in `system_dead_path`, 0 in `system_noisy` | `make test T=system_dead_path`, `make test T=system_noisy` |
| reciprocal relative error, every cwnd from 1 to 2^22 - 1 | 2^-12 | 6.1e-5 (2^-14) | `make test T=fbmath_recip_exhaustive` |
| planted faults caught, 40 rows | 30 | 39 killed, 1 waived as equivalent | `make mutants` |
| RTL line and branch points hit, 61 of the 65 top-level tests | 90% | 97% and 94% | `make coverage` |
| WNS and TNS at 2.2 ns, full size, tree before the store split | 0 | -13,252 ps, -122,170,008 ps | `make synth` |
| WNS and TNS at 2.2 ns, 1,024 connections and 8 paths, tree before the link read fixes | 0 | -2,199 ps, -11,786,166 ps | `make synth SYNTH_VARIANT=pnr` |
| cell area at that size | none | 215,454 um2 in 710,236 cells, of which 440 `fakeregfile_128x64` macros | `make synth SYNTH_VARIANT=pnr` |
| cell area at full size, tree before the store split | none | 508,627 um2 in 641,211 cells, of which 1,536 `fakeregfile_128x64` macros 422,689 um2 and 90,046 flops 32,822 um2 | `make synth` |
| WNS at 2.2 ns of modules mapped alone, full size | 0 | calendar engine 286.6 ps, ready list 327.9 ps, search 764.5 ps, drain 568.1 ps, head table 579.7 ps, `lcc_sched` 10.9 ps, store bank arrays 854.8 ps, timer wheel 578.1 ps; whole calendar -628.3 ps before the head tables' write stage | `make synth SYNTH_TOP=<module>` |

The system results manual defines each measurement. Every proof of
`make formal` holds: the store's forwarding slots (unbounded, and bounded at
20 cycles in a mixed configuration), the skid buffer, the FIFO, the output
merge's credits, and the calendar's conservation bounded at 58 cycles.
In the last run of `.ci/run`, on a clean clone of the tree before these
notes, 140 tests passed, and `system_throughput_timers` and `system_noisy`
failed as listed below. Every proof held and 39 planted faults were killed,
with M15 waived. The run took 16 minutes on an 8-core machine, with one
synthesis run beside it.

## Known issues

| Issue | Kind | Reason |
|---|---|---|
| Acknowledgement lag with timers at the RTO_MIN floor | failing test | `system_throughput_timers`, with fires at the specified largest rate of one in 32 cycles, measured 0.980 grants and 0.984 feedback events a cycle and a worst feedback latency of 11 cycles, all within target. It fails only because an acknowledgement went out 1,097 ns after it fell due, above the test's own limit of 1 us. The lag is a backlog of the test's feedback source, which the feedback port limits in both throughput tests. A record carries about one grant, so the backlog stays small only while the port takes as many records as there are grants. In intervals with bursts of probes a record carried fewer grants, the backlog grew, and it stayed near 1 us to the end of the run. The limit on the lag was left as it is (system results manual, Throughput with every timer armed). |
| Fairness after a black hole | failing test | `system_noisy` sends no data packet on the blackholed path after three timer periods, but its Jain's index falls to 0.8762 and 0.8004 in the two windows after the black hole (RTTs 50 to 60), against 0.9 required, with no scoreboard error. Run once each with `+SEED=5` and `+SEED=6` in place of 3 the lowest later window was 0.7790 and 0.8764. Connections that had much of their window on slots of the dead path keep those bytes in inflight until the write-off two fires after they were sent and make few grants meanwhile. With the silent-slot rule taken out of the same RTL the index was 0.9241 at seed 3 and 0.7993 at seed 5, so the rule costs margin at some seeds, and the windows after a black hole were below 0.9 at some seeds before it too. |
| Path probing | weakness | A probing slot comes back only through its connection's probe, one a fire, and a probe acknowledged after the next active fire is ignored. A slot that carries no grant in a timer period while another slot does is silent and drops to score 0, so a connection that makes fewer grants in a period than it has slots recycles and probes its unused slots over and over, one probe a fire, and `top_timer_path_check` runs on one slot for that reason. ECN marks lower a slot's score but never recycle it, so a path that only marks keeps its entropy until timer charges at score 0 recycle it. The last live slot of several is never recycled by NACKs. |
| Timer edge cases | weakness | A probe's acknowledgement is matched by its echo, not its epoch, so if NACKs recycle a probing slot while its probe is out, the acknowledgement ends the probing of the new epoch. A grant issued just before a fire but released after its boundary is credited by its echo to the other bucket. A stalled output delays fires without bound, because a timeout operation waits for an output credit. |
| Feedback behind a long-waiting timeout operation or command | weakness, specified | Feedback of a connection whose command has waited 64 counted cycles, or whose timeout operation has waited 64 cycles, is held, and other connections' feedback can then wait at the port up to 20 cycles behind a timeout operation and up to 34 counted cycles behind a command. The store checker allows 3 cycles for such a hold, and credits one cycle to a timeout operation's connection in each cycle a timeout operation issues. |
| Command behind a held request | weakness, specified | A command waits for every earlier request of its connection, so it waits as long as the output holds back such a request's arrival operation, or as long as a timeout operation holds the request at the head of its bank's queue. Those cycles do not count toward its 100-cycle start bound, and its connection's feedback is not held in them. No test reaches a command that has waited 64 counted cycles and then has an earlier request held back, so a copy of the design that held feedback in such cycles passed `store`, `store_command_wait` and `store_timers`. |
| Scrub of a busy connection | weakness, specified | A SCRUB is dropped (SCRUB_SKIPPED) when operations of its connection keep it in flight through its 64-cycle window. After about 11 dropped visits in a row at 8,192 connections a stored time can be misjudged once, with the bounded effects given in the specification (Limits). A minimum window more than 2^16 - 2^8 units old (about 67 ms) is not cleared by a READ or the scrub, which at full size needs about 230 missed visits in a row. |
| Lag after a forward time step | weakness, specified | Engine time follows a step beyond 2^17 ns at 8 ns a cycle, so a one-second step takes about 0.38 s to follow. Meanwhile RTT samples are dropped as FB_TS_FUTURE and the release time field lags the transport's clock. `top_release_beyond_horizon` therefore needs about 8.4 million cycles to reach a release 67.5 ms ahead, just beyond the coarse wheel, and `top_idle_stored_times` as many to idle past the 2^26 ns range of min_start. They took 688 s and 546 s in the last CI run, the first with its release then 72 ms ahead, and each has its own time-out of 1,800 s. On a shared machine the release test at 67.5 ms took 638 s of processor time and the idle test 473 s (`make test T=top_release_beyond_horizon`, `make test T=top_idle_stored_times`). |
| Out-of-range feedback below full size | weakness | Feedback for a connection at or above NUM_CONN no longer waits behind, or holds, the connection that shares its low bits, but releases of that connection still wait while such a record is queued. |
| Feedback latency margin | weakness | The worst window update in `system_throughput`, `system_throughput_full_size` and `system_throughput_timers` takes 11 of the 12 cycles allowed. A command, TMO or SCRUB that takes the bank of a waiting record adds a cycle, and two such takes within the few cycles that one record waits would make 13, which no test has shown. |
| Reference model | weakness | The model pins a fire's boundary only through a probe or a READ. A feedback event whose echo falls inside a boundary's range splits the candidate states, and with every timer at the floor most fires send no probe, so the split candidates go on to differ in inflight and ai_count. Candidates that differ only in ai_count are kept as one with a list of its values. A list that would hold more than 2,048 values is dropped, at the size where the same states kept apart would have left exact checking, and a READ then does not check that candidate's ai_count. The scoreboard counts such READs at the end of the test. A late fire's due tick is kept as a range, so only the explicit check of `top_timer_late_fire` and the later probe catch a wrong due tick. That test makes a fire late only by filling the 16-deep output buffer for probes and close rejects. |
| Planted fault M15 | weakness | The waiver of M15 was shown by reading the RTL, not with eqy or mcy. Its reason was re-read against the ready list with its RAM input stage and still holds. |
| RAM and record size | weakness | The record is 349 bits with the timer fields, against about 170 in the requirements. The pacing calendar needs 2.65 Mbit (640 macros) at full size and the timer wheel 608 macros, well above the plan's estimates. |
| Close flush | weakness | A close rejects its pending requests at one every three cycles. |
| Connection store size | weakness | The field groups are in `rtl/lcc_store_record_fields.v` and `rtl/lcc_store_queue_fields.v`. `rtl/lcc_conn_store.v` is still 832 lines, above the house limit of about 600, although all but about 30 of them are port lists, wire declarations and the named port connections of its nine sub-modules. The other store files hold 87 to 689 lines each. |
| Calendar proof | weakness | The calendar proof is bounded at 58 cycles on two fixed time lines. It does not show that every node is released, where the cascade places a node, or the overflow rescan, so a fault that loses a node is caught only in simulation. |
| Calendar engine checker | weakness | The engine checker's queue overrun check reported one overrun in `calendar_all_pnr` when bound to an expression, which a check of the same values found to be false. Bound to plain registers it passes, which points to a Verilator evaluation order effect, not a design fault. |
| Timing and area | failing | `make synth` at full size finished once, on the tree before the store split, after 137 minutes (130 in flat ABC), with WNS -13,252 ps and TNS -122,170,008 ps at 2.2 ns, worst in the calendar engine's link read. `make synth SYNTH_VARIANT=pnr` of the tree before the link read fixes gave WNS -2,199 ps and TNS -11,786,166 ps, worst in the head table write of the calendar and the timer wheel. Later full-size runs ran out of memory in ABC once and did not finish in time twice, the last one still in ABC after three hours. The link arrays of the calendar engine, the ready list and the drain now meet 2.2 ns through a register stage in front of the macros, and the drain has eight banks so that the extra cycle keeps `system_throughput` at its figure (results manual, Timing by unit). The head tables, `lcc_sched` and the store's bank arrays now meet 2.2 ns alone. `lcc_calendar` as a whole failed by 628.3 ps in the write data of the two-copy fine direct head table, which then got the RAM wrapper's write stage, and it was not timed again after that. The timer wheel meets 2.2 ns alone with 578.1 ps, worst in its drain's lane pick. The store's bank arrays have a write stage, but their read address still comes from the issue logic of `lcc_store_issue` without a register and reaches every macro of a bank, which timing a module alone does not show since its ports are ideal drivers. A separate STA check of the bank arrays with their ports driven by a flop gave -5,906 ps on that address. A register stage there adds a cycle to every store read, and was not tried. The per-reader bounds in the store's forwarding groups and the last-live check of path selection were not synthesized. `make pnr` was not run. |
| Coverage | weakness, not in CI | `make coverage` runs every top-level test a second time on a coverage build. CI does not run it yet, because a CI run that includes it has not been timed against the budget of half an hour. Its one run covered 61 of the 65 top-level tests, without the four longest, and hit 97% of the RTL's line points and 94% of its branch points against the target of 90%, with `lcc_timer_wheel.v` and `lcc_cal_engine.v` lowest (verification plan, Coverage). No point is excluded with a reason, and the test plan's cover points are not defined. |
