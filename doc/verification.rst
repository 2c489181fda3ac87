Top-level verification
======================

The top-level testbench drives ``fm_top`` through its ports only. It is a
C++ harness around the Verilator model of the block, built with assertions
on and every uninitialized flop randomized, once per build (``SMALL = 0``
and ``SMALL = 1``). Testbench models sit on every port: a DRAM controller
on the AXI4 manager, a host on the APB slave, a power controller on each
Q-channel and a monitor on the interrupt lines. Test programs are loaded
from ELF files into the DRAM model, and the host boots the cores over APB
with ``BOOT_ADDR`` and ``FETCH_EN``, as software on the SoC would.

The transaction-level reference model runs in the same process. Expected
results come from it, from float64 arithmetic in the harness, or from the
interface specification. None come from the RTL.

Harness
-------

Every agent sees the values that meet at a rising edge and then drives the
inputs of the next cycle, so handshakes are judged exactly as the RTL sees
them. A check that fails records the cycle and a message, and the test
stops at the end of that cycle with the first message as its result.

.. list-table:: Agents
   :header-rows: 1
   :widths: 18 82

   * - Agent
     - Behaviour and checks
   * - DRAM controller
     - Sparse memory that reads as zero where nothing was written. Each
       request gets a latency drawn from the test's range (up to 250
       cycles), and responses leave in random order across IDs, with read
       beats of different bursts interleaved. AW, W and AR ready and the B
       and R valid gaps are random per test. Address ranges can be set to
       answer SLVERR or DECERR. It checks the rules of the Interface
       specification, AXI4 manager: INCR bursts of at most 16 beats that
       never cross 4 KiB, size 4 for bursts and size 2 for single words,
       fixed cache, protection, lock and QoS values, strobes inside the
       active lanes, WLAST on the last beat only, valid and payload held
       until ready, ``bready`` and ``rready`` high, at most 16 reads and 16
       writes outstanding with an ID each, no valid during reset, and the
       bridge's hold rule (no request that overlaps an outstanding write,
       no write that overlaps an outstanding read).
   * - APB host
     - Reads and writes with PSLVERR returned to the test. A transfer
       without PREADY for 64 cycles fails. During a reset it can hold a
       transfer open and count cycles with PREADY high, which must stay
       zero.
   * - Power controller
     - One AMBA Q-channel per cluster. The test lowers QREQn in Q_RUN and
       raises it in Q_STOPPED or Q_DENIED. Every cycle the device side is
       checked against the state: QACCEPTn and QDENY never both asserted,
       no change in Q_RUN without a request, QACCEPTn held low while
       stopped, QDENY held while denied, and Q_RUN throughout the block
       reset. QACTIVE is sampled for the tests.
   * - Interrupt monitor
     - Records rises and falls of ``o_irq`` per cluster. A rise on a
       cluster the test does not expect fails, and so does a line that is
       high during reset.
   * - Watchdog
     - Each test has a cycle budget. Passing it fails the test, and every
       wait inside a test has its own, smaller limit.
   * - Loader
     - Reads ELF32 program segments and symbols with the reference model's
       reader, writes them into the DRAM model and the reference, and
       clears the test mailbox at ``0x9000_0000``.

Comparison with the reference model
-----------------------------------

The reference runs in lockstep when the RTL reports its commits, which is
the default (``TOP_TRACE=1``), and otherwise by itself to the end of the
program.

In lockstep, every core reports each retired or trapped instruction (pc,
instruction, trap cause, destination register and value), and every store
as it is performed (word address, byte strobes, data). A small monitor is
bound into ``fm_core`` and ``fm_vector`` for this, and it calls into the
harness through DPI-C. We step the reference hart for each commit and
compare the two. A reference hart that waits where the RTL has gone on
(for example at a wait load whose event the RTL saw first) is retried for
up to 4000 cycles. Stores are matched byte by byte in order per address,
because lanes may merge elements into words and order within a vector
instruction is free. A byte seen on one side only for 20000 cycles fails.
A byte from the RTL starts to age only once its hart has committed again,
because the reference makes an instruction's stores when it steps the
commit, and a serialized vector store into DRAM commits only after the
write response of its last element.
AMOs and SC are left out of the store stream, since they are performed in
the memory. Vector register contents are compared through the stores and
scalar results that depend on them.

Some values are left to timing by the specification, so the reference
cannot know them. With each commit we hand the RTL's destination value to
the reference hart, and it uses that value only for the reads below.
Every other bit of these registers, and every other read, is computed by
the reference and compared.

.. list-table:: Values the reference takes from the RTL
   :header-rows: 1
   :widths: 45 55

   * - Read
     - Taken from the RTL
   * - ``mcycle``, ``cycle``, ``mhpmcounter3`` to ``mhpmcounter8`` and
       their upper halves
     - The whole value (``minstret`` is compared)
   * - ``mip``
     - The whole value
   * - ``EVT_STATUS``, ``EVT_WAIT``
     - The DMA (8), doorbell (9) and posted-store error (11) bits
   * - DMA ``STATUS`` and ``PUSH``
     - The whole value
   * - ``DESC_STATUS[d]``
     - Only a read that the RTL answers with pending. A final status is
       compared.
   * - ``DOORBELL``, ``ACTIVITY[u]``, ``MISSES``
     - The whole value
   * - Scalar loads from a race range that the test declares
     - The whole value

Interrupts are asynchronous too. The reference holds every hart's
interrupts and lets a hart take one only at the commit where the RTL
reports it, so the interrupt must then be pending and enabled in the
reference and have the same cause. The reference's DMA completes a
descriptor as soon as it is pushed. Programs touch DMA data only after the
completion, so this is not seen in the comparison, and the completion
event itself comes from the RTL as the table says.

A test that cannot be compared in lockstep says so where it builds its
run. ``block_reset`` compares end state, because the reference cannot
follow a block reset in the middle of the program. The Q-channel tests
check themselves without the reference, because the reference does not
model a cluster stop and reboot.

Without the trace, the reference runs freely as soon as the host has
booted the harts, and the test compares end states: the exit code, and
the DRAM bytes of a result region named by symbols of the program. The
result line says which kind of comparison was made.

Tests
-----

Each test is one run of the harness, selected with ``+test=NAME``. It
prints one result line, for example
``top large softmax_random seed=1: PASS cycles=215 worst=3.58e-04 compare=lockstep (300 commits)``.

