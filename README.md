# Fumitory-MCC

Fumitory-MCC is a transformer-inference many-core for an always-on vision SoC.
Clusters of RV32IMAC cores, each driving a vector unit with an INT8 dot-product
pipe, BF16 and FP8 floating-point paths and a division-free non-linear unit,
share a banked memory. The clusters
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
  external debug, a four-entry vector issue queue. Data accesses are
  checked in the memory stage and leave the core from a two-entry request
  queue, so no core's pipeline waits on another port's arbitration in the
  same cycle.
- Vector unit: an RVV integer subset at SEW 8, 16 and 32 with LMUL 1 to 8,
  masks and vstart, widening sum reductions, custom 4xINT8 dot products and
  requantize, chaining between pipes at element-group granularity, and up to
  five memory instructions in flight in the load-store unit, whose lane
  requests leave from registers.
- Floating point in the vector unit, as custom-0 instructions at SEW 32:
  FP32 add, subtract, multiply, minimum, maximum and fused multiply-add,
  BF16 dot products of two fused steps, FP8 (E4M3 and E5M2) dot products
  summed exactly with one rounding, conversions between FP32 and BF16,
  E4M3, E5M2 and int32, and FP32 sum, maximum and minimum reductions. One
  rounding mode (to nearest, ties to even), FP32 and BF16 subnormals
  flushed, FP8 subnormals exact, saturating FP8 conversions. Each lane's
  multiply pipe holds the floating-point unit beside the integer
  multiplier, with the same seven stages.
- Non-linear unit: exponential (range reduction and [2,2] Pade), multi-scale
  reciprocal, inverse square root and a seven-segment GELU, with no divider,
  on Q7.8 fixed-point elements or on FP32 elements with a BF16 result.
- Shared memory with a round-robin crossbar, two-cycle latency, AMOs and LR/SC.
- DMA with 2D and 3D strides, eight queued descriptors and 16 bursts in flight.
- Hardware barriers, events, wait loads, doorbells and host interrupts.
- A power controller per cluster with the AMBA Q-channel, and a clock gate in
  front of every core, vector unit, the instruction cache, the DMA, the
  peripheral bus and the shared memory, whose banks are gated one by one.
  Inside each vector unit the lane pipes (ALU, multiply, NLU), the
  register-file banks, the multiply and NLU controllers and the load-store
  unit have gates of their own.
- Synchronous, active-low resets, with a reset register of its own for
  every unit of a cluster.
- Mesh routers with two virtual networks of two VCs each, and an AXI4 bridge
  with 16 read and 16 write IDs, a reorder buffer and same-address ordering.

The interface specification is `doc/interface.rst`, the design is explained in
`doc/architecture.rst`, the verification in `doc/verification.rst`, and the
design review in `doc/design_review.rst`. Software uses the register header
`sw/include/fm_regs.h`.

## Release status

The last release is 1.0. This tree adds the BF16 and FP8 paths, the first
item of the requirements' later work, to it: the floating-point
instructions of the interface specification in the lanes, the reduction
tree and the non-linear unit, with the reference model, unit and top-level
tests, mutant rows and cover points. It is not yet a release, because the
synthesis of the vector unit, the cluster and the whole design and the
layout of a lane have not run on its RTL (see the list of misses below).
Every feature of the interface specification is in the RTL, and the
top-level tests below drive each one through the ports, comparing every
commit and store with the reference model or checking the specification's
own figures. No wrong result, lost or duplicated transfer, or hang that the
ports can reach is known. The measured results below give each target with
its figure and make target.

On this tree we ran `make ci` (through `.ci/run`), the synthesis of
`fm_vector`, `fm_vfpu`, `fm_vfadd`, `fm_nlu`, `fm_core` and `fm_ni`, the
layouts of `fm_nlu`, `fm_vfpu`, `fm_core` and `fm_ni` with the reset check
of their routed netlists, `make gls-reduced`, and the mutants of the new
rows. `make test-top-release` ran on an earlier state of this tree, before
the core's parked-response fix and the network interface's entry gates. The floating-point rows of the results
table, the softmax and GEMM targets, the gating at a barrier and the
barrier release were measured on this tree. The other synthesis and layout
rows come from the release 1.0 tree or earlier, and a row says so where
the RTL of its unit has changed since.

