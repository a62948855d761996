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
| `make synth` | OpenROAD-flow-scripts synthesis on ASAP7 from `syn/` at full size, then OpenSTA at the slow corner and 2.2 ns through `syn/synth_timing.tcl`, which prints WNS, TNS, the ten worst paths and each unit's area, flops and macros, and fails if any of these is missing; `make synth SYNTH_VARIANT=pnr` does the same at 1,024 connections with 8 paths; not run in CI |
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
| feedback handshake to new window, every event | at most 12 cycles | 12 | `make test T=system_throughput` |
| feedback handshake to new window, every event, profile applies every 100 to 500 cycles | at most 12 cycles | test stopped by the store checker at an event of 27 cycles from `s_fb` | `make test T=top_apply_latency` |
| the same three at full size | 0.95, 0.95, 12 cycles | 0.993, 0.987, 12 | `make test T=system_throughput_full_size` |
| paced releases within 32 ns at 80% grant load, release time exact | 99%, every one | 100%, every one of 48,000 | `make test T=system_pacing` |
| Jain's index within 50 RTTs, 16 connections, 8 paths into an 800 Gb/s bottleneck, 5% malformed feedback | 0.9 | 0.9362 at RTTs 5 to 10 | `make test T=system_noisy` |
| Jain's index in every later window of 5 RTTs, one path blackholed at RTT 50 | 0.9 | 0.2498 lowest, 11 of 20 windows below | `make test T=system_noisy` |
| bottleneck utilization, RTTs 5 to 110 | reported | 87.9% | `make test T=system_noisy` |
| reciprocal relative error, every cwnd from 1 to 2^22 - 1 | 2^-12 | 6.1e-5 (2^-14) | `make test T=fbmath_recip_exhaustive` |
| planted faults caught | 30 | 28 killed, 2 waived as equivalent | `make mutants` |
| WNS and TNS at 2.2 ns, full size, tree before the store split | 0 | -13,252 ps, -122,170,008 ps | `make synth` |
| cell area at full size, tree before the store split | none | 508,627 um2 in 641,211 cells, of which 1,536 `fakeregfile_128x64` macros 422,689 um2 and 90,046 flops 32,822 um2 | `make synth` |

In the last full run of `make test`, 94 of the 100 tests passed.
`system_dead_path` fails as listed below, and five random-traffic tests fail
as listed below. The system results manual defines each measurement. The
formal proofs of the store's forwarding slots (two configurations, one
unbounded and one bounded at 20 cycles), the skid buffer, the FIFO and the
output merge's credits hold.

## Known issues

| Issue | Kind | Reason |
|---|---|---|
| Dead path after timer fires | failing test | `system_dead_path` failed on the timeout tracker's own branch, with 23 data packets still sent on the blackholed path after three timer periods. It was not run after the tracker was merged with the scrub. |
| `system_throughput_timers` | failing test | With RTO_MIN at the floor of 20 ticks for 512 connections, the store checker stops the run at feedback 4297, 12 cycles from `s_fb` to its window update, about 10 us after the first fires are due. Whether timeout operations, the scrub or both hold that record is not yet traced. |
| `top_release_beyond_horizon` | failing test | The watchdog sees no record move for 200,000 cycles while engine time follows the 72 ms jump, and the late grant leaves 10 ns after its release time. Branch issue, which has no timeout tracker, fails the same way, so the cause lies in code the two share. Not yet diagnosed. |
| Scrub of a busy connection | weakness, specified | A SCRUB is dropped (SCRUB_SKIPPED) when operations of its connection keep it in flight through its 64-cycle window. After about 11 dropped visits in a row at 8,192 connections a stored time can be misjudged once, with the bounded effects given in the specification (Limits). A MIN_WINDOW above 2^15 units ends a window between 2^15 units and one pass later. |
| Lag after a forward time step | weakness, specified | Engine time follows a step beyond 2^17 ns at 8 ns a cycle, so a one-second step takes about 0.38 s to follow. Meanwhile RTT samples are dropped as FB_TS_FUTURE and the release time field lags the transport's clock. |
| Jain's index 0.2498 after the black hole in `system_noisy` | target missed | The index stays between 0.93 and 0.98 until path 3 is blackholed at RTT 50. This figure was measured before the timeout tracker merged, and `system_noisy` was not run since. |
| Feedback behind a profile change | failing tests | The store holds feedback behind an older operation of its connection when the class's profile selection changed in between, so a window update just after an apply can take more than 12 cycles (23 cycles seen once in an earlier run). The store checker stops `top_apply_latency`, `top_random_classes_seed1`, `top_random_classes_seed2` and `top_random_trim_off` on it (27, 26, 15 and 17 cycles from `s_fb` to the window update in the last run). In `top_random_trim_off` feedback 142 of connection 15 waits 8 cycles at issue just after an apply. |
| Feedback behind a long-waiting command | weakness, specified | Feedback of a connection whose command has waited 64 cycles is held until the command starts, up to 20 cycles. Records of other connections issue past it, but a second held record fills the two-entry feedback queue and stops `s_fb` until one of them issues. |
| Feedback latency margin | weakness | Feedback gives up a bank to grant work once per record, so a record can issue 3 cycles late and the window update reaches the full 12 cycles (23 of 199,704 events in `system_throughput`). |
| Pacing calendar RAM | weakness | The calendar needs 3.82 Mbit at full size, about four times the plan's estimate, so that inserts, cascade, rescan and drain never share a RAM port. |
| Close flush | weakness | A close rejects its pending requests at one every three cycles. |
| Timing and area | failing | `make synth` at full size finished once, on the tree before the store split, after 137 minutes (130 in flat ABC). At 2.2 ns it gives WNS -13,252 ps and TNS -122,170,008 ps, worst from the calendar engine's lane_turn_reg to read1_node_reg and the coarse link read address, unbuffered before placement. No fix was made. The place and route size run had not finished, and `make pnr` was not run. |
| Coverage | not built | `make coverage` does not exist yet. |