.. list-table:: Tests
   :header-rows: 1
   :widths: 20 10 55 15

   * - Test
     - Builds
     - What it does
     - Review items
   * - ``apb_registers``
     - both
     - Reset values of every host register (``ID``, ``CONFIG`` for the
       build, ``BOOT_ADDR``, ``QSTATE`` and the rest), BOOT_ADDR bits 1:0,
       QACTIVE from ``POWER_REQ``, PSLVERR for a cleared strobe, an
       unlisted offset and a cluster the build does not have. Values are
       also checked against the reference model's register block.
     -
   * - ``softmax_random``, ``softmax_equal``, ``softmax_dominant``
     - both
     - Cluster 0 is booted over APB. Core 0 brings two 256-element Q7.8
       rows from DRAM with the DMA, runs the kernel on each (two LMUL=8
       ``vle16``, ``vredmax``, ``vexp.vx``, ``vwredsumu``, ``vrecmul.vx``,
       two ``vse16``), returns the rows with the DMA and writes
       ``HOST_IRQ``. The harness sees ``o_irq`` rise, clears
       ``IRQ_STATUS`` and sees it fall. The results must equal the
       reference bit for bit and lie within 2^-7 of the float64 softmax of
       the same inputs. Rows are random in [-8, 8), all equal, or one
       maximum with the other 255 elements 5 to 7 below it.
     - DR-4
   * - ``softmax_target``
     - large
     - The random rows again, failing when the second row takes more than
       256 cycles.
     - DR-12
   * - ``gemm``
     - both
     - A 64x64x64 INT8 GEMM on every core of cluster 0 (see below). C must
       equal the reference bit for bit and an integer product computed in
       the harness. The result line gives MACs per cycle per core.
     - DR-14
   * - ``gemm_target``
     - large
     - ``gemm``, failing below 75% of peak (12 MACs per cycle per core)
       over the compute loop.
     - DR-14
   * - ``tiles``
     - both
     - Every core of cluster 0 writes a 1 KiB tile with ``vse32`` and a
       ``vse8`` tail, fences, arrives at a barrier, then checks its
       neighbour's tile with scalar and vector loads. Core 0 copies the
       tiles out with the DMA for the comparison.
     - DR-5
   * - ``ordering``
     - both
     - Store, store, load and a byte store then load to one word, 32 times
       each in DRAM, L2 and cluster 1's shared memory, while the DRAM model
       completes IDs out of order. Then a vector store and an overlapping
       load, a load and an overlapping store, and a store with a scalar
       load right behind it, locally, in DRAM and remotely.
     - DR-1, DR-2, DR-16
   * - ``traffic``
     - both
     - Every core of cluster 0 moves eight 1 KiB blocks between DRAM and
       shared memory with the DMA and transforms them with scalar loads
       and stores.
     -
   * - ``block_reset``
     - both
     - ``traffic`` until at least four AXI transactions are in flight,
       then 20 cycles of block reset with an APB transfer held open in it.
       An APB read of ``ID`` starts in the first cycle after the reset, the
       DRAM model is ready on every channel from that cycle, and the host
       boots the cores again. The first read after the reset must cover
       the boot address, and the rerun must match the reference.
     -
   * - ``qchannel_stop``
     - both
     - Every core of cluster 0 posts two DRAM stores and sleeps in a wait
       load. QREQn falls and must be accepted, ``QSTATE`` shows stopped,
       and no AXI traffic appears. The instruction behind the reboot path
       is rewritten in DRAM, QREQn rises, and the cluster must boot from
       ``BOOT_ADDR`` into the new code.
     - DR-9, DR-10
   * - ``qchannel_deny_event``
     - both
     - As above, with every B response held so that the drain cannot end.
       The request must stay unanswered, then a ``DOORBELL`` write must
       turn it into a deny, and core 0 must wake afterwards.
     - DR-9, R-2
   * - ``qchannel_deny_error``
     - both
     - As above, with core 0 posting a store to an SLVERR range before it
       sleeps. Only that error response is released during the drain. Its
       interrupt must deny the request, and core 0 must take it.
     - R-2
   * - ``qchannel_power_request``
     - both
     - QACTIVE follows ``POWER_REQ``, a request with ``POWER_REQ`` set is
       denied at once, and after clearing it a request is accepted and the
       cluster reboots.
     -
   * - ``power_barrier``
     - both
     - Every core of cluster 0 writes a tile from a random key with
       ``vse32``, fences and arrives at barrier 0, except the last core,
       which sleeps on its doorbell. No core may leave the barrier in the
       next 2000 cycles. Then the host rings the doorbell, the last core
       reads the activity counters twice 512 cycles apart and arrives, and
       every core must leave and hash its neighbour's tile to the value
       the harness computes from the key.
     - DR-5, DR-9
   * - ``power_barrier_activity``
     - both
     - The same run, which must also show that the sleeping cores, their
       vector units and the DMA counted no enabled cycle in the 512-cycle
       window (``ACTIVITY`` unchanged).
     -
   * - ``wfi_doorbell``, ``wfi_interrupt``, ``wfi_bus_error``
     - both
     - Every core of cluster 0 sleeps in WFI, and none may wake for 2000
       cycles. Then a ``DOORBELL`` write (the doorbell event as machine
       external interrupt, with ``mstatus.MIE`` clear or set) or the release
       of each core's held SLVERR store response wakes them. An enabled
       interrupt must be taken with ``mepc`` at the instruction after the
       WFI and the right ``mcause``. Each core reports ``DOORBELL`` and
       ``EVT_STATUS`` after waking.
     -
   * - ``power_store_error``
     - both
     - Every core posts a store into the SLVERR range and sleeps in WFI with
       local interrupt 16 disabled. QREQn falls with every B response held
       and must stay unanswered. Only the error responses are then
       released, and the request must be denied. After a doorbell every
       core must see ``mip`` bit 16 and ``EVT_STATUS`` bit 11 set, with no
       trap taken.
     - R-2
   * - ``qchannel_fetch_enable``
     - both
     - Cluster 0 is stopped, the host clears ``FETCH_EN``, rewrites the
       reboot path and raises QREQn. The ``FETCH_EN`` write starts in the
       first cycle after QACCEPTn rises. No AXI read may appear before that
       write ends, the first read after it must cover ``BOOT_ADDR``, and
       the cluster must boot into the new code.
     - DR-10
   * - ``power_remote``
     - both
     - Cluster 0 is stopped while core 0 of cluster 1 runs. A load, a
       vector load, a store and a DMA read into cluster 0's shared memory
       must end in a load access fault with ``mtval``, a fault with
       ``vstart`` 0, ``mip`` bit 16 and ``DESC_STATUS`` error. After cluster
       0 restarts, its memory must still hold the words written before the
       stop, including the one under the failed store.
     - DR-8
   * - ``qchannel_vector``
     - both
     - Core 0 of cluster 0 sleeps in a wait load. Each ``DOORBELL`` write
       makes it issue an LMUL 8 ``vle16``, ``vexp.vx`` and a chained
       ``vse16`` to shared memory and sleep again without a fence. QREQn
       falls 0 to 120 cycles after the doorbell in steps of 10, one run
       each. Deny and accept are both legal, but after either one the
       stored row must equal the model's ``fm_nlu_op`` for every element.
     - R-2
   * - ``qchannel_barrier_dma``
     - both
     - The last barrier arrival, a DMA completion and a Q-channel request
       in one cycle (see below). Every request must be denied, every core
       released in every run, and every copy complete and correct.
     -
   * - ``random_N``
     - both
     - A random program per seed N (see below) on every core of cluster 0
       with random AXI latency and backpressure.
     -
   * - ``random_errors_N``
     - both
     - As ``random_N``, with SLVERR at ``0xA000_0000`` and DECERR at
       ``0xA000_1000`` (4 KiB each) in the DRAM model and the reference.
       Loads there take precise access faults, a vector load that runs into
       them faults with ``vstart`` at the first element inside, and stores
       there raise local interrupt 16.
     - DR-8
   * - ``mesh_traffic``
     - both
     - Every core of every cluster stores a slot of words, halfwords and
       bytes into each cluster's shared memory, L2 and DRAM, checks a
       store, store, load of one word in each, reads its slots back, and
       runs AMOs on counters in every cluster and LR/SC on its own local
       word. The last core of each cluster moves a 512-byte block from DRAM
       to its shared memory, to the next cluster's, to L2 and back to DRAM
       with the DMA. Clusters meet at barriers that the host runs (see
       below), and hart 0 copies every counter and slot to DRAM. The
       harness recomputes every word of the result.
     - DR-1
   * - ``mesh_fetch``
     - both
     - Hart 0 copies a 768-byte routine from DRAM to L2 with the DMA. Then
       every core of every cluster calls the DRAM copy and the L2 copy in
       turn, four times each, so that every cluster refills the same lines
       from both at once. The harness recomputes each result.
     -
   * - ``mesh_read_stall``
     - both
     - ``mesh_traffic`` with ``ARREADY`` held low for 5000 cycles from its
       first host barrier on. DRAM reads back up in the request network
       while the traffic between clusters goes on. No read may be accepted
       in the window, and the full result must follow.
     -
   * - ``dma_queue``
     - both
     - Core 0 of every cluster at once: a 1D copy from DRAM, eight
       identical 8 KiB copies to DRAM pushed back to back so that the ninth
       push must be refused, a 2D gather, a 3D scatter with a negative plane
       stride, a read that gets SLVERR and a write that gets DECERR, three
       4 KiB reads aborted right after their push, and a copy after the
       abort. Self-checked, with expected data computed by the harness.
     -
   * - ``mesh_vector``
     - both
     - Every core of every cluster stores a vector into the next cluster's
       shared memory (unit-stride and reverse indexed) and into L2
       (strided), reads each back with a chained consumer, then gathers one
       element from every other hart's data across all clusters and L2. A
       unit-stride DRAM load whose middle element gets SLVERR traps, the
       handler moves the base, and the load restarts from ``vstart``.
     - DR-3, DR-8
   * - ``mesh_bank``
     - both
     - Cluster 0 puts every lane of every core (a store and load with a
       stride of one bank row), a 2D DMA write and the network interface
       (scalar stores and loads from every other cluster) on bank 0. Its
       cores increment one word with AMOs and LR/SC while a DMA write lands
       on it. The logged increments must be those of a serial order around
       the DMA write, each value exactly once. The reference checks the rest
       in end state only, because the race has no single outcome.
     -
   * - ``reset_refill``
     - both
     - The DRAM model answers after exactly 250 cycles. ``ndmreset`` is
       pulsed while the refill of the boot line is outstanding, and again as
       soon as the next refill of the line starts. A system bus read into
       cluster 0 during the second pulse must get an error. The boot
       instruction is rewritten once the second refill has left the AXI
       port, no refill of the line may start before that, and the cluster
       must run the new instruction.
     - DR-7, R-3
   * - ``reset_ndmreset_traffic``
     - both
     - ``mesh_traffic`` until the first DMA burst is on the AXI port, then
       ``ndmreset`` for 4 to 40 cycles. An APB read follows the release, each
       cluster gets a system bus write and read as soon as its harts read as
       available, and the rerun must give the full result.
     - DR-7
   * - ``reset_block_traffic``
     - both
     - ``mesh_traffic`` past its first host barrier with AXI traffic in
       flight, then the block reset, an APB read in the first cycle after
       it, the system bus probe of every cluster, and the full rerun.
     -
   * - ``reset_qchannel_traffic``
     - both
     - The cores of the last cluster write a region and sleep, while every
       other core loads from it without pause. The last cluster must accept
       a Q-channel request, loads while it is stopped must fault, never hang
       or return a wrong value, and after the restart it must boot again and
       find its region intact.
     - DR-10
   * - ``vector_ops``
     - both
     - Every core of cluster 0 and of the last cluster runs every
       arithmetic, compare, merge, move, multiply, reduction, mask,
       scalar-move and mask load and store instruction of the subset and
       every custom-0 instruction, at every SEW (custom-0 at its own) and at
       LMUL 1 to 8, unmasked and masked, with vl up to three below VLMAX
       (see below). A few forms also name the destination as a source.
     -
   * - ``vector_memory``
     - both
     - The same program with the unit-stride, strided and indexed
       (ordered and unordered) loads and stores, at every EEW, SEW and LMUL
       where the groups are legal. Reductions, ``vcpop.m`` and
       ``vfirst.m`` with a nonzero ``vstart`` must raise an
       illegal-instruction exception and leave ``vstart`` as it was, and a
       few instructions with vl 0 must write nothing.
     -
   * - ``vector_chain``
     - both
     - On the same cores, every ordered pair of the ALU, multiply, NLU and
       load-store pipes and the reduction network as read after write,
       write after read and write after write at SEW 16 and LMUL 1 to 8,
       each result stored by a chained ``vse16``. Then 24 rounds of a
       vector store and an overlapping load, a load and an overlapping
       store, and a strided store, byte store and load that put every lane
       of every core on one bank, while core 0 keeps the DMA writing the
       cluster's first 4 KiB (a copy pushed every round).
     - DR-2
   * - ``mesh_order``
     - both
     - Core 0 of each cluster writes two DRAM words of its own and one word
       in the next cluster's shared memory in 32 rounds, and core 1 of the
       next cluster reads them, each side after a delay that the harness
       draws per seed and round. The writer stores the racing DRAM word and
       the shared-memory word, sets a flag in the reader's shared memory
       with an AMO, stores the fenced DRAM word, fences and sets a second
       flag. The reader loads the racing word before the first flag, both
       racing words after it, and all three words after the second flag.
       The DRAM words answer after 60 to 600 cycles, so that the racing
       loads reach the AXI bridge while the store is outstanding. After
       the second flag every load must return the round's value. Before it
       a load may return the old or the new value, but never the old one
       after the new one.
     - DR-1
   * - ``mesh_dma``
     - both
     - Every core of every cluster at once copies 1 KiB from DRAM to its
       shared memory, then 2D from there to L2 (32-byte rows at a 64-byte
       pitch), 3D from L2 to DRAM (two pieces per row, planes in reverse
       order), 3D from shared memory to L2 in 12-byte pieces, 2D from L2
       to DRAM with a negative stride, and 2D from the next cluster's
       shared memory to L2 and on to DRAM. The output must match the
       reference and a byte copy of the same descriptors in the harness.
     -
   * - ``reset_ndmreset_dma``
     - both
     - ``mesh_dma`` until its first write to the output is on the AXI
       port, then 0 to 60 cycles on and ``ndmreset`` for 4 to 40 cycles.
       An APB read follows the release, each cluster gets a system bus
       write and read as soon as its harts read as available, and the
       rerun must give the full output, compared in end state.
     - DR-7
   * - ``mesh_drain``
     - both
     - The last core of each cluster pushes four 2 KiB DMA reads from DRAM
       while every core reads cluster 0's shared memory 256 times. The
       harness holds ``ARREADY`` low from the start of that phase until
       every cluster has reached the next barrier, and at least 4000
       cycles. The reads must all finish with the channel closed (the test
       fails after 40,000 cycles), ``ARVALID`` must be waiting in all but
       200 cycles of that window, and the sums and the DMA data must match
       the harness and the reference. The DMA reads wait on VC 0 of the
       request network and the word reads use VC 1, so the word reads need
       not wait for the channel. A first pass with the channel open puts
       the code into the instruction cache.
     -
   * - ``mesh_drain_loads``
     - both
     - As ``mesh_drain``, with every core of cluster 0 also waiting on a
       DRAM load. Cluster 0 must not reach the barrier while the channel
       is closed, and every other cluster must finish its reads of cluster
       0, so cluster 0's network interface serves them with its own word
       requests stuck.
     -
   * - ``reset_epoch``
     - both
     - The first and third boot lines answer after 2000 to 3000 cycles.
       The cluster boots the first line, and while its refill is out
       ``ndmreset`` is pulsed twice, 0 to 60 cycles apart, with
       ``BOOT_ADDR`` set to the second and then the third line. A system
       bus read into the cluster during the second pulse must fail. The
       first refill must return after the second reset has ended, the
       harts must read as unavailable after each pulse until then, no
       refill of the third line may start before it, and the core must run
       the third line.
     - DR-7, R-3
   * - ``reset_epoch_load``
     - both
     - As ``reset_epoch``, with a fast boot line whose load of its exit code
       from DRAM is the slow read. The stale read is a core load, and the
       third line's load must return its own word.
     - DR-7, R-3
   * - ``boot_address``
     - both
     - The host waits until the harts of cluster 0 read as available, so
       the cluster has left reset with the reset value of ``BOOT_ADDR``.
       It then writes another entry to ``BOOT_ADDR`` and sets ``FETCH_EN``.
       The first AXI read must cover the new entry, and the program ends
       with code 1 if it was started from the old one.
     -
   * - ``serial_store``
     - both
     - Core 0 makes one ``vsoxei8`` of a whole LMUL=8 group into DRAM,
       with every write response 200 to 250 cycles late. Each element
       waits for the response of the one before, so the instruction takes
       longer than the lockstep match window, and its stores must still
       match the reference. On the large build elements i and i + 128
       write one byte, and the later element must remain.
     -

