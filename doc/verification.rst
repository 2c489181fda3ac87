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
       no write that overlaps an outstanding read). A test can instead
       have every burst answered a fixed latency after its address
       handshake (AR, or AW and at least one cycle after the last W beat),
       in the order of the address handshakes, with each burst's beats back
       to back and every ready high.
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
   * - Cycle profile
     - Monitors bound into every core and vector unit (``fm_dv_core_monitor``
       and ``fm_dv_vector_monitor``) put each cycle of the core, the
       sequencer and each vector pipe into one class and report it to the
       harness, which adds the classes up between a hart's reads of
       ``mcycle``. They only read signals. The kernel tests print the
       result as ``profile`` lines (see Kernel figures).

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
the memory. A peripheral store to an unmapped offset stays in both streams
although it traps, because it leaves the core before the block answers
with the error, and the trace shows it. Vector register contents are compared through the stores and
scalar results that depend on them.

Shared memory keeps its power-up contents, which the specification leaves
undefined, so the reference cannot know what a byte holds before some master
writes it. The reference therefore keeps one written bit per shared-memory
byte. Stores, AMOs and SC of every core, vector stores of every lane, DMA
writes (local or over the mesh) and the loader set it, and so do system bus
writes, which the harness follows through the ``sbcs``, ``sbaddress0`` and
``sbdata0`` writes that it makes on the APB. A scalar or vector load, an
AMO or LR, or a DMA read that touches a byte whose bit is clear fails the
test at once with the address, the hart (for the DMA, the hart that pushed
the descriptor), its pc and the cycle of the commit. This is a fault of the
test program, not of the design, and it is named before any mismatch it
would cause. Without the trace the reference runs ahead of the RTL at boot,
and such a read is reported with the cycle of the boot instead. The bits are
never cleared, because no reset clears the SRAMs. L2 is not tracked.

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
   * - ``DOORBELL``, ``MISSES``, and ``ACTIVITY[u]`` of a unit the build
       has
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

Each test is one run of the harness, selected with ``+test=NAME``. The
Builds column says where ``make test-top-release`` runs a test. ``make
test`` runs the tests of ``TOP_TESTS_SAME_PER_CLUSTER`` and
``TOP_TESTS_SAME_PER_BUILD`` in ``mk/top.mk`` and the random programs on
the small build only (see Run time). A test
prints one result line, for example
``top large softmax_random seed=1: PASS cycles=253 cold=280 together=253,253,255,253 (cold=253,253,255,253, starts within 27 cycles) worst=2.16e-05 compare=lockstep (1533 commits) timed=42``.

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
     - Cluster 0 is booted over APB. Core 0 brings 256-element Q7.8 rows
       from DRAM with the DMA and runs the kernel (two LMUL=8 ``vle16``,
       ``vmax.vv``, ``vredmax``, ``vexp.vx``, ``vwredsumu``,
       ``vrecmul.vx``, two ``vse16``) on two rows alone. Then every core
       runs two rows of its own at the same time. Core 0 returns the rows
       with the DMA and writes ``HOST_IRQ``. The harness sees ``o_irq``
       rise, clears ``IRQ_STATUS`` and sees it fall. The results must
       equal the reference bit for bit and lie within 2^-7 of the float64
       softmax of the same inputs. Rows are random in [-8, 8), all equal,
       or one maximum with the other 255 elements 5 to 7 below it.
     - DR-4
   * - ``softmax_target``
     - both
     - The random rows again, failing when the second row of core 0
       alone, or the second row of any core while all of them run, takes
       more than 256 cycles. Both builds are held to the bound.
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
   * - ``barrier_dma_align``
     - both
     - The last barrier arrival lined up with a DMA completion, a QREQn
       fall, or both, to the cycle (see below). Each run must release the
       barrier once, complete the copy with status done and deny the
       request.
     -
   * - ``qchannel_clusters``
     - both
     - Core 0 of every cluster sleeps in a wait load and folds each
       ``DOORBELL`` value into a hash with its boot count. Cluster by
       cluster, a request with ``POWER_REQ`` set must be denied with
       ``QSTATE`` 3 and leave the cluster running with its boot count and
       hash. A request without it must be accepted with ``QSTATE`` 2 and
       no AXI traffic, and after QREQn rises the cluster must boot again
       and answer the next doorbell.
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
   * - ``dma_random``
     - both
     - Core 0 of cluster 0 runs a table of descriptors that the harness
       draws: 16 random 1D, 2D and 3D shapes (rows of 4 to 512 bytes at
       random word alignments, signed strides) from DRAM to shared memory,
       L2 and DRAM, and from shared memory and L2 to DRAM and to each
       other, then one DRAM-to-DRAM row per burst length from 1 to 16
       beats. Shared memory and L2 are filled from DRAM first and copied
       back at the end. Descriptors that touch no byte another one writes
       are pushed back to back, up to eight at a time. The table itself
       is copied to shared memory first, so that the core reads it fast. Every byte of the DRAM results must match the
       reference and a byte copy of the same descriptors in the harness,
       and every descriptor must complete with status done.
     -
   * - ``axi_outstanding``
     - both
     - Core 0 of every cluster runs, and the DRAM model answers the data
       after 900 to 1100 cycles. Cluster 0 loads 4 KiB into its shared
       memory while cluster 1 loads 8 KiB, and after a host barrier cluster
       0 writes its 4 KiB back four times while cluster 1 loads 8 KiB more
       and then writes all 16 KiB back. Both clusters read at the start and
       write at the end, so the two DMAs can want more than 16 transfers
       of one kind at once. The model must see at most 16 reads and 16 writes
       outstanding (its protocol check), exactly 16 of each at its peak,
       and 16 of both in one cycle. Every byte written to DRAM must equal
       its source and the reference.
     -
   * - ``dma_port_rate``
     - both
     - Core 0 of cluster 0 copies 32 KiB (12 KiB on the small build) from
       DRAM to its shared memory and back to DRAM, one descriptor each
       way, while the DRAM model answers every burst 200 cycles after its
       address handshake, in order and with every ready high. At the ports
       the harness takes the copy's bursts from the first AR to the last R
       beat and from the first AW to the last B. Every burst waits once for
       the latency, so the figure held against the full rate of 16 bytes
       per cycle is the bytes over that window less 199 cycles, which a
       port at full rate fills exactly. The result line also gives the
       bytes over the whole window, the number of bursts, the mean distance
       between their address handshakes, the most reads and writes in
       flight, and the same figures of a second pass at a latency of one
       cycle, which are reported only. Both copies must equal the source
       and the reference.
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
   * - ``vlsu_timing``
     - both
     - Core 0 of cluster 0 alone fills its shared memory from DRAM with the
       DMA and runs each case twice, and a monitor on the vector unit's
       instruction input and lane ports times the second pass. Every access
       has a window of its own in which the lanes of a batch fall on
       different banks. Each of the seven unmasked accesses that follow a
       FENCE finds the load-store unit empty and must make its first
       request 8 cycles after the vector unit accepts it. The LMUL 8
       ``vle32.v``, ``vse32.v`` and ``vlse32.v`` (stride 8) must take 16
       batches on consecutive cycles with every lane requesting, and
       ``vle8.v`` at base mod 4 = 2 one batch for 4 bytes and two for
       4 x ``LANES`` bytes. Between two LMUL 8 loads the gap must be 0,
       2 behind a masked one and 6 before a masked one, and a load of the
       words of the store before it must make its first request 6 cycles
       after the store's last grant. Eight LMUL 1 loads must request without
       a gap, and each fifth access at least 9 cycles after the last
       request of the first. Every request must be granted in the cycle it
       is made, and the windows and loaded registers must match the
       reference. These are the figures of Interface specification, Vector
       memory timing.
     -
   * - ``vector_wait_load``
     - both
     - Hart 0 alone makes a blocking ``lw`` issue while an older vector
       instruction waits in write-back, in two ways. A ``vle32.v``,
       ``vse32.v``, ``vlse32.v`` or ``vsse32.v``, unmasked or masked, to
       the local shared memory at LMUL 1 to 8 starts from a nonzero
       ``vstart`` (12 elements before the end, and at least 3), so it runs
       serially, as does a ``vlse8.v`` at SEW 32 and LMUL 2 from
       ``vstart`` 3, and the load follows it directly or two instructions
       later. Or three to eight ``vmul.vv`` at SEW 32 and LMUL 1 to 8 fill
       the issue queue, a ``vadd.vv`` waits for an entry, and the load
       follows zero to three instructions after it. Each of the 146 cases
       runs with the load from L2, from cluster 1's shared memory and from
       DRAM (answered after 2 cycles), in lockstep. A hart that commits
       nothing for 3000 cycles fails the test, which then names the case.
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
   * - ``reset_skew``
     - both
     - Accesses on both sides of the cycle at which each port switches
       after a reset, as the Reset timing section of the Interface
       specification gives it, on a quiet mesh with every hart parked in
       WFI. Eight block resets are made. Before the first, every output is
       away from its reset value: an APB read completes in the cycle
       before the reset, cluster 0 is stopped with its doorbell rung, the
       last cluster has raised its host interrupt in ``mesh_bank`` and has
       ``POWER_REQ`` set and a request denied, and a system bus read of
       DRAM waits on a low ``ARREADY``. Each output must show its reset
       value from cycle 0. In every block reset ``o_pready``, QACCEPTn and
       QDENY must then keep their reset values to E, the AXI valids and
       ``o_irq`` to E+1 and QACTIVE to E+2. A ``BOOT_ADDR`` read with its
       access phase in cycle 0 is held until E+1 and returns the reset
       value, a ``BOOT_ADDR`` write held the same way completes in E+1 and
       is then read back, reads in E-1, E and E+1 complete in E+1, a ``DOORBELL``
       write in E+1 raises QACTIVE in E+4 and not before, a ``dmactive``
       write in E+1 completes in E+2, and the first system bus read is
       served. After the shortest ``ndmreset`` the host can make (three
       cycles), a ``dpc`` read of a hart with a halt request is made in
       E+2, E+3 and E+4, and a system bus read of the last cluster is made
       inside the pulse, two cycles on each side of the first one served.
       After a Q-channel exit of the last cluster, a ``BOOT_ADDR`` read in
       X completes in X, the ``dpc`` read is made in X+3 to X+6,
       ``dmstatus`` is read in X+3, X+4 and X+5 (unavailable, running,
       halted), and a system bus read made while the cluster is stopped
       reaches the port queue from X+1 to X+4. Each outcome must be the one
       the table gives for that cycle, and QACCEPTn must rise exactly 2
       cycles after QREQn. The stops after a block reset are checked by
       ``reset_qchannel_boot`` and those inside an ``ndmreset`` by
       ``reset_qchannel_in_ndmreset``. Accesses under mesh traffic have no
       fixed cycle and are left to the ``reset_*_traffic`` tests. The end
       of a window can be seen switching only for ``o_pready``, because
       nothing can move the other outputs that early. A reset register
       whose move by one cycle changes no cycle of the table (the memory
       tile's, a router's or the network interface's one cycle later, the
       debug module's or the event unit's one cycle earlier) is not caught.
     - DR-7, DR-10, R-11, R-12
   * - ``reset_qchannel_boot``
     - both
     - Six block resets of cluster 0, each with a host register write in
       E+1, the first cycle the APB block serves. With ``FETCH_EN``
       written, QREQn falls in E, E+1, E+2 or E+3. A request that falls in
       E or E+1 is pending while the cluster reset is still asserted and
       holds it, so it must be accepted with QACCEPTn low from E+7 or E+8,
       and the cores boot ``tiles`` after the exit. The fall in E+2 is
       decided in E+3, as the cores leave their unit reset, and must be
       denied with QDENY high from E+4, and the fall in E+3 must be denied
       at once, from E+4. ``tiles`` must run to its end after each. With
       ``POWER_REQ`` written in E+1 instead, which the power controller
       sees from E+2, a fall in E+1 must be denied in its decision with
       QDENY high from E+3, and a fall in E must be accepted with QACCEPTn
       low from E+7.
     - DR-10
   * - ``reset_qchannel_ndmreset``
     - both
     - Cluster 0 runs ``tiles`` to its end and is left quiet with
       ``FETCH_EN`` set. Four three-cycle ``ndmreset`` pulses follow, with
       QREQn falling in E, E+1, E+2 and E+3. The request in E is pending
       while the cluster reset is asserted and holds it, so it must be
       accepted with QACCEPTn low from E+7. The cores leave their unit
       reset in E+2, so the one in E+1 is decided in E+2 and must be
       denied with QDENY high from E+3, and those in E+2 and E+3 must be
       denied at once, with QDENY high from the next cycle. QREQn then
       rises again, QACCEPTn must rise two cycles after it when the request
       was accepted, and ``tiles`` must run to its end.
     - DR-10
   * - ``reset_qchannel_exit``
     - both
     - Cluster 0 is stopped right after a block reset, ``FETCH_EN`` is
       written while it is stopped, and QREQn rises in X, 0 to 63 cycles
       later. QACCEPTn must rise in X+2, and QREQn falls again in X+3, the
       first cycle in which the controller can lower it, or in X+4, X+5
       or X+6, one block reset for each. The cores leave their unit reset
       in X+4, so the request in X+3 is decided in X+4 and must be denied
       with QDENY high from X+5, and the later ones must be denied at once,
       from the cycle after the fall. ``tiles`` must then run to its end.
     - DR-10
   * - ``reset_qchannel_in_ndmreset``
     - both
     - QREQn of cluster 0 falls inside the shortest ``ndmreset``, in E-3,
       E-2 or E-1, or in E, with ``FETCH_EN`` set. The cores count as
       awake until their unit reset starts in E-1, so with core 0 spinning
       at the end of ``tiles`` the requests in E-3 and E-2 must be denied
       with QDENY high from the next cycle, and the others must be
       accepted. With every core asleep in ``qchannel`` after a block
       reset, each request is decided in the cycle after its fall and
       accepted. The test derives the cycle of QACCEPTn from the stop count
       of the Reset timing section, which takes in the unit reset cycles of
       the ``ndmreset`` from D+1, and from the rule that a cluster reset is
       not released while a stop is pending, so the falls in E-3, E-2, E-1
       and E must give QACCEPTn low from E+4, E+5, E+6 and E+7. After QREQn
       rises the cores must boot ``tiles`` from ``BOOT_ADDR`` and run it to
       its end, and no AXI read of the boot line may come before that boot
       (E+2 after a deny, X+4 after an accept). After an accept, every AXI
       burst whose address handshake falls from E+2 to X must get its
       response, and a monitor on the instruction cache's refill port and
       on the cluster's mesh output must see no refill request and no flit
       from D+1 to X+3, since nothing else sends to the cluster then. The
       same monitor must then see the boot fetch's refill request and its
       flit, so that a silent monitor fails. The boot fetch reaches the
       refill port four cycles after the boot in these runs, so a unit
       reset released
       for fewer cycles between the ``ndmreset`` and the stop would cut a
       fetch off before the monitor could see it. The stop count and the
       QACCEPTn cycle show such a release.
     - DR-10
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
   * - ``load_use``
     - both
     - Core 0 alone times loops of eight instructions per pass with
       ``mcycle``: ALU instructions, a chain of loads in which each base is
       the previous load's destination, the same chain with each load
       overwriting its own base, and eight independent loads. Each loop
       runs warm for 64 and for 32 passes, and the difference gives the
       cycles of one pass. The chains must take 5 and 6 cycles per load,
       and the independent loads exactly as long as the ALU instructions,
       as in Interface specification, Scalar core (local load and store
       timing). The loop counter, branch and branch bubbles fit in a
       chain's stall cycles, so they do not add to it.
     -
   * - ``register_rules``
     - both
     - Core 0 alone checks register rules of the specification from
       software. A read of ``FLUSH`` must return zero and a write of
       ``MISSES`` must be ignored, both without a trap. A read or write of
       an ``ACTIVITY`` offset past the eleventh counter must fault, and the
       counters of units the build lacks must read zero. After all ones
       are written to ``mie``, only bits 11 and 16 may read back set.
       ``mip`` bit 16, set by a failed posted store, must clear when
       software clears it, and a ``csrs`` of it with the interrupt enabled
       must neither set it nor raise the interrupt. WFI must wait for a
       DMA completion, enabled as the external interrupt, in machine mode
       and in user mode with ``mstatus.TW`` clear, and must be an illegal
       instruction in user mode with TW set. The program goes on after a
       failed check, so the harness can name every failed check with its
       expected and seen values.
     -
   * - ``irq_set_clear``
     - both
     - Hart 0 sets ``HOST_IRQ`` bit 0 after every doorbell, with
       ``IRQ_MASK`` set. After two rounds that bring the loop into the
       caches, two rounds without a clear fix the cycle in which ``o_irq``
       rises. Then the host writes 1 to ``IRQ_STATUS`` once per round,
       starting 0 to that many cycles plus 4 after the doorbell write. A
       clear that lands after the set gives an ``o_irq`` pulse as long as
       the gap, which fixes the clear's latency and so the offset of every
       other clear from the set. A clear in the cycle of the set or before
       it must leave ``IRQ_STATUS`` at 1 and ``o_irq`` high, a later one
       must give a pulse of exactly its offset, and the sweep must hold
       offsets below, at and above zero. A design whose clear won would
       show no rise and a zero status at offset 0. On seeds 1 to 3 of the
       small build ``o_irq`` rose 9 cycles after the doorbell write began
       and fell 3 cycles after a clear began, so the clears fell 4 cycles
       before to 9 cycles after the set.
     -
   * - ``gating_barrier``
     - both
     - Every core of cluster 0 sleeps at barrier 0 with the DMA idle. Over
       2000 cycles the harness adds up in each cycle the flop bits behind
       every clock gate of the cluster that did not rise, weighted by the
       table of ``make gating-bits``, and fails when the mean is below 95%
       of the cluster's flop bits, on either build. A doorbell then lets
       the last core arrive, and the program must end.
     -
   * - ``gating_test_enable``
     - both
     - The program of ``gating_barrier`` with every core of cluster 0 asleep
       at its barrier, the DMA idle and cluster 1 not booted. The harness
       notes which gates stay shut over 64 cycles, raises ``i_test_en``
       and, after two cycles, requires a rising edge in each of the next
       64 cycles from every gate of the block, the routers' included. After
       ``i_test_en`` falls, the gates that were shut must stay shut over 64
       cycles, and the barrier release and the program's end must follow as
       in ``gating_barrier``. The mesh must stay idle while ``i_test_en``
       is high, because the router's buffer entries then load the link
       flit. The small build has 288 gates, 172 of them in the routers, and
       all 288 were shut before and after on seeds 1 to 3.
     -

   * - ``fp_gemm8``
     - both
     - Every core of cluster 0 runs a 64x64x64 FP8 GEMM from shared memory,
       first with E4M3 and then with E5M2 codes that the harness draws
       (mostly 2^-3 to 2^2, with zeros, subnormals and values that saturate
       the result, no NaN or infinity). B is packed four k to a word, and a
       block of four rows by VLMAX columns at LMUL 4 keeps one FP32
       accumulator per row, fed by ``vfdot4.vx`` with the A word of its row.
       The block is converted back to the operands' format and packed four
       rows to a word. Every code of C must equal the harness's own
       arithmetic (exact products, one rounding per four k, then the
       conversion) and the reference. The result line gives MACs per cycle
       against a peak of 4 per lane.
     -
   * - ``fp_gemm8_target``
     - large
     - ``fp_gemm8``, failing below 75% of the FP8 peak over the compute
       loop for either format.
     -
   * - ``fp_gemm16``
     - both
     - The same GEMM with BF16 codes (2^-3 to 2^3, zeros and subnormals), B
       packed two k to a word, ``vfdot2`` and a conversion to BF16. The
       harness forms each element as two fused steps per pair of k, low
       halves first. The peak is 2 MACs per cycle per lane.
     -
   * - ``fp_softmax``
     - both
     - Every core of cluster 0 runs a 256-element FP32 row and a
       256-element BF16 row, each twice (cold, then warm), with
       ``vfredmax.vs``, ``vfexp.vx``, ``vfredsum.vs`` and ``vfrecmul.vx``
       over strips of VLMAX elements. The BF16 row is unpacked and packed
       again with shifts. Rows are random, all equal or one-dominant, so
       that every kind appears on both builds. Every probability must lie
       within 2^-7 of float64, an FP32 result must have its low half zero,
       and the output must equal the reference. The result line gives the
       warm cycles of every core.
     -
   * - ``fp_layernorm``
     - both
     - Every core of cluster 0 normalizes three 256-element FP32 rows (a
       random row, a row of one value, and a random row far from zero):
       the mean and the variance with the FP32 arithmetic, then
       ``vfrsqrtmul.vx`` with the variance plus 2^-16. Each result must
       have its low half zero and lie within 2^-7 relative plus half a
       BF16 step plus 2^-12 of float64, and the row of one value must give
       +0 throughout.
     -
   * - ``fp_gelu``
     - both
     - Hart 0 runs ``vfgelu.v`` on 512 inputs: every breakpoint (and the
       Q3.12 code of -2.1) with three FP32 steps, three BF16 steps and three
       2^-12 steps either side, the extremes and special inputs, and the rest
       of [-8, 8] evenly spaced. Inside [-8, 8] each result must lie within
       0.03 of float64 GELU, a NaN must give the canonical NaN, and every
       low half must be zero.
     -
   * - ``fp_convert``
     - both
     - Hart 0 runs all eight conversions on 256 inputs (special values, the
       FP8 and BF16 ties and limits, int32 limits and halves, narrow codes
       with ones above them, then random words), then packs FP32 rows four
       to a word as E4M3 and E5M2 and two to a word as BF16, as for a next
       layer, and unpacks them with shifts alone, the other codes still
       above. Every word must equal the harness's own conversion.
     - DR-23
   * - ``fp_chain``
     - both
     - Every core of cluster 0 and of the last cluster runs every ordered
       pair of producer and consumer among the floating-point instructions,
       loads, stores, the ALU, the multiply pipe, the NLU and the reductions,
       as read after write, write after read and write after write at SEW 32
       and LMUL 1 to 8, each result stored by a chained store.
     -
   * - ``fp_rules``
     - both
     - Hart 0 runs every floating-point instruction masked with a tail
       (``vl`` = VLMAX - 3) and from ``vstart`` 3 (``vl`` = VLMAX - 1), and
       stores the whole groups. Every instruction at SEW 8 and 16 must trap
       and leave ``vd`` as it was. Illegal conversion codes, forms and
       funct6 codes, misaligned groups, a masked ``vd`` of ``v0`` and the
       reductions from a nonzero ``vstart`` must trap, the last ones with
       ``vstart`` left set.
     - FR-3
   * - ``fp_interrupt``
     - both
     - Every core of cluster 0 runs a long stream of floating-point
       instructions, and the host rings cluster 0's doorbell 12 times, 40 to
       400 cycles apart. Every core must take every ring as a machine
       external interrupt, at least one interrupt must land inside the
       floating-point loop, and the results must equal the reference.
     -
   * - ``fp_debug_halt``
     - both
     - The same stream. The debugger halts core 0 at random times, up to 40
       times or until four halts land inside the loop. At each of those,
       ``vstart`` must read 0 and ``vl`` the stream's VLMAX, and the results
       must equal the reference.
     -
   * - ``fp_reduce``
     - both
     - Every core of cluster 0 and of the last cluster runs the three
       floating-point reductions at every LMUL, masked and unmasked, alone
       and beside the other pipes, then long sums in which each result is
       the scalar of the next, the destination used as scalar and source,
       a source from the NLU overwritten by the multiply pipe, integer
       reductions on either side, and back-to-back sums and a maximum that
       read each other's results. A reduction started at a nonzero
       ``vstart`` may run or trap, and the handler goes on after it.
     - DR-18
   * - ``fp_nlu_convert``
     - both
     - Every core of cluster 0 and of the last cluster issues every
       conversion alternating with as many ``vfexp.vx``, at LMUL 1 to 4 and
       masked among them, stores the results and feeds them back as the
       next sources, so that the multiply pipe and the NLU round in the
       same cycles.
     - DR-20
   * - ``fp_nlu_corners``
     - both
     - Hart 0 runs every floating-point NLU instruction on 32 inputs, the
       ``.vx`` forms against 16 scalars each. Every result must have its
       low half zero and equal the first matching row of the
       specification's table of special results, or its worked example, and
       every worked example must be among the inputs.
     - DR-21
   * - ``fp_rate``
     - both
     - Hart 0 times runs of 4 and 16 passes of eight back-to-back
       ``vfdot4.e4m3``, ``vfdot4.e5m2`` and ``vfdot2`` at LMUL 8, in
       ``.vx`` and ``.vv`` form, on warm code. The rate from the difference
       must reach 4 FP8 or 2 BF16 MACs per cycle per lane.
     - DR-23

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

