# Glasswort-SWE

Glasswort-SWE is a SHA-256 witness extractor for zk-EVM proving. One instance
reads batches of messages over a 256-bit AXI4 read master, hashes them, expands
every 64-byte block into 65 trace rows of 4-bit limbs, 16-bit halves, carries
and control cells, encodes every cell as a BabyBear, KoalaBear or Goldilocks
field element and writes the trace over a 256-bit AXI4 write master. It counts
every lookup the rows make into an 824-entry multiplicity table, writes the
table and each message's digest, and posts a completion record. A chip carries
eight identical instances; the `INSTANCE_ID` parameter is the only difference.

A build with the `KECCAK` parameter set (the same in every instance, off by
default) also runs Keccak-256 and SHA3-256 batches. Each 136-byte block of
those becomes 170 rows of the same 49-group shape, so the tile unit, the
encoder, the counters and the writer serve both hashes unchanged. A build
with the `RIPEMD` parameter set (also off by default) runs RIPEMD-160
batches, the hash of Ethereum's 0x03 precompile, as a second mode of the
SHA-256 hash core. Each 64-byte block becomes 41 rows: 40 step rows with two
steps of both lines each, and a feed-forward row.

`ID.VERSION` reads 0x11, the value of release 1.1. Since release 1.0 the
hash core keeps its state in flops, every output of gw_top is driven from a
flop, no ready passes combinationally through more than one unit boundary,
and the Keccak path has been added. The RIPEMD-160 path came after release
1.1 and belongs to no release yet. The specification is in `doc/`
(reStructuredText), starting at `doc/index.rst`.
Software includes `sw/include/gw_regs.h`.

```
 s_axil ──► gw_regs ◄──► gw_desc ──────────── completion record ──────────────────────┐
 irq ◄────┘               │ ▲  │ jobs                                                  │
                 requests │ │  ▼                                                       │
 m_axi_ar/r ◄──────────► gw_rdma ──words──► gw_pad ──words──► gw_sched                │
                                              │                  │                    │
                                              │ Keccak blocks    ▼                    │
                                              │              gw_round ──► gw_result ──┤ digests
                                              ▼                  │ rows      ▲        │
                                          gw_keccak ─────────────┼── lanes ──┘        │
                                              │ group operations │                    │
                                              └────────────────► ▼                    │
                                     gw_mult ◄──lookups──── gw_decomp                 │
                                      │  ▲                       │ cells              │
                                      │  │                       ▼                    │
                                      │  │                    gw_tile                 │
                                      │  │ count encoding        │ cells              │
                                      │  └─────────────────► gw_fenc                  │
                                      │ table                    │ beats              │
                                      ▼                          ▼                    ▼
 m_axi_aw/w/b ◄───────────────────────────────────────────── gw_wdma ◄────────────────┘
```

## Features

- A 256-bit AXI4 read master with up to 8 reads outstanding, a 256-bit AXI4
  write master with up to 32 write bursts outstanding, the AXI4-Lite
  register map of `doc/interface.rst` and one interrupt, all on one clock.
- Batches from a descriptor ring in memory, checked in full before anything
  is written. Message entries are read at any byte alignment and across
  4 KiB pages and padded as SHA-256 requires. Continuation entries start
  from a chaining state in memory and leave the new one in their result slot.
- 65 trace rows per 64-byte block in the 49-group row layout of
  `doc/trace.rst`, padding rows up to a height of 2^6 to 2^22 rows, in
  row-major or column-major layout.
- Cells in BabyBear or KoalaBear, canonical or Montgomery, or in Goldilocks
  (canonical).
- Each message's digest in its result slot, the 824-entry lookup
  multiplicity table, and a completion record per batch in a completion ring
  with its interrupt.
- Read and write errors, malformed descriptors, height overflow and abort.
  Each ends the batch with a status code, drains every transfer, and the next
  batch runs.
- Eight instances on one chip, told apart by `INSTANCE_ID` only. The
  top-level test runs two on one shared memory.
- Every output of gw_top comes straight from a flop. A beat on the AR, AW
  or W pins stays there unchanged until its handshake, batch stop included,
  and W leaves through a two-entry buffer at one beat a cycle.
- With `KECCAK` set, Keccak-256 and SHA3-256 batches (a hash field in the
  batch-start): Keccak padding, 170 rows per 136-byte block (two absorb
  rows and seven rows for each of the 24 rounds, `doc/trace.rst`, Keccak
  rows), every layout, field and encoding, the 32-byte digest in FIPS 202
  byte order in each result slot, and the same errors and abort. gw_keccak
  keeps the state in one 128 x 64 register file and emits one group
  operation a cycle. `ID[4]` tells software which build it has, and a
  default build rejects a Keccak batch as malformed (reason 11).