The mesh programs synchronize their clusters through the host, because
the barriers of the event unit are per cluster and a spin on a remote word
would read values whose timing the reference cannot follow. Core 0 of each
cluster writes ``HOST_IRQ`` once its cores have arrived at barrier 0 and
waits for a doorbell. When every interrupt line is high, the harness clears
the interrupt status and rings every doorbell. In lockstep the reference
sees the same register writes. Without the trace it runs the program
beforehand, and the harness rings its doorbells whenever all of its harts
wait. ``mesh_traffic``, ``mesh_fetch``, ``mesh_vector``, ``mesh_order``,
``mesh_dma``, ``mesh_drain`` and ``mesh_drain_loads`` can run in lockstep.
``mesh_order`` spins on flags that another cluster sets, so it declares the
flags and its racing words as race ranges of the reference, whose scalar
loads take the RTL's value. The harness checks those values itself, and
without the trace only the loads after the second flag are compared with
the reference. The reset tests and ``mesh_bank`` compare end state only,
and ``dma_queue``, ``reset_qchannel_traffic``, ``reset_epoch`` and
``reset_epoch_load`` check themselves.

Softmax cycles are measured by the program. It reads ``mcycle`` right
before the first ``vle16`` and right after the ``fence`` that follows the
last ``vse16``, and stores both in DRAM. The figure is that of the second
row, which runs the same code as the first, warm in the instruction cache,
with its input already in shared memory. That is how the kernel runs on
every row of a layer but the first. The first row, whose window includes
instruction-cache refills from DRAM, is reported beside it as ``cold``. On
the small build a row does not fit in the register file, so the program
takes it in strips of VLMAX elements, and the figure is reported only.

