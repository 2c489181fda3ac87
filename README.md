# Fumitory-MCC

Fumitory-MCC is a transformer-inference many-core for an always-on vision SoC.
Clusters of RV32IMAC cores, each driving a vector unit with an INT8 dot-product
pipe and a division-free non-linear unit, share a banked memory. The clusters
and a memory tile with the L2 scratchpad and a 128-bit AXI4 port sit on a small
mesh. The whole block runs on one clock, targeted at 400 MHz on ASAP7, and is
written in SystemVerilog.

```
            APB (host)                        Q-channel x C, IRQ x C
                |                                     |
        +-------+---------+                           |
        | host registers  |                           |
        | + debug module  |                           |
        +-------+---------+                           |
                |                                     |
  AXI4 <-- [memory tile: L2, AXI bridge] --W-- R(0,0) ---- R(1,0)
                                                 |  cluster 0  |  cluster 1
                                               R(0,1) ---- R(1,1)
                                                  cluster 2     cluster 3

  cluster = 4 x (core + vector unit: sequencer, 4 lanes with NLU, load-store unit)
          + shared memory (32 banks) + instruction cache with L0 per core
          + DMA + event, barrier and power unit + network interface
```

## Features

- Two builds from one RTL, chosen by the `SMALL` parameter of `fm_top`: four
  clusters of four cores with four lanes, 128 KiB of shared memory per cluster
  and 512 KiB of L2 on a 2x2 mesh; or two clusters of two cores with two lanes,
  32 KiB per cluster and 128 KiB of L2 on a 1x2 mesh.
- Scalar core: RV32IMAC, Zicsr, Zifencei, machine and user modes, four PMP
  regions, five stages, 64-entry branch history table, precise traps, WFI,
  external debug, a four-entry vector issue queue.
- Vector unit: an RVV integer subset at SEW 8, 16 and 32 with LMUL 1 to 8,
  masks and vstart, widening sum reductions, custom 4xINT8 dot products and
  requantize, chaining between pipes at element-group granularity.
- Non-linear unit: exponential (range reduction and [2,2] Pade), multi-scale
  reciprocal, inverse square root and a seven-segment GELU, with no divider.
- Shared memory with a round-robin crossbar, two-cycle latency, AMOs and LR/SC.
- DMA with 2D and 3D strides, eight queued descriptors and 16 bursts in flight.
- Hardware barriers, events, wait loads, doorbells and host interrupts.
- Mesh routers with two virtual networks of two VCs each, and an AXI4 bridge
  with 16 read and 16 write IDs, a reorder buffer and same-address ordering.

The interface specification is `doc/interface.rst`, the design is explained in
`doc/architecture.rst`, the verification in `doc/verification.rst`, and the
design review in `doc/design_review.rst`. Software uses the register header
`sw/include/fm_regs.h`.

## Building and testing

The test command is

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on both builds), `make elab`
(Yosys reads both builds and checks for latches, loops, undriven and multiply
driven nets), `make test` (every unit and top-level test, with assertions on
and random initial state) and `make mutants` (the mutant table in
`dv/mutants/`). `.ci/run` installs the packages it needs first. Other targets:
`make model` (Murphi models, needs the `rumur` package), `make formal`
(SymbiYosys), `make synth` and `make pnr` (OpenROAD flow in `$FLOW_HOME`).

Tools: Verilator 5, slang, Yosys with the slang front end, SymbiYosys,
gcc-riscv64-unknown-elf, Python 3 with NumPy and SciPy. Spike is not served by
the package registries available to this project, so single-core commit logs
are compared against QEMU (`qemu-system-riscv32` with
`-cpu rv32i,m=true,a=true,c=true,zicsr=true,zifencei=true,zve32x=true,vlen=256,elen=32,pmp=true,u=true,s=false`)
instead.

## Measured results

