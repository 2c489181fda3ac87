Fumitory-MCC architecture
=========================

Fumitory-MCC runs the layers of a vision transformer on a battery. The
heavy work is INT8 matrix products and three non-linear functions
(softmax, LayerNorm and GELU), so we built it as clusters of small RV32
cores, each driving a four-lane vector unit with a dot-product pipe and a
division-free non-linear unit. The cores of a cluster share a banked
memory, the clusters and the memory tile talk over a 2x2 mesh, and the
memory tile holds the L2 scratchpad and the AXI4 port to DRAM. Everything
runs on one 400 MHz clock.

.. code-block:: text

               APB (host)                       Q-channel x C, IRQ x C
                   |                                     |
           +-------+--------+                            |
           | fm_apb_regs    |                            |
           | fm_debug       |                            |
           +-------+--------+                            |
                   |                                     |
     AXI4 <-- [fm_memtile: L2, AXI bridge] ----W---- R(0,0) ---- R(1,0)
                                                      |  cluster 0  |  cluster 1
                                                    R(0,1) ---- R(1,1)
                                                       cluster 2     cluster 3

     fm_cluster = 4 x (fm_core + fm_cluster_demux
                     + fm_vector: sequencer, 4 x (lane + NLU), VLSU)
                + fm_tcdm (32 banks, round-robin crossbar)
                + fm_icache (8 KiB two-way, four-line L0 per core)
                + fm_dma + fm_cluster_periph + fm_ni
                + fm_ebp (events, barriers) + fm_power (clock enables, Q-channel)

The interface specification gives what software and the SoC see. This
document explains how the pieces work inside, for a colleague who will
change them.

Clusters
--------

A cluster has four cores, each with its own vector unit. The cores fetch
through a shared 8 KiB instruction cache, which is refilled from L2 or
DRAM over the mesh. Each core has a four-line L0 in front of it, so a
loop runs from flops and the shared cache sees one lookup per cycle at
most.

All data the kernels touch lives in the cluster's shared memory (TCDM).
It is interleaved word by word over 32 banks, so four lanes of four cores
mostly hit different banks. A round-robin crossbar connects 28 ports: one
scalar port per core, one port per lane, four for the DMA and four for the
network interface. A request granted in cycle ``t`` is answered in
``t + 2``. Because responses cannot be pushed back, every master issues
only what it can take back.

The DMA moves tiles between DRAM, L2 and any cluster's shared memory in
bursts of up to 16 beats, with up to 16 bursts in flight through a 4 KiB
staging buffer. Cores program it through the peripheral window and wait
for its completion event.

The event, barrier and power unit (EBP) is where cores sleep. A core waits
by loading from ``EVT_WAIT``, and the load simply is not answered until an
event it has enabled arrives. In the meantime the core's clock is gated.
The power controller (``fm_power``) beside the EBP owns the clock enables
of the other units and the cluster's Q-channel handshake, and the EBP
drives QACTIVE.

Scalar core
-----------

``fm_core`` is a five-stage RV32IMC pipeline (fetch, decode, execute,
memory, write-back) with Zicsr, Zifencei, the A encodings, machine and user
modes and four PMP regions. It also checks every vector instruction for
legality and hands the legal ones to the vector unit through a four-entry
queue at write-back.

The pipeline is split over a few files. ``fm_core`` holds the decode stage,
the pipeline registers and the run state. It instantiates the decoders, the
branch history table, the register file, the CSR unit and one module per
remaining stage.

.. list-table:: Core files
   :header-rows: 1

   * - Module
     - Contents
   * - ``fm_core_expand``, ``fm_core_decode``, ``fm_core_vdecode``
     - Compressed expansion, scalar decode, vector legality
   * - ``fm_core_bht``
     - Branch history table
   * - ``fm_core_regfile``
     - Integer registers, a write-back port and a load-return port
   * - ``fm_core_fetch``
     - Fetch buffer, compressed realignment, fetch protection checks
       (``fm_core_pmp``)
   * - ``fm_core_hazard``
     - Decode-stage operand bypass and interlocks
   * - ``fm_core_execute``
     - ALU (``fm_core_alu``), branch resolution, multiplier
       (``fm_core_mul``) and divider (``fm_core_div``), vset, vector ranges
   * - ``fm_core_memory``
     - Issue rules, vector range table (``fm_core_vorder``), LSU with its
       request queue (``fm_core_lsu``, with its own ``fm_core_pmp``), parked
       blocking responses
   * - ``fm_core_writeback``
     - Retirement, traps, debug entry, vector issue queue
   * - ``fm_core_csr``
     - CSRs, PMP registers, counters
   * - ``fm_core_trace``
     - Commit and store trace outputs

Execute, memory and write-back move together. If any of them stalls, all
three hold, so an instruction that was told in decode to forward from the
memory or write-back register finds its producer there for as long as it
waits. The one exception is write-back, which may retire in place while the
stages behind it wait. It then keeps its result register, so forwarding
still works. Decode stalls an instruction only when a source is not ready:
a load, CSR read or vector scalar result that has not reached its
register-file write, or a multiply that is still in execute.

.. list-table:: Where results become available
   :header-rows: 1

   * - Instruction
     - Available from
   * - ALU, jumps, divide, vset
     - end of execute (forwarded from the memory register)
   * - Multiply
     - end of memory (the last add is done there)
   * - Local shared-memory load, AMO, LR, SC
     - the load-return write port, two cycles after the request is accepted
       (three cycles after the memory stage when the first offer is
       accepted)
   * - Other loads, CSR reads, ``vmv.x.s``, ``vcpop.m``, ``vfirst.m``
     - the write-back write port

Fetch and branches
~~~~~~~~~~~~~~~~~~

Fetch keeps four aligned words ahead of decode and issues a request only
while the buffer has room for every outstanding response, because the cache
cannot be pushed back. The aligner cuts 16- and 32-bit instructions out of
the two oldest words, so a 32-bit instruction may straddle a word or a
32-byte line. A 64-entry table of two-bit counters, indexed by PC bits 6:1,
predicts conditional branches in decode, and decode also redirects every
JAL. JALR and mispredicted branches redirect from execute.

A redirect empties the fetch buffer at once. In the next cycle the core
raises ``o_fetch_kill`` together with the first request of the new path.
The cache must drop every request it accepted before that cycle, and the
core ignores a response shown in the kill cycle. A predicted-taken branch
costs two bubbles and a mispredict three.

Fetch checks each word against the map and the PMP before it asks for it.
A word that may not be fetched becomes a faulting entry once the earlier
responses are in, and fetch stops until the next redirect.

Memory stage and the data port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The memory stage checks alignment, the address map, the PMP and the
legality of LR, SC and AMOs, then writes the access into a request queue of
two entries: the port register, which drives ``o_dmem_valid`` and
``o_dmem_req``, and one skid entry behind it. From that moment the access
counts as issued and its instruction moves on to write-back. ``i_dmem_ready``
only pops the port register. The memory stage stalls when the skid entry is
occupied, when the four-entry response tag queue is full (it counts queued
and accepted accesses together) or when the posted-store counter is
saturated, and all three are registers. So no stall, fetch decision or
write-back of a core depends in the same cycle on how the shared memory
arbitrates the other ports. A faulting access never enters the queue and
traps at write-back.

Local shared-memory loads and AMOs do not block: they retire at write-back
and their data arrives through the second register-file port, with a
scoreboard that holds back any instruction reading or writing their
destination. Loads from anywhere else, and every peripheral access, block
write-back until their response, so an error response gives a precise
access fault. Stores to L2, DRAM and remote shared memory are posted and
counted from their issue until ``i_posted_ack``.

.. list-table:: Local access timing, every offer accepted at once
   :header-rows: 1

   * - Cycle
     - ``lw a0, 0(a1)``
     - ``add a2, a0, a3`` right behind it
   * - ``t``
     - memory stage, written into the port register
     - decode, stalled
   * - ``t + 1``
     - offered and accepted at the port
     - decode, stalled
   * - ``t + 2``
     - bank access
     - decode, stalled
   * - ``t + 3``
     - data on the load-return port, bypassed into decode
     - decode, proceeds
   * - ``t + 4``
     -
     - execute

A dependent instruction therefore enters execute five cycles after its load
did, one cycle later than with a combinational request, and four
independent instructions between the two hide the load. A load that
overwrites its own base (``lw a0, 0(a0)``) waits one cycle more in a chain,
because the write-after-write check holds it until the older load's data is
written. Independent loads and stores still issue one per cycle when the
port accepts one per cycle. In that stream the queue holds one entry, the
tag queue three and the data-port router two accepted requests.

Nothing younger than the write-back instruction enters the queue while that
instruction may still trap or redirect (an exception, a blocking access, a
CSR instruction, MRET, WFI, FENCE, FENCE.I, an interrupt or halt bubble, or a
vector instruction that may still fail its vstart check). This is a
registered condition. An access that is already in the queue is older than
anything write-back can trap on, so it always completes, also across an
interrupt or a halt request. A halting hart reaches ``RUN_HALTED`` only when
the tag queue, and with it the request queue, is empty.

The queue is a FIFO and the port answers in order, so a hart's scalar
accesses stay in program order. FENCE waits until the tag queue and the
posted-store counter are empty. ``o_scalar_store_pending`` covers every
store in the tag queue, every posted store and, in addition, any request
still in the request queue, so the vector sequencer never lets a vector
memory instruction overtake an older scalar load that has not reached the
port. The range check of scalar accesses against older vector ranges stays
in the memory stage, in front of the queue.

A WFI reports ``o_sleeping`` only once the request queue is empty. A request
waiting at the network interface's word port does not count for the
Q-channel drain, so a core with a queued request must count as awake.

Instruction fetch has no such dependence and keeps its request as it is.
``i_fetch_ready`` only advances the fetch address and the outstanding
count, and the cache's ready for a core comes from that core's own miss
state register, so no core's fetch or stall depends on another core's
request in the same cycle.

Traps, interrupts and debug
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Exceptions travel with their instruction and are taken at write-back.
Interrupts and halt requests are turned into a bubble that enters execute
in front of the next instruction, carrying that instruction's PC. When the
bubble reaches write-back we check again that the interrupt is still
pending and enabled, and otherwise drop it, so a CSR write that disables
interrupts in between is honoured. A blocking load that waits at write-back
raises ``o_dmem_cancel`` while an enabled interrupt is pending or a halt is
requested. The cancel is a level, so when the wait load is still in the
request queue the event unit cancels it in the cycle it accepts it. A
cancelled response traps or halts at the load, which then runs again.

A WFI sleeps at write-back while the next two instructions wait in execute
and memory. When an interrupt becomes pending, or a halt or a step is
requested, the WFI retires and flushes them. The bubble then goes in ahead
of the instruction after the WFI, and ``mepc`` (or ``dpc``) points at it.
Every CSR write flushes the same way, so an interrupt that a write to
``mstatus`` or ``mie`` enables is taken before the next instruction.

Single step arms after resume. The first instruction that enters execute is
followed by a halt bubble, and if that instruction traps, the hart halts at
the first instruction of the handler.

Vector instructions
~~~~~~~~~~~~~~~~~~~

Decode checks vector encodings against the subset of the interface
specification with the vtype of any older vset still in the pipe. A vector
instruction waits one cycle in decode if a vset is in execute. vset itself
executes in execute and commits vl and vtype at write-back.

The floating-point custom-0 instructions go through the same check in
``fm_core_vdecode``. Each funct6 has its own set of funct3 forms (``.vv``
and ``.vx`` for the arithmetic and dot products, ``.vv`` alone for the
reductions, ``.vx`` alone for ``vfexp``, ``vfrecmul`` and ``vfrsqrtmul``,
the unary form for ``vfcvt``, ``vfrsqrt`` and ``vfgelu``), and any SEW
other than 32 is illegal. ``vfcvt.v`` with a ``vs1`` field above 7, and
``vfrsqrt.v`` or ``vfgelu.v`` with a nonzero one, are illegal, and so is
every funct6 from ``100000`` up that names no instruction. The group
alignment and masked-``v0`` checks of the other custom instructions apply
to every instruction except the reductions, for which only ``vs2`` is a
register group.

For unit-stride and strided accesses, execute forms the byte range. The
strided offset ``(vl - 1) * stride`` takes two products in the multiplier
and one more cycle. The memory stage checks that the range lies in the
local shared memory and in one PMP region, and write-back decides. An
access with an aligned base, a stride that is a multiple of the element
size, no 32-bit overflow and a range that passes these checks is queued and
retired at once. Every other vector memory access, indexed and remote ones
included, is marked serial. The core then waits at write-back for
``i_vdone`` and traps with vstart set to the faulting index if the vector
unit reports a fault.

The ranges of queued vector memory instructions stay in an eight-entry
table until ``i_vmem_retire``, and a scalar access that overlaps one of
them, or the vector instruction in write-back, waits in the memory stage.
For example, ``vse32.v v8, (a0)`` followed by ``lw a1, 0(a0)`` holds the
load until the vector unit retires the store.

.. list-table:: Core interface rules assumed from the other units
   :header-rows: 1

   * - Signal
     - Rule
   * - ``o_fetch_kill``
     - The cache drops every request accepted before the kill cycle.
   * - ``i_posted_ack``, ``i_posted_err``
     - One acknowledge per posted store. An error is flagged in the cycle of its acknowledge.
   * - ``i_vmem_retire``
     - One pulse per vector memory instruction, in order, serial or not, faulting or not.
   * - ``i_vdone_valid``
     - Only for serial and scalar-returning instructions, one at a time.
   * - ``i_dbg_reg_valid``
     - A one-cycle request while halted, answered by ``o_dbg_reg_done`` in the next cycle.
   * - Non-blocking responses
     - A local shared-memory response never carries ``err`` or ``cancelled``.

Trace outputs
~~~~~~~~~~~~~

The core has two outputs for lockstep checking, ``o_trace_commit``
(``commit_trace_t``) and ``o_trace_store`` (``store_trace_t``). They are
registered, carry nothing back into the pipeline except one hold signal,
and can be left unconnected in synthesis.

``o_trace_commit`` gives one record per retired or trapped instruction, in
program order. A trap has ``trap`` set, an interrupt also ``irq``, and both
carry the ``mcause`` value and the PC of the instruction that did not
execute. ``insn`` holds the instruction bits, a compressed instruction in
bits 15:0 with the upper half zero, and zero for interrupts and fetch
faults. ``rd_we`` is set only for a write to a register other than ``x0``.
Scalar-returning vector instructions carry their result in ``rd_value``.
Entering debug mode produces no record.

Local loads retire before their data is back, so their records wait at the
head of a five-entry queue until the value arrives on the load-return port,
and later records wait behind them. Values come back in issue order, which
is record order, so a second small FIFO pairs them. When the queue has four
entries, the core stops new instructions from entering write-back until it
drains. A local load's record waits two cycles for its value when the
load's first offer is accepted, so a load that waits one cycle at the port
costs no cycle. One that waits two cycles, followed by single-cycle
instructions, holds write-back for two cycles, which is what the same wait
cost in the memory stage before the request queue. The testbench also
provokes the hold by delaying local responses.

``o_trace_store`` shows every scalar store in the cycle after it enters the
request queue, which is before the commit record of its instruction, with
the bus address, byte enables and the data as they are later driven on the
port (replicated across the word for byte and halfword stores). This
includes peripheral stores and posted stores that fail later. AMOs and SC
do not appear.

Performance counters
~~~~~~~~~~~~~~~~~~~~

``mcycle`` and ``minstret`` are 64 bits. ``mhpmcounter3`` to
``mhpmcounter8`` are 32 bits, and their upper halves read as zero. They
count shared-cache misses, L0 misses, data-port stall cycles, vector
instructions issued, vector stall cycles (write-back waiting for the queue
or a completion, and scalar accesses held by a vector range) and sleep
requests (WFI entries and wait loads). ``mcountinhibit`` and
``mcounteren`` cover bits 0 and 2 to 8.

Testbench
~~~~~~~~~

``make test-core`` runs every program of ``dv/tests/cases/core`` (except
``bus_error``, which needs the DMA) and of ``dv/tests/cases/core_directed``,
plus four random programs, on three testbench seeds from random flop state
with assertions on. The fetch model adds random miss delays, the data model
answers local accesses two cycles after accepting them and stalls
``ready`` at random, posted stores are acknowledged after 3 to 23 cycles,
and a stub stands in for the vector unit. The stub computes the first
faulting element of a serial unit-stride or strided access itself.