The GEMM computes C = A x B with A, B and C 64x64 INT8 matrices. Core 0
brings A and B into shared memory with two DMA descriptors and releases
the other cores with a software event. A is stored row-major with rows
padded to 68 bytes, which puts the eight rows of a block on different
banks. B is packed by the harness so that each word holds four
consecutive k of one column, so one unit-stride ``vle32`` at LMUL=2 loads
four k of 16 columns (8 on the small build). Each core takes an equal
share of the rows and works in blocks of 8 rows by VLMAX columns. A block
keeps eight accumulators, and for every four k it loads B once and issues
eight ``vdot4.vx``, one per row, each with a scalar load of four A bytes.
The block is then requantized with ``vrequant.vx`` (the scale is drawn per
seed, the shift is 16), packed four rows to a word as B is, and stored.
After a ``fence`` and a barrier core 0 returns C with the DMA. Each core
records ``mcycle`` around its compute loop, and core 0 also around the
whole kernel, from before the first DMA push to the completion of the
last. The figures are the MACs of one core (64^3 divided by the cores)
over the slowest core's compute loop and over the whole kernel, against a
peak of 16 MACs per cycle per core (8 on the small build).

The vector programs run on every core of cluster 0 and of the last
cluster at once, each core in its own 8 KiB of its cluster's shared
memory, and are compared in lockstep. They work from a pool of random
words with an edge value (zero, all ones, the most negative and most
positive numbers of each width) in every eighth word. Each instruction
form is a short stub, and a loop runs it in every configuration with new
sources and a new scalar operand. One of the two runs of each form and
configuration (unmasked and masked) starts at a random nonzero ``vstart``,
except for the reductions, ``vcpop.m`` and ``vfirst.m``. After each
instruction the whole destination group goes to a ring in shared memory
with a ``vse8`` at VLMAX, so tail, masked-off and prestart elements are
compared too, which the specification leaves undisturbed. Indexed accesses
use an index table of distinct offsets, so that an unordered store has one
outcome, and a zero stride is used for loads only. Since the vector
register file and shared memory start with random contents, every register
and every byte that is read is written first. At the end each core folds
its ring into one register group and stores it to DRAM for the end-state
comparison. The cores of a cluster meet at barrier 0, the last cluster
raises its host interrupt, and the harness answers with a doorbell to
cluster 0, whose core 0 ends the test. The scoreboard of each vector unit
carries its own concurrent assertions, which are compiled into both
harnesses with every other assertion of the RTL, and a failing assertion
fails the test.

Power tests
-----------

The power tests drive cluster 0 from the host with doorbells and watch its
progress through marks that the programs post to DRAM. The harness never
reads a core's state directly, so a core that should sleep is shown to
sleep by the absence of its marks over a fixed window (2000 cycles), and a
core that should wake by their arrival within a bound. Stops are answered
through the Q-channel model, and after an accept the cluster boots again
from ``BOOT_ADDR`` while its shared memory keeps its contents. The
programs use this to read back, after the reboot, a result that was still
in flight when QREQn fell.

``qchannel_barrier_dma`` cannot align three events inside the event unit
from the ports, so it sweeps them. The last core of cluster 0 sleeps on
its doorbell while the other cores sleep at barrier 0. The doorbell value
carries a delay. The core pushes a 256-byte DMA copy within its own
shared memory, reads ``mcycle``, waits that delay (a loop of 4-cycle passes
entered through zero to three single-cycle ``nop`` instructions), reads
``mcycle`` again, and then reads ``EVT_STATUS``, arrives and reads
``EVT_STATUS`` once more. The difference of the two ``mcycle`` reads is
the arrival offset. We first step the delay by whole passes until the
DMA bit is already set in the first status read, then fill in every
single-cycle delay around that point. An arrival offset at which the DMA
bit is clear in the first read and set in the second brackets the
completion. Because the offsets on both sides of that bracket are hit too
and the offsets advance one cycle at a time, one of the runs has the
arrival in exactly the completion cycle. The test fails if an offset in
or next to the bracket is missing, or if one offset is seen with two
outcomes. For each offset in the bracket the run is then repeated 16
times, with QREQn falling 0 to 15 cycles after the point where the arrival
was measured relative to the doorbell, which covers the unknown latency
from the doorbell write to the wake. In the small build on seed 1, for
example, the bracket spans offsets 34 to 37, and 64 requests are made
across it.

``qchannel_vector`` reports the Q-channel answer and its latency for each
offset. Accepts that take longer than the one at the largest offset
waited for the vector unit to drain, and are counted as
``vector_q_accept_after_drain``.

Random programs come from ``dv/harness/gen_random.py``. A seed gives one
source for both builds. Each core runs about 1500 instructions of its own:
RV32IM arithmetic with corner values, loads and stores of every width to
private windows in its shared memory, DRAM, L2 and cluster 1's shared
memory, AMOs, LR/SC loops, short forward branches, ``vsetvli`` with every
SEW and LMUL, vector arithmetic (masked and unmasked), compares and mask
logic, reductions including the widening ones, unit-stride, strided
(including a 128-byte stride that puts every lane on one bank) and
indexed accesses, and the custom-0 instructions. Misaligned accesses,
``ecall``, illegal vector instructions and bus errors trap into a handler
that logs cause, ``mtval``, ``vstart`` and ``mepc`` and skips the
instruction. At the end every core writes its registers, vector registers,
windows and trap log into a signature, which is compared with the
reference.

The RTL is the only design the harness runs. Its own checkers (the AXI
protocol and hold rules, the Q-channel handshake, the interrupt monitor and
the watchdog) fire only when the RTL breaks a rule. Every row of the mutant
table runs a unit test today, so no mutant yet shows these checkers
catching a fault.

Cover points
------------

