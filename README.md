# Glasswort-SWE

Glasswort-SWE is a SHA-256 witness extractor for zk-EVM proving. One instance
reads batches of messages over a 256-bit AXI4 read master, hashes them, expands
every 64-byte block into 65 trace rows of 4-bit limbs, 16-bit halves, carries
and control cells, encodes every cell as a BabyBear, KoalaBear or Goldilocks
field element and writes the trace over a 256-bit AXI4 write master. It counts
every lookup the rows make into an 824-entry multiplicity table, writes the
table and each message's digest, and posts a completion record. A chip carries
eight identical instances; the `INSTANCE_ID` parameter is the only difference.

The specification is in `doc/` (reStructuredText), starting at
`doc/index.rst`. Software includes `sw/include/gw_regs.h`.

```
 s_axil ──► gw_regs ◄──► gw_desc ──────────── completion record ──────────┐
 irq ◄────┘               │ ▲  │ jobs                                      │
                 requests │ │  ▼                                           │
 m_axi_ar/r ◄──────────► gw_rdma ──words──► gw_pad ──words──► gw_sched    │
                                                                 │        │
                                                                 ▼        │
                                                             gw_round ────┤ digests
                                                                 │ rows   │
                                                                 ▼        │
                                     gw_mult ◄──lookups──── gw_decomp     │
                                      │  ▲                       │ cells  │
                                      │  │                       ▼        │
                                      │  │                    gw_tile     │
                                      │  │ count encoding        │ cells  │
                                      │  └─────────────────► gw_fenc      │
                                      │ table                    │ beats  │
                                      ▼                          ▼        ▼
 m_axi_aw/w/b ◄───────────────────────────────────────────── gw_wdma ◄────┘
```

## What works today

- The whole path from doorbell to completion record, in row-major and
  column-major layout, in BabyBear and KoalaBear (canonical and Montgomery)
  and in Goldilocks (canonical). That covers descriptor fetch and the check
  pass, message reads at any byte alignment and across 4 KiB pages, SHA-256
  padding and continuation entries, the 49-group trace rows of the
  specification, padding rows up to the height, result slots, the
  multiplicity table, and the completion ring with its interrupt.
- Read and write errors, malformed descriptors, height overflow and abort.
  Each ends the batch with a status code, drains every transfer, and the next
  batch runs.
- The AXI4-Lite register map of `doc/interface.rst`.
- Two instances on one shared memory, in the top-level test.

## Build and test

The tools are Verilator 5.052 or later, slang, Yosys with `read_slang`,
SymbiYosys, g++ and OpenSSL's headers (Debian package `libssl-dev`).
`.ci/run` installs the Debian packages and runs the test command:

```
make lint elab test coverage mutants formal
```

- `make lint` runs Verilator `-Wall` and slang on the shipped design and the
  checkers. Every waiver is in `rtl/lint/` with its reason.
- `make elab` has Yosys read the whole design and fails on any latch,
  combinational loop, undriven or multiply driven net.
- `make test` runs the unit testbenches and the top-level tests under the
  C++ Verilator harness (reference model, constraint checker, OpenSSL digests,
  AXI memory models with random delays and error injection) and ends with the
  line `N passed, N failed`. Tests listed in `dv/known_failures.txt` still run
  and are reported on their own line.
- `make coverage` rebuilds the top-level harness with line, branch and cover
  point coverage and fails below 90% or on a cover point never hit.
  Exclusions and their reasons are in `dv/coverage/exclusions.txt`.
- `make mutants` applies each of the 30 deliberate faults of
  `dv/mutants/mutants.tsv` to a copy of the tree and runs the unit test named
  for it. Waived survivors and their reasons are in `dv/mutants/waivers.txt`.
- `make formal` runs the SymbiYosys proofs in `formal/`: no lost or duplicated
  lookup count in gw_mult, and in gw_wdma done never before the last B and
  exactly the announced W beats for each accepted AW. Both close by
  k-induction, not as bounded runs.
- `make test-top_long` runs the acceptance test over its full range (1 to
  200 messages of 0 to 4 KiB, ten fixed seeds across the encodings,
  layouts and fields). It takes well over an hour and stays outside CI.
- `make synth`, `make sta`, `make pnr` and `make gate` run the OpenROAD flow
  on ASAP7 and the gate-level checks. They are not part of CI (see below).

## Synthesis, layout and gate level

These targets use the stock OpenROAD flow in `$FLOW_HOME` (default
`/opt/orfs/flow`), OpenSTA and Icarus Verilog, with one configuration,
`syn/config.mk`, and one constraint file, `syn/constraint.sdc`. The SDC gives
every port except the clock a maximum delay of 30% and a minimum delay of 5%
of the 2,083 ps period, on inputs and outputs. Every run has its own work folder under
`build/flow`, and synthesis always starts from scratch because the flow does
not track changes to the configuration.

