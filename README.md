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
| `make formal-long` | the proofs that take longer than the ten minutes a proof has in `make formal`: `calendar_turn` and `timer_wheel_turn`, which carry the calendar and the timer wheel through whole wheel turns, the cascade and the overflow rescan, and `calendar_bound`; an hour a proof; not run in CI; times and results in the formal proofs manual |
| `make mutants` | applies each planted fault of `dv/mutants/table.tsv` (deliberate test bugs) to a copy of the tree and runs its unit tests, `MUTANT_JOBS` rows at a time (four unless set), with the equivalence proof of each waived row; the copy holds the files git tracks, so commit or add a new file first; the summary gives the kill rates of the unit tests and of the top-level suite |
| `make mutants-top` | runs the same rows against the top-level tests that reach their units; not run in CI |
| `make ci` | lint, elaboration, tests, coverage check, proofs and the thirty planted faults of `MUTANT_CI_ROWS`, at least one in each of the 26 RTL files that the table's first forty rows reach, in one make, longest jobs first; the top-level tests run once, on the coverage build; the ten tests of `LCC_CI_LEFT_OUT` do not run; the other rows run under `make mutants`; run by `.ci/run`, which installs ccache, so that the model compiles share one cache in `build/ccache` |
| `make test-long` | the ten tests that CI leaves out for its processor-time budget: `top_release_beyond_horizon` and `top_idle_stored_times`, which need about 8.4 million cycles each, `system_throughput_full_size`, `system_throughput_banks`, `system_throughput_skew`, `system_throughput_timers`, `top_timer_lossless_rates`, `store_long`, and the known failures `system_throughput_one_bank` and `system_noisy` (known issues) |
| `make coverage` | every top-level test on the coverage build under `build/coverage`, then the coverage check: RTL line and branch points with the exclusions of `dv/coverage/exclusions.tsv` and the 73 cover points of `dv/checkers/lcc_top_cover.sv`; fails below 90% of line or branch points, on a stale exclusion, on a test without coverage data or on a cover point never hit; report in `build/coverage/coverage_report/`; `T=` selects tests |
| `make synth` | OpenROAD-flow-scripts hierarchical synthesis on ASAP7 from `syn/` at full size, then OpenSTA at the slow corner and 2.2 ns through `syn/synth_timing.tcl`, which prints WNS, TNS, the ten worst paths, each unit's area, flops and macros, and the RAM wrappers left in flops, and fails if any of these is missing or WNS is negative; `make synth SYNTH_VARIANT=pnr` does the same at 1,024 connections with 8 paths, and `make synth SYNTH_TOP=<module>` maps one module alone at full size; not run in CI |
| `make pnr` | layout of the whole block at 1,024 connections with 8 paths, unit by unit, since the block has about a million cells. It synthesizes the block as `make synth SYNTH_VARIANT=pnr` does, splits that netlist with `syn/pnr_units.py` into 40 units of at most 40,000 cells where the hierarchy allows (a module that alone has more is one unit), and runs OpenROAD-flow-scripts floorplan, placement, CTS, global and detailed route and final report on each unit alone, with the config and SDC of `syn/`, both corners (WC, BC) and 2.2 ns. A unit's ports, including those cut from the rest of the block, are timed with the SDC's port delays. `syn/pnr_report.py` reports each unit by stage (setup and hold at each corner, area, macros, DRC, unrouted nets, worst paths) and fails a unit on a stage not reached, a figure missing, negative slack, global route overflow, DRC violations or an unrouted net in its last stage; from CTS on the port delays are taken from a register of the tree (`syn/pnr_port_reference.tcl`). `syn/pnr_summary.py` prints one line per unit and fails unless every unit passes. `PNR_JOBS=n` lays out n units at once with `NUM_CORES` threads each, and `PNR_UNIT="<unit> ..."` lays out only those. `make pnr PNR_TOP=<module>` lays out one module alone at full size instead, sharing the synthesis of `make synth SYNTH_TOP=<module>`. Not run in CI, and not yet run to the end (Known issues, Layout) |
| `make pnr_report` | the unit summary of `make pnr` alone, from the results already there (`PNR_UNIT` as for `make pnr`), or with `PNR_TOP=<module>` the report of that module; `PNR_WORK=<dir>` reads another tree's `build/orfs` |
| `make gate_reset` | the netlist of `make synth SYNTH_TOP=lcc_store_feedback` in Icarus Verilog with the platform's RVT cell models, from every flop at X: holds reset 16 cycles with the other inputs at 0, then fails if a control output (`GATE_CONTROL`) has an X or Z bit in any of the next 16 cycles; `GATE_TOP=<module> GATE_CONTROL="<outputs>"` checks another unit; not run in CI |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
GNU make, g++ and Python 3. `.ci/run` installs from Debian whichever of
make, g++, Verilator, Yosys and Python is missing, and stops with a message
if slang, SymbiYosys or a Yosys with `read_slang` is missing, since Debian
packages none of these.