The harness appends counts to ``cover.txt`` in each build folder, one line
per test and point. The goal is at least one hit per point over
``test-top``, except where the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Point
     - Meaning
   * - ``aw_beats_1`` to ``aw_beats_16``, ``ar_beats_1`` to ``ar_beats_16``
     - Bursts of every length on both channels
   * - ``aw_single_word``
     - Single-word writes (size 2)
   * - ``writes_outstanding_max``, ``reads_outstanding_max``
     - Highest number in flight, goal 16 each
   * - ``b_out_of_order``, ``r_out_of_order``, ``r_interleaved``
     - Responses returned out of request order, read beats interleaved
   * - ``aw_stalled``, ``w_stalled``, ``ar_stalled``
     - Valid held against a low ready
   * - ``w_before_aw``
     - Write data ahead of its address
   * - ``read_SLVERR``, ``read_DECERR``, ``write_SLVERR``, ``write_DECERR``
     - Error responses of both kinds on both channels
   * - ``reset_with_outstanding``
     - Block reset with AXI transactions in flight
   * - ``trap_cause_N``, ``trap_vstart_nonzero``, ``posted_store_interrupts``
     - Traps logged by the random programs, vector faults after the first
       element, and failed posted stores
   * - ``q_accept_C``, ``q_deny_C``, ``irq_rise_C``
     - Q-channel accepts and denies and interrupt rises per cluster
   * - ``vector_q_offset_NNN_accept``, ``vector_q_offset_NNN_deny``
     - Answer to a request NNN cycles after the doorbell in
       ``qchannel_vector``
   * - ``vector_q_accept_after_drain``
     - Accepts that waited for queued vector work
   * - ``barrier_dma_arrival_N``
     - Arrival offsets around the DMA completion, counted from the first
       offset inside the bracket (goal: one hit each from -1 to one past
       the bracket)
   * - ``barrier_dma_request_NN``
     - Request shifts swept across each bracketed arrival (goal: every
       shift from 00 to 15 once per bracketed offset)
   * - ``remote_access_qactive``
     - QACTIVE raised by remote accesses to a stopped cluster. The
       interface specification does not require it, so it is recorded only.
   * - ``vector_dma_pending_polls_C``
     - Status reads in ``vector_chain`` that found a DMA copy of cluster C
       still pending when core 0 waited for it, which shows that the DMA
       writes overlapped the contention rounds
   * - ``order_read_after_write_response``
     - Reads of a racing word in ``mesh_order`` that the AXI bridge let
       through within 8 cycles of the write response to that word, so
       they waited for it
   * - ``order_new_before_flag``, ``order_new_after_unfenced_flag``,
       ``order_shared_new_after_unfenced_flag``
     - Racing loads in ``mesh_order`` that saw the new value before the
       first flag and after it, in DRAM and in shared memory (recorded
       only, both orders are legal)
   * - ``drain_reads_done_with_ar_closed``
     - Runs of ``mesh_drain`` and ``mesh_drain_loads`` in which every
       remote read finished with ``ARREADY`` low
   * - ``epoch_stale_after_second_reset``
     - Refills and loads from before two quick resets that returned after
       the second one ended

Running
-------

``make test-top`` builds both harnesses and runs every test of both
builds. ``make test-top-large`` and ``make test-top-small`` run one build.
Each prints a line per test and ``top: N passed, M failed``. The seed is
``TOP_SEED`` (1 unless set), and it also seeds Verilator's random initial
state. ``TOP_TRACE=0`` builds without the trace monitors, so that the
tests compare end states. Note that the harness is not rebuilt when only
``TOP_TRACE`` changes, so such a build goes into its own folder (for
example ``BUILD=build/notrace``). ``TOP_WAVES=1``
lets a test write an FST file with ``+waves=FILE``. Logs are kept per test
in ``build/harness/top-large`` and ``build/harness/top-small``.

A single test runs as
``build/harness/top-large/Vfm_dut +test=ordering +seed=1 +sw=build/sw +random=build/harness/random +verilator+seed+1 +verilator+rand+reset+2``.

Results
-------

The last full run was ``.ci/run`` on a clean checkout, with seed 1 and six
job slots. It ended with ``ci: 5951387 passed, 6 failed``, and the top-level
suite with ``top: 104 passed, 5 failed``. Those five are the tests listed in
``dv/tests/known_failures.txt``, each with its reason. The sixth failure was
``test-gating-table``, because the gating table had been generated before
the last changes to the cluster RTL. The table was then regenerated with
``make gating-bits``, and ``test-gating-table`` and ``gating_barrier`` were
run again on both builds.

Lockstep comparison costs about a fifth more wall time on the small build
(233 s against 190 s for its first 16 tests).

Known issues
------------

The open items are listed once, under Known issues in the README.

Continuous integration
----------------------

``make ci`` is the test command of the README and of ``.ci/run``. Its four
stages (elab, lint, test and mutants) run in one make with ``-k`` on
``JOBS`` job slots. The tests start first, because the top-level
harnesses and their tests are the longest chain, and the mutants come last,
so that the copies they compile find the unit models in the compiler cache. For every stage the run prints how long
after the start it finished, and then the total. Every target prints a
closing line ``NAME: N passed, M failed``. The run ends with the sum of
these lines, for example ``ci: 212 passed, 3 failed``, and a target that
ends without its line counts as one failure. The exit status is non-zero
when any stage failed. Failures listed in ``dv/tests/known_failures.txt`` are counted in
the sum but do not fail the run.

Every module of both builds goes through Yosys's checks, but only the small
build is also flattened and checked as a whole. Flattening the large build
costs about 20 CPU-minutes in one Yosys job, and the two builds share every
module, so the checks across module boundaries are left to the small build.

The slang front end makes one module per instance, about 2,500 in the large
build, and the per-module checks then took about 24 CPU-minutes, most of
them in ``proc_dlatch``. ``syn/elab_dedup.py`` therefore merges the large
build's modules that are identical once their generated names are
renumbered and their submodules are replaced by their merged names, which
leaves 99 distinct modules. Merged modules are equal netlists, so the checks
see exactly what they saw before. ``make elab-large`` now takes about
150 CPU-seconds: 107 s to read the design, 16 s to merge and 25 s for the
checks.

The time goes into C++ compiles of Verilator models, so the build is set up
to compile each file once and to keep both cores busy:

* Every Verilator rule writes the model and then compiles it with a
  recursive make, so the compiles of all models share the job slots of the
  top make.
* Compiles go through ``ccache`` when it is installed (``.ci/run`` installs
  it). The cache is kept in ``build/ccache``, and mutant copies use the
  same cache, so a mutant only recompiles the files its fault changes.
* Both top-level harnesses link the reference model library that
  ``test-refmodel`` builds, instead of compiling the model twice more.
* Every top-level test is a make target of its own
  (``build/harness/top-large/NAME.result``), so the tests of both builds
  run as parallel jobs. Each prints its result line, and an unexpected
  failure also prints the tail of its log.
* Every mutant is a make target of its own and runs its test in a copy of
  the tree with a recursive make. A mutant counts as killed only when its
  test ran and reported more failures than the known issues it lists. A
  build error or a time-out is reported as such and fails the run.
* ``test-vector`` takes known issues from the same list. A check of the
  vector testbench that names itself in its failure line, as in
  ``(check dot_memory_rate)``, is known when the list has a line
  ``vector BUILD NAME reason``.

Run time
~~~~~~~~

The figures below were taken with ``taskset -c 0,1`` and ``JOBS=2`` on a
machine with 8 cores that other work shared at the same time (load average
20 to 40), so the wall times are several times what a machine of our own
would give. The CPU time (user) is the better guide.

.. list-table:: Before the rework, one target at a time
   :header-rows: 1
   :widths: 40 20 20 20

   * - Make target
     - Wall
     - User CPU
     - Note
   * - ``make lint-large``
     - 512 s
     - 135 s
     -
   * - ``make lint-small``
     - 77 s
     - 24 s
     -
   * - ``make elab-small``
     - 410 s
     - 108 s
     - run alone on one core
   * - ``make elab-large``
     - more than 49 min
     - more than 10 min
     - stopped in the check of the hierarchy
   * - ``make test-icache``
     - 51 s
     - 41 s
     -
   * - ``make test-ebp``
     - 121 s
     - 52 s
     -
   * - ``make test-dma``
     - 554 s
     - 191 s
     - simulation 0.3 s per seed
   * - ``make test-core``
     - 203 s
     - 80 s
     - simulation under 0.1 s per program
   * - ``make test-csr``
     - 60 s
     - 25 s
     -
   * - ``make test-debug``
     - 70 min
     - 260 s
     - 523 s of system time

The other test targets and the mutants were not timed before the rework.
Nearly all of the time above is the C++ compile of the models, and the
simulations take seconds. Compiling the unit models at ``-O0`` was tried on
``test-csr`` and made each of its seeds take 8.5 s of CPU instead of
1.3 s. At ``-O1`` instead of Verilator's default ``-Os`` the DMA testbench
compiled in 96 s of CPU instead of 200 s and ran as fast (0.22 s against
0.21 s per seed), so every model compiles at ``-O1``. The top-level harness
and the vector and shared-memory testbenches already passed ``-O1`` in
their own flags, and the NLU testbench keeps ``-O2`` because its test runs
every 16-bit input.

