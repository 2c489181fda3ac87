Fumitory-MCC interface specification
====================================

Fumitory-MCC is a transformer-inference many-core. Clusters of RV32 cores,
each core with its own four-lane vector unit, share a banked memory inside
the cluster. The clusters and a memory tile with the L2 scratchpad and the
AXI4 bridge sit on a small mesh. This document gives everything that can be
seen at the block's ports and in its registers, in enough detail to verify
the block from it.

One RTL serves two builds, selected by the ``SMALL`` parameter of ``fm_top``.

.. list-table:: Builds
   :header-rows: 1

   * - Parameter
     - Large (``SMALL = 0``)
     - Small (``SMALL = 1``)
   * - Mesh
     - 2x2
     - 1x2
   * - Clusters
     - 4
     - 2
   * - Cores per cluster
     - 4
     - 2
   * - Lanes per core (VLEN)
     - 4 (256 bits)
     - 2 (128 bits)
   * - Shared memory per cluster
     - 128 KiB in 32 banks
     - 32 KiB in 16 banks
   * - L2
     - 512 KiB
     - 128 KiB
   * - Instruction cache per cluster
     - 8 KiB, two-way
     - 8 KiB, two-way

Cluster ``c`` sits at mesh position ``x = c mod 2``, ``y = c div 2``. The
hart ID of core ``k`` in cluster ``c`` is ``c * cores_per_cluster + k``.

Top-level ports
---------------

Every port is synchronous to ``i_clk``. There is no clock-domain crossing
inside the block.

.. list-table:: Clock, reset and test
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - The one clock, 400 MHz.
   * - ``i_rst_n``
     - in
     - 1
     - Block reset, active low, synchronous. It must be held low for at
       least 16 cycles.
   * - ``i_test_en``
     - in
     - 1
     - Forces every clock gate open (scan and test). Tie low in function.

.. list-table:: APB4 slave
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1 each
     - APB4 control.
   * - ``i_paddr``
     - in
     - 12
     - Byte address. Bits 1:0 are ignored.
   * - ``i_pwdata``, ``i_pstrb``
     - in
     - 32, 4
     - Write data and strobes. Registers are written whole, so a write
       with any strobe clear is ignored and answered with PSLVERR.
   * - ``i_pprot``
     - in
     - 3
     - Ignored.
   * - ``o_pready``, ``o_prdata``, ``o_pslverr``
     - out
     - 1, 32, 1
     - Response. The block inserts wait states only for the DMI window.

.. list-table:: AXI4 manager
   :header-rows: 1

   * - Channel
     - Signals
     - Notes
   * - AW
     - ``awid[3:0] awaddr[31:0] awlen[7:0] awsize[2:0] awburst[1:0] awlock
       awcache[3:0] awprot[2:0] awqos[3:0] awvalid awready``
     - INCR bursts of 1 to 16 beats that never cross a 4 KiB boundary.
       ``awsize`` is 4 (16 bytes) for bursts and 2 (4 bytes) for single-word
       writes. ``awcache = 0011``, ``awprot = 000``, ``awlock = 0``,
       ``awqos = 0``.
   * - W
     - ``wdata[127:0] wstrb[15:0] wlast wvalid wready``
     - Write data in order of AW. Strobes mark the written bytes.
   * - B
     - ``bid[3:0] bresp[1:0] bvalid bready``
     - ``bready`` is always high.
   * - AR
     - ``arid[3:0] araddr[31:0] arlen[7:0] arsize[2:0] arburst[1:0] arlock
       arcache[3:0] arprot[2:0] arqos[3:0] arvalid arready``
     - As AW.
   * - R
     - ``rid[3:0] rdata[127:0] rresp[1:0] rlast rvalid rready``
     - ``rready`` is always high.

At most 16 reads and 16 writes are outstanding, each with its own ID, so
the DRAM controller may complete them in any order. ``SLVERR`` and
``DECERR`` are both reported to the requester as an error response.

