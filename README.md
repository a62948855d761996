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
- Weighted random path selection over per-slot scores, with slot recycling
  on repeated bad events (MP_EN).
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

The test command, which CI runs through `.ci/run`, is

```
make lint elab test formal mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the four shipped builds (`rtl/lcc.f`, `rtl/lcc_mp0.f`, `rtl/lcc_trim0.f`, `rtl/lcc_pnr.f`) and on the tiled RAM; waivers with their reasons in `rtl/lint_waivers.vlt` and `mk/lint.mk` |
| `make elab` | Yosys `read_slang` of each build; fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit, top-level and system test; `make test T=name` runs one, `SEED=n` changes the seed, `TEST_DIR=dir` moves the results; the tests in `dv/known_fail.mk` run but do not fail the target |
| `make formal` | SymbiYosys proofs at reduced sizes, listed in the formal proofs manual |
| `make mutants` | applies each planted fault of `dv/mutants/table.tsv` (deliberate test bugs) to a copy of the tree and runs its tests |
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
| feedback events a cycle, same run | 0.95 | 0.982 | `make test T=system_throughput` |
| feedback handshake to new window, every event of that run | at most 12 cycles | 12 | `make test T=system_throughput` |
| the same three at full size | 0.95, 0.95, 12 cycles | 0.994, 0.988, 12 | `make test T=system_throughput_full_size` |
| the same three with every timer armed at the RTO_MIN floor | 0.95, 0.95, 12 cycles | stopped at 78.6 us by a 12-cycle feedback event that its checker does not allow | `make test T=system_throughput_timers` |
| feedback handshake to new window with profile applies every 100 to 500 cycles | at most 12 cycles | 19 cycles, test stopped at the first event above 12 | `make test T=top_apply_latency` |
| paced releases within 32 ns at 80% grant load, release time exact | 99%, every one | every one of 48,047 exact | `make test T=system_pacing` |
| Jain's index, 16 connections, 8 paths, shared 800 Gb/s bottleneck, 5% malformed feedback, one path blackholed at RTT 50 | 0.9 within 50 RTTs and in every later window | 0.9439 at RTTs 5 to 10; 5 of the 20 later windows below 0.9, lowest 0.6587 at RTTs 55 to 60 after the black hole; bottleneck 63% to 99% busy by window | `make test T=system_noisy` |
| data packets on the blackholed path more than three timer periods after it died | 0 | 22 in `system_dead_path`, 93 in `system_noisy` | `make test T=system_dead_path`, `make test T=system_noisy` |
| reciprocal relative error, every cwnd from 1 to 2^22 - 1 | 2^-12 | 6.1e-5 (2^-14) | `make test T=fbmath_recip_exhaustive` |
| planted faults caught, 40 rows | 30 | 39 killed, 1 waived as equivalent | `make mutants` |
| WNS and TNS at 2.2 ns, full size, tree before the store split | 0 | -13,252 ps, -122,170,008 ps | `make synth` |
| cell area at full size, tree before the store split | none | 508,627 um2 in 641,211 cells, of which 1,536 `fakeregfile_128x64` macros 422,689 um2 and 90,046 flops 32,822 um2 | `make synth` |
| WNS at 2.2 ns of calendar modules mapped alone, full size | 0 | engine 286.6 ps, ready list 327.9 ps, search 764.5 ps, drain 568.1 ps, head table -225.7 ps | `make synth SYNTH_TOP=<module>` |

The system results manual defines each measurement. Every proof of
`make formal` holds: the store's forwarding slots (unbounded, and bounded at
20 cycles in a mixed configuration), the skid buffer, the FIFO, the output
merge's credits, and the calendar's conservation bounded at 58 cycles.
In the last run of `make test`, every test passed except the eight in
`dv/known_fail.mk`, each listed below, and `txpath_path_sel`, which failed
on the probing rule of path selection until its testbench was brought up to
the specification and then passed alone.

## Known issues

| Issue | Kind | Reason |
|---|---|---|
| Data on a dead path after three timer periods | failing tests | `system_dead_path` and `system_noisy` see data packets on the blackholed path after three timer periods, with no scoreboard error. The specification lets a recycle by ECN or NACK feedback give the new entropy SCORE_INIT without a probe, and gives a timed-out slot weight 1 again when every used slot is at score 0, so the rules themselves must change. |
| Jain's index after the black hole | failing test | In `system_noisy` the index drops below 0.9 in windows after the path dies (figures above). |
| Timers at the RTO_MIN floor | failing test | `system_throughput_timers` stops at 78.6 us on the store checker, when feedback 25558 takes 12 cycles while timeout operations are issuing. Not traced. |
| Feedback behind a profile change | failing tests | The store holds feedback behind an older operation of its connection when the class's profile selection changed in between, so a window update just after an apply can take more than 12 cycles. `top_apply_latency`, `top_random_classes_seed1`, `top_random_classes_seed2` and `top_random_trim_off` stop on it. |
| Release beyond the coarse horizon | failing test | `top_release_beyond_horizon` steps `time_ns` 72 ms at once. Engine time follows such a step at 8 ns a cycle, so the test's watchdog fires during the catch-up and the grant leaves while engine time still runs fast. The test must be adapted to the step credit. |
| Command passing earlier requests | weakness | A command waits for the queued requests of its connection for up to 64 cycles, so that it starts within its bound when the output is stalled. A request older than the specification's 16-cycle window can then be applied after the command. The reference model does not allow this, and no test reaches it. |
| Scrub of a busy connection | weakness, specified | A SCRUB is dropped (SCRUB_SKIPPED) when operations of its connection keep it in flight through its 64-cycle window. After about 11 dropped visits in a row at 8,192 connections a stored time can be misjudged once, with the bounded effects given in the specification (Limits). A MIN_WINDOW above 2^15 units ends a window between 2^15 units and one pass later. |
| Lag after a forward time step | weakness, specified | Engine time follows a step beyond 2^17 ns at 8 ns a cycle, so a one-second step takes about 0.38 s to follow. Meanwhile RTT samples are dropped as FB_TS_FUTURE and the release time field lags the transport's clock. |
| Feedback behind a long-waiting command | weakness, specified | Feedback of a connection whose command has waited 64 cycles is held, and other connections' feedback can then wait up to 20 cycles at the port. |
| Feedback latency margin | weakness | The worst window update in `system_throughput` takes exactly the 12 cycles allowed. |
| Timer edge cases | weakness | A probe's acknowledgement names the slot, not its epoch, so a late ACK for a probe sent before a recycle counts for the new epoch. A grant issued just before a fire but released after its boundary is credited by its echo to the other bucket. A stalled output delays fires without bound, because a timeout operation waits for an output credit. |
| RAM and record size | weakness | The record is 333 bits with the timer fields, against about 170 in the requirements. The pacing calendar needs 2.65 Mbit (640 macros) at full size and the timer wheel 608 macros, well above the plan's estimates. |
| Close flush | weakness | A close rejects its pending requests at one every three cycles. |
| Connection store size | weakness | The FB pipeline and the ENQ and REL pipelines are in `rtl/lcc_store_feedback.v` (651 lines) and `rtl/lcc_store_release.v` (564 lines). `rtl/lcc_conn_store.v` keeps the fourteen field groups (439 lines), the stored values seen by each reader, the array write data and the wiring of seven sub-modules, 1,296 lines in all, still above the house limit of about 600 lines of logic. |
| Calendar proof | weakness | The calendar proof is bounded at 58 cycles on two fixed time lines. It does not show that every node is released, where the cascade places a node, or the overflow rescan, so a fault that loses a node is caught only in simulation. |
| Timing and area | failing | `make synth` at full size finished once, on the tree before the store split, after 137 minutes (130 in flat ABC), with WNS -13,252 ps and TNS -122,170,008 ps at 2.2 ns, worst in the calendar engine's link read. A later full-size run ran out of memory in ABC. The link arrays of the calendar engine, the ready list and the drain now meet 2.2 ns through a register stage in front of the macros, timed module by module (results manual, Timing by unit). The head tables' write still fails by 226 ps, since the same kind of fix made the `calendar_jump` proof time out. `lcc_calendar` as a whole, the timer wheel and the store were not timed after the fixes, and the store's bank arrays have the same unstaged address fanout. `make pnr` was not run. |
| Coverage | not built | `make coverage` does not exist yet. |