.. list-table:: After the rework, targets timed so far
   :header-rows: 1
   :widths: 40 20 20 20

   * - Make target
     - Wall
     - User CPU
     - Note
   * - ``make test-top-small JOBS=1``
     - 82 min
     - 415 s
     - 566 s of system time, 15 tests
   * - ``make test-icache test-router test-nlu JOBS=2``
     - 199 s
     - 193 s
     -
   * - ``make ci CI_STAGES=mutants MUTANT_UNITS=ebp JOBS=2``
     - 115 s
     - 112 s
     - three mutants, empty cache

Checking only the flat design took ``make elab-small`` from 108 s to 65 s
of CPU, but the check of each module finds undriven nets behind outputs that
the flat design drops, so both checks stay on the small build.

The whole ``make ci`` was first run on a clean checkout as ``.ci/run`` runs
it, restricted to six cores (``taskset -c 2-7``, so ``JOBS`` = 6) while
another Yosys job ran beside it. It took 23 min 26 s, and the large build's
elaboration, one Yosys job of 23 min 24 s, set the time.

With the merged elaboration, the ``-O1`` compiles and the tests started
first, ``make ci JOBS=2`` was run on a clean checkout restricted to two cores
(``taskset -c 0,1``) while a six-core CI run and a synthesis job used the
other cores. It took 67 min 17 s, so the limit of 30 minutes is missed. That
run was made on the commit before the load-store unit's abort fix, where
``random_errors_1`` on the large build ran to its watchdog of 2,500,000
cycles and ``random_errors_2`` stopped on an assertion. The test stage
counts most of the time. The top-level suite now holds 70 tests on the
large build and 65 on the small one. Of the parts timed one by one, the
small build's harness compiled in 370 s of CPU, a core mutant took about
45 s of CPU (38 mutants run in CI), and the large build's tests of the
earlier suite took from under 1 s to 34 s of CPU each.

On the commit with the abort fix, ``.ci/run`` on six cores
(``taskset -c 2-7``) took 26 min 19 s, and its only failures were the
listed known issues.

Debug and counter tests
-----------------------

The debug tests drive the debug module the way an external debugger would,
through the ``DMI[n]`` window of the host registers. The harness class
``Debugger`` (``dv/harness/fm_debugger.h``) selects a hart with
``hartsello``, halts and resumes it, steps it with ``dcsr.step``, runs
abstract register commands through ``command`` and ``data0``, and reads and
writes memory through ``sbcs``, ``sbaddress0`` and ``sbdata0``. Every wait
on the debug module is bounded (4000 cycles for a halt or a bus access, 2000
for a command), so a hart that never halts is a failure and not a hang.

The cores run ``dv/tests/cases/top/debug_target.S``. The harness picks its
behaviour by writing ``debug_mode`` in DRAM before boot:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Mode
     - Behaviour
   * - 0
     - Every hart sets ``mscratch``, ``mepc``, ``mcause``, ``mtvec`` and
       ``vl``/``vtype`` (5, e16, m2), writes ``(0xA500_0000 | hart << 8) + i``
       into every ``xi`` and spins on one jump (``debug_spin``). A step
       sequence at ``debug_step_code`` holds an ``addi``, ``vle16.v``,
       ``vadd.vv``, ``vse16.v`` and an illegal instruction.
   * - 1
     - The cores of cluster 0 meet at barrier 0. Core 0 arrives only after
       a host doorbell, so the others sleep in their wait loads until then.
   * - 2
     - Every hart sleeps in WFI.
   * - 3
     - Hart 0 adds 3 twice per iteration into an LMUL 8 group and stores
       each partial sum to its own slot in shared memory, 24 times. Slot i
       must hold 6 (i + 1) in every element.

Because the values are planted by the program, an abstract read has one
right answer without the reference model. Where the program's behaviour
does not depend on the debugger (mode 3 and the counter program), the
reference model runs it too and the end state and exit code are compared.

The counters program ``dv/tests/cases/top/counters.S`` runs on cores 0 and
1 of cluster 0. Core 0 takes a snapshot of ``minstret``, ``mcycle`` and
``mhpmcounter3`` to ``mhpmcounter8`` around five straight blocks of 32-bit
instructions. Since a block has no branch, its ``minstret`` difference is
the distance between its two labels divided by four, and the reference
model must give the same number. The event counts are checked against
bounds worked out from each block:

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - Block
     - Contents
     - Bounds
   * - 1
     - 8 ``vadd.vv`` at LMUL 1 and 24 ALU instructions, no data access
     - Vector instructions 8, sleep requests 0, data-port stalls 0. The
       block spans L cache lines (6 in both builds) that no core has
       fetched, so L0 misses are L - 1 to L + 1 (the first line can be
       fetched before the first counter read, the line after the block
       before the last one), and shared-cache misses are L - 1 to the L0
       count.
   * - 2
     - 3 wait loads, each on a software event the core sends itself
     - Sleep requests 3, vector instructions 0
   * - 3
     - 4 pairs of ``vse32.v`` and a ``lw`` of the same word
     - Vector instructions 4, vector stall cycles at least 4, since each
       load waits for the store before it
   * - 4
     - The same kinds of work with ``mcountinhibit`` at ``0x1FD``
     - Every difference 0
   * - 5
     - 8 ``vadd.vv`` at LMUL 8, back to back
     - Vector instructions 8, vector stall cycles at least
       (8 - 4 - 1) x 16 - 8 = 40, because each instruction holds the lanes
       for 16 cycles and the issue queue has four entries