The floating-point tests are compared with the reference as the others
are, and those that name the harness's own arithmetic also check their
results against it. That arithmetic (``dv/harness/fm_fp_check.h``) works on
exact values and is written apart from the reference model.
``fp_gelu``, ``fp_convert``, ``fp_rules``, ``fp_nlu_corners``,
``fp_interrupt`` and ``fp_debug_halt`` run on the small build only in
``make test``, like the other tests of logic that one hart or cluster has
once. ``fp_gemm8`` and ``fp_nlu_convert`` leave their large-build runs to
``make test-top-release``, because ``fp_gemm8_target`` runs the same FP8
GEMM with every check on the large build, and a conversion stream beside
the NLU loads each lane as it does in the small build.

Kernel figures
~~~~~~~~~~~~~~

Both kernels time themselves with ``mcycle``. A program keeps its readings
in shared memory and copies them to DRAM with the DMA only after the last
measured window, because a ``fence`` in a window would otherwise wait for a
posted store to DRAM, whose latency the seed sets.

Softmax reads ``mcycle`` right before the first ``vle16`` of a row and
right after the ``fence`` that follows its last ``vse16``. Core 0 first
runs a pair of rows alone, then every core runs a pair of its own at the
same time, each pair 32 bytes further along the banks than the one before,
so that cores that stream in step hit different banks. The figure of a
pair is its second row, which runs the same code as the first, warm in the
L0, with its input already in shared memory. That is how the kernel runs
on every row of a layer but the first. The first row, whose window includes
instruction fetches from the shared cache or DRAM, is reported beside it
as ``cold``. The result line gives the figure of core 0 alone
(``cycles``), then those of every core together (``together``) and how
many cycles apart their second rows started. On the small build a row does
not fit in the register file, so the program takes it in strips of VLMAX
elements. ``softmax_target`` holds both builds to 256 cycles.

The GEMM computes C = A x B with A, B and C 64x64 INT8 matrices. Core 0
brings A and B into shared memory with two DMA descriptors. While they
run, it goes once through the measured code of one block with ``vl`` = 0,
which changes no data and leaves the code in the instruction cache, and
then releases the other cores with a software event. A is stored row-major with rows
padded to 68 bytes, which puts the four rows of a block on different
banks. B is packed by the harness so that each word holds four
consecutive k of one column, so one unit-stride ``vle32`` at LMUL=4 loads
four k of 32 columns (16 on the small build). Each core takes an equal
share of the rows and works in blocks of 4 rows by VLMAX columns at
LMUL=4. A block keeps four accumulators, and for every four k it loads B
once and issues four ``vdot4.vx``, one per row, each with a scalar load of
four A bytes. The block is then requantized in place with ``vrequant.vx``
(the scale is drawn per seed, the shift is 16), packed four rows to a word
as B is, and stored. After a ``fence`` and a barrier core 0 returns C with
the DMA. Each core records ``mcycle`` around its compute loop, and core 0
also around the whole kernel, from before the first DMA push to the
completion of the last. The figures are the MACs of one core (64^3 divided
by the cores) over the slowest core's compute loop and over the whole
kernel, against a peak of 16 MACs per cycle per core (8 on the small
build).

The kernel tests also print where the cycles of a measured window went,
from the cycle profile monitors. For the GEMM the window is the slowest
core's compute loop, divided by its eight blocks (32 on the small build),
and core 0's warm-up pass is printed beside it.
For softmax it is each second row. A line gives cycles per block, for
example ``profile   mul busy=512.0 raw=0.0 ...``. The classes are:

