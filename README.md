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
 s_axis_txreq -> skid -> intake (lcc_admit) --------------> ENQ --+
 s_axis_fb ----> skid (event time) -----------------------> FB ---+--> connection store (lcc_conn_store)
 pacing calendar -> class ready lists -> WRR -------------> REL --+    4 banks, forwarding, 4 pipelines
 CSR commands (lcc_csr) ----------------------------------> CMD --+         |
                                                                           +--> wheel inserts -> lcc_calendar
 m_axis_txgnt <- skid <- output merge (lcc_out) <- grants, rejects <-------+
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
- Eight class profiles with a staging copy and double-buffered active
  profiles, connection open, close and read commands, and 23 saturating
  error counters behind AXI4-Lite. `sw/lcc_regs.h` gives the register map.
- Build options MP_EN and TRIM_EN, and the sizes NUM_CONN, NUM_PATHS and
  NUM_REQ.

The specification is `doc/interface.rst`. The architecture manual, the
connection store and pacing calendar manuals, the design review and the
verification plan are in `doc/`.

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make lint elab test
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the four shipped builds (`rtl/lcc.f`, `rtl/lcc_mp0.f`, `rtl/lcc_trim0.f`, `rtl/lcc_pnr.f`) and the tiled RAM; waivers with reasons in `rtl/lint_waivers.vlt` and `mk/lint.mk` |
| `make elab` | Yosys `read_slang` of each build; fails on a latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit and top-level test; `make test T=name` runs one, `SEED=n` changes the seed |
| `make mutants` | applies each planted fault of `dv/mutants/table.tsv` to a copy of the tree and runs its test |
| `make synth`, `make pnr` | OpenROAD-flow-scripts on ASAP7 from `syn/`, full size and 1,024 connections with 8 paths; not run in CI |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, GNU make and
g++. `.ci/run` installs what Debian packages of these are missing.

## Measured results

Figures are filled in from the runs named with each target. See the known
issues below for targets that are not met.

## Known issues

Each line is a feature not yet built, a missed target or a failing test,
with its reason.