The commit log is built from the trace outputs alone, apart from the
privilege level and ``mtval``, which the trace does not carry and which the
testbench samples inside the core when write-back hands over a record.
Stores in the log come from ``o_trace_store``, so a store that is missing
from the trace or traced twice fails the run. Programs tagged
``qemu=compare`` have their commit log compared with QEMU's. One run resets
the core in the middle of a loop of posted stores and blocking loads and
checks that a fetch goes out in the first cycle after reset. Every run
also checks that the boot fetch is offered from the second reset cycle on.

The random programs come from ``dv/tb/core/gen_random.py`` and are written
to the build folder. Each one mixes ALU operations, multiplies and divides
with their corner operands, forward branches, short loops, jumps, explicit
compressed forms and stretches of 32-bit encodings, and loads and stores to
the local shared memory, L2 and DRAM. QEMU has no memory at the shared
memory and L2 addresses, so the QEMU build of a program reads other window
bases from a data word, which keeps the instruction stream identical. The
``qemu-map`` tag tells the test runner to show those windows at their real
addresses before comparing. Even seeds also delay 40% of the local
responses by one to six cycles, which exercises the trace hold and the
load scoreboard with longer latencies.

Core counters
~~~~~~~~~~~~~

``mcycle`` and ``minstret`` step as two 32-bit halves. A registered flag per
counter says that the low half is all ones, and the high half steps in the
same cycle in which the low half wraps. A read of either half therefore sees
the whole 64-bit counter in every cycle, and neither the retire enable nor the
CSR write decode meets a carry chain longer than 32 bits. A CSR write still
takes precedence over the step of the half it writes, and writing the low half
keeps the carry of a wrap in the same cycle, exactly as a 64-bit counter
would.

Instruction cache
-----------------

Each core fetches from its own L0, four fully associative 32-byte lines in
flops. A request that hits is answered the next cycle, so a core fetches one
word per cycle. A request that misses the L0 closes the core's fetch port
(``o_fetch_ready`` falls) until the line is back, which keeps responses in
request order without a reorder queue.

L0 misses wait for the shared cache in a round-robin arbiter that grants one
lookup per cycle. The shared cache is two-way with 128 sets. Its tags (20
bits, since index and offset take the low 12 address bits) and valid bits are
flops, one array per way, and one LRU bit per set picks the victim. The data
sits in two ``fm_sram_1rw`` of 256 x 128, one per line half, with the way in
the row address. A lookup therefore reads a whole line in one access once the
tag compare has chosen the way.

.. list-table:: Lookup pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Arbiter grant registered (core, line address)
   * - 2
     - Tag compare, LRU update, data RAM read of the hit way, or the
       install of a refilled line (tags, valid bit, both RAM halves)
   * - 3
     - RAM data written into the core's L0 and the word returned

A shared miss sends a two-beat burst read (``beats_m1 = 1``, tag = core
index) through one output register. While one core waits for its refill,
the other cores keep looking up and hitting, which is the "hits under one
miss per core" of the plan. The first beat waits in a per-core half-line
buffer, so beats of different refills may interleave. The last beat is
registered and installed in the next cycle, taking stage 2 from any lookup.
Refill installs are at most one every two cycles. If another core already
installed the same line, the install rewrites that way, so a set never holds
two copies of a line.

Two details matter to the core.

* ``i_fetch_kill`` drops the responses of every request accepted before the
  kill cycle, including a response presented in the kill cycle itself (the
  output valid is gated combinationally by the kill). A request accepted in
  the kill cycle is kept. The core must therefore not derive the kill from the
  response of the same cycle. A killed miss still completes and installs its
  line, and the port stays closed until it does.
* ``i_fence_i`` (or the ``FLUSH`` register) clears the core's L0 (all L0s for
  ``FLUSH``) and every shared valid bit in one cycle. A request accepted in
  that cycle already sees the cleared L0. Every lookup, refill or install in
  flight at that moment is answered but installed neither in the shared cache
  nor in any L0.

Fetches outside L2 and DRAM are answered the next cycle with
``o_fetch_rsp_err``. A refill beat with ``err`` set is answered with an error
and not installed. ``o_busy`` is high while any miss, refill, pipeline stage
or response is in flight.

Event and barrier unit
----------------------

The EBP implements the register map of the interface specification (cluster
peripheral registers). Every access is answered the next cycle, except a
wait load. The bus port has one response channel per core
(``o_reg_rsp_valid[CORES]``), because a barrier release answers every
waiting core in the same cycle and each core may have one access in flight.
The cluster must send a core's next peripheral access only after the previous
one was answered.

A barrier releases in the cycle of its last arrival. The release, a DMA
completion, a doorbell, a software event and a bus error are ORed into the
sticky status in that same cycle, so none of them can hide another, and a
new event wins over a write-1-to-clear of the same bit. For example, the
last arrival at barrier 5 together with ``i_dma_event`` sets bits 5 and 8 in
every participant at once. A wait load completes one cycle after
``EVT_STATUS & EVT_MASK`` of its core becomes nonzero (it is answered in the
cycle after the access when the condition already holds). ``i_wait_cancel``
is a level. While it is high and the condition is false, a pending wait load
completes with ``cancelled`` set. When both happen in one cycle, the load
completes normally.

.. list-table:: Activity counters (``ACTIVITY[u]``)
   :header-rows: 1

   * - u
     - Unit
   * - 0 to 3
     - Core 0 to 3
   * - 4 to 7
     - Vector unit 0 to 3
   * - 8
     - DMA
   * - 9
     - Instruction cache
   * - 10
     - Shared memory

Each counter is a 32-bit flop on its own clock gate, opened by the clock
enable of its unit, which the power controller forces on during the cluster
reset. A counter therefore counts exactly the cycles its unit ran and costs
nothing while the unit sleeps. Slots of cores that a build does not have
read zero.

The doorbell register and QACTIVE sit on the block reset. QACTIVE is the
registered OR of ``i_power_request``, pending doorbells and the NI's wake
request. The EBP tells the power controller which cores have a wait load
pending (``o_wait_pending``) and which have a wake cause
(``o_wake_cause``: an event for a waiting core, an enabled event
interrupt, a posted-store error or a wait cancel). The Q-channel itself
lives in ``fm_power``.

Reads of write-only registers return 0, writes to read-only registers are
ignored, and an offset outside the map is answered with ``err``.

DMA
---

The DMA keeps the per-core staging registers, the eight-entry descriptor
queue and a 16-slot burst engine. In the RTL, ``fm_dma_queue`` holds the
registers and the queue, ``fm_dma_issuer`` the walk, the slot table and the
network requests, ``fm_dma_writer`` the staging reads and the network write
data, and ``fm_dma_tcdm`` the four shared-memory ports. ``fm_dma`` joins them
around the staging buffer and the per-slot completion bits. The descriptor ID returned by ``PUSH`` is
the queue position, so IDs are handed out in push order and descriptors
complete in push order. A descriptor that breaks the alignment, length or
count rules is queued like any other and completes with error when it reaches
the issuer, without moving data.

The issuer walks the descriptor at the issue pointer row by row and cuts each
row into bursts. A burst ends at the end of the row, after 16 beats on
either side, and at a 4 KiB boundary on a remote side. It reserves its
staging rows (one per source beat, or per destination beat when the source
is local) and one slot before it is issued, so a read never waits for buffer
room. A chunk whose start address is outside the map stops the descriptor
with error.

.. list-table:: Data paths
   :header-rows: 1

   * - Source
     - Read
     - Destination
     - Write
   * - Local memory
     - Four word ports, one staging row per cycle, in the destination's
       alignment
     - Local memory
     - Four word ports, row by row as rows land (cut-through)
   * - Remote
     - Burst read, beats written to staging as they arrive, any order
       between bursts
     - Remote
     - Burst write after all rows of the burst are staged, realigned across
       two rows when source and destination offsets differ

The four shared-memory ports move one row at a time in lock step, and reads
and writes alternate on a port when both want it. Responses come exactly two
cycles after the grant, which the design relies on to assemble rows and to
time write completion (an assertion checks it). The write request of the next
remote burst goes out while the current burst still sends its data, so the
NI may see a second write request before the first one's last beat.

Each of the four ports keeps its own word address for the reader and for the
writer. A job loads them with its first word plus the port's offset from the
first lane, and every issued row adds four words, so the shared-memory request
address comes straight from a register and the row rate stays at one per cycle.

An error response on a read or write marks the descriptor, so no further
burst of it is issued. Rows of a failed read are dropped instead of written.
The descriptor completes with error after its bursts in flight have
finished. ``ABORT`` marks every queued descriptor as aborted, stops the
issuer, lets the bursts in flight finish and then completes the descriptors
in order. ``PUSH`` returns ``0xFFFF_FFFF`` while an abort drains, as it does
for a full queue. Bursts of a later descriptor may run before an earlier
descriptor completes, so software must wait for a completion before it
pushes a descriptor that reads what the earlier one writes.

.. list-table:: Measured throughput (``make test-dma``, 200-cycle network latency)
   :header-rows: 1

   * - Transfer
     - Bytes
     - Network data cycles
     - Bytes per cycle
   * - DRAM to local memory
     - 32768
     - 2048
     - 16.00
   * - Local memory to DRAM
     - 31744
     - 2107
     - 15.07

The local-to-DRAM direction loses about one cycle per burst, because a write
burst leaves only after all its rows are staged.

Shared memory
-------------

The shared memory (``fm_tcdm``) is a set of one-port SRAM banks, each 32 bits
wide, with word ``w`` in bank ``w mod BANKS`` at row ``w / BANKS``. Every
port's request is decoded to its bank first, and each bank then runs its own
round-robin arbiter over all ports. A grant therefore needs only the bank
compare and one priority pick, and the request mux behind it is a one-hot
AND-OR of the ports. The pick finds the first requesting port above the last
grant with a log-depth prefix OR, so the bank does not use ``fm_rr_arbiter``,
whose subtract would put a borrow chain across all ports on the request to
ready path. The large build has 28 ports (one scalar and four lane
ports per core, four DMA and four NI ports) over 32 banks of 1024 words, the
small build 14 ports over 16 banks of 512 words.

.. list-table:: fm_tcdm ports
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``i_req_valid``, ``i_req``
     - in
     - One word request per port (``tcdm_req_t``)
   * - ``o_req_ready``
     - out
     - The request is granted this cycle. It depends on the valid requests
       of all ports, never the other way round
   * - ``o_rsp_valid``, ``o_rsp``
     - out
     - The response, exactly two cycles after the grant, with no backpressure
   * - ``i_test_en``
     - in
     - Forces every clock gate on
   * - ``o_busy``
     - out
     - A granted request has not been answered yet

Bank pipeline
~~~~~~~~~~~~~

A bank (``fm_tcdm_bank``) has two register stages behind its arbiter, the
access stage and the reply stage. A request granted in cycle t is in the
access stage in t+1, where it drives the SRAM, and in the reply stage in t+2,
where the SRAM output goes straight through the response mux to its port.
Because the response comes from the SRAM output and not from a flop, masters
should register it before doing much with it.

.. list-table:: What a bank does with one request
   :header-rows: 1

   * - Request
     - Cycle t+1 (access)
     - Cycle t+2 (reply)
   * - Load, LR
     - SRAM read. LR sets its hart's reservation
     - Read data to the port
   * - Full-word store (``be`` = 0xF)
     - SRAM write
     - Response, ``rdata`` undefined
   * - Partial store, AMO
     - SRAM read
     - SRAM write of the merged word, old word to the port
   * - SC
     - Reservation check, SRAM write only on success
     - 0 on success, 1 on failure

A partial store or an AMO needs the SRAM in both cycles, so its bank grants
nothing in t+1. Every other request leaves the bank free for a new grant in
the next cycle. For example, if lane 1 sends ``sb`` to word 5 in cycle 10 and
lane 2 sends ``lw`` to word 37 (same bank) in cycle 10, lane 1 wins, bank 5 is
held in cycle 11, lane 2 is granted in cycle 12 and gets the merged word in
cycle 14.

A request is decoded from ``tcdm_req_t`` as follows. ``amo`` other than
``AMO_NONE`` makes it an AMO, LR or SC, and ``we`` and ``be`` are then
ignored. Otherwise ``we`` selects a store, and a store with ``be`` other than
0xF is a partial store. A load always returns the whole word. Address bits
above the row and the two byte-offset bits are ignored, because keeping an
address inside the shared memory is the masters' job. ``err`` is always 0.

Reservations
~~~~~~~~~~~~

``fm_tcdm_reservation`` holds one reserved word (bank and row) per local hart.
Every bank reports its access stage to it: an LR sets its hart's entry, an SC
clears its hart's entry whether it succeeds or not, and every write (full or
partial store, AMO, successful SC) clears every entry that holds that word,
including the writer's own. An SC succeeds only if its hart's entry is valid
and holds exactly the SC's word. An LR in one bank wins over a write in
another bank in the same cycle, since the write can only hit the hart's old
word. A reserved word lives in one bank, so each entry only watches the bank
it names. Only the scalar ports may send LR or SC, and ``hart`` must be below
the number of cores, which an assertion checks.

Clock gating and busy
~~~~~~~~~~~~~~~~~~~~~

Each bank has its own ``fm_clock_gate``, enabled while a request for it is
waiting or the access or reply stage is full, and always during reset. The
SRAM sees ``i_req`` only in cycles with an access. The reservation table has
one more gate, enabled in cycles in which a bank reports an LR, SC or write.
Nothing else in the shared memory has flops. ``o_busy`` is high while any
bank has a request in its access or reply stage. It does not include waiting
requests.

During reset ``o_req_ready`` and ``o_rsp_valid`` are held low and the SRAMs
are not enabled. A request granted before the reset whose response had not
arrived may or may not have been written. Requests can be granted in the
first cycle after reset.

Non-linear unit
---------------

The NLU (``fm_nlu``) follows the steps of the specification for each
operation and runs every operation through all eight stages, so results
leave in issue order and ``o_valid`` is ``i_valid`` delayed by
``NLU_LATENCY``. The table below shows where each step sits.

.. list-table:: NLU stages
   :header-rows: 1

   * - Stage
     - ``vexp``
     - ``vrecmul``, ``vrsqrt``, ``vrsqrtmul``
     - ``vgelu``
   * - 1
     - ``d = sat16(x - max)``
     - zero test, leading one
     - segment compare
   * - 2
     - ``y = d * LOG2E``
     - shift to the leading one
     - carry
   * - 3
     - ``r = u * LN2``, split off ``k``
     - carry
     - carry
   * - 4
     - ``r * r``, ``12 + 6r`` and ``12 - 6r``
     - carry
     - carry
   * - 5
     - ``n`` and ``den`` (one add each), table read
     - table read
     - carry
   * - 6
     - interpolation
     - interpolation
     - slope and intercept read
   * - 7
     - ``(n >> 5) * rec``
     - ``v * rec``, ``x * (rs >> 1)``, or the ``vrsqrt`` left shift
     - ``slope * x + intercept``
   * - 8
     - round, shift, saturate
     - round, shift, saturate
     - round, shift, saturate

There are five multipliers (stages 2, 3, 4, 6 and 7). The stage 7 multiplier
is 17 by 17 signed with a 32-bit addend, so it covers the unsigned factors of
``vexp`` and ``vrecmul``, the signed element of ``vrsqrtmul`` and the signed
slope and intercept of GELU. GELU uses it instead of a multiplier of its own,
which keeps stages 2 to 4 for ``vexp`` alone. Stage 8 is one rounding
shifter for every operation. It computes ``(p + 2^(s-1)) >>> s`` on a 35-bit
signed product, with ``s`` from 1 to 32, as ``((p >>> (s-1)) + 1) >>> 1``,
which needs an incrementer after the shifter instead of a full adder before
it, and then saturates to unsigned or signed 16 bits. ``vrsqrt`` bypasses it. The special results (zero sum, zero
variance, exponent out of range) are decided in stage 7 and replace the
stage 8 result.

Stage 6 computes ``VALUE - ((SLOPE * t) >> 22)`` as
``(VALUE * 2^22 + 2^22 - 1 - SLOPE * t) >> 22``. The two are equal for every
input, and the second form lets the subtract sit in the multiplier's adder
tree, so the stage holds one multiply-add instead of a multiply followed by a
carry chain.

Every register group loads only when its stage holds an element of an
operation that uses it, so an idle NLU does not toggle and the ``vexp``
multipliers stay still during other operations. Only the valid bits are
reset. ``o_valid`` is held low during reset. Results have no upper bits: a
16-bit result is zero-extended to 32 bits, as the model returns it.

Floating-point path
~~~~~~~~~~~~~~~~~~~