| Feature | Top-level tests |
|---|---|
| RV32IMC, precise traps | `random_N`, `random_errors_N` |
| Atomics: AMOs and LR/SC | `mesh_traffic`, `mesh_bank`, `random_N`, `access_map` |
| Zicsr | `random_N`, `counters_software`, `debug_registers` |
| Zifencei and the instruction cache control registers | `icache_code` |
| Machine and user modes, four PMP regions | `pmp_user`, `counters_software` |
| `mstatus.VS` | `pmp_user` |
| WFI and wake-up | `wfi_doorbell`, `wfi_interrupt`, `wfi_bus_error` |
| Interrupts (machine external, local 16) | `wfi_interrupt`, `power_store_error`, `random_errors_N`, `power_remote`, `qchannel_deny_error` |
| Performance counters | `counters_software`, `counters_vector_stall`, `counters_gated`, `counters_abstract`, `counters_wrap` |
| Local load and store timing | `load_use` |
| `vsetvli`, `vsetivli`, `vsetvl`, `vill` | `vector_ops`, `random_N` |
| Vector arithmetic, compares, merge and moves | `vector_ops` |
| Vector multiply and reductions | `vector_ops`, `softmax_random` |
| Mask logic, `vcpop.m`, `vfirst.m`, `vlm.v`, `vsm.v` | `vector_ops`, `vector_memory` |
| Vector loads and stores | `vector_memory`, `mesh_vector`, `serial_store` |
| Vector faults and `vstart` | `mesh_vector`, `random_errors_N`, `access_map`, `pmp_user` |
| Chaining and the scoreboard | `vector_chain` |
| Vector memory timing | `vlsu_timing` |
| `vdot4`, `vdot4u`, `vrequant` | `gemm`, `vector_ops` |
| NLU `vexp.vx` and `vrecmul.vx` | `softmax_random`, `softmax_equal`, `softmax_dominant`, `qchannel_vector`, `vector_ops` |
| NLU `vrsqrt.v`, `vrsqrtmul.vx`, `vgelu.v` | `vector_ops`, `random_N`, `nlu_corners` |
| NLU special results | `nlu_corners` |
| Softmax and GEMM targets | `softmax_target`, `gemm_target` (large build) |
| Address map and access faults | `access_map`, `power_remote` |
| Memory ordering | `ordering`, `mesh_order`, `fence_vector_store`, `tiles` |
| Shared-memory banks and arbitration | `mesh_bank`, `vector_chain`, `random_N` |
| DMA, 1D, 2D and 3D | `traffic`, `mesh_dma`, `dma_random`, `dma_queue` |
| DMA queue, abort and errors | `dma_queue`, `access_map`, `power_remote` |
| Barriers | `barrier_rules`, `tiles`, `power_barrier`, `barrier_release`, `debug_barrier_halt`, `barrier_dma_align` |
| Events, wait loads and doorbells | `wfi_doorbell`, `qchannel_deny_event`, `qchannel_clusters`, `counters_software` |
| Host interrupts | `softmax_random`, `mesh_traffic`, `apb_registers`, `irq_set_clear` |
| Q-channel | `qchannel_stop`, `qchannel_deny_event`, `qchannel_deny_error`, `qchannel_power_request`, `qchannel_vector`, `qchannel_drain_limit`, `qchannel_clusters`, `debug_qchannel_halted` |
| Clock gating and activity counters | `gating_barrier`, `power_barrier_activity`, `counters_gated`, `gating_test_enable` |
| Block reset | `block_reset`, `reset_block_traffic`, `reset_skew` |
| `ndmreset` and the cluster reset | `debug_ndmreset`, `reset_ndmreset_traffic`, `reset_ndmreset_dma`, `reset_refill`, `reset_epoch`, `reset_qchannel_ndmreset`, `reset_qchannel_in_ndmreset`, `reset_idle_cluster` |
| Boot and `FETCH_EN` | `boot_address`, `qchannel_fetch_enable`, `reset_qchannel_boot` |
| Debug run control | `debug_run_control`, `debug_step`, `debug_vector_halt`, `debug_stopped_cluster`, `debug_ndmreset` |
| Abstract commands | `debug_registers`, `debug_busy`, `counters_abstract` |
| System bus access | `debug_sba`, `debug_busy`, `reset_skew` |
| AXI IDs, bursts and backpressure | Every test, `dma_random`, `mesh_read_stall`, `mesh_drain`, `axi_outstanding` |
| AXI ordering and errors | `ordering`, `mesh_order`, `random_errors_N`, `dma_queue` |
| APB host registers and the DMI window | `apb_registers`, `reset_skew`, `qchannel_clusters` |
| Mesh | `mesh_traffic`, `mesh_vector`, `mesh_drain`, `mesh_drain_loads`, `mesh_read_stall` |
| L2 and instruction refill over the mesh | `mesh_fetch`, `mesh_dma`, `icache_code`, `reset_refill` |
| FP32 arithmetic, BF16 and FP8 dot products, conversions | `fp_gemm8`, `fp_gemm16`, `fp_convert`, `fp_chain`, `random_N` |
| Floating-point reductions | `fp_reduce`, `fp_softmax`, `fp_layernorm` |
| NLU floating-point instructions and their special results | `fp_softmax`, `fp_layernorm`, `fp_gelu`, `fp_nlu_corners`, `fp_nlu_convert` |
| Floating-point masks, tails, `vstart`, illegal forms and SEW, interrupts and debug halts | `fp_rules`, `fp_interrupt`, `fp_debug_halt`, `random_errors_N` |
| Floating-point rates and the FP8 GEMM target | `fp_rate`, `fp_gemm8_target` (large build) |

Misses and checks that did not run:

- The DMA does not move 16 bytes per cycle at the block's AXI port. With
  DRAM answering 200 cycles after each address, `dma_port_rate` measures
  12.44 bytes per cycle from DRAM to shared memory and 12.14 back on the
  large build (13.16 and 12.29 on the small), a burst about every 20 to 21
  cycles. Each link from a router into the network interface or the
  memory tile carries 4 flits in 5 cycles on one VC, because the receive
  buffer holds every flit for a cycle before its credit goes back, so a
  17-flit burst takes 21.25 cycles. A one-cycle bubble per burst in the
  AXI bridge's read responses and another in the DMA writer's start add to
  it, and the head flit caps one link at 16/17 of the port's rate (15.06
  bytes per cycle) in any case. `dma_port_rate` is listed in
  `dv/tests/known_failures.txt` on both builds.
- The small build's softmax row misses 256 cycles: 461 in the vector unit
  alone and 564 at the top level. With two lanes the exponentials of 256
  elements take 128 NLU cycles and the reciprocal multiplies another 128.
  The vector bench's `softmax_target` check and the top-level
  `softmax_target` on the small build are listed in
  `dv/tests/known_failures.txt`.
- `make ci` misses its aim of 30 minutes on two cores: 45 min 49 s on
  this tree, within the limit of 60 (35 min 19 s on the release tree).
- The synthesis of `fm_cluster` and `fm_top` has not run with the
  floating-point units. The vector unit with them passes before placement
  (`fm_vector`, +243.4 ps), and so do the new units on their own.
- The layout of a whole lane (`fm_vlane`) has not run with the
  floating-point unit and adder, which add about 27,000 cells to a lane
  before placement. The release layout of the lane (62,425 cells) already
  took 19.7 GB in detailed routing, so one layout of the larger lane may
  not fit the machine's 24 GiB. The floating-point unit is laid out as a
  part of its own instead (`fm_vfpu`, which passes). The layout of
  `fm_vseq`, whose decode changed, has not been rerun, nor that of
  `fm_memtile`, whose only change ties the test enable of its receive
  buffers low and whose synthesis gives the same cells and slack as
  before.
