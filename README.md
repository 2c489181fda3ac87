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
  requantize, chaining between pipes at element-group granularity, and two
  memory instructions in flight in the load-store unit.
- Non-linear unit: exponential (range reduction and [2,2] Pade), multi-scale
  reciprocal, inverse square root and a seven-segment GELU, with no divider.
- Shared memory with a round-robin crossbar, two-cycle latency, AMOs and LR/SC.
- DMA with 2D and 3D strides, eight queued descriptors and 16 bursts in flight.
- Hardware barriers, events, wait loads, doorbells and host interrupts.
- A power controller per cluster with the AMBA Q-channel, and a clock gate in
  front of every core, vector unit, the instruction cache, the DMA, the
  peripheral bus and the shared memory, whose banks are gated one by one.
  Inside each vector unit the lane pipes (ALU, multiply, NLU), the
  register-file banks, the multiply and NLU controllers and the load-store
  unit have gates of their own.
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

It runs `make elab` (Yosys reads both builds and checks every module for
latches, loops, undriven and multiply driven nets, and the small build also
flattened), `make lint` (Verilator `-Wall` and slang on both builds),
`make test` (every unit and top-level test, with assertions on and random
initial state, the top-level tests compared with the reference model commit
by commit) and `make mutants` (the mutant table in `dv/mutants/`) in one make
on `JOBS` job slots. It prints when each stage finished and ends with
`ci: N passed, M failed`. `.ci/run` installs the packages it needs first,
ccache among them. Other targets: `make model` (Murphi models, needs the
`rumur` package), `make formal` (SymbiYosys, about 5 CPU-minutes, outside
CI because of its run time), `make gating-bits` (regenerates the flop-bit
table of the clock gates after a change to cluster RTL, about 6 CPU-minutes),
`make synth` and `make pnr` (OpenROAD flow in `$FLOW_HOME`).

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
| Softmax, 256-element 16-bit row, first load to last store, vector unit alone | 256 cycles | 232 cycles (small build: 477) | `make test-vector` |
| Softmax, same row at the top level, second row of a run (code warm in the instruction cache, row already in shared memory) | 256 cycles | 253 cycles on the CI seed 1, missed on seeds 2 and 3 (322 and 387); first row of the run, cold: 296; small build: 601 | `make test-top` (`softmax_target`, `softmax_random`) |
| Back-to-back `vdot4.vv` | 16 INT8 MAC per cycle | 16 MAC per cycle (small build: 8) | `make test-vector` |
| 64 `vdot4.vv` beside LMUL 4 loads and stores | 16 INT8 MAC per cycle (128 cycles) | 128 cycles (small build: 128) | `make test-vector` |
| `vadd.vv` or a reduction beside back-to-back `vdot4.vv`, requantize chained into `vmax.vx` | at most one cycle lost (design review R-5) | at most one cycle lost, max in cycles 9 to 24 of the requantize's 0 to 15 | `make test-vector` |
| `vmslt.vv` at LMUL 8 beside back-to-back `vdot4.vv` | none | 16 groups in 16 cycles (design review R-6) | `make test-vector` |
| 16 `vadd.vv` or `vmul.vv` at LMUL 1, or two LMUL 8 `vle32.v`, beside an LMUL 8 `vexp.vx` at SEW 16 | loads lose nothing, ALU and multiply issue at least every other cycle (the register-file bank rules) | loads lose no cycle, `vadd.vv` and `vmul.vv` take 48 cycles instead of 32, the NLU stays back to back (both builds) | `make test-vector` |
| A load behind a store to a disjoint range, no bank stalls | none | LMUL 8 pair 48 cycles, four LMUL 1 pairs 56 cycles (53 and 91 one instruction at a time) | `make test-vector` |
| 64x64x64 INT8 GEMM, four cores from shared memory, compute loop | 75% of peak | 11.43 MAC per cycle per core, 71.4%, missed (whole kernel with DMA: 8.67, 54.2%; small build: 6.28 of 8, 78.5%) | `make test-top` (`gemm_target`, `gemm`) |
| Cluster flop bits gated, every core at a barrier, DMA idle | 95% | 97.0% of 208,743 flop bits (small build: 92.5% of 80,625) | `make test-top` (`gating_barrier`) |
| Last barrier arrival to first issue on every core | 8 cycles | 4 cycles (small build: 4) | `make test-top` (`barrier_release`) |
| GELU error over [-8, 8] | 0.03 absolute | 0.0240 | `make test-nlu-accuracy` |
| Softmax error per probability | 2^-7 absolute | 9.0e-4 (one dominant element) | `make test-nlu-accuracy` |
| Inverse square root error | 2^-7 relative | 6.4e-5 | `make test-nlu-accuracy` |
| DMA, DRAM to shared memory, 200-cycle network latency | 16 bytes per cycle | 16.0 (15.07 the other way) | `make test-dma` |
| `make ci` on two cores | 30 minutes | 67 min 17 s, missed (`taskset -c 0,1`, `JOBS=2`, on the commit before the last load-store fix, with one test running to its watchdog) | `make ci` |
| `fm_dma` before placement | no negative slack | 45,867 cells and 4 macros, worst +695.4 ps slow corner, +1375.0 ps fast corner | `make synth SYN_TOP=fm_dma` |
| `fm_router` before placement | no negative slack | 30,511 cells, worst +1089.9 ps slow corner, +1319.8 ps fast corner | `make synth SYN_TOP=fm_router` |
| `fm_memtile` before placement | no negative slack | 42,133 cells and 68 macros, worst +1073.6 ps slow corner, +1396.9 ps fast corner | `make synth SYN_TOP=fm_memtile` |
| `fm_core` before placement | no negative slack | 44,677 cells, worst +307.6 ps slow corner, +937.0 ps fast corner | `make synth SYN_TOP=fm_core` |
| `fm_vector` before placement, hierarchy kept | no negative slack | 391,128 cells, worst +304.9 ps slow corner, +1311.3 ps fast corner (by submodule in `doc/architecture.rst`) | `make synth SYN_TOP=fm_vector SYN_HIERARCHICAL=1` |
| `fm_tcdm` before placement | no negative slack | 126,788 cells and 128 macros, worst +322.1 ps slow corner, +950.4 ps fast corner | `make synth SYN_TOP=fm_tcdm` |
| `fm_cluster` before placement, hierarchy kept | no negative slack | 2,053,388 cells and 134 macros, worst -1771.9 ps slow corner (from the block reset; -797.6 ps with the reset paths left out), +231.9 ps fast corner, missed | `make synth SYN_TOP=fm_cluster` |
| Formal proofs: Q-channel and clock-gate rule of `fm_power`, router credits and packet order on gated four-flit buffers, shared-memory order and data, barriers, the clock-gate model | all proven | 9 passed, 0 failed | `make formal` |
| Mesh protocol model | no error | 1,727,776 states, no error | `make model` |
| Shared-memory bank model | no error | 157,034 states, no error | `make model` |