- With `RIPEMD` set, RIPEMD-160 batches (hash code 3): little-endian
  padding, message and continuation entries (a continuation's chaining
  state is the first 20 bytes at its address), 41 rows per 64-byte block
  (`doc/trace.rst`, RIPEMD-160 rows), every layout, field and encoding, the
  20-byte digest zero-filled to 32 in each result slot, and the same errors
  and abort. gw_round runs both lines on its own state flops and shared
  adders, gw_sched serves the block's words by index, and gw_decomp builds
  each step-line's 10 groups from one step record. `ID[5]` tells software
  the build has the path, and a build without it rejects a RIPEMD-160 batch
  as malformed (reason 11). Reason 10 is no longer reported, because every
  hash code now names a hash.

## Build and test

The tools are Verilator 5.052 or later, slang, Yosys with `read_slang`,
SymbiYosys, g++ and OpenSSL's headers (Debian package `libssl-dev`).
`.ci/run` installs the Debian packages and runs the test command:

```
make ci
```

`make ci` runs `make lint elab ready-paths` side by side, then `make test
coverage mutants`, and beside all of them `make formal formal-bugs`, whose
output it prints at the end. It fails when any of them fails.

- `make lint` runs Verilator `-Wall` and slang on the four builds of gw_top
  (default, `KECCAK=1`, `RIPEMD=1`, and both, the full build) and the
  checkers. Every waiver is in `rtl/lint/`
  with its reason.
- `make elab` has Yosys read the four builds and fails on any latch,
  combinational loop, undriven or multiply driven net, and on any output of
  gw_top that is not driven straight from a flop or a constant.
- `make ready-paths` has Yosys check that every ready between units and
  every ready port passes combinationally through at most one unit boundary
  and reaches no macro pin, in the four builds. It fails on any ready that
  does, and when it finds fewer readies than the build has (35 in each).
- `make test` runs the 263 unit and top-level tests, the top-level ones
  under the C++ Verilator harness (reference model, constraint checker,
  OpenSSL digests, AXI memory models with random delays and error
  injection) on the default build, for 49 of the 52 `top_kec_*` tests on
  the Keccak build, and for 49 of the 53 `top_rmd_*` tests on the full
  build (two on the RIPEMD-only build, one each on the default and Keccak
  builds), and ends with the line `N passed, N failed`. Tests
  listed in `dv/known_failures.txt` still run and are reported on their own line. The
  list is empty.
- `make coverage` rebuilds the top-level harness of every build with line,
  branch and cover point coverage, runs the top-level tests of all, and
  fails below 90%, on a cover point never hit, or on an RTL file with no
  coverage data.
  Exclusions and their reasons are in `dv/coverage/exclusions.txt`.
- `make mutants` applies each of the 53 deliberate faults of
  `dv/mutants/mutants.tsv` to a copy of the tree and runs the unit test named
  for it. Waived survivors and their reasons are in `dv/mutants/waivers.txt`.
- `make formal` runs the SymbiYosys proofs in `formal/`, each task a job of
  its own: no lost or duplicated lookup count in gw_mult, for every entry of
  every bank, without lane buffers (task `default`) and with the Keccak
  build's four-entry lane buffers (task `lanes`, which also proves the lane
  buffers empty whenever gw_mult drains, so its drain condition needs no
  term for them), and in gw_wdma done never
  before the last B and exactly the announced W beats for each accepted AW
  (task `prove`). All three close by k-induction. A cover task shows the
  gw_wdma checks are reached, and a `bmc` task runs its properties from
  reset to depth 8, reported as bounded and never counted as a proof. The
  target ends with `proofs: N of M passed`.
- `make formal-bugs` applies each deliberate test bug of
  `formal/bugs/bugs.tsv` to a copy of the tree and requires its proof task
  to fail with a trace from reset. These bugs never enter the product.
- `make test-top_long` runs the acceptance test over its full range (1 to
  200 messages of 0 to 4 KiB, ten fixed seeds across the encodings,
  layouts and fields, then a Keccak-256 and a SHA3-256 seed on the Keccak
  build, and two RIPEMD-160 seeds on the full build). Its runs take well over an hour one after another, and it stays
  outside CI. `make test-top_kec_sweep` runs the random sweep of the Keccak
  build (62 seeds of moderate size, `dv/scripts/kec_sweep.sh`), also
  outside CI.