.. list-table:: Power and interrupts, one bit per cluster
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``i_qreq_n``
     - in
     - Q-channel QREQn from the SoC power controller.
   * - ``o_qaccept_n``
     - out
     - Q-channel QACCEPTn.
   * - ``o_qdeny``
     - out
     - Q-channel QDENY.
   * - ``o_qactive``
     - out
     - Q-channel QACTIVE.
   * - ``o_irq``
     - out
     - Level interrupt, high while ``IRQ_STATUS & IRQ_MASK`` of the cluster
       is nonzero.

Address map
-----------

Every master (core, vector lane, DMA and the debug module's system bus
access) sees the same map.

.. list-table::
   :header-rows: 1

   * - Base
     - Size
     - Target
     - Access
   * - ``0x1000_0000 + c * 0x0100_0000``
     - shared memory size of the build
     - Shared memory of cluster ``c``
     - Every master. LR/SC only from the cluster's own cores.
   * - ``0x1C00_0000``
     - L2 size of the build
     - L2 scratchpad
     - Every master. Instruction fetch allowed.
   * - ``0x1F00_0000``
     - 64 KiB
     - Own cluster's peripherals
     - Cores of the cluster only, 32-bit accesses only.
   * - ``0x8000_0000``
     - 2 GiB
     - DRAM over AXI4
     - Every master. Instruction fetch allowed.

Any other address is unmapped. A core access to an unmapped address, a
fetch from outside L2 and DRAM, an AMO outside shared memory, an LR or SC
outside the core's own shared memory, or a peripheral access that is not
32 bits wide raises an access fault. The DMA and the system bus access get
an error response instead.

Host registers
--------------

The APB register block is reset by ``i_rst_n`` only.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x464D_0100``
     - Block identifier and version.
   * - ``0x004``
     - ``CONFIG``
     - RO
     - build
     - ``[3:0]`` clusters, ``[7:4]`` cores per cluster, ``[11:8]`` lanes per
       core, ``[15:12]`` mesh columns, ``[19:16]`` mesh rows.
   * - ``0x010``
     - ``BOOT_ADDR``
     - RW
     - ``0x8000_0000``
     - Address of the first instruction after a cluster reset. Bits 1:0
       read as zero.
   * - ``0x014``
     - ``FETCH_EN``
     - RW
     - 0
     - One bit per hart. A hart leaves reset and fetches only while its bit
       is set. Clearing a bit has no effect on a running hart.
   * - ``0x018``
     - ``POWER_REQ``
     - RW
     - 0
     - One bit per cluster. A set bit drives the cluster's QACTIVE high and
       makes the cluster deny every Q-channel request.
   * - ``0x020 + 4c``
     - ``DOORBELL[c]``
     - WO
     - --
     - Writing sets the written one bits ``[7:0]`` in cluster ``c``'s
       ``DOORBELL`` peripheral register. Reads return zero.
   * - ``0x040 + 4c``
     - ``IRQ_STATUS[c]``
     - W1C
     - 0
     - Host interrupt status of cluster ``c``, set by its cores through the
       ``HOST_IRQ`` peripheral register.
   * - ``0x060 + 4c``
     - ``IRQ_MASK[c]``
     - RW
     - 0
     - Interrupt enable of cluster ``c``.
   * - ``0x080``
     - ``QSTATE``
     - RO
     - 0
     - Two bits per cluster: 0 run, 1 request pending, 2 stopped,
       3 denied.
   * - ``0x400 + 4n``
     - ``DMI[n]``
     - RW
     - --
     - Debug module interface register ``n`` (``n`` = 0 to 127) of the
       RISC-V external debug specification.

An access to an offset that is not listed returns zero and PSLVERR. A write
to a cluster index that the build does not have is ignored and answered
with PSLVERR.

Cluster peripheral registers
----------------------------

The peripheral window at ``0x1F00_0000`` is private to each cluster. Every
register is 32 bits. Registers marked per core are banked, so each core
sees its own copy at the same address.

