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

A build with the `LOGUP` parameter set (also off by default) runs a
BabyBear row-major batch a second time as a logUp pass, with a challenge
in BabyBear's degree-4 extension that the host supplies after it has
committed the trace. The pass hashes and rebuilds every row again and
writes the helper columns of a logUp lookup argument in place of the
trace (one 16-cell slot per lookup group position, pair sums of
inverses, and the running sum Z) and the table side in place of the
multiplicity table. gw_logup keeps the 824 inverses in a 16 KiB table
built by batch inversion and reuses it while the challenge and encoding
stay the same.

`ID.VERSION` reads 0x12, the value of release 1.2, which is release 1.1
with the RIPEMD-160 path. The logUp path came after release 1.2 and
belongs to no release yet (Known issues). The specification is in `doc/`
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
- With `LOGUP` set, logUp passes of every hash the build has (the logUp
  bit in the batch-start and a challenge descriptor at offset 1,
  `doc/interface.rst`): helper rows of 392 cells for SHA-256, 328 for
  RIPEMD-160 and 680 for Keccak (`doc/trace.rst`, logUp helper rows), the
  table side of 824 beats at the multiplicity base, result slots written
  again, canonical or Montgomery, and the same errors and abort. `ID[6]`
  tells software the build has the path. Every build checks the logUp bit
  and the challenge descriptor (reasons 13 to 18), so a build without the
  path rejects a logUp batch with reason 13.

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

- `make lint` runs Verilator `-Wall` and slang on the six builds of gw_top
  (default, `KECCAK=1`, `RIPEMD=1`, both of those, called the full build,
  `LOGUP=1`, and all three, called the build with every path) and the
  checkers. Every waiver is in `rtl/lint/`
  with its reason.
- `make elab` has Yosys read the six builds and fails on any latch,
  combinational loop, undriven or multiply driven net, and on any output of
  gw_top that is not driven straight from a flop or a constant.
- `make ready-paths` has Yosys check that every ready between units and
  every ready port passes combinationally through at most one unit boundary
  and reaches no macro pin, in the six builds. It fails on any ready that
  does, and when it finds fewer readies than the build has (41 in each
  build without `LOGUP`, 45 in the two with it).
- `make test` runs the 312 unit and top-level tests, the top-level ones
  under the C++ Verilator harness (reference model, constraint checker,
  OpenSSL digests, AXI memory models with random delays and error
  injection) on the default build, for 49 of the 52 `top_kec_*` tests on
  the Keccak build, for 49 of the 53 `top_rmd_*` tests on the full
  build (two on the RIPEMD-only build, one each on the default and Keccak
  builds), and for the 32 `top_log_*` tests on the build with every path,
  the `LOGUP`-only build, the default build and the full build. Each logUp
  test runs a trace pass and then the logUp pass of the same batch and
  checks the helper rows, the table side and the result slots byte for
  byte against the model, the two totals equal, and the logUp constraint
  checker. The target ends with the line `N passed, N failed`. Tests
  listed in `dv/known_failures.txt` still run and are reported on their
  own line without failing the target. The list has one test,
  `top_log_rate_rmd` (Known issues).
- `make coverage` rebuilds the top-level harness of every build with line,
  branch and cover point coverage, runs the top-level tests of all (but
  the occupancy and logUp rate tests, the two logUp tests on two instances
  and the known failures), and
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
  build, and two RIPEMD-160 seeds on the full build), then two logUp
  seeds of 1 to 200 messages in canonical and Montgomery and the three
  logUp rate tests on a 64 KiB message (`make test` runs them on 16 KiB).
  Its runs take well over an hour one after another, and it stays
  outside CI. `make test-top_kec_sweep` runs the random sweep of the Keccak
  build (62 seeds of moderate size, `dv/scripts/kec_sweep.sh`), also
  outside CI.
- `make synth`, `make sta`, `make pnr` and `make gate` run the OpenROAD flow
  on ASAP7 and the gate-level checks. They are not part of CI (see below).

## Synthesis, layout and gate level