- `make synth`, `make sta`, `make pnr` and `make gate` run the OpenROAD flow
  on ASAP7 and the gate-level checks. They are not part of CI (see below).

## Synthesis, layout and gate level

These targets use the stock OpenROAD flow in `$FLOW_HOME` (default
`/opt/orfs/flow`), OpenSTA and Icarus Verilog, with one configuration,
`syn/config.mk`, and one constraint file, `syn/constraint.sdc`. The SDC gives
every port except the clock a maximum delay of 30% and a minimum delay of 5%
of the 2,083 ps period, on inputs and outputs. The port delays count from
the clock edge at the clock pin of gw_rdma's AR valid flop rather than at
the `clk` port. Once the clock tree is built, that edge comes as late as the
chip's own tree brings it to the AXI interconnect's flops, where an ideal
edge at the `clk` port would shift every port path by the whole insertion
delay (331 to 746 ps in the first layout of gw_top). Before the clock tree
the two are the same. Every run has its own work folder under `build/flow`,
and synthesis always starts from scratch because the flow does not track
changes to the configuration.

| target | what it runs | fails on |
|---|---|---|
| `make synth` | flat synthesis of gw_top, which is the netlist that layout takes and the figure that counts, and beside it a run with every unit kept and no pass-through buffers for the per-unit breakdown, and flat runs of the Keccak, RIPEMD-160 and full builds, the first two reported with their shares | a missing report or section, an unparsed line, 50,000 standard cells or more in the flat run of the default build, over 64 KiB of SRAM macros in any build |
| `make sta` | setup timing of the flat netlists of every build before placement at the slow corner, data pins only because resets are not yet buffered | an unconstrained endpoint, negative slack |
| `make pnr` | floorplan, placement, clock tree, global and detailed route and the flow's final report, with the WC and BC corners | a missing report or section, an unrouted net, a router DRC violation, negative setup or hold slack at WC or BC, a port without both a minimum and a maximum delay |
| `make gate` | one top-level test of the C++ harness on the flat netlist in Verilator, then a reset from unknown state in Icarus Verilog | a failed test, a VALID, READY or `irq` output that is unknown after reset |

Make variables select a part of a run:

| variable | default | meaning |
|---|---|---|
| `SYNTH_RUNS` | `flat units keccak ripemd full` | any of them alone for a quick look; without the flat run the limits are not judged, so the report fails |
| `PNR_TOPS` | `gw_top` | the tops to lay out: `gw_top`, `units` for every unit of gw_top as its own top, or unit names such as `gw_pad` |
| `NUM_CORES` | 2 | cores given to the flow |
| `GATE_ARGS` | a row-major BabyBear batch of two messages | harness arguments of the gate-level test |

`make pnr` on gw_top lays out the netlist of `make synth`. The macros stand
in columns along the left and right core edges, 1 µm apart, placed by
`syn/macro_place.tcl`, which finds them by type rather than by instance name.
gw_top has two columns on each edge in a 248 x 350 µm die, with a channel of
standard-cell rows in front of each outer column. The requirements allow
layout unit by unit past 40,000 cells, and `PNR_TOPS=units` synthesizes and
lays out each unit on its own from the same configuration and SDC. The whole
instance has not been laid out to the end, and the units have (see below and
Known issues). slang accepts a unit with interface ports as the top
(`--allow-toplevel-iface-ports`) and gives it one port per interface member,
named for example `cfg.start`. A unit taken as the top has no `u_rdma`
instance, so the SDC counts its port delays from the clock pin of the unit's
first flop by name and budgets 30% of the period outside the unit on each of
those ports.