Event and barrier unit (``0x1F00_0000``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - ``0x000``
     - ``CORE_ID``
     - RO
     - Index of the reading core in its cluster.
   * - ``0x004``
     - ``CLUSTER_ID``
     - RO
     - Index of the cluster.
   * - ``0x010``
     - ``EVT_MASK``
     - RW, per core
     - Events that complete a wait load. Reset 0.
   * - ``0x014``
     - ``EVT_STATUS``
     - RO/W1C, per core
     - Sticky event status. Reset 0.
   * - ``0x018``
     - ``EVT_IRQ_MASK``
     - RW, per core
     - Events that raise the core's machine external interrupt. Reset 0.
   * - ``0x01C``
     - ``EVT_WAIT``
     - RO, per core
     - Wait load. Returns ``EVT_STATUS & EVT_MASK`` once it is nonzero.
   * - ``0x020``
     - ``SW_EVENT``
     - WO
     - Bits ``[3:0]`` select target cores. Sets their software event.
   * - ``0x040 + 4b``
     - ``BAR_MASK[b]``
     - RW
     - Participant cores of barrier ``b`` (``b`` = 0 to 7). Reset 0.
   * - ``0x060 + 4b``
     - ``BAR_ARRIVE[b]``
     - WO
     - Arrival of the writing core at barrier ``b``. Data is ignored.
   * - ``0x080``
     - ``HOST_IRQ``
     - WO
     - Sets the written one bits in the host's ``IRQ_STATUS`` of this
       cluster.
   * - ``0x084``
     - ``DOORBELL``
     - RO/W1C
     - Doorbell bits set by the host.
   * - ``0x100 + 4u``
     - ``ACTIVITY[u]``
     - RO
     - Enabled-cycle counter of unit ``u``. See the power section.

.. list-table:: Event status bits
   :header-rows: 1

   * - Bit
     - Event
   * - 7:0
     - Barrier ``b`` released, set in every participant.
   * - 8
     - DMA descriptor completed, set in every core.
   * - 9
     - A doorbell bit is pending, set in every core while ``DOORBELL`` is
       nonzero and re-set by every host write.
   * - 10
     - Software event.
   * - 11
     - A posted store of this core failed.

A barrier releases in the cycle in which its last participant arrives. A
core that arrives twice before the release counts once. Writing
``BAR_MASK[b]`` clears the arrivals of barrier ``b``.

A wait load to ``EVT_WAIT`` is answered as soon as
``EVT_STATUS & EVT_MASK`` is nonzero, without clearing anything. While it
waits, the core counts as asleep. If the core has a pending enabled
interrupt or a debug halt request, the wait load is cancelled: it completes
with no architectural effect and ``mepc`` (or ``dpc``) points at it, so it
runs again when the handler returns.

DMA (``0x1F00_1000``)
~~~~~~~~~~~~~~~~~~~~~

A descriptor is staged in per-core registers and pushed with a read of
``PUSH``. A transfer copies ``COUNT2 x COUNT1`` rows of ``LENGTH`` bytes.
Row ``(i, j)`` starts at ``SRC + i * SRC_STRIDE2 + j * SRC_STRIDE1`` and
goes to ``DST + i * DST_STRIDE2 + j * DST_STRIDE1``, with ``i`` the outer
index. A one-dimensional transfer has both counts equal to one.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - ``0x00``
     - ``SRC``
     - RW, per core
     - Source byte address.
   * - ``0x04``
     - ``DST``
     - RW, per core
     - Destination byte address.
   * - ``0x08``
     - ``LENGTH``
     - RW, per core
     - Bytes per row, 4 to 65532.
   * - ``0x0C``
     - ``SRC_STRIDE1``
     - RW, per core
     - Source stride of the inner dimension.
   * - ``0x10``
     - ``DST_STRIDE1``
     - RW, per core
     - Destination stride of the inner dimension.
   * - ``0x14``
     - ``COUNT1``
     - RW, per core
     - Rows of the inner dimension, 1 to 65535.
   * - ``0x18``
     - ``SRC_STRIDE2``
     - RW, per core
     - Source stride of the outer dimension.
   * - ``0x1C``
     - ``DST_STRIDE2``
     - RW, per core
     - Destination stride of the outer dimension.
   * - ``0x20``
     - ``COUNT2``
     - RW, per core
     - Repetitions of the outer dimension, 1 to 65535.
   * - ``0x24``
     - ``PUSH``
     - RO
     - Pushes the staged descriptor and returns its ID (0 to 7), or
       ``0xFFFF_FFFF`` if the queue is full and nothing was pushed.
   * - ``0x28``
     - ``STATUS``
     - RO
     - ``[3:0]`` descriptors queued or active, ``[8]`` busy.
   * - ``0x2C``
     - ``ABORT``
     - WO
     - Writing 1 aborts the active and every queued descriptor.
   * - ``0x40 + 4d``
     - ``DESC_STATUS[d]``
     - RO
     - Status of descriptor ID ``d``: 0 pending, 1 done, 2 error,
       3 aborted. A push of ID ``d`` sets it to pending.

Addresses, strides and lengths must be multiples of four, and each count at
least one. Otherwise the descriptor completes at once with error and moves
no data. Strides are signed two's complement.

A descriptor completes after the write response of its last burst, with
status done. An error response to any of its reads or writes completes it
with error, no further burst of it is issued, and the bytes it had already
written stay written. An abort stops issuing new bursts, waits for the
bursts in flight, and completes the active and queued descriptors as
aborted. Every completion sets the DMA event in the event unit. Descriptors
complete in push order.

Instruction cache control (``0x1F00_2000``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - ``0x00``
     - ``FLUSH``
     - WO
     - Writing any value invalidates the shared cache and every L0, as
       ``fence.i`` does for its own hart.
   * - ``0x04``
     - ``MISSES``
     - RO
     - Shared-cache misses since reset.

Memory ordering
---------------

Each hart's scalar and vector memory accesses take effect in program order
as seen by that hart. Accesses of different harts and of the DMA to one
word are ordered only by the shared memory's bank: the one granted first
takes effect first, and the order of two requests granted in the same
cycle is free. Software orders them with FENCE, barriers, AMOs and DMA
completions.

.. list-table:: Requests that meet on one resource
   :header-rows: 1

   * - Case
     - Outcome
   * - Two masters access one bank in one cycle
     - Round-robin grant per bank. The loser retries the next cycle. The
       order is free.
   * - An AMO or SC and a DMA write to one word
     - Both are atomic. The result is that of one of the two serial orders.
   * - A write by any master to a word reserved by LR
     - Clears every reservation of that word, including the writer's own.
   * - A hart's store, store, load to one DRAM or remote word
     - The load returns the second store's data. DRAM accesses that
       overlap an outstanding write, and writes that overlap an
       outstanding read, wait in the AXI bridge.
   * - A vector store then an overlapping vector load of one hart
     - The load sees the store's data.
   * - An ordered indexed store (``vsoxei``) with equal indices
     - The element with the higher index is written last.
   * - An unordered indexed store (``vsuxei``) with equal indices
     - One of the elements remains. Which one is free.
   * - A remote store followed by a barrier arrival without FENCE
     - Free. A FENCE before the arrival makes the store visible first.
   * - Two cores issue ``PUSH`` in one cycle
     - Both are queued in a free order. Each gets its own ID.

Scalar core
-----------

Each core implements RV32IMC, Zicsr and Zifencei, with machine and user
modes, and the vector subset below. AMOs, LR and SC (the A extension's
encodings) are executed by the shared memory. The core has four PMP
regions (``pmpcfg0``, ``pmpaddr0`` to ``pmpaddr3``, with OFF, TOR, NA4,
NAPOT and lock). ``mtvec`` supports direct mode only.

Interrupts are the machine external interrupt (``mip.MEIP``), driven by
``EVT_STATUS & EVT_IRQ_MASK``, and local interrupt 16 (``mip`` bit 16),
set when a posted store of the hart fails and cleared by writing
``mip`` bit 16. The ``mcause`` value of local interrupt 16 is
``0x8000_0010``.

Stores to L2, DRAM and remote shared memory are posted. The hart goes on
at once and a failure is reported through local interrupt 16 with no
``mtval``. Loads from them block until their response, and an error
response is a precise load access fault. FENCE waits until every posted
store and vector memory access of the hart has completed.

Performance counters: ``mcycle``, ``minstret`` and ``mhpmcounter3`` to
``mhpmcounter8`` count shared-cache misses, L0 misses, shared-memory
conflict stall cycles, vector instructions issued, vector stall cycles and
cycles asleep, in that order. They do not advance while the core's clock
is gated, except ``mhpmcounter8``, which counts sleep requests.

Vector instructions
-------------------

``VLEN`` is 64 bits per lane (256 bits in the large build, 128 in the
small one) and ``ELEN`` is 32. The implemented subset of the RISC-V vector
extension is:

* ``vsetvli``, ``vsetivli``, ``vsetvl`` with SEW 8, 16 and 32 and LMUL 1,
  2, 4 and 8; any other ``vtype`` sets ``vill``;
* unit-stride, strided and indexed (ordered and unordered) loads and
  stores with EEW 8, 16 and 32, and ``vlm.v``/``vsm.v``;
* ``vadd``, ``vsub``, ``vrsub``, ``vand``, ``vor``, ``vxor``, ``vsll``,
  ``vsrl``, ``vsra``, ``vmin``, ``vminu``, ``vmax``, ``vmaxu``,
  ``vmerge``, ``vmv.v.v``/``.v.x``/``.v.i``, in their ``.vv``, ``.vx``
  and ``.vi`` forms where RVV defines them;
* compares ``vmseq``, ``vmsne``, ``vmslt``, ``vmsltu``, ``vmsle``,
  ``vmsleu``, ``vmsgt``, ``vmsgtu``;
* ``vmul``, ``vmulh``, ``vmulhu``, ``vmacc``;
* reductions ``vredsum``, ``vredmax``, ``vredmaxu``, ``vredmin``,
  ``vredminu``, ``vredand``, ``vredor``, ``vredxor``, and the widening
  ``vwredsum`` and ``vwredsumu``;
* mask logic ``vmand``, ``vmnand``, ``vmandn``, ``vmor``, ``vmnor``,
  ``vmorn``, ``vmxor``, ``vmxnor``, and ``vcpop.m``, ``vfirst.m``;
* ``vmv.x.s`` and ``vmv.s.x``.

Any other vector encoding raises an illegal-instruction exception in the
core, as does an instruction whose register groups are misaligned for
LMUL or overlap in a way RVV reserves. Tail and masked-off elements are
left undisturbed, whatever ``vta`` and ``vma`` say.

A vector memory access that can fault is executed serially. The first
faulting element stops it: elements before it are written, none after it,
``vstart`` holds its index, ``mtval`` holds its address, and ``mcause`` is
a load or store access fault, or a misaligned fault for an element that is
not naturally aligned. An error response counts as a fault of its element.

Custom-0 instructions
~~~~~~~~~~~~~~~~~~~~~

The custom instructions use major opcode ``0001011`` with the fields of
OP-V.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 31:26
     - ``funct6``, the operation
   * - 25
     - ``vm``, 0 for masked by ``v0``
   * - 24:20
     - ``vs2``
   * - 19:15
     - ``vs1`` or ``rs1``
   * - 14:12
     - ``funct3``: ``000`` for ``.vv``, ``100`` for ``.vx``, ``010`` for
       unary
   * - 11:7
     - ``vd``

.. list-table::
   :header-rows: 1

   * - funct6
     - Mnemonic
     - SEW
     - Operation on element ``i``
   * - ``000000``
     - ``vdot4.vv``, ``vdot4.vx``
     - 32
     - ``vd[i] += sum over bytes b of int8(vs2[i].b) * int8(vs1[i].b)``
       (or of ``rs1``), wrapping at 32 bits.
   * - ``000001``
     - ``vdot4u.vv``, ``vdot4u.vx``
     - 32
     - As ``vdot4`` with unsigned bytes.
   * - ``000010``
     - ``vrequant.vx``
     - 32
     - ``p = vs2[i] * int16(rs1[15:0])`` exactly (48 bits),
       ``s = rs1[20:16]``, ``r = (p + (s ? 2^(s-1) : 0)) >>> s``, then
       saturated to int8 if ``rs1[21] = 0`` or to int16 if ``rs1[21] = 1``
       and sign-extended to 32 bits.
   * - ``010000``
     - ``vexp.vx``
     - 16
     - Exponential of ``vs2[i] - x[rs1]``. See the non-linear unit.
   * - ``010001``
     - ``vrecmul.vx``
     - 16
     - ``vs2[i]`` times the reciprocal of the 32-bit ``x[rs1]``.
   * - ``010010``
     - ``vrsqrt.v``
     - 32
     - Inverse square root of ``vs2[i]``.
   * - ``010011``
     - ``vrsqrtmul.vx``
     - see NLU
     - ``vs2[i]`` times the inverse square root of ``x[rs1]``.
   * - ``010100``
     - ``vgelu.v``
     - 16
     - GELU of ``vs2[i]``.

A custom instruction executed with another SEW than its table entry raises
an illegal-instruction exception.

Mesh packets
------------

Routers exchange 128-bit flits. A link carries one flit per cycle with its
virtual network, VC, head and tail flags, and returns one credit bit per VC
per cycle. Requests and responses ride separate virtual networks, each with
two VCs. VC 0 carries multi-flit packets (DMA and instruction-cache
bursts) and VC 1 single-flit packets (word accesses). A packet holds its VC
on every hop from head to tail. Routing is XY, X first. The memory tile is
attached to the west port of router (0,0).

.. list-table:: Head flit
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 127:107
     - reserved
     - Zero.
   * - 106:102
     - ``dst``
     - ``x[1:0]``, ``y[1:0]``, endpoint (0 cluster, 1 memory tile).
   * - 101:97
     - ``src``
     - As ``dst``.
   * - 96:94
     - ``requester``
     - 0 instruction cache, 1 DMA, 2 core, 3 vector unit, 4 debug.
   * - 93:92
     - ``unit``
     - Core index for requesters 2 and 3.
   * - 91
     - ``epoch``
     - Requester's epoch, returned in the response.
   * - 90:83
     - ``tag``
     - Requester's tag, returned in the response.
   * - 82:80
     - ``msg``
     - 0 read, 1 write, 2 AMO, 3 read response, 4 write response,
       5 error response.
   * - 79:76
     - ``amo``
     - AMO operation as in the shared-memory request.
   * - 75:72
     - ``beats_m1``
     - Data beats minus one (bursts).
   * - 71:68
     - ``first_mask``
     - Word enables of the first beat (bursts), or byte enables (words).
   * - 67:64
     - ``last_mask``
     - Word enables of the last beat (bursts).
   * - 63:32
     - ``addr``
     - Byte address.
   * - 31:0
     - ``data``
     - Data of a single-word packet.

The packed head flit type ``head_flit_t`` in the RTL package is the
normative bit layout. A single-word request or response carries its data
in the head flit. A burst write request and a burst read response carry
one data flit per beat after the head.

Reset
-----

The block reset ``i_rst_n`` resets everything. Each cluster also has a
cluster reset, which covers everything in the cluster except its network
interface, the doorbell and Q-channel state of its event unit, and its
router. The cluster reset is asserted by the block reset, by the debug
module's ``ndmreset`` and while the cluster's Q-channel is stopped. Shared
memory, L2 and cache contents are not reset.

While a cluster is in reset, its network interface answers every request
that reaches it with an error response, finishes every packet it had
started, and discards responses to requests made before the reset. The
cluster reset is held until every such response has arrived, so no
response to an earlier request can be taken for a later one. When a
cluster leaves reset, each core whose ``FETCH_EN`` bit is set fetches from
``BOOT_ADDR``.

No port accepts a transfer while the logic behind it is in reset. The APB
slave answers every access during the block reset with ``o_pready`` low.

Power
-----

Clocks of idle units are gated. A unit's clock is enabled only while it
has work or a request is waiting at its input, and a gated unit accepts no
transfer. Gating is invisible to software, except that the activity
counters count enabled cycles of their units.

The Q-channel follows the AMBA low-power interface. When ``QREQn`` falls
the cluster answers with ``QDENY`` at once if any core is awake, the DMA
has a queued descriptor, an event is pending for a sleeping core, or
``POWER_REQ`` is set. Otherwise it waits until the DMA, the network
interface, every outstanding remote load and every vector queue, pipe and
load-store unit of the cluster have drained, then asserts the cluster
reset, gates its clocks and drives ``QACCEPTn`` low. A wake cause
(event, enabled interrupt or debug halt request) that arrives during the
drain turns the answer into a deny. When ``QREQn`` rises again the clocks
are enabled, the cluster reset is released and the cores boot.