The five floating-point instructions (``vfexp.vx``, ``vfrecmul.vx``,
``vfrsqrt.v``, ``vfrsqrtmul.vx`` and ``vfgelu.v``) run through the same
eight stages and reuse the tables and the multipliers of the Q7.8
instructions. Only stage 1 and stage 8 are new. In stage 1 an FP32 front end
(``fm_nlu_fp_front``) turns the FP32 operands into the fixed-point operands
of the shared steps, and in stage 8 a BF16 back end
(``fm_nlu_bf16_round``) rounds the integer result once. An element issues in
one cycle like any 32-bit one, ``NLU_LATENCY`` stays 8, and integer and
floating-point elements can follow each other on every cycle.

.. list-table:: NLU stages of the floating-point instructions
   :header-rows: 1

   * - Stage
     - ``vfexp.vx``
     - ``vfrecmul.vx``, ``vfrsqrt.v``, ``vfrsqrtmul.vx``
     - ``vfgelu.v``
   * - 1
     - unpack, window exponent ``W``, both significands aligned, ``D``
       and the rounding constant as one multi-operand sum
     - unpack, table index and position straight from the fraction of the
       sum or variance, exponent parity, upper 16 significand bits, scale
     - unpack, ``xq`` rounded toward minus infinity, segment, sign of the
       line
   * - 2
     - shift and saturate ``d`` to Q7.8, ``y = d * LOG2E``
     - carry
     - carry
   * - 3 to 5
     - as ``vexp``
     - carry, table read in 5
     - carry
   * - 6
     - as ``vexp``
     - interpolation
     - slope and intercept, both negated for a negative line
   * - 7
     - ``(n >> 5) * rec``, result exponent ``97 + k``
     - ``m16 * rec`` or ``m16 * rs`` (``vfrsqrt`` passes ``rs``), result
       exponent ``sc + 127``
     - ``slope * xq + 2 * intercept``, result exponent 100
   * - 8
     - BF16 rounding or special result
     - BF16 rounding or special result
     - BF16 rounding or special result

The front end decides every special result of the specification's table in
stage 1 (NaN operands, infinities, zero sums and variances, GELU below -3
and from 3 up) and carries it to stage 8 as a BF16 code, where it replaces the
rounded value. For ``vfgelu.v`` from 3 up that code is the operand itself,
rounded to BF16 in stage 1. The reciprocal and inverse square root need no
leading-one search, because the FP32 exponent already gives the scale, so
stage 2 takes the table operand straight from the fraction bits.

The back end finds the leading one of the 32-bit magnitude, shifts it to
bit 31, rounds to eight significant bits with ties to even and picks the
exponent or the exponent plus one by the rounding carry. Stage 7 has
already added the bias into the exponent, so stage 8 holds no wide add. A
rounded exponent of 255 or more gives an infinity and one of 0 or less a
zero, both of the result's sign, so tininess is judged after rounding. The
result is an FP32 pattern whose low 16 bits are zero.

The scale, sign and special code of a floating-point element ride along
stages 1 to 6 in registers of their own, which load only for a
floating-point element, so a Q7.8 softmax does not toggle them.

Shared memory and NLU timing
----------------------------

Our first estimate of these two units, in the table below, was a quick one:
Yosys and ABC mapping to the ASAP7 RVT cells, OpenSTA at the slow corner with
a 2.5 ns clock, no wire load, no buffering or sizing, and 0.5 ns input and
output delays on the shared-memory ports. ``make synth SYN_TOP=fm_tcdm`` has
since timed the large build without negative slack. The shared memory's long
paths run from a request through the bank arbiter, either back to
``o_req_ready`` or through the request mux into the access stage. Their logic
is about 15 gates deep, but in these runs the unbuffered grant bits, each
driving the 53-bit request mux, add 0.6 to 0.8 ns, which buffering in the real
flow must recover. The access stage loads on every bank clock for the same
reason (see the comment in ``fm_tcdm_bank``).

.. list-table:: Pre-placement timing estimate
   :header-rows: 1

   * - Unit
     - Path
     - Slack
   * - ``fm_nlu``
     - stage 5 (Pade denominator add and table read), worst
     - +0.35 ns
   * - ``fm_tcdm``, small build
     - request to ``o_req_ready``
     - -0.05 ns
   * - ``fm_tcdm``, small build
     - request to access stage
     - +0.16 ns
   * - ``fm_tcdm``, large build
     - request to ``o_req_ready``
     - -0.55 ns
   * - ``fm_tcdm``, large build
     - request to access stage
     - -0.43 ns

Shared memory and NLU tests
---------------------------

``make test-tcdm`` runs the shared memory in both build sizes on three seeds
each, from random flop and SRAM contents. The testbench drives every port
with its own issue rate and keeps a memory model that applies each request
at its grant, in grant order. It checks every response for its cycle (t+2),
its order and its data, every SC result, and from the ports alone that a bank
grants at most once per cycle, never in the cycle after a read-modify-write
and never leaves a requested, free bank idle. It fails a request that waits
more than ``2 * PORTS - 1`` cycles, which is the round-robin bound when every
other port wins once with a read-modify-write and the bank is held when the
request arrives. Phases fill the memory, run mixed random
traffic (once with ``i_test_en`` high), run AMO and LR/SC on one word against
a rising rate of DMA and NI writes, drive every port into one bank, run
partial stores on eight words, replay the bank model checker's
counterexamples as scripted requests (a partial store or AMO followed at once
by a DMA store to the same word, a DMA store losing to the read-modify-writes
of two harts, LR and SC of two harts on one word), reset in the middle of traffic 30 times with
a request on every port in the first cycle after reset, and finally read
every word back. After a reset, words with a write in flight become unknown
in the model until they are read or written again.

``make test-nlu`` compares every result with ``fm_nlu_op`` through DPI-C,
bit for bit and at exactly ``NLU_LATENCY`` cycles. It covers every 16-bit
code of ``vexp``, ``vrecmul`` and ``vrsqrtmul`` against eight scalars each
and every code of ``vgelu``, with the operations interleaved on every cycle,
and about 1.1 million 32-bit inputs of ``vrsqrt`` (every power of two and its
neighbours, the top-bit range, and an even sweep). Directed cases cover the
all-equal softmax row, zero variance, the leading one in bit 31, each GELU
breakpoint and its neighbours, and the saturating ends, each also checked
against the numbers given in the specification. Random mixed operations with
bubbles and 40 resets with elements in flight close the run. Assertions in
the unit check operand isolation: every stage register holds its value in a
cycle in which no element that uses it passes. A stage that loaded on the
wrong condition would keep the results right and only cost power, so only
these assertions can see it. The bench also drives the floating-point
instructions, as the Verification document describes under Floating-point
checks.

.. list-table:: Results
   :header-rows: 1

   * - Target
     - Runs
     - Checks passed
     - Failed
   * - ``test-tcdm``
     - large and small, seeds 1 to 3
     - 1088332
     - 0
   * - ``test-nlu``
     - seeds 1 and 2
     - 2456585
     - 0

Vector unit
-----------

Every core has its own vector unit (``fm_vector``). It takes decoded-legal
instructions from the core's four-entry issue queue, one per cycle, and
spreads them over four pipes: the ALU pipe, the multiply pipe, the NLU pipe
and the load-store unit (VLSU). The lanes (``fm_vlane``) hold the register
file and the datapaths, and the controllers of all pipes sit in front of the
lanes and drive every lane alike. Instructions in different pipes run at the
same time, and a consumer starts as soon as the element groups it needs have
been written.

The floating-point instructions need no pipe of their own. The element-wise
ones and ``vfcvt.v`` run in the multiply pipe, where each lane has a
floating-point unit (``fm_vfpu``) beside its integer multiplier, the
reductions run in the ALU pipe and its reduction path, and the NLU
instructions in the NLU.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - ``fm_vseq``
     - Decode into micro-ops, in-order dispatch, completions to the core
   * - ``fm_vsb``
     - Scoreboard with element-group chaining
   * - ``fm_vbank_arbiter``
     - Register-file bank ports and write-port bookings
   * - ``fm_vpipe``
     - Group sequencer of one arithmetic pipe (ALU, multiply, NLU)
   * - ``fm_valu_ctrl``
     - ALU pipe control, mask unit, reduction launch, scalar results
   * - ``fm_vreduce``
     - Reduction tree across lanes
   * - ``fm_vfreduce``
     - FP32 sum tree of ``vfredsum.vs`` across lanes
   * - ``fm_vlane``
     - Register-file slice, SIMD ALU, reduction accumulators with their
       FP32 adder, multiply pipe, one ``fm_nlu``
   * - ``fm_valu_element``
     - One byte, halfword or word slice of the lane ALU
   * - ``fm_vmul``
     - Seven-stage integer multiply pipe of one lane
   * - ``fm_vfpu``
     - Floating-point unit of one lane's multiply pipe, with its three
       paths ``fm_vfpu_fma``, ``fm_vfpu_dot2`` and ``fm_vfpu_convert``
   * - ``fm_vfadd``
     - Four-stage FP32 adder of the lane accumulators and the sum tree
   * - ``fm_vlsu``
     - Load-store unit: instruction slots, decode register, entry rules, fault record, completion
   * - ``fm_vlsu_gen``
     - Four-stage request generator
   * - ``fm_vlsu_port``
     - Lane queues and request registers, shared-memory and network requests, store trace
   * - ``fm_vlsu_commit``
     - Response rows, register-file writes, write front
   * - ``fm_vlsu_check``
     - Route, alignment, address map and PMP check of one element

Element groups
~~~~~~~~~~~~~~

An element group is the 32 bits that every lane handles in one cycle, so a
group is ``4 * LANES`` bytes of a register group. Each lane keeps 64 bits of
each register, which makes the lane slice 64 words of 32 bits, and group
``g`` of a register group starting at ``vN`` is word ``2N + g`` in every
lane. An LMUL=1 instruction therefore has two groups and takes two cycles,
and an LMUL=8 instruction has 16. For example, ``vle16.v v8`` with LMUL=8
writes words 16 to 31 of all four lanes, one group (eight 16-bit elements in
the large build) at a time.

Dispatch and the scoreboard
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer registers the queue entry, decodes it into a micro-op with its
first and last element group (from ``vstart``, ``vl`` and SEW) and
dispatches it when the target pipe has room in its two-entry queue and the
scoreboard has a free entry. A vector memory instruction is also held while
``i_scalar_store_pending`` is high.

The scoreboard has twelve entries. An entry is taken at dispatch and freed
in the cycle after its instruction is done, in any order, so a long load
does not hold back the entries of the short instructions behind it. An age
matrix keeps program order. Each entry has a row with the entries that were
live when it was allocated, and only those count as older in the checks
below. Each entry keeps three word ranges: the words the instruction has yet to
write, and the words of each of its two vector sources it has yet to read.
A pipe moves the lower end of a range up as it goes: read ranges when it
issues a group, the write range when the lanes write the group (that is the
written-group count, taken at the register-file write port). Before a pipe
issues group ``g`` it asks the scoreboard about the words of that group, and
the group waits if an older live entry

* still has to write a word the group reads or writes, or
* still has to read a word the group writes.

A masked instruction first waits until no older entry has to write ``v0``,
then copies ``v0`` and from then on no longer holds ``v0`` for later
writers. Reductions and compares write their destination only when they
complete, so their write range stays whole until then, and their consumers
wait for completion. Mask logic, loads and every element-wise operation
release their destination group by group.

The sequencer turns the floating-point custom-0 codes into micro-ops of the
existing pipes, all at 32-bit elements:

* funct6 ``11xxxx`` goes to the NLU with op ``{funct6[5], funct6[2:0]}``,
  which gives ``NLU_FEXP`` to ``NLU_FGELU``.
* ``vfredsum``, ``vfredmax`` and ``vfredmin`` become the ALU micro-ops
  ``ALU_FREDSUM``, ``ALU_FREDMAX`` and ``ALU_FREDMIN`` with a reduction
  destination, like ``vredsum.vs``.
* every other one goes to the multiply pipe with op ``{1, fpu_op}``, where
  the ``vs1`` field of ``vfcvt.v`` picks the conversion and names no
  register. ``vfmacc``, ``vfdot2`` and ``vfdot4`` also read ``vd``.

Bit 5 of a multiply-pipe op tells the lanes whether the integer multiplier
or the floating-point unit takes the group. Everything else (the scoreboard
ranges, chaining and the bank rules) treats these micro-ops as it treats the
integer ones of the same pipe.

For example, in ``vle16.v v8`` followed by ``vredmax.vs v24, v8, v8`` the
reduction reads group 0 of ``v8`` in the cycle after the load has written
it, and runs one group behind the load.

.. list-table:: Pipe latencies, from group issue to register-file write
   :header-rows: 1

   * - Pipe
     - Cycles
     - Notes
   * - ALU
     - 3
     - Operand registers, execute, result register, write register. The
       last stage only keeps the delay odd. Compare results go through the
       mask unit's queue instead.
   * - Multiply
     - 7
     - At most one 16x16 multiply per stage. Integer and floating-point
       operations alike.
   * - NLU
     - 9
     - One operand register and ``NLU_LATENCY`` cycles. A 16-bit group
       takes two issue cycles, one per element, and each element is
       written nine cycles after its own issue cycle.
   * - Reduction tree
     - 8 or 9 (large), 7 or 8 (small)
     - Launched two cycles after the last group, then one combining level
       per stage. One cycle more when W1 of bank 0 is already booked for
       the first cycle (see the port rules). Also ``vfredmax.vs`` and
       ``vfredmin.vs``.
   * - FP32 sum tree
     - 34 (large), 26 (small)
     - ``vfredsum.vs``: launched ``FSUM_LAUNCH_DELAY`` (6) cycles after the
       last group, once the lane adders have returned it, then
       ``fsum_tree_latency`` (28 or 20) cycles in the tree. Its write
       cycle is always free (see the port rules), so it has no fallback.

Lanes
~~~~~

Each lane keeps its 64-word slice of the register file in two banks of
flops, and the pipes of the lane share the banks' ports. The sequencer side
decides every cycle which pipe gets which port, and since all lanes run the
same groups, one decision serves every lane.

Register-file banks
~~~~~~~~~~~~~~~~~~~

Word ``w`` of the slice (word ``2N + g`` is group ``g`` of register ``vN``)
sits in bank ``w mod 2`` at row ``w div 2``. Bank 0 therefore holds the
even element groups of every register group and bank 1 the odd ones, and
the row is the register number. A pipe that issues one group per cycle
alternates between the banks, and all operands of one group (``vs2``,
``vs1`` and ``vd`` of group ``g``) are in the same bank.

Each bank has four read ports and two write ports. Every port has a fixed
set of users:

.. list-table:: Bank ports
   :header-rows: 1

   * - Port
     - Users, highest priority first
   * - R0
     - multiply ``vs2``, ALU ``vs2``
   * - R1
     - VLSU index, multiply ``vs1``, ALU ``vs1``
   * - R2
     - multiply ``vd`` (accumulator of ``vmacc``, ``vfmacc`` and the dot
       products), NLU ``vs2``
   * - R3
     - VLSU store data
   * - W0
     - VLSU load data
   * - W1
     - ALU, multiply, NLU and the reduction result, by reservation

The mask register ``v0`` is read through its own wires (row 0 of both
banks) by the mask units and does not use a port.

The port rules are:

* A pipe issues a group only if every read port it needs, in the bank of
  that group, is not wanted in the same cycle by a higher-priority pipe
  that is free to issue. Otherwise it waits a cycle. Free to issue means
  that the scoreboard lets the pipe go, so a pipe that waits for data never
  blocks a port.
* W1 is booked when a group issues. The ALU writes three cycles after issue,
  the multiply pipe seven and the NLU nine, and the reduction result comes
  ``REDUCE_LAUNCH_DELAY + log2(4 * LANES) + 2`` cycles after the last group
  of a reduction (8 in the large build, 7 in the small one) or one cycle
  later, always into bank 0 of lane 0. A ``vfredsum.vs`` books its result
  ``fsum_write_delay(LANES)`` cycles after its last group (34 and 26) or
  one cycle later, in the same way. A group issues only if W1 of its
  bank is free in its
  write cycle. A 16-bit NLU group issues in two cycles, one element at a
  time, and each of the two issues books W1 of the group's bank for its own
  write cycle, so the group holds W1 for two consecutive cycles. Two pipes that would book the same cycle at once (the
  multiply pipe and a reduction in the small build) are ordered NLU,
  multiply, ALU. Compares book nothing (see the mask unit).
* The VLSU asks for R1 in the bank of the index group and for R3 in the
  bank of the data group. The two differ whenever the index width differs
  from SEW. In ``vluxei32.v v8, (a0), v16`` at SEW 8, batch ``k`` reads
  index group ``k`` and data group ``k div 4``.
* W0 belongs to the VLSU, so a load never waits for a write port and its
  commit never has to stall.