The gate-level runs take the platform's cell models (`*RVT*.v` and `empty.v`
in `platforms/asap7/verilog/stdcell`) and the macro models in `dv/macros`.
Verilator 5.052 lets a flop built from the platform's sequential UDP tables
take the value that the flop feeding it loads in the same edge, so the
harness build replaces the sequential models with the platform's `dff.v`
and `dv/gate/gw_gate_dff.v` (DFFHQx4). Icarus takes the models as they are.
The Icarus testbench `dv/gate/tb_gate_reset.sv` starts every flop and macro
from X, holds reset for 16 cycles with the ports idle and the ready inputs
high, and then requires every VALID and READY output, the AXI4-Lite response
valids and `irq` to be 0 or 1 for 200 cycles.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| latency, 55-byte message, 128-row batch, row-major BabyBear canonical | write beats + 300 = 6,677 cycles | 6,584 | `make test` (`top_latency`) |
| the same, BabyBear Montgomery | 6,677 | 6,583 | `make test` (`top_latency_mont`) |
| the same, KoalaBear canonical | 6,677 | 6,584 | `make test` (`top_latency_koalabear`) |
| the same, column-major BabyBear | 6,677 | 6,663 | `make test` (`top_latency_col`) |
| the same, Goldilocks | 13,052 | 12,955 | `make test` (`top_latency_goldilocks`) |
| the same, column-major BabyBear Montgomery | 6,677 | 6,665 | `make test` (`top_latency_col_mont`) |
| the same, column-major Goldilocks | 13,052 | 12,958 | `make test` (`top_latency_col_goldilocks`) |
| W occupancy, 64 KiB message, row-major | at least 90% | 99.91% | `make test` (`top_occupancy_row`) |
| W occupancy, 64 KiB message, column-major BabyBear | at least 80% | 96.96% | `make test` (`top_occupancy_col`) |
| Keccak build: latency, 55-byte Keccak-256 message, 256-row batch, row-major BabyBear canonical | write beats + 300 = 12,949 cycles | 12,883 | `make test` (`top_kec_latency`) |
| the same, BabyBear Montgomery | 12,949 | 12,866 | `make test` (`top_kec_latency_mont`) |
| the same, Goldilocks | 25,596 | 25,499 | `make test` (`top_kec_latency_goldilocks`) |
| the same, column-major BabyBear | write beats + 600 = 13,249 | 13,085 | `make test` (`top_kec_latency_col`) |
| the same, column-major BabyBear Montgomery | 13,249 | 13,088 | `make test` (`top_kec_latency_col_mont`) |
| the same, column-major Goldilocks | 25,896 | 25,509 | `make test` (`top_kec_latency_col_goldilocks`) |
| Keccak build: W occupancy, 64 KiB Keccak-256 message, row-major | at least 90% | 99.60% | `make test` (`top_kec_occupancy_row`) |
| the same, column-major BabyBear | at least 80% | 96.96% | `make test` (`top_kec_occupancy_col`) |
| Keccak build: SHA-256 latency, row-major and column-major | 6,677 | 6,580 and 6,663 | `make test` (`top_kec_sha_latency`, `top_kec_sha_latency_col`) |
| full build: latency, 55-byte RIPEMD-160 message, 128-row batch, row-major BabyBear canonical, Montgomery and KoalaBear | write beats + 300 = 6,677 cycles | 6,584 each | `make test` (`top_rmd_latency`, `top_rmd_latency_mont`, `top_rmd_latency_koalabear`) |
| the same, column-major | 6,677 | 6,616 each | `make test` (`top_rmd_latency_col`, `_col_mont`, `_col_koalabear`) |
| the same, Goldilocks, row-major and column-major | 13,052 | 12,955 and 12,957 | `make test` (`top_rmd_latency_goldilocks`, `top_rmd_latency_col_goldilocks`) |
| full build: W occupancy, 64 KiB RIPEMD-160 message, row-major | at least 90% | 99.80% | `make test` (`top_rmd_occupancy_row`) |
| the same, column-major BabyBear | at least 80% | 96.97% | `make test` (`top_rmd_occupancy_col`) |
| write bursts outstanding, row-major, B 100 to 120 cycles | 32 | 32, BabyBear and Goldilocks | `make test` (`top_write_outstanding`, `top_write_outstanding_goldilocks`) |
| standard cells per instance, flat synthesis of the default build | under 50,000 | 49,434 (6,448 flops) | `make synth` |
| SRAM macros | at most 64 KiB | 43,560 bytes in 44 macros | `make synth` |
| Keccak build, flat synthesis | reported against under 50,000, Keccak share against a budget of 5,000 | 56,427 (7,543 flops), over the limit; share 6,993, over the budget (Known issues) | `make synth` |
| Keccak build SRAM macros | at most 64 KiB | 44,584 bytes in 45 macros | `make synth` |
| RIPEMD-160 build, flat synthesis | reported against under 50,000, RIPEMD-160 share against a budget of 3,500 | 53,775 (6,529 flops), over the limit; share 4,341, over the budget (Known issues) | `make synth` |
| full build (Keccak and RIPEMD-160), flat synthesis | reported against under 50,000 | 61,788 (7,619 flops), over the limit; 44,584 bytes of SRAM in 45 macros | `make synth` |
| worst setup slack before placement, slow corner, 2,083 ps | at least 0, with 300 ps left for wires | +633.5 ps default build, +669.1 ps Keccak build, +713.9 ps RIPEMD-160 build, +627.9 ps full build | `make sta` |
| every output of gw_top driven from a flop | all | all, constant outputs aside, in each of the four builds | `make elab` |
| readies within one unit boundary and off other units' macro pins | all | 35 of 35 in each of the four builds | `make ready-paths` |
| RTL line and branch coverage, top-level tests of every build | at least 90% | 99.7% lines, 99.3% branches, 91 of 91 cover points | `make coverage` |
| formal proofs | pass | 3 of 3 by k-induction: gw_mult without lane buffers (93 s) and with the Keccak build's four-entry lane buffers (268 s), and gw_wdma (49 s), in `.ci/run` with the other CI targets running beside them. gw_wdma's cover run and its bounded run to depth 8 pass | `make formal` |
| deliberate test bugs of the proofs | every one caught with a trace from reset | 4 of 4 caught | `make formal-bugs` |
| mutants killed | every one, at most two waived | 51 of 53 killed (12 of them on the Keccak path and 11 on the RIPEMD-160 path), 2 waived (m09 and m64, each proved equivalent by eqy). m23 left the table because its line is gone | `make mutants` |
| acceptance, 1 to 200 messages of 0 to 4 KiB | pass | On the release 1.1 tree, 12 of 12 runs passed: the ten SHA-256 runs on the default build (seeds 1 to 6, 2,688 messages), and on the Keccak build seed 7 Keccak-256 row-major BabyBear (224 messages, 1,004 s) and seed 8 SHA3-256 column-major BabyBear Montgomery (360 messages, 1,344 s). On this tree only the two RIPEMD-160 commands of the target ran, on the full build: seed 9 row-major BabyBear with continuations (187 messages, 259 s) passes, and so does seed 10 column-major KoalaBear Montgomery (287 messages, 998 s) | `make test-top_long` |
| CI run time, `.ci/run` on a clean clone with an empty HOME | under 45 minutes on an idle 8-core machine | 2,572 s (42.9 minutes) on this machine with a synthesis, gate-level runs and long acceptance runs going on beside it, so not idle | `make ci` |
| gate level | one batch passes, controls known after reset from X | pass on the flat netlists of `make synth` (not laid-out ones). Default build: a row-major BabyBear batch of two messages in Verilator (23,584 cycles). Keccak build: a Keccak-256 and a SHA3-256 batch (27,283 cycles). Full build: two RIPEMD-160 batches of one entry each (12,542 cycles). In each, 11 control outputs known for 200 cycles after reset from X in Icarus | `make gate`, `make gate GW_KECCAK=1`, `make gate GW_FULL=1` |
| layout | every net routed, no DRC, no negative slack at WC and BC | missed: the whole instance stops in detailed route for memory. Unit by unit, every unit of the default build and of the Keccak build passes. No unit of the RIPEMD-160 or full build has been laid out (Known issues) | `make pnr PNR_TOPS=units`, `make pnr GW_KECCAK=1 PNR_TOPS=units` |