The program also reads the upper halves of the event counters (zero), and
reads seven counters in user mode twice. With ``mcounteren`` clear every
read traps (8 traps with the ``ecall`` back), with ``mcounteren`` at
``0x1FD`` none does (1 trap). Meanwhile core 1 sleeps in a wait load while
core 0 counts its own cycles over a 3000-iteration delay loop and then
wakes it. Core 1's ``mcycle`` over the sleep must stay below a quarter of
core 0's count, and its ``minstret`` must match the label distance exactly,
so a count is neither lost nor doubled across the gated stretch.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``debug_run_control``
     - ``dmstatus`` version and authentication, ``hartinfo``,
       ``abstractcs``, the ``hartsello`` width (5 bits large, 3 small) and
       a nonexistent hart. Every hart is halted alone (``haltsum0``,
       ``dcsr.cause`` 3) and resumed (``resumeack``, running), a running
       hart's resume is acknowledged, and every cluster is halted and
       resumed as a whole.
   * - ``debug_registers``
     - Every GPR of every hart and ``mhartid``, ``mscratch``, ``mepc``,
       ``mcause``, ``mtvec``, ``dpc``, ``dcsr``, ``mstatus``, ``vl``,
       ``vtype``, ``vstart``, ``vlenb``, ``mcycle`` and ``minstret`` (which
       must not move while halted). Writes of every GPR, ``x0``,
       ``mscratch`` and ``mepc`` on one hart per cluster. ``cmderr`` 2 for
       a 64-bit access, ``aarpostincrement`` and a quick access, 3 for a
       missing CSR and a write of ``mhartid``, 4 for a running and a
       nonexistent hart, a command ignored while ``cmderr`` is set, and a
       command without transfer.
   * - ``debug_busy``
     - A command followed back to back by a second command, a ``data0``
       read and a ``data0`` write, on every hart. At least one must find
       the command busy and set ``cmderr`` 1. A monitor bound to the debug
       module's ports stamps every DMI request, register request and
       answer, and the test reports how many cycles after the command's
       DMI request the core answered and the next DMI request arrived.
   * - ``debug_step``
     - One hart per cluster steps through ``debug_step_code``. ``dpc``
       moves by one instruction with cause 4, the stepped ``vse16.v`` is in
       memory (read over the system bus) when the hart has halted again,
       with the tail element untouched, and the step over the illegal
       instruction halts at the handler with ``mcause`` 2 and ``mepc`` at
       the instruction.
   * - ``debug_sba``
     - ``sbcs`` reset value. Single reads and writes at both ends of every
       cluster's shared memory and L2, and in DRAM (checked against the
       DRAM model), and bursts of 8 with autoincrement and
       ``sbreadondata``. ``sberror`` 4 for every other size, 3 for a
       misaligned address, 2 for unmapped addresses, a missing cluster and
       an SLVERR range (``sbaddress0`` stays), no access while ``sberror``
       is set, and ``sbbusyerror`` for an address written during a slow
       DRAM read.
   * - ``debug_barrier_halt``
     - A core waiting at a barrier is halted. ``dpc`` must point at its
       wait load and the wait must not have completed. After resume it
       waits again, and it leaves with status 1 when the doorbell lets
       core 0 arrive (DR-9).
   * - ``debug_vector_halt``
     - Hart 0 is halted at random points of mode 3 until three halts land
       in the loop. At each, ``vl`` is VLMAX and ``vstart`` 0, and the last
       two slots stored before ``dpc`` hold their values. The run then
       ends and is compared with the reference.
   * - ``debug_ndmreset``
     - ``havereset`` after the block reset and ``ackhavereset``. With
       ``ndmreset`` set every hart is unavailable, ``haltsum0`` is 0, and
       ``BOOT_ADDR``, ``FETCH_EN``, ``IRQ_MASK``, ``data0`` and
       ``sbaddress0`` keep their values and the system bus still works.
       The two harts with a halt request halt at ``BOOT_ADDR``, the others
       boot again, and every hart reports ``havereset``. The DR-7 cases
       (ndmreset in mid-burst and in mid remote access) are not part of it.
   * - ``debug_stopped_cluster``
     - With the last cluster stopped by its Q-channel, its harts are
       unavailable, bus accesses to its shared memory give ``sberror`` 2
       while cluster 0 still answers, a resume is dropped and a command
       gives ``cmderr`` 4. A halt request set meanwhile halts the hart at
       ``BOOT_ADDR`` when the cluster restarts.
   * - ``debug_qchannel_halted``
     - Cluster 0 sleeps in WFI with hart 0 halted. A Q-channel request must
       be denied, and accepted once the hart is resumed.
   * - ``counters_software``
     - Blocks 1 to 4, ``mcountinhibit``, ``mcounteren`` and the upper
       halves, as above.
   * - ``counters_vector_stall``
     - Block 5.
   * - ``counters_gated``
     - Core 1's counters over its sleep.
   * - ``counters_abstract``
     - The last hart is halted before its first fetch (``dpc`` at
       ``BOOT_ADDR``) and stepped 52 times beside the reference model.
       ``dpc`` must match the model after every step, every GPR at the end,
       and ``minstret`` read through abstract commands must have advanced
       by exactly 52, as in the model. ``mcycle`` must have advanced by at
       least 52, an L0 miss must be counted, and a step with every counter
       inhibited must leave ``minstret`` alone.

All of them run on both builds in ``make test-top``.

The counters also have a unit test of their own, ``make test-counters``
(``dv/tb/csr/tb_core_counters.sv``), because the top-level programs cannot
reach a wrap or every inhibit and enable bit in reasonable time. It drives
``fm_core_csr`` alone against a model of the counters: ``mcycle`` and
``minstret`` (64 bits), the six event counters (32 bits, upper halves zero)
with random event inputs, ``mcountinhibit`` and ``mcounteren`` with their
implemented bits, wraps of every counter, writes near a wrap, resets, and
every user-mode counter read after an MRET to user mode, which must trap
exactly when its ``mcounteren`` bit is clear. Each of three seeds runs
20,000 random cycles. The mutant table's unit ``counters`` draws only the
lines of ``fm_core_csr.sv`` that name a counter, ``mcountinhibit``,
``mcounteren`` or an event, and ``test-counters`` must kill its rows.
``make test-counters`` took 31 s of wall time with its compile, and the
four ``counters`` mutants took 125 s on two jobs with an empty compiler
cache. Two of them were caught by the unit's own assertions on the carry
flags before the model's checks ran.

Formal proofs
-------------

The formal proofs cover the units whose correctness rests on a handshake or
an invariant that simulation reaches only by chance: the power controller,
the router, the shared-memory crossbar and the event unit's barriers. Each
proof wraps one unit in a small top in ``dv/formal`` whose assumptions stand
for the unit's neighbours, and SymbiYosys proves the assertions of that top.
Every property is an ``assert property`` of one expression, so that Yosys
reads it. The simulation binds (``*_sva.sv``) state the credit, framing and
gating rules again as concurrent SVA.

.. list-table::
   :header-rows: 1
   :widths: 26 48 12 14

   * - Make target
     - What is proven
     - Method
     - Run time
   * - ``formal-fm_power_qchannel``
     - Q-channel handshake of a four-core cluster against an AMBA-compliant
       controller: QACCEPTn and QDENY change only in answer to QREQn and
       never together, the answer comes within a bound, a deny cause at the
       fall of QREQn is denied in the next cycle, and an accept needs a
       drained cluster with no deny cause since the request. The reset is
       held four cycles with the clocks running before the gate, QACCEPTn
       falls one cycle after the gate and rises two cycles after QREQn, and
       the clocks run before the reset is released. Under the clock-gate
       rule, a unit's enable is low out of reset only while the unit is idle
       with no request at its input, every enable is on through a reset
       until the clocks stop, and every enable is off while they are
       stopped.
     - PDR, unbounded
     - 2 s
   * - ``formal-fm_power_qchannel_cover``
     - The same top reaches an accept, a release, a deny at once, a deny
       during the drain, a deny at the drain limit, one core gated and every
       other unit gated, so the assumptions leave each outcome open.
     - cover, 24 cycles
     - 6 s
   * - ``formal-fm_router_credit``
     - Credits of every input and output VC of the router at (1,1) of a
       3x3 mesh, with four-flit buffers as in the product, are conserved
       against neighbours that spend only the credits they hold, and a
       closed router gate never meets a flit, a grant or a traversal and
       holds every control register.
     - k-induction, depth 2
     - 19 s
   * - ``formal-fm_router_packet``
     - On the gated buffers, every flit on a watched output VC keeps its
       VC, packets start with a head flit and are not interleaved, and the
       body flits of a packet come from one input in arrival order.
     - k-induction, depth 3
     - 71 s
   * - ``formal-fm_router_packet_cover``
     - A body flit leaves on the watched output VC while other flits wait
       in the buffers.
     - cover, 8 cycles
     - 59 s
   * - ``formal-fm_tcdm_order``
     - Shared memory with three ports and two banks: one response per
       accepted request exactly two cycles later, one grant per bank, a
       read-modify-write keeps its bank for the next cycle, and a closed bank
       or reservation gate finds nothing to do.
     - k-induction, depth 6
     - 3 s
   * - ``formal-fm_tcdm_data``
     - Every read and AMO response to one symbolic word matches a model of
       that word.
     - k-induction, depth 8
     - 78 s
   * - ``formal-fm_ebp_barrier``
     - A barrier releases exactly when its last participant arrives, sets
       the barrier event of every participant and no other, and wakes a
       waiting core within two cycles.
     - PDR, unbounded
     - 12 s
   * - ``formal-fm_clock_gate_model``
     - The clock-gate model below loads flops behind two gates in series
       exactly when plain clock enables would.
     - PDR, unbounded
     - 1 s

The run times are wall times of one ``make formal`` (251 s in all) on a
machine with 8 cores that other work loaded to about 17 at the same time.

Clock gates in the proofs
~~~~~~~~~~~~~~~~~~~~~~~~~

The proofs read the real latch-based ``fm_clock_gate``. After flattening,
``dv/formal/fm_gated_clocks.ys`` runs the Yosys pass ``formalff
-declockgate`` twice, which turns every latch-and-AND gate into a clock
enable on the flops and RAM ports behind it. The second pass is needed for
the router's buffer entries, whose gates sit behind the router gate. A
selection check then fails the run if any flop is still clocked by a gated
net, and SymbiYosys itself stops on a derived clock. The proofs therefore
run on one clock, which matters because the router with an enable-honouring
gate under ``multiclock on`` did not finish in 30 minutes.

