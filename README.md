# Sparwood-VPU

Sparwood-VPU is a RISC-V Vector 1.0 unit with Zvfh that sits beside one scalar
core. VLEN is 512 bits and ELEN 64, the datapath is four 64-bit lanes, and
memory traffic leaves through one 256-bit AXI4 manager port towards the
coherent L2. It is written in SystemVerilog for 400 MHz on ASAP7.

```
             issue / report / flush / CSR forwarding
  core  <------------------------------------------------>  spw_dispatch
                                                             |  (decode, legality, vsetvl,
                                                             |   CSRs, report queue, tags)
                                                             v
                 +------------------------------------ spw_sequencer ---------------------+
                 |  window of 32, six streams, per-word hazards and chaining             |
                 v            v            v               v                 v           |
           +-----------+ +-----------+ +-----------+ +-----------+    spw_permute_unit   |
           | spw_lane 0| | spw_lane 1| | spw_lane 2| | spw_lane 3|    (stripe network)   |
           | VRF 4 bank| |           | |           | |           |<------------------+   |
           | INT FP FMA| |   ...     | |   ...     | |   ...     |                   |   |
           +-----------+ +-----------+ +-----------+ +-----------+                   |   |
                 ^  LSU read / LSU write ports (one EG per cycle each)                |   |
                 +--------------------------- spw_lsu <-------------------------------+---+
                                               |   translation ----> core TLB
                                               |   AXI4 256-bit ---> L2
                                          spw_trap_ctrl (vstart record, error record,
                                                         drain, store count, err_irq)
```

## Features

The block has one configuration (``spw_pkg::SpwDefaultCfg``). What works at
the time of writing is listed here, and everything else is in the known-issues
list below.

## Build and test

The test command, which CI runs, is:

```
make lint elab test
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys `read_slang` on the whole design, checking for latches, loops, undriven and multiply driven nets |
| `make test` | Unit testbenches and the top-level tests, with the performance measurements |
| `make model` | The Murphi ordering models (outside CI) |
| `make synth` | ASAP7 synthesis and timing of the full design (outside CI) |
| `make pnr` | Place and route of the lane (outside CI) |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, Python with
`softfloatpy` (installed by `.ci/run`), rumur for `make model`, and the
OpenROAD flow scripts for `make synth` and `make pnr`.

## Measured results

## Known issues

## Documents

| Document | Content |
|---|---|
| doc/interface.rst | Ports, protocols, ordering rules and the internal boundaries |
| doc/design_review.rst | Review findings and the tests that cover them |