* The scoreboard still guarantees that W0 and W1 never write the same bit in
  one cycle.

A dot product at full rate uses R0, R1 and R2 of one bank and W1 of one
bank per cycle. A unit-stride or strided store uses R3 and a load uses W0.
None of the three shares a port with another, so they run together without
waiting, whatever registers they use. An indexed store adds its index read
on R1, which it gets ahead of the dot product when both are in the same
bank.

Conflicts happen between arithmetic pipes. For example, ``vadd.vv`` and
``vmul.vv`` that start in the same cycle both want R0 of bank 0. The ALU
waits one cycle, and from then on the two pipes are in opposite banks
because each moves to the other bank with every group. In the softmax
kernel the only shared port is W1: a ``vwredsum`` result can fall in the
same cycle as an exponential group for bank 0, and one of them then issues
a cycle later.

The write delays are all odd so that two pipes stay apart on W1 as well.
Two streaming pipes in opposite banks use bank ``b`` in cycles of opposite
parity, and with write delays of equal parity their writes to bank ``b``
also fall in cycles of opposite parity. With an ALU delay of 2 against
the multiply pipe's 7, an ALU group in bank ``b`` met the multiply pipe
either on R0 (multiply in bank ``b`` too) or on W1 two cycles later (booked
by the multiply group of bank ``b`` five cycles earlier), so the ALU never
issued while the multiply pipe streamed. ``vrequant.vx v8, v16, a0`` at
LMUL 8 chained into ``vmax.vx v8, v8, x0`` shows the difference. The max
may read group ``g`` eight cycles after the requantize issued it. It loses
one cycle on R0 at its first group and then follows the requantize group
by group, where it used to wait for the end of the requantize.

The reduction result is a single write into bank 0. At a fixed delay it
would meet the multiply pipe's bank-0 writes whenever the last group sits
in one of the two banks (bank 0 in the large build, bank 1 in the small
one), and that reduction would wait until the stream ends. The arbiter
therefore books the cycle after when the result's own cycle is taken, and
the tree then holds the result one cycle longer in a register of its own.
A stream writes bank 0 only every other cycle, so one of the two cycles is
always free. The arbiter tells the tree which cycles are reduction slots
(``o_tree_slot``).

The FP32 sum tree has slots of its own (``o_tree_slot[TREE_FSUM]`` beside
``TREE_INT``), and the arbiter asserts that a cycle belongs to one tree at
most (``p_one_tree_slot``). No other pipe books W1 as far ahead as a
``vfredsum.vs`` result, so the sum always finds its own cycle free at
booking time, and it has no late register. The tree asserts that its
result is written in the booked cycle (``p_result_in_slot``). A later
integer reduction or pipe group that meets the booked cycle takes the
fallback or waits, as it would for any other booking.

One case still waits longer. A 16-bit NLU group books W1 of its bank for
two cycles in a row, so an NLU stream holds each bank for two cycles in
every four, and a pipe that alternates banks beside it issues only every
other cycle. With an LMUL 8 ``vexp.vx`` at SEW 16, sixteen back-to-back
LMUL 1 ``vadd.vv`` or ``vmul.vv`` take 48 cycles instead of 32 on both
builds, and the NLU itself and LMUL 8 loads beside it lose nothing
(``make test-vector``). No target depends on this, because the softmax
kernel puts only reductions and memory instructions beside its NLU passes.

Bank grants and W1 bookings are made by ``fm_vbank_arbiter`` next to the
scoreboard, and its stall joins the scoreboard hazard of each pipe. The
lane asserts that W1 of a bank has at most one writer in a cycle
(``p_one_w1_writer``) and that the pipes never write the same bit in one
cycle.

Datapaths
~~~~~~~~~

The ALU slices a word into four byte, two halfword and one word slice and
picks the result by SEW. It does add, subtract, logic, shifts, min and max,
merge and move, compares and mask logic. Masked-off, tail and pre-``vstart``
elements are never written. The multiply pipe builds a 32x32 product from
four 16x16 partial products in stages 1 to 4 and sums them in stages 5 to
7. Byte operations (``vmul`` at SEW 8 and the dot products) use the four
8x8 products of stage 1. ``vrequant.vx`` forms the exact 48-bit product from
two partial products, shifts in stage 4, rounds in stage 5 and saturates in
stage 6. Operand and stage registers only load with a valid operation, so
idle pipes do not toggle.

Reductions accumulate in four 32-bit registers per lane, one per element
slot of a word, and after the last group the tree combines the
``4 * LANES`` values and the scalar ``vs1[0]`` and writes element 0 of
``vd``. ``vwredsum`` and ``vwredsumu`` extend the elements before
accumulating, so a softmax row of 16-bit exponentials sums to 32 bits.
``vfredmax.vs`` and ``vfredmin.vs`` use the same one-cycle loop and the
same tree, with an FP32 compare and select (``red_fp_min_max``) in place of
the integer one. It reads subnormals as zeros, puts -0 below +0 and drops a
single NaN, and its identity is the canonical NaN, so these two keep the
integer reductions' latency. ``vfredsum.vs`` needs an FP32 add, which does
not fit one cycle, and has its own adders (see below).

Lane floating-point unit
~~~~~~~~~~~~~~~~~~~~~~~~

``fm_vfpu`` sits beside ``fm_vmul`` in the lane's multiply pipe. Both take
the same operand registers (``vs2``, ``vs1`` or the scalar, and the old
``vd``), each gets a valid of its own from bit 5 of the op, and the lane
writes the result of whichever unit has one. Both take ``MUL_STAGES`` (7)
cycles, so the W1 booking, the odd write delay and the chaining of the
multiply pipe stay as they were, and at most one of the two has a result
in any cycle (``p_mul_one_result``).

Inside, three paths each form an exact signed sum by stage 5: a fused
multiply-add path for ``vfadd``, ``vfsub``, ``vfmul``, ``vfmacc`` and both
``vfdot4`` formats, a BF16 path for ``vfdot2``, and a conversion path for
``vfcvt.v``, ``vfmin`` and ``vfmax``. Stage 6 normalizes the selected sum
and stage 7 rounds it to 24 bits and packs it, with the flush below 2^-126
and the overflow to infinity. Special results (NaN, infinities, sums of
zeros with their sign) are decided before stage 5 and bypass the rounding.

.. list-table:: Stages of ``fm_vfpu``
   :header-rows: 1

   * - Stage
     - Fused multiply-add path
     - ``vfdot2`` path
     - Conversion path
   * - 1
     - unpack and flush, special results, low and high 12x12 partial
       products of the significands, or the four exact FP8 products, addend
       distance
     - both 8x8 products, ``vd`` aligned to the low product
     - ``vfmin``, ``vfmax`` and the conversions to FP32 finished, shift
       and exponent field of a narrowing conversion
   * - 2
     - the two middle 12x12 partial products, addend shifted into the
       120-bit window, FP8 products reduced to two rows
     - first step: low product plus ``vd``
     - narrowing: shift, guard and sticky bits
   * - 3
     - three rows to two, low 40-bit piece of the sum
     - first step normalized, distance of the second
     - round to nearest even
   * - 4
     - middle 40-bit piece
     - first step rounded to FP32, flushed or overflowed, aligned to the
       high product
     - code assembled, saturated, signed
   * - 5
     - high 40-bit piece, magnitude
     - second step: high product plus the first step's result
     - int32 magnitude for ``I32_TO_F32``, everything else bypasses
   * - 6
     - normalize (shared)
     - normalize (shared)
     - normalize (shared)
   * - 7
     - round and pack (shared)
     - round and pack (shared)
     - round and pack (shared)

An FP32 operation multiplies the two 24-bit significands as four 12x12
partial products, two in stage 1 and two in stage 2, so each stage holds
about one 16x16 multiply. ``vfadd`` and ``vfsub`` run as ``a * 1.0 + b``,
and ``vfmul`` as ``a * b + (-0)``, so all of them share one datapath. The
long add is the 120-bit sum of the product rows and the aligned addend. It
is split into three 40-bit pieces in stages 3, 4 and 5, each piece formed
with and without a carry-in and selected by the carry of the piece below.
An addend so far above the product that it would leave the window is
clamped at the top, and the product then only contributes a sticky bit.

``vfdot4`` is exact because every FP8 product is. A product of two FP8
codes has at most eight significant bits and is a multiple of 2^-32 (E5M2
subnormals squared), so stage 1 places each product as a fixed-point term
with its LSB, 2^-32, at bit 26 of the window. Stage 2 reduces the four terms
and their complement corrections to two rows by carry-save adds, and from
there the terms follow the same three-row add as an FP32 product. No bit of
a product is dropped, ``vd`` joins as the addend with a sticky bit for any
of its bits below the window, and stage 7 rounds once. When the four
products cancel exactly and ``vd`` is not zero, the result is ``vd`` itself,
because it may lie far below the window. For example, ``vd`` = 2^24 with two
products of 1.0 gives 2^24 + 2, where two FP32 additions would give 2^24.

``vfdot2`` has two fused steps, and the path lays them out so that they fill
the seven stages. The first step (low halves and ``vd``) multiplies in
stage 1, adds in stage 2 in a 56-bit step window, normalizes in stage 3 and
rounds to an FP32 result in stage 4. Stage 4 also aligns that result
against the high product, so the second step adds in stage 5 and uses the
shared normalize and round of stages 6 and 7. The rounded first step keeps
its carry as a 25th bit, so the alignment in stage 4 does not wait for the
rounding to settle the exponent. The first step's result is flushed,
overflowed or made NaN as an FP32 result before the second step sees it.

The narrowing conversions (to BF16, E4M3, E5M2 and int32) have their own
rounding in stages 2 to 4 and never use the shared back end. Stage 1 counts
the exponent field of an FP8 result from the format's minimum, so in stage 4
a rounding carry into the next binade, or a subnormal that rounds up to the
smallest normal, moves the field with one add. A code above the largest
finite value, and an infinity, saturate there. Only ``I32_TO_F32`` passes a
magnitude to stages 6 and 7, because it rounds to 24 bits like the
arithmetic.

Each path owns its register sets 1 to 4 and loads them only for its own
operations, and the registers after stages 5 and 6 load only for a
floating-point group. The unit
runs on the lane's gated multiply clock, so it sits behind ``u_mul_gate``
with ``fm_vmul``. An INT8 kernel clocks the multiply pipe but never loads a
register of ``fm_vfpu``, which therefore holds its values, and ``fm_vmul``
likewise holds during a floating-point kernel. Assertions at the end of each
path check that every set holds while its load is low.

FP32 sum reduction
~~~~~~~~~~~~~~~~~~

``vfredsum.vs`` adds in the fixed order of the specification, and the
hardware is arranged to follow it. At SEW 32 each lane sees one element per
group. The lane sends the element of group ``g`` through a four-stage
pipelined adder (``fm_vfadd``) into accumulator ``g mod 4``, so an
accumulator gets a new element at most every fourth cycle, and its previous
sum is back by then. At full rate the sum of group ``g`` returns in the very
cycle that group ``g + 4`` reads it, and the lane bypasses it. The first
group sets all four accumulators to -0, and an inactive element does not
enter the adder at all.

``fm_vfadd`` orders its operands by magnitude in stage 1, aligns the smaller
one with guard, round and sticky bits in stage 2, adds or subtracts and
counts leading zeros in stage 3, and normalizes, rounds and packs in stage
4. Because the larger magnitude comes first, the difference is never
negative. ``FADD_LATENCY`` is 4, and the stage registers load only with a
valid.

The last group leaves the lane adders ``FADD_LATENCY`` cycles after it
enters them, so the sum is launched into its tree ``FSUM_LAUNCH_DELAY``
(``REDUCE_LAUNCH_DELAY + FADD_LATENCY``, 6) cycles after the last group's
issue instead of two. The tree (``fm_vfreduce``) pairs the ``4 * LANES``
accumulators as the integer tree does, with one ``fm_vfadd`` per level
instead of one adder per node. The first level walks its ``2 * LANES``
pairs from the launch register, one per cycle, each later level keeps the
first result of a pair and adds the second as it arrives, and one more
adder adds ``vs1[0]``. That gives ``2 * LANES + FADD_LATENCY * (log2(4 *
LANES) + 1)`` cycles, 28 in the large build and 20 in the small one, and a
write ``fsum_write_delay`` cycles (34 and 26) after the last group's issue.
Up to ``FSUM_IN_FLIGHT`` (2) sums can be past their last group and not yet
written.

The ALU controller holds back the first group of a reduction in two cases.
Any reduction waits until the last sum of a ``vfredsum.vs`` has left the
lane adders, since it would otherwise overwrite the accumulators that the
adders still return into. A ``vfredsum.vs`` also waits until the tree has
walked the first level of the one before and a context is free. The lane's
ALU clock gate stays open while its adder holds an element
(``fsum_pending_r``), so a pipe that has issued its last group still
returns the sums to the accumulators. The integer reductions,
``vfredmax.vs`` and ``vfredmin.vs`` keep their latency of 8 or 9 cycles,
which the Q7.8 softmax relies on.

For example, with ``LANES`` = 4 and LMUL 8 a ``vfredsum.vs`` has 16 groups.
Lane 0 adds elements 0, 16, 32 and 48 into accumulator 0 and elements 4,
20, 36 and 52 into accumulator 1, and so on. The last group issues in cycle
``t``, the sum is launched into the tree in ``t + 6``, and element 0 of ``vd`` is
written in ``t + 34``, or ``t + 35`` if that cycle was taken.

Mask unit
~~~~~~~~~

Each arithmetic pipe copies ``v0`` (``VLEN`` bits) when a masked instruction
starts and hands each lane the mask bits of its elements. A compare produces
``LANES * 32 / SEW`` bits per group. They are consecutive bits of one word of
the destination, so the mask unit packs them into that word, with a bit
enable, in the cycle after the group issued. The bank of that word does not
follow the group (at SEW 8 in the large build, groups 8 to 15 fill words of
bank 1 and all others words of bank 0), so a compare cannot book W1 at issue
the way element-wise groups do. Booking both banks instead starved compares
beside any pipe that writes every cycle.

The mask unit therefore keeps the packed words in a four-entry queue and
writes the oldest through W1 of its bank in the first cycle that no pipe has
booked that bank, the ALU pipe does not write a group and, for the last word
of a compare, no other ALU completion is reported. The compare completes
when its last word is written. Its destination stays whole in the
scoreboard until then, so no reader or writer of it can slip in between.
The ALU pipe holds its next group while the queue has no room for the
groups already on their way. ``vcpop.m``, ``vfirst.m`` and ``vmv.x.s``
return their scalar on ``o_vdone``. A scalar result is reported one stage
earlier than an element-wise completion, so such an instruction does not
issue right behind the last group of an element-wise one.

Load-store unit
~~~~~~~~~~~~~~~

The VLSU keeps up to five memory instructions in flight, as described
below. Its generator (``fm_vlsu_gen``) works on one of them at a time and
has four stages: read store data and indices from the
lanes (with the scoreboard check), form addresses and byte enables, check
the elements and cut the batch at the first fault, and offer the batch to
the port queues. The check has a stage of its own because the PMP compares
and the stall that a full queue raises would not fit in one cycle together.
For the same reason the PMP registers are copied into the generator one
cycle behind the CSRs, with the NAPOT masks already worked out. Each batch
goes as one request per lane to that lane's port (``fm_vlsu_port``), and
the lanes issue independently, so a bank conflict on one lane does not hold
up the others. Each port holds five entries (a request register and a
four-entry queue behind it), so a lane can fall four batches behind the
others before its full queue holds the generator.

* A unit-stride access that the core did not serialize cannot fault and
  lies in the local shared memory. We move it as whole words: batch ``k``
  fetches ``LANES`` consecutive words, and bytes are realigned across lanes
  with the neighbouring word when the base is not word aligned. Such an
  access takes ``ceil((base mod 4 + bytes) / (4 x LANES))`` batches, so a
  misaligned one can take one batch more than it has groups.
* Every other access (strided, indexed, and every serialized one) moves one
  element per lane per batch: batch ``k`` holds elements ``k * LANES`` to
  ``k * LANES + LANES - 1``. An element outside the local shared memory goes
  to the network interface as a single-word request tagged with its element
  index.

Responses land in eight batch rows (``fm_vlsu_commit``), by port for shared
memory and by tag for the network interface, and rows are committed in
order. Without conflicts a row is taken for five cycles, from the push of
its batch to the cycle in which the next batch can take it again, so eight
rows let the generator push a batch in every cycle and leave room for a
lane that lags by three batches. A load is written to the register file only at commit, so chaining
sees nothing but a completed prefix, and an error stops the commit at the
first failing element. The register-file write and the matching write front
leave the commit logic through one register, so they reach the lanes and the
scoreboard in the same cycle, one cycle after the commit. Each row also
keeps the active bytes of its group, which the word-mode writes use instead
of working them out again from the mask.