.. list-table:: Cycle profile classes
   :header-rows: 1
   :widths: 18 82

   * - Line
     - Classes
   * - ``core``
     - ``issue`` (an instruction left decode), ``fetch`` (no instruction
       from the L0), ``operand`` (a source not ready, such as a load's
       data), ``queue-full`` (a vector instruction held in write-back
       because the four-entry issue queue is full), ``vector-result``
       (waiting for a scalar result or a serialized vector instruction),
       ``memory`` (the data port not granted, or a scalar access held
       behind an overlapping vector one), ``wb-wait`` (a fence or another
       write-back wait), ``other``, and ``gated`` (the core's clock was off).
   * - ``sequencer``
     - ``dispatch``, ``full-alu``, ``full-mul``, ``full-nlu``,
       ``full-lsu`` (the instruction in decode waits for room in its pipe's
       queue), ``sb-full`` (no free scoreboard entry), ``store-wait`` (a
       memory instruction waits for the core's scalar stores), ``empty``
       (the issue queue had nothing), and ``gated``.
   * - ``alu``, ``mul``, ``nlu``, ``lsu``
     - ``busy`` (a group issued, or for the load-store unit, at least one
       lane request granted), ``raw``, ``waw``, ``war`` (the scoreboard
       holds the group behind an older instruction), ``bank-rule`` (a
       register-file read port or W1 slot is taken), ``tcdm`` (a lane
       request waits for its bank), ``hold`` (a micro-op that waits on
       something else, such as the load-store unit's responses or the ALU's
       mask and scalar holds), and ``empty``.
   * - ``tcdm``
     - Lane requests waiting for a bank, counted per lane and cycle.

With ``+profile_trace=HART,WINDOW`` the harness also prints the classes of
every cycle of one window, where window ``w`` of a hart starts at its
``w``-th read of ``mcycle``. ``+profile_trace=0,3`` gives the warm row of
core 0 alone, and ``+profile_trace=1,2`` the compute loop of core 1.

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
and the offsets advance one cycle at a time, the sweep moves the arrival
across the completion. The test fails if an offset in or next to the
bracket is missing, or if one offset is seen with two
outcomes. For each offset in the bracket the run is then repeated 16
times, with QREQn falling 0 to 15 cycles after the point where the arrival
was measured relative to the doorbell, which covers the unknown latency
from the doorbell write to the wake. In the small build on seed 1, for
example, the bracket spans offsets 31 to 36, and 96 requests are made
across it.

The offsets are counted by the core with ``mcycle``, not in the event
unit, and since the core's data request gained a register no run of
``qchannel_barrier_dma`` has had the release in the completion cycle.
``barrier_dma_align`` lines the events up from the harness instead. A
monitor bound into each cluster (``fm_dv_sync_monitor.sv``) reports the
cycles of barrier releases, DMA completion events and QREQn falls as the
cluster's cover points see them. The last core pushes a 64-byte copy from
DRAM, waits a loop count that the doorbell carries and arrives. The AXI
model answers every burst after 8 cycles, so that each run repeats to the
cycle, except the reads of the copy's source, whose latency moves the
completion by one cycle per cycle of latency. After a warm-up run the test raises the loop count until the completion comes at
least two cycles before the release. It then runs eight cases, the
completion 1 cycle before, in and 1 cycle after the release cycle without a
request, the same two neighbours with QREQn falling in the release cycle,
and the completion in the release cycle with QREQn falling 1 cycle before,
in and 1 cycle after it. The latency and the cycle of the request come from
the run before, and a case that is not lined up after four runs fails the
test. Every request must be denied, since the last core is awake when
QREQn falls. In both builds on seed 1 the test takes 12 runs.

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
indexed accesses, and the custom-0 instructions. After 6% of the generator
steps comes a group of one to four floating-point
instructions at SEW 32 and a random LMUL (arithmetic, dot products and
``vfmacc`` in ``.vv`` and ``.vx`` form, conversions, the reductions, some
with a ``vmv.x.s`` of their result, the NLU instructions, and special values
spread over a group), after which the previous SEW and LMUL are set again.
A few of these groups first run one instruction at SEW 8 or 16, or a
conversion code above 7, which must trap. The floating-point groups draw
from a random source of their own, so the rest of a seed's program does not
change with them. Misaligned accesses,
``ecall``, illegal vector instructions and bus errors trap into a handler
that logs cause, ``mtval``, ``vstart`` and ``mepc`` and skips the
instruction. At the end every core writes its registers, vector registers,
windows and trap log into a signature, which is compared with the
reference.

The RTL is the only design the harness runs. Its own checkers (the AXI
protocol and hold rules, the Q-channel handshake, the interrupt monitor and
the watchdog) fire only when the RTL breaks a rule. Four rows of the mutant
table run a top-level test (see Mutants). ``M58`` and ``M59`` in the
cluster's peripheral bus and data-port demultiplexer were caught by RTL
assertions in ``traffic``, and ``M60`` and ``M61`` in the host registers
by ``apb_registers``, whose check of two DMI window accesses in a row was
added for ``M61``.

Router saturation throughput
----------------------------

The single-router bench of ``make test-router`` ends with two saturation
runs, which measure how many flits per cycle the router delivers when every
input offers all it can. The router sits at (1,1) of a 3x3 mesh with a bench
endpoint on each of its five ports, and every endpoint both injects and
checks. An input keeps a packet ready on all four VCs at all times and sends
a flit in every cycle in which one of them holds a credit, choosing at random
among the VCs that can send. Packets on the bulk VCs of both networks are 1
to 17 flits long, drawn uniformly, which spans a one-flit read request or
write response up to a 16-beat burst behind its head. Packets on the word
VCs are one flit. The sinks take a flit from every VC in every cycle and
return its credit at once, so they never hold the router back.

Destinations are drawn per packet from the outputs that XY routing allows
from the input, as listed in the switch table of the architecture
description (Router buffers and switch). A packet from the north port, for
example, can only go on south, to the local port or to a memory tile on the
west port. There are two patterns:

* uniform, where every allowed output is equally likely,
* hotspot, where half of every input's packets go to the local output,
  which every input can reach, and the rest are uniform over the input's
  other allowed outputs.

Each run starts from reset, injects for 2,000 cycles of warm-up and then
counts the flits that leave each output over the next 20,000 cycles.
Injection then ends and the router drains. The usual checks of the bench
apply throughout: every flow is delivered exactly once and in order with
intact payload, and credits are conserved on every link in every cycle. The
run fails if any of them fails or if an output delivers nothing in the
window. There is no throughput target, so the figures are reported only. A
run prints one line per pattern, for example::

  saturation, uniform, seed 1: flits per cycle over 20000 cycles: north 0.602, east 0.255, south 0.620, west 0.818, local 0.819, total 3.114

The table gives the separable switch allocation and, for comparison, the
earlier allocator, in which every output had one round-robin arbiter over
all twenty input VCs and an input port could feed several outputs in one
cycle. Both were run on the same bench and seeds.

.. list-table:: Saturation throughput, flits per cycle, mean of seeds 1 to 3 (``make test-router``)
   :header-rows: 1

   * - Pattern
     - Allocation
     - North
     - East
     - South
     - West
     - Local
     - Total
   * - Uniform
     - separable
     - 0.612
     - 0.266
     - 0.628
     - 0.810
     - 0.814
     - 3.130 (3.114 to 3.145)
   * - Uniform
     - earlier
     - 0.756
     - 0.350
     - 0.753
     - 0.974
     - 0.979
     - 3.810 (3.797 to 3.825)
   * - Hotspot on the local output
     - separable
     - 0.265
     - 0.104
     - 0.269
     - 0.361
     - 0.999
     - 1.998 (1.972 to 2.026)
   * - Hotspot on the local output
     - earlier
     - 0.270
     - 0.099
     - 0.273
     - 0.360
     - 1.000
     - 2.001 (1.994 to 2.012)

With every input at one flit per cycle, uniform traffic would offer 1.32
flits per cycle to each of the west and local outputs, which all five inputs
can reach, and only 0.40 to the east output, which only the west and local
inputs reach. With the earlier allocator, west and local saturate near one
flit per cycle and their back-pressure holds every input below full rate.
With the separable allocation no output gets there, and the total is 18%
lower. An input port now sends at most one flit per cycle, no more than its
link brings in, so a cycle in which its offer loses or its VCs wait for
credits is not made up later. That is the likely cause, and it has not
been isolated further. In the hotspot run the local output would be offered
2.5 flits per cycle and carries 0.999 (separable) or 1.000 (earlier), so
each input moves about 0.4 flits per cycle, half of them to the local
output. Over seeds 1 to 10 the means are 3.12 and 3.80 (uniform) and 2.00
for both (hotspot). The mesh bench does not run the saturation patterns.

Coverage
--------

Every Verilator model of ``make test`` is built with line, branch and
cover-point coverage (``--coverage-line --coverage-user``), and every run
writes its counts to a data file of its own under ``build/coverage/data``,
in one folder per test target (``top-large``, ``top-small``, ``core``,
``vector`` and so on). ``make coverage`` needs those test targets to have
passed in the same make, merges the files with ``verilator_coverage``,
applies the exclusions and checks the targets and the cover points with
``dv/scripts/coverage_report.py``. ``make ci`` runs it as its own stage
after the tests, so no model is built twice. With ``COVERAGE=0`` the models
are built without coverage and ``make coverage`` fails.

Verilator counts a line point for each block of statements (the body of a
process, an ``if`` or ``else`` arm, a ``case`` item) and a branch point for
each arm of an ``if`` and of a conditional operator. Continuous assignments
carry no point, and the figures count points, not source lines. A point is
hit when any instance of its code in any model hit it, so the unit
testbenches and the top-level runs add up. A run that fails but ends
normally (a known failure, for example) still writes its data, and it is
merged like the others. Only the files under ``rtl/`` count, never the
testbenches and harness.

The target is 90% of the line points and 90% of the branch points, for
every unit and in total. The closing line ``coverage: N passed, M failed``
counts the line and the branch figure of every unit and of the total, every
cover point with a goal, and every exclusion that no longer matches a
point. ``build/coverage/summary.txt`` keeps the report,
``build/coverage/misses.txt`` lists every point that was not hit with its
unit, file and line, and ``build/coverage/annotated`` holds the sources
annotated by ``verilator_coverage``, which is where a gap is read.

Cost of the instrumentation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cost was measured on a few models built twice from one commit, with the
compiler cache off, and on runs of their tests. The machine was shared with
other work (load average 20 to 28 on 8 cores), so only the CPU figures
(user plus system) mean anything.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Model and run
     - Without coverage
     - With coverage
     - Increase
   * - Top-level harness, small build, compile
     - 694 s
     - 1674 s
     - 141%
   * - ``tiles`` on it, one run
     - 4.8 s
     - 8.8 s
     - 84%
   * - ``softmax_random`` on it, one run
     - 0.27 s
     - 1.48 s
     - 1.2 s
   * - ``tb_tcdm``, both configurations, compile
     - 222 s
     - 247 s
     - 11%
   * - ``make test-tcdm``, six runs
     - 10.0 s
     - 15.8 s
     - 58%
   * - ``tb_core_csr``, compile
     - 29.7 s
     - 44.4 s
     - 50%
   * - ``make test-csr``, three runs
     - 4.1 s
     - 4.4 s
     - 6%
   * - ``tb_power``, compile
     - 54 s
     - 74 s
     - 37%
   * - ``make test-power``, three runs
     - 3.0 s
     - 4.9 s
     - 65%

A second build of every model without coverage would cost the whole
compile again, which is more than the instrumentation adds, so the test
models are built once, with coverage. The top-level harness pays the most
because Verilator registers every point of a module in one cold function
per module, and the small build's ``fm_cluster`` alone has about 10,800 of
them in one function. That file took more than 8 minutes of CPU at
``-O1`` and 15 s at ``-O0``, so the top-level build now compiles the
model's cold code (construction, the first settle and this registration)
at ``-O0``. The compile figures above are from ``-O1``, and the whole
harness has not yet been timed with the change. The fixed
second of ``softmax_random`` is the registration at start and the writing
of the data file (about 590 KB per top-level run).

Exclusions
~~~~~~~~~~

Every exclusion is a row of ``dv/coverage/exclusions.tsv``: a file pattern,
a line or line range, the kind of point (line, branch or all) and the
reason. A gap is closed by a test. Only code that no port can reach is
excluded.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Files
     - Lines
     - Reason
   * - ``rtl/*``
     - between ```ifndef SYNTHESIS`` and its ```else`` or ```endif``
     - Concurrent assertions and assumptions. Their points are the failure
       actions, which run only when the RTL breaks a rule.
   * - ``rtl/top/fm_top.sv``
     - 92 to 103
     - ``neighbor_of`` runs only at elaboration, for the ``NEIGHBOR``
       parameter of each router port, so no run ever counts its points.

Coverage results
~~~~~~~~~~~~~~~~

The figures below are those of ``make coverage`` in one run of ``make ci``
from a clean clone, over every unit test target of ``make test`` and the
top-level tests of ``make test`` on seed 1 (297 data files).

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 10

   * - Unit
     - Line points
     - Branch points
     - Excluded
   * - Core
     - 389 of 397 (98.0%)
     - 475 of 486 (97.7%)
     - 28
   * - Vector sequencer
     - 175 of 176 (99.4%)
     - 228 of 234 (97.4%)
     - 28
   * - Vector lane
     - 98 of 98 (100%)
     - 108 of 108 (100%)
     - 23
   * - Non-linear unit
     - 37 of 37 (100%)
     - 94 of 94 (100%)
     - 6
   * - Vector load-store unit
     - 122 of 122 (100%)
     - 251 of 252 (99.6%)
     - 65
   * - Shared memory
     - 53 of 53 (100%)
     - 52 of 52 (100%)
     - 20
   * - Instruction cache
     - 52 of 52 (100%)
     - 70 of 70 (100%)
     - 10
   * - Event, barrier and power
     - 35 of 36 (97.2%)
     - 70 of 70 (100%)
     - 23
   * - DMA
     - 75 of 75 (100%)
     - 187 of 190 (98.4%)
     - 15
   * - Cluster and network interface
     - 90 of 91 (98.9%)
     - 133 of 136 (97.8%)
     - 17
   * - Mesh router
     - 73 of 74 (98.6%)
     - 44 of 44 (100%)
     - 33
   * - Memory tile
     - 74 of 76 (97.4%)
     - 157 of 166 (94.6%)
     - 0
   * - Debug
     - 39 of 39 (100%)
     - 82 of 82 (100%)
     - 0
   * - Top and host registers
     - 31 of 31 (100%)
     - 30 of 30 (100%)
     - 18
   * - Common
     - 14 of 14 (100%)
     - 26 of 26 (100%)
     - 5
   * - Total
     - 1357 of 1371 (99.0%)
     - 2007 of 2040 (98.4%)
     - 291

Verilator places the counter of a statement that follows a ``return`` in a
function where it never runs, so ``amo_apply`` of ``fm_tcdm_bank.sv`` and
``route_of`` of ``fm_router.sv`` are written with one result variable and a
single ``return``. Before that their arms read zero although they ran
thousands of times.

All 142 cover-point checks with a goal were met in that run. Three tests
were added for the checks that earlier runs missed:

* ``barrier_dma_align`` hits ``cluster_release_with_dma_done``,
  ``cluster_release_with_qreq`` and
  ``cluster_release_with_dma_done_and_qreq``.
* ``dma_random`` hits every AXI burst length from 1 to 16 beats on reads
  and writes, which the other tests left at 6, 7, 9, 10 and 13 to 15 on
  writes and 3, 5 to 7, 9 to 11 and 13 to 15 on reads.
* ``qchannel_clusters`` hits ``q_accept_C`` and ``q_deny_C`` for every
  cluster, including cluster 2 of the large build, which no other test
  stops.

Cover points
~~~~~~~~~~~~

The cover points of the plan are either cover properties, which Verilator
counts in the same data files, or counts of the top-level harness, where
the event is only visible at the ports. ``dv/coverage/cover_points.tsv``
lists every point with its goal (at least one hit unless the table says
otherwise). A point that is missing from the data or below its goal fails
``make coverage``, and so does a cover property that the list does not
name. Points whose outcomes are all legal are marked ``recorded`` and only
reported.

The cover properties sit in ``dv/harness/fm_dv_cover_nlu.sv`` and
``dv/harness/fm_dv_cover_cluster.sv``, which ``fm_dv_cover_bind.sv`` binds
into every ``fm_nlu`` and ``fm_cluster`` of both top-level builds, and into
the NLU of the NLU testbench. The unit bench of the lane floating-point unit
has its own (``dv/tb/vfpu/fm_dv_cover_vfpu.sv`` and
``fm_dv_cover_vfadd.sv``, the ``vfpu_`` and ``vfadd_`` rows of the list), on
operand classes, special results, rounding ties, cancellation to zero,
flushes, overflows and saturation, and issue back to back or after a gap.
The cluster's points take their reset from the event unit's cluster reset
input, which is high while the cluster runs.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Point
     - Meaning
   * - ``nlu_exp_at_maximum``
     - A ``vexp`` element equal to its scalar, as for every element of a
       softmax row whose elements all equal the maximum
   * - ``nlu_rsqrt_zero_variance``, ``nlu_rsqrtmul_zero_variance``
     - LayerNorm with zero variance, for ``vrsqrt`` and ``vrsqrtmul``
   * - ``nlu_rsqrt_top_bit``, ``nlu_rsqrtmul_top_bit``
     - A variance with its leading one in bit 31
   * - ``nlu_gelu_at_minus_3``, ``nlu_gelu_at_minus_2_1``,
       ``nlu_gelu_at_minus_0_75``, ``nlu_gelu_at_0``, ``nlu_gelu_at_0_5``,
       ``nlu_gelu_at_3``
     - A GELU input exactly at a breakpoint
   * - ``nlu_gelu_most_negative``, ``nlu_gelu_most_positive``
     - GELU of ``0x8000`` and ``0x7FFF``, the saturating ends of the Q3.12
       input
   * - ``cluster_lanes_on_one_bank``
     - Every lane port of one core requesting the same bank in one cycle.
       The point does not tell a strided access from an indexed one, but
       the tests that reach it from the top level are the strided accesses
       of ``vector_chain`` and ``mesh_bank`` and the 128-byte strides of the
       random programs.
   * - ``cluster_release_with_dma_done``, ``cluster_release_with_qreq``
     - The last arrival at a barrier in the cycle of a DMA completion
       event, and in the cycle in which QREQn is first seen low
   * - ``cluster_release_with_dma_done_and_qreq``
     - All three in one cycle
   * - ``softmax_row_all_max`` (harness)
     - A softmax row whose elements all equal the maximum, counted in
       ``softmax_equal`` once the row has passed its checks

The harness appends its counts to ``cover.txt`` in each build folder, one
line per test and point, and ``make coverage`` reads the per-test files in
``build/harness/top-*/cover``. Counts are added over tests and builds,
except the ``_max`` points, which take the largest value.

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
       element, and failed posted stores. The goals are the causes that
       the generator aims at: 2 (illegal instruction), 4 and 6 (misaligned
       load and store), 5 (load access fault) and 11 (``ecall``).
       Other causes are reported only.
   * - ``q_accept_C``, ``q_deny_C``, ``irq_rise_C``
     - Q-channel accepts and denies and interrupt rises per cluster, for
       every cluster of the large build
   * - ``vector_q_offset_NNN_accept``, ``vector_q_offset_NNN_deny``
     - Answer to a request NNN cycles after the doorbell in
       ``qchannel_vector`` (in ``cover.txt`` only, since both answers are
       legal)
   * - ``vector_q_accept_after_drain``
     - Accepts that waited for queued vector work
   * - ``barrier_dma_arrival_N``
     - Arrival offsets around the DMA completion, counted from the first
       offset inside the bracket. The test itself fails unless every offset
       from -1 to one past the bracket is hit, and ``make coverage`` checks
       -1, +0 and +1.
   * - ``barrier_dma_request_NN``
     - Request shifts swept across each bracketed arrival (goal: every
       shift from 00 to 15)
   * - ``remote_access_qactive``
     - QACTIVE raised by remote accesses to a stopped cluster. The
       interface specification does not require it, so it is recorded only.
   * - ``vector_dma_pending_polls_C``
     - Status reads in ``vector_chain`` that found a DMA copy of cluster C
       still pending when core 0 waited for it, which shows that the DMA
       writes overlapped the contention rounds (goal for clusters 0, 1 and
       3, the clusters that run the program in either build)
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
suite with ``top: 104 passed, 5 failed``. Those five were the tests then listed
in ``dv/tests/known_failures.txt``, each with its reason. The sixth failure was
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

``make ci`` is the test command of the README and of ``.ci/run``. Its six
stages (elab, lint, test, coverage, formal and mutants) run in two makes,
each with ``-k`` on ``JOBS`` job slots. The first builds the large build's
top-level harness, the longest chain of the run, while elab, lint and the
proofs fill the other slot. The second runs the
tests, then coverage, which reads the data their runs wrote, and the
mutants last, so that the copies they compile find the unit models in the
compiler cache. Every target prints a closing line
``NAME: N passed, M failed``. The run ends with the sum of these lines,
for example ``ci: 212 passed, 3 failed``, and a target that ends without
its line counts as one failure. The exit status is non-zero when any stage
failed. Failures listed in ``dv/tests/known_failures.txt`` are counted in
the sum but do not fail the run.

For every stage the run prints how long after the start it finished and
how much CPU time (user and system) its recipes took, and then the totals.
Inside the two makes every recipe runs under ``mk/ci_shell.sh``, which adds
the CPU time of the processes the recipe waited for to the stage whose
``ci-`` target asked for it first. A model that two stages need is counted
for the first one, and the mutant copies count for the mutants.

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
* Every mutant is a make target of its own and runs only its own test in
  a copy of the tree with a recursive make. It starts once that test has
  run on the unchanged RTL, so that the copy finds every file the fault
  does not change in the cache. A mutant counts as killed only when its
  test ran and reported more failures than the known issues it lists. A
  build error or a time-out is reported as such and fails the run.
* A mutant first runs its unit test on one seed of one configuration and
  runs the whole test only when it survives that pass (see Mutants).
* Tests of logic that each cluster, core or hart has once, which the small
  build exercises exactly as the large one does, run on the small build
  only, as do ``vlsu_timing`` and ``axi_outstanding``, whose lane timing
  and AXI limits are the same in both builds. ``make test-top-release``
  adds their large-build runs (see Run time).
* Every formal proof is a make job of its own, and the proofs run while
  the large harness is compiled.
* ``test-vector`` takes known issues from the same list. A check of the
  vector testbench that names itself in its failure line, as in
  ``(check dot_memory_rate)``, is known when the list has a line
  ``vector BUILD NAME reason``.

Run time
~~~~~~~~

The figures below come from ``taskset -c 0,1 make ci JOBS=2`` on a clean
clone with an empty ``HOME`` and compiler cache, on a machine whose other
cores were busy with unrelated work. CPU times are user plus system. The
last run is ``.ci/run`` under ``taskset -c 0,1``, which calls ``make ci``
with ``JOBS=2``, on the release tree, while a layout ran on four of the
machine's other cores.

.. list-table:: ``make ci`` on two cores, by stage
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Stage
     - Before, finished after
     - Before, CPU
     - After, finished after
     - After, CPU
     - Last run, finished after
     - Last run, CPU
   * - elab
     - 13 min 41 s
     - 2.7 min
     - 3 min 43 s
     - 3.0 min
     - 3 min 25 s
     - 2.2 min
   * - lint
     - 13 min 45 s
     - 2.2 min
     - 3 min 43 s
     - 2.2 min
     - 3 min 25 s
     - 1.9 min
   * - test
     - 54 min 41 s
     - 69.5 min
     - 46 min 27 s
     - 55.0 min
     - 34 min 54 s
     - 46.6 min
   * - coverage
     - 54 min 49 s
     - 0.1 min
     - 46 min 27 s
     - 0.1 min
     - 34 min 54 s
     - 0.1 min
   * - formal
     - 32 min 56 s
     - 2.0 min
     - 4 min 00 s
     - 2.3 min
     - 3 min 47 s
     - 2.9 min
   * - mutants
     - 36 min 59 s
     - 28.0 min
     - 46 min 49 s
     - 27.8 min
     - 35 min 19 s
     - 14.3 min
   * - total
     - 54 min 49 s
     - 104.6 min
     - 46 min 49 s
     - 90.3 min
     - 35 min 19 s
     - 68.0 min

On the current tree, ``.ci/run`` under ``taskset -c 0,1`` finished
``make ci`` in 45 min 49 s and 90.8 CPU-minutes: elab and lint after 3 min
46 s (2.9 and 2.0 CPU-minutes), formal after 8 min 55 s (2.7), and test,
coverage and mutants after 45 min 43 s to 45 min 48 s (58.8, 0.1 and 24.3).
An unpinned ``make`` of the lint, elab and unit tests in another checkout
shared the machine for its first 30 minutes.

The earlier run measured each recipe under a make ``SHELL`` wrapper, which
also showed where the time of the test stage goes:

.. list-table:: CPU time of the test stage before the changes
   :header-rows: 1
   :widths: 60 20

   * - Part
     - CPU
   * - Large build's top-level harness (Verilator 160 s, compile 740 s)
     - 15.0 min
   * - Small build's top-level harness (Verilator 30 s, compile 286 s)
     - 5.3 min
   * - Top-level tests on the large build (76 tests)
     - 26.5 min
   * - Top-level tests on the small build (69 tests)
     - 4.3 min
   * - Unit testbench builds (18 models)
     - 15.6 min
   * - Unit test runs, reference model, programs and the rest
     - 2.8 min

The large harness costs about three times the small one because much of
Verilator's evaluation code is written per instance (a lane's functions
name the signals of their own vector unit), so its 64 vector lanes and 16
cores give 313 MB of C++, against 73 MB for the small build. Keeping the
core, the router and the lane out of line (``no_inline``) only brought it
to 286 MB, and building it without coverage saved no compile time (13.3
CPU minutes), so both were left as they were. Hierarchical Verilation of the
vector unit would share one model among the instances, but the harness's
bound monitors reach inside it, and it has not been tried.

The changes made, in order of effect:

* Tests of logic that each cluster, core or hart has once run on the small
  build only: power and Q-channel control of one cluster, run control,
  abstract commands and counters of one hart, the block reset, the serial
  store path and ``qchannel_barrier_dma``. The random programs, which
  exercise one hart at a time, run on the small build only too. These
  large-build runs, 35 when measured, took about 15 CPU minutes, and ``make
  test-top-release`` still runs them.
* The large harness is built in a first make, beside elab, lint and the
  proofs, and everything else follows in a second. In one make with every
  stage the harness's compile lost the job slots to the recursive compiles
  of the unit models and started 27 minutes into the run. Building the
  test programs in the first make too was tried and measured 47 min 14 s
  on two other cores of the same machine, no faster, so it was dropped.

The top-level tests still run after the mutants in the second make. GNU
make 4.4 does not go back to an earlier goal whose prerequisite has just
finished while a later goal still has jobs to start, so once ``ci-test``
waits on one job, the mutants of ``ci-mutants`` take the slots. A small
makefile with the same shape shows it. Making the mutants wait for the
whole test stage in ``make ci`` would leave them as the last jobs, where
their many short runs fill both slots, but that change has not been
measured, so it is not in the tree.

* The four mutants that only top-level tests kill (``M58`` to ``M61``, the
  cluster peripherals and the host registers) moved to ``make
  mutants-release``, about 2 CPU minutes.
* A mutant runs first on one seed of one configuration. This cut the test
  runs of the mutants, but a mutant's cost is mostly the recompile of the
  module it changes (about half of a unit model's files change, because
  the generated names inside the changed module's class move), so the
  stage did not shrink much.

With these changes ``make ci`` meets the bound of 60 minutes on two cores
and misses the aim of 30. Most of what is left is the two top-level
harnesses and their tests, the unit models and the mutants' recompiles,
and none of them can be cut further without dropping checks.

The floating-point paths took the run over the bound. The first
``.ci/run`` under ``taskset -c 0,1`` on the tree with them took 61 min 02 s
and 118 CPU minutes. The large harness's generated C++ grew from 313 MB to
412 MB and its build to about 21.5 CPU minutes, the mutant stage grew from
14 to 34 CPU minutes with the twelve new rows and the larger vector bench,
and the new benches and top-level tests added the rest. Two changes
followed:

* Of the floating-point top-level tests only ``fp_gemm8_target`` runs on
  the large build in ``make ci``. The others load each lane as they do in
  the small build, which runs all of them, ``make test-vector`` checks the
  four-lane order of ``vfredsum.vs``, and ``make test-top-release`` still
  runs every one on both builds.
* The first make also builds the small harness, whose jobs fill the slot
  that the large harness's Verilation, a single job of about six minutes,
  left idle.

The second run, from a clean clone with an empty ``HOME`` and compiler
cache, took 53 min 08 s and 105 CPU minutes (elab and lint finished after
3 min 44 s, the proofs after 9 min 14 s, and the tests, the mutants and
coverage after 53 min 03 s to 53 min 08 s). Another ``.ci/run`` used the
machine's six other cores for its first 24 minutes.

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
     - The completion bound of abstract commands and every debug error that
       the ports can reach. On every hart, reads of GPRs and CSRs and writes
       are each followed back to back (a setup cycle right after the
       command's last access cycle) by an ``abstractcs`` read, a ``data0``
       read, a second command, a ``data0`` write or a ``cmderr`` clear, and
       each must find the command finished with its result in place. A
       monitor bound to the debug module's ports stamps every DMI request
       and the core's register request and answer. The command's DMI request
       must come in the first access cycle of its APB write and the answer
       at most 2 cycles after it, and commands that the debug module refuses
       must not reach the core. Then ``cmderr`` 2 for a 64-bit access,
       ``aarpostincrement``, ``postexec``, a quick access and a memory
       access, no command while ``cmderr`` is set, 3 for a missing CSR (with
       ``data0`` unchanged) and a write of ``mhartid``, and 4 for a command
       right behind a resume request, a running hart, a nonexistent hart, a
       hart held by ``ndmreset`` and a hart of a cluster stopped by its
       Q-channel. On the system bus, ``sberror`` 2 for the stopped cluster,
       an unmapped address, a missing shared-memory offset and an SLVERR
       range, 3 for a misaligned address, 4 for a 16-bit access, and
       ``sbbusyerror`` for an ``sbaddress0`` write and an ``sbdata0`` read
       during a DRAM read and an ``sbdata0`` write during a DRAM write, with
       the DRAM latency at 200 to 250 cycles. No access may start while
       ``sberror`` or ``sbbusyerror`` is set. ``cmderr`` 1 and a hart that
       becomes unavailable while it owes an answer cannot be reached from the
       ports (Interface specification, Abstract commands), and the test
       checks the bound that rules them out instead. The debug module's own
       testbench reaches ``cmderr`` 1 with a slow hart model.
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
   * - ``counters_wrap``
     - Wraps and each inhibit bit alone, with the ``counters_wrap``
       program described below.

``make test`` runs ``debug_busy`` on both builds and the others on the
small build, and ``make test-top-release`` runs every one of them on both.

The program ``dv/tests/cases/top/counters_wrap.S`` reaches the wraps by
writing each counter just below its wrap point while the counters are
inhibited, and then letting it count. Core 1 of cluster 0 stores into one
shared-memory word all the while, so that the stores of core 0 into the
same bank wait for the data port. The work between two readings is eight
``vadd.vv`` at LMUL 8 in one cache line, 16 stores into the busy bank and
two wait loads on the core's own software event. The harness checks:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Expected
   * - ``mcycle`` written to ``0xFFFFFF00``, ``mcycleh`` to ``0xA5A``,
       then a 200-iteration loop
     - ``mcycleh`` ``0xA5B``, and ``mcycle`` from 144 (400 instructions
       less 256) to ``0x10000``
   * - ``minstret`` written to ``0xFFFFFFF0`` and ``minstreth`` to
       ``0xC3C3`` while inhibited, then the inhibit cleared and 40
       instructions
     - ``minstret`` ``0x18`` and ``minstreth`` ``0xC3C4`` exactly, because
       the write that clears the inhibit bit is not counted
   * - ``mhpmcounter3`` to ``mhpmcounter5`` and ``mhpmcounter8`` written
       to ``0xFFFFFFFF``, ``mhpmcounter6`` to -4 and ``mhpmcounter7`` to
       -16, then the work on code that no core has fetched
     - Misses 0 to 255, data-port waits below ``0x10000``, vector
       instructions 4, vector stall cycles 24 to ``0x10000`` and sleep
       requests 1, every upper half zero
   * - ``minstret`` read around a write that sets bit 2 and one that
       clears it
     - Steps of 2, 0, 0 and 1 between five readings, because each write
       counts under the old setting
   * - Each of bits 0 and 2 to 8 set alone over the work, on new code
     - Its own counter 0. Every other counter advances: ``minstret`` by the
       label distance over four, vector instructions by 8, vector stall
       cycles by at least 40, sleep requests by 2, and the misses,
       data-port waits and ``mcycle`` by at least 1.

On seeds 1 to 3 of the small build ``mcycle`` read ``0xA5B_0000022A`` after
its wrap. ``counters_wrap``, ``irq_set_clear`` and ``gating_test_enable``
run on the large build only in ``make test-top-release``, where they pass on
seed 1 (936 clock gates open with ``i_test_en`` high, 344 of them in the
routers).

The counters also have a unit test of their own, ``make test-counters``
(``dv/tb/csr/tb_core_counters.sv``), which reaches what a program does not
control, such as random event inputs in every cycle and resets. It drives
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

Floating-point checks
---------------------

The floating-point instructions are checked in three layers. The C++
reference model (``dv/model/fm_fp_model.cpp``) is compared with independent
implementations of the numeric rules. The lane unit, its adder, the NLU and
the vector unit are compared with that model bit for bit in their own
benches. The top-level tests of the Tests section then run the
instructions from programs, against the reference and, for the kernels,
against float64 or the harness's own exact arithmetic.

Model against SoftFloat and ml_dtypes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test-fp-model`` builds the model with a small batch interface into a
shared library and runs ``dv/scripts/fp_check.py`` on it. The script computes
the expected results itself:

* FP32 addition, subtraction, multiplication, fused multiply-add (``vfmacc``
  and both steps of ``vfdot2``) and the int32 conversions come from Berkeley
  SoftFloat (``softfloatpy``) with round to nearest even and tininess after
  rounding. The script flushes subnormal inputs and tiny results and makes
  NaNs canonical around it, as the rules say.
* ``vfmin`` and ``vfmax`` use SoftFloat's compares with the RISC-V rules for
  NaNs and signed zeros.
* The conversions between FP32 and BF16, E4M3 and E5M2 come from the
  ``ml_dtypes`` package, with the saturation, canonical NaNs and tininess
  rule applied to its results.
* ``vfdot4`` is formed from the FP8 values that ``ml_dtypes`` decodes,
  summed exactly as rationals and rounded once.
* The reductions follow the order of the specification with SoftFloat
  additions, for four and for two lanes.

.. list-table:: Cases of ``make test-fp-model``
   :header-rows: 1

   * - Check
     - Cases
   * - ``vfadd.vv``, ``vfsub.vv``, ``vfmul.vv``
     - 200,000, 200,000 and 210,000: every operand class, alignment and sticky bits,
       cancellation, ties, results near 2^-126 and 2^128
   * - ``vfmin.vv``, ``vfmax.vv``
     - 60,000 each, a quarter of them against the negated operand
   * - ``fm_fp_add``, ``fm_fp_max``, ``fm_fp_min``
     - 33,332 each (the helpers of the reductions)
   * - ``vfmacc.vv``
     - 210,000, with addends that cancel the product
   * - ``vfdot2.vv``
     - 60,000, a third with a high product that cancels the low one
   * - ``vfdot4``, each format
     - every pair of FP8 codes in every byte beside -0 products and a -0
       ``vd`` (65,536), and 100,000 random quadruples with cancelling pairs,
       zeros of both signs and cancelling addends
   * - Conversions from BF16, E4M3 and E5M2
     - every code, with random bits above it
   * - Conversions to BF16, E4M3 and E5M2
     - every representable value, the midpoints and their neighbours,
       values beyond the largest, and 800,000 dense and random words
   * - FP32 to int32 and back
     - 120,018 and 120,009 words: random values, ties, and the limits
   * - Unused conversion code
     - 16 words, which must give 0
   * - ``vfredsum.vs``, ``vfredmax.vs``, ``vfredmin.vs``
     - 400 vectors each for four and for two lanes, masked and unmasked

The closing line is ``fp-model: N passed, M failed``, where each row of the
script's output counts once. A missing package fails the check.

Lane unit bench
~~~~~~~~~~~~~~~

``make test-vfpu`` runs ``fm_vfpu`` and ``fm_vfadd`` side by side in
``dv/tb/vfpu`` on seeds 1 to 3, each with every flop randomized at time
zero. Every result is compared through DPI-C with ``fm_fp_element`` or
``fm_fp_add`` of the model and must come exactly ``MUL_STAGES - 1`` or
``FADD_LATENCY`` cycles after its operands. An output that changes with no
result valid fails, and idle inputs carry random values that the units must
not take. The bench first checks the model itself against worked examples
of the rules and then sends them to the unit. Directed cases follow: every
pair of operand classes (every triple for ``vfmacc``), every FP8 code pair
as one product term in both formats, extreme FP8 dot products with signed
zeros and exact cancellation, the halfway cases of every rounding, results
near 2^-126 and 2^128, sums that cancel exactly, ``vfdot2`` whose first step
rounds or cancels, and every narrow code through the conversions both ways.
The adder gets every pair of its value table and alignment, cancellation
and range cases. Then come 400,000 random elements and 200,000 random sums,
half with gaps and half back to back, and 40 resets with operations in
flight. Cover properties on operand classes and rounding corners
(``fm_dv_cover_vfpu.sv``, ``fm_dv_cover_vfadd.sv``) are listed in
``dv/coverage/cover_points.tsv``, and the bench reports its coverage as the
unit ``vector floating-point unit``.

NLU bench and accuracy
~~~~~~~~~~~~~~~~~~~~~~

``make test-nlu`` drives the floating-point instructions in the same bench
as the Q7.8 ones, against ``fm_nlu_op`` with funct6 0x30 to 0x34. It sends
every pair of 26 corner operands to each of them (zeros, subnormals, the
smallest normal, infinities, NaNs, values at the overflow and underflow
edges of ``vfexp``), every example of the specification, checked against
the model and the specification's number, each GELU breakpoint with two
FP32 steps either side, every BF16 code of each instruction (against five
scalars for the ``.vx`` ones), and 400,000 random FP32 operands, with
``x`` and ``max`` often close for ``vfexp``. The floating-point operations
are also part of the random mix of all ten operations and of the resets
with elements in flight.

``make test-nlu-accuracy`` measures the model's BF16 results against
float64 NumPy and ``scipy.special.erf``. The RTL equals the model bit for
bit in ``make test-nlu``, so the figures hold for both.

.. list-table:: Floating-point rows of ``make test-nlu-accuracy``
   :header-rows: 1

   * - Check
     - Inputs
     - Bound
   * - ``vfgelu.v``
     - every BF16 code in [-8, 8], and a dense FP32 set in [-8, 8]
       (uniform and log-spaced, with the zeros and subnormals)
     - 0.03 absolute
   * - ``vfrsqrt.v``
     - every positive normal BF16 code, and 2^21 random positive normal
       FP32 words
     - 2^-7 relative
   * - ``vfrsqrtmul.vx``
     - every BF16 variance in [2^-40, 2^40], each with a random ``x`` in
       [-64, 64]
     - 2^-7 relative
   * - Softmax
     - 256-element rows through ``vfredmax.vs``, ``vfexp.vx``,
       ``vfredsum.vs`` and ``vfrecmul.vx`` in LMUL 8 strips, for four and two
       lanes: 240 random rows (offsets up to 1000, spreads 0.25 to 64, and
       rows of BF16 values), 8 all-equal rows and 64 one-dominant rows
     - 2^-7 absolute per probability

Every result must also have its low 16 bits zero, and 43 special results
of the specification's table are checked by value. The measured worst
errors are in the Interface specification, Floating-point accuracy.

Vector unit bench
~~~~~~~~~~~~~~~~~

``make test-vector`` takes its expected values for the floating-point
instructions from ``fm_fp_element`` and ``fm_fp_reduce`` of the model,
through DPI-C. The element-wise cases sweep the fifteen kinds (the nine
arithmetic and dot-product codes, ``vfcvt.v`` and the five NLU
instructions) in every form, at LMUL 1 to 8, masked and unmasked, with a
short ``vl`` in a quarter of them and a nonzero ``vstart`` in a fifth, and
now and then in place. Directed cases follow: sums that cancel exactly, 24
dot products that accumulate into the same ``vd`` back to back, chains
through loads, the ALU and both multiply units (``vfmul``, ``vfadd.vx``,
the conversion to BF16, ``vsll.vi`` by 16, ``vfdot2`` and a store) and
through the NLU (``vfexp.vx``, ``vfmul``, the conversion to E4M3,
``vfdot4.e4m3`` and ``vfgelu.v``), integer and floating-point operations
alternating in the multiply pipe on shared registers, and a conversion
stream beside a ``vfexp.vx`` stream. An LMUL 8 ``vfmul.vx`` chained into
``vmax.vx`` must let every group of the maximum issue at most two cycles
after the multiply wrote it, with at most one lost read port. Random
sequences of 300 steps mix floating-point instructions with integer and
memory ones on few registers, once more with 150 steps under 50% bank
stalls.

The reduction cases run each floating-point reduction at LMUL 1 to 8 with
several value mixes (normal values, pairs that cancel, values near the
smallest normal, every class), masked and unmasked, with a short ``vl``,
then reductions back to back (independent, into one ``vd``, and reading each
other's result) and beside ALU, multiply, NLU and load instructions in
flight. A lone ``vfredsum.vs`` at each LMUL must write ``vd``
``fsum_write_delay(LANES)`` cycles after its last group issued. Beside 48
back-to-back ``vdot4.vv``, a ``vfredsum.vs`` at LMUL 1, 2 and 4 with its last
group in either bank must issue every group with at most one lost port and
write exactly ``fsum_write_delay(LANES)`` cycles after its last group. The
sum has no fallback cycle, because no other booking reaches that far ahead
(design review FR-6), and the tree's assertion ``p_result_in_slot`` checks
that its booked cycle is free in every test.

Core decode
~~~~~~~~~~~

``dv/tests/cases/core/fp_illegal.S``, one of the programs of ``make
test-core``, runs every floating-point instruction in a legal form at SEW 32
and LMUL 2 (every conversion code, the reductions with single-register
``vd`` and ``vs1``, ``vd`` = ``v0`` for a masked reduction), where none may
trap. It then counts the illegal-instruction traps of forms the
specification does not give, conversion codes 8 and 31, the funct6 codes
without an instruction, misaligned groups, a masked ``vd`` of ``v0``, every
other SEW, and LMUL 8 groups that are and are not aligned.

Features and their top-level tests
----------------------------------

The table maps each feature that the Interface specification and the
requirements promise to the top-level tests that show it. A test shows a
feature when it drives the feature through the ports and fails if the
feature misbehaves, either by itself or through the reference model. The
last column is marked where no top-level test shows the feature (none), or
where only a unit testbench or a proof does (unit only), with the evidence
that exists. Every test in the table runs on both builds unless its entry
in the Tests section or the paragraph after the table says otherwise.

.. list-table:: Features and their top-level tests
   :header-rows: 1
   :widths: 20 26 40 14

   * - Feature
     - Top-level tests
     - What they show of it
     - Gap
   * - RV32IMC, precise traps
     - ``random_N``, ``random_errors_N``
     - RV32IM instructions with corner values, compressed wherever the
       assembler can, every load and store width, branches, and
       misaligned, ``ecall`` and illegal traps, compared commit by commit
       with the reference
     -
   * - A: AMOs and LR/SC
     - ``mesh_traffic``, ``mesh_bank``, ``random_N``, ``access_map``
     - Every AMO on local and remote shared memory, LR/SC retry loops, AMO
       and LR/SC increments racing a DMA write into one serial order, and
       the access faults of an AMO outside shared memory and of LR or SC
       outside the own cluster
     -
   * - Zicsr
     - ``random_N``, ``counters_software``, ``debug_registers``
     - CSR reads and writes in lockstep, and through abstract commands
     -
   * - Zifencei and the instruction cache control registers
     - ``icache_code``
     - Code rewritten in DRAM and L2 runs after ``fence.i``, and code
       rewritten by another core runs after its ``FLUSH`` write, with
       ``MISSES`` counting the refills
     -
   * - Machine and user modes, four PMP regions
     - ``pmp_user``, ``counters_software``
     - NA4, TOR and NAPOT entries on scalar and vector accesses and fetch
       in user mode, a locked entry in machine mode, MPRV, machine CSRs and
       ``wfi`` with ``mstatus.TW`` in user mode, and user counter reads
       under ``mcounteren``
     -
   * - ``mstatus.VS``
     - ``pmp_user``
     - Vector instructions and vector CSRs trap while it is Off, and
       ``mstatus.SD`` follows it
     -
   * - WFI and wake-up
     - ``wfi_doorbell``, ``wfi_interrupt``, ``wfi_bus_error``
     - No wake for 2000 cycles, then a wake by doorbell, interrupt or
       failed store, with ``mepc`` and ``mcause``
     -
   * - Interrupts (machine external, local 16)
     - ``wfi_interrupt``, ``power_store_error``, ``random_errors_N``,
       ``power_remote``, ``qchannel_deny_error``
     - The event interrupt through ``EVT_IRQ_MASK``, and posted-store
       failures setting ``mip`` bit 16, taken when enabled and held when
       not
     -
   * - Performance counters
     - ``counters_software``, ``counters_vector_stall``,
       ``counters_gated``, ``counters_abstract``, ``counters_wrap``
     - Event counts against bounds, ``mcountinhibit``, ``mcounteren``,
       no count while gated, ``minstret`` over 52 steps, the carry into
       ``mcycleh`` and ``minstreth``, every event counter wrapping with its
       upper half zero, and each inhibit bit alone stopping exactly its
       own counter from the next instruction
     -
   * - Local load and store timing
     - ``load_use``
     - 5 and 6 cycles per chained load, one independent load per cycle
     -
   * - Blocking loads from L2, DRAM and remote shared memory
     - ``ordering``, ``mesh_traffic``, ``vector_wait_load``
     - Loads that return the last store's data, and loads whose response
       arrives while an older serial vector access or a vector instruction
       waiting for the issue queue holds write-back, none of which may hang
     -
   * - ``vsetvli``, ``vsetivli``, ``vsetvl``, ``vill``
     - ``vector_ops``, ``random_N``
     - Every SEW and LMUL, vl below VLMAX, a reserved SEW setting ``vill``
       and the next vector instruction trapping
     -
   * - Vector arithmetic, compares, merge and moves
     - ``vector_ops``
     - Every instruction of the subset at every SEW and LMUL, masked and
       unmasked, from a nonzero ``vstart``, whole groups compared
     -
   * - Vector multiply and reductions
     - ``vector_ops``, ``softmax_random``
     - ``vmul``, ``vmulh``, ``vmulhu``, ``vmacc`` and every reduction,
       widening ones included
     -
   * - Mask logic, ``vcpop.m``, ``vfirst.m``, ``vlm.v``, ``vsm.v``
     - ``vector_ops``, ``vector_memory``
     - Every mask instruction, and the trap of a reduction or mask count
       from a nonzero ``vstart``
     -
   * - Vector loads and stores
     - ``vector_memory``, ``mesh_vector``, ``serial_store``
     - Unit-stride, strided and indexed (ordered and unordered) at every
       EEW, SEW and LMUL, locally, remotely, in L2 and in DRAM, and on the
       large build the element order of ``vsoxei`` with equal indices
     -
   * - Vector faults and ``vstart``
     - ``mesh_vector``, ``random_errors_N``, ``access_map``, ``pmp_user``
     - A load that faults on SLVERR restarted from ``vstart``, and elements
       that fault on the peripheral window, past the end of a memory or
       on a PMP entry, with the elements before them done
     -
   * - Chaining and the scoreboard
     - ``vector_chain``
     - Every ordered pair of pipes as RAW, WAR and WAW at LMUL 1 to 8
     -
   * - Vector memory timing
     - ``vlsu_timing``
     - First request 8 cycles after acceptance into an empty load-store
       unit (loads and a store), batch counts of unit-stride, strided and
       unaligned byte accesses, and every gap and bound of the table, at the
       instruction input and lane ports of one core with every bank
       granting
     -
   * - ``vdot4``, ``vdot4u``, ``vrequant``
     - ``gemm``, ``vector_ops``
     - A 64x64x64 INT8 GEMM equal to the harness's product, and every form
       at its SEW
     -
   * - NLU ``vexp.vx`` and ``vrecmul.vx``
     - ``softmax_random``, ``softmax_equal``, ``softmax_dominant``,
       ``qchannel_vector``, ``vector_ops``
     - Softmax rows bit-exact against the model and within 2^-7 of float64,
       all-equal and dominant rows
     -
   * - NLU ``vrsqrt.v``, ``vrsqrtmul.vx``, ``vgelu.v``
     - ``vector_ops``, ``random_N``, ``nlu_corners``
     - Random operands with an edge value in every eighth word, bit-exact
       against the model, and the GELU breakpoints, zero variance and the
       leading one in bit 31
     -
   * - NLU special results
     - ``nlu_corners``
     - Every row of the special results table of the Interface
       specification, checked against the table itself
     -
   * - Softmax and GEMM targets
     - ``softmax_target`` (both builds), ``gemm_target`` (large build)
     - 256 cycles per row on both builds, 75% of peak MACs
     -
   * - Floating-point arithmetic, fused multiply-add and conversions
     - ``fp_convert``, ``fp_rules``, ``fp_chain``, ``random_N``
     - Every conversion on special and random inputs against the harness's
       own conversion, packing for a next layer with nonzero upper bits,
       masked and tail elements, ``vstart``, the illegal forms and SEW, and
       every producer and consumer pair, against the reference
     -
   * - ``vfdot4`` and ``vfdot2``
     - ``fp_gemm8``, ``fp_gemm16``, ``fp_rate``
     - FP8 and BF16 GEMMs equal to the harness's exact arithmetic, and the
       rates of 4 FP8 and 2 BF16 MACs per cycle per lane
     -
   * - Floating-point reductions
     - ``fp_reduce``, ``fp_softmax``, ``fp_layernorm``
     - The three reductions at every LMUL, masked, beside the other pipes,
       and in the softmax and LayerNorm rows
     -
   * - Floating-point NLU instructions and their special results
     - ``fp_softmax``, ``fp_layernorm``, ``fp_gelu``, ``fp_nlu_corners``,
       ``fp_nlu_convert``
     - Softmax, LayerNorm and GELU within their bounds of float64, every
       special result by the specification's table, and the NLU beside a
       conversion stream
     -
   * - Interrupts and halts in floating-point code
     - ``fp_interrupt``, ``fp_debug_halt``
     - Doorbell interrupts and debugger halts inside a floating-point loop,
       with ``vstart`` and ``vl`` at each halt
     -
   * - FP8 GEMM target
     - ``fp_gemm8_target`` (large build)
     - 75% of the FP8 peak over the compute loop
     -
   * - Address map and access faults
     - ``access_map``, ``power_remote``
     - Every width in every memory, loads and stores past the end of each
       memory, to a missing cluster and to unmapped space, narrow
       peripheral accesses, fetches outside L2 and DRAM, and accesses to a
       cluster held by its Q-channel
     -
   * - Memory ordering
     - ``ordering``, ``mesh_order``, ``fence_vector_store``, ``tiles``
     - Store, store, load to one word in every memory with IDs completed
       out of order, remote flags racing DRAM words, and FENCE before a
       barrier
     -
   * - Shared-memory banks and arbitration
     - ``mesh_bank``, ``vector_chain``, ``random_N``
     - Every lane, the DMA and the network interface on one bank
     -
   * - DMA, 1D, 2D and 3D
     - ``traffic``, ``mesh_dma``, ``dma_random``, ``dma_queue``
     - Transfers between DRAM, L2 and every cluster's memory with signed
       strides and every burst length, checked byte by byte
     -
   * - DMA queue, abort and errors
     - ``dma_queue``, ``access_map``, ``power_remote``
     - A refused ninth push, an abort with bursts in flight, SLVERR and
       DECERR, unreachable addresses and invalid shapes completing with
       error and moving nothing
     -
   * - Barriers
     - ``barrier_rules``, ``tiles``, ``power_barrier``,
       ``barrier_release``, ``debug_barrier_halt``, ``barrier_dma_align``
     - All eight barriers, a double arrival counted once, a
       non-participant's arrival ignored, a mask write clearing arrivals,
       release to first issue within 8 cycles, a halt at a barrier, and a
       release in the cycle of a DMA completion
     -
   * - Events, wait loads and doorbells
     - ``wfi_doorbell``, ``qchannel_deny_event``, ``qchannel_clusters``,
       ``counters_software``
     - Software events, wait loads and every host doorbell
     -
   * - Host interrupts
     - ``softmax_random``, ``mesh_traffic``, ``apb_registers``,
       ``irq_set_clear``
     - ``HOST_IRQ`` raising ``o_irq`` through ``IRQ_MASK``, the clear by
       ``IRQ_STATUS`` and the fall, and a set winning over a clear in the
       same cycle, with the clear swept from before the set to after it
     -
   * - Q-channel
     - ``qchannel_stop``, ``qchannel_deny_event``, ``qchannel_deny_error``,
       ``qchannel_power_request``, ``qchannel_vector``,
       ``qchannel_drain_limit``, ``qchannel_clusters``,
       ``debug_qchannel_halted``
     - Accept after the drain, denies for an awake or halted core,
       ``POWER_REQ`` and a wake cause during the drain, a deny at the drain
       limit, and a reboot from ``BOOT_ADDR`` after the exit
     -
   * - Clock gating and activity counters
     - ``gating_barrier``, ``power_barrier_activity``, ``counters_gated``,
       ``gating_test_enable``
     - Gated flop bits at a barrier (95% on both builds), no enabled
       cycle counted while asleep, and ``i_test_en`` opening every gate of
       the block with the mesh idle and the gates shutting again once it
       falls
     -
   * - Block reset
     - ``block_reset``, ``reset_block_traffic``, ``reset_skew``
     - A reset with AXI traffic in flight, the reset value of every output
       to its cycle, and the first access after the reset
     -
   * - ``ndmreset`` and the cluster reset
     - ``debug_ndmreset``, ``reset_ndmreset_traffic``,
       ``reset_ndmreset_dma``, ``reset_refill``, ``reset_epoch``,
       ``reset_qchannel_ndmreset``, ``reset_qchannel_in_ndmreset``,
       ``reset_idle_cluster``
     - Pulses in mid-traffic and in mid-refill, stale responses absorbed,
       Q-channel requests around the pulse, and an idle cluster serving the
       system bus after each reset
     -
   * - Boot and ``FETCH_EN``
     - ``boot_address``, ``qchannel_fetch_enable``, ``reset_qchannel_boot``
     - ``BOOT_ADDR`` taken at start, and no fetch before ``FETCH_EN``
     -
   * - Debug run control
     - ``debug_run_control``, ``debug_step``, ``debug_vector_halt``,
       ``debug_stopped_cluster``, ``debug_ndmreset``
     - Halt, resume, step, ``haltsum0``, ``havereset``, unavailable and
       nonexistent harts, and a halt request taking effect at boot
     -
   * - Abstract commands
     - ``debug_registers``, ``debug_busy``, ``counters_abstract``
     - Every GPR and the listed CSRs, every ``cmderr`` the ports can reach,
       completion within 2 cycles
     - None. ``cmderr`` 1 cannot be reached from the ports, because every
       command ends before the next DMI request (Interface specification,
       Abstract commands). ``make test-debug`` covers it on the debug
       module alone.
   * - System bus access
     - ``debug_sba``, ``debug_busy``, ``reset_skew``
     - Reads, writes and bursts in every memory, every ``sberror`` and
       ``sbbusyerror``
     -
   * - AXI IDs, bursts and backpressure
     - Every test, ``dma_random``, ``mesh_read_stall``, ``mesh_drain``,
       ``axi_outstanding``
     - The DRAM model checks its protocol rules in every test, with
       responses out of order and interleaved. Bursts of every length,
       reads held for thousands of cycles, and 16 reads and 16 writes in
       flight at once with more wanted
     -
   * - DMA rate at the AXI port
     - ``dma_port_rate``
     - 16 bytes per cycle each way with a 200-cycle DRAM latency
     -
   * - AXI ordering and errors
     - ``ordering``, ``mesh_order``, ``random_errors_N``, ``dma_queue``
     - The bridge's hold rule, and SLVERR and DECERR on reads and writes
     -
   * - APB host registers and the DMI window
     - ``apb_registers``, ``reset_skew``, ``qchannel_clusters``
     - Reset values, writes, PSLVERR cases, ``QSTATE`` and the DMI wait
       state
     -
   * - Mesh
     - ``mesh_traffic``, ``mesh_vector``, ``mesh_drain``,
       ``mesh_drain_loads``, ``mesh_read_stall``
     - Traffic between every pair of clusters and the memory tile, and
       word requests passing a blocked burst on the other VC
     -
   * - L2 and instruction refill over the mesh
     - ``mesh_fetch``, ``mesh_dma``, ``icache_code``, ``reset_refill``
     - Data and code in L2, every cluster refilling the same lines at once
     -

Six tests of the table are described only here. ``access_map`` runs
hart 0 alone, ``icache_code`` and ``barrier_rules`` cores 0 and 1 of
cluster 0, and ``pmp_user`` hart 0 in user mode under the four PMP entries
and then in machine mode for a locked entry, MPRV and ``mstatus.VS``. All
four are compared with the reference in lockstep. ``access_map`` and
``pmp_user`` go on committing for 24,000 instructions before they end, so
that a store seen only in the RTL is old enough for the lockstep check to
report it (see Comparison with the reference model). ``icache_code``
reaches the rewritten routine through a register after a barrier, so the
core cannot have fetched it before the ``FLUSH`` write. ``nlu_corners``
runs hart 0 alone over the breakpoints and ends of every NLU instruction,
in lockstep, and then checks each special result against the value that
the Interface specification gives for it.
``qchannel_drain_limit`` runs the ``qchannel`` program with every write
response held, so that the drain cannot end, and fails unless the request
is denied 4096 to 4112 cycles after QREQn falls, ``QSTATE`` shows the deny,
and the cluster goes on without a reboot. On seeds 1 to 3 of the small build
the deny came 4097 cycles after the fall (``make test-top-small`` with
``TOP_SEED`` 1 to 3). The six pass on seeds 1 to 3 of the small build, and
with ``register_rules`` on seed 1 of the large build. Like the other tests
of logic that each hart or cluster has once, they run on the large build
only in ``make test-top-release``. ``access_map`` first
failed on a store to an unmapped peripheral offset, which the store trace
shows and the reference model had dropped. The model now keeps such a store
in its store stream, as the trace does. ``nlu_corners`` first failed on
``vrecmul.vx`` with v = 2 and sum = 1 (design review R-41).

``vlsu_timing`` and ``axi_outstanding`` pass on seeds 1 to 3 of the small
build. Every timing figure came out as the table gives it, with the first
request 8 cycles after acceptance for each of the seven accesses into an
empty load-store unit and a distance of exactly 9 to each fifth access of
the LMUL 1 run. The DRAM model saw 16 reads and 16 writes together for 845
to 907 cycles of the run. On the large build, where only ``make
test-top-release`` runs them, both pass on seed 1 with the same figures
(16 reads and 16 writes together for 855 cycles).

Formal proofs
-------------

The formal proofs cover the units whose correctness rests on a handshake or
an invariant that simulation reaches only by chance: the power controller,
the router, the shared-memory crossbar and the event unit's barriers. Each
proof wraps one unit in a small top in ``dv/formal`` whose assumptions stand
for the unit's neighbours, and SymbiYosys proves the assertions of that top.
Every property is an ``assert property`` of one expression, so that Yosys
reads it, and each one is stated again as a concurrent SVA that runs in
Verilator (see Simulation counterparts below). Every proof runs in
``make ci``.

.. list-table::
   :header-rows: 1
   :widths: 26 48 12 14

   * - Make target
     - What is proven
     - Method
     - CPU time
   * - ``formal-fm_power_qchannel``
     - Q-channel handshake of a four-core cluster against an AMBA-compliant
       controller: QACCEPTn and QDENY change only in answer to QREQn and
       never together, the answer comes within a bound, a deny cause at the
       fall of QREQn is denied in the next cycle, and an accept needs a
       drained cluster with no deny cause since the request. The reset is
       held four cycles with the clocks running before the gate, QACCEPTn
       falls one cycle after the gate and rises two cycles after QREQn, and
       the clocks run before the reset is released. The cluster reset
       register and the unit reset register one cycle behind it are built
       as in the cluster, with ``ndmreset`` and the reset hold free, so
       pulses of every length meet every state. Each core's unit reset
       register is assumed to be a copy of the unit register, and a core in
       its unit reset is no deny cause. On an exit the clocks run
       from X+1, the cluster register is released in X+3 and the unit
       registers in X+4, unless ``ndmreset`` or the hold was up. Under the clock-gate
       rule, a unit's enable is low out of reset only while the unit is idle
       with no request at its input, every enable is on through a reset
       until the clocks stop, and every enable is off while they are
       stopped. All of it at the drain limit of 4096 cycles.
     - k-induction, depth 4
     - 3 s
   * - ``formal-fm_power_qchannel_cover``
     - The same top reaches an accept, a release, a deny at once, a deny
       during the drain, a deny at the drain limit, a request that falls
       while a running core is in its unit reset and is not denied, one core
       gated and every other unit gated, so the assumptions leave each outcome open. The
       drain limit is cut to 6 cycles here (see Limits).
     - cover, 24 cycles
     - 5 s
   * - ``formal-fm_router_credit``
     - Credits of every input and output VC of the router at (1,1) of a
       3x3 mesh, with four-flit buffers as in the product, are conserved
       against neighbours that spend only the credits they hold, each input
       port holds at most one offer and has at most one VC in traversal, and
       a closed router gate never meets a flit, a grant or a traversal and
       holds every control register.
     - k-induction, depth 2
     - 6 s
   * - ``formal-fm_router_packet``
     - On the gated buffers, every flit on a watched output VC keeps its
       VC, packets start with a head flit and are not interleaved, and the
       body flits of a packet come from one input in arrival order.
     - k-induction, depth 3
     - 43 s
   * - ``formal-fm_router_packet_cover``
     - A body flit leaves on the watched output VC while other flits wait
       in the buffers.
     - cover, 8 cycles
     - 42 s
   * - ``formal-fm_router_allocator_wait``
     - The router's switch allocator on free requests, where a VC asks for
       one output and keeps asking for it until it is granted but may drop
       its request and raise it again at any time: grants are one-hot per output and per
       input port and go only to requesting VCs, and a VC that requests in
       every cycle is granted within 20 cycles.
     - k-induction, depth 22
     - 57 s
   * - ``formal-fm_router_allocator_wait_cover``
     - The same allocator reaches a wait of 19 cycles, so the bound is
       tight.
     - cover, 24 cycles
     - 28 s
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
     - 141 s
   * - ``formal-fm_ebp_barrier``
     - A barrier releases exactly when its last participant arrives, sets
       the barrier event of every participant and no other, and wakes a
       waiting core within two cycles.
     - PDR, unbounded
     - 22 s
   * - ``formal-fm_clock_gate_model``
     - The clock-gate model below loads flops behind two gates in series
       exactly when plain clock enables would.
     - PDR, unbounded
     - 1 s

The CPU times are user and system time from one run of
``taskset -c 4,5 make -j2 formal``, which took 357 CPU seconds in all and
7 min 28 s of wall time while other work loaded the 8-core machine to
about 25. On two free cores it needs about 3 minutes, because the
shared-memory data proof (141 s) and the router packet proof (90 s) run
side by side. The rows of the router and of its switch allocator come from
a later run of ``make formal`` on one job, after the switch became
separable, in which all eleven proofs took 222 CPU seconds and 3 min 48 s
of wall time.

Simulation counterparts
~~~~~~~~~~~~~~~~~~~~~~~

Each proven property is also a concurrent SVA, either in the RTL's own
checks at the end of the module or in a bind file of ``dv/formal``. The
table lists where each one runs in simulation. The binds are not part of
the top-level harness, whose build they would lengthen.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Proof
     - Concurrent SVA
     - Simulated in
   * - ``fm_power_qchannel``
     - The checks of ``fm_power.sv``, and ``fm_power_sva.sv`` for the
       answer bound, the deny at once, the deny on a cause before the
       drain and the release two cycles after QREQn
     - ``make test-power`` (both), and the checks of ``fm_power.sv`` also
       in ``make test-ebp`` and every top-level test
   * - ``fm_router_credit``, ``fm_router_packet``
     - ``fm_router_sva.sv``
     - ``make test-router`` (one router and the mesh bench) and
       ``make test-memtile``
   * - ``fm_router_allocator_wait``
     - The checks of ``fm_router_allocator.sv``: one-hot grants and
       offers, the kept target of a waiting VC and the wait bound
     - ``make test-router``, ``make test-memtile`` and every top-level test
   * - ``fm_tcdm_order``, ``fm_tcdm_data``
     - ``fm_tcdm_sva.sv``
     - ``make test-tcdm``
   * - ``fm_ebp_barrier``
     - ``fm_ebp_sva.sv``
     - ``make test-ebp``
   * - ``fm_clock_gate_model``
     - none, because it checks the proofs' clock-gate model rather than
       the design
     -

Some assertions of the formal tops are lemmas that only help the
induction: the router's order invariant and sequence stamps, the
allocator proof's arbiter pointer shapes, the
shared-memory data proof's records of the watched word, and the power
proof's count lemmas below. They refer to the proof's own traffic or
history registers and have no simulation counterpart.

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

The allocator's wait bound is proven on the allocator alone, with free
requests. Each VC may ask for one output at a time and keeps asking for that
output until it is granted, as a waiting flit in the router does, but it may
drop its request and raise it again in any cycle. The bound is inductive at depth 22 once
the proof also asserts the shapes the arbiters leave their pointers in:
every requester above the last grant, and for a held offer, every VC above
it. Without these, the first induction step could start from a pointer that
no grant produces and let a port offer another VC twice ahead of the
watched one.

Limits
~~~~~~

The power controller is proven at its real drain limit of 4096 cycles.
PDR needs about one frame per count there (a run was stopped at frame 544
after a minute), so the proof uses k-induction instead, with lemmas that
tie the controller's state to the proof's history registers: the count is
zero outside the drain, reset and exit states and stays below that state's
limit, the cycles a request has waited equal the drain count plus one
during the drain, the reset has run at least as long as the count in the
reset state, and a drain or deny cause seen since the request matches the
state. Further lemmas tie the registered outputs to the state, bound the
wait in the reset state while the cluster and unit reset registers are
still high, and place the controller in the exit and run states in the
cycles after QREQn rises. Every lemma is itself proven. With them the whole set is inductive
at depth 4, and an off-by-one in the drain limit makes the induction fail.
Only the cover run uses a drain limit of 6 cycles, so that a deny at the
limit falls within its 24 cycles. A cover only shows that an outcome can
be reached, and the limit's comparison is the same for both values.

The shared memory is proven with three ports and two banks of sixteen
words.

Running
~~~~~~~

``make formal`` runs every ``.sby`` file in ``dv/formal`` as a make job
of its own, the longest first, and prints ``NAME: PASS in N s, M CPU s``
or a failure line for each, then ``formal: N passed, M failed``.
``make formal-NAME`` runs one proof, and the logs are kept in
``build/formal``. A proof passes only when the last line of SymbiYosys is
``DONE (PASS``. A counterexample, an induction that does not close (SBY
reports UNKNOWN), a cover statement that is not reached, a time-out
(``FORMAL_TIMEOUT``, 1800 s unless set) or a tool error fails it, and so
does a proof that leaves no verdict. ``make ci`` runs ``make formal`` as
one of its stages.

Mutants
-------

A mutant is a one-line fault planted on purpose in a copy of the tree to
check that a test notices it. These are deliberate test bugs. The RTL
itself never carries one, and no switch in the product turns one on.

``dv/scripts/mutants.py draw`` picks the lines. For each unit it lists the
lines of logic in the unit's files that one of the fault operators applies
to (comparisons, logic and arithmetic operators, bit constants and
negations), outside the assertion blocks. It sorts them into control lines
(conditions, states, handshakes, counters and credits, recognised by their
names) and data lines, and picks the requested number of each with
``shuf`` from a fixed random source. With ``--since REV`` it draws only
from lines added or changed since that revision. The operators are then tried in a
shuffled order on the line, and the first one that changes it makes the
fault. The script appends the new rows to ``dv/mutants/mutants.tsv``
with the old text, the new text and the test that must catch it, so the
table is never edited by hand. The rules for the table are:

* The table is committed before any of its new rows is run.
* A row leaves the table only when its mutant does not build or its line
  is gone from the RTL.
* Later draws only add rows.
* At most two surviving mutants may be waived, each with its reason in
  ``dv/mutants/waivers.tsv``.

.. list-table:: Units and their tests
   :header-rows: 1
   :widths: 14 50 36

   * - Unit
     - RTL files
     - Test
   * - ``core``
     - ``rtl/core``
     - ``make test-core``
   * - ``counters``
     - the counter lines of ``fm_core_csr.sv``
     - ``make test-counters``
   * - ``icache``
     - ``rtl/icache``
     - ``make test-icache``
   * - ``vfpu``
     - ``fm_vfpu*.sv``, ``fm_vfadd.sv``, ``fm_fp_pkg.sv``
     - ``make test-vfpu``
   * - ``vector``
     - ``rtl/vector/fm_v*``
     - ``make test-vector``
   * - ``vlsu``
     - ``rtl/vector/fm_vlsu*``
     - ``make test-vector``
   * - ``nlu``
     - ``rtl/vector/fm_nlu*``
     - ``make test-nlu``
   * - ``tcdm``
     - ``rtl/cluster/fm_tcdm*``
     - ``make test-tcdm``
   * - ``dma``
     - ``rtl/cluster/fm_dma*``
     - ``make test-dma``
   * - ``ebp``
     - ``rtl/cluster/fm_ebp*``
     - ``make test-ebp``
   * - ``power``
     - ``fm_power.sv``, ``fm_clock_gate.sv``
     - ``make test-power``
   * - ``router``
     - ``rtl/mesh/fm_router*``
     - ``make test-router``
   * - ``link``
     - ``rtl/mesh/fm_link*``
     - ``make test-memtile``
   * - ``ni``
     - ``rtl/cluster/fm_ni*``
     - ``make test-memtile``
   * - ``memtile``
     - ``rtl/memtile``
     - ``make test-memtile``
   * - ``l2``
     - ``fm_l2.sv``, ``fm_packet_mux.sv``
     - ``make test-memtile``
   * - ``axi``
     - ``fm_axi_bridge.sv``
     - ``make test-memtile``
   * - ``common``
     - ``fm_fifo.sv``, ``fm_rr_arbiter.sv``
     - ``make test-memtile``
   * - ``cluster``
     - ``fm_cluster_periph.sv``, ``fm_cluster_demux.sv``
     - top-level ``traffic`` on the small build
   * - ``apb``
     - ``fm_apb_regs.sv``
     - top-level ``apb_registers`` on the small build
   * - ``debug``
     - ``rtl/top/fm_debug*``
     - ``make test-debug``

Units overlap where a unit was added to reach files that no earlier draw
had hit (``vector`` and ``vlsu``, ``memtile`` and ``l2`` or ``axi``), and a
line is never drawn twice. ``fm_cluster.sv``, ``fm_top.sv``, the packages
and the RAM models have no unit, because they hold wiring, types and
behavioural models of macros.

``make mutants`` runs every row of the units in ``MUTANT_UNITS`` as a make
job of its own. A job starts once the row's test has run on the unchanged
RTL, so that its copy finds every file the fault does not change in the
compiler cache. It copies the tree without ``build`` and ``.git``,
applies the row (following the old text if edits above it moved the line)
and lints the copy with Verilator. It then copies the programs and the
reference model, which do not depend on the RTL, and runs the row's test
in the copy with a recursive make. A test written
``test-top-small:traffic`` runs the one top-level test ``traffic`` of
that build. The rows of the ``cluster`` and ``apb`` units are killed only
by such top-level tests, so ``make ci`` leaves them out of
``MUTANT_UNITS`` and ``make mutants-release`` runs them before a release.

A unit test first runs on one seed of one configuration (the small one
where the bench has two), for example ``make test-vector
VECTOR_CONFIGS=small VECTOR_SEEDS=1``. Most mutants are killed there, and
since that run is part of the whole test, a kill there is a kill of the
test the row names. A mutant that survives the first pass runs the whole
test. The first pass of each target is listed in ``FIRST_PASS`` in
``dv/scripts/mutants.py``.

Each job prints one verdict. ``make mutants`` then prints the number of
mutants killed and the number that survived under a waiver, and ends with
``mutants: N passed, M failed``, in which N counts the kills only and a
waived survivor is counted in neither. These verdicts are accepted:

* killed: the test ran and counted more failures than the known issues
  it lists;
* survived and waived.

A mutant that survives without a waiver, does not build, whose line is
gone, whose test ends without its closing line or that runs past 2400 s
of wall time (the test's own watchdog is a kill, the wall clock is not)
fails the run. A survivor gets a new test, or ``eqy`` or ``mcy`` proves it
equivalent, before it can pass.

No mutant is waived, and ``dv/mutants/waivers.tsv`` holds only its header.
``M18`` makes the default of write-back's register-file enable true. A
vector instruction that write-back hands to the issue queue without waiting
for its completion never sets the enable itself, and decode puts bits 11 to
7 of every instruction into the destination field. With the fault, such an
instruction writes its scalar operand into the scalar register that its
``vd`` field names (``vadd.vx v5, v1, x10`` writes ``x10`` into ``x5``, and
``vle32.v v8, (a1)`` writes the address into ``x8``). The core case
``core_directed/vector_scalar_rd`` runs arithmetic instructions, loads and
stores of this kind, also while they wait for a queue entry, together with
serial accesses and the scalar-returning instructions. It checks that every
register named by a ``vd`` field keeps its value and compares its commit
log with QEMU, and it kills ``M18``.

The 16 rows drawn for the load-store unit, the network interface, the
links, the L2, the AXI bridge, the common blocks, the cluster peripherals
and the host registers (``M46`` to ``M61``) were run with
``make mutants MUTANT_UNITS="cluster apb vlsu ni link l2 axi common"``.
Fifteen were killed. ``M61`` survived at first, because ``apb_registers``
made no DMI access, and it is killed since that test reads ``data0`` back
through two DMI accesses in a row. The sixteenth, ``M47``, set the reset
value of the load-store generator's copy of the privilege mode
(``priv_user_r``) to user mode. The copy is loaded at every clock edge and
no access can reach the PMP check before it has been loaded, so the reset
value was never read. The reset was dropped from the register, and the row
left the table with its line.

The floating-point paths added ``M66`` to ``M77``, drawn with ``--since``
from the lines that the paths added or changed in the lane FP unit, the
NLU, the core's vector decode and the vector unit, and the first run killed
all twelve except ``M75`` and ``M76``. The vector bench has since gained a
check that an ALU instruction behind ``vfredsum.vs`` does not wait for the
sum, and ``vfdot2`` cases whose first step cancels exactly, which kill both.
The same work removed two older rows with their lines: ``M16``, whose line
in ``fm_nlu.sv`` now also names the floating-point operations, and ``M28``,
whose text in ``fm_valu_ctrl.sv`` moved and now stands on three lines, so
the script can no longer find it.

``M78`` is the core's row drawn with ``--since`` from the lines of
``fm_core_memory.sv`` that keep a parked blocking response until its own
instruction leaves write-back. The clear condition of the parked response
is the only candidate there, because the other new lines are comments and
assertions. The row drops the negation of the reset term, so the response
is cleared in every cycle out of reset, and a load whose response returns
before the load reaches write-back waits for ever. ``make test-core`` kills
it on its first seed, where seven programs fail, among them
``core_directed/blocking_load_behind_serial`` and
``core_directed/blocking_load_behind_full_queue``.

``M79`` to ``M83`` were drawn with ``--since`` from the lines that the
clock gates on the network interface's buffer entries added, with the
gated FIFO counted in the common unit. ``make test-memtile`` killed
``M79`` to ``M82`` on their first run. ``M83`` builds the receive buffers
without entry gates, which changes no transfer, and survived that run.
The memory-tile bench now checks that each entry of the interface's
receive buffers has a gate of its own (16 of the interface's 56 gates)
and that no gated entry is clocked while the interface idles, which kills
``M83``.

Layout and netlist checks
-------------------------

A release also passes ``make pnr`` and ``make gls``. Both run outside
``make ci``, because a layout takes one to several hours per unit and the
netlist checks need a synthesis of the whole small build.

Layout
~~~~~~

``make pnr`` takes every unit of ``PNR_UNITS`` and every part of
``PNR_PARTS`` in ``mk/syn.mk`` through the stock OpenROAD flow on ASAP7, one
at a time, from ``syn/config.mk`` and ``syn/fm.sdc``. ``make pnr
PNR_TOP=fm_router`` (or ``make pnr-router``) lays out one of them, and
``make floorplan`` and ``make place`` stop that layout after the power grid
or after detailed placement. The router, the DMA, the core, the memory
tile, the instruction cache, the event unit, the network interface and the
host registers are laid out whole. The vector unit (401,661 cells before
placement) and the shared memory (126,015 cells and 128 macros) are too
large for one layout on a 24 GiB machine, so they are laid out by part: one
lane (``fm_vlane``), the lane's NLU (``fm_nlu``), the sequencer with its
scoreboard (``fm_vseq``) and the load-store unit (``fm_vlsu``), and one
shared-memory bank (``fm_tcdm_bank``), which holds the bank's own request
arbiter and multiplexer, its slice of the crossbar. The response
multiplexer of the crossbar, the cluster, the debug module and the top are
not laid out.

Most of the memory tile's area is its 68 L2 and reorder-buffer macros, so
it gets a fixed die of 426 by 744 um and a placement script
(``syn/memtile_floorplan.tcl``) instead of a utilization figure. Each L2
bank fills one tier of 16 macros, two tiers below and two above a 69 um
stripe that holds the logic and the reorder buffer. The macros of a tier
stand in pairs whose pins face each other across a channel of cell rows, and
the channels open into the stripe. A macro's clock and address pins sit at
one end of its pin edge, so the two upper tiers are turned upside down and
those pins face the stripe in all four tiers. The AXI pins are placed on the
left end of the stripe and the other pins on the right end. Every other unit
takes its die from a utilization of 40%.

A few units replace a default of the flow with a setting of their own in
``mk/syn.mk``. The router places at a density of 0.53 instead of 0.60 on the
same die, pads every cell by one site on each side and builds its clock
trees from BUFx8 buffers. The memory tile's clock tree groups the macro
clock pins by facing pair, at most two within 40 um. The memory tile, the
instruction cache and the shared-memory bank repair hold to a margin of
20 ps instead of 5 ps, because the last repair runs on global-route
parasitics. The first layouts of the bank and of the instruction cache
ended at -0.5 ps and -3.4 ps on paths into a macro's write-data pin after
detailed routing.
The reasons for the others are given with the results below.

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

The SDC gives every data port a minimum and a maximum delay, a fifth of
the cycle for the maximum on both sides, 46 ps for the input minimum (the
fastest clock-to-q of the library's flop at the fast corner) and 0 for the
output minimum. The neighbouring unit sits in the same balanced clock tree,
so it launches our inputs and captures our outputs at about our own
insertion delay, not at the clock edge at the port. Every port delay is
therefore given relative to the clock pin of one of the unit's own flops
(``-reference_pin``, the first flop by name), for the maximum and the minimum
and for inputs and outputs alike. Up to clock tree synthesis the clock is
ideal and that pin has no latency, so nothing changes there. From clock
tree synthesis on, the delays move with the tree, and setup moves against
the unit by as much as hold moves for it. The sign-off report gives the
insertion delay at both corners as the range over every clock pin, and the
clock arrival at the reference flop.

Counting the input minimum from the latency-free edge at the port, as the
constraints did before, gave the router a hold violation of about one
insertion delay on every input (-461.1 ps at the slow corner), and the
flow's hold repair stopped at its buffer limit after 7,125 buffers.

The table gives the sign-off figures of each finished layout, and the
figures of the flow's own global-route report (placement and global-route
parasitics, setup at the slow corner and hold at the fast one) where a
layout stopped in detailed routing. Hold buffers are those of the repairs
after clock tree synthesis and after global routing.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area
     - Worst setup, slow and fast corner
     - Worst hold, slow and fast corner
     - Insertion delay, slow and fast corner
     - Result
   * - ``fm_ebp``
     - 4,871
     - 696 um²
     - +760.6 ps, +1157.5 ps
     - +58.3 ps, +48.6 ps
     - 158.8 to 199.3 ps, 81.8 to 103.9 ps
     - passes, no DRC violation, no hold buffer
   * - ``fm_apb_regs``
     - 2,294
     - 313 um²
     - +870.7 ps, +1201.1 ps
     - +65.7 ps, +52.4 ps
     - 117.8 to 135.5 ps, 59.2 to 71.1 ps
     - passes, no DRC violation, no hold buffer
   * - ``fm_router``
     - 29,155
     - 6,417 um²
     - +467.0 ps, +1256.4 ps
     - +41.2 ps, +18.5 ps
     - 317.6 to 433.7 ps, 167.1 to 224.1 ps
     - passes with the separable switch, no DRC violation, no hold buffer (1 h 27 min on six threads, detailed routing 78 min and 15.2 GB, 15,279 violations after its first pass). The two layouts before it, with one arbiter over twenty input VCs per output (30,298 cells before placement), missed: detailed routing of the first was stopped by hand after 2 h 31 min with 6,253 violations after its second pass, of the second with 22,265 after its first pass (24,310 in the first)
   * - ``fm_memtile``
     - 46,799 and 68 macros
     - 225,410 um²
     - +62.8 ps, +1069.7 ps
     - +100.4 ps, +45.7 ps
     - 391.0 to 667.4 ps, 244.2 to 423.5 ps
     - passes on the second attempt, no DRC violation, 389 hold buffers (2 h 19 min on six threads, detailed routing 1 h 45 min and 17.7 GB, 12,362 violations after its first pass). The first attempt made 1,601 hold buffers at clock tree synthesis and reached setup +149.0 ps and hold +47.8 ps at global route, 225,522 um², and its detailed routing was stopped by hand
   * - ``fm_ni``
     - 24,856
     - 3,635 um²
     - +752.1 ps, +1172.8 ps
     - +88.3 ps, +46.0 ps
     - 227.6 to 304.5 ps, 128.0 to 173.6 ps
     - passes with the entry clock gates, no DRC violation, no hold buffer (36 min on five threads, detailed routing 26 min and 9.1 GB). The slow corner's worst setup is at an entry gate's enable. The layout before the gates gave 24,392 cells, setup +746.1 ps and +1137.0 ps, hold +66.9 ps and +44.2 ps
   * - ``fm_nlu``
     - 14,546
     - 1,834 um²
     - +91.8 ps, +1126.7 ps
     - +92.0 ps, +44.2 ps
     - 125.4 to 149.0 ps, 71.5 to 87.8 ps
     - passes with the floating-point path, no DRC violation, no hold buffer
       (36 min on two threads while other jobs ran, detailed routing 4.5 GB).
       The release 1.0 layout without it had 10,865 cells, 1,382 um² and
       setup +944.7 ps, +1449.3 ps
   * - ``fm_vfpu``
     - 23,819
     - 3,221 um²
     - +222.4 ps, +1188.1 ps
     - +100.2 ps, +46.9 ps
     - 162.2 to 191.4 ps, 94.7 to 115.1 ps
     - passes, no DRC violation, no hold buffer (47 min on three threads
       while other jobs ran, detailed routing 7.3 GB)
   * - ``fm_vseq``
     - 14,055
     - 1,724 um²
     - +456.9 ps, +1011.1 ps
     - +78.2 ps, +47.6 ps
     - 124.1 to 150.4 ps, 68.0 to 87.8 ps
     - passes, no DRC violation, no hold buffer (20 min, 6.2 GB)
   * - ``fm_tcdm_bank``
     - 4,453 and 4 macros
     - 1,898 um²
     - +631.3 ps, +1118.1 ps
     - +69.4 ps, +8.0 ps
     - 176.5 to 228.8 ps, 95.9 to 126.8 ps
     - passes with a 20 ps hold margin, 10 hold buffers (9 min, 3.8 GB); the first run, with the 5 ps margin, ended at -0.5 ps fast-corner hold from a write-data register into a macro's write-data pin
   * - ``fm_dma``
     - 44,007 and 4 macros
     - 7,384 um²
     - +298.9 ps, +1228.2 ps
     - +59.4 ps, +12.4 ps
     - 248.8 to 296.6 ps, 146.5 to 185.9 ps
     - passes, no DRC violation, no hold buffer, on the release RTL (detailed routing about 36 min on four threads and 14.8 GB, 7,407 violations after its first pass). The layout before the status-read fix gave 44,182 cells, setup +121.7 ps and +1111.9 ps, hold +59.0 ps and +34.7 ps
   * - ``fm_core``
     - 44,344
     - 6,061 um²
     - +96.8 ps, +876.4 ps
     - +75.4 ps, +47.5 ps
     - 228.8 to 268.1 ps, 139.4 to 165.4 ps
     - passes, no DRC violation, no hold buffer (65 min on five threads, detailed routing 47 min and 14.8 GB), on the RTL with the floating-point decode and the parked-response fix. The release layout gave 43,780 cells, setup +36.5 ps and +832.9 ps, hold +63.2 ps and +48.3 ps
   * - ``fm_vlsu``
     - 53,095
     - 7,447 um²
     - +384.8 ps, +1106.7 ps
     - +20.6 ps, +28.3 ps
     - 222.3 to 273.2 ps, 134.2 to 170.5 ps
     - passes, no DRC violation, 11 hold buffers (1 h 17 min on six threads, detailed routing 51 min and 19.2 GB, 17,370 violations after its first pass)
   * - ``fm_vlane``
     - 62,425
     - 7,730 um²
     - +431.8 ps, +1021.7 ps
     - +64.3 ps, +47.4 ps
     - 253.5 to 311.9 ps, 140.0 to 177.9 ps
     - passes, no DRC violation, no hold buffer (1 h 3 min on six threads, detailed routing 43 min and 19.7 GB, 21,895 violations after its first pass)
   * - ``fm_icache``
     - 67,516 and 2 macros
     - 12,485 um²
     - +305.6 ps, +1310.5 ps
     - +47.6 ps, +6.6 ps
     - 323.4 to 374.2 ps, 195.7 to 231.5 ps
     - passes on the second attempt, with the 20 ps hold margin, no DRC violation, 20 hold buffers (2 h 7 min on six threads, detailed routing 1 h 13 min and 23.4 GB, 17,921 violations after its first pass). The first attempt, with the 5 ps margin, missed fast-corner hold by -3.4 ps, -0.5 ps and -0.5 ps from the install data register into a data macro's write-data pin, with no hold buffer and no DRC violation (67,496 cells, setup +298.8 ps and +1311.6 ps, hold +30.6 ps and -3.4 ps)

Global routing of the router had no overflow (M2 38.9%, M3 36.9%, M4 26.8%,
M5 17.6%, M6 4.3% and M7 1.1% of the derated tracks), yet the first pass of
detailed routing left 24,310 violations. That is 690 per thousand instances,
against about 230 for the event unit and 210 for the network interface. Two
thirds of them were on M2, most of these end-of-line keep-out (10,722), and
the rest mainly spacing on M1 and M3. We first suspected the
clock tree. Each of the 80 buffer entries has its own clock gate, and the
placer spreads the 134 flops of an entry over the whole core, bit by bit
beside the switch multiplexers. Clock tree synthesis then builds an H-tree
across the core for every gated clock, from BUFx24 buffers only. These 2,021
buffers (959 um², 13% of the cell area) are added after placement, and the
80 trees put them on the same branch points, up to 28 in one 5 um square.
The clock nets carry 22% of the global-route wiring. Apart from the clock
buffers, the densest cells are the switch multiplexers (AO22 and AO221, 38
to 41 pins per um² of their own area). They fill a column of bins 20 um
inside the east edge with 18 signal pins per um², against 7 in the median
bin.

We compared settings on the router's own netlist and floorplan, from global
placement through clock tree synthesis and a global route without pin
access. Densities are the cell area over 5.4 um bins. The flow itself, run
with the new setting up to clock tree synthesis, gave the same figures and 2
hold buffers. The second layout of the router then ran with that setting.
Clock tree synthesis added 2 hold buffers, global routing gave setup
+675.4 ps and hold +19.5 ps on 7,094 um², and the first pass of detailed
routing left 22,265 violations after 30 minutes on five threads (15.7 GB),
against 24,310 in the first layout. It was stopped by hand in its second
pass. Removing the stacked clock buffers therefore hardly changed the
detailed router's work, and the multiplexers' pins remain the likely
cause.

.. list-table::
   :header-rows: 1

   * - Router placement
     - Clock buffers
     - Density, 90th and 99th percentile and largest bin
     - Signal pins per um², 99th percentile and largest bin
     - Global-route wirelength
     - Worst setup, slow corner
   * - Density 0.60, BUFx24 (as in the last run)
     - 959 um²
     - 0.79, 0.91, 0.97
     - 17.5, 18.1
     - 419,352 um
     - +727.5 ps
   * - Density 0.60, BUFx8
     - 434 um²
     - 0.69, 0.79, 0.86
     - 17.3, 18.1
     - 415,809 um
     - +736.7 ps
   * - Density 0.48, BUFx8
     - 442 um²
     - 0.56, 0.69, 0.86
     - 14.7, 16.5
     - 439,723 um
     - +713.3 ps
   * - Density 0.53, one site of padding, BUFx8 (the new setting)
     - 471 um²
     - 0.56, 0.68, 0.76
     - 13.0, 13.8
     - 452,894 um
     - +711.1 ps

A global route of the router with that setting (``make grt
PNR_TOP=fm_router``) again had no overflow on any layer: M2 46.7%, M3
43.2%, M4 27.0%, M5 16.1%, M6 2.6% and M7 0.7% of the derated tracks, with
453,481 um of wire. To see which wires fill the block, we read its database
with a one-off script, sorted the 33,374 nets by the registers at the two
ends of their logic cone and counted the global-route guides of each kind:

.. list-table::
   :header-rows: 1

   * - Nets
     - Share of nets
     - Share of guides
     - Share of guides in the 2% busiest cells, M2 and M3
   * - Switch data, buffer entries to output registers
     - 67%
     - 25%
     - 50%, 39%
   * - Switch selects (registered grants and read pointers)
     - 4%
     - 29%
     - 42%, 52%
   * - Clock
     - 7%
     - 22%
     - 3%, 5%
   * - Link flits into the buffer entries
     - 5%
     - 14%
     - under 2%
   * - Allocation and credits
     - 12%
     - 5%
     - 5%, 2%

The switch is what crowds the router. The netlist has 10,656 AO22 and
AO221 cells, about 21,000 multiplexer terms, because every VC buffer reads
its oldest entry and every output then chooses among up to twenty of these
VC flits with a one-hot select that drives all 134 bits. The switch was
therefore made separable (see the architecture). Each output now chooses
among at most five port flits, so 20 buses and 20 output selects cross the
core instead of 80 of each, and each port reads its own sixteen entries
beside its buffers. ``make synth SYN_TOP=fm_router`` then gives 25,992 cells
instead of 30,511, with 6,601 multiplexer cells (4,725 AO32, 1,378 AO221
and 498 AO22). A global route with the same settings (``make grt
PNR_TOP=fm_router``) again has no overflow and needs 29% less wire: 324,188
um over 29,180 nets, with M2 at 38.5%, M3 34.7%, M4 18.8%, M5 10.9%, M6 1.1%
and M7 0.1% of the derated tracks, on 6,417 um² at 44% utilization. Its
guides cover 27% fewer routing cells. In the busiest 2% of the M2 and M3
cells the selects now lead (39% and 40% of the guides), ahead of the switch
data (28%), because every read pointer and credit return bit still reaches
all 134 bits of its port bus. The worst setup slack at global route is
+395.6 ps against +675.4 ps before, on the path from a link input through
route computation and both arbiters of the allocator into a VC count.

The layout of the new router (``make pnr PNR_TOP=fm_router``, same three
settings) then routed in detail. The first pass left 15,279 violations, the
third 1,925, and the stubborn-tile passes ended at none, in 78 minutes on six
threads at 15.2 GB. Sign-off passes at both corners with no hold buffer
(table above).

The router's next layout keeps its three settings. The detailed-routing
failures are local (end-of-line spacing on M2 in the busiest cells), and the
sparser placement with padding brought the 99th percentile of signal pins
per um² from 17.5 to 13.0 for 9% more wire. The separable switch makes the
cells 10% smaller, so the die at 40% utilization shrinks with them.

The memory tile's 1,601 hold buffers come from its macro clock pins. Clock
tree synthesis gives the 72 macro clock pins a tree of their own, built by
default from groups of up to four macros across as much as 333 um, and its
stages take about 150 ps where the wires cross the macros. At the fast
corner the macro clock pins then see the edge 412 to 810 ps late and the
flops 472 to 656 ps late. The fakeram Liberty models add no clock insertion
delay, and their hold time is a flat 50 ps in both corners. Of the 780
endpoints below the 5 ps repair margin, 588 are macro inputs. 386 of these
come from a flop (worst -134.8 ps, the bridge's ``stream_beat_r`` into the
reorder buffer's read address) and 202 from a port (worst -106.8 ps, AXI
read data into the reorder buffer). Another 182 are flops fed by a port
(worst -63.3 ps). The network link's receive buffers stand at the right end
of the stripe, where the clock arrives up to 130 ps after it reaches the
reference flop in the middle, and the 46 ps input minimum is measured from
that reference flop. The last 10 run from flop to flop. With the upper tiers
turned and the macros grouped by facing pair, the macro clock pins see the
edge 388 to 660 ps late and the flops 427 to 611 ps late. The endpoints
below the margin drop to 198, of which 182 are the same port-fed flops and 6
are macro inputs, and the hold repair inserts 333 buffers. We measured this
by running clock tree synthesis and the hold repair on the placed database
of the last run, with the macros of the upper tiers turned where they stood
and the cells not placed again, so the figures hold only until the tile is
laid out again. On that database a macro enable in the top tier misses setup
by 14.6 ps, because its buffer chain still leads to where the pin used to
be. The -4 ps hold of the tile's reorder buffer that synthesis shows is not
seen at global route, but it only counts as closed once the tile signs off.

The second layout of the tile, with these settings from placement on, made
389 hold buffers at clock tree synthesis and met timing on global-route
parasitics (setup +171.6 ps at the slow corner, hold +47.2 ps at the fast
corner, no hold violation). Detailed routing left 12,362 violations after
the first pass, 1,579 after the second and none after the stubborn-tile
passes, in 1 h 45 min at 17.7 GB. Sign-off passes at both corners (table
above). The worst setup at the slow corner fell to +62.8 ps on the routed
parasitics, from a flop into the write data of an L2 macro. Every hold path has at least +45.7 ps at the fast
corner, so the reorder buffer's -4 ps at synthesis is closed.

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
  set) of the C++ harness on the netlist in Verilator. The commit monitors
  need the RTL hierarchy, so the test compares end states (as with
  ``TOP_TRACE=0``). The netlist model keeps the design hierarchy, as
  described at the end of this section.

Another top can be given, for example ``make gls-reset GLS_TOP=fm_router``,
which uses ``syn/gls/tb_router_reset.sv``. The router's netlist (30,511
cells) passes it, and Icarus takes under a minute.

The reset check also runs on the routed netlist of a laid-out unit, which
the flow writes as ``6_final.v`` without its filler, tap and decap cells,
for example ``make gls-reset GLS_TOP=fm_dma GLS_PARAMS= GLS_NETLIST=``
followed by the path of that file. ``make gls-units`` runs it on every unit
of ``GLS_UNITS`` (every unit and part that ``make pnr`` lays out, unless
set) from the layout results in ``GLS_LAYOUT_DIR`` (this tree's own unless
set). It fails if any unit fails or has no routed netlist there.

Each unit has a bench of its own, ``syn/gls/tb_<unit>_reset.sv``, which
takes its clock, checks and verdict from ``syn/gls/tb_reset.svh``. Every
flop, latch and macro starts unknown. The bench holds each reset low in
cycles 0 to 3 with idle inputs (valid and request inputs low, payload
unknown, ready inputs high, and the coordinates and IDs of cluster 3 of the
large build) and releases the resets in the order that the reset timing
section of the interface specification gives. From cycle 1 until 128
cycles after the last release, every valid, ready, request, grant, busy,
interrupt and power output must be known in every cycle, and a payload
output must be known in every cycle in which its valid is high. Four cycles
is shorter than the 16 that the block reset must last, so a unit that needs
more cycles to settle fails too. A few benches differ:

.. list-table::
   :header-rows: 1

   * - Unit
     - Stimulus
     - Outputs left unchecked
   * - ``fm_core``
     - ``FETCH_EN`` set, fetches accepted and never answered. The boot
       fetch (valid, address ``0x8000_0000``, no kill) must also be offered
       in cycles 1 to 4, as the reset section of the interface
       specification requires.
     - trace outputs, PMP addresses (their region modes are checked)
   * - ``fm_ni``
     - cluster reset released one cycle after the block reset
     - none
   * - ``fm_ebp``
     - unit reset released two cycles after the block reset, clock enables
       high while it is asserted, as the cluster forces them
     - none
   * - ``fm_vlane``
     - every register-file word written through the load port after the
       reset, 32 idle cycles, every word read back and compared
     - ALU operands, compare bits and reduction accumulators, which carry
       no valid
   * - ``fm_vseq``
     - none
     - hazard bits, which answer a query
   * - ``fm_vlsu``
     - none
     - register-file read addresses, store trace

An idle bench cannot see a control flop that only matters once a transfer
arrives. A DMI wait flag of the host registers that stays unknown, or a
pipe valid of the lane, passes. Each bench was shown to fail on a copy of
its netlist in which one flop holds its unknown start value.

All thirteen benches of release 1.0 pass on the synthesized netlists of the
units at their default parameters (the large build), and on the routed
netlists of all thirteen. The instruction cache's routed netlist is that of
its second layout, and it passed again on the release tree. With the
floating-point paths, the NLU's bench and the new bench of the lane FP unit
(``syn/gls/tb_vfpu_reset.sv``) pass on the routed netlists of their layouts
on the current tree, and on their synthesized netlists as the table says.
The core's bench passes on the routed netlist of its layout on the current
tree. The network interface's bench fails on both netlists with the entry
clock gates: ``o_busy``, ``o_outstanding`` and ``o_reset_hold`` are unknown
in cycle 1 and known from cycle 2. They come from the requester's count of
stale responses, whose synthesized logic folds the reset into the count's
carry chain, so Icarus needs a second reset edge to resolve it. The
interface's netlist before the gates passes the same bench. The README
lists this among the known issues.

.. list-table:: Reset check of each unit
   :header-rows: 1

   * - Unit
     - Cells before placement
     - Synthesized netlist
     - Routed netlist
   * - ``fm_router``
     - 25,992
     - pass
     - pass, 4 s
   * - ``fm_dma``
     - 45,863 and 4 macros
     - pass, 7 s
     - pass, 6 s
   * - ``fm_core``
     - 46,261
     - not run on the current tree (release RTL: pass)
     - pass, 6 s
   * - ``fm_memtile``
     - 42,349 and 68 macros
     - pass, 6 s
     - pass, 6 s
   * - ``fm_icache``
     - 70,512 and 2 macros
     - pass, 10 s
     - pass, 10 s
   * - ``fm_ebp``
     - 4,737
     - pass, 1 s
     - pass, 1 s
   * - ``fm_ni``
     - 23,933
     - fail: three outputs unknown in cycle 1 (before the entry gates: pass)
     - fail, the same (3 s)
   * - ``fm_apb_regs``
     - 2,064
     - pass, 1 s
     - pass, 1 s
   * - ``fm_vlane``
     - 65,820
     - pass, 9 s
     - pass, 12 s
   * - ``fm_nlu``
     - 15,320 with the floating-point path (11,395 in release 1.0)
     - pass
     - pass, 3 s
   * - ``fm_vfpu``
     - 24,920
     - pass
     - pass, 4 s
   * - ``fm_vseq``
     - 14,541
     - pass, 2 s
     - pass, 2 s
   * - ``fm_vlsu``
     - 49,468
     - pass, 7 s
     - pass, 7 s
   * - ``fm_tcdm_bank``
     - 2,956 and 4 macros
     - pass, 1 s
     - pass, 1 s

The small build synthesizes to 1,530,242 cells (2.8e5 um²) in 1 h 55 min,
77% of it in ABC, with a peak of 1.5 GB. Icarus could not elaborate that
netlist on a machine shared with other jobs. With the platform's cell
models it had taken 13.4 GB after two minutes, and 12.6 GB with cells
written from their Liberty functions, and both runs were stopped there.
So ``gls-reset`` has not run on the whole small build.

The reset check can run on the whole block instead in a reduced set of
sizes, with ``make gls-reduced``. The target passes
``GLS_REDUCED_PARAMS`` of ``mk/syn.mk`` as ``GLS_PARAMS``, so the flow
synthesizes ``fm_top`` at those sizes in a run folder of its own and the
check writes its logs apart from the small build's. The same bench serves
both, because it takes every parameter of ``fm_top`` and sizes its ports
from ``CLUSTERS``.

.. list-table:: Reduced set of the whole-block reset check
   :header-rows: 1

   * - Parameter
     - Small build
     - Reduced set
   * - Mesh (``MESH_Y`` x ``MESH_X``)
     - 1x2
     - 1x1
   * - Clusters
     - 2
     - 1
   * - Cores per cluster, lanes per core
     - 2, 2
     - 2, 2
   * - Shared memory per cluster
     - 32 KiB in 16 banks
     - 8 KiB in 4 banks
   * - L2
     - 128 KiB
     - 128 KiB

The reduced block is still the real ``fm_top`` with one unit of every kind:
the router, the memory tile with the L2 and the AXI bridge, the host
registers, the debug module, and a cluster with two cores and their vector
units, the shared memory, the instruction cache, the DMA, the event unit
with the power controller, and the network interface. Every unit takes its
reset from its own reset register, wired as in the product. A bank keeps
its 512 words, so the shared memory and the L2 are built from the same
macros as in the small build.

The set follows from the elaboration checks at the end of ``fm_top``. The
network interface finds cluster ``c`` at ``x = c mod 2``, which holds for a
single cluster on a one-router mesh too. The debug module needs two harts,
so the one cluster keeps two cores. The vector load-store unit needs two
lanes or more to index them, and a shared-memory bank under 512 words
would either be built from flops or, at 256 words, select a macro row past
the address. Four banks leave one bank for each of the four shared-memory
ports of the DMA and of the network interface. The L2 could shrink to
16 KiB, but it adds few cells, so it keeps the small build's size and
macros. Note that the network interface's own simulation check still asks
for two mesh columns, so the reduced set is for synthesis and the netlist
check only, and an RTL simulation of it would stop at that check. The reduced
block leaves out the links between routers, a second cluster and its reset
register, and cluster IDs other than 0, which only the units' own benches
see.

.. list-table:: Reduced whole-block reset check
   :header-rows: 1

   * - Step
     - Result
     - Wall time
     - Peak memory
   * - Synthesis, ``make gls-netlist GLS_PARAMS="SMALL 1 CLUSTERS 1 MESH_X 1
       MESH_Y 1 BANKS 4"`` on the release tree
     - 773,596 cells and 34 macros (16 ``fakeram7_2048x39``, 8
       ``fakeram7_256x32``, 2 ``fakeram_256x128``, 8
       ``fakeregfile_128x64``), 1.61e5 um²
     - 17 min 28 s (80% in ABC)
     - 1.5 GB
   * - Icarus compile and run, 16 reset and 256 idle cycles
       (``make gls-reset`` with the parameters above), release tree
     - PASS, every control output known in each of the 256 cycles
     - about 2 min
     - not measured (7.2 GB for the compile and 2.8 GB for the run on an
       earlier tree of 773,489 cells)
   * - The same on the earlier tree, on a copy of the netlist whose
       memory-tile reset register takes a constant 1 (a deliberate test
       bug)
     - FAIL, unknown AXI write and read address valids in all 256 cycles
       and an unknown ``o_qactive`` from cycle 5 on
     - about 1 min 30 s
     - 7.2 GB

The reduced set does not meet the aim of fitting Icarus in 6 GB. The
compile takes 7.2 GB, about 8 KB per cell, and nothing smaller keeps one
unit of every kind, because the debug module needs two harts and the
load-store unit two lanes. With one core, which needs the debug module to
accept a single hart, we expect about 490,000 cells and 4.8 GB, from the
cells of a core with its vector unit (about 285,000) and the same rate per
cell.
Writing the cells as single expressions instead of the platform's gates
took more memory, not less, on one lane's netlist.

The bench checks two vectors assembled from the control outputs, because
Icarus 13 answers ``$isunknown`` with 1 for some concatenations of known
bits (``{1'b1, 1'b0}`` among them). An earlier run that asked about a
concatenation failed on every cycle although every value it printed was 0
or 1. The planted copy is not kept.

``make gls-top`` does run on the whole small build, because its model
keeps the hierarchy of the netlist. The flow synthesizes each cluster with its units kept apart
and merges identical instances, which leaves 58 modules. Their definitions
hold 410,376 cells, and their instances add up to 1,554,677. Converted as
one design, that netlist needs more memory than Verilator had beside a
layout, and such a run was stopped at 15.8 GB. The target builds the model
in four steps:

#. ``syn/gls/module_names.py`` gives each module its RTL name, so that the
   block list can name it. A module that the flow made twice from one RTL
   module takes its instance name too (``fm_vpipe_u_mul``).
#. Yosys replaces every cell by the logic of its Liberty function and keeps
   every design module. The clock gate, whose Liberty view has no function,
   comes from ``syn/gls/fm_icg_model.sv``, and the macros stay instances of
   ``syn/gls/fm_macro_models.sv``.
#. Verilator converts each module listed in ``syn/gls/fm_hier.vlt`` as a
   hierarchical block, once for all its instances. A first run plans the
   blocks, and then the blocks and the top are converted one at a time.
   Every run parses the whole netlist, which accounts for most of its
   memory.
#. The C++ compiles with two jobs (``GLS_COMPILE_JOBS``) at -O1, the cold
   code at -O0, and without coverage.

.. list-table:: Netlist model of the small build
   :header-rows: 1

   * - Step
     - Wall time
     - Peak memory
   * - Module names
     - 1.4 s
     - 14 MB
   * - Yosys, cells to logic
     - 148 s
     - 3.9 GB
   * - Verilator, plan
     - 87 s
     - 4.8 GB
   * - Verilator, seven blocks and the top
     - 856 s
     - 3.2 GB
   * - C++ compile, two jobs
     - about 490 s
     - 1.0 GB per job
   * - ``tiles``, 53,063 cycles
     - 9 s
     - 27 MB

.. list-table:: Verilator runs, in the order of the build
   :header-rows: 1

   * - Module
     - Instances
     - Cells converted
     - Wall time
     - Memory
   * - ``fm_router``
     - 2
     - 30,361
     - 79 s
     - 3.0 GB
   * - ``fm_core``
     - 4
     - 53,212
     - 109 s
     - 3.1 GB
   * - ``fm_vlane``
     - 8
     - 70,443
     - 134 s
     - 3.2 GB
   * - ``fm_valu_ctrl``
     - 4
     - 16,204
     - 71 s
     - 3.0 GB
   * - ``fm_vlsu``
     - 4
     - 31,594
     - 86 s
     - 3.0 GB
   * - ``fm_vseq``
     - 4
     - 18,333
     - 74 s
     - 3.0 GB
   * - ``fm_cluster``
     - 2
     - 201,854
     - 234 s
     - 3.2 GB
   * - ``fm_top``
     - 1
     - 49,331
     - 68 s
     - 2.8 GB

The cells converted by a run are those of its module and of every
submodule that is not a block of its own, so 471,332 cells are converted in
all instead of 1.5 million. A whole build took 27 minutes while other jobs
ran and 18 on a quieter machine, and never more than 4.8 GB, so it fits
beside a layout of up to 17 GB.

``tiles`` passes on this model with seed 1 in 53,138 cycles on the release
tree, as many as on the RTL (53,063 on the earlier tree of the figures
above). To show that the test sees the netlist, we built the model once
more from a copy in which one read-data bit of the shared-memory bank (bit
5 of ``o_rsp_rdata`` in ``fm_tcdm_bank``) comes from an OR cell instead of
an AND cell, and there ``tiles`` fails with exit code 512.