The latency tests use the fixed-latency memory model (64 cycles from AR to R
and from AW to B, no stalls) and run the batch first after reset with the
doorbell in the first cycles. `doc/performance.rst` gives the rates that the
targets do not cover (short padding-only tiles, continuation entries,
lookups crowded into one counter bank), measured by `make test`.

The flat synthesis is the figure that counts. `make synth` also runs a
synthesis with every unit kept and no pass-through buffers, which gives
the breakdown below. It is a guide only. A given tree always gives the same
netlist, but the order of the source text moves the count even where the
logic is the same: moving one `always_ff` block of gw_desc to the end of
its module gave 49,190 cells instead of 49,061 (`doc/performance.rst`,
Measurement conditions). The RIPEMD-160 path moved the default build from
49,061 to 49,434 cells although a build without `RIPEMD` elaborates no new
logic. A plain Yosys `synth -flatten` of gw_top (not a make target, run by
hand on both trees with the macros as black boxes) gives 51,281 generic
cells before the path and 51,105 after it, so we take the 373 cells as the
mapping's variation with the source text (Known issues).

| unit | cells | flops | target |
|---|---|---|---|
| gw_regs | 2,125 | 409 | 2,000 |
| gw_desc | 5,706 | 668 | 4,000 |
| gw_rdma | 3,009 | 358 | 3,000 |
| gw_pad | 956 | 185 | 1,300 |
| gw_sched | 1,283 | 202 | 1,800 |
| gw_round | 5,790 | 776 | 4,000 |
| gw_result | 1,123 | 301 | - |
| gw_decomp | 4,635 | 563 | 4,300 |
| gw_mult | 8,871 | 1,002 | 8,500 |
| gw_fenc | 8,665 | 574 | 9,900 |
| gw_tile | 5,580 | 493 | 4,500 |
| gw_wdma | 5,752 | 940 | 4,000 |
| total | 53,497 | 6,471 | 47,300 |