Lane ports
~~~~~~~~~~

The VLSU drives every bank request from a register, so the crossbar's
arbitration sees only flops at its ports, and no queue or order logic of the
VLSU reaches another requester in the same cycle. Each lane port has a
request register that drives ``o_tcdm_req_valid``
and ``o_tcdm_req`` and nothing else, with a four-entry queue behind it. The
network port has the same register, loaded from the lane queue heads in
round-robin order. Everything that decides whether a request may go is done
before the register: the route, alignment, map and PMP checks in stage 3,
the order between instructions by the entry rules below, and the order
inside a serialized store at the queue head.

.. list-table:: One batch issued by stage 1 in cycle ``s``, no stalls
   :header-rows: 1

   * - Cycle
     - Step
   * - ``s``
     - Stage 1: scoreboard query, store data and index read
   * - ``s + 1``
     - Stage 2: addresses, byte enables, aligned store data
   * - ``s + 2``
     - Stage 3: element checks, cut at the first fault
   * - ``s + 3``
     - Stage 4: the batch is pushed when every lane with an element has
       queue room and a row is free. A lane's entry goes straight into its
       request register when its queue is empty, its register is empty or
       granted in this cycle, and the instruction is not serialized.
       Otherwise it goes into the queue.
   * - ``s + 4``
     - The register requests. A granted register loads the next entry at
       the same edge, from the queue head or straight from stage 4, so the
       lane requests again in ``s + 5``.
   * - ``s + 6``
     - Response, recorded in the batch's row
   * - ``s + 7``
     - Commit of the row, register-file write and write front one cycle
       later

Queue room is the queue's own count, so a grant never reaches the stall
of stage 4, stage 1 or the scoreboard query. A register that is not granted
keeps its entry, and nothing replaces it. Only an abort clears it, together
with the queues. An abort comes with the commit of the row that holds the
first error of a serialized instruction, so every element before the
failing one has committed by then and a register can only hold a later one.
Because the bypass from stage 4 is as fast as the old queue head, the
request register adds no cycle to a plain access. A serialized access goes
through the queue and loses one cycle per element.

Memory instructions in flight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An instruction leaves the generator's first stage when it has issued its
last batch. It then drains: its last batches pass the later generator
stages, its requests wait in the queues, its responses land in the rows and
its rows commit. While it drains, the next memory instruction can enter the
generator, so the VLSU holds one generating instruction and up to four
draining ones. The eight response rows are shared, every row records the
instruction it belongs to, and rows commit in order, which is program order. ``o_vdone`` and ``o_vmem_retire`` therefore
also come in program order.

A younger instruction Y enters the generator while older ones drain unless
one of these holds for an older X still in the unit:

* X or Y is serialized. Y then waits until X is done. Only a serialized
  instruction can fault or go to the network, and every indexed access is
  serialized, so faults, remote responses and ``vsoxei`` never share the
  VLSU with another instruction.
* At least one of X and Y is a store and their word ranges overlap. Y then
  waits until every request of X has been granted. The RTL waits until no
  generator stage, port queue, request register or the network register
  holds an entry at all, which covers every entry of X.
* Y is masked. It then waits until the generator holds no batch at all,
  because stage 2 of the generator reads the one copy of ``v0`` that Y
  loads.

Two loads never wait for each other. The word range of a unit-stride access
runs from the word of its element ``vstart`` to the word of its last byte.
For a strided access the VLSU forms ``(vl - 1) * stride`` in its decode
stage and takes the lower and upper end according to the sign of the
stride, from element 0 rather than element ``vstart``, which can only widen
the range. A fast-path range lies in the local shared memory, as the core
checked, so the VLSU works with offsets inside the shared memory (17 bits in
the large build and 15 in the small one) and forms the product as one
multiply of that width by 9 bits, modulo the shared-memory size. Such a
range never wraps.

The rule is enough because each lane's queue keeps its own requests in
order, and a bank performs the requests it grants in the order it grants
them. What can go wrong is only across lanes. Take ``vse32.v v16, (a0)``
followed by ``vle32.v v8, (a0+4)`` with ``vl`` = 16. Lane 0's store request
for ``a0+4`` may still be waiting for a busy bank when lane 1 would fetch
the same word for the load, so the load waits until the store's last
request is granted. With ``vle32.v v8, (a0+64)`` instead the ranges are
disjoint and the load is generated right behind the store.

Ordering against the rest of the hart is unchanged. The sequencer holds a
vector memory instruction while an older scalar store is unacknowledged.
FENCE waits in the core until the core's table of vector memory ranges is
empty, that is until every vector memory instruction of the hart has
retired, and until no posted store is outstanding. It also waits for the
issue queue and the vector unit to go idle. An empty VLSU alone would not
do. In ``sw`` to DRAM, ``vse32.v`` to the local shared memory, ``fence``,
the sequencer holds the ``vse32.v`` until the posted store is acknowledged,
and in the cycle after the acknowledge the VLSU is still empty while the
store has not been sent.

A trap stays precise because a faulting instruction is serialized and
therefore alone in the VLSU. No younger memory instruction has sent a
request when the fault is found, and the core issues nothing after a
serialized instruction until it is reported. A younger fast-path
instruction can only ever be behind an older fast-path one, and those
cannot fault.

The register-file side needs nothing new. The scoreboard orders X and Y
where they share a register, and each instruction moves its own write front
as its rows commit.

In the RTL, ``fm_vlsu`` keeps five instruction slots in a ring, which
instructions take in turn. Stage 1 of the generator works on the youngest
slot and the drain side completes the oldest. Stages 2 to 4 carry the slot
of their batch and read that slot's fields, so they can still hold batches
of draining instructions while stage 1 works on the next one. An
instruction is handed from the generator to the drain side in the cycle
after stage 1 has issued its last batch, once the next slot is free, and the
next one can start in the same cycle. The oldest slot is done when it has
left stage 1 and no generator stage and no row holds a batch of it. Its id
is copied for ``o_vdone`` at that edge, and a start in the next cycle can
take the slot. A two-batch load keeps its slot for ten cycles, from its
start in cycle ``f`` to the done decision in ``f + 9``, so five slots let
such loads start every other cycle and a run of LMUL 1 loads requests
without a hole. With two slots the third of three LMUL 1 loads waited 6
cycles. Before it starts, an instruction waits in a
decode register, where its derived fields (batch range, element count,
realignment offset) and its word range are registered. The overlap check
then compares registered ranges only. An instruction that finds the unit
empty and the decode register free starts straight from the input queue,
because it has nothing to check against. Its own range is worked out in the
cycle after the start. A younger store, or a load behind a store, checks
it only once it is valid.

A start normally spends one cycle in the init state, in which stage 1 forms
the register words of the first batch. That would leave a hole of one cycle
between two long loads, so a plain instruction waiting in the decode
register skips it. The decode register also keeps the register words of its
first batch, and in the start cycle stage 1 takes them and the decode
register's fields in place of its own registers, so the first batch can
issue right after the previous instruction's last one. This follow start
needs a permission (``follow_ok_r``) that is registered, so that the select
in front of the scoreboard query is driven almost from flops. The
permission is worked out from the instructions that the decode register and
stage 1 will hold in the next cycle: a running instruction in stage 1 that
is neither masked nor serialized, one of the same kind in the decode
register, and for every instruction in the unit either both loads or
disjoint ranges. Any start or load of the
decode register clears it for a cycle, because it then describes a pair that
no longer exists. Every other start (into an idle generator, after a masked
instruction, or behind an overlapping store) keeps the init cycle, because
its conditions are too deep to put in front of the query.

The address accumulators of stage 2 belong to the instruction in stage 2,
so they load when stage 1 issues the first batch of the next instruction,
not at its start. Issue implies that the pipeline does not stall, so a
batch of the older instruction in stage 2 moves on in the same cycle and the
load simply takes the place of its step.

The response rows form a ring. A batch takes the next row when it enters
the queues, and rows commit from the oldest one, so the rows of Y simply
commit after those of X. Each row keeps its slot and batch number, and the
commit logic reads the instruction fields of the row's slot. A serialized
instruction starts with the ring at row 0, so that the element tag of a
network response still names its row. An abort frees every row and moves
the allocation pointer back to the commit row, so the next instruction
takes its first row exactly where the commit logic looks next, whether it
is serialized or not. The last group of an unaligned
word-mode load is written in a cycle of its own after its last row, and no
row commits in that cycle. An instruction is done once it is on the drain
side and neither a row nor a generator stage holds a batch of its slot.

Each lane queue entry carries its direction, its slot and whether its
instruction is serialized, because entries of loads and stores of several
instructions can sit in the queues together. The port takes its order rules
from the entries.

.. list-table:: Assertions of the load-store unit
   :header-rows: 1

   * - Property
     - Module
     - What it checks
   * - ``p_slot_ring``, ``p_start_free``
     - ``fm_vlsu``
     - The live slots run from the oldest to the youngest without a gap,
       stage 1 holds the youngest, and a start goes only into a free
       generator
   * - ``p_serial_alone``
     - ``fm_vlsu``
     - A serialized instruction never shares the unit
   * - ``p_commit_in_order``
     - ``fm_vlsu``
     - A row of the younger instruction commits only when the older one has
       no row left
   * - ``p_follow_handover``
     - ``fm_vlsu``
     - A follow start comes only with the handover of a running unmasked
       instruction, and its own instruction is unmasked
   * - ``p_masked_start_idle``
     - ``fm_vlsu``
     - A masked instruction starts only into an empty generator
   * - ``p_no_request_over_older_store``
     - ``fm_vlsu_port``
     - No granted lane request goes to a word that an entry of another
       instruction in any queue or request register still covers, unless
       both are loads
   * - ``p_serial_store_order``, ``p_serial_store_oldest``
     - ``fm_vlsu_port``
     - A serialized store has one element in flight, older than every
       queued one, and none while a network request is outstanding
   * - ``p_align_empty``
     - ``fm_vlsu_commit``
     - The ring is empty when a serialized instruction resets it
   * - ``p_ring_pointers``
     - ``fm_vlsu_commit``
     - The taken rows run from the commit row to the allocation row, also
       after an abort

``make test-vector`` covers the rules with pairs of memory instructions
checked against the model, once under 40% bank stalls and once with held
lanes, where the testbench withholds grants from one lane for 4 to 24
cycles so that the other lanes run ahead. The pairs meet on the same words
(store then load, load then store, store then store), meet only in the
last word of one and the first word of the other, lie in neighbouring words
without meeting, are unaligned byte accesses that share one byte or only one
word, use a negative or zero stride against a unit-stride access, or start
at a nonzero ``vstart`` with the other access on either side of element
``vstart``. Four more cases let a serialized access fault (misaligned
strided load and store, a load past a PMP region, a store to a read-only
region) with a younger memory instruction already queued in the unit. When
the fault is reported, the testbench compares registers and memory with the
model, which has run only the older instruction, and then lets the younger
one finish.

.. list-table:: Loads behind stores, first request to last retirement, no bank stalls (``make test-vector``, large build, seeds 1 and 2)
   :header-rows: 1

   * - Case
     - One instruction at a time (earlier RTL, same testbench)
     - Two in flight (earlier RTL)
     - Five in flight
   * - LMUL 8 store, then a load of a disjoint range
     - 53 cycles
     - 37 cycles
     - 37 cycles
   * - Four LMUL 1 stores, each followed by a load of a disjoint range
     - 91 cycles
     - 41 cycles
     - 27 cycles

With four rows, two-entry queues and an init cycle at every start, the two
cases took 48 and 56 cycles.

In a serialized instruction the generator checks every active element
(alignment, address map, PMP) and cuts the batch at the first faulting one,
so nothing after it is sent. An error response counts as a fault of its
element. A serialized store sends one element at a time in element order:
an element moves into its register only when it is the oldest queue head,
every lane register is empty or granted in that cycle, the network
register is empty, no network response is outstanding and no error has
arrived. Nothing after a remote element is therefore sent before its
response, and ``vsoxei`` elements are granted in order even when their
indices are equal. A rule that only compared a local element with the
remote elements at the queue heads was not enough. With lane 1 holding
local element 1 on a busy bank and remote element 5 queued behind it, lane
2 could send element 6, and an error on element 5 left element 6 written.

Once an error has arrived, a serialized store sends nothing more, so the
later lanes of the failing row never arrive. The commit therefore takes the
row of the first error of a serialized instruction as soon as every lane
below the failing one has arrived, and the abort clears the rest. For a
serialized load the later lanes may still be in flight, and the abort waits
for them before ``o_vdone``.

A serialized indexed load whose destination overlaps its index register
keeps one batch in flight at a time. Take ``vluxei32.v v8, (a0), v8`` where
element 2 gets an error response late. Element 5 is in a later batch, so it
has not even been sent when the error arrives, and nothing past element 1
has been written. The restart with ``vstart`` = 2 therefore still finds the
indices of elements 2 and up in ``v8`` and loads what an undisturbed load
would have loaded.

The VLSU also drives ``o_trace_vstore``, one ``store_trace_t`` record per
lane, for the lockstep checker of the top-level harness. A record is valid
in exactly the cycle in which the shared memory or the network interface
accepts a store request of that lane, and carries the word address, byte
enables and data of the request. A remote element is reported in lane
(element mod ``LANES``). Synthesis may leave the output unconnected, and
``i_hart_id`` is there only to label the records.

``o_vmem_retire`` pulses once per memory instruction, in program order, when
its last response has been committed. ``o_idle`` is high when the decode
register and the scoreboard are empty and no report is pending, which
covers every queue and pipe.

Decisions for the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``o_vdone`` is registered and comes one cycle after the instruction
  completes.
* Lane and network requests carry a word-aligned address, byte enables and
  data in their byte lanes. The ``hart`` field of a lane request is the
  core index.
* Elements of one unit-stride or strided store that write the same byte (a
  zero stride, for example) are written in a free order, as for
  ``vsuxei``.
* An error response to an access the core did not serialize is not
  reported. The fast path cannot receive one by construction.
* A reduction with ``vl`` = 0 writes nothing, and ``vmv.s.x`` writes only
  when ``vstart`` < ``vl``. ``vmv.x.s`` ignores ``vl`` and ``vstart``.

Area
~~~~

The figures of this section were taken before the floating-point units were
added, so ``fm_vfpu``, ``fm_vfadd``, ``fm_vfreduce`` and the NLU's front and
back ends are not in them.

A vector unit of the large build maps to 405,226 ASAP7 cells, about nine times
the 45,627 of the scalar core beside it (``make synth SYN_TOP=fm_core``). The
table splits them by submodule, as ``make synth SYN_TOP=fm_vector
SYN_HIERARCHICAL=1`` reports them before placement (the run keeps the
hierarchy, so no logic is shared across these boundaries). Each lane holds its
2 Kib register-file slice in flops, which is why the lanes take most of the
area.

.. list-table::
   :header-rows: 1

   * - Submodule
     - Cells
     - Worst setup slack, slow corner
   * - Four lanes, without their NLU and multiply pipes (register-file banks, ALU elements, clock gates)
     - 168,748
     - +451.3 ps
   * - Four lane multiply pipes
     - 65,656
     - +981.2 ps
   * - Four lane NLUs
     - 45,868
     - +1109.1 ps
   * - Load-store unit
     - 58,040
     - +492.7 ps
   * - ALU controller with the mask unit and the reduction tree
     - 27,069
     - +627.3 ps
   * - Scoreboard
     - 15,770
     - +251.4 ps
   * - NLU controller
     - 11,114
     - +777.5 ps
   * - Multiply controller
     - 10,057
     - +786.2 ps
   * - Sequencer, without the scoreboard
     - 2,463
     - +870.1 ps
   * - Bank arbiter
     - 313
     - +963.3 ps
   * - Top-level glue
     - 128
     - +1579.8 ps

The worst path of the unit runs from the multiply controller's group
counter through the scoreboard query and its hazard check, the bank
arbiter and the ALU pipe's issue into the scoreboard's pending bits
(+251.4 ps). The load-store unit's own follow-start select, which led
before with +219.4 ps from its drain state, now starts from registers
only (the permission and the free flag of the next slot). The lane
request outputs leave the request registers, and their only other input
is the reset term. The five instruction slots and the request registers
added about 4,900 cells to the load-store unit.

Verification
~~~~~~~~~~~~

``make test-vector`` builds the testbench in ``dv/tb/vector`` for both
builds and runs it on fixed seeds, with every flop randomized at time zero
and assertions on. The reference model is written from the RVV
specification and the interface specification and calls ``fm_nlu_op``
through DPI-C for the NLU instructions. The shared-memory model grants one
request per bank per cycle with random stalls and answers two cycles later,
and the network model answers after 3 to 40 cycles in random order and
returns errors in one DRAM window.