## Measured results

| Measurement | Target | Measured | Make target |
|---|---|---|---|
| grants a cycle, 200,000 cycles, random connections, 10% back-to-back | 0.95 | 0.997 | `make test T=system_throughput` |
| feedback events a cycle, same run | 0.95 | 0.999 | `make test T=system_throughput` |
| feedback handshake to new window, every event of that run | at most 12 cycles | 12 (751 of 203,108 events) | `make test T=system_throughput` |
| the same three at full size | 0.95, 0.95, 12 cycles | 0.998, 0.999, 12, on the plain build | `make test-long` |
| the same three with every timer armed at the RTO_MIN floor, one fire in 32 cycles | 0.95, 0.95, 12 cycles | 0.991, 0.998, 12, with 8.6% of acknowledgements back-to-back and at most 544 ns late | `make test T=system_throughput_timers` |
| the same three with 882 open connections, 29% of them on each of two store banks, timers at one fire in 32 cycles | 0.95, 0.95, 12 cycles | 0.969, 0.980, 12, with `s_axis_fb_tready` low in 4,062 of 200,000 cycles | `make test T=system_throughput_banks` |
| the same three with 256 open connections, 75, 54, 74 and 53 of them on the four store banks, timers at one fire in 32 cycles, one acknowledgement in nine split however late | 0.95, 0.95, 12 cycles | 0.960, 0.985, 12 at seed 1, 0.960, 0.986, 12 at seed 2 and 0.961, 0.986, 12 at seed 3, with `s_axis_fb_tready` low in 2,984 of 200,000 cycles at seed 1 | `make test T=system_throughput_skew` |
| the same three with 84 of the 256 open connections on one bank and 57, 58 and 57 on the others | 0.95, 0.95, 12 cycles | 0.909 grants a cycle (fails, known issues), 0.964 feedback events, 12 | `make test T=system_throughput_one_bank` |
| feedback handshake to new window with profile applies every 100 to 500 cycles | at most 12 cycles | 12 over 30,944 events and 64 applies | `make test T=top_apply_latency` |
| feedback handshake to new window with maintenance takes aimed at waiting records | at most 12 cycles | 12 | `make test T=store_fb_takes` |
| paced releases within 32 ns at 80% grant load, release time exact | 99%, every one | every one of 47,980 exact | `make test T=system_pacing` |
| lossless network, 16 slots on 8 paths, 1, 4, 16 and 64 grants a period, 100 periods | no slot timed out or recycled, no epoch change | none; probes 18, 63, 99 and 2; the 64-grant connection's busiest slot 1.20 times its quietest (bound 1.5) | `make test T=top_timer_lossless_rates` |
| Jain's index, 16 connections, 8 paths, shared 800 Gb/s bottleneck, 5% malformed feedback, one path blackholed at RTT 50 | 0.9 within 50 RTTs of the start and of the black hole, and in every later window | from the start 0.9681 at RTTs 5 to 10, lowest later window 0.9229; after the black hole 0.9001 at RTTs 50 to 55, then 0.8189 at RTTs 55 to 60 (known issues), lowest of the other later windows 0.9141 | `make test T=system_noisy` |
| data packets on the blackholed path more than three timer periods after it died | 0 | 0 and 11 probes in `system_noisy`, 0 in `system_dead_path` | `make test T=system_dead_path`, `make test T=system_noisy` |
| reciprocal relative error, every cwnd from 1 to 2^22 - 1 | 2^-12 | 6.1e-5 (2^-14) | `make test T=fbmath_recip_exhaustive` |
| planted faults killed by their unit tests | 95% | 152 of 160 rows (95.0%): every row run on the RTL of f6a4cf0, and 29 rows of the files changed since, the moved rows and M170 to M177, run again on the RTL of 96fbfae, where 28 were killed, M173 is killed by `store_command_intake_own`, the two rows of the AXI4-Lite port ran again and were killed, and the twelve rows of the issue stage, the store and the top level, with M168 redrawn and M178 to M180 new, ran on this tree, where M168 and M179 survived; M15, M59, M132 and M133 waived on equivalence miters that held on f6a4cf0, M46 and M92 change only an order or a start-up cycle; four kills came from top-level tests of the rows' tests columns, without which 148 (92.5%) (known issues) | `make mutants` |
| planted faults killed by the top-level suite alone | none | 23 of 31 rows (74.1%) at the first run of every fifth row of the table from the second (M02, M07 to M169, 29 of the 52 RTL files), tree of f6a4cf0; 29 of 31 (93.5%) with the survivors run again after the new tests `top_pace_ceiling`, `top_timer_held_fires` and `top_timer_far_due`, the stop at 200 errors and tests added to the rows of M144 and M50, M50's the long `top_release_beyond_horizon`; M133 waived as equivalent, M81 not visible at the ports; earlier 3 of 4, every thirtieth row | `make mutants-top` |
| planted faults of CI, the thirty rows of `MUTANT_CI_ROWS` | every one killed or waived | 29 killed and M15 waived in the local CI run of 7aff621; M15's equivalence miter runs under `make mutants`, not in CI | `make ci` |
| calendar claims through turns of the coarse wheel, the cascade and the overflow rescan, 2 nodes, time at 5 ns a cycle | every node released once, not before its drain time, within 48 cycles plus 6 for each node released meanwhile | no failure to 115 cycles, bounded | `make formal-long` |
| timer wheel claims through wheel turns and overflow rescans, 2 nodes, time at one tick a cycle | every node appended once, not before its tick, within 48 cycles plus 6 for each node appended meanwhile, fired once in order | no failure to 115 cycles, bounded | `make formal-long` |
| calendar drain copy that drops the second sub-list of a slot | caught by a proof | caught at step 90 by `calendar_planted` | `make formal` |
| stale timer node in `lcc_store_timeout` | dropped, linked flag cleared, nothing else changed | proven by k-induction (`store_timeout_stale`) | `make formal` |
| top-level tests at random initial values of seeds 2 and 3 | every one passes | 88 of the 90 tests that CI runs at each seed on dbca03a, the tree before the feedback stand-in and the scoreboard's mend, the two failures the known `system_noisy` and `top_bank_long_stalls`, which passes since; the bound checkers start at their first reset, which seeds 2 and 3 had stopped at the first edge; not run again on this tree | `make test T=... SEED=2 TEST_DIR=build/seed2` |
| RTL line and branch points hit, the top-level tests of the CI check | 90% | 97.6% (488 of 500) and 95.3% (903 of 948) over 89 tests, tree of 7aff621 | `make ci` |
| test plan cover points hit | every one | 73 of 73 | `make ci` |
| WNS and TNS of the whole block at 2.2 ns, every path timed, the reset register's nets as an estimated buffer tree | 0 | full size 139.6 ps and 1,024 connections 201.5 ps, TNS 0, on this tree's RTL; 139.6 ps and 196.8 ps on the RTL before the sixteen-entry client queues; 79.6 ps and 160.2 ps on 296a94d, before the feedback stand-in, whose full-size worst path was the control law's `cwnd_reg` loop | `make synth`, `make synth SYNTH_VARIANT=pnr` |
| macros of the whole block, full size and 1,024 connections | 1,024 and 256 | 1,268 and 264 on this tree's RTL (calendar 320 and 119, store 948 and 145), as on f6a4cf0 | `make synth`, `make synth SYNTH_VARIANT=pnr` |
| units of the 1,024-connection block laid out, at both corners and 2.2 ns, with every net routed, no router DRC violation and no negative slack | all 40 | 4 pass (`csr`, `store_issue_queues`, `out`, `top`), 4 fail (`store_maint`, `calendar_drain` and `store_datapath_record_fields_timer_live` on setup, `calendar_ready` and `calendar_drain` on hold) and 32 not run, on this tree's RTL (Known issues, Layout) | `make pnr` |
| WNS at 2.2 ns of modules mapped alone, full size, with 30% port delays | 0 | `lcc_store_issue` 346.1 ps before the feedback stand-in (351.7 ps before the command's intake wait, 163.9 ps before the fix of its starvation bounds, -1,223.3 ps before its pipelining), `lcc_issue_pick` 108.0 ps (259.6 ps before the feedback stand-in, 264.0 ps before the intake wait), `lcc_issue_queues` 369.5 ps, `lcc_issue_history` 429.4 ps, `lcc_issue_maint` 725.1 ps, `lcc_admit` 910.8 ps, `lcc_store_feedback` 139.8 ps (-310.7 ps), `lcc_store_window` 156.2 ps, `lcc_store_path_update` 73.6 ps, `lcc_store_release_records` 475.8 ps, `lcc_ctrl_law` 376.1 ps (-178.1 ps), `lcc_ecn_est` 297.2 ps (-203.3 ps), `lcc_timeout_op` 135.4 ps, `lcc_calendar` 386.7 ps, `lcc_timer_wheel` 255.3 ps, `lcc_delay_est` 120.6 ps, `lcc_recip` 693.4 ps, `lcc_pace` 671.0 ps, `lcc_store_release` 48.5 ps (-54.8 ps before commit 4bac20b), `lcc_release_time` 121.8 ps | `make synth SYNTH_TOP=<module>` |

The system results manual defines each measurement. In the last local run of `.ci/run`, on a clean clone of 3409727 with an empty HOME, lint and elaboration were clean on every build, 190 tests passed and none failed, every proof of `make formal` held, 29 of the thirty CI planted faults were killed and M15 was waived, and the coverage check passed with 97.6% of lines (488 of 500), 95.3% of branches (903 of 948) and 73 of 73 cover points. The run used 117.3 processor-minutes (6,677 s user and 359 s system) in 25 minutes on an 8-core machine that ran other simulations at the same time. A run of ab9588e, with the forty CI rows of then and no compiler cache, used 116.4 processor-minutes: 42.8 for the planted faults, 36.3 for the 52 model builds, 21.4 for the test runs, 7.4 for elaboration, 7.3 for the proofs and 0.9 for lint. CI's limit is 200 processor-minutes, and on the last landing measured both ways its machine counted 216 for a local 145.3, about 1.5 times what this one does.

## Known issues

| Issue | Kind | Reason |
|---|---|---|
| Timing margin | weakness | The whole block meets 2.2 ns with every path timed. `make synth` of this tree's RTL gives WNS 139.6 ps and TNS 0 at full size, from a bank's record macro to the timeout operation's product register at a logic depth of 41, and `make synth SYNTH_VARIANT=pnr` gives 201.5 ps and TNS 0 at 1,024 connections, from the release pipeline's stage address to the window. The second worst path at full size, 144.2 ps, runs from the calendar's ready list to a release hold register of the issue pick. The control law's `cwnd_reg` loop, the worst path of the runs before at 79.6 ps, is not among the ten worst of this run, so its margin moves by tens of picoseconds between runs. The reset register's nets are timed as an estimated tree of eight-way buffers (results manual, Synthesis), since no buffer tree exists before placement, so the reset paths' margin rests on that estimate. No whole-block layout has reached placement, so no figure after synthesis exists for the block (Layout). |
| Feedback latency margin | weakness | The issue stage picks a record in the cycle it reaches `s_fb` and issues it in the next, so `s_fb` to the new window is 10 cycles and a record has one cycle to spare against the 12-cycle bound. Each record carries its age since its `s_axis_fb` handshake, and the oldest record that can issue gives its bank up only when it has not lost a cycle before and no record that is not excused would then be picked more than 3 cycles after its handshake. So the 12-cycle bound holds outside the held cases: the store checker and the issue checker assert it, and `store_issue_latency` holds it to 30 cycles. The store checker credits a record with the cycles in which a younger record stands in for an older one, so its own bound is looser than 12 there, while the issue checker's bound from the handshake is not. `store_fb_takes`, `top_apply_latency` and the throughput tests reach 12, with no cycle to spare. |
| Store issue starvation bounds | weakness, specified | A record gives its bank up at most once, proven in every reachable state by k-induction at depth 5 at 8 and at 16 connections (`store_issue_feedback`, `store_issue_feedback_16`), and a command, and a timeout operation while no command can issue, could issue in at most 4 cycles in a row, proven at 8 connections at depth 10 (`store_issue_command`). The maintenance bound (kept from its bank in at most two picks in a row), the grant work bound (a bank in one of any three cycles in a row in which it needs it and feedback wants it) and the latency claim hold to 30 cycles at 8 connections, and the maintenance, command and grant bounds to 30 cycles at 16 connections, in bounded runs only. The chain runs that refuted three of these bounds at 16 connections under the earlier rules no longer find a counterexample and are gone. The maintenance induction step fails at depths 5 and 10 from a state in which a maintenance operation takes a bank from two excused records, each of which then keeps it as candidate, and a third pick keeps it for a record that would otherwise be late. A bounded run from reset found no such state to 45 cycles, so whether a run reaches it is not known. The grant induction step fails at depth 10 and a bounded run to 43 cycles was stopped undecided, and the command induction step at 16 connections fails at depth 10. A command holds feedback only after 64 counted cycles, which no bounded run reaches, and with such holds the bounds are checked in simulation only, by the issue checker (formal proofs manual, Store issue). |
| Grant throughput with one heavily loaded bank | failing test | A store bank carries one operation a cycle, and each grant costs its connection's bank an arrival and a release operation beside its feedback. `system_throughput_one_bank` opens 256 connections, 84 of them on bank 1 and 57, 58 and 57 on the others, as uneven by its largest bank as about one random set in a hundred, with the timers at one fire in 32 cycles and feedback offered in every cycle. At 0.95 grants and 0.95 feedback events a cycle bank 1 would be busy in about 96% of cycles. The test gives 0.909 grants and 0.964 feedback events a cycle, with every feedback event within 12 cycles and the intake refused by a full bank queue in 15,735 of the 200,000 cycles. Runs of the same test by hand with other counts (`+open_by_bank`) met both figures with 77 connections on one bank and the other three equal (0.954 grants), and missed the grant figure with 78 (0.948) and 79 (0.944), at seed 1. About one random set of 256 connections in ten puts 78 or more on some bank. Sets with 82 connections on one bank and unequal others gave 0.925. Feedback keeps its alternating share of a contended bank, so it takes 0.96 to 0.98 feedback events a cycle where grants fall short. The sets of `system_throughput_skew` and `system_throughput_banks`, with 29% of the connections on each of two banks, meet both figures (Measured results). |
| Fairness after a black hole | failing test | `system_noisy` sends no data packet on the blackholed path after three timer periods, and its index recovers within one window of the black hole, but one later window falls below 0.9: 0.8189 at RTTs 55 to 60 at its own seed, 3, on this tree. On the tree with the new path rules alone (before the issue-stage, feedback and wheel changes were merged) the five seeds 3 to 7 gave lowest later windows of 0.9090, 0.8752, 0.9377, 0.8484 and 0.9571, so seeds 4 and 6 failed. The dip comes when the bytes left on the dead path are written off, two fires after they were sent. The silent-slot rule, the path rules before it and the evidence rule of this tree have each missed the figure at some seeds. |
| Feedback of one connection behind its timeout operations | weakness, specified | `top_bank_one_conn` sends runs of feedback for connection 0, on bank 0 with the other contention traffic, while that connection's timeout operations are due. On the tree with the fix of the issue stage's starvation bounds the issue checker stopped it: record 10401 issued 5 cycles after its `s_axis_fb` handshake. The design was right. A record of connection 0 was held at issue behind its timeout operation, which had waited 64 cycles, and the records of other connections accepted behind it issued past it and, being excused, each gave its bank up once, as the specification's Ordering section allows. Record 10401 waited behind one such loss and made one of its own, and the held record issued 12 cycles after it. The issue checker and then the store checker excused a record only once the held record had issued, not while it had yet to issue, which the specification also excuses. Both checks and the proof's latency claim now count that case, the design is unchanged, and the test passes with its own latency check: 13 records held behind a timeout operation and 9 accepted behind them are final 13 to 31 cycles after their handshake, every other record within 12 (verification plan, Bank contention tests). `store_issue_latency` could not find the case, since in its 30 cycles no command or timeout operation waits the 64 cycles after which it holds feedback, and insert credit holds every record at once, so no record passes a held one. A harness at 8 connections that starts as the refuted chains do, with a command holding feedback from cycle 70, and leaves its inputs free from then on found the case under the earlier claim at step 78, and with the claim of the specification found no failure to 82 cycles, so it is not kept (formal proofs manual, Store issue). The issue stage and its checker also count a record that waits for insert credit as held, which the specification does not list among the held cases. The store checker does not, so such a record is still held to the 12-cycle bound from its handshake, and every test passes it. |
| Path probing | weakness | A slot that carries no grant in a period in which its connection sent becomes dormant, and at the next active fire leaves the data draw and is probed on its current entropy, one probe a fire. A connection that makes fewer grants in two periods than it has slots therefore keeps some slots out of the draw and probes at every active fire. Below about N ln N / 2 grants a period (23 for 16 slots) slots leave the draw, on average, faster than one probe a fire brings them back, which is an expected value, not a bound. A slot recycled by NACKs or timed out while it carried a grant in the period is probed one fire later than an idle one. ECN marks lower a slot's score but never recycle it. READ does not return the `probed` and `dormant` marks. |
| Timer edge cases | weakness | A probe's acknowledgement is matched by its echo, not its epoch, so if NACKs recycle a probing slot while its probe is out, the acknowledgement ends the probing of the new epoch. A grant issued just before a fire but released after its boundary is credited by its echo to the other bucket. A stalled output delays fires without bound, because a timeout operation waits for an output credit. Timeout operations issue at most once in 4 cycles, once in 6 when feedback keeps the bank, which the timer rate of one fire in 32 cycles allows. |
| Feedback behind a long-waiting timeout operation or command | weakness, specified | Feedback of a connection whose command has waited 64 counted cycles, or whose timeout operation has waited 64 cycles, is held, and other connections' feedback can then wait at the port behind it, up to the bounds of the specification's Ordering section. The store checker allows 3 cycles for such a hold. |
| Command behind a held request | weakness, specified | A command waits for every earlier request of its connection, wherever it waits between the port and the store, so it waits as long as the output holds back such a request's arrival operation, a full client queue of any bank keeps it in the intake, or a timeout operation holds it at the head of its bank's queue. A request that waits in the intake for a pool node held by parked connections keeps the command waiting until feedback or a timer fire lets one of them release. Those cycles do not count toward its 100-cycle start bound, and its connection's feedback is not held in them. The store also excuses the few cycles in which such a request passes through the intake without being held back, so its checker's start bound is slightly looser than the specification's there. No proof covers the intake's count of the requests taken before a command. The top-level checker `lcc_intake_order_checker` follows every request from the port and checks that count in simulation, and the store's checker takes its start-bound excuse from the intake's own flag. No test reaches a command that has waited 64 counted cycles and then has an earlier request held back. Since the bank queues hold sixteen requests, a command can wait in counted cycles behind up to sixteen requests of its connection in its bank's queue. The bank contention tests write commands under saturated traffic on one bank and pass their start-bound checks, but no test fills a bank's queue with the command's own requests under such traffic, and no measurement of that wait has been made. |
| Scrub of a busy connection | weakness, specified | A SCRUB is dropped (SCRUB_SKIPPED) when operations of its connection keep it in flight through its window, and a non-urgent SCRUB waits until it is urgent when feedback floods its bank. After about 11 dropped visits in a row at 8,192 connections a stored time can be misjudged once, with the bounded effects given in the specification (Limits). A minimum window more than 2^16 - 2^8 units old (about 67 ms) is not cleared by a READ or the scrub, which at full size needs about 230 missed visits in a row. |
| Lag after a forward time step | weakness, specified | Engine time follows a step beyond 2^17 ns at 8 ns a cycle, so a one-second step takes about 0.38 s to follow. Meanwhile RTT samples are dropped as FB_TS_FUTURE and the release time field lags the transport's clock. `top_release_beyond_horizon` therefore needs about 8.4 million cycles to reach a release 67.5 ms ahead, just beyond the coarse wheel, and `top_idle_stored_times` as many to idle past the 2^26 ns range of min_start. Each takes about ten minutes on the plain build and has its own time-out of 1,800 s, so CI leaves both out and `make test-long` runs them: on this tree `top_idle_stored_times` passed in 1,261 s and `top_release_beyond_horizon` in 1,389 s of wall time, on a machine loaded by a CI run. |
| Tests left out of CI | weakness | CI's processor-time budget leaves out `top_release_beyond_horizon`, `top_idle_stored_times`, `system_throughput_full_size`, `system_throughput_banks`, `system_throughput_skew`, `system_throughput_timers`, `top_timer_lossless_rates`, `store_long` and the known failures `system_throughput_one_bank` and `system_noisy`, which `make test-long` runs. With the last CI run's coverage data the coverage check gives the same line and branch figures and every cover point without `system_throughput_timers`, `top_timer_lossless_rates` and `system_noisy`, so CI no longer runs the timer rate limit, the lossless network or the black hole at the top level. Without the first two the coverage check reaches the calendar's overflow list and cascade only through unit tests, and no test of CI crowds the open connections onto two banks. |
| Out-of-range feedback below full size | weakness | Feedback for a connection at or above NUM_CONN no longer waits behind, or holds, the connection that shares its low bits, but releases of that connection still wait while such a record is queued. |
| Reference model | weakness | The model pins a fire's boundary only through a probe or a READ. A feedback event whose echo falls inside a boundary's range splits the candidate states, which are joined where their boundary ranges adjoin. Candidates that differ only in ai_count are kept as one with a list of its values. A list that would hold more than 2,048 values is dropped, and a READ then does not check that candidate's ai_count. `system_noisy` reaches the limit of 2,048 candidate states. `top_timer_lossless_rates` moves the 64-grant connection's requests out of the 1.4 us around each of its fires to stay below it, so grants right at a fire are covered by its other three connections only. A late fire's due tick is kept as a range, so only the explicit check of `top_timer_late_fire` and the later probe catch a wrong due tick. |
| Planted faults | weakness | The table has 160 rows over every RTL file with logic, and every row ran against its unit tests on the RTL of f6a4cf0. M10 and M119 left it when their lines went, and M170 to M177 were drawn from the files changed since. 29 rows of those files, the rows that moved and the new ones, ran again on the RTL of 96fbfae, and 28 were killed. The other rows of those files last ran on f6a4cf0, except M21 and M160 of the AXI4-Lite port, which ran again on this tree and were killed. M173, which makes the issue queues miss a marked arrival of the command's connection in the cycle it enters the queue, is killed by `store_command_intake_own`, whose marked arrivals are of the command's own connection (verification plan, Planted faults). The issue stage's feedback stand-in moved the rows of `lcc_issue_pick`, `lcc_store_issue` and `lcc_conn_store`, removed the line of M168, and added the stand-in, the record ages and the port stop. M168 now plants a fault in the stand-in's lateness rule, and M178 to M180 drop the stand-in's grant work condition, move the lateness threshold a cycle on, and stop the port on any kept or owed bank. These rows and the moved ones, twelve in all, ran on this tree: ten were killed, and M168 and M179 survived their unit tests and `top_bank_contention`, `top_bank_stalls` and `top_apply_latency`. The issue checker's rule that a record gives its bank up only when none would be late reads the design's own lateness term, so only its separate 3-pick latency model can see these faults, and no test has pushed a record past it. M168 may be equivalent, if a head record that would be late has always lost a cycle already, but no equivalence proof has been run. Both stay in the table. 152 rows are killed (95.0%, against 95%). M143, M145 and M136 survived their first tests. M143 is killed by `store_scrub`, the only store test that drives the scrub port, which its tests column now lists, and M145 and M136 by new tests (`store_last_live`, `store_release_turns`). M159 did not build and was dropped. M15, M59, M132 and M133 are waived on equivalence miters that ran on that tree, and M46 and M92 change only an order or a start-up cycle that the specification leaves free. Four kills came from top-level tests in the rows' tests columns: M34 and M35, whose file has no unit testbench, and M41 and M116, which survived `store` and `store_timers` and were killed by `top_timer_late_fire`, whose late fire's next due tick the store tests do not tell apart. Without them the unit benches killed 148 rows (92.5%). M38 to M41 were drawn before `store_timers` existed, and their columns now list it as `draw.py` does. M39 is killed by it. The rows of the connection store, the issue pick and the forwarding search moved with the split of the store and the tidy-up of those files, were re-pointed and ran again on fdc5df0, and all eleven were killed. Against the top-level suite, every fifth row from the second (31 rows over 29 files) first lost 8 rows: M29 hung its test into the wall-clock limit, which the environment now cuts short by stopping at 200 errors, and M74, M113, M118 and M144 survived, since no top-level test of their rows saturated the pace, queued timer fires behind a held output, put a timer node on the wheel's overflow list or sent the NACKs of the last live slot to the path update. Each is killed by a test written or assigned for it, and so is M50, which only `top_release_beyond_horizon` reaches, a test that CI leaves out. M81 sets the release product's valid bits at reset, which no port shows, and M133 is waived as equivalent. The other 118 rows have not run against the top-level suite. CI runs the thirty rows of `MUTANT_CI_ROWS`. |
| Planted fault waivers | weakness | The waivers of M15 and M59 rest on a SymbiYosys miter (`formal/cal_ready_planted.sby`) that assumes, as both users of the ready list guarantee, that a pop names a class that is not empty. The calendar checker asserts that in simulation, but no proof shows it at the top level. The waivers of M132 and M133 rest on a miter of the maintenance pick from a reset with free inputs (`formal/issue_maint_*_planted.sby`), which needs no assumption. All four proofs held on the RTL of f6a4cf0 under `make mutants`. CI does not run them. |
| Reset in the test environment | weakness | `lcc_env::reset` marks the reset before it waits for the falling edge, so a reset called at a falling edge drops the stream valids a cycle before `rst` rises, which the stream checkers report. `top_reset_mid_traffic` waits for a clock edge first. |
| RAM and record size | failing | The block's budget is 1,024 macros at full size and 256 at 1,024 connections. With wide lanes the two wheels take 532 and 184, down from 800 and 280, and the store's bank arrays 704 and 72 with 32 and 8 for the pool links, so the block is still over budget. The wheels need four node arrays each, because in one cycle the calendar makes three node writes and three node reads on 1R1W arrays, and the calendar's load copy of its head table (30 macros) stays, since diverting its inserts as the timer wheel now does would slow a cascade past its bound. The record is 308 bits against 256, five macro words where four are budgeted. The exposed and heard marks moved into bits 9 and 10 of each path slot and last_decrease is kept in ticks of 1,024 ns, which took it from 350 bits and the bank arrays from 768 and 80 macros (Yosys elaboration of `lcc_store_banks` at each size, not a make target). The carried marks stay in the record, because releases set them after the path array's write stage, and the boundary times are not narrowed to ticks. The store manual's Record layout lists every field and the three changes, with the rules of the specification each would change, that would bring the record to 256 bits. |
| Proof depth | weakness | No calendar or timer wheel proof is unbounded, and all run at reduced sizes. `make formal` holds the calendar to 64 cycles with 4 nodes (`calendar`) and to 100 cycles with 2 nodes inserted in the first two cycles after `init_done` and no pops (`calendar_lost`), which catches a drain that drops the second sub-list of a slot at step 90 (`calendar_planted`), and the timer wheel to 120 cycles at the clock, which covers only the nodes due in cycle 36. Whole wheel turns, the cascade and the overflow rescan are reached only in `make formal-long`, by `calendar_turn` and `timer_wheel_turn` (no failure to 115 cycles each), which insert only in the first two cycles, do not pop or take every fire, and run time at 5 ns and 1,024 ns a cycle, faster than steady operation, while claiming the steady bound. With the shared tracked-node monitor `calendar_bound` no longer closes within the ten minutes of `make formal`, and it moved to `make formal-long`, where it passed in 601 s of processor time against 98 s before. The stale-incarnation drop is proven unbounded in `lcc_store_timeout` (`store_timeout_stale`), but no engine run showed that a stale operation is reached within the proof, and the harness reads the issued node's incarnation inside the module. Of the store issue proofs, `store_issue_feedback` (8 connections), `store_issue_feedback_16` (16 connections) and `store_issue_command` (8 connections) are proven unbounded by k-induction at depth 5 with `smtbmc yices`, in 12 s to 14 s of processor time each in `make formal`, with strengthening invariants of the issue stage asserted beside the claims. `store_issue`, `store_issue_grant` and `store_issue_latency` stay bounded to 30 cycles at 8 connections, since their induction steps fail at depths 14, 8 and 8 on states that need a command's feedback hold, which no run of 30 cycles reaches. Such states break the maintenance, command and grant work bounds at 16 connections (Store issue starvation bounds, formal proofs manual, Store issue). The calendar's claim that a node is released once fails its induction step at depth 10 at the size of `calendar_lost`, and no calendar or timer wheel claim is proven unbounded. |
| Lowered LEAD tests | weakness | `top_lead_lowered` reaches a node drained under the earlier LEAD and released after the write only through the calendar's timing, which the ports do not show, and `calendar_lead_lowered` and `calendar_lead_lowered_256` release one or two such nodes each. Its exact-release check assumes a latency that the specification does not bound while the output stalls one cycle in eight. |
| Layout report checks | weakness | `syn/pnr_report.py` fails on negative slack, DRC violations, global route overflow at grt and unrouted nets, and `syn/pnr_summary.py` on any unit whose report does not pass. On real layouts these checks have passed five units and failed four, on setup, on hold and on the clock tree leaving its port reference. The routed DRC and unrouted-net checks have not yet seen a failing layout. Results written before the unrouted count was added fail as missing a figure. An overflow at global route passes once a later stage is reached without one. |
| Close flush | weakness | A close rejects its pending requests at one every three cycles. |
| Calendar engine checker | weakness | The engine checker's queue overrun check reported one overrun in `calendar_all_pnr` when bound to an expression, which a check of the same values found to be false. Bound to plain registers it passes, which points to a Verilator evaluation order effect, not a design fault. |
| Timer wheel overflow walk | weakness | No top-level test runs the walk of the timer wheel's overflow list, so `lcc_timer_wheel.v` has the lowest line and branch coverage of the top-level tests. The unit test `timer_wheel_overflow` runs it. |
| Layout | failing | `make pnr` lays out the block at 1,024 connections and 8 paths in 40 units split from its netlist of 1,011,879 cells (results manual, Layout), and has not been run to the end. Of the eight units laid out for this tree's RTL, `csr`, `store_issue_queues`, `out` and `top` pass every check, with WC setup slack of 600.7 ps, 29.1 ps, 717.8 ps and 45.6 ps and no DRC violation. `store_issue_queues` and `top` were laid out on this tree's RTL, and the other six on an earlier commit whose RTL of their modules is the same, and were not laid out again. Four fail. `store_maint` fails WC setup by -521.6 ps, `calendar_drain` by -557.3 ps and `store_datapath_record_fields_timer_live` by -2.6 ps, each on paths from an input to an output between two cuts, which have 40 percent of the cycle in their unit, while `make synth` times the same paths whole with positive slack. `store_maint`, at a core utilization of 12.1 percent set by its 5,636 port bits, did not reach route, its detailed routing ended at 9.7 GB. `calendar_ready` and `calendar_drain` fail BC hold by -2.1 ps and -1.6 ps, and the routed clock tree of `calendar_ready` comes 3.7 ps earlier than its ports were referenced to. Both ran before the macro settings below and were not laid out again. The other 32 units have not been laid out. Eight of them hold 40,000 to 83,599 cells each in one module, which the split cannot divide, and the calendar's and the timer wheel's own logic carry 17,305 and 12,753 port bits at 6 and 5 percent utilization. At the 30 to 82 minutes that detailed routing alone took for 7,000 to 30,000 cells here, the whole target would take well over a day of layout on this machine, and the largest units may not fit its 24 GB. Units with RAM macros now get 10 um side halos, a core sized for them and a clock buffer per macro, which took `make pnr PNR_TOP=lcc_cal_heads` past the CTS legalization failure through global route with positive slack, but its detailed routing was stopped at 5.9 GB, and `lcc_cal_ready` at full size fails CTS with them (WC setup -1.5 ps, hold -134.8 ps). A path that crosses a cut is timed in each unit with the SDC's 30 percent port delays, not whole. The whole block in one layout never got past placement here, and on commit 044f288 that earlier target stopped in macro placement. The full-size modules laid out alone before (`lcc_ctrl_law`, `lcc_store_window` and `lcc_pace` pass, `lcc_store_feedback` and `lcc_out` stopped in detailed routing) are of older RTL and were not run again. No top-level test has run on a netlist, and `make gate_reset` passes on the netlist of `lcc_store_feedback` |