Unit layouts of this design, each unit as its own top from the same
configuration and SDC: every unit of the default build
(`make pnr PNR_TOPS=<unit>`), and the units that the Keccak build
elaborates differently, with gw_keccak (`make pnr GW_KECCAK=1
PNR_TOPS=<unit>`). Slack is the worst at the corner, in ps. Every unit in
the tables has every net routed, no router DRC violation, and a minimum and
a maximum delay on every port. Run time is on 2 or 3 cores of a machine
shared with other work, and the gw_fenc and gw_desc runs had about three
jobs a core beside them.

| unit | WC setup | WC hold | BC setup | BC hold | run time | peak memory | result |
|---|---|---|---|---|---|---|---|
| gw_regs | 507.4 | 105.9 | 684.6 | 52.0 | 268 s | 1.7 GB | pass |
| gw_desc | 57.9 | 73.0 | 477.6 | 37.1 | 4,084 s | 3.2 GB | pass |
| gw_rdma | 551.9 | 102.5 | 707.4 | 41.9 | 427 s | 3.2 GB | pass |
| gw_pad | 743.7 | 105.1 | 792.5 | 51.6 | 163 s | 1.3 GB | pass |
| gw_sched | 625.8 | 87.9 | 741.4 | 16.7 | 192 s | 2.5 GB | pass |
| gw_round | 406.7 | 97.6 | 753.1 | 47.4 | 695 s | 2.8 GB | pass |
| gw_result | 665.0 | 104.0 | 757.6 | 51.5 | 156 s | 1.7 GB | pass |
| gw_decomp | 743.6 | 100.6 | 792.4 | 49.7 | 709 s | 2.5 GB | pass |
| gw_mult | 144.3 | 73.4 | 495.1 | 20.5 | 839 s | 5.0 GB | pass |
| gw_tile | 127.3 | 42.0 | 433.5 | 30.2 | 1,525 s | 9.5 GB | pass |
| gw_fenc | 56.2 | 67.3 | 773.9 | 32.6 | 4,201 s | 3.1 GB | pass |
| gw_wdma | 416.6 | 50.9 | 695.7 | 5.7 | 956 s | 5.0 GB | pass |

The Keccak build's units:

| unit | WC setup | WC hold | BC setup | BC hold | run time | peak memory | result |
|---|---|---|---|---|---|---|---|
| gw_regs | 484.2 | 104.5 | 678.4 | 51.7 | 1,309 s | 1.7 GB | pass |
| gw_pad | 600.5 | 104.8 | 726.4 | 51.6 | 733 s | 1.4 GB | pass |
| gw_result | 704.5 | 104.5 | 773.4 | 51.6 | 898 s | 1.7 GB | pass |
| gw_keccak | 443.6 | 93.5 | 751.2 | 17.9 | 2,314 s | 2.6 GB | pass |
| gw_mult | 117.4 | 67.7 | 468.1 | 19.4 | 3,637 s | 5.5 GB | pass |
| gw_decomp | 459.0 | 104.4 | 680.1 | 51.2 | 1,732 s | 2.7 GB | pass |
| gw_desc | 40.9 | 73.2 | 465.3 | 33.9 | 1,375 s | 3.2 GB | pass |

The Keccak build's gw_mult, with its four-entry lane buffers, has a die of
64 x 144 µm with its eight counter banks in one column on each of the left
and right edges, placed by `syn/macro_place.tcl`, and its gw_decomp a die
of 50 x 50 µm for its 1,130 port bits. The default build keeps its own
floorplans for both. Detailed route cleared gw_mult's 4,116 first-pass
violations in four more passes. gw_desc of the Keccak build keeps the
default build's die of 60 x 60 µm.