The sequences are a sweep of every instruction kind at every SEW and LMUL,
masked and unmasked, with and without ``vstart``; random sequences on a few
registers so that every pipe feeds every other; stores and overlapping loads
under 60% bank stalls; strided accesses that hit one bank from every lane;
ordered indexed stores with equal indices; serialized faults (misaligned
middle element, wrapping stride, error window, unmapped address, PMP in user
mode) and remote random traffic; compares whose mask destination is a
source register or ``v0``; an indexed load over its own indices with a late
error at element 2, restarted from ``vstart`` = 2 and compared with what an
undisturbed load gives (16-bit and 32-bit data, ordered and unordered); back-to-back dot products; the softmax
sequence on three rows; 64 dot products beside LMUL=4 loads and stores, none
of which may wait for a bank port and which must issue within 130 cycles; an
ALU instruction and a reduction beside back-to-back dot products and a
requantize chained into ``vmax``, each allowed to lose one cycle; 16-bit NLU instructions with
multiply and ALU instructions that become ready 0 to 9 cycles after the
first NLU group; indexed loads and stores whose index width differs from SEW
beside ``vmul.vv`` and ``vadd.vv``; compares at every SEW and LMUL beside
dot products and an NLU stream; a reset in the middle of traffic
followed by a load in the first cycle after it; and an LMUL 8 ``vexp.vx``
at SEW 16 beside sixteen back-to-back ``vadd.vv`` or ``vmul.vv`` at LMUL 1
and beside two LMUL 8 ``vle32.v``, each stream also run alone. The
floating-point cases that follow these are described in the Verification
document, under Floating-point checks.

Three directed runs follow the full one on each build and seed. In
``masked_hold`` a masked access whose last batch is held by one lane's
stalled bank is followed at once by a masked access with the inverse mask
(design review R-17). In ``short_load_run`` eight LMUL 1 ``vle32.v`` to
disjoint ranges with every bank free must request in 16 consecutive
cycles. In ``serial_store_fault`` serialized loads and stores meet an
error response in every lane position, and indexed stores hold an earlier
local element on a busy bank ahead of a faulting remote one (R-22 and
R-23). A failing check that names
itself, such as ``dot_memory_rate``, counts as a known issue when the
known-failures list has a line ``vector BUILD NAME reason`` for it. A monitor checks every cycle that
``o_trace_vstore`` holds exactly the store requests that the two port
models accept. Assertions in the lanes check that a pipe is valid
only for a group issued in the cycle before (a pipe that comes out of reset
valid would otherwise push one stray group through its stages), that the
operand and stage registers of idle pipes hold their value, that each bank
has at most one arithmetic writer per cycle, and that every such write falls
in a cycle booked for it.

.. list-table:: Measured results (``make test-vector``, seeds 1 and 2)
   :header-rows: 1

   * - Measurement
     - Large build (4 lanes)
     - Small build (2 lanes)
   * - Dot products, 64 x ``vdot4.vv`` at LMUL=1
     - 128 cycles, 16 INT8 MACs per cycle
     - 128 cycles, 8 INT8 MACs per cycle
   * - Dot products, 64 x ``vdot4.vv`` beside LMUL=4 loads and stores
       (check: at most 130 cycles)
     - 128 cycles, no bank-port wait
     - 128 cycles, no bank-port wait
   * - ``vadd.vv`` at LMUL 1 to 8 beside 16 back-to-back ``vdot4.vv``
     - at most one cycle lost, dot products stay back to back
     - the same
   * - ``vrequant.vx`` at LMUL 8 chained into ``vmax.vx``
     - max in cycles 9 to 24 of the requantize's 0 to 15
     - the same
   * - ``vredsum.vs`` at LMUL 1 to 4 beside 16 back-to-back ``vdot4.vv``,
       last group in either bank
     - at most one cycle lost
     - the same
   * - ``vmslt.vv`` at LMUL 8 beside 16 back-to-back ``vdot4.vv``
     - 16 groups in 16 cycles while the dot products run
     - the same
   * - 16 x ``vadd.vv`` or ``vmul.vv`` at LMUL 1 beside an LMUL 8
       ``vexp.vx`` at SEW 16 (check: at least every other cycle)
     - 48 cycles instead of 32 alone, 16 to 18 groups in the NLU's 32 cycles
     - the same
   * - Two LMUL 8 ``vle32.v`` beside the same ``vexp.vx`` (check: at
       most one cycle lost)
     - no cycle lost, and the NLU issues back to back beside every stream
     - the same
   * - Softmax of a 256-element Q7.8 row, first load to last store
     - 229 cycles (target 256)
     - 461 cycles (no target)

Dot products beside memory instructions took 212 cycles while the
scoreboard's eight entries retired in program order. A load held the oldest
entry for about 20 cycles, dispatch stopped seven instructions later and
the multiply pipe ran dry. Entries are now freed out of order and there are
twelve of them, and with two memory instructions in flight a load or store
no longer waits long for room in its port queue, so the dot products run
back to back beside them on both builds. The banks cost the small build's
softmax three cycles (488 before them). Two memory instructions in flight
took the softmax from 237 to 232 cycles and from 491 to 477 in the small
build, and the full request rate of the load-store unit to 229 and 461.
The figures of this table and the kernel totals below (250 cycles for the
softmax row, 88.0% for the GEMM) are those of the last runs of
``make test-vector`` and ``make test-top`` before the floating-point units
were added. The two
profiles below were taken before the lane requests were registered and the
load-store unit took five instructions, and have not been taken again.

Kernels and the targets
~~~~~~~~~~~~~~~~~~~~~~~

Each of the two performance targets of the specification is limited by
one pipe: the multiply pipe for the GEMM and the NLU for softmax. The
kernels of the top-level tests (``gemm.S`` and ``softmax.S`` in
``dv/tests/cases/top``) are written to keep that pipe busy, and the cycle
profile of the harness (see the Verification document, Kernel figures)
shows where the other cycles go.

A core's share of the 64x64x64 GEMM is 4,096 cycles of dot products at 16
MACs per cycle. We work in blocks of four rows by 32 columns at LMUL 4
with one accumulator per row. For each group of four k the loop loads B
once with ``vle32.v`` and issues four ``vdot4.vx``, each with the A word of
its row from a scalar load. A dot product takes its scalar when it enters
the issue queue, so the load of the next group's word into the same
register can follow it at once. A block then adds four ``vrequant.vx`` and
three ``vmacc.vx`` for the packing (r0 + (r1 + (r2 + r3 << 8) << 8) << 8),
so the multiply pipe has 512 + 56 cycles of work per block, which bounds
the kernel at 90% of peak.

LMUL 4 is chosen for two reasons. An instruction of eight groups covers
the eight cycles from a group's issue to the first cycle a dependent
instruction may read it, so the packing chain runs without a bubble, where
at LMUL 2 each dependent step lost four cycles. And the loop over two
groups of k is 88 bytes, which together with the four words that fetch
runs ahead stays within the four lines of the L0. An earlier kernel with
eight rows at LMUL 2 had a 152-byte loop, missed the L0 on every line of
every pass, and reached 71.4% of peak. Each accumulator is cleared right
after the packing has read it, and the row whose chain is longest (row 0,
which also gets the bias and the XOR) is the last one the next block adds
to.

Two effects outside the vector unit cost the most before they were
removed. The first block ran its code cold, with instruction-cache
refills from DRAM inside the measured window (about 460 cycles on seed 1
and 1,200 on seed 3), so core 0 now goes once through the code of one
block with ``vl`` = 0 while the DMA brings A and B in. That pass takes
about 740 cycles, most of them refills, and the whole kernel with its DMA
pays for the part that outlasts the DMA. And the programs kept their
``mcycle`` records in DRAM. A scalar store to DRAM stays posted until its
write response, the sequencer holds a vector memory instruction behind it,
and a ``fence`` waits for it, so the records now stay in shared memory
until the last window is over. With the present softmax program but its
records written to DRAM between rows, the first ``vle16.v`` of the warm
row waits in the sequencer for the previous row's record store for 12, 79
and 209 cycles on seeds 1 to 3 (``store-wait`` in the profile). The
earlier program wrote its records the same way, which explains why its
figures (253, 322 and 387 cycles) depended on the seed.

.. list-table:: GEMM cycles per block, slowest core (``gemm_target``, seed 1)
   :header-rows: 1

   * - Class
     - Multiply pipe
     - Sequencer
   * - Busy (group issued, or dispatch)
     - 568.0
     - 94.6
   * - Read-after-write
     - 0.0
     -
   * - Queue of the multiply pipe full
     -
     - 456.6
   * - Queue of the ALU full
     -
     - 20.5
   * - Waiting for scalar stores
     -
     - 0.9
   * - Empty
     - 12.2
     - 7.6
   * - Clock gated
     - 1.6
     - 1.6
   * - Total
     - 581.8
     - 581.8

The multiply pipe is idle for 111 of the 4,655 cycles: at the start, before
the first B and A words have arrived, at each block boundary, where the
clears and the bias wait in the ALU's queue so that the sequencer cannot
hand out the next block's first dot product, and at the end, while the
last packing and store drain. With four response rows and an init cycle
at every memory start it was idle for 126 of 4,670 cycles. The kernel
reaches 88.0% of peak on seeds 1 to 3.

Softmax of a 256-element row needs 128 NLU cycles: ``vexp.vx`` and
``vrecmul.vx`` over two LMUL 8 groups of 128 16-bit elements each, at four
elements per cycle. The rest of the 250 cycles is the critical path
around them, as a cycle trace of the row shows (``+profile_trace``).

.. list-table:: Softmax warm row, core 0 alone (``softmax_target``, seed 1)
   :header-rows: 1

   * - Step
     - Cycles
   * - Two ``vle16.v`` and the maximum, to ``vmv.x.s`` in the core
     - 65
   * - ``vexp.vx`` issued
     - 7
   * - Exponentials in the NLU
     - 64
   * - Last sum group, reduction tree and ``vmv.x.s``
     - 21
   * - ``vrecmul.vx`` issued
     - 7
   * - Reciprocal multiplies in the NLU
     - 64
   * - Last store and ``fence``
     - 22

The two loads request in 32 consecutive cycles, one batch per cycle, from
the 10th cycle of the row on. They took 48 cycles while the load-store unit
had four response rows and an init cycle at every start. The maximum uses
two chained ``vredmax.vs``, because the first one then runs beside the
second load, which saves about 16 cycles against a ``vmax.vv`` followed by
one reduction. The second reduction now waits 8 cycles for the first one's
result from the reduction tree, so the faster loads shorten the maximum by
only two cycles. The row loop is 106 bytes and sits in four aligned lines, so
the second row of a pair fetches nothing. With every core on its own row
at once, rows are placed eight banks apart, and every core takes 250
cycles. The figures do not change over seeds 1 to 5.

Mesh, network interface and memory tile
---------------------------------------

Router
~~~~~~

Every router (``fm_router``) has five ports and four input buffers per port,
one per VC. A buffer holds four flits. We allocate a flit in the cycle it
arrives: when its VC buffer is empty, the flit is offered to the allocator
straight from the link while it is written into the buffer. Route
computation, VC allocation and switch allocation all happen in that first
cycle. In the second cycle the granted slot is read through the crossbar into
the output register, which drives the link, and the credit for that slot goes
back upstream from a register. A flit therefore spends two cycles in each
router.

Routing is XY. X is compared first, then Y (y grows southwards, so
router (0,1) is south of (0,0)), and a packet for the memory tile at (0,0)
leaves router (0,0) through its west port. Because a packet never changes its
virtual network or VC class, the output VC is fixed by the input VC, and VC
allocation only has to decide whether that output VC is free. A head flit may
request an output only while no other packet holds the output VC, and it
takes the VC unless it is also the tail. Body flits already own their VC.
A VC requests its output when it has a flit, that flit may take the output
VC, and the output VC has a credit.

Switch allocation is separable, input first (``fm_router_allocator``). Each
input port offers one of its requesting VCs, picked by a round-robin arbiter
over its four VCs, and each output grants one of the ports that offer to it,
again round-robin. The grant goes to the VC that the port offered. An input
port therefore sends at most one flit per cycle, which is also the most its
link can bring in.

An offer that loses is held. In the next cycle the port offers the same VC
again, for as long as that VC keeps requesting, and the port's pointer stays
where it is. When the held VC no longer requests, because its output VC ran
out of credits or another head took it, the port offers another VC in that
same cycle. So a request VC that cannot move never keeps a response VC of
its port waiting. The hold matters for fairness as well. Without it, a
response VC that requests in every cycle can lose for ever to a request VC
of its own port that requests only every other cycle, whenever the
response's output happens to favour another port in exactly the cycles the
response is offered. With the hold, a VC that keeps requesting is granted
within 20 cycles: at most three other offers of its port come first, and an
output grants a port that keeps offering within five cycles. The proof
``formal-fm_router_allocator_wait`` of ``make formal`` shows the bound for any
requests, and its cover run reaches a wait of 19 cycles. The cost is
that the VCs of one port wait for each other, up to four cycles per flit at
an output with five sources, where the old allocator with one arbiter of
twenty inputs per output let them pass. The responses still drain, because
every requesting VC is granted within the bound, whatever the other network
does.

The credit loop is four cycles: grant, output register, downstream grant,
credit register. Four slots per VC therefore let one packet stream run at one
flit per cycle, which the testbench measures over two hops.

The router clocks itself through ``fm_clock_gate``. The enable is high while
a flit is buffered or in the traversal stage or output register, a credit is
waiting to go back, a flit or a credit is on an input link, or an output VC is
still owed credits. Reset forces it on. ``o_busy`` is the same signal without
the reset term. The link-credit term alone already catches every returning
credit. The owed-credit term is a second guard against a lost credit, and its
cost is that a router stays clocked while a neighbour holds one of its flits.

Router buffers and switch
~~~~~~~~~~~~~~~~~~~~~~~~~

Each input VC of ``fm_router`` is a ring of ``VC_DEPTH`` entries with one-hot
read and write pointers. The read pointer names the oldest flit. A granted
flit stays in its entry through the traversal cycle, which is exactly the
cycle in which the credit return bit of its VC is set, so that bit moves the
read pointer. While it is set, allocation looks at the entry after the read
pointer. At most one VC of a port is in traversal, so in the second cycle
each input port reads the oldest entry of that VC onto a switch bus of its
own, a one-hot AND-OR over its sixteen entries selected by the credit return
bit and the read pointer. Each output register then takes one of these five
port buses, selected by the registered one-hot port grant. Only the turns
that XY routing can produce are wired into the switch and the output
arbiters:

.. list-table:: Switch inputs per output
   :header-rows: 1

   * - Output
     - Input ports
   * - North
     - East, South, West, Local
   * - East
     - West, Local
   * - South
     - North, East, West, Local
   * - West
     - North, East, South, West, Local
   * - Local
     - North, East, South, West, Local

A flit that arrives on a Y port has finished its X hops, so it can only go
straight on, to the local port, or to a memory tile on the west port (the
south-to-west turn at router (0,0)). West to west is the turnaround of a
system bus access to the memory tile itself. An assertion checks every head
flit against this table.

Every buffer entry is written through its own ``fm_clock_gate``, whose enable
is the write enable of that entry. A hold multiplexer would cost two cells per
bit, which was more than half of the router. With the test enable high
every entry gate is open, so every entry loads the link flit and the
buffer no longer works as a queue. Test mode is for scan only. The data of
each output register has a gate of its own, opened by the traversal valid.
That one does take ``i_test_en``, since the output data only matters while
its valid bit is set. The whole router still sits behind its own gate as
before.

Links
~~~~~

The network interface and the memory tile connect to their router through two
link halves that follow the router's link rules. ``fm_link_rx`` has one
four-flit FIFO per VC and returns a credit on every pop. In the NI each entry
of these FIFOs is written through its own ``fm_clock_gate`` (``fm_gated_fifo``),
see Clock gating. The memory tile keeps plain FIFOs. ``fm_link_tx`` keeps
a credit counter per VC and picks one VC per cycle in round-robin order. Each
VC source must present whole packets in order. Flits of different VCs may
interleave.

.. list-table:: VC use
   :header-rows: 1

   * - VC index
     - Network, class
     - Carries
   * - 0
     - requests, bulk
     - refill and DMA burst requests, burst write data
   * - 1
     - requests, word
     - core, vector unit and system bus word accesses
   * - 2
     - responses, bulk
     - burst read data, burst write responses
   * - 3
     - responses, word
     - word responses

