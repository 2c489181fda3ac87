# Scalar core testbench controls

Programs drive the testbench through word stores to the window at
`0x1F00_F000`. Loads from `0x1F00_E000` to `0x1F00_EFFF` get an error
response.

| Offset | Write | Effect |
|---|---|---|
| `0x000` | N | Raise `i_irq` N cycles later. 0 lowers it. |
| `0x004` | 1 | The next posted store is acknowledged with an error. |
| `0x008` | `{1, cause[27:24], index[7:0]}` | The next serial vector instruction faults as given. |
| `0x00C` | address | `mtval` of that fault. |
| `0x010` | value | Result of scalar-returning vector instructions. |
| `0x014` | N | Request a halt N cycles later and run the debug sequence. |
| `0x018` | N | Delay `i_vmem_retire` of vector memory instructions by N cycles. |
| `0x01C` | N | Answer wait loads after N cycles (0 waits for an event). |
| `0x020` | (load) | Current cycle. |
| `0x024` | value | The value the debug sequence expects in `a0`. |
| `0x028` | N | Hold `i_dmem_ready` low for the first N cycles of the next new request at the port. |
| `0x02C` | (load) | Cycles so far in which the trace held write-back. |
| `0x030` | N | After taking an instruction, the vector-queue stub takes no other for N cycles per register of the LMUL group (fractional LMUL counts as one). 0 turns this off. |
| `0x034` | N | Answer blocking loads and AMOs outside the local shared memory N cycles after the request. 0 draws 3 to 15 cycles at random. |

The event unit registers `CORE_ID`, `EVT_MASK`, `EVT_STATUS`,
`EVT_IRQ_MASK`, `EVT_WAIT` and `SW_EVENT` of core 0 are modelled, and
`i_irq` follows `EVT_STATUS & EVT_IRQ_MASK`.

Plusargs: `+image=`, `+log=`, `+seed=`, `+max_cycles=`, `+fetch_miss=`,
`+fetch_stall=`, `+data_stall=`, `+vq_stall=`, `+local_delay=` (percent, the
last one delays local shared-memory responses beyond two cycles),
`+store_hold=` (percent of stores held at the port for one to six cycles,
10 by default), `+reset_at=`
(cycle of a mid-run reset), `+irq_bit= +irq_step= +irq_level=` (interrupt
event after that many retired instructions), `+error_base= +error_size=`
(DRAM window that answers with errors), `+vcd=` (needs a `--trace`
build) and the four minimum counts below. The commit log is written in the
reference model's format, and `<log>.simple` holds one `pc insn rd value`
line per retired instruction.

A blocking load or AMO can be issued from the memory stage while an older
vector instruction waits in write-back, either for its completion (a serial
access) or for a free entry of the vector issue queue. The testbench counts
the cycles in which that older instruction leaves write-back while the
response of the access behind it is already parked, or arrives in that same
cycle, and prints the four counts at the end of every run (parked, then
arriving, each as completion/entry). A program asks for at least as many
with these plusargs, and the run fails with fewer:

| Plusarg | The older instruction leaves write-back | The response |
|---|---|---|
| `+min_parked_done=` | on its completion | is parked |
| `+min_parked_entry=` | as it takes a queue entry | is parked |
| `+min_arrive_done=` | on its completion | arrives |
| `+min_arrive_entry=` | as it takes a queue entry | arrives |

QEMU's commit log shows vector register writes, which the stub cannot make,
so the runner leaves them out before comparing.