The unit layouts ran before the RIPEMD-160 path was added, except for the
Keccak build's gw_mult, gw_decomp and gw_desc. gw_mult and gw_decomp ran
at the path's start, gw_mult still with the lane buffers' term in its
drain condition (since proved redundant and removed) and gw_decomp before
its RIPEMD-160 group table, which that build does not elaborate. gw_desc
ran with the path's changes in. The path builds no logic with `RIPEMD` 0, but it did
change the source of gw_round, gw_sched, gw_pad, gw_result, gw_decomp,
gw_desc, gw_regs and gw_mult, and those layouts have not been run again.
No unit of the RIPEMD-160 or full build has been laid out.

gw_fenc and gw_desc take the field, the encoding and the ring sizes from
flops one cycle behind the registers, which closed their unit layouts.
gw_desc still passes on a path from an input port (`ctl.dring_base`) to an
output port (`cpl.cmd_addr`). As a unit top such a path gets 40% of the
period, because each port keeps 30% for the logic outside, and in gw_top
both of its ends are flops of other units.

## Known issues

None of the issues below loses or corrupts data or hangs the block.

- The whole instance has not been laid out to the end. Three runs of this
  design (and one earlier) reached detailed routing and were stopped
  because the router needed more than the 23 GB of memory the machine has
  (24 GB peak at 20% of the first pass with abutted macros, 20 GB at 10%
  with the macros 1 µm apart). After global routing the last run had
  +215 ps WC setup slack and no hold violation. As the requirements allow
  past 40,000 cells, the block is laid out unit by unit from the same
  configuration (tables above). Every unit of the default build and of
  the Keccak build routes with no DRC violation and meets setup and hold
  at WC and BC, each run on its own (not as one `PNR_TOPS=units` run).
  Most of those layouts ran on trees before the RIPEMD-160 path, whose
  source changes in eight units have not been laid out again, and no unit
  of the RIPEMD-160 or full build has been laid out. The gate-level tests
  have run on the flat synthesis netlists only, not on laid-out ones, and
  not on the RIPEMD-160 or full build.
- The build with the Keccak path misses the area limit after two attempts
  at it. This tree gives 56,427 cells (7,543 flops) in the flat
  synthesis against under 50,000, with a Keccak share of 6,993 cells
  against the budget of 5,000 (`make synth`). The first attempt gave
  58,652 cells and the second 56,582, before the encoder and descriptor
  flops that close their unit layouts were added, and release 1.1 gave
  56,828. The path ships off by
  default, and the default build is the one judged. The share is
  gw_keccak (most of it the five 64-bit lane slots, the rho rotator and
  the operand selects), gw_mult's four-entry lane buffers (about 2,700
  cells in a per-unit synthesis) and the Keccak sides of gw_decomp,
  gw_pad, gw_result and gw_desc.
- The RIPEMD-160 build misses its area budget after two attempts. Its
  share (flat RIPEMD-160 build minus flat default build) is 4,341 cells
  against 3,500, and the build itself is 53,775 cells, over the
  requirements' 50,000 (`make synth`). The first attempt gave a share of
  4,575. The second moved the RIPEMD-160 record select in gw_round into the
  parts that differ from the SHA-256 record, which saved about 600 cells
  of gw_round in the per-unit run. A shorter word-order table (r and r'
  from one table of ρ^i and the sum 9j + 5) made gw_round 189 cells larger
  in the flow and was backed out. Most of the share is gw_round's: in a
  per-unit run of the RIPEMD-160 build it has 9,497 cells against 5,790
  in the default build, of which the feed-forward operand selects are
  about 675, the copy of the chaining state into both lines about 495 and
  the five functions about 470, and gw_decomp's second group table is
  about 950. The build with both paths is 61,788 cells. Both paths ship
  off by default, and the default build is the one judged.
- The default build's flat count moved from 49,061 to 49,434 cells with
  the RIPEMD-160 path in the source, though a build without `RIPEMD`
  elaborates no new logic and a generic synthesis of it is 176 cells
  smaller than before (Synthesis, layout and gate level). The margin under
  50,000 is 566 cells.
- In BabyBear a RIPEMD-160 feed-forward record is ready about 4 cycles after
  gw_decomp could take it, so each block of 41 rows costs about 4 cycles
  beyond its write beats. The RIPEMD-160 latency and occupancy targets still
  hold (Measured results).
- The Keccak latency tests pass with little room: 66 cycles under the
  row-major bound and 83 under the Montgomery one. gw_mult's lane buffers
  are four entries deep, the least that passes. Three entries miss the
  row-major bound by 49 cycles.
