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
   * - The 16 tests of ``make test-top-small``, seed 1, lockstep
       (``TOP_TRACE=1``)
     - 15 passed, 1 failed
     - The failure is ``qchannel_deny_error``, a known issue. Every
       program test compared in lockstep except ``block_reset`` and the
       Q-channel tests. The tests were run as ``top_run`` runs them, three
       at a time on a shared machine.
   * - The tests of ``make test-top-large`` except the Q-channel tests,
       seed 1, lockstep
     - 14 passed, 3 failed
     - ``gemm_target`` (71.2%), ``softmax_target`` (258 cycles) and
       ``random_errors_1`` fail, all listed as known issues. ``random_1``
       to ``random_4`` took 135 s to 371 s of wall time each.
   * - The same 16 tests of the small build with ``TOP_TRACE=0``
     - 15 passed, 1 failed
     - 190 s of wall time in all, against 233 s in lockstep (22% more).
       The longest test, ``random_errors_1``, took 54 s and 68 s.

Known issues
------------

* ``qchannel_deny_error`` fails on both builds. The test reads the trap
  cause that the handler stores before the handler, still being fetched
  from DRAM, can have stored it. The deny and the interrupt come in time.
* ``softmax_target`` takes 258 cycles on the warm second row against the
  256-cycle target (296 on the cold first row).
* ``gemm_target`` reaches 11.40 MACs per cycle per core over the compute
  loop, 71.2% of peak, against 75%. Per block the B loads, the
  requantize, the packing and the clearing of the accumulators do not
  fully overlap the 512 cycles of dot products.
* ``random_errors_1`` fails in lockstep on the large build. Hart 3 makes a
  byte store to ``0x8000_7DD1`` in its DRAM window that the reference never
  makes. It passes with end-state comparison, and has not yet been
  diagnosed.
* ``ndmreset`` cases (DR-7, R-3), the halt of a core at a barrier (DR-9),
  the clock-gating measurement (DR-13) and a Q-channel request with vector
  work queued (R-2) have no top-level test yet.