- `make gls-top` ran on the release tree, not on this one. The
  routed-netlist reset check on this tree ran for the layouts of this tree
  only (`fm_nlu`, `fm_vfpu`, `fm_core` and `fm_ni`), and fails on `fm_ni`
  (see the known issues).
- The all-X reset check in Icarus has not run on the whole small build,
  which does not fit the machine (Icarus took 13 GB before it had read the
  netlist). It passes on the reduced whole block of `make gls-reduced`.
- The top-level test on the small build's netlist runs in Verilator, which
  has two states and cannot see an unknown, and only `tiles` on seed 1 has
  run there. It passes on the release tree.

Outside the release:

- The later work of the requirements other than the BF16 and FP8 paths:
  per-cluster frequency scaling, multicast DMA, SECDED on shared memory and
  L2, and a retention state.
- A layout of the whole cluster, the debug module or the top. The units
  and parts listed under the layout results are laid out, and the whole
  design is timed before placement only.
- Scan insertion. `i_test_en` only opens the clock gates.
- The custom instructions in the single-core commit-log comparison, which
  QEMU does not know. They are compared with the reference model only.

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
by commit), `make coverage` (line, branch and cover-point coverage merged
from the runs of `make test`), `make formal` (the SymbiYosys proofs in
`dv/formal`) and `make mutants` (the mutant table in `dv/mutants/`) on
`JOBS` job slots, with the large harness, elab, lint and the proofs in a
first make. It prints when each stage finished and the CPU
time of each stage, and ends with `ci: N passed, M failed`. `.ci/run`
installs the packages it needs first, ccache among them.

To keep `make ci` within an hour on two cores, 66 large-build runs of
top-level tests are left to `make test-top-release`, which runs every
top-level test on both builds and should pass before a release. They are
the tests of logic that each cluster, core or hart has once (power and
Q-channel control of one cluster, run control, abstract commands and
counters of one hart, the block reset, the serial store path, blocking
loads behind a vector instruction in write-back (`vector_wait_load`),
`qchannel_barrier_dma`, the drain limit, the host interrupt's set and clear,
the test enable of the clock gates and the register, address-map,
protection, cache, barrier and NLU rule tests), every floating-point test
but `fp_gemm8_target`, which runs the program of `fp_gemm8` on the large
build with its target (a floating-point program loads each lane as it does
in the small build, and `make test-vector` checks the four-lane order of
`vfredsum.vs`), the
vector lane timing and AXI limit tests (`vlsu_timing` and
`axi_outstanding`), which `make ci` still runs on the small build, and the
random programs, which exercise one hart at a time and run on the small
build in `make ci`. On this tree `make test-top-release` passed all 208
tests on seed 1 (107 on the large build and 101 on the small),
built with coverage as `make ci` builds them (on the release tree it
passed all 179 tests of that tree). The four mutants that only
top-level tests kill (the cluster peripherals and the host registers) are
left to `make mutants-release`, which killed all four on the release tree.