These targets use the stock OpenROAD flow in `$FLOW_HOME` (default
`/opt/orfs/flow`), OpenSTA and Icarus Verilog, with one configuration,
`syn/config.mk`, and one constraint file, `syn/constraint.sdc`. The SDC
sets a 2,083 ps clock with 80 ps of setup uncertainty (jitter and skew
against the chip's clock tree) and 30 ps of hold uncertainty (skew). Every
input is driven by a BUFx2 and every output carries 4 fF. At gw_top every
port except the clock has a maximum delay of 30% and a minimum delay of 5%
of the period outside the block. The port delays count from the clock edge
at the clock pin of gw_rdma's AR valid flop rather than at the `clk` port.
Once the clock tree is built, that edge comes as late as the chip's own tree
brings it to the AXI interconnect's flops, where an ideal edge at the `clk`
port would shift every port path by the whole insertion delay (331 to 746
ps in the first layout of gw_top). Before the clock tree the two are the
same. Every run has its own work folder under `build/flow`, and synthesis
always starts from scratch because the flow does not track changes to the
configuration.

| target | what it runs | fails on |
|---|---|---|
| `make synth` | flat synthesis of gw_top, which is the netlist that layout takes and the figure that counts, and beside it a run with every unit kept and no pass-through buffers for the per-unit breakdown, and flat runs of the Keccak, RIPEMD-160, full, `LOGUP` and every-path builds, the first two and the `LOGUP` build reported with their shares | a missing report or section, an unparsed line, 50,000 standard cells or more in the flat run of the default build, over 64 KiB of SRAM macros in any build |
| `make sta` | setup timing of the flat netlists of every build before placement at the slow corner, data pins only because resets are not yet buffered | an unconstrained endpoint, negative slack |
| `make pnr` | floorplan, placement, clock tree, global and detailed route and the flow's final report, with the WC and BC corners | a missing report or section, an unrouted net, a router DRC violation, negative setup or hold slack at WC or BC, a port without both a minimum and a maximum delay |
| `make gate` | one top-level test of the C++ harness on the flat netlist in Verilator, then a reset from unknown state in Icarus Verilog | a failed test, a VALID, READY or `irq` output that is unknown after reset |

Make variables select a part of a run:

| variable | default | meaning |
|---|---|---|
| `SYNTH_RUNS` | `flat units keccak ripemd full logup fullx` | any of them alone for a quick look; without the flat run the limits are not judged, so the report fails |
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
named for example `cfg.start`, the same name as the pin of the unit's
instance in gw_top. A unit taken as the top has no `u_rdma` instance, so the
SDC counts its port delays from the clock pin of the unit's first flop by
name and reads every port bit's delays from a budget file in
`build/flow/budget` (or the build's own folder), failing when the file or
a port's entry is missing. Before the first unit, `make pnr` synthesizes
gw_top of the same build with units kept, if that netlist is missing or
older than the RTL, and `syn/budget.tcl` times it with OpenSTA at WC and BC
and writes the files. A unit laid out alone has an input or output buffer
on every port, which gw_top does not, so the script adds c = 120 ps to
every net from one unit into another before it times the netlist. A net
between units with latest arrival a at its driver and longest path D
through it, c counted at each crossing, gets the boundary time
t = (a + c/2) (T - U) / D, with T the period and U the setup
uncertainty. The receiving unit takes t as its input delay and the driving
unit T - U - t as its output delay, so the shares of the units along any
path add up to T - U. A unit that passes a net on gets a share of its own,
a constant gets t = 0 and a net with no timed load t = T - U. For hold, the receiver counts on half the net's earliest arrival
at BC and the driver must keep at least that. A port bit on a gw_top port
keeps the 30% and 5% figures. The script fails when any driver and receiver
on a net leave less than T - U between them, and `syn/pnr_report.py` fails
a unit whose layout SDC does not carry its budget.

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
| logUp latency, 55-byte SHA-256 message, 128-row logUp batch with the table built, canonical and Montgomery | write beats + 300 = 7,398 cycles | 7,277 and 7,275 (`LOGUP`-only build) | `make test` (`top_log_latency`, `top_log_latency_mont`) |
| table build | at most 50,000 cycles | 40,099 cycles more from doorbell to the first real helper beat than with the table kept, 40,101 more from doorbell to completion record (`LOGUP`-only build) | `make test` (`top_log_build`) |
| W occupancy, logUp pass of a 16 KiB message, SHA-256 and Keccak-256 | at least 90% (specified on 64 KiB) | 99.78% (`LOGUP`-only build) and 99.67% (build with every path). The 64 KiB runs of `make test-top_long` have not run on this tree | `make test` (`top_log_rate`, `top_log_rate_kec`) |
| row rate, logUp pass of a RIPEMD-160 message | one row every 49 cycles or better | missed: 49.12 cycles a row on 16 KiB and 64 KiB messages (Known issues) | `make test` (`top_log_rate_rmd`, a known failure) |
| write bursts outstanding, row-major, B 100 to 120 cycles | 32 | 32, BabyBear and Goldilocks | `make test` (`top_write_outstanding`, `top_write_outstanding_goldilocks`) |
| standard cells per instance, flat synthesis of the default build | under 50,000 | 49,493 (6,463 flops), 507 under the limit | `make synth` |
| SRAM macros | at most 64 KiB | 43,560 bytes in 44 macros | `make synth` |
| Keccak build, flat synthesis | reported against under 50,000, Keccak share against a budget of 5,000 | 57,192 (7,558 flops), over the limit; share 7,699, over the budget (Known issues) | `make synth` |
| Keccak build SRAM macros | at most 64 KiB | 44,584 bytes in 45 macros | `make synth` |
| RIPEMD-160 build, flat synthesis | reported against under 50,000, RIPEMD-160 share against a budget of 3,500 | 54,089 (6,544 flops), over the limit; share 4,596, over the budget (Known issues) | `make synth` |
| full build (Keccak and RIPEMD-160), flat synthesis | reported against under 50,000 | 61,800 (7,634 flops), over the limit; 44,584 bytes of SRAM in 45 macros | `make synth` |
| `LOGUP` build, flat synthesis | reported against under 50,000, logUp share against a budget of 25,000 | 123,081 (13,795 flops), over the limit; share 73,588, over the budget (Known issues); 61,992 bytes of SRAM in 64 macros | `make synth` |
| build with every path, flat synthesis | reported against under 50,000, SRAM at most 64 KiB | 134,127 (14,978 flops), over the limit; 63,016 bytes of SRAM in 65 macros | `make synth` |
| worst setup slack before placement, slow corner, 2,083 ps with 80 ps of setup uncertainty | at least 0, with 300 ps left for wires | +600.5 ps default build, +594.7 ps Keccak build, +571.9 ps RIPEMD-160 build, +593.3 ps full build, +461.3 ps `LOGUP` build, +252.0 ps build with every path | `make sta` |
| every output of gw_top driven from a flop | all | all, constant outputs aside, in each of the six builds, on the tree of commit 56a89a5 | `make elab` |
| readies within one unit boundary and off other units' macro pins | all | 41 of 41 in each of the four builds without `LOGUP` and 45 of 45 in the two with it, on the tree of commit 56a89a5 | `make ready-paths` |
| RTL line and branch coverage, top-level tests of every build | at least 90% | 99.6% lines, 99.0% branches, 91 of 91 cover points of gw_cover hit, in `.ci/run` on a clean clone of commit 5eba9c1 (the RTL of commit 56a89a5). The cover points `cp_log_*` of the test plan are not built (Known issues) | `make coverage` |
| formal proofs | pass | 3 of 3 by k-induction in the same run, beside the other CI targets: gw_mult without lane buffers (105 s) and with the Keccak build's four-entry lane buffers (235 s), and gw_wdma (44 s). gw_wdma's cover run and its bounded run to depth 8 pass | `make formal` |
| deliberate test bugs of the proofs | every one caught with a trace from reset | 4 of 4 caught in the same run | `make formal-bugs` |
| mutants killed | every one, at most two waived | 51 of 53 killed in the same run (12 of them on the Keccak path and 11 on the RIPEMD-160 path), 2 waived (m09 and m64, each proved equivalent by eqy). m23 left the table because its line is gone. No mutant has been drawn on the logUp path's lines | `make mutants` |
| acceptance, 1 to 200 messages of 0 to 4 KiB | pass | On the tree of commit ce9a72d (release 1.2's RTL before the logUp path was added), all 14 runs of the target passed, three at a time: the ten SHA-256 runs on the default build (seeds 1 to 6, 2,688 messages), seed 7 Keccak-256 row-major BabyBear (224 messages) and seed 8 SHA3-256 column-major BabyBear Montgomery (360 messages) on the Keccak build, and on the full build seed 9 RIPEMD-160 row-major BabyBear with continuations (187 messages) and seed 10 RIPEMD-160 column-major KoalaBear Montgomery (287 messages). The logUp seeds 11 and 12 and the 64 KiB logUp rate runs, added later, have not run | `make test-top_long` |
| CI run time, `.ci/run` on a clean clone with an empty HOME | under 45 minutes on an idle 8-core machine | not measured on an idle machine. The run on a clean clone of commit 5eba9c1 passed in 57 minutes beside three or four unit layouts: lint, elab and ready-paths of the six builds, `make test` (311 passed, 0 failed, the one listed known failure reported), coverage, mutants, proofs and deliberate bugs (Known issues) | `make ci` |
| gate level | one batch passes, controls known after reset from X | pass on the flat netlists of `make synth` (not laid-out ones), on the tree of commit 56a89a5. Default build: a row-major BabyBear batch of two messages in Verilator (23,584 cycles). Full build: two RIPEMD-160 batches of one entry each (12,542 cycles). Keccak build: a Keccak-256 and a SHA3-256 batch (27,283 cycles). In each, 11 control outputs known for 200 cycles after reset from X in Icarus. No `LOGUP` build has run at gate level | `make gate`, `make gate GW_FULL=1`, `make gate GW_KECCAK=1` |
| layout | every net routed, no DRC, no negative slack at WC and BC | missed for the whole instance, which stops in detailed route for memory. Unit by unit with the port budgets of each build, on the tree of commit 56a89a5: all 12 units of the default build, the 7 units that the Keccak build elaborates differently, the 7 of the RIPEMD-160 build and the 5 of the full build pass, the thinnest at +0.7 ps BC hold (gw_wdma) and +11.5 ps WC setup (gw_tile) (tables below). No unit of a `LOGUP` build has been laid out (Known issues) | `make pnr PNR_TOPS=<unit>`, alone and with `GW_KECCAK=1`, `GW_RIPEMD=1` or both |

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
logic. A Yosys `synth -flatten` of gw_top outside the make targets, on both
trees with the macros as black boxes, gives 51,281 generic cells before the
path and 51,105 after it, so we take the 373 cells as the mapping's
variation with the source text. The logUp path then moved the default
build to 48,891 cells, with about 30 cells of new logic in gw_desc, and the
descriptor read errors counted on arrival to 49,493 (Known issues). The
breakdown below is from the same run as the flat figures, on the tree of
commit 56a89a5.

| unit | cells | flops | target |
|---|---|---|---|
| gw_regs | 2,205 | 410 | 2,000 |
| gw_desc | 5,882 | 680 | 4,000 |
| gw_rdma | 2,919 | 360 | 3,000 |
| gw_pad | 1,046 | 185 | 1,300 |
| gw_sched | 1,301 | 202 | 1,800 |
| gw_round | 5,949 | 776 | 4,000 |
| gw_result | 1,123 | 301 | - |
| gw_decomp | 4,887 | 563 | 4,300 |
| gw_mult | 8,903 | 1,002 | 8,500 |
| gw_fenc | 8,665 | 574 | 9,900 |
| gw_tile | 5,623 | 493 | 4,500 |
| gw_wdma | 5,677 | 940 | 4,000 |
| total | 54,182 | 6,486 | 47,300 |

Unit layouts of this design, each unit as its own top from the same
configuration and SDC with the port budgets of its build: every unit of
the default build (`make pnr PNR_TOPS=<unit>`), the units that the Keccak
build elaborates differently, with gw_keccak (`make pnr GW_KECCAK=1
PNR_TOPS=<unit>`), those that the RIPEMD-160 build elaborates differently
(`make pnr GW_RIPEMD=1 PNR_TOPS=<unit>`), and those that the full build
elaborates differently from both (`make pnr GW_KECCAK=1 GW_RIPEMD=1
PNR_TOPS=<unit>`). The full build's gw_round and gw_sched are the
RIPEMD-160 build's, and its gw_mult and gw_keccak the Keccak build's. Slack
is the worst at the corner in ps, with the 80 ps setup and 30 ps hold
uncertainty of the SDC. Every unit in the tables has every net routed, no
router DRC violation, a minimum and a maximum delay on every port and
every port on its budget, in the layout report of `syn/pnr_report.py` as
it stands. All ran on the tree of commit 56a89a5, each on its own, three
to five at a time on 2 cores each, part of the time beside `.ci/run` and
the gate-level runs, so run times are long.

| unit | WC setup | WC hold | BC setup | BC hold | run time | peak memory | result |
|---|---|---|---|---|---|---|---|
| gw_regs | 66.4 | 39.1 | 150.3 | 19.9 | 455 s | 2.4 GB | pass |
| gw_desc | 28.7 | 56.4 | 170.0 | 14.6 | 1,610 s | 3.8 GB | pass |
| gw_rdma | 61.5 | 48.6 | 244.4 | 14.2 | 766 s | 2.8 GB | pass |
| gw_pad | 214.9 | 43.4 | 275.2 | 19.5 | 842 s | 2.9 GB | pass |
| gw_sched | 369.6 | 46.5 | 421.0 | 18.2 | 308 s | 1.4 GB | pass |
| gw_round | 80.8 | 55.1 | 314.6 | 17.4 | 1,038 s | 2.5 GB | pass |
| gw_result | 285.1 | 52.0 | 390.2 | 21.2 | 532 s | 1.7 GB | pass |
| gw_decomp | 118.0 | 36.7 | 346.8 | 15.2 | 1,271 s | 5.5 GB | pass |
| gw_mult | 174.1 | 42.8 | 358.8 | 13.4 | 1,810 s | 4.6 GB | pass |
| gw_tile | 11.5 | 42.5 | 257.4 | 4.6 | 1,952 s | 11.9 GB | pass |
| gw_fenc | 115.5 | 29.9 | 359.5 | 17.2 | 971 s | 3.4 GB | pass |
| gw_wdma | 24.9 | 45.6 | 184.9 | 0.7 | 1,346 s | 4.8 GB | pass |

The Keccak build's units:

| unit | WC setup | WC hold | BC setup | BC hold | run time | peak memory | result |
|---|---|---|---|---|---|---|---|
| gw_regs | 56.7 | 38.5 | 140.9 | 18.3 | 533 s | 2.8 GB | pass |
| gw_desc | 80.4 | 53.3 | 184.5 | 19.5 | 1,659 s | 3.4 GB | pass |
| gw_pad | 193.2 | 41.4 | 279.6 | 19.6 | 403 s | 2.3 GB | pass |
| gw_result | 173.5 | 44.6 | 362.6 | 17.3 | 325 s | 1.7 GB | pass |
| gw_keccak | 199.7 | 51.1 | 412.1 | 7.5 | 959 s | 2.4 GB | pass |
| gw_mult | 143.7 | 47.3 | 333.6 | 12.2 | 2,080 s | 5.5 GB | pass |
| gw_decomp | 41.6 | 43.8 | 344.4 | 17.9 | 1,839 s | 3.8 GB | pass |

The Keccak build's gw_mult, with its four-entry lane buffers, has a die of
64 x 144 µm with its eight counter banks in one column on each of the left
and right edges, placed by `syn/macro_place.tcl`, and its gw_decomp a die
of 50 x 50 µm for its 1,130 port bits. The default build keeps its own
floorplans for both, and gw_desc of every build the default build's die of
60 x 60 µm.

The RIPEMD-160 build's units:

| unit | WC setup | WC hold | BC setup | BC hold | run time | peak memory | result |
|---|---|---|---|---|---|---|---|
| gw_regs | 46.1 | 34.8 | 134.1 | 16.0 | 466 s | 1.7 GB | pass |
| gw_desc | 83.3 | 52.2 | 184.2 | 20.6 | 1,625 s | 3.2 GB | pass |
| gw_pad | 183.6 | 42.9 | 259.2 | 17.7 | 307 s | 1.5 GB | pass |
| gw_sched | 271.3 | 41.0 | 333.6 | 14.9 | 376 s | 1.6 GB | pass |
| gw_round | 66.4 | 48.7 | 420.4 | 16.8 | 2,088 s | 4.2 GB | pass |
| gw_result | 197.6 | 41.9 | 270.8 | 16.4 | 315 s | 1.7 GB | pass |
| gw_decomp | 95.0 | 50.5 | 249.9 | 16.7 | 1,841 s | 2.7 GB | pass |

The full build's units:

| unit | WC setup | WC hold | BC setup | BC hold | run time | peak memory | result |
|---|---|---|---|---|---|---|---|
| gw_regs | 63.3 | 40.5 | 148.2 | 20.4 | 522 s | 3.3 GB | pass |
| gw_desc | 50.1 | 56.5 | 153.3 | 19.6 | 953 s | 3.3 GB | pass |
| gw_pad | 184.9 | 41.9 | 248.7 | 19.4 | 345 s | 1.6 GB | pass |
| gw_result | 184.9 | 47.8 | 263.8 | 17.9 | 336 s | 1.7 GB | pass |
| gw_decomp | 104.2 | 44.2 | 250.0 | 18.5 | 1,944 s | 2.9 GB | pass |

The full build's gw_decomp keeps the Keccak build's die of 50 x 50 µm, and
every other unit here the default build's floorplan.

The port budgets move with the synthesis of the whole build, so a change
anywhere in the RTL can move a unit's budget by a few hundred ps on some
ports, and every unit is laid out again after any RTL change.

## Known issues

None of the issues below loses or corrupts data or hangs the block.

- The logUp path is built and its top-level tests pass, but it is not
  ready for a release. Not built yet: the cover points `cp_log_*` of the
  test plan (Coverage), a proof of the helper builder, a mutant draw on
  the path's lines, and the layouts and gate-level runs of the `LOGUP`
  builds. The logUp seeds of `make test-top_long` and its 64 KiB rate
  runs have not run.
- A logUp pass of a RIPEMD-160 message writes a row every 49.12 cycles,
  against one every 49 cycles in the specification (Performance, logUp
  passes), so `top_log_rate_rmd` is a known failure. Step rows run at 49.0
  cycles. The feed-forward row of each block and the first row of the next
  start about 2.4 and 1.6 cycles late, the 4 cycles a block that the
  RIPEMD-160 trace pass shows too (below), so the cause is in the shared
  row path ahead of gw_logup.
- CI has grown with the six builds and the logUp harnesses, and a run on
  an idle machine has not been timed. The last one took 57 minutes beside
  unit layouts, against the aim of 45. The coverage build of one harness
  compiles one large C++ file for many minutes on one core, which bounds
  the run from below.
- The build with every path times with +252.0 ps of setup slack before
  placement (`make sta`), under the 300 ps that the other builds keep for
  wires (the `LOGUP` build has +461.3 ps on this tree and had +266.5 on
  the one before). The worst path runs from the helper builder's window
  head to an inverse-table macro's read enable (gw_logup_helper to
  gw_logup_table), and it has not been cut yet.
- The logUp keys are one-to-one only while every operand limb is below 16
  (Trace layout, Keys). The trace's own lookups range-check those limbs,
  so the constraint checker still checks every lookup of the trace, and
  the helper rows add the logUp identity to that check rather than replace
  it. The RIPEMD-160 and Keccak helper constraints have degree 4 and 5
  (Trace layout, logUp helper rows), because most of their slots change
  table or operands from row to row.

- The whole instance has not been laid out to the end. Three runs of an
  earlier tree reached detailed routing and were stopped because the
  router needed more than the 23 GB of memory the machine has (24 GB peak
  at 20% of the first pass with abutted macros, 20 GB at 10% with the
  macros 1 µm apart). As the requirements allow past 40,000 cells, the
  block is laid out unit by unit from the same configuration, with port
  budgets that add up along every path between units (tables above). The
  thinnest passes are gw_wdma at +0.7 ps BC hold and gw_tile at +11.5 ps
  WC setup.
  No unit of a `LOGUP` build, gw_logup included, has been laid out. The
  gate-level tests have run on the flat synthesis netlists only, not on
  laid-out ones, and not on a `LOGUP` build.
- The build with the Keccak path misses the area limit after two attempts
  at it. This tree gives 57,192 cells (7,558 flops) in the flat
  synthesis against under 50,000, with a Keccak share of 7,699 cells
  against the budget of 5,000 (`make synth`), where the tree before the
  logUp path gave 56,427 and 6,993. The first attempt gave
  58,652 cells and the second 56,582, before the encoder and descriptor
  flops that close their unit layouts were added, and release 1.1 gave
  56,828. The path ships off by
  default, and the default build is the one judged. The share is
  gw_keccak (most of it the five 64-bit lane slots, the rho rotator and
  the operand selects), gw_mult's four-entry lane buffers (about 2,700
  cells in a per-unit synthesis) and the Keccak sides of gw_decomp,
  gw_pad, gw_result and gw_desc.
- The RIPEMD-160 build misses its area budget after two attempts. Its
  share (flat RIPEMD-160 build minus flat default build) is 4,596 cells
  against 3,500, and the build itself is 54,089 cells, over the
  requirements' 50,000 (`make synth`). The tree before the logUp path gave
  4,341 and 53,775, and the share moves mostly with the default build. The first attempt gave a share of
  4,575. The second moved the RIPEMD-160 record select in gw_round into the
  parts that differ from the SHA-256 record, which saved about 600 cells
  of gw_round in the per-unit run. A shorter word-order table (r and r'
  from one table of ρ^i and the sum 9j + 5) made gw_round 189 cells larger
  in the flow and was backed out. Most of the share is gw_round's: in a
  per-unit run of the RIPEMD-160 build it has 9,497 cells against 5,790
  in the default build, of which the feed-forward operand selects are
  about 675, the copy of the chaining state into both lines about 495 and
  the five functions about 470, and gw_decomp's second group table is
  about 950. The build with both paths is 61,800 cells. Both paths ship
  off by default, and the default build is the one judged.
- The default build's flat count is 49,493 cells, 507 under the limit of
  50,000 (`make synth`), and source changes alone have moved it by up to
  about 550. It moved from 49,061 to 49,434 cells with the RIPEMD-160 path
  in the source, though a build without `RIPEMD` elaborates no new logic
  (Synthesis, layout and gate level), to 48,891 with the logUp path's
  sources, and to 50,080 when descriptor read errors came to be counted on
  arrival, about 180 cells of it gw_desc's new logic in a per-unit run. A
  narrower arrival count then gave 49,493.
- The `LOGUP` build misses its area budget at the first attempt: 123,081
  cells (13,795 flops) in the flat synthesis, a logUp share of 73,588
  cells against 25,000, and 134,127 cells for the build with every path
  (`make synth`). The share is about three times the specification's
  breakdown (Glasswort-SWE specification, logUp path, Cells). Rough
  per-module runs of Yosys outside the make targets give about 6,000 cells
  for the multiplier, 7,600 for the table build around it, about 4,500 for
  the table side and the largest part for the helper builder, whose five
  beats in flight, eight lane buses and carry-select sum and Z adders were
  34,058 generic cells on their own. No attempt at reducing it has been
  made yet. The path ships off by default, and SRAM stays within 64 KiB
  in every build (63,016 bytes with every path).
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
- Unit targets: several units are over their guides (breakdown above),
  and the flat margin is thin (above). gw_desc stays at about 5,900 cells
  against 4,000.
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
