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
 m_axi_ar/r ◄──────────► gw_rdma ──bytes──► gw_pad ──words──► gw_sched    │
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
| latency, 55-byte message, 128-row batch, row-major BabyBear canonical | write beats + 300 = 6,677 cycles | 6,475 | `make test` (`top_latency`) |
| the same, BabyBear Montgomery | 6,677 | 6,475 | `make test` (`top_latency_mont`) |
| the same, KoalaBear Montgomery | 6,677 | 6,475 | `make test` (`top_latency_koalabear`) |
| the same, column-major BabyBear | 6,677 | 6,551 | `make test` (`top_latency_col`) |
| the same, Goldilocks | 13,052 | 12,850 | `make test` (`top_latency_goldilocks`) |
| W occupancy, 64 KiB message, row-major | at least 90% | 99.99% | `make test` (`top_occupancy_row`) |
| W occupancy, 64 KiB message, column-major BabyBear | at least 80% | 96.96% | `make test` (`top_occupancy_col`) |
| standard cells per instance | under 50,000 | 71,812 (missed) | `make synth` |
| SRAM macros | at most 64 KiB | 44,032 bytes | `make synth` |
| worst setup slack before placement, slow corner, 2,083 ps | at least 0 | +685 ps | `make sta` |
| RTL line and branch coverage | at least 90% | 99.4% lines, 98.9% branches, 64 of 64 cover points | `make coverage` |
| formal proofs | pass | 2 of 2, by k-induction | `make formal` |
| mutants killed | every one, at most two waived | 28 of 30 killed, 2 waived as equivalent | `make mutants` |

The latency tests use the fixed-latency memory model (64 cycles from AR to R
and from AW to B, no stalls) and run the batch first after reset with the
doorbell in the first cycles. Cells per unit from `make synth`:

| unit | cells | budget |
|---|---|---|
| gw_regs | 2,172 | 2,500 |
| gw_desc | 7,207 | 3,000 |
| gw_rdma | 11,107 | 3,500 |
| gw_pad | 1,438 | 1,500 |
| gw_sched | 2,506 | 1,600 |
| gw_round | 6,780 | 3,000 |
| gw_decomp | 4,791 | 4,300 |
| gw_mult | 10,905 | 7,500 |
| gw_fenc | 10,870 | 12,000 |
| gw_tile | 8,861 | 3,000 |
| gw_wdma | 5,126 | 4,000 |

## Known issues

- Area: `make synth` gives 71,812 standard cells per instance against the
  requirement of under 50,000. One reduction pass took the design from
  87,006 cells; the remaining excess is mostly wide multiplexers and 256-bit
  registers in gw_rdma, gw_tile, gw_mult and gw_desc, and three 256-bit
  state sets in gw_round. The unit budgets of the plan assume about two cells
  per loaded flop, and an enabled flop maps to three cells here.
- The whole instance has not been laid out, so routing, hold timing and the
  fast corner of gw_top are not checked yet. `make pnr` has run end to end on
  gw_pad as its own top only.
- The formal proofs name internal signals of gw_mult and gw_wdma in their
  induction invariants, so a rework of either unit needs the invariants
  updated. They do not cover a reset in mid-run or the W data values, and
  the gw_mult proof takes about six minutes per counter bank.
- Lookup content that sends every lookup of many groups to one counter bank
  slows the row stream (gw_mult stalls gw_decomp), though no count is lost.
  Throughput figures assume random message bytes.
- In column-major layout, a padding-only region of eight rows or fewer per
  column gives one-beat commands, and gw_wdma takes a command every two
  cycles, so the W channel runs at about half rate over that region.
- `ERR_LOG` keeps the first error until cleared, so a completion write error
  that follows an uncleared error is visible only through `IRQ_STATUS`
  (ERROR and HALT) and `STATUS.HALTED`.
- The reference model does not compare the entry count of a failed batch's
  completion record, nor the offset field of a read error.