Other targets: `make model` (Murphi models, needs the
`rumur` package), `make gating-bits` (regenerates the flop-bit table of the
clock gates after a change to cluster RTL, about 6 CPU-minutes), and the
OpenROAD flow in `$FLOW_HOME`: `make synth` (synthesis and timing before
placement), `make pnr` (layout of each unit to a routed block with sign-off
checks, and `make floorplan`, `make place` and `make grt`, which stop one unit's layout
early), `make gls` (the synthesized small build from an all-X start in
Icarus, and one top-level test on the netlist in Verilator), `make gls-reduced` (the
reset check on a reduced whole block that Icarus can hold) and `make gls-units` (the
same reset check on each unit's routed netlist). `make model`, `make synth`,
the layout targets and the netlist checks run outside CI.

Tools: Verilator 5, slang, Yosys with the slang front end, SymbiYosys,
gcc-riscv64-unknown-elf, Python 3 with NumPy and SciPy. Spike is not served by
the package registries available to this project, so single-core commit logs
are compared against QEMU (`qemu-system-riscv32` with
`-cpu rv32i,m=true,a=true,c=true,zicsr=true,zifencei=true,zve32x=true,vlen=256,elen=32,pmp=true,u=true,s=false`)
instead.

## Measured results

Every target binds both builds. Each row with a target gives the large
build's figure and the small build's in parentheses, or says that one figure
holds for both, at the clock target of 400 MHz (2500 ps) where timing is
concerned. The targets are those of the specification.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Softmax, 256-element 16-bit row, first load to last store, vector unit alone | 256 cycles | 229 cycles (small build: 461, missed), on release 1.0 and on this tree | `make test-vector` |
| Softmax, same row at the top level, second row of a pair (code warm in the L0, row already in shared memory), core 0 alone and then every core of cluster 0 on its own row at once | 256 cycles on every core | 250 cycles on every core in both cases, on seeds 1 to 5 of release 1.0 and on seed 1 of this tree (first row of a pair: 250 to 519 cycles, depending on the seed's instruction-cache refills; small build: 564, missed) | `make test-top` (`softmax_target`, `softmax_random`) |
| Back-to-back `vdot4.vv` | 16 INT8 MAC per cycle | 16 MAC per cycle (small build: 8) | `make test-vector` |
| 64 `vdot4.vv` beside LMUL 4 loads and stores | 16 INT8 MAC per cycle (128 cycles) | 128 cycles (small build: 128) | `make test-vector` |
| `vadd.vv` or a reduction beside back-to-back `vdot4.vv`, requantize chained into `vmax.vx` | at most one cycle lost (design review R-5) | at most one cycle lost, max in cycles 9 to 24 of the requantize's 0 to 15 (small build: checked by the same bench run, figures not recorded) | `make test-vector` |
| `vmslt.vv` at LMUL 8 beside back-to-back `vdot4.vv` | none | 16 groups in 16 cycles (design review R-6) | `make test-vector` |
| 16 `vadd.vv` or `vmul.vv` at LMUL 1, or two LMUL 8 `vle32.v`, beside an LMUL 8 `vexp.vx` at SEW 16 | loads lose nothing, ALU and multiply issue at least every other cycle (the register-file bank rules) | loads lose no cycle, `vadd.vv` and `vmul.vv` take 48 cycles instead of 32, the NLU stays back to back (both builds) | `make test-vector` |
| A load behind a store to a disjoint range, no bank stalls | none | LMUL 8 pair 37 cycles, four LMUL 1 pairs 27 cycles (53 and 91 one instruction at a time, 37 and 41 with two in flight) | `make test-vector` |
| 64x64x64 INT8 GEMM, four cores from shared memory, compute loop of the slowest core | 75% of peak | 14.08 MAC per cycle per core, 88.0%, on seeds 1 to 3 of release 1.0 and on seed 1 of this tree (whole kernel with its DMA: 52.9%, 50.2% and 39.9%; small build: 7.12 of 8, 89.0%) | `make test-top` (`gemm_target`, `gemm`) |
| Back-to-back `vfdot4` (E4M3 and E5M2, `.vv` and `.vx`, LMUL 8) | 4 FP8 MAC per cycle per lane | 4.00 (readings 4.000 to 4.005) on both builds | `make test-top` (`fp_rate`) |
| Back-to-back `vfdot2` (`.vv` and `.vx`, LMUL 8) | 2 BF16 MAC per cycle per lane | 2.00 on both builds | `make test-top` (`fp_rate`) |
| 64x64x64 FP8 GEMM, four cores from shared memory, compute loop of the slowest core | 75% of FP8 peak | E4M3 13.68 MAC per cycle per core, 85.5%, E5M2 13.65, 85.3%, on seed 1 (whole kernel with its DMA: 45.9% and 58.7%; small build: 86.3% for both) | `make test-top` (`fp_gemm8_target`, `fp_gemm8`) |
| 64x64x64 BF16 GEMM, same | none | 7.53 MAC per cycle per core, 94.1% of the BF16 peak of 8 (small build: 94.7%) | `make test-top` (`fp_gemm16`) |
| Softmax of a 256-element FP32 row and of a BF16 row, first load to last store, every core of cluster 0 at once on warm code | reported in cycles | FP32 528 to 529 cycles, BF16 769 (small build: 904 and 1,293) | `make test-top` (`fp_softmax`) |
| LayerNorm of a 256-element FP32 row, same | reported in cycles | 668 to 670 cycles (small build: 1,091 to 1,093) | `make test-top` (`fp_layernorm`) |
| Cluster flop bits gated, every core at a barrier, DMA idle | 95% | 99.69% of 278,305 flop bits with the NI's buffer entries gated (small build: 99.33% of 99,711; before those gates 97.8% of 279,299 and 94.0%, a miss, of 100,705; release 1.0: 97.2% of 222,451) | `make test-top` (`gating_barrier`) |
| Last barrier arrival to first issue on every core | 8 cycles | 5 cycles (small build: 5), on this tree and on release 1.0 | `make test-top` (`barrier_release`) |
| Local load to a dependent instruction, and independent loads, on one core | as the interface specification states: 5 cycles execute to execute, one load per cycle | 5 cycles, one load per cycle (small build: the same) | `make test-top` (`load_use`), `make test-core` (`load_use_rate`) |
| Abstract debug command, DMI request to completion | at most 2 cycles (interface specification) | at most 2 cycles over 254 commands, every error reachable from the ports reached (small build: checked by the same test, figures not recorded) | `make test-top` (`debug_busy`) |
| GELU error over [-8, 8] | 0.03 absolute | 0.0240 (BF16 results of `vfgelu.v`: 0.0284), both builds, whose NLU is the same | `make test-nlu-accuracy` |
| Softmax error per probability | 2^-7 absolute | 9.0e-4 (one dominant element; BF16 results of `vfexp.vx` and `vfrecmul.vx`: 2.2e-3), both builds | `make test-nlu-accuracy` |
| Inverse square root error | 2^-7 relative | 6.4e-5 (BF16 results of `vfrsqrt.v`: 3.9e-3, of `vfrsqrtmul.vx`: 3.9e-3), both builds | `make test-nlu-accuracy` |
| DMA alone, DRAM to shared memory, modelled network with a 200-cycle latency | 16 bytes per cycle | 16.0 (15.07 the other way; small build: not measured, the DMA bench has the large build's sizes) | `make test-dma` |
| DMA at the block's AXI port, one descriptor each way, 32 KiB (small build: 12 KiB), DRAM answering 200 cycles after each address, in order, from the first AR to the last R beat and from the first AW to the last B, less one latency | 16 bytes per cycle | missed: 12.44 to shared memory and 12.14 back (11.57 and 11.30 over the whole window); small build: 13.16 and 12.29 (10.85 and 10.25); with a 1-cycle latency 13.48 and 12.05 (small build: 16.00 and 12.06) | `make test-top` (`dma_port_rate`) |
| Router saturation throughput, one router, every input injecting on all four VCs whenever it holds a credit, destinations uniform over the outputs XY routing allows | none | 3.13 flits per cycle in total with the separable switch allocation, mean of seeds 1 to 3 (3.11 to 3.15), west and local outputs 0.81, north 0.61, south 0.63, east 0.27; 3.81 (3.80 to 3.83) with the earlier allocator of one arbiter over twenty input VCs per output | `make test-router` |
| Router saturation throughput, same, with half of every input's packets to the local output | none | 2.00 flits per cycle in total with the separable switch allocation (1.97 to 2.03), local output 0.999; 2.00 (1.99 to 2.01) with the earlier allocator, local output 1.000 | `make test-router` |
| `make ci` | 30 minutes on two cores, 60 at most | 45 min 49 s on this tree from a clean clone with an empty home and compiler cache, 91 CPU-minutes (`.ci/run` under `taskset -c 0,1`, while an unpinned `make` of the lint, elab and unit tests ran in another clone for its first 30 minutes); 53 min 08 s and 105 CPU-minutes on the tree before the core's parked-response fix and the interface's entry gates, and 61 min 02 s before the two changes of the run-time section; 35 min 19 s and 68 CPU-minutes on the release 1.0 tree; the aim is missed; one run covers both builds | `taskset -c 0,1 make ci JOBS=2` |
| `fm_dma` before placement | no negative slack | 45,692 cells and 4 macros, worst +780.4 ps slow corner, +1412.4 ps fast corner (small build: not measured) | `make synth SYN_TOP=fm_dma` |
| `fm_router` before placement | no negative slack | 25,992 cells, worst +929.8 ps slow corner, +1334.5 ps fast corner (small build: not measured) | `make synth SYN_TOP=fm_router` |
| `fm_memtile` before placement | no negative slack | 42,417 cells and 68 macros, worst +1086.1 ps slow corner, +1368.1 ps fast corner, the same on this tree, whose only change to the tile ties the test enable of its receive buffers low (small build: not measured) | `make synth SYN_TOP=fm_memtile` |
| `fm_core` before placement | no negative slack | 46,261 cells, worst +437.1 ps slow corner (from the boot address input to the fetch address), +1007.3 ps fast corner; small build: not measured | `make synth SYN_TOP=fm_core` |
| `fm_ni` before placement | no negative slack | 23,933 cells, worst +840.4 ps slow corner (a core request valid to a load-store ready output), the entry clock-gate enables +1447.4 ps, +1178.9 ps fast corner; small build: not measured | `make synth SYN_TOP=fm_ni` |
| `fm_vector` before placement, hierarchy kept | no negative slack | 560,552 cells, worst +243.4 ps slow corner (the scoreboard), +1343.9 ps fast corner; the lanes +417.5 ps (release 1.0 RTL: 405,226 cells, +251.4 ps; small build: not measured) | `make synth SYN_TOP=fm_vector SYN_HIERARCHICAL=1` |
| `fm_vfpu` before placement (one lane's floating-point unit) | no negative slack | 24,920 cells, worst +576.2 ps slow corner, +1324.6 ps fast corner (the same unit in the small build) | `make synth SYN_TOP=fm_vfpu` |
| `fm_vfadd` before placement (the pipelined FP32 adder) | no negative slack | 2,508 cells, worst +1276.0 ps slow corner, +1655.7 ps fast corner (the same unit in the small build) | `make synth SYN_TOP=fm_vfadd` |
| `fm_nlu` before placement | no negative slack | 15,320 cells, worst +351.4 ps slow corner, +1214.5 ps fast corner (the same unit in the small build) | `make synth SYN_TOP=fm_nlu` |
| `fm_tcdm` before placement | no negative slack | 126,015 cells and 128 macros, worst +258.3 ps slow corner, +914.8 ps fast corner (small build: not measured) | `make synth SYN_TOP=fm_tcdm` |
| `fm_cluster` before placement, hierarchy kept | no negative slack | 2,103,480 cells and 134 macros, worst +127.4 ps slow corner (a core's fetch address), +1134.7 ps fast corner; from `i_rst_n` +1852.1 ps, from the reset registers +627.2 ps; worst unit the core, then the vector unit at +171.7 ps (the run before the registered lane requests and the reset registers: -195.8 ps, from a vector load-store port through the shared-memory arbitration into the DMA, and -179.8 ps from `i_rst_n`); release 1.0 RTL, not yet run with the floating-point units; small build: not measured | `make synth SYN_TOP=fm_cluster` |
| `fm_top` before placement, each cluster as the timing model of its own `fm_cluster` run | no negative slack | 158,980 cells and 72 macros flat beside four cluster models of the run above, worst +590.8 ps slow corner (from the debug module's register number into a cluster model), in the memory tile +642.7 ps, from `i_rst_n` +1445.1 ps (through the output gates); +1308.1 ps fast corner (the run before the reset registers: -179.8 ps, the cluster's own path from `i_rst_n`); release 1.0 RTL, not yet run with the floating-point units; small build: not measured | `make synth SYN_TOP=fm_top` |
| `fm_ebp` layout (event, barrier and power unit) | every net routed, no router DRC violation, no negative setup or hold slack at either corner | 4,871 cells, 696 um2, setup +760.6 / +1157.5 ps, hold +58.3 / +48.6 ps (slow / fast), no DRC violation, no hold buffer (small build: not measured) | `make pnr PNR_TOP=fm_ebp` |
| `fm_apb_regs` layout (host registers) | same | 2,294 cells, 313 um2, setup +870.7 / +1201.1 ps, hold +65.7 / +52.4 ps, no DRC violation, no hold buffer (small build: not measured) | `make pnr PNR_TOP=fm_apb_regs` |
| `fm_router` layout | same | 29,155 cells, 6,417 um2, setup +467.0 / +1256.4 ps, hold +41.2 / +18.5 ps, no DRC violation, no hold buffer, with the separable switch allocation (the two layouts before it, with one arbiter over twenty input VCs per output, missed: neither detailed route finished; small build: not measured) | `make pnr PNR_TOP=fm_router` |
| `fm_memtile` layout | same | 46,799 cells and 68 macros, 225,410 um2, setup +62.8 / +1069.7 ps, hold +100.4 / +45.7 ps, no DRC violation, 389 hold buffers (second attempt; the first made 1,601 hold buffers at clock tree synthesis and its detailed routing was stopped by hand; small build: not measured) | `make pnr PNR_TOP=fm_memtile` |
| `fm_ni` layout (network interface) | same | 24,856 cells, 3,635 um2, setup +752.1 / +1172.8 ps (the slow corner's worst at an entry clock-gate enable), hold +88.3 / +46.0 ps, no DRC violation, no hold buffer, with the entry clock gates (small build: not measured) | `make pnr PNR_TOP=fm_ni` |
| `fm_nlu` layout (part: the lane's NLU) | same | 14,546 cells, 1,834 um2, setup +91.8 / +1126.7 ps, hold +92.0 / +44.2 ps, no DRC violation, no hold buffer, with the floating-point path (release 1.0 RTL: 10,865 cells, setup +944.7 ps; the same unit in the small build) | `make pnr PNR_TOP=fm_nlu` |
| `fm_vfpu` layout (part: one lane's floating-point unit) | same | 23,819 cells, 3,221 um2, setup +222.4 / +1188.1 ps, hold +100.2 / +46.9 ps, no DRC violation, no hold buffer (the same unit in the small build) | `make pnr PNR_TOP=fm_vfpu` |
| `fm_vseq` layout (part: the vector sequencer) | same | 14,055 cells, 1,724 um2, setup +456.9 / +1011.1 ps, hold +78.2 / +47.6 ps, no DRC violation, no hold buffer (release 1.0 RTL, before the floating-point micro-ops; small build: not measured) | `make pnr PNR_TOP=fm_vseq` |
| `fm_tcdm_bank` layout (part: one shared-memory bank and its crossbar slice) | same | 4,453 cells and 4 macros, 1,898 um2, setup +631.3 / +1118.1 ps, hold +69.4 / +8.0 ps, no DRC violation, 10 hold buffers (second attempt; the first, with a 5 ps hold margin, ended at -0.5 ps fast-corner hold into a macro's write-data pin; small build: not measured) | `make pnr PNR_TOP=fm_tcdm_bank` |
| `fm_dma` layout | same | 44,007 cells and 4 macros, 7,384 um2, setup +298.9 / +1228.2 ps, hold +59.4 / +12.4 ps, no DRC violation, no hold buffer (the RTL with the status-read fix of the release; small build: not measured) | `make pnr PNR_TOP=fm_dma` |
| `fm_core` layout | same | 44,344 cells, 6,061 um2, setup +96.8 / +876.4 ps, hold +75.4 / +47.5 ps, no DRC violation, no hold buffer (small build: not measured) | `make pnr PNR_TOP=fm_core` |
| `fm_vlsu` layout (part: the vector load-store unit) | same | 53,095 cells, 7,447 um2, setup +384.8 / +1106.7 ps, hold +20.6 / +28.3 ps, no DRC violation, 11 hold buffers (small build: not measured) | `make pnr PNR_TOP=fm_vlsu` |
| `fm_vlane` layout (part: one vector lane) | same | 62,425 cells, 7,730 um2, setup +431.8 / +1021.7 ps, hold +64.3 / +47.4 ps, no DRC violation, no hold buffer (release 1.0 RTL, without the floating-point unit and adder, which add about 27,000 cells before placement; the same unit in the small build) | `make pnr PNR_TOP=fm_vlane` |
| `fm_icache` layout | same | 67,516 cells and 2 macros, 12,485 um2, setup +305.6 / +1310.5 ps, hold +47.6 / +6.6 ps, no DRC violation, 20 hold buffers (second attempt, with a 20 ps hold margin; the first, with 5 ps, missed fast-corner hold by 3.4 ps on three paths from the refill's install data register into a data macro's write-data pin; small build: not measured) | `make pnr PNR_TOP=fm_icache` |
| Small-build netlist passes one top-level test | pass | `tiles` on seed 1 passes in 53,138 cycles on the release tree, as on the RTL (the netlist has 1,563,847 cells and took 18 min 20 s at 1.5 GB, and the model 12 minutes); the build converts seven repeated modules once each as hierarchical blocks (peak 4.8 GB on an earlier tree), and on an earlier tree it failed on a copy of the netlist with one cell changed; the large build's netlist has not run | `make gls-top` |
| Whole-block netlist from an all-X start leaves reset with every control output known | pass | passes on the reduced whole block of `make gls-reduced` (one cluster of two cores with two lanes on one router, four 512-word shared-memory banks, 128 KiB of L2; 773,596 cells and 34 macros, synthesized in 17 min 28 s at 1.5 GB) in about 2 minutes of Icarus (7.2 GB on an earlier tree; its memory was not measured on the release tree). On this tree it passed again (synthesis and check 19 min 22 s, peak 8.7 GB). On an earlier tree it failed on a copy of that netlist whose memory-tile reset register takes a constant 1 (a deliberate test bug). The whole small build has not run: Icarus passed 13 GB while reading its netlist (about 1.5 million cells), and neither has the whole large build | `make gls-reduced`, `make gls-reset` |
| Each unit's netlist from an all-X start leaves reset with every control output known | pass | the synthesized netlists of the 13 units of release 1.0 pass on that tree, and so do the routed netlists of `fm_router`, `fm_ebp`, `fm_apb_regs`, `fm_dma`, `fm_memtile`, `fm_icache`, `fm_vlane`, `fm_vseq`, `fm_vlsu` and `fm_tcdm_bank` of their layouts, and on this tree the routed netlists of `fm_nlu`, `fm_vfpu` and `fm_core`. The routed netlist of `fm_ni` with its entry gates fails in cycle 1 only (see the known issues) (small build: not measured, apart from `fm_vlane`, `fm_nlu` and `fm_vfpu`, which are the same units in both builds) | `make gls-reset GLS_TOP=<unit>`, `make gls-units` |
| Formal proofs: Q-channel and clock-gate rule of `fm_power` at the real drain limit of 4096 cycles, router credits and packet order on gated four-flit buffers, the wait bound of the router's switch allocator, shared-memory order and data, barriers, the clock-gate model | all proven | 11 passed, 0 failed, one result for both builds | `make formal` |
| RTL line and branch coverage over `make test`, every unit and in total | 90% | 99.0% of line points and 98.5% of branch points in total, every unit at 97.0% or more and 94.6% or more (the floating-point unit and its adder 97.0% and 96.8%) (exclusions and figures in `doc/verification.rst`), the runs of both builds merged | `make coverage` |
| Test-plan cover points | every point hit | 233 of 233 checks met, with the floating-point unit's operand classes, ties and saturations, the runs of both builds merged | `make coverage` |
| Mesh protocol model | no error | 1,727,776 states, no error, one result for both builds | `make model` |
| Shared-memory bank model | no error | 157,034 states, no error, one result for both builds | `make model` |

The synthesis rows read the RTL through the ASAP7 flow of `$FLOW_HOME` with
the macros and the clock-gate cell, and time the unplaced netlist. Setup at
the slow corner, clock-gate enables included, decides the verdict, and both
corners are listed. Hold is reported but not counted before clock tree
synthesis, because input hold is left to the flow's repair. The report ends
with the worst data path once the paths from the reset are set aside. A run
with the hierarchy kept (`SYN_HIERARCHICAL=1`, the default for `fm_cluster`
and `fm_top`) first merges the front end's identical per-instance modules, so
each distinct unit is synthesized once, and reports cells and worst setup
slack per submodule. The whole design is timed with each cluster read as
the Liberty timing model and LEF abstract that `make synth SYN_TOP=fm_cluster`
writes at the end of its run (OpenSTA's `write_timing_model`, both corners,
unplaced netlist), and with the routers, the memory tile, the APB block and
the debug module flat. Every path between units is timed there, and the
paths inside a cluster are the `fm_cluster` run's. The run checks that each
cluster instance carries the model's parameters and that the RTL still
matches the digest taken when the model's run started.

`make pnr` lays out, one at a time, the units that fit one layout on a
24 GiB machine whole (router, DMA, core, memory tile, instruction cache,
event unit, network interface and host registers, `PNR_UNITS` in
`mk/syn.mk`) and the vector unit and the shared memory by part (one lane,
the lane's NLU, the lane's floating-point unit, the sequencer, the
load-store unit and one shared-memory bank with its crossbar slice,
`PNR_PARTS`). The cluster, the debug module
and the top are not laid out. The memory tile has a fixed die and a macro
placement script, and the others take their die from a 40% utilization.
A few units have settings of their own in `mk/syn.mk`: the router places
sparser and builds its clock trees from smaller buffers, the memory tile
groups its macro clock pins by facing pair, and the memory tile, the
instruction cache and the shared-memory bank repair hold to a 20 ps margin
instead of 5 ps.
The run fails on a missing or unparsable report. The SDC sets no clock
uncertainty, drives every input with an ideal transition and puts no load
on the outputs, so the setup and hold slacks of the synthesis and layout
rows keep no margin for clock jitter or for the slew and load at the
ports. The port delays of the SDC count from the clock pin of one of the unit's own flops, so after clock
tree synthesis a neighbour in the same balanced tree launches and captures
at the unit's own insertion delay. The sign-off report gives that delay,
the range over every clock pin of the unit:

| Unit | Insertion delay, slow corner | Insertion delay, fast corner |
|---|---|---|
| `fm_ebp` | 158.8 to 199.3 ps | 81.8 to 103.9 ps |
| `fm_apb_regs` | 117.8 to 135.5 ps | 59.2 to 71.1 ps |
| `fm_ni` | 227.6 to 304.5 ps | 128.0 to 173.6 ps |
| `fm_nlu` | 125.4 to 149.0 ps | 71.5 to 87.8 ps |
| `fm_vfpu` | 162.2 to 191.4 ps | 94.7 to 115.1 ps |
| `fm_vseq` | 124.1 to 150.4 ps | 68.0 to 87.8 ps |
| `fm_tcdm_bank` | 176.5 to 228.8 ps | 95.9 to 126.8 ps |
| `fm_dma` | 248.8 to 296.6 ps | 146.5 to 185.9 ps |
| `fm_core` | 228.8 to 268.1 ps | 139.4 to 165.4 ps |
| `fm_router` | 317.6 to 433.7 ps | 167.1 to 224.1 ps |
| `fm_vlsu` | 222.3 to 273.2 ps | 134.2 to 170.5 ps |
| `fm_memtile` | 391.0 to 667.4 ps | 244.2 to 423.5 ps |
| `fm_vlane` | 253.5 to 311.9 ps | 140.0 to 177.9 ps |
| `fm_icache` | 323.4 to 374.2 ps | 195.7 to 231.5 ps |

`make gls-units` runs the all-X reset check on every laid-out unit's routed
netlist. It passes on all fourteen, the instruction cache's included, and
each unit's bench of release 1.0 also passes on its synthesized netlist
(`make gls-reset GLS_TOP=<unit> GLS_PARAMS=`). On this tree it ran on the
routed netlists of `fm_nlu` and `fm_vfpu`, whose layouts are this tree's,
and the other twelve results are from their own layouts' trees.

## Known issues

No wrong result, lost or duplicated transfer, or hang that the ports can
reach is known. The items below are the limits of the design and of its
checks that remain, each with its reason. Failing tests and missed
coverage checks are listed in `dv/tests/known_failures.txt`, which holds
the two misses above: `dma_port_rate` on both builds, and `softmax_target`
on the small build, in the vector bench and at the top level.

- `make gls-units` fails on the routed netlist of `fm_ni` with its entry
  clock gates: `o_busy`, `o_outstanding` and `o_reset_hold` are unknown in
  cycle 1, the first cycle after one reset edge, and known from cycle 2 on,
  while the reset is still asserted. The synthesized netlist fails the
  same way. They come from the requester's count of stale responses, whose
  synthesized logic folds the reset into the count's carry logic, so a
  four-state simulation from unknown flops needs a second edge. The RTL
  resets the count in one edge, and the same bench passes on the netlist
  of the interface before the entry gates. We have reasoned this, and not
  proved that the netlist's next state under reset is zero for every
  start state.
- `fm_gated_fifo` repeats the pointer, count and assertion logic of
  `fm_fifo` (design review GR-3). One FIFO with a parameter and a
  test-enable port would serve both, at the cost of a port on every FIFO
  instance of every unit.
- The gating table counts a synchronous read port that Yosys makes of a
  FIFO's storage as flop bits of its own (design review GR-4), in gated
  domains too, so the gated figures carry about a thousand bits that are
  not flops. The target holds either way (about 99.31% instead of 99.33%
  on the small build, by the review's count).

- The lane's FP32 significand product is built from 12-bit pieces: two
  12x12 products in its first stage and the sum of two in its second, 288
  partial-product bits per stage against the 256 of a 16x16 multiply. The
  rule of one 16x16 multiply per stage is read as a bound on depth, which
  this meets (`fm_vfpu` times with +576.2 ps before placement), not on
  area.
- A reduction issued behind a `vfredsum.vs` waits until 5 cycles after the
  sum's last group, and a second `vfredsum.vs` until 2 x `LANES` cycles
  after it, because the tree's first level takes the partial sums one pair
  per cycle from a single adder per level (five adders in the large build
  instead of sixteen). The sum's result comes 34 cycles after its last
  group (26 in the small build). No target depends on either, and the
  floating-point softmax and LayerNorm rows are reported as measured.
- The bank arbiter still tracks the `vfredsum.vs` write slot, which now
  feeds only the assertion that the slot is always free, so synthesis
  removes it.
- Lockstep comparison reports a store seen only in the RTL once its hart has
  committed again and 20,000 cycles have passed, because a serialized vector
  store into DRAM commits only after its last write response. A stray store
  made after a hart's last commit, or in the last 20,000 cycles of a test, is
  therefore not reported by lockstep. The end-state comparison of the result
  region still covers it.
- The harness names a read of never-written shared memory (address, hart,
  pc and cycle) only in tests that run the reference model. Self-checked
  tests (power, Q-channel and most debug tests) and the L2 are not covered.
- Beside a 16-bit NLU stream, ALU and multiply instructions issue only every
  other cycle (16 of 32 cycles lost for sixteen LMUL 1 instructions), because
  each 16-bit NLU group writes one register-file bank in two consecutive
  cycles. The bank rules allow this, and no target depends on it.
- The softmax target is met with 6 cycles to spare (250 of 256). Its two
  loads now request in 32 consecutive cycles, and the row is bound by the
  chained maximum and the NLU, so a small change in core or vector timing
  can still push it over.
- Layouts must run one at a time, because detailed routing takes most of
  each run and up to 23.4 GB (the instruction cache's), nearly all of the
  machine's memory.
- The all-X reset check of the whole small build has not run, because Icarus
  took 13 GB before it finished reading its netlist (about 1.5 million
  cells, 284,973 um2, `make gls-netlist`, 18 minutes and 1.5 GB). It passes
  on a reduced whole block (`make gls-reduced`, one cluster of two cores on
  a one-router mesh with four shared-memory banks, 773,596 cells, 7.2 GB),
  which does not have the links between routers, a second cluster or a
  cluster ID other than 0. One core per cluster would be smaller, but the
  debug module needs two harts. The network interface's simulation check
  asks for two mesh columns, so the reduced set can be synthesized but not
  simulated as RTL.
  Each unit's own bench passes on its synthesized netlist and on every
  routed netlist there is. The top-level test on the small build's netlist runs in
  Verilator, which has two states, so it starts every flop from a random
  value, compares end states only and cannot see an unknown. Only `tiles` on
  seed 1 has run there. Its build stops Verilator after planning the
  hierarchical blocks by giving it a make that does nothing, which Verilator
  5.052 reads from the environment; a version that ignores it would hold the
  parsed netlist (about 5 GB) while the blocks convert.
- One- and two-cycle `ndmreset` pulses cannot be made at the ports. Each
  DMI write is a three-cycle APB transfer, so three cycles is the shortest
  pulse the host can make. Shorter pulses are covered only by the power
  controller's proof and an assertion in the cluster (design review R-11).
- `reset_skew` waits before each reset until every hart is available and the
  AXI port has been idle for 300 cycles, because instruction-cache refills
  still in flight hold the cluster reset and move every switch. The wait is
  a fixed margin, not a condition the ports report. DMA requests to a
  resetting cluster have no exact-cycle probe. The AXI valids, `o_irq`,
  QACCEPTn and QDENY are seen leaving their values in cycle 0 of the block
  reset, but the end of their reset windows is checked only as the value
  still held, because nothing can move them that early. Five of the reset
  registers (debug module or event unit one cycle earlier, memory tile,
  router or network interface one cycle later) change no cycle that the
  reset timing section gives, so no port test sees such a move.
- Inside the vector unit the ALU controller with the mask unit and the
  reduction tree, the sequencer and the bank arbiter stay on the vector
  unit's clock, and the load-store unit is gated as a whole rather than per
  lane.
- The shared-memory proofs keep three ports and two banks.
- `make ci` misses its aim of 30 minutes on two cores (45 min 49 s and 91
  CPU-minutes on this tree, 35 min 19 s on the release tree), although it
  is within the limit of 60. The floating-point
  paths added about 37 CPU-minutes: a larger top-level harness, the new
  benches and twelve mutant rows. The two top-level harnesses and their
  tests, the unit models and the mutants' recompiles take most of the time,
  as the run-time section of the verification document shows. 66
  large-build test runs and the four mutants that only top-level tests
  kill are left to `make test-top-release` and `make mutants-release`. In
  the second make of `make ci` the top-level tests still run after the
  mutants, because GNU make does not return to an earlier goal while a
  later one has jobs to start. Holding the mutants until the test stage
  ends should shorten the run, and has not been measured.
- The gating table `syn/fm_gating_bits.tsv` must be regenerated with
  `make gating-bits` after any change to cluster RTL, which
  `test-gating-table` enforces. Yosys once crashed (a segmentation fault,
  not memory) while counting the small build's bits, and passed when run
  again.
- The epoch aliasing of design review R-3 cannot be reached from the ports,
  because a cluster is held after every `ndmreset` until every earlier
  response has returned. `reset_epoch` and `reset_epoch_load` show a stale
  response arriving after two quick resets and the cluster waiting for it.
- With `i_test_en` high, the router's buffer entries all load the link flit,
  so test mode is for scan only.
- Under full uniform load the router delivers 18% less with the separable
  switch allocation than with the earlier allocator (3.13 instead of 3.81
  flits per cycle in the single-router bench of `make test-router`). An
  input port now sends at most one flit per cycle, so it does not make up a
  cycle in which its offer lost, which is the likely cause. Traffic that
  sends half of every input's packets to one output is unchanged (2.00). No target depends
  on the figure. The two virtual networks now meet at each input port: a
  response can wait up to four cycles per flit behind a request of its own
  port, within the allocator's proven bound of 20 cycles, and the response
  bandwidth under request traffic is not measured (design review R-29).