- The proofs slow down far more than the load on a shared machine. The
  gw_mult `lanes` task (`make formal`) took about 8 minutes with the
  machine otherwise idle, 23 and 27 minutes with about two jobs a core,
  and ran past its 40-minute limit with over three jobs a core, which
  fails the target. The gw_mult proof's base case runs four cycles from reset and
  from each warm start of its harness, which reaches flush faults on table
  line 0 only. A fault elsewhere still fails the proof, in its induction
  step, but without a trace from reset.
- The eqy proof that m09 is equivalent (`bash dv/mutants/equiv.sh m09`)
  covers the default build only and is not part of `make mutants`.
- Unit targets: the flat total is under the limit by 566 cells, but
  several units are over their guides (breakdown above). A reordering of
  the source with the same logic has moved the count by 129 cells, so the
  margin is thin. gw_desc stays at about 5,700 cells against 4,000.
  gw_round and gw_result together take about 6,900 against gw_round's
  guide of 4,000, because the hash core state and the waiting digest are
  flops. gw_wdma is about 5,750 against 4,000 with its registered W output
  and AW-side queue writes, gw_tile about 5,600 against 4,500 with the hold
  register that cuts the ready chain, and gw_decomp, gw_mult, gw_regs and
  gw_rdma are a few percent over theirs.
- gw_round delivers the finalization record 17 cycles after round 63, where
  gw_decomp allows 28 in BabyBear. The core testbench's decomposer model is
  looser than that, so only the top-level latency and occupancy tests would
  see a regression there.
- The table flush takes two cycles for a BabyBear or KoalaBear line and
  three for the two beats of a Goldilocks line, because it reads the line
  on offer again rather than hold it in a register. That adds about 100
  cycles to every latency figure.
- Message read bursts are at most 7 beats (descriptor bursts 8), and a
  continuation's block read starts only once its chaining state has arrived.
  Over 128 blocks in row-major BabyBear, one-block continuation entries take
  25.3 cycles each beyond their write beats, against 17.8 for one-block
  messages, with W occupancy 99.63% against 99.91% for one message
  (`make test`, `top_rate_read`).
- Row-major trace commands cover one row each, so a 49-beat row mostly
  leaves as bursts of 16, 16, 16 and 1 beats, and a Goldilocks row as six
  of 16 and one of 2.
- In column-major layout, a short padding-only tile of 1 to 8 rows goes out
  as one-beat column bursts at 48.57% W occupancy over that tile (52.55%
  behind full padding-only tiles). Written first, it hides behind the first
  block's read and hash. Behind full padding-only tiles it costs about 350
  cycles once per batch. A 64 KiB column-major batch with such a tile keeps
  96.95% (`make test`, `top_rate_col_pad`).
- Lookup content that sends many groups' lookups to one counter bank slows
  the row stream (gw_mult stalls gw_decomp), though no count is lost.
  Message bytes can steer only rows 0 to 16 of a block. The worst content
  built so far gives 98.65% row-major W occupancy against 99.65% for random
  content in the same form (`make test`, `top_rate_skew`). The occupancy
  targets assume random message bytes. The specification does not give the
  mapping of table entries to counter banks, which this test takes from the
  architecture.
- The formal proofs name internal signals of gw_mult and gw_wdma in their
  induction invariants, so a rework of either unit needs the invariants
  updated. They do not cover a reset in mid-run, the W data values, the AW
  address values beyond page bounds, or gw_wdma's one-bit owed counts,
  which only the simulation checker watches.
- Descriptor reads while a data burst is outstanding (DR-17) occur at the
  top level only behind runs of continuations that cross a descriptor line
  (5 of 26 descriptor reads in `top_dr17_desc_outstanding`). No setting
  tried put one beside a plain message burst, which the unit test
  `rdma_stall` covers.
- `ERR_LOG` keeps the first error until cleared, so a completion write error
  that follows an uncleared error is visible only through `IRQ_STATUS`
  (ERROR and HALT) and `STATUS.HALTED`.
- Test limits: no test runs a height of 2^22 rows or the largest column
  stride, because the memory model would need gigabytes, so those widths
  were checked by reading only. The top-level harness allows 4 cycles per
  trace beat, which is too few when W is ready less than about half the
  time in column-major Goldilocks (`+budget_scale` raises it).
  `top_abort_commit` expects its sweep outcomes in order, which holds only
  with the fixed-latency memory model it runs with. The host model waits
  forever for ring room when a batch has more descriptors than the ring.