The synthesis rows read the RTL through the ASAP7 flow of `$FLOW_HOME` with
the macros and the clock-gate cell, and time the unplaced netlist. Setup at
the slow corner, clock-gate enables included, decides the verdict, and both
corners are listed. Hold is reported but not counted before clock tree
synthesis, because input hold is left to the flow's repair. The report ends
with the worst data path once the paths from the reset are set aside. A run
with the hierarchy kept (`SYN_HIERARCHICAL=1`, the default for `fm_cluster`
and `fm_top`) first merges the front end's identical per-instance modules, so
each distinct unit is synthesized once, and reports cells and worst setup
slack per submodule. Layout (`make pnr`) has been completed only for a small
arbiter so far.

## Known issues

Work may land with the items below. A release has none of them. Failing
top-level tests are listed in `dv/tests/known_failures.txt`.

- Lockstep comparison reports a store seen only in the RTL once its hart has
  committed again and 20,000 cycles have passed, because a serialized vector
  store into DRAM commits only after its last write response. A stray store
  made after a hart's last commit, or in the last 20,000 cycles of a test, is
  therefore not reported by lockstep. The end-state comparison of the result
  region still covers it.
- The top-level softmax meets the 256-cycle target on a warm row only on
  the CI seed (253 cycles at seed 1, `softmax_target`). Seeds 2 and 3 take
  322 and 387 cycles, so the target is missed after two attempts (309 and
  258 cycles before).