Packet rules
~~~~~~~~~~~~

These are rules the interface specification does not state yet.

* A burst request (VC 0) has ``addr`` on a 16-byte boundary (bits 3:0 are
  ignored). ``first_mask`` and ``last_mask`` are word enables of the first
  and last beat. With one beat the enables are ``first_mask & last_mask``.
  Read bursts read whole beats.
* A burst must not cross a 4 KiB boundary or the end of its target. If it
  does, it is answered with an error.
* A burst read is answered with a ``READ_RSP`` head and one data flit per
  beat, also when it fails. A failed beat is poisoned.
* A burst write is answered with one single-flit ``WRITE_RSP``, or
  ``ERROR_RSP`` if any beat failed.
* A word access is answered with one single-flit ``READ_RSP`` (reads and
  AMOs), ``WRITE_RSP`` or ``ERROR_RSP``.
* A data flit with ``poison`` set carries no data. In a write it writes
  nothing (and goes to AXI with every strobe low), and in a read response the
  requester gets that beat with ``err`` set.
* Responses copy ``requester``, ``unit``, ``epoch``, ``tag``, ``beats_m1`` and
  ``addr`` from the request.
* The NI sends accesses to shared memory of an existing cluster to that
  cluster and everything else to the memory tile, which answers any address
  it does not serve with an error. AMOs and remote LR/SC are answered with an
  error.

Network interface
~~~~~~~~~~~~~~~~~

The requester side (``fm_ni_requester``) arbitrates the word ports of the
cores and vector units round-robin onto VC 1, and refills and DMA bursts onto
VC 0. A DMA write sends its head when the request is accepted and then takes
the write data beats. Responses go straight to their requester, which has no
ready signal, so the response VCs drain one flit per cycle each. Nothing
needs to be reserved in the NI for that.

The serving side (``fm_ni_server``) turns requests into word accesses on the
four shared-memory ports of the NI. A word access goes to port
``addr[3:2]``, so two accesses to one word always share a port and keep their
order. A burst beat uses all four ports. Every access first takes one of four
response slots of its port, because the shared memory answers two cycles
after the grant and cannot be held off. An in-order list of operations then
collects the port answers into response flits, and only that last step can
wait for response credits. Word requests can slip in while a burst write
waits for its data.

Cluster reset
~~~~~~~~~~~~~

The NI runs on ``i_rst_n`` and sees the cluster reset on
``i_cluster_rst_n``, which must be the final cluster reset, including
``o_reset_hold``. ``fm_cluster`` feeds the second from a copy of the
cluster reset register (``ni_cluster_rst_n_r``). While the cluster reset is
low:

* no requester port accepts anything and no response is delivered,
* a DMA write packet in progress is finished with poisoned flits,
* queued and in-flight shared-memory accesses are answered as errors in
  their port order (an access counts as cut off if the reset was seen at any
  point between its grant and its answer), and new requests are answered the
  same way. Burst reads get poisoned beats.

The epoch bit flips when the reset starts, and the count of outstanding
requests moves to a stale count. Responses are matched to the epoch they
carry. ``o_reset_hold`` is high while the stale count is nonzero, so the
reset ends only once every older response has been absorbed. This is what
makes two quick resets safe, because the epoch bit alone would wrap. As an
example, a cluster with 20 DRAM reads in flight that is reset for one cycle
stays in reset until the last of the 20 responses has arrived and been
dropped (about 220 cycles in the testbench).

``o_outstanding`` is high while any request of either count is unanswered.
``o_wake_request`` is high while the cluster is in reset and a request waits
in a request VC.

Memory tile
~~~~~~~~~~~

The tile dispatches one request packet at a time, alternating between the
word and bulk request VCs, to the L2, the AXI bridge or an error responder.
Responses are merged per VC by ``fm_packet_mux``, which holds a VC from head to
tail. System bus accesses leave on VC 1 like any word access. One to the tile
itself turns round at router (0,0), which routes it back out of the west port.

The L2 (``fm_l2``) has four banks of 16-byte rows (bank ``addr[5:4]``). Its
first stage reads or writes one row per cycle. The second takes the read
data, pushes response flits into small queues whose space was reserved in the
first stage, and writes back merged rows. Word writes and partial burst beats
are read-modify-write. They hold their bank for both stages, so the next
access to that bank waits one cycle and then reads the merged row.

The AXI bridge (``fm_axi_bridge``) admits requests in order. A read takes the
lowest free of 16 read IDs, and its data lands in the reorder buffer
(``fm_regfile_1r1w``, 256 x 128) at ``{id, beat}``. Read responses leave in
admission order once the whole burst is in. A write takes the lowest free
write ID and streams its W beats behind the AW. The next write is admitted
after the last W beat. Write responses leave in completion order, because
an error response must not wait behind earlier writes that the DRAM
controller has not answered yet. Requesters match them by tag or count
them. Before
admission every request is compared with the word ranges of all outstanding
transactions (one 4 KiB page and a word range each). A read waits for
overlapping writes and a write waits for overlapping reads and writes, until
that response has arrived. ``RREADY`` and ``BREADY`` are always high. Word
accesses are narrow (``awsize = 2``) with the strobes of their word.
``SLVERR`` and ``DECERR`` become error responses (poisoned beats for burst
reads).

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Target
     - Bench
     - What it covers
   * - ``test-router``
     - ``tb_router``, 2x2 mesh with the memory-tile port and a single router
     - random packets of 1 to 17 flits on every port, network and VC with
       sink stalls, saturation, responses draining with every request sink
       blocked, reset in mid-traffic then a packet on every VC in the first
       cycle, 2000 isolated single-flit packets with gating on, one flit per
       cycle over two hops for bursts and words, credit conservation on every
       link every cycle, exactly-once in-order delivery per flow
   * - ``test-memtile``
     - ``tb_memtile``, router (0,0) with a cluster NI and the memory tile
     - store, store, load to one DRAM, L2 and shared-memory word, random word
       and burst traffic from two cores, the DMA port and the system bus with
       an AXI model that completes out of order with up to 250 cycles of
       latency and random stalls, SLVERR, DECERR and unmapped targets, a
       cluster reset in mid-traffic (held until stale responses are absorbed,
       system bus access answered with an error meanwhile, load in the first
       cycle after), block reset in mid-traffic with accesses in the first
       cycle after

Host interface and debug
------------------------

The APB block (``fm_apb_regs``) and the debug module (``fm_debug``) sit side
by side in ``fm_top`` and run on the block reset. The APB block decodes the
DMI window (``0x400`` to ``0x5FC``) and turns an access into one DMI request
with a 7-bit register number. The debug module answers every request in the
next cycle from a register, so a DMI access always costs one wait state and
no DMI access ever waits on a hart or on the bus. Anything that takes longer
(an abstract command, a system bus access) runs in the background and shows
up as ``busy`` or ``sbbusy``, exactly as it would behind a JTAG DTM.

.. list-table:: Debug module ports
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``i_dmi_valid``, ``i_dmi_write``, ``i_dmi_addr``, ``i_dmi_wdata``
     - in
     - One DMI request, never while a response is due.
   * - ``o_dmi_rsp_valid``, ``o_dmi_rsp_rdata``
     - out
     - Response, one cycle after the request.
   * - ``o_ndmreset``
     - out
     - The ``ndmreset`` bit, wired to ``i_ndmreset`` of every cluster.
   * - ``o_halt_req``, ``o_resume_req``
     - out
     - Per hart. The halt request is a level and the resume request a
       one-cycle pulse.
   * - ``i_halted``, ``i_unavailable``
     - in
     - Per hart, from the clusters.
   * - ``o_reg_valid``, ``o_reg_write``, ``o_reg_num``, ``o_reg_wdata``
     - out
     - Register access, a one-cycle pulse to one hart. The other fields are
       shared by all harts.
   * - ``i_reg_done``, ``i_reg_rdata``, ``i_reg_err``
     - in
     - Answer of the addressed hart.
   * - ``o_sba_*``, ``i_sba_*``
     - both
     - The memory tile's system bus port.

Run control
~~~~~~~~~~~

Each hart has a halt request bit, which ``dmcontrol`` sets or clears for
the selected hart and which goes straight to the core. The core halts from
any state, and out of reset it halts before its first fetch with ``dpc`` at
the boot address. We keep the request up through a cluster reset, so the
usual halt-on-reset sequence (set ``haltreq``, pulse ``ndmreset``, wait for
``allhalted``) works without ``hasresethaltreq``.

Resume is a pulse, not a level. The core resumes in the cycle it sees the
pulse while halted, and with ``dcsr.step`` it halts again a few cycles later.
A level held until the debugger saw the hart running could reach the core a
second time after such a quick re-halt, and the core would then run past the
step. For example, with one register stage each way in the cluster, a level
would still reach the core for three cycles after it had left halt. The pulse
goes out once per request and is held back while an abstract command is in
flight, because the core ignores a resume in the cycle of a register access.
``resumeack`` is set when the hart is next seen not halted.

A hart is unavailable while its cluster is in reset. We also treat every
hart as unavailable while ``ndmreset`` is set, so the status is right even
before the cluster's own reset register has caught up.

Abstract commands
~~~~~~~~~~~~~~~~~

The command machine has two states. On a legal command to a halted hart it
sends one register request with the register number and ``data0``, then
waits for ``done`` from that hart with no time limit. The core answers in
the next cycle, and the cluster may add register stages in each direction.
The wait ends early with ``cmderr`` = 4 if the hart becomes unavailable,
because a core in reset never answers. Note that the core's clock must be
running while a request is in flight, so the clock-gating work must keep a
halted core's clock enabled while ``i_dbg_reg_valid`` or its answer is
pending.

The command machine and the system bus engine run on the block reset only.
Clearing ``dmactive`` resets the registers, but a register access or bus
access in flight still finishes, and its result is dropped. This keeps
``o_reg_valid`` and the bus handshake clean, which a reset in mid-handshake
would not.

System bus access
~~~~~~~~~~~~~~~~~

``fm_debug_sba`` holds ``sbcs``, ``sbaddress0`` and ``sbdata0`` and one
request at a time toward the memory tile. The request address and data are
latched in their own registers, so they stay stable on the port while
``sbaddress0`` moves or is reset. Size and alignment are checked before
anything reaches the bus. An error response from the tile sets ``sberror``
to 2 and leaves ``sbaddress0`` where it was, so the debugger can see which
word failed.

Tests
~~~~~

``make test-debug`` builds ``tb_debug`` twice: the large build (16 harts)
with the harts answering directly, and the small build (4 harts) with two
register stages each way between the debug module and the harts. Each runs
on three seeds from random flop state with assertions on. The bench drives
only the APB port. A hart model follows the core's debug protocol (halt
from any state, halt before fetch at the boot address, register answers one
cycle after the request plus a programmable delay, single step, cluster
reset with a random hold). A system bus model adds random ready, random
latency and error responses for ``0x4000_0000`` to ``0x4FFF_FFFF``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - Register values after reset
     - Reset values, one wait state per DMI access and none elsewhere,
       unimplemented registers, PSLVERR beyond DMI register 127 and for a
       partial write, hartsel width, nonexistent harts, ``havereset`` and
       ``ackhavereset``
   * - Halt and resume of every hart
     - Halt, ``dpc`` and cause, halt before fetch enable at the boot
       address, ``haltsum0``, resume and ``resumeack``, resume of a running
       hart
   * - Abstract GPR and CSR access
     - Every GPR written and read back, ``x0``, ``mscratch``, ``dpc``, a
       command without transfer
   * - Unsupported and failing commands
     - ``cmderr`` 2, 3 and 4 for every unsupported field and for registers
       the core rejects, a command ignored while ``cmderr`` is set, ``cmderr``
       1 for accesses while busy with a slow hart
   * - Single step
     - Three steps with ``dcsr.step``, cause 4 each time
   * - System bus access
     - Single reads and writes, autoincrement bursts with
       ``sbreadondata``, an error response, no access while ``sberror`` is
       set, misaligned and unsupported sizes, ``sbbusyerror``
   * - ndmreset pulse
     - Every cluster reset once, the debug module, APB block and system bus
       keep working, halt on reset at the boot address, ``havereset``
   * - Stopped cluster
     - A command cut off by the stop, unavailable status, commands and
       resume to an unavailable hart, a halt request that takes effect when
       the cluster restarts
   * - dmactive cleared in mid-operation
     - Halt requests dropped, registers reset, a bus read in flight dropped
       while ``sbbusy`` stays set
   * - Random operations
     - 150 random halts, resumes, GPR writes and reads, bus reads and
       writes with errors, under random hart delay, bus ready and latency,
       checked against shadow copies
   * - Block reset in mid-traffic
     - Reset with a command and a bus read in flight and a DMI read
       waiting, which completes in the first cycle after the reset, then
       accesses at once

Reset and power
---------------

Reset is synchronous, so a unit whose clock is gated cannot be reset. The
power controller therefore asserts the cluster reset with the clocks
running, long enough to reach every flop, before it gates them and accepts
a Q-channel request. On the way out it enables the clocks a cycle before it
releases the reset.

Reset distribution
~~~~~~~~~~~~~~~~~~

A large-build cluster has about two million cells, and a single reset net
across all of them is a buffer tree that no cycle can hold. The block reset
therefore reaches no unit directly. ``fm_top`` loads ``i_rst_n`` into one
register per unit of the top, and each of those drives the reset input of
that unit alone:

.. list-table::
   :header-rows: 1

   * - Register in ``fm_top``
     - Drives
   * - ``apb_rst_n_r``
     - ``fm_apb_regs``
   * - ``debug_rst_n_r``
     - ``fm_debug``
   * - ``memtile_rst_n_r``
     - ``fm_memtile``
   * - ``g_router[r].router_rst_n_r``
     - router ``r``
   * - ``g_cluster[c].cluster_rst_n_r``
     - the ``i_rst_n`` input of cluster ``c``

Inside a cluster, ``i_rst_n`` reaches only the registers below. The cluster
reset register (``cluster_rst_n_r``) drives nothing but copies of itself,
one per unit instance, and each copy drives the reset input of exactly one
unit:

.. list-table::
   :header-rows: 1

   * - Register in ``fm_cluster``
     - Loaded from
     - Drives
   * - ``ni_rst_n_r``, ``ebp_rst_n_r``
     - ``i_rst_n``
     - the block reset of the NI and of the EBP's always-on part (QACTIVE
       and the doorbells)
   * - ``cluster_rst_n_r``
     - ``ndmreset``, the power controller's request, the NI hold and the
       stop hold, cleared by ``i_rst_n``
     - the unit copies
   * - ``ni_cluster_rst_n_r``
     - the same terms as ``cluster_rst_n_r``
     - the NI's cluster side
   * - ``g_unit_reset[u]`` (``unit_rst_n_r[u]``)
     - ``cluster_rst_n_r``, cleared by ``i_rst_n``
     - one of: core ``k``, its data-port router, vector unit ``k``, the
       shared memory, the instruction cache, the DMA, the peripheral bus,
       the EBP's cluster part. The AND of all of them is the power
       controller's view of the cluster reset.

Each register is written in an ``always_ff`` of its own with a ``keep``
attribute, because Yosys otherwise merges registers with the same input
back into one. The interface specification's reset section lists the
cycles: the top units are in reset from cycle 1 of a block reset, the NI,
the cluster reset and the unit resets from cycle 2, and the units leave it
in E+3.

Two things still take ``i_rst_n`` directly. The power controller's
Q-channel state (about 20 flops, through the cluster input
``i_qchannel_rst_n``) enters reset in cycle 0, together with the SoC's
controller, which may drop ``QREQn`` in that cycle. On a register of its
own the state machine would run on for two cycles after the request was
withdrawn, change ``QACCEPTn`` or ``QDENY`` without a request, and trip the
handshake assertions. And ``fm_top`` gates ``o_pready``, the three AXI
valids, ``o_irq``, ``QACCEPTn``, ``QDENY`` and ``QACTIVE`` with
``i_rst_n``, so every output shows its reset value in every cycle of the
block reset. APB and AXI forbid a completed access or a valid in reset,
and the units behind these outputs reach their own reset one to three
cycles later. In those cycles the units still run: the APB block executes
an access phase of cycle 0 without completing it, which the reset then
clears (design review R-36).

Before its first clock edge every reset register holds its power-up value,
so in simulation a unit would check its assertions on random state for up
to two edges. ``fm_top`` switches concurrent assertions off at time zero
(``$assertcontrol``) and back on at the first edge at which every reset
register of the design holds a reset. The parameter checks in ``initial``
blocks are immediate assertions and still run. In silicon those cycles do
not matter, because ``i_rst_n`` is held for at least 16 cycles.

Three details are easy to get wrong here:

