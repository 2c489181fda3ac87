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

The reference runs in lockstep when the RTL reports its commits, and
otherwise by itself to the end of the program.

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
AMOs and SC are left out of the store stream, since they are performed in
the memory. Vector register contents are compared through the stores and
scalar results that depend on them.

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
     - Cluster 0 is booted over APB. Core 0 brings a 256-element Q7.8 row
       from DRAM with the DMA, runs the kernel (two LMUL=8 ``vle16``,
       ``vredmax``, ``vexp.vx``, ``vwredsumu``, ``vrecmul.vx``, two
       ``vse16``), returns the row with the DMA and writes ``HOST_IRQ``.
       The harness sees ``o_irq`` rise, clears ``IRQ_STATUS`` and sees it
       fall. The result must equal the reference bit for bit and lie
       within 2^-7 of the float64 softmax of the same inputs. Rows are
       random in [-8, 8), all equal, or one maximum with the other 255
       elements 5 to 7 below it.
     - DR-4
   * - ``softmax_target``
     - large
     - The random row again, failing above 256 cycles.
     - DR-12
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

The mesh programs synchronize their clusters through the host, because
the barriers of the event unit are per cluster and a spin on a remote word
would read values whose timing the reference cannot follow. Core 0 of each
cluster writes ``HOST_IRQ`` once its cores have arrived at barrier 0 and
waits for a doorbell. When every interrupt line is high, the harness clears
the interrupt status and rings every doorbell. In lockstep the reference
sees the same register writes. Without the trace it runs the program
beforehand, and the harness rings its doorbells whenever all of its harts
wait. ``mesh_traffic``, ``mesh_fetch`` and ``mesh_vector`` can run in
lockstep. The reset
tests and ``mesh_bank`` compare end state only, and ``dma_queue`` and
``reset_qchannel_traffic`` check themselves.

Softmax cycles are measured by the program. It reads ``mcycle`` right
before the first ``vle16`` and right after the ``fence`` that follows the
last ``vse16``, and stores both in DRAM. The difference is the figure the
requirements set at 256 cycles per core. On the small build the row does
not fit in the register file, so the program takes it in strips of VLMAX
elements, and the figure is reported only.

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
the watchdog) fire only when the RTL breaks a rule, so what they catch is
shown by the mutant rows whose test is a top-level one.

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

Running
-------

``make test-top`` builds both harnesses and runs every test of both
builds. ``make test-top-large`` and ``make test-top-small`` run one build.
Each prints a line per test and ``top: N passed, M failed``. The seed is
``TOP_SEED`` (1 unless set), and it also seeds Verilator's random initial
state. ``TOP_TRACE=1`` compiles the trace monitors in, and ``TOP_WAVES=1``
lets a test write an FST file with ``+waves=FILE``. Logs are kept per test
in ``build/harness/top-large`` and ``build/harness/top-small``.

A single test runs as
``build/harness/top-large/Vfm_dut +test=ordering +seed=1 +sw=build/sw +random=build/harness/random +verilator+seed+1 +verilator+rand+reset+2``.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Run
     - Result
     - Notes
   * - ``make test-top-standin``, seed 1
     - 52 passed, 0 failed
     - Both builds, lockstep on every program test except ``block_reset``
       (end state), and every planted fault reported.
   * - ``make test-top``, seed 1
     - large 18 passed, 2 failed; small 14 passed, 1 failed
     - End-state comparison. The failures are the known issues below.

Known issues
------------

* ``qchannel_deny_error`` fails on both builds. The test reads the trap
  cause that the handler stores before the handler, still being fetched
  from DRAM, can have stored it. The deny and the interrupt come in time.
* ``softmax_target`` measures 309 cycles against the 256-cycle target. The
  window includes cold instruction-cache misses.
* ``TOP_TRACE=1`` builds with the commit and store traces of ``fm_core`` and
  ``fm_vector``, and ``tiles``, ``ordering``, ``random_1`` and ``random_2``
  pass in lockstep on the small build. It stays off by default: the softmax
  tests read ``mcycle``, which never matches the model, ``traffic`` polls a
  DMA status whose timing the model does not have, and the model takes an
  interrupt as soon as it is pending, earlier than the RTL, so
  ``random_errors_*`` needs the model to hold it.
* ``ndmreset`` cases (DR-7, R-3), the halt of a core at a barrier (DR-9),
  the clock-gating and GEMM measurements (DR-13, DR-14) and a Q-channel
  request with vector work queued (R-2) have no top-level test yet.
* The mesh tests ``mesh_traffic``, ``mesh_fetch``, ``mesh_read_stall`` and
  ``mesh_vector`` pass in lockstep on the small build. The large build has
  run them in end state only. In ``reset_refill`` the cluster left reset only
  after the refill from before the first ``ndmreset`` had returned, so the
  epoch aliasing of R-3 could not be provoked at the top level. The
  four-core barrier and event programs with the last arrival in the same
  cycle as a DMA completion, and a store and a load of one DRAM word from
  two clusters, are not yet top-level tests.