All figures are from the large build unless a row says otherwise, at the
clock target of 400 MHz (2500 ps) where timing is concerned. Targets come from
the customer's requirements.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Softmax, 256-element 16-bit row, first load to last store, vector unit alone | 256 cycles | 237 cycles (small build: 488) | `make test-vector` |
| Softmax, same row at the top level, including instruction fetch | 256 cycles | 309 cycles (missed) | `make test-top` (`softmax_target`) |
| Back-to-back `vdot4.vv` | 16 INT8 MAC per cycle | 16 MAC per cycle (small build: 8) | `make test-vector` |
| 64x64x64 INT8 GEMM | 75% of peak | not measured | none yet |
| Cluster flop bits gated at a barrier | 95% | not measured | none yet |
| GELU error over [-8, 8] | 0.03 absolute | 0.0240 | `make test-nlu-accuracy` |
| Softmax error per probability | 2^-7 absolute | 9.0e-4 (one dominant element) | `make test-nlu-accuracy` |
| Inverse square root error | 2^-7 relative | 6.4e-5 | `make test-nlu-accuracy` |
| DMA, DRAM to shared memory, 200-cycle network latency | 16 bytes per cycle | 16.0 (15.1 the other way) | `make test-dma` |
| `fm_core` at the slow corner before placement | no negative slack | 44,107 cells, worst +583.9 ps | `make synth SYN_TOP=fm_core` |
| `fm_router` at the slow corner before placement | no negative slack | 30,512 cells, worst +1089.9 ps, measured before its buffer gates took the test enable | `make synth SYN_TOP=fm_router` |
| `fm_vector` at the slow corner before placement | no negative slack | about 450,000 cells, worst +316.5 ps | `make synth SYN_TOP=fm_vector` |
| `fm_tcdm` at the slow corner before placement | no negative slack | 126,788 cells and 128 macros, worst +322.1 ps | `make synth SYN_TOP=fm_tcdm` |
| Mesh protocol model | no error | 1,727,776 states, no error | `make model` |
| Shared-memory bank model | no error | 157,034 states, no error | `make model` |

The synthesis rows read the RTL through the ASAP7 flow of `$FLOW_HOME` with
the macros and the clock-gate cell, and time the unplaced netlist. Layout
(`make pnr`) has been completed only for a small arbiter so far.

## Known issues

Work may land with the items below. A release has none of them.

- Clock gates are not yet applied inside the clusters. The power controller
  `fm_power` is built and passes `make test-power`, but the cluster still runs
  the event unit's own Q-channel logic, which stops and restarts clusters
  correctly with their clocks running. The gating figure and the barrier
  release time (8 cycles) are therefore not measured.
- The top-level softmax takes 309 cycles against the 256-cycle target
  (`softmax_target`, listed in `dv/tests/known_failures.txt`). Its window
  includes cold instruction-cache misses.
- The top-level test `qchannel_deny_error` fails on both builds because it
  reads the trap cause before the handler can have stored it. The deny and
  the interrupt come in time. It is listed in `dv/tests/known_failures.txt`.
- There is no GEMM program yet, so the 75% GEMM target is not measured.
- Top-level tests compare end state (DRAM contents, interrupts). Lockstep
  comparison of every commit and store (`TOP_TRACE=1`) passes on `tiles`,
  `ordering`, `random_1` and `random_2`, but the softmax tests compare
  `mcycle` reads, `traffic` polls a timing-dependent DMA status, and the
  reference model cannot yet hold back a posted-store interrupt, so it is off
  by default.
- Top-level cases not yet written: `ndmreset` in mid-burst, in a remote access
  and twice in a row, a halt of a core waiting at a barrier, a Q-channel
  request with vector work queued, and a remote gather. The design review
  table says which unit tests cover them meanwhile.
- `make formal`: the router packet-order proof does not pass. The formal
  stand-in of the clock gate ignores its enable, and the router's buffer
  entries are now written through clock gates. The other five proofs pass.
  Formal and coverage are not yet part of CI.
- The vector unit's mutants are not in CI because M30 survives: it sets the
  multiply pipe's valid bit during reset, and no test sees the stray write
  it makes into the register file after reset.
- `make synth` of the whole top and `make pnr` of the real units have not
  been run. The netlist has not yet run a top-level test.
- CI takes far longer than the ten minutes aimed at, mostly in the Yosys
  elaboration of the large build and the two top-level simulator builds.
- The vector load-store unit runs one memory instruction at a time, which is
  stricter than the ordering rule and costs throughput. Each lane's register
  file has a read or write port per pipe instead of banks, which costs area.
- The DMA's per-lane address adders sit directly in front of the shared-memory
  request and have not been timed.
- A hart halted in debug counts as asleep for the Q-channel, so a cluster can
  be stopped under a debugger.
- With `i_test_en` high, the router's buffer entries all load the link flit,
  so test mode is for scan only.