Router packet order
~~~~~~~~~~~~~~~~~~~

Each input flit carries its input port and VC in its low data bits, and the
flits of one VC index carry a sequence number per input port. The output VC
that is checked is chosen freely in the first cycle and then held, so one
proof covers every output VC while it tracks the packet state of only one.
The checks alone are not inductive, and PDR had not proven them for
two-flit buffers after 20 minutes. The proof therefore also asserts an order invariant: the flits of
each buffer sit behind the read pointer in arrival order with consistent
framing and routes, the traversal stage and the output register continue
the packet that holds the watched VC, and any body flit waiting for it
belongs to that packet. With it the set is inductive at depth 3. In BMC
runs of depth 8 on copies of the router, the proof caught a head flit that
takes an owned VC, a waiting slot that ignores the credit return and an
ownership released by the head instead of the tail, and the credit proof
caught an output credit that is not spent on a grant.

Two assumptions go beyond the neighbours. The test enable is held low,
because in test mode every entry gate is open and the buffers no longer work
as queues (the pin is tied low in function). The credit invariants are
taken as given, because ``formal-fm_router_credit`` proves them for every
reachable state of the same top with the test enable free.

Limits
~~~~~~

The power controller is proven with a drain limit of 6 cycles instead of
4096. The rules do not depend on the limit's value, and PDR needs about one
frame per count (a run with 4096 was stopped at frame 544 after a minute).
The shared memory is proven with three ports and two banks of sixteen
words. The router's order invariant has no simulation counterpart, because
it relies on the sequence stamps of the proof's own traffic.

Running
~~~~~~~

``make formal`` runs every ``.sby`` file in ``dv/formal`` one after another
and prints ``NAME: PASS in N s`` or a failure line for each, then ``formal:
N passed, M failed``. ``make formal-NAME`` runs one proof, and the logs are
kept in ``build/formal``. A proof passes only when SymbiYosys reports PASS.
A counterexample, an induction that does not close, a time-out
(``FORMAL_TIMEOUT``, 1800 s unless set) or a tool error fails it.

``make formal`` is not part of ``make ci`` because of its run time, about 5
minutes of one core on a loaded machine, most of it in the router packet
proof and the shared-memory data proof. It should be run after any change
to the power controller, the router, the shared memory, the event unit, the
clock gate or the files in ``dv/formal``.

Layout and netlist checks
-------------------------

A release also passes ``make pnr`` and ``make gls``. Both run outside
``make ci``, because a layout takes about an hour per unit and the netlist
checks need a synthesis of the whole small build.

Layout
~~~~~~

``make pnr`` takes every unit of ``PNR_UNITS`` in ``mk/syn.mk`` through the
stock OpenROAD flow on ASAP7, one unit at a time, from ``syn/config.mk`` and
``syn/fm.sdc``. ``make pnr PNR_TOP=fm_router`` (or ``make pnr-router``)
lays out one unit. Units are laid out whole. The memory tile (42,133 cells
before placement) and the DMA (45,867) are the only ones past 40,000 cells,
and most of their area is macros, so they are not cut down. The shared
memory, the cores, the vector units and the clusters are not laid out.

After the flow's last step, ``syn/signoff.tcl`` reads the routed block with
its extracted parasitics and writes ``fm_signoff.rpt`` next to the flow's
reports. The run passes only when all of the following hold:

* no negative setup or hold slack at the slow (``WC``) and the fast
  (``BC``) corner in any path group, with propagated clocks, and every
  counted check finds register-to-register paths;
* every signal net with two or more pins has wiring;
* the router's last DRC report (``5_route_drc.rpt``) lists no violation.

The script stops with an error, which fails the run, when the parasitics or
the DRC report are missing or when the DRC report has a line it cannot
read. It also adds up the hold buffers that the flow's repairs after clock
tree synthesis and after global routing report in their logs, and it fails
when either log has no result from its hold repair. The report ends with
``verdict: PASS`` or ``verdict: FAIL``, and ``make pnr`` prints the summary
from the line ``summary`` on.

The SDC gives every data port a minimum and a maximum delay. Until clock
tree synthesis both sides of a port see an ideal clock. After it, our own
registers see the propagated tree, while the input minimum delay (46 ps)
still counts from the latency-free clock edge at the port. Every input
then shows a hold violation of about one insertion delay. In the router
that is 543 ps at the slow corner, through the block's clock gate, the
tree and a buffer entry's own gate, so the first input misses hold by
461.1 ps at the slow corner and 243.0 ps at the fast one. The flow's
repair then inserts hold buffers on each of the 11,408 failing endpoints
until it reaches its limit of a fifth of the cells (7,125 buffers, with
416.9 ps still missing) and stops the layout with RSZ-0060. This has to be
fixed in the SDC, which must place the input minimum delays on the launch
edge of a neighbour in the same tree.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - Worst setup, slow and fast corner
     - Worst hold, slow and fast corner
     - Result
   * - ``fm_rr_arbiter``
     - 49
     - 6 um²
     - +1300.9 ps, +1406.7 ps
     - +40.9 ps, +43.9 ps
     - passes, no hold buffers (``make pnr PNR_TOP=fm_rr_arbiter``)
   * - ``fm_router``
     - 30,511 before placement
     - 6,636 um² after placement
     - +776.8 ps, +1272.0 ps after clock tree synthesis
     - -461.1 ps, -243.0 ps after clock tree synthesis
     - stops in clock tree synthesis (``make pnr PNR_TOP=fm_router``)
   * - ``fm_memtile``
     - 42,133 and 68 macros before placement
     - 223,498 um², 217,890 of them macros
     - not reached
     - not reached
     - stopped in macro placement after 26 minutes
   * - ``fm_dma``
     - 45,867 and 4 macros before placement
     - not run
     - not run
     - not run
     - not run

The slack figures of the router after clock tree synthesis use placement
parasitics and were taken in a separate OpenROAD session on the flow's
placed block, because the flow stops before it writes its own.

Netlist checks
~~~~~~~~~~~~~~

``make gls`` checks the synthesized netlist of the small build
(``GLS_TOP=fm_top``, ``GLS_PARAMS="SMALL 1"`` unless set). It runs only
the flow's synthesis step (``make gls-netlist``) and then two checks:

* ``make gls-reset`` simulates the netlist in Icarus with the platform's
  cell models and our own models of the fakeram macros
  (``syn/gls/fm_macro_models.sv``). Every flop, latch and macro starts
  unknown, every payload input is held unknown while the valid and select
  inputs are held low, and ``syn/gls/tb_top_reset.sv`` asserts the reset
  for 16 cycles. It then fails on any unknown value of a
  control output (APB ready, every AXI valid and ready, the Q-channel
  outputs and the interrupts) in any of the 256 cycles after the reset.
* ``make gls-top`` runs one top-level test (``GLS_TEST``, ``tiles`` unless
  set) of the C++ harness on the netlist in Verilator. Yosys gives every
  cell the logic of its Liberty function and flattens the netlist first,
  and the clock gate, whose Liberty view has no function, comes from
  ``syn/gls/fm_icg_model.sv``. The commit monitors need the RTL hierarchy,
  so the test compares end states (as with ``TOP_TRACE=0``).

Another top can be given, for example ``make gls-reset GLS_TOP=fm_router``,
which uses ``syn/gls/tb_router_reset.sv``. The router's netlist (30,511
cells) passes it, and Icarus takes under a minute.

The small build synthesizes to 1,530,242 cells (2.8e5 um²) in 1 h 55 min,
77% of it in ABC, with a peak of 1.5 GB. Icarus could not elaborate that
netlist on a machine shared with other jobs. With the platform's cell
models it had taken 13.4 GB after two minutes, and 12.6 GB with cells
written from their Liberty functions, and both runs were stopped there.
So neither ``gls-reset`` nor ``gls-top`` has run on the whole small build.