| target | what it runs | fails on |
|---|---|---|
| `make synth` | flat synthesis of gw_top, which is the netlist that layout takes and the figure that counts, and in parallel a run with every unit kept and no pass-through buffers for the per-unit breakdown | a missing report or section, an unparsed line, 50,000 standard cells or more in the flat run, over 64 KiB of SRAM macros |
| `make sta` | setup timing of the flat netlist before placement at the slow corner, data pins only because resets are not yet buffered | an unconstrained endpoint, negative slack |
| `make pnr` | floorplan, placement, clock tree, global and detailed route and the flow's final report, with the WC and BC corners | a missing report or section, an unrouted net, a router DRC violation, negative setup or hold slack at WC or BC, a port without both a minimum and a maximum delay |
| `make gate` | one top-level test of the C++ harness on the flat netlist in Verilator, then a reset from unknown state in Icarus Verilog | a failed test, a VALID, READY or `irq` output that is unknown after reset |

Make variables select a part of a run:

| variable | default | meaning |
|---|---|---|
| `SYNTH_RUNS` | `flat units` | `flat` or `units` alone for a quick look; without the flat run the limits are not judged, so the report fails |
| `PNR_TOPS` | `gw_top` | the tops to lay out: `gw_top`, `units` for every unit of gw_top as its own top, or unit names such as `gw_pad` |
| `NUM_CORES` | 2 | cores given to the flow |
| `GATE_ARGS` | a row-major BabyBear batch of two messages | harness arguments of the gate-level test |

`make pnr` on gw_top lays out the netlist of `make synth` and takes hours and
about 18 GB. The requirements allow layout unit by unit past 40,000 cells, and
`PNR_TOPS=units` synthesizes and lays out each unit on its own from the same
configuration and SDC. slang accepts a unit with interface ports as the top
(`--allow-toplevel-iface-ports`) and gives it one port per interface member,
named for example `cfg.start`. The SDC then budgets 30% of the period outside
the unit on each of those ports.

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
| latency, 55-byte message, 128-row batch, row-major BabyBear canonical | write beats + 300 = 6,677 cycles | 6,493 | `make test` (`top_latency`) |
| the same, BabyBear Montgomery | 6,677 | 6,495 | `make test` (`top_latency_mont`) |
| the same, KoalaBear Montgomery | 6,677 | 6,496 | `make test` (`top_latency_koalabear`) |
| the same, column-major BabyBear | 6,677 | 6,560 | `make test` (`top_latency_col`) |
| the same, Goldilocks | 13,052 | 12,853 | `make test` (`top_latency_goldilocks`) |
| W occupancy, 64 KiB message, row-major | at least 90% | 99.54% | `make test` (`top_occupancy_row`) |
| W occupancy, 64 KiB message, column-major BabyBear | at least 80% | 96.96% | `make test` (`top_occupancy_col`) |
| write bursts outstanding, row-major, B 100 to 120 cycles | 32 | 32, BabyBear and Goldilocks | `make test` (`top_write_outstanding`, `top_write_outstanding_goldilocks`) |
| standard cells per instance, flat synthesis | under 50,000 | 44,366 | `make synth` |
| SRAM macros | at most 64 KiB | 49,128 bytes in 54 macros | `make synth` |
| worst setup slack before placement, slow corner, 2,083 ps | at least 0, with 300 ps left for wires | +535.6 ps | `make sta` |
| RTL line and branch coverage | at least 90% | 99.7% lines, 98.8% branches, 64 of 64 cover points | `make coverage` |
| formal proofs | pass | 2 of 2, by k-induction (gw_mult all eight banks, gw_wdma) | `make formal` |
| mutants killed | every one, at most two waived | 29 of 30 killed, 1 waived as equivalent (m09) | `make mutants` |
| acceptance, 1 to 200 messages of 0 to 4 KiB | pass | 10 of 10 runs pass, 2,688 messages: seeds 1 to 4 canonical with continuations and in Montgomery form, seed 5 column-major, seed 6 Goldilocks. 6,336 s of run time in all, three runs at a time. Run on the design before the last gw_rdma timing change | `make test-top_long` |
| gate level | one batch passes, controls known after reset from X | pass: a row-major BabyBear batch of two messages on the flat netlist in Verilator (23,578 cycles), and 11 control outputs known for 200 cycles after reset from X in Icarus | `make gate` |
| layout | every net routed, no DRC, no negative slack at WC and BC | 8 of 11 units laid out each as its own top, all pass, gw_sched with the 20 ps hold repair margin that is now in the configuration; the whole instance not run | `make pnr PNR_TOPS=<unit>` |