* The copies run on ``i_clk``, not on their unit's gated clock. The power
  controller sees the AND of the unit copies as its cluster reset, so it
  forces every enable on until the last copy has been released and counts
  the reset cycles of a Q-channel stop from the copies. A copy on a gated
  clock would stay low for good once its idle unit's enable dropped.
* The NI gets a copy of ``cluster_rst_n_r`` itself rather than a unit copy.
  Its reset hold must reach the register in the cycle after a reset starts,
  or a two-cycle ``ndmreset`` with a remote load out releases the cluster for
  one cycle and flips the epoch twice. ``fm_cluster`` asserts that no unit
  copy rises while the hold is up.
* The cluster reset register holds itself while a Q-channel stop is pending
  (``o_stop_pending`` of ``fm_power``, high while the controller's next
  state is ``Q_REQUEST`` or ``Q_RESET``). The power controller's reset
  request reaches the register two cycles after its decision, so without
  the hold a stop decided in the last cycle of an ``ndmreset`` let the units
  run for one cycle between the two resets, and one decided a cycle later
  for two. The term must read the cluster register itself. With the units'
  view, which is a cycle late, the register would rise for one cycle when
  ``QREQn`` falls just after the release. ``fm_cluster`` asserts that a unit
  copy that falls within two cycles of its release was pulled down by
  ``ndmreset`` or the NI hold (``p_unit_release_held``), and
  ``make formal-fm_power_qchannel`` proves the same on the controller
  (``a_release_held``). An ``ndmreset`` can still follow a release by one
  cycle, because the host times it. The NI's cluster side is then already
  in reset, so the units can make no request in that cycle.

The skew cycles are safe because units meet only at handshakes that are
closed on the side in reset, and because nothing is in flight between the
top units and the clusters while their resets differ. In cycle 1 of a
block reset the routers and the memory tile are in reset while the
clusters still run, and whatever a cluster sends them is lost together with
the cluster's own state one cycle later. In cycle E+1 the routers run from
their reset state, hold no flit and owe no credit, while the NIs are still
in reset. In the first cycle of a cluster reset the NI's cluster side stops
taking requests and delivering responses while the units still run. In the
last cycle the NI may offer shared-memory accesses while the shared memory
is still in reset, and ``fm_tcdm`` holds every ready low while its reset is
asserted.

Clock gating
~~~~~~~~~~~~

``fm_power`` sits beside the EBP in every cluster of both builds and owns
the Q-channel, the cluster reset request and every clock enable. Each
enable drives one ``fm_clock_gate`` in ``fm_cluster``:

.. list-table::
   :header-rows: 1

   * - Gate
     - Clocks
     - Enable
   * - ``g_core[k].u_core_gate``
     - ``fm_core`` and ``fm_cluster_demux`` of core ``k``
     - ``o_core_clk_en[k]``
   * - ``g_core[k].u_vector_gate``
     - ``fm_vector`` of core ``k``
     - ``o_vector_clk_en[k]``
   * - ``u_icache_gate``
     - ``fm_icache``
     - ``o_icache_clk_en``
   * - ``u_dma_gate``
     - ``fm_dma``
     - ``o_dma_clk_en``
   * - ``u_periph_gate``
     - ``fm_cluster_periph``
     - ``o_periph_clk_en``
   * - ``u_tcdm_gate``
     - ``fm_tcdm``, with the bank and reservation gates nested inside
     - ``o_tcdm_clk_en``

The NI, the EBP (except its activity counters), ``fm_power`` and the
reset registers stay on ``i_clk``, and so does the router outside
the cluster, which keeps its own gates and keeps returning credits while
it is owed any (DR-6).

The NI's payload storage is the exception. Its four receive FIFOs and the
serving side's port request queues, answer queues and operation list are
``fm_gated_fifo`` instances, in which every entry sits behind a gate of its
own whose enable is the push into that entry. The pointers, counts, credit
counters and every state machine of the NI stay on ``i_clk``, so a flit or
a credit that arrives in any cycle is seen exactly as before. A flit is
written in the cycle it arrives, through the gate that its own valid opens
in that cycle, and an entry that holds a flit keeps it without a clock
until it is popped. Nothing is reset in these entries, so reset needs no
forced enable. The entries also keep their write enable behind the gate.
With ``i_test_en`` high every entry gate is open and the queues still keep
their order, unlike the router buffers. ``p_entry_written`` and
``p_entry_held`` check that a push lands in its entry and that an entry
changes only when it is written.

A unit's enable is its own "work present" term ORed with "a request is waiting
at its input". The first comes from the unit's busy output (plus, for a core,
its data-port router and anything it offers). The second is combinational from
the requesters: fetch, kill and fence.i valids into the cache, every
shared-memory request valid into the crossbar, register accesses into the DMA
and the peripheral bus, and for a core every response, posted-store
acknowledge, vector completion, counter event, interrupt and debug request. We
gate a unit only when both are false, so a gated unit never sees a handshake
complete. The price is timing: the request terms reach the ICG enable in the
same cycle as the requesters' own valid logic. The widest is the shared-memory
enable, an OR of every crossbar request valid (28 ports on the large build).
The lane valids among them come straight from the vector load-store unit's
request registers. The ICG latch is transparent while the clock is low, so the
enable has the whole cycle less the ICG setup, and synthesis must time it as a
data path into the ICG's enable pin.

The vector unit's gate in ``fm_cluster`` only says whether the unit has
anything to do at all. Behind it, every lane has a gate for each of its
pipes and for each of its two register-file banks, and the multiply and NLU
controllers and the load-store unit have one each. A kernel that only runs
dot products therefore clocks the multiply pipes, the load-store unit and
the banks it writes, but no NLU. These gates are placed in ``fm_vlane`` and
``fm_vector``, and each takes its enable from the work of its own part:

.. list-table:: Gates inside ``fm_vector``
   :header-rows: 1

   * - Gate
     - Clocks
     - Enable
   * - ``g_lane[l].u_lane.g_bank[b].u_bank_gate``
     - Bank ``b`` of lane ``l``, 32 rows of 32 bits
     - A W0 or W1 write into the bank in this cycle
   * - ``g_lane[l].u_lane.u_alu_gate``
     - ALU operand and result registers, reduction accumulators and their
       FP32 adder
     - An ALU issue in this cycle, a group in execute (``alu_valid_r``), or
       a sum in the adder (``fsum_pending_r``)
   * - ``g_lane[l].u_lane.u_mul_gate``
     - Multiply operand registers, ``fm_vmul`` and ``fm_vfpu``
     - A multiply issue in this cycle, or a valid stage in the multiply
       controller's delay line
   * - ``g_lane[l].u_lane.u_nlu_gate``
     - NLU operand registers and ``fm_nlu``
     - An NLU issue in this cycle, or a valid stage in the NLU
       controller's delay line
   * - ``u_mul_gate``
     - The multiply controller (``fm_vpipe``)
     - A micro-op handed to it in this cycle, or one handed over and not
       yet done (``mul_pending_r``)
   * - ``u_nlu_gate``
     - The NLU controller (``fm_vpipe``)
     - As for the multiply controller (``nlu_pending_r``)
   * - ``u_lsu_gate``
     - ``fm_vlsu``
     - As for the multiply controller (``lsu_pending_r``)

Every enable except the banks' is forced on in reset, because the pipes'
valid bits are reset synchronously. The banks hold no reset state. A lane
pipe's enable carries the pipe's issue signal, which comes late (after the
scoreboard and bank checks) and is already the load enable of the operand
registers, so the gate adds one OR and the ICG setup to that path. The bank
enables come from registered write stages and are short.

The lane pipes read their "work present" from the controllers. A group is
written exactly ``MUL_WRITE_DELAY`` or ``NLU_WRITE_DELAY`` cycles after its
issue (``p_mul_write_aligned`` and ``p_nlu_write_aligned``), so the
controller's delay line holds a valid stage in exactly the cycles in which
the lane's pipe does, and we spend no flop on a second copy in each lane.
The lanes check this on the unit clock: a result must leave exactly that
many cycles after its issue and never at another time (``p_mul_on_time``,
``p_mul_result_issued`` and their NLU twins), which a pipe clock that
stopped with a group inside would break.

The controllers and the load-store unit count micro-ops instead, because
their queues and state machines have no busy output. A
multiply or NLU micro-op always writes register groups, so its done comes
with the write stage of its last group and nothing of it is left in the
controller afterwards. The load-store unit reports done only once its port
queues, response rows and outstanding shared-memory and network requests
have drained, and it returns to idle on the clock edge that ends the done
cycle, which the count still covers. The counts are bounded by the twelve
scoreboard entries (``p_pending_bounded``).

Results that are read after a pipe stops simply hold, because their flops
see no edge. The ALU result register is read by the write two cycles after
issue, when the ALU clock may already be off, the reduction tree reads the accumulators
after the last group (``p_held`` on ``red_acc_r``), and the multiply and NLU
results come from their last stage registers in the write cycle. The
operand-isolation assertions stay on the unit clock and still hold. The ALU
controller with the mask unit and the reduction tree, the sequencer with
the scoreboard and the bank arbiter remain on the vector unit's clock.

Each of these gates has an assertion that its part holds no valid stage,
gets no issue and, for a bank, sees no write while its enable is low
(``p_alu_gated_idle``, ``p_mul_gated_idle``, ``p_nlu_gated_idle`` and
``p_bank_gated_idle`` in the lane, ``p_mul_gated_idle``,
``p_nlu_gated_idle`` and ``p_lsu_gated_idle`` in ``fm_vector``). They run
in ``make test-vector`` and in every top-level test.

A core waiting on a barrier is gated when its only access in flight is the
wait load (``o_quiet`` from the core, no posted store in its data-port
router and its vector unit idle). The release is registered once in the
EBP: the last arrival sets the event status, the wake answers the wait load
the cycle after, and that response opens the core's gate in the same cycle
it arrives. The instruction after the wait load is already in decode, so a
waiting core issues again two cycles after the last arrival. The last
arriver itself issues after its own wait load, five cycles after its
arrival on both builds (``barrier_release`` in ``make test-top``).

With every core of a large-build cluster waiting at a barrier, 99.69% of the
cluster's 278,305 flop bits were gated in the last run (``gating_barrier``),
and 99.33% of 99,711 on the small build. The remaining 852 and 664 bits are
the NI's pointers, credit counters, state machines and output register, the
EBP, ``fm_power`` and the reset registers. The gates inside the vector units sit
below the vector unit's own gate, which is shut at a barrier, so they leave
this figure as it is. They gate a running vector unit's idle pipes and
unwritten banks instead. WFI, a halted hart and a core that has not started
are gated the same way and woken by an interrupt, a debug request or
``FETCH_EN``.

Every gate has a concurrent assertion in ``fm_cluster`` that its unit is
idle with nothing at its inputs while the enable is low, and ``fm_power``
checks the same rule on its own inputs. ``make formal-fm_power_qchannel``
proves the rule together with the Q-channel handshake, the drain, the
deny causes and the reset order.

In Verilator the gate is a latch that is transparent while ``i_clk`` is
low and an AND, so the gated clock rises in the same evaluation as
``i_clk`` and flops behind it sample the same values as ungated flops.

The gating figure is measured by ``gating_barrier`` in ``make test-top``.
A bind monitor in every ``fm_clock_gate`` reports each rising edge of its
gated clock, and the harness adds up, cycle by cycle, the flop bits behind
the gates that did not rise. The bits per gate come from
``syn/fm_gating_bits.tsv``, which ``make gating-bits`` generates with Yosys
(``syn/gating_bits.py``). The table carries a hash of the cluster's RTL,
``make test-gating-table`` fails when it is stale, and the test fails when
a gate of the design has no row, a row has no gate, or any flop bit is on
neither a gate nor ``i_clk``. Nested gates need nothing special, because
every gate has its own row and a gate below a shut one does not rise either.
Any top-level test run with ``+gate_ticks`` also prints each gate's count of
rising edges at the end, for example to see in how many cycles of a kernel
the NLUs ran.

Protocol models
---------------

We model-checked two protocols before their RTL existed. The mesh model
(``dv/murphi/mesh_protocol.m``) works at message level. Two clusters, each with
the requester and serving sides of its NI, talk to each other and to the memory
tile over both virtual networks. The TCDM model (``dv/murphi/tcdm_bank.m``)
runs one bank cycle by cycle, with its SRAM, its reservation table and three
ports contending for it. Both run with Rumur through ``make model``, and
``make model-counterexample`` runs the failing variants.

Mesh model
~~~~~~~~~~

Each destination has one channel per virtual network, with a flit buffer, a
credit counter and a count of credits on their way back. A sender that has
placed the head of a multi-flit packet holds the channel until the tail, as a
packet holds its VC. Requesters issue read bursts (one request flit, head and
one data flit in the response) and write bursts (head and one data flit, one
response flit), so every packet kind that can be cut by a reset is present.
A flit that the receiver does not expect in its state stops the run.

Ghost state marks every message of a cluster as stale when that cluster enters
reset. The NI itself sees only the tag and epoch bit.

The model checks these properties:

* Credits plus buffered flits plus returning credits equal the buffer depth on
  every channel.
* Every request issued is owed exactly one response. The NI's outstanding
  count per epoch equals the requests found in the mesh and in the servers.
* A response accepted as live belongs to a request that is waiting for it, came
  from the endpoint that request went to and has the right opcode. A stale
  response is never accepted, and a live one is never absorbed.
* Every response flit lands in room that its request reserved.
* Padded write data never reaches a target as the data of a live request.
* With issue and reset stopped in any state, everything drains back to an idle
  system. A state that cannot move is reported as a deadlock.

TCDM model
~~~~~~~~~~

Each rule firing is one clock cycle. Idle ports may present a request, the bank
answers the request in S2, lets the request in S1 access the SRAM, and grants
one new request by round robin unless a read-modify-write holds the bank.
Port 0 is hart 0 (AMO, LR and SC), port 1 is hart 1 (store, byte store, AMO,
LR and SC) and port 2 is the DMA (word store). Word 0 is reached by every
request, and word 1 only by LR and SC, so that a reservation is also checked
against its address. Each port stores its own value, so a lost write shows.

A reference model applies every request atomically at its grant, which is the
serial order the bank promises. The model checks these properties:

* Load, LR and AMO data and the SC result equal the reference.
* Memory and the reservation table equal the reference whenever the pipeline
  is empty.
* Each port gets exactly one response per granted request, in grant order.
* The SRAM is never read and written in the same cycle.
* A request is granted within 4 cycles of being presented.

Results
~~~~~~~

The runs below were measured with ``make model`` on the shared 8-core machine,
with two verifier threads and the generated C compiled with
``-O2 -mcx16``. The mesh time varied with machine load over two runs.

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - States
     - Rules fired
     - Time
     - Verdict
   * - ``mesh_protocol``
     - 2 clusters and memory tile, 1 tag per requester, 1 flit per channel
     - 1,727,776
     - 8,502,176
     - 55 to 76 s
     - No error
   * - ``tcdm_bank``
     - 1 bank, 2 words, 2 harts and DMA
     - 157,034
     - 1,583,902
     - 31 s
     - No error
   * - ``mesh_protocol`` without the reset hold
     - as above
     - n/a
     - n/a
     - under 1 s
     - Counterexample CE-1
   * - ``tcdm_bank`` without the RMW hold
     - as above
     - n/a
     - n/a
     - under 1 s
     - Counterexample CE-2

A run that stops with an error, or gives no verdict within 300 s, fails
``make model``. As a check of the deadlock search, we also made the serving
side wait for its own request buffer to empty before it sends a response. That
variant reported a deadlock after five steps.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

The mesh model was cut down after a first version with two tags per requester
and both clusters resetting did not finish within five minutes. It leaves out
the following:

* routers, hops, XY routing and the two VCs of each network (one channel per
  destination and network stands for the whole path),
* more than one flit of buffering per channel and more than one tag per
  requester,
* bursts longer than one data beat and single-word packets,
* reset of cluster 1, which mirrors cluster 0, and block reset, which resets
  the mesh too,
* data values (ghost bits check message identity instead), and ordering of
  several requests to one word, because each channel is a FIFO and each server
  takes one request at a time,
* the AXI bridge, its ID remapping and its reorder buffer, system bus accesses
  from the memory tile, the Q-channel drain, and router clock gating.

The TCDM model leaves out the following:

* more than one bank, the crossbar, and lane and NI ports (the DMA port stands
  for every master that is not a hart),
* plain loads (LR uses the same read path), AMO kinds other than add, and
  partial-word writes from the DMA,
* stores to word 1 other than SC, and values wider than two bits,
* bank clock gating and reset.

The rules these models settled are part of the interface specification, under protocol rules.