- The GEMM compute loop reaches 71.4% of peak against 75% (`gemm_target`),
  after two attempts. The B loads, requantize, packing and accumulator
  clearing of each block do not fully overlap its 512 cycles of dot products.
- The reference model starts shared memory at zero, while the shared-memory
  SRAMs keep their power-up contents, which the specification leaves
  undefined. A program that reads shared memory it never wrote therefore
  fails as a plain data mismatch, and the harness does not name such reads.
- Beside a 16-bit NLU stream, ALU and multiply instructions issue only every
  other cycle (16 of 32 cycles lost for sixteen LMUL 1 instructions), because
  each 16-bit NLU group writes one register-file bank in two consecutive
  cycles. The bank rules allow this, and no target depends on it.
- `debug_busy` fails on both builds. Measured at the debug module's ports,
  the core answers an abstract command 2 cycles after the command's DMI
  request, and the next DMI request arrives 3 cycles after it (a setup and
  two access cycles, the shortest APB allows), so no APB access can find a
  command busy. The debug module's own testbench checks `cmderr` 1 with a
  slow hart.
- `fm_cluster` misses 400 MHz before placement after two attempts (the
  second took the load-store unit's context from a register and the
  cluster number from a register). Its worst slow-corner slack is
  -1771.9 ps (-2297.7 ps in the first attempt), and 6,283 endpoints stay
  negative with the reset paths left out. Two kinds of path fail. The
  cluster reset is one register ANDed with the block reset, so it drives
  every unit's reset logic, and the unplaced netlist buffers that net as
  long chains. A register of its own per unit would fix it, at the cost
  of entering reset one cycle later. The worst data path (-797.6 ps) runs
  from one core's memory stage through its PMP and region check, the
  shared memory's combinational arbitration, and another core's grant into
  its stall and fetch buffer. Each unit meets its own port budget, but the
  budgets do not add up across this request-and-grant handshake. A data
  request that leaves a register after the PMP check, or a grant that does
  not reach the stall in the same cycle, would fix it.
- The whole design (`make synth SYN_TOP=fm_top`) has not been timed.
  Timing one cluster's 2.05 million cells takes about 10 GB in OpenROAD, so
  the four clusters of the large build do not fit a 24 GB machine.
  `fm_cluster`, `fm_memtile` and `fm_router` are timed separately instead.
  No synthesized netlist has run a top-level test.
- Input hold is left to the flow's repair after clock tree synthesis, which
  has not been run on the real units. Before it, `fm_memtile` shows -4.0 ps
  of hold into its reorder-buffer macro (the 46 ps minimum input delay, the
  fastest clock-to-q of the flop the flow maps to, against the macro's
  50 ps hold). After clock tree synthesis the input delays stay on the
  latency-free port edge, so input hold repair will pad about one insertion
  delay more than needed.
- Inside the vector unit the ALU controller with the mask unit and the
  reduction tree, the sequencer and the bank arbiter stay on the vector
  unit's clock, and the load-store unit is gated as a whole rather than per
  lane.
- `make formal` and coverage are not part of CI, because of their run time.
  The Q-channel proof of `fm_power` uses a drain limit of 6 cycles instead of
  4096, and the shared-memory proofs keep three ports and two banks.
- The gating table `syn/fm_gating_bits.tsv` must be regenerated with
  `make gating-bits` after any change to cluster RTL, which
  `test-gating-table` enforces.
- The epoch aliasing of design review R-3 cannot be reached from the ports,
  because a cluster is held after every `ndmreset` until every earlier
  response has returned. `reset_epoch` and `reset_epoch_load` show a stale
  response arriving after two quick resets and the cluster waiting for it.
- `make ci` takes 67 min 17 s on two cores against the 30-minute limit,
  after two attempts (the large build's elaboration went from about 24 to
  under 3 CPU-minutes, and the unit models compile at `-O1`). The time goes
  into the C++ compiles of the Verilator models, both top-level harnesses
  among them, the 135 top-level tests and the 42 mutant copies. The share of
  each was not measured in one run.
- With `i_test_en` high, the router's buffer entries all load the link flit,
  so test mode is for scan only.