The latency tests use the fixed-latency memory model (64 cycles from AR to R
and from AW to B, no stalls) and run the batch first after reset with the
doorbell in the first cycles.

The flat synthesis is the figure that counts. `make synth` also runs a
synthesis with every unit kept and no pass-through buffers, which gives
the breakdown below. It is a guide only, and the same RTL moves by 100 to
300 cells between runs of either kind.

| unit | cells | flops | target |
|---|---|---|---|
| gw_regs | 2,145 | 407 | 2,000 |
| gw_desc | 6,023 | 750 | 4,000 |
| gw_rdma | 3,044 | 356 | 3,000 |
| gw_pad | 852 | 159 | 1,300 |
| gw_sched | 1,294 | 199 | 1,800 |
| gw_round | 4,154 | 317 | 4,000 |
| gw_decomp | 4,642 | 563 | 4,300 |
| gw_mult | 8,305 | 887 | 8,500 |
| gw_fenc | 8,461 | 514 | 9,900 |
| gw_tile | 4,766 | 340 | 4,500 |
| gw_wdma | 3,639 | 673 | 4,000 |
| total | 47,327 | 5,165 | 47,300 |

## Known issues

- Layout: the whole instance has not been laid out. Eight units were laid
  out each as its own top from the same configuration and SDC, on the
  design before the last gw_rdma timing change (AR registered at the grant):
  every net routed, no router DRC violation and no negative setup or hold
  slack at WC and BC, except gw_sched, which missed hold at BC by 1.1 ps
  (a flop driving a register-file write address) until the hold repair
  margin of 20 ps went into the configuration. gw_tile, gw_desc and gw_wdma
  were not laid out. Setup slack at WC was thinnest in gw_rdma (74 ps) and
  gw_mult (100 ps), and hold slack under 10 ps in gw_round, gw_regs and
  gw_sched before the margin. The unit runs give each port the generic 30%
  and 5% budgets, not budgets derived from gw_top, and do not time the wires
  between units.
- Unit targets: the flat total is under the limit, but gw_desc stays at
  about 6,000 cells against its guide of 4,000, and gw_regs, gw_round,
  gw_decomp and gw_tile are a few percent over theirs (breakdown above).
- The hash core keeps its eight state words in eight 32 x 46 register-file
  macros and its H_out and result in two one-entry 64 x 256 macros. That
  takes more silicon than the flops it replaces, and how the eleven macros
  place is not known until the instance is laid out.
- gw_round now delivers the finalization record 21 cycles after round 63,
  where gw_decomp allows 28 in BabyBear. The core testbench's decomposer
  model is looser than that, so only the top-level latency and occupancy
  tests would see a regression there.
- gw_mult no longer buffers whole groups ahead of its queues, so gw_decomp
  waits while a lane finds room, and `lkp.ready` depends on the offered
  group. Row-major occupancy went from 99.99% to 99.54%.
- Since the tile skid went, the ready path from gw_wdma through gw_fenc and
  gw_tile to gw_decomp and the tile macro address pins is combinational.
  It meets timing before placement with the slack above.
- Message read bursts are at most 7 beats (descriptor bursts 8), and a
  continuation's block read starts only once its chaining state has
  arrived. No test measures that cost.
- Row-major trace commands cover one row each, so a 49-beat row mostly
  leaves as bursts of 16, 16, 16 and 1 beats, and a Goldilocks row as six
  of 16 and one of 2.
- The formal proofs name internal signals of gw_mult and gw_wdma in their
  induction invariants, so a rework of either unit needs the invariants
  updated. They do not cover a reset in mid-run, the W data values, the AW
  address values beyond page bounds, or gw_wdma's one-bit owed counts,
  which only the simulation checker watches.
- `top_dr17_desc_interleave` never issues a descriptor read while a message
  read burst is still outstanding, so that part of DR-17 is covered only by
  the unit test `rdma_stall`. No test puts an abort in the check pass, an
  abort and an error in the same cycle, or two faults in one batch.
- Lookup content that sends every lookup of many groups to one counter bank
  slows the row stream (gw_mult stalls gw_decomp), though no count is lost.
  Throughput figures assume random message bytes.
- In column-major layout, a padding-only region of eight rows or fewer per
  column gave one-beat commands at about half the W rate over that region.
  That was measured before the gw_tile rework and has not been measured
  since.
- `ERR_LOG` keeps the first error until cleared, so a completion write error
  that follows an uncleared error is visible only through `IRQ_STATUS`
  (ERROR and HALT) and `STATUS.HALTED`.
