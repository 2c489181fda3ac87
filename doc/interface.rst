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
   * - Mesh (``MESH_Y`` x ``MESH_X``)
     - 2x2
     - 1x2
   * - Clusters (``CLUSTERS``)
     - 4
     - 2
   * - Cores per cluster (``CORES``)
     - 4
     - 2
   * - Lanes per core, VLEN (``LANES``)
     - 4 (256 bits)
     - 2 (128 bits)
   * - Shared memory per cluster (``BANKS`` x ``BANK_WORDS`` words)
     - 128 KiB in 32 banks
     - 32 KiB in 16 banks
   * - L2 (``L2_BYTES``)
     - 512 KiB
     - 128 KiB
   * - Instruction cache per cluster
     - 8 KiB, two-way
     - 8 KiB, two-way

Each size is a parameter of ``fm_top`` whose default follows ``SMALL``, and
an elaboration check rejects a set the RTL does not support. Only the two
builds above are the product. The netlist reset check also synthesizes one
reduced set, given in the section Netlist checks of Top-level verification.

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
the DRAM controller may complete them in any order. The memory tile still
returns read data to the requesters in the order in which it admitted the
reads, so one slow DRAM read delays the DRAM read responses of every
requester admitted after it. Write responses are returned as they arrive.
``SLVERR`` and ``DECERR`` are both reported to the requester as an error
response.

The DRAM controller must be reset with the block by ``i_rst_n``. As AXI4
requires of a subordinate, it then drives ``bvalid`` and ``rvalid`` low during
the reset and answers no request made before it, so the tied-high ``bready``
and ``rready`` complete no transfer in reset.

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
     - Q-channel QACTIVE. It is high while the cluster's ``POWER_REQ`` bit
       is set, while its ``DOORBELL`` register is nonzero, and while a mesh
       request waits at its network interface during a cluster reset
       (after a Q-channel accept, for example). It is registered and
       follows these causes one cycle later.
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
     - Address of the first instruction of a hart. A hart takes the value
       when it starts, that is when its ``FETCH_EN`` bit is set while its
       cluster is out of reset, or when its cluster leaves reset with the
       bit set. A value written before the ``FETCH_EN`` write therefore
       counts, however long ago the cluster left reset. Bits 1:0 read as
       zero.
   * - ``0x014``
     - ``FETCH_EN``
     - RW
     - 0
     - One bit per hart. A hart leaves reset and fetches only while its bit
       is set. Clearing a bit has no effect on a running hart. Bits of harts
       that the build does not have read as zero.
   * - ``0x018``
     - ``POWER_REQ``
     - RW
     - 0
     - One bit per cluster. A set bit drives the cluster's QACTIVE high and
       makes the cluster deny every Q-channel request. Bits of clusters that
       the build does not have read as zero.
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
     - Interrupt enable of cluster ``c``, all 32 bits.
   * - ``0x080``
     - ``QSTATE``
     - RO
     - 0
     - Two bits per cluster, decoded from its Q-channel ports: 3 (denied)
       while QDENY is high, otherwise 2 (stopped) while QACCEPTn is low,
       otherwise 1 (request pending) while QREQn is low, otherwise 0 (run).
   * - ``0x400 + 4n``
     - ``DMI[n]``
     - RW
     - --
     - Debug module interface register ``n`` (``n`` = 0 to 127). See the
       debug module below. Each access takes one wait state.

An access to an offset that is not listed, a write to a read-only
register, and an access to a cluster index that the build does not have
are ignored and answered with PSLVERR. When a cluster sets an interrupt
status bit in the same cycle as the host clears it, the bit stays set.

Debug module
------------

The debug module follows the RISC-V External Debug Support specification,
version 0.13.2. It serves every hart of the block, reaches the cores through
their debug ports and the memory through the memory tile's system bus port.
The host reaches its registers through the ``DMI[n]`` window of the host
registers. Harts are numbered as in ``mhartid`` (cluster times cores per
cluster plus core).

Every access to the DMI window takes exactly one wait state, so a DMI access
is a setup cycle and two access cycles. The one exception is a write with a
strobe clear, which is answered with PSLVERR at once and never reaches the
debug module. The debug module is reset by ``i_rst_n`` only, and
``ndmreset`` does not reset it.

Registers
~~~~~~~~~

Only the registers below are implemented. Every other DMI register
(``data1`` and up, ``abstractauto``, ``progbuf``, ``authdata``,
``sbaddress1`` to ``sbaddress3``, ``sbdata1`` to ``sbdata3``, ``haltsum1``
and up) reads as zero and ignores writes. ``command`` is write-only and reads
as zero.

.. list-table::
   :header-rows: 1

   * - DMI
     - APB offset
     - Register
     - Implemented fields
   * - ``0x04``
     - ``0x410``
     - ``data0``
     - All 32 bits.
   * - ``0x10``
     - ``0x440``
     - ``dmcontrol``
     - ``haltreq`` (write-only), ``resumereq`` (write-only),
       ``ackhavereset`` (write-only), ``hartsello``, ``ndmreset``,
       ``dmactive``. ``hasel``, ``hartselhi``, ``hartreset``,
       ``setresethaltreq`` and ``clrresethaltreq`` read as zero and ignore
       writes.
   * - ``0x11``
     - ``0x444``
     - ``dmstatus``
     - ``version`` = 2, ``authenticated`` = 1, ``impebreak`` = 0,
       ``hasresethaltreq`` = 0, and the all/any pairs of ``halted``,
       ``running``, ``unavail``, ``nonexistent``, ``resumeack`` and
       ``havereset`` for the selected hart (both bits of a pair are always
       equal).
   * - ``0x12``
     - ``0x448``
     - ``hartinfo``
     - Zero. There are no memory-mapped data registers.
   * - ``0x16``
     - ``0x458``
     - ``abstractcs``
     - ``progbufsize`` = 0, ``busy``, ``cmderr`` (write 1 to clear),
       ``datacount`` = 1.
   * - ``0x17``
     - ``0x45C``
     - ``command``
     - Access register only.
   * - ``0x38``
     - ``0x4E0``
     - ``sbcs``
     - ``sbversion`` = 1, ``sbbusyerror`` (write 1 to clear), ``sbbusy``,
       ``sbreadonaddr``, ``sbaccess`` (reset 2), ``sbautoincrement``,
       ``sbreadondata``, ``sberror`` (write 1 to clear), ``sbasize`` = 32,
       ``sbaccess32`` = 1, the other size bits 0.
   * - ``0x39``
     - ``0x4E4``
     - ``sbaddress0``
     - All 32 bits.
   * - ``0x3C``
     - ``0x4F0``
     - ``sbdata0``
     - All 32 bits.
   * - ``0x40``
     - ``0x500``
     - ``haltsum0``
     - Bit ``h`` is set while hart ``h`` is halted.

``hartsello`` keeps the low ``log2(harts) + 1`` bits (5 in the large build,
3 in the small build). A debugger that writes all ones reads back the width,
and every hart number from the number of harts up reads as nonexistent.

While ``dmactive`` is 0 only ``dmactive`` can be written. Clearing it resets
every register to its reset value and drops every halt and resume request,
and it is ignored by the harts, so a halted hart stays halted. ``havereset``
is not affected. A write that clears ``dmactive`` changes no other field.

Run control
~~~~~~~~~~~

A hart is unavailable while its core is in reset (its cluster stopped by
its Q-channel, held by ``ndmreset``, or still in the reset hold of its
network interface), with the core's timing in the reset section. Every hart
reads as unavailable while ``ndmreset`` is set. An
unavailable hart reads as neither halted nor running. A hart that is
neither unavailable nor halted reads as running, including a hart whose
``FETCH_EN`` bit is clear.

``haltreq`` sets or clears the halt request of the selected hart, and the
request stays asserted until a write clears it. A hart that leaves reset with
its halt request asserted halts before its first fetch, with ``dpc`` equal to
``BOOT_ADDR``. A halt request to an unavailable hart therefore takes effect
when its cluster leaves reset. This gives a halt-on-reset sequence: set
``haltreq``, set and clear ``ndmreset`` with ``haltreq`` still set in both
writes, then wait for ``allhalted``. Every ``dmcontrol`` write with
``dmactive`` set copies its ``haltreq`` bit into the halt request of the
selected hart, so a write with the bit clear drops the request.

A hart halts only after every vector instruction older than the one at
``dpc`` has finished, so their register writes and stores are done when
``halted`` reads 1.

``resumereq`` with ``haltreq`` clear in the same write clears ``resumeack``
of the selected hart and resumes it once. ``resumeack`` is set as soon as the
hart is seen running. A hart that is already running when the request is
written is acknowledged at once. A request to an unavailable hart is dropped
and leaves ``resumeack`` clear. With ``dcsr.step`` set, the hart executes
one instruction and halts again.

``havereset`` is set for every hart by the block reset and while the hart is
unavailable. ``ackhavereset`` clears it for the selected hart.

Abstract commands
~~~~~~~~~~~~~~~~~

Only access register commands with ``aarsize`` = 2 are supported. Registers
``0x1000`` to ``0x101F`` are the GPRs and ``0x0000`` to ``0x0FFF`` the CSRs.
The command is checked in this order:

.. list-table::
   :header-rows: 1

   * - Condition
     - Result
   * - ``busy`` is set
     - ``cmderr`` = 1 (busy), the command is ignored.
   * - ``cmderr`` is not 0
     - The command is ignored.
   * - ``cmdtype`` is not 0, ``aarpostincrement`` or ``postexec`` is set, or
       ``transfer`` is set with ``aarsize`` other than 2
     - ``cmderr`` = 2 (not supported).
   * - The selected hart is not halted (running, unavailable, nonexistent, or
       with a resume request still pending)
     - ``cmderr`` = 4 (halt/resume).
   * - ``transfer`` is 0
     - Nothing is done, no error.
   * - The core reports an error (a register it does not have, a write to a
       read-only CSR)
     - ``cmderr`` = 3 (exception). ``data0`` is unchanged.
   * - The hart becomes unavailable before it answers
     - ``cmderr`` = 4. The command is abandoned.

A command is busy from its write until the core answers. A read writes the
value into ``data0``. While busy, a write to ``command``, ``abstractcs``,
``abstractauto`` or ``data0`` and a read of ``data0`` set ``cmderr`` to 1 if
it is 0, and have no other effect. ``cmderr`` keeps its first error until
written with ones.

The DMI request of an access to the ``DMI[n]`` window is made in its first
access cycle. Every command ends at most 2 cycles after its own DMI request,
whether the core answers it or the debug module refuses it by itself. By
then ``busy`` has fallen, ``data0`` holds a read value and ``cmderr`` holds
the outcome. The next DMI request comes at least 3 cycles after the
command's, because an APB access takes a setup and two access cycles, so
every access finds the previous command finished. ``busy`` therefore never
reads as 1 through the APB, and ``cmderr`` 1 cannot be reached from the
ports. Nor can a hart become unavailable while it owes an answer, because
``ndmreset`` needs a DMI write of its own and a cluster with a halted hart
denies every Q-channel request.

System bus access
~~~~~~~~~~~~~~~~~

One 32-bit access is in flight at a time. An access starts when no error is
recorded (``sberror`` = 0 and ``sbbusyerror`` = 0) and:

* ``sbaddress0`` is written with ``sbreadonaddr`` set (read at the new
  address),
* ``sbdata0`` is written (write of the new data to ``sbaddress0``),
* ``sbdata0`` is read with ``sbreadondata`` set (the read returns the old
  value and starts a read of ``sbaddress0``).

A write of ``sbaddress0`` or ``sbdata0`` or a read of ``sbdata0`` while
``sbbusy`` is set sets ``sbbusyerror`` and has no other effect. With
``sbautoincrement`` set, ``sbaddress0`` advances by 4 after every access
that succeeds.

.. list-table:: sberror
   :header-rows: 1

   * - Value
     - Cause
   * - 2
     - The access got an error response (unmapped address, stopped cluster,
       AXI ``SLVERR`` or ``DECERR``). ``sbaddress0`` does not advance.
   * - 3
     - The address is not a multiple of 4. Nothing goes to the bus.
   * - 4
     - ``sbaccess`` is not 2. Nothing goes to the bus. This takes
       precedence over 3.

System bus accesses are not affected by ``ndmreset``. An access that is in
flight when ``dmactive`` is cleared still completes on the bus, ``sbbusy``
stays set until it does, and its result is dropped.

Cluster peripheral registers
----------------------------

The peripheral window at ``0x1F00_0000`` is private to each cluster. Every
register is 32 bits. Registers marked per core are banked, so each core
sees its own copy at the same address. In all three blocks below, reads of
write-only registers return zero and writes to read-only registers are
ignored. Only an unmapped offset is answered with an error.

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
     - Events that complete a wait load. Bits 31:12 read as zero. Reset 0.
   * - ``0x014``
     - ``EVT_STATUS``
     - RO/W1C, per core
     - Sticky event status. Reset 0.
   * - ``0x018``
     - ``EVT_IRQ_MASK``
     - RW, per core
     - Events that raise the core's machine external interrupt. Bits 31:12
       read as zero. Reset 0.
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
     - Participant cores of barrier ``b`` (``b`` = 0 to 7), one bit per
       core. Bits of cores that the build does not have read as zero.
       Reset 0.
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
     - Doorbell bits set by the host. Reset 0 by the block reset only.
   * - ``0x100 + 4u``
     - ``ACTIVITY[u]``
     - RO
     - Enabled-cycle counter of unit ``u``: cores 0 to 3, vector units 4
       to 7, DMA 8, instruction cache 9, shared memory 10. Units that the
       build does not have read zero. Reset 0 by the cluster reset.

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
       nonzero and by every host write that sets a bit.
   * - 10
     - Software event.
   * - 11
     - A posted store of this core failed.

An event that arrives in the same cycle as a write that clears its
``EVT_STATUS`` bit leaves the bit set. A ``DOORBELL`` bit that the host sets
in the cycle in which a core clears it also stays set.

A barrier releases in the cycle in which its last participant arrives. A
core that arrives twice before the release counts once, and an arrival of a
core that is not a participant is ignored. Writing ``BAR_MASK[b]`` clears
the arrivals of barrier ``b``.

A wait load to ``EVT_WAIT`` is answered as soon as
``EVT_STATUS & EVT_MASK`` is nonzero, without clearing anything. While it
waits, the core counts as asleep. The load completes one cycle after the
condition becomes true. If the core has a pending enabled
interrupt or a debug halt request, the wait load is cancelled: it completes
with no architectural effect and ``mepc`` (or ``dpc``) points at it, so it
runs again when the handler returns.

DMA (``0x1F00_1000``)
~~~~~~~~~~~~~~~~~~~~~

A descriptor is staged in per-core registers and pushed with a read of
``PUSH``. The staging registers are not reset. A transfer copies
``COUNT2 x COUNT1`` rows of ``LENGTH`` bytes. Row ``(i, j)`` starts at
``SRC + i * SRC_STRIDE2 + j * SRC_STRIDE1`` and goes to
``DST + i * DST_STRIDE2 + j * DST_STRIDE1``, with ``i`` the outer index.
A one-dimensional transfer has both counts equal to one.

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
       ``0xFFFF_FFFF`` if the queue is full or an abort is in progress and
       nothing was pushed.
   * - ``0x28``
     - ``STATUS``
     - RO
     - ``[3:0]`` descriptors queued or active, ``[8]`` busy (set while
       ``[3:0]`` is nonzero).
   * - ``0x2C``
     - ``ABORT``
     - WO
     - Writing 1 aborts the active and every queued descriptor.
   * - ``0x40 + 4d``
     - ``DESC_STATUS[d]``
     - RO
     - Status of descriptor ID ``d``: 0 pending, 1 done, 2 error,
       3 aborted. A push of ID ``d`` sets it to pending. Reset value 1.

Addresses, strides and lengths must be multiples of four, and ``LENGTH``,
``COUNT1`` and ``COUNT2`` must lie in the ranges of the table. Otherwise the
descriptor completes with error and moves no data.
It still completes in push order, after the descriptors queued before it.
Strides are signed two's complement. The bursts of a later descriptor may
run before an earlier descriptor completes, so software waits for a
completion before it pushes a descriptor that reads what an earlier one
writes.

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
   * - Requests of any master to the memory tile (L2 and DRAM)
     - The tile takes one request at a time, in turn from its word and its
       burst request queue. A DRAM request that waits in the AXI bridge
       holds every other request to the tile until the bridge admits it,
       whatever its master or target, so L2 accesses and instruction
       refills of every cluster wait too. An access that overlaps an
       outstanding write, or a write that overlaps an outstanding read,
       waits until that response has arrived. Any DRAM request also waits
       while all 16 IDs of its kind are in use or the AXI port holds off
       its address or write data. For example, a DMA that writes one DRAM
       block twice holds the L2 loads of other clusters for the whole
       latency of the first write.
   * - A vector store then an overlapping vector load of one hart
     - The load sees the store's data.
   * - A vector load then an overlapping vector store of one hart
     - The load returns the data from before the store.
   * - Two vector memory instructions of one hart that touch different
       words
     - Their requests can interleave on the lane ports in any order.
   * - An ordered indexed store (``vsoxei``) with equal indices
     - The element with the higher index is written last.
   * - An unordered indexed store (``vsuxei``) with equal indices
     - One of the elements remains. Which one is free.
   * - Elements of one unit-stride or strided store that write the same
       byte (a zero stride, for example)
     - One of the elements remains. Which one is free.
   * - A remote store followed by a barrier arrival without FENCE
     - Free. A FENCE before the arrival makes the store visible first.
   * - Two cores issue ``PUSH`` in one cycle
     - Both are queued in a free order. Each gets its own ID.

Scalar core
-----------

Each core implements RV32IMAC, Zicsr and Zifencei, with machine and user
modes, and the vector subset below. AMOs, LR and SC are executed by the
shared memory, so they are limited as the address map says. ``misa`` reads
``0x4010_1105`` (RV32 with A, C, I, M and U). Its V bit is clear, because
the vector subset is not the V extension. The core has four PMP
regions (``pmpcfg0``, ``pmpaddr0`` to ``pmpaddr3``, with OFF, TOR, NA4,
NAPOT and lock). ``mtvec`` supports direct mode only.

The core has the CSRs below. Any other CSR number (``time``, ``timeh``,
``menvcfg``, ``mseccfg`` and ``tselect`` among them) raises an
illegal-instruction exception.

.. list-table:: CSRs
   :header-rows: 1

   * - CSRs
     - Notes
   * - ``mstatus``, ``misa``, ``mie``, ``mtvec``, ``mcounteren``,
       ``mcountinhibit``, ``mscratch``, ``mepc``, ``mcause``, ``mtval``,
       ``mip``
     - Machine mode, as this section describes.
   * - ``mvendorid``, ``marchid``, ``mimpid``, ``mconfigptr``
     - Read-only, read as zero.
   * - ``mhartid``
     - Read-only, the hart ID.
   * - ``pmpcfg0``, ``pmpaddr0`` to ``pmpaddr3``
     - The four PMP regions.
   * - ``mcycle``, ``minstret``, ``mhpmcounter3`` to ``mhpmcounter8`` and
       their upper halves
     - Performance counters, described below.
   * - ``cycle``, ``instret``, ``hpmcounter3`` to ``hpmcounter31`` and
       their upper halves
     - Read-only copies of the machine counters, for user mode as
       ``mcounteren`` allows.
   * - ``vstart``, ``vxsat``, ``vxrm``, ``vcsr``, ``vl``, ``vtype``,
       ``vlenb``
     - Vector CSRs.
   * - ``dcsr``, ``dpc``
     - Reached only by abstract commands of the debug module.
   * - ``mstatush``, ``pmpcfg1`` to ``pmpcfg3``, ``pmpaddr4`` to
       ``pmpaddr15``, ``mhpmevent3`` to ``mhpmevent31``, ``mhpmcounter9``
       to ``mhpmcounter31`` and their upper halves
     - Read as zero. Writes are ignored.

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

A core's scalar loads and stores leave it from a register. An access whose
address is computed in cycle ``e`` (execute) is offered to the cluster in
``e + 2``, and a local shared-memory access accepted in that cycle returns
its data in ``e + 4``, two cycles after acceptance. The figures below hold
for the local shared memory when every request is accepted in its first
cycle and the instructions come from the L0 cache. Each cycle that a
request waits for its bank delays its data, and the instructions that wait
for them, by one cycle. ``make test-core`` measures every row
(``load_use_rate`` and ``port_hold``).

.. list-table:: Local load and store timing
   :header-rows: 1

   * - Sequence
     - Cycles
   * - A load and an instruction that reads its destination, from the
       execute of the load to the execute of the user
     - 5 (4 stall cycles when the user follows the load directly)
   * - Independent instructions between a load and its user that hide the
       load
     - 4
   * - A chain of loads in which each load's base is the previous load's
       destination (``lw a2, 0(a0)``, ``lw a0, 0(a2)``, ...)
     - 5 per load
   * - The same chain with each load overwriting its own base
       (``lw a0, 0(a0)``)
     - 6 per load
   * - Independent loads to distinct destinations, or stores
     - 1 per load or store
   * - A load whose request waits 1 cycle for its grant, followed by
       instructions that do not read its destination
     - 0 lost
   * - The same load waiting 2 cycles
     - 2 lost

A blocking access (a load from L2, DRAM or another cluster, and any
peripheral access) is also offered in ``e + 2`` and retires in the cycle
its response arrives.

The following follow ordinary RISC-V practice and are listed because
tests depend on them:

* ``mtval`` holds the instruction bits on an illegal-instruction
  exception, the faulting address on an access or misaligned fault, the
  address of the instruction on a breakpoint, and zero otherwise.
* ``mstatus.VS`` is implemented and reset to Off. While it is Off, vector
  instructions and vector CSRs raise an illegal-instruction exception.
  Any vector instruction or vector CSR write sets it to Dirty, and
  ``mstatus.SD`` follows it.
* WFI in user mode is legal while ``mstatus.TW`` is 0 and illegal while it
  is 1.
* ``mip`` bit 16 can be cleared by software but not set. A posted store
  that fails in the same cycle as a write that clears the bit leaves it
  set, so no failure is lost.
* Only bits 11 and 16 of ``mie`` can be written. Its other bits read zero.
* Local interrupt 16 has priority over the machine external interrupt.
* A pending enabled interrupt, which cancels a wait load, is one that
  would be taken: its ``mie`` bit is set and, in machine mode,
  ``mstatus.MIE`` is set.
* Misaligned scalar loads and stores raise a misaligned exception. They
  are never split.
* ``jalr`` clears bit 0 of its target, so with C implemented no
  instruction-misaligned exception can occur.
* A core that is not a participant of a barrier and writes its
  ``BAR_ARRIVE`` has no effect.
* DMA descriptor IDs are handed out as the push count modulo 8.
* A vector element in the peripheral window raises an access fault.

Performance counters: ``mcycle``, ``minstret`` and ``mhpmcounter3`` to
``mhpmcounter8`` count shared-cache misses, L0 misses, data-port wait
cycles (a scalar request offered and not accepted), vector instructions
issued, vector stall cycles and sleep requests (WFI and wait loads), in that
order. A data-port wait cycle is added to ``mhpmcounter5`` one cycle after
it occurs, so a read of the counter does not yet see a wait in the cycle
just before it. ``mcycle`` and
``minstret`` are 64 bits wide. The event counters are 32 bits wide and
their upper halves read zero. ``mcountinhibit`` implements bits 0 and 2 to
8. A write to ``mcountinhibit`` takes effect from the next instruction, so
the writing instruction is still counted under the old setting. Counters do
not advance while the core's clock is gated. ``mcounteren`` implements the
same bits and resets to zero. In user mode a read of ``cycle``, ``instret``
or ``hpmcounter3`` to ``hpmcounter8`` (or of their upper halves) whose bit
in ``mcounteren`` is clear raises an illegal-instruction exception.

Vector instructions
-------------------

``VLEN`` is 64 bits per lane (256 bits in the large build, 128 in the
small one) and ``ELEN`` is 32. The implemented subset of the RISC-V vector
extension is:

* ``vsetvli``, ``vsetivli``, ``vsetvl`` with SEW 8, 16 and 32 and LMUL 1,
  2, 4 and 8, which set ``vl`` to min(AVL, VLMAX), with the current ``vl``
  as AVL when ``rs1`` and ``rd`` are both ``x0``; any other ``vtype`` sets
  ``vill``;
* unit-stride, strided and indexed (ordered and unordered) loads and
  stores with EEW 8, 16 and 32, and ``vlm.v``/``vsm.v``; an access whose
  EEW/SEW ratio gives an EMUL below 1 executes as RVV specifies;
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
LMUL or overlap in a way RVV reserves. This includes every floating-point
instruction of RVV (the OPFVV and OPFVF encodings, ``funct3`` ``001`` and
``101`` of OP-V). Floating-point arithmetic is done only by the custom-0
instructions in Floating-point instructions below. Tail and masked-off
elements are left undisturbed, whatever ``vta`` and ``vma`` say.

A vector memory access that can fault is executed serially. The first
faulting element stops it: elements before it are written, none after it,
``vstart`` holds its index, ``mtval`` holds its address, and ``mcause`` is
a load or store access fault, or a misaligned fault for an element that is
not naturally aligned. An error response counts as a fault of its element.

Vector memory timing
~~~~~~~~~~~~~~~~~~~~

A unit-stride or strided access that is not serialized is cut into batches
of one request per lane, and every lane of the local shared memory port can
send one request per cycle. A unit-stride access with ``vstart`` = 0 takes
``ceil((base mod 4 + bytes) / (4 x LANES))`` batches, where ``bytes`` is
``vl`` times the element size (``ceil(vl / 8)`` for ``vlm.v`` and
``vsm.v``). A ``vle8.v`` with ``vl`` = 4 at a base with ``base mod 4`` = 2
thus takes one batch, and one with ``vl`` = 4 x ``LANES`` at the same base
takes two (check ``vlsu_batch_count``). A strided access takes
``ceil(vl / LANES)`` batches.

The table holds for accesses to the local shared memory when every bank
grants every request in the cycle it is made. A bank conflict delays the
lane that lost it, so the figures are then lower bounds. In the table, A is
an access and B the next vector memory access of the same hart, and both
are unmasked unless the row says otherwise.

.. list-table:: Vector memory timing
   :header-rows: 1

   * - Sequence
     - Cycles
     - Check in ``make test-vector``
   * - From the cycle the vector unit accepts an access, with no other
       memory access in the load-store unit, to its first request
     - 8, or 9 for a masked access, which reads ``v0`` in a cycle of its
       own
     - ``vlsu_first_request`` (unmasked)
   * - From the first to the last request of one access
     - one per batch, every lane with an active element requesting in
       every cycle
     - ``vlsu_load_rate``, ``vlsu_store_rate``, ``vlsu_strided_rate``,
       ``vlsu_strided_reverse_rate``, ``vlsu_strided16_rate``
   * - Between the last request of A and the first of B, when A and B are
       both loads or their word ranges are disjoint, B is waiting in the
       load-store unit when A's last batch is generated, the fourth access
       before B has completed by then, and the scoreboard does not hold
       B's first batch
     - 0
     - ``vlsu_load_gap``, ``vlsu_three_loads``, ``vlsu_short_load_run``
   * - From the last request of A to the first request of the fifth access
       after A
     - at least 9
     - ``vlsu_short_load_run``
   * - Between the last request of a masked A and the first of B
     - 2
     - ``vlsu_masked_gap``
   * - Between the last request of A and the first of a masked B
     - 6
     - ``vlsu_masked_entry_gap``
   * - Between the last grant of A and the first request of B, when one of
       them is a store and their word ranges overlap
     - 6
     - ``vlsu_overlap_gap``

The fourth row comes from the load-store unit holding at most five
accesses: the fifth access after A enters only once A has completed. Its
first request thus follows without a gap when the four accesses between
have at least 8 batches together, so a run of LMUL 1 loads (two batches
each) requests in every cycle. An unaligned unit-stride load as A writes
its last group in a cycle of its own after its last commit, which delays
the fifth access after it by that cycle.
Serialized accesses (indexed ones, remote ones and every one that can
fault) have no rate guarantee.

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
     - ``vs1`` or ``rs1``, zero for the unary instructions except
       ``vfcvt.v``, where it selects the conversion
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
     - 16
     - ``vs2[i]`` times the inverse square root of ``x[rs1]``.
   * - ``010100``
     - ``vgelu.v``
     - 16
     - GELU of ``vs2[i]``.

A custom instruction executed with another SEW than its table entry raises
an illegal-instruction exception. So does one whose ``funct3`` is not among
its forms in the table (``vdot4`` and ``vdot4u`` take ``.vv`` and ``.vx``,
``vrequant``, ``vexp``, ``vrecmul`` and ``vrsqrtmul`` take ``.vx`` only, and
``vrsqrt`` and ``vgelu`` are unary), a unary one with a nonzero ``vs1``
field, and an unlisted ``funct6``.

The floating-point custom instructions, ``funct6`` ``100000`` to ``110100``,
are given in the next section.

Floating-point instructions
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The floating-point instructions compute in FP32 on 32-bit elements. Weights
and activations are kept as BF16 or FP8 codes, packed two or four to a word
along the reduction dimension as the INT8 kernels pack their bytes. The dot
products multiply the narrow codes and accumulate in FP32, and ``vfcvt.v``
converts between FP32 and the narrow formats. Every instruction needs
SEW 32. Masking, tail elements and ``vstart`` follow the other element-wise
instructions, and the reductions follow the integer reductions.

The scalar core has no floating-point unit. A scalar floating-point operand
is the FP32 bit pattern in ``x[rs1]``. A ``.vx`` form reads all 32 bits of
``x[rs1]``, which the dot products take as two BF16 or four FP8 codes in the
same layout as a vector element. There is no rounding-mode CSR and there are
no exception flags. Like every vector instruction, these need ``mstatus.VS``
to be on, and they depend on nothing else in ``mstatus``.

Formats
^^^^^^^

.. list-table:: Floating-point formats
   :header-rows: 1

   * - Format
     - Sign, exponent, fraction bits
     - Bias
     - Largest finite value
     - Infinities
     - NaN codes
     - Canonical NaN
   * - FP32
     - 1, 8, 23
     - 127
     - (2 - 2^-23) x 2^127 (``0x7F7F_FFFF``)
     - ``0x7F80_0000``, ``0xFF80_0000``
     - exponent 255, fraction nonzero
     - ``0x7FC0_0000``
   * - BF16
     - 1, 8, 7
     - 127
     - (2 - 2^-7) x 2^127 (``0x7F7F``)
     - ``0x7F80``, ``0xFF80``
     - exponent 255, fraction nonzero
     - ``0x7FC0``
   * - E4M3
     - 1, 4, 3
     - 7
     - 448 (``0x7E``)
     - none
     - ``0x7F``, ``0xFF``
     - ``0x7F``
   * - E5M2
     - 1, 5, 2
     - 15
     - 57344 (``0x7B``)
     - ``0x7C``, ``0xFC``
     - ``0x7D`` to ``0x7F``, ``0xFD`` to ``0xFF``
     - ``0x7E``

BF16 is the upper half of FP32. E4M3 and E5M2 are the OCP 8-bit
floating-point formats (OFP8). E4M3 uses its top exponent for numbers as
well, so only ``S.1111.111`` is NaN and the largest value is
``S.1111.110``.

FP32 and BF16 subnormal inputs are read as zero of the same sign, by every
instruction (``vfmin``, ``vfmax``, the conversions and the reductions
included), and no instruction produces an FP32 or BF16 subnormal. FP8
subnormals are exact on input and are produced by the conversions. The
smallest positive FP8 values are 2^-9 in E4M3 and 2^-16 in E5M2 (code
``0x01``).

Rounding and special values
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every result, and each of the two steps of ``vfdot2``, is the exact result
of its operation rounded once, to nearest with ties to even. The NLU
instructions form their results by their own steps, given in Non-linear
unit. An FP32 or BF16 result is formed in three steps:

#. The exact value is rounded to 24 (FP32) or 8 (BF16) significant bits as
   if the exponent had no limit.
#. If the rounded magnitude is 2^128 or more, the result is an infinity
   with the sign of the exact value.
#. If the rounded magnitude is below 2^-126, the smallest normal, the
   result is a zero with the sign of the exact value. Otherwise it is the
   rounded value.

Tininess is thus judged after rounding, with an unbounded exponent. A value
that rounds up to 2^-126 is kept, and a value whose rounding stays below
2^-126 becomes zero even where IEEE 754 rounding at subnormal precision
would reach 2^-126. For example, ``vfmacc`` with ``vd[i]`` = 2^-126
(``0x0080_0000``), ``vs1[i]`` = 2^-100 (``0x0D80_0000``) and
``vs2[i]`` = -2^-51 (``0xA600_0000``) has the exact result
2^-126 - 2^-151. That lies halfway between 2^-126 - 2^-150 (odd) and
2^-126 (even), so it rounds to 2^-126 and the result is ``0x0080_0000``.
With ``vs2[i]`` = -2^-50 (``0xA680_0000``) the exact result
2^-126 - 2^-150 already has 24 significant bits, stays below 2^-126 and
gives +0, although IEEE 754 with subnormals gives ``0x0080_0000``. Likewise
``vfmul`` of 2^-63 and 2^-64 gives +0, where IEEE 754 gives the subnormal
``0x0040_0000``.

A NaN result is always the canonical NaN of its format. The result is NaN
when an operand is NaN (quiet or signaling), for zero times infinity, and
for a sum of +inf and -inf. ``vfmin``, ``vfmax`` and their reductions are
the exception. They follow RISC-V ``fmin.s`` and ``fmax.s`` on the
operands as read (subnormals as zero): -0 is below +0, a NaN and a number
give the number, and two NaNs give the canonical NaN. For example,
``vfmin`` of ``0x0000_0001`` and ``0x8000_0000`` gives ``0x8000_0000``,
and ``vfmax`` of ``0x7F80_0001`` and 2.0 gives 2.0.

A zero result takes its sign as IEEE 754 addition gives it under round to
nearest. A sum whose nonzero terms cancel exactly is +0, and a sum of zeros
is -0 only when every term is -0. A product with a zero operand is a zero
term whose sign is the exclusive OR of the operand signs. The terms are
``a`` and ``b`` for ``vfadd``, ``a`` and ``-b`` for ``vfsub``, the product
and the addend for ``vfmacc`` and for each step of ``vfdot2``, and
``vd[i]`` and the four products for ``vfdot4``. A nonzero exact result that
becomes zero keeps its own sign.

For example:

* ``vfadd`` of 1.0 and 2^-24 is a tie between 1.0 and 1 + 2^-23 and gives
  1.0 (``0x3F80_0000``), and 1.0 plus 3 x 2^-24 gives 1 + 2^-22
  (``0x3F80_0002``);
* ``vfmul`` of 2^127 and 2.0 gives +inf (``0x7F80_0000``), and of 0 and
  +inf the canonical NaN;
* ``vfadd`` of ``0x0000_0001`` and ``0x8000_0000`` gives +0, because the
  subnormal is read as +0, and ``vfsub`` of -0 and +0 gives -0.

Encoding
^^^^^^^^

The instructions use the custom-0 fields above. In the table, ``a`` is
``vs2[i]``, ``b`` is ``vs1[i]`` for ``.vv`` or ``x[rs1]`` for ``.vx``, and
``c`` is the old ``vd[i]``. The element-wise instructions and ``vfcvt.v``
run in the multiply pipe, the reductions in the reduction path of the ALU,
and the NLU instructions in the non-linear unit.

.. list-table:: Floating-point custom-0 instructions (SEW 32)
   :header-rows: 1

   * - funct6
     - Instruction
     - Forms (``funct3``)
     - Result element ``i``
   * - ``100000``
     - ``vfadd``
     - ``.vv`` (``000``), ``.vx`` (``100``)
     - ``a + b``
   * - ``100001``
     - ``vfsub``
     - ``.vv``, ``.vx``
     - ``a - b``
   * - ``100010``
     - ``vfmul``
     - ``.vv``, ``.vx``
     - ``a x b``
   * - ``100011``
     - ``vfmin``
     - ``.vv``, ``.vx``
     - ``fmin(a, b)``
   * - ``100100``
     - ``vfmax``
     - ``.vv``, ``.vx``
     - ``fmax(a, b)``
   * - ``100101``
     - ``vfmacc``
     - ``.vv``, ``.vx``
     - ``b x a + c``, rounded once
   * - ``100110``
     - ``vfdot2``
     - ``.vv``, ``.vx``
     - ``t = lo(a) x lo(b) + c``, rounded once to an FP32 result, then
       ``hi(a) x hi(b) + t``, rounded once (BF16 halves)
   * - ``100111``
     - ``vfdot4.e4m3``
     - ``.vv``, ``.vx``
     - ``c`` plus the four products of byte ``k`` of ``a`` and byte ``k``
       of ``b`` (E4M3), summed exactly and rounded once
   * - ``101000``
     - ``vfdot4.e5m2``
     - ``.vv``, ``.vx``
     - As ``vfdot4.e4m3`` with E5M2 bytes
   * - ``101001``
     - ``vfcvt.v``
     - unary (``010``), the ``vs1`` field selects the conversion
     - ``a`` converted, see Conversions
   * - ``101100``
     - ``vfredsum.vs``
     - ``.vs`` (``000``)
     - FP32 sum of the active elements and ``vs1[0]`` into ``vd[0]``,
       see Reductions
   * - ``101101``
     - ``vfredmax.vs``
     - ``.vs`` (``000``)
     - ``fmax`` of the active elements and ``vs1[0]`` into ``vd[0]``
   * - ``101110``
     - ``vfredmin.vs``
     - ``.vs`` (``000``)
     - ``fmin`` of the active elements and ``vs1[0]`` into ``vd[0]``
   * - ``110000``
     - ``vfexp.vx``
     - ``.vx``
     - ``exp(a - x[rs1])``, BF16 result, see Non-linear unit
   * - ``110001``
     - ``vfrecmul.vx``
     - ``.vx``
     - ``a x (1 / x[rs1])``, BF16 result, see Non-linear unit
   * - ``110010``
     - ``vfrsqrt.v``
     - unary, ``vs1`` field 0
     - ``1 / sqrt(a)``, BF16 result, see Non-linear unit
   * - ``110011``
     - ``vfrsqrtmul.vx``
     - ``.vx``
     - ``a x (1 / sqrt(x[rs1]))``, BF16 result, see Non-linear unit
   * - ``110100``
     - ``vfgelu.v``
     - unary, ``vs1`` field 0
     - ``GELU(a)``, BF16 result, see Non-linear unit

An illegal-instruction exception is raised when SEW is not 32, when
``funct3`` is not one of the instruction's forms, when the ``vs1`` field of
``vfcvt.v`` is above 7 or that of ``vfrsqrt.v`` or ``vfgelu.v`` is not 0,
and for a ``funct6`` from ``100000`` to ``111111`` that the table does not
list. Like the integer custom instructions, every instruction of the
table except the reductions also raises it for a register group that is
misaligned for LMUL and, when masked, for ``vd`` = ``v0``. The reductions
follow ``vredsum.vs`` instead. Only ``vs2`` is a register group, ``vd`` and
``vs1`` are single registers, and a nonzero ``vstart`` raises an
illegal-instruction exception.

Dot products
^^^^^^^^^^^^

``vfdot2`` takes each 32-bit element as two BF16 codes, ``lo`` in bits 15:0
and ``hi`` in bits 31:16, whose FP32 values are exact (a BF16 subnormal
reads as zero). It computes in two fused steps, low halves first. The
intermediate ``t`` is an FP32 result under the rules above, so it may be
flushed, infinite or NaN. For example, ``a`` = ``b`` = ``0x3980_3980``
(2^-12 in both halves) with ``c`` = 1.0 adds 2^-24 to 1.0 twice, and each
step rounds back to 1.0, so the result is ``0x3F80_0000``. One rounding of
the exact sum would give ``0x3F80_0001``.

``vfdot4`` takes each element as four FP8 codes, byte ``k`` in bits
``8k+7:8k``, both operands in the format of the instruction. The four
products are exact, and their sum with ``c`` (an FP32 value, subnormal read
as zero) is formed exactly and then rounded once. Because the sum is exact,
``c`` = 2^24 (``0x4B80_0000``) with two products of 1.0 gives 2^24 + 2
(``0x4B80_0001``), where two FP32 additions would give 2^24. Any NaN code
among the eight bytes, or a NaN ``c``, gives NaN. In E5M2 an infinity
times zero gives NaN, +inf and -inf among the terms give NaN, and otherwise
an infinite term gives that infinity. The sign of a zero result follows the
terms (E4M3, with 1.0 = ``0x38`` and -1.0 = ``0xB8``):

* ``c`` = -0 and four -0 products (``a`` = ``0x8080_8080``, ``b`` = 0)
  give -0 (``0x8000_0000``);
* ``c`` = -0 with one product +0 (``a`` = ``0x8080_8000``, ``b`` = 0) gives
  +0;
* ``c`` = -0 with products 1.0 and -1.0 that cancel (``a`` =
  ``0x0000_3838``, ``b`` = ``0x0000_B838``) gives +0.

Conversions
^^^^^^^^^^^

A conversion to a narrow format leaves its code in the low bits of the
element with the upper bits zero. A conversion from a narrow format reads
only the bits of the code and ignores the bits above it, so a word of packed
codes can be converted after a shift, without masking.

.. list-table:: vfcvt.v conversions
   :header-rows: 1

   * - ``vs1`` field
     - Conversion
     - Bits of ``a`` read
     - Result
   * - 0
     - FP32 to BF16
     - 31:0
     - BF16 code in bits 15:0
   * - 1
     - BF16 to FP32
     - 15:0
     - FP32, exact
   * - 2
     - FP32 to E4M3
     - 31:0
     - E4M3 code in bits 7:0, saturating
   * - 3
     - E4M3 to FP32
     - 7:0
     - FP32, exact
   * - 4
     - FP32 to E5M2
     - 31:0
     - E5M2 code in bits 7:0, saturating
   * - 5
     - E5M2 to FP32
     - 7:0
     - FP32, exact
   * - 6
     - FP32 to int32
     - 31:0
     - signed 32-bit integer, saturating
   * - 7
     - int32 to FP32
     - 31:0, signed
     - FP32

FP32 to BF16 rounds to 8 significant bits under the rules above, so
``0x3F80_8000`` (1 + 2^-8, a tie) gives ``0x3F80`` and ``0x7F7F_FFFF``
overflows to ``0x7F80``. The conversions to FP32 are exact, with NaN codes
giving ``0x7FC0_0000`` and E5M2 infinities giving infinities. No FP8 value
is an FP32 subnormal. BF16 to FP32 differs from ``vsll.vi`` by 16 only in
flushing subnormals and in the canonical NaN.

A conversion to FP8 rounds to nearest, ties to even, on the value grid of
the format: 4 (E4M3) or 3 (E5M2) significant bits among normal values and
steps of 2^-9 or 2^-16 among subnormal ones. A value that rounds to zero
gives zero with its sign. A finite value whose rounded magnitude exceeds the
largest finite value, and an infinity, give the largest finite value with
their sign (``0x7E`` or ``0xFE`` for E4M3, ``0x7B`` or ``0xFB`` for E5M2).
NaN gives the canonical NaN. For example:

* E4M3 of 464.0 is a tie between 448 and 480 and gives 448 (``0x7E``);
  480.0 saturates to 448 (``0x7E``) and -inf to -448 (``0xFE``);
* E4M3 of 2^-10 is a tie between 0 and 2^-9 and gives +0 (``0x00``), and
  3 x 2^-10 gives 2^-8 (``0x02``);
* E5M2 of 61440.0 rounds to 65536 and saturates to 57344 (``0x7B``), where
  an IEEE-style conversion would give an infinity.

FP32 to int32 rounds the value to the nearest integer, ties to even, and
saturates. Values above 2^31 - 1 and +inf give ``0x7FFF_FFFF``, values
below -2^31 and -inf give ``0x8000_0000``, NaN gives ``0x7FFF_FFFF``, and
zeros and subnormals give 0. For example, 2.5 gives 2, 3.5 gives 4, -2.5
gives -2 (``0xFFFF_FFFE``) and -0.5 gives 0. Int32 to FP32 rounds to
nearest, ties to even, so 16777217 gives 16777216 (``0x4B80_0000``) and
``0x7FFF_FFFF`` gives 2^31 (``0x4F00_0000``).

Reductions
^^^^^^^^^^

The reductions combine the active elements of the ``vs2`` group with
``vs1[0]`` and write the FP32 result to element 0 of ``vd``. The other
elements of ``vd`` are left unchanged. Element ``i`` is active when
``i`` < ``vl`` and, for a masked reduction, its bit in ``v0`` is set. With
``vl`` = 0 nothing is written. A reduction writes ``vd[0]`` when it
completes, and an instruction that reads ``vd`` waits for that completion,
as it does behind the integer reductions.

``vfredmax.vs`` and ``vfredmin.vs`` apply ``fmax`` or ``fmin`` over
``vs1[0]`` and the active elements. Under the rules above the order does
not matter. With no active element the result is ``vs1[0]`` as read (a
subnormal as zero, a NaN as the canonical NaN).

FP32 addition is not associative, so ``vfredsum.vs`` adds in one fixed
order, which depends on the number of lanes ``LANES`` (4 in the large
build, 2 in the small one):

#. Element ``i`` belongs to lane ``l = i mod LANES`` and element group
   ``g = i div LANES``.
#. Every lane has four accumulators ``A[l][0]`` to ``A[l][3]``, which
   start at -0 (``0x8000_0000``).
#. For ``g`` = 0, 1, 2 and so on, every active element ``i`` of group
   ``g`` is added into its accumulator, ``A[l][g mod 4] = A[l][g mod 4] +
   vs2[i]``. Inactive elements add nothing.
#. The ``4 x LANES`` values ``v[4l + k] = A[l][k]`` are added in a binary
   tree. Each level replaces every pair ``v[2p]``, ``v[2p+1]`` by
   ``v[2p] + v[2p+1]``, until one value ``T`` remains.
#. The result is ``T + vs1[0]``.

Every addition is an FP32 addition under the rules above. For example,
with ``LANES`` = 2, ``vl`` = 6, no mask, ``vs2`` elements 2^24, 1, 1, 1,
-2^24, 1 and ``vs1[0]`` = 0.5:

.. list-table:: vfredsum.vs example with two lanes
   :header-rows: 1

   * - Value
     - Lane 0
     - Lane 1
   * - ``A[l][0]``, group 0
     - element 0: 2^24
     - element 1: 1
   * - ``A[l][1]``, group 1
     - element 2: 1
     - element 3: 1
   * - ``A[l][2]``, group 2
     - element 4: -2^24
     - element 5: 1
   * - ``A[l][3]``
     - -0
     - -0

The tree starts from ``v`` = (2^24, 1, -2^24, -0, 1, 1, 1, -0). Its first
level gives (2^24, -2^24, 2, 1), because 2^24 + 1 is a tie that rounds to
2^24. The second level gives (+0, 3) and the third 3. The result is
3 + 0.5 = 3.5 (``0x4060_0000``). The exact sum is 4.5, and adding the
elements one at a time from element 0 would give 1.5.

The vector unit writes ``vd[0]`` of a ``vfredsum.vs`` 34 cycles after the
issue of its last element group in the large build and 26 in the small
one, and that cycle is reserved for it when the last group issues. An
arithmetic group of another pipe whose write would fall in the reserved
cycle issues one cycle later. Another reduction issued behind a
``vfredsum.vs`` starts its first group no earlier than 5 cycles after the
sum's last group, and a second ``vfredsum.vs`` no earlier than
``2 x LANES`` cycles after it (8 and 4). Other ALU instructions do not wait
for the sum. ``vfredmax.vs`` and ``vfredmin.vs`` keep the timing of the
integer reductions (the result 8 cycles after the last group in the large
build and 7 in the small one, or one cycle more when that cycle is taken).

Non-linear unit
---------------

Every lane has one non-linear unit (NLU). It takes one element per cycle and returns the result ``NLU_LATENCY`` (8) cycles later. It computes exponentials, reciprocals, inverse square roots and GELU with table lookups, small multiplies, shifts and adds, and has no divider. Every result is an exact integer function of the inputs. The C++ model (``fm_nlu_op`` in ``dv/model/fm_nlu_model.h``) computes the same integers, and the RTL must match it bit for bit.

The constants below are written by ``dv/scripts/gen_nlu_tables.py`` into ``rtl/pkg/fm_nlu_tables_pkg.sv`` and ``dv/model/fm_nlu_tables.h``. Both files hold the same numbers, and neither is edited by hand.

Instructions and formats
~~~~~~~~~~~~~~~~~~~~~~~~

The NLU instructions use the custom-0 encoding of the vector instructions. They are element-wise, so masking, tail handling and ``vstart`` follow the ordinary RVV rules. Each instruction has one element width. If ``vtype.vsew`` differs from it, the instruction raises an illegal-instruction exception. A scalar operand is read from all 32 bits of ``x[rs1]`` unless the table says otherwise. The unit takes the vs2 element and the scalar as 32-bit words and returns a 32-bit word. A 16-bit result is placed in bits 15:0, and bits 31:16 are zero. The model function ``fm_nlu_op(funct6, vs2_elem, scalar)`` has the same form, and the testbench calls it through DPI-C.

A format QI.F is a signed two's complement number with I integer bits and F fraction bits (sign bit not counted), and UQI.F is unsigned. A Q7.8 code of 0xFF00 is -1.0, for example.

.. list-table:: NLU instructions
   :header-rows: 1

   * - funct6
     - Instruction
     - SEW
     - vs2 element
     - Scalar
     - Result element
   * - 010000
     - ``vexp.vx vd, vs2, rs1``
     - 16
     - x, Q7.8
     - max, Q7.8 in ``x[rs1][15:0]``
     - exp(x - max), UQ1.15
   * - 010001
     - ``vrecmul.vx vd, vs2, rs1``
     - 16
     - v, unsigned 16 bits
     - sum, unsigned 32 bits
     - v / sum, UQ1.15
   * - 010010
     - ``vrsqrt.v vd, vs2``
     - 32
     - v, UQ16.16
     - none
     - 1 / sqrt(v), UQ8.24
   * - 010011
     - ``vrsqrtmul.vx vd, vs2, rs1``
     - 16
     - x, Q7.8
     - var, UQ16.16
     - x / sqrt(var), Q5.10
   * - 010100
     - ``vgelu.v vd, vs2``
     - 16
     - x, Q3.12
     - none
     - GELU(x), Q3.12

A softmax row of Q7.8 values is computed as follows. We find the row maximum with ``vredmax.vs``, form the exponentials with ``vexp.vx``, add them with ``vwredsumu.vs`` into a 32-bit sum, and scale them with ``vrecmul.vx``. Because ``vexp.vx`` and the sum share the binary point of UQ1.15, ``vrecmul.vx`` returns the probabilities in UQ1.15. A row of 256 elements has a sum of at most 256 x 0xFFFF, which fits in 32 bits. For LayerNorm on Q7.8 values, the variance of the centred row is naturally UQ16.16 (a Q7.8 square has 16 fraction bits), and ``vrsqrtmul.vx`` returns the normalized row in Q5.10. Q5.10 holds any normalized element of a row of up to 1024 elements, because no element can lie more than sqrt(n - 1) standard deviations from the mean.

Conventions
~~~~~~~~~~~

The steps below give every intermediate value with its width. A product is always exact. ``a >> s`` on an unsigned value is a logical shift, and ``a >>> s`` on a signed value is an arithmetic shift, which rounds toward minus infinity. Where a step rounds, it rounds half up: it adds ``2^(s-1)`` and then shifts right by ``s``, in a sum that is wide enough not to overflow. Saturation clamps to the range of the result format. ``lod(a)`` is the position of the leading one of a nonzero 32-bit value (0 to 31).

Interpolated tables
~~~~~~~~~~~~~~~~~~~

The NLU has two tables of 64 entries, one for the reciprocal and one for the inverse square root. Each entry holds a 16-bit value and a 16-bit slope. A lookup takes a 6-bit index and a 16-bit position ``t`` inside the segment (``t / 2^16`` in [0, 1)), and returns the 16-bit mantissa::

   m = VALUE[index] - ((SLOPE[index] * t) >> 22)

The product is a 32-bit unsigned value, and ``m`` never underflows. The slope is the drop of the function across one segment, in units of 2^-22. The value is the function at the start of the segment in units of 2^-16, moved so that the error is balanced across the segment.

.. list-table:: Table segments
   :header-rows: 1

   * - Table
     - Index
     - Segment of the mantissa M
     - Approximates
   * - ``NLU_RECIP_*``
     - i = 0 to 63
     - [1 + i/64, 1 + (i+1)/64)
     - 2^16 / M
   * - ``NLU_RSQRT_*``
     - i = 0 to 31
     - [1 + i/32, 1 + (i+1)/32)
     - 2^16 / sqrt(M)
   * - ``NLU_RSQRT_*``
     - i = 32 to 63
     - [2 + (i-32)/16, 2 + (i-31)/16)
     - 2^16 / sqrt(M)

The generator fits each segment in integer arithmetic. It tries the rounded chord slope and its neighbours, evaluates the formula above for all 65536 values of ``t``, puts the value midway between the largest and smallest residual, and keeps the pair with the smallest worst error. The worst error is 2.9 LSB of 2^-16 for the reciprocal and 3.8 LSB for the inverse square root, so the mantissas are good to about 2^-13 relative. Every value is below 2^16, so the mantissa of 1.0 is 0xFFFE (reciprocal) or 0xFFFD (inverse square root), never 0x10000. The full tables are listed at the end of this section.

Exponential
~~~~~~~~~~~

``vexp.vx`` computes exp(d) with d = x - max. It reduces the argument to d = k ln 2 + r with an integer k and r in [0, ln 2), evaluates the [2,2] Pade approximant (12 + 6r + r^2) / (12 - 6r + r^2) of exp(r), and scales the result by 2^k. Because r lies in [0, ln 2), the denominator lies in [8.32, 12], so one eighth of it is a mantissa in [1.04, 1.5], and the reciprocal table supplies its inverse without a leading-one search.

.. list-table:: vexp.vx steps
   :header-rows: 1

   * - Step
     - Operation
     - Result
   * - 1
     - ``d = sat16(x - max)``, from a 17-bit difference
     - signed 16 bits, Q7.8
   * - 2
     - ``y = d * NLU_EXP_LOG2E`` (23637, log2 e in UQ1.14)
     - signed 32 bits, Q9.22
   * - 3
     - ``k = y >>> 22``, ``u = y[21:6]``
     - k signed in [-185, 184], u UQ0.16
   * - 4
     - ``r = (u * NLU_EXP_LN2) >> 16`` (45426, ln 2 in UQ0.16)
     - UQ0.16, at most 45425
   * - 5
     - ``q = (r * r) >> 16``
     - UQ0.16
   * - 6
     - ``n = 786432 + 6r + q`` and ``den = 786432 - 6r + q`` (786432 is 12.0)
     - n 21 bits, den 20 bits, both with 16 fraction bits
   * - 7
     - ``index = den[18:13]``, ``t = {den[12:0], 3'b000}``, ``rec`` from the reciprocal table
     - UQ0.16, about 8 / den
   * - 8
     - ``e = (n >> 5) * rec``
     - unsigned 32 bits, 8 exp(r) in UQ5.27
   * - 9
     - If ``k >= 1``, the result is 0xFFFF. Otherwise ``s = 15 - k``. If ``s > 32``, the result is 0. Otherwise the result is ``(e + 2^(s-1)) >> s`` from a 33-bit sum, saturated to 0xFFFF
     - UQ1.15

The denominator always has its leading one in bit 19 (it lies between 545370 and 786432), so step 7 takes the index from fixed bits. Step 9 can only saturate for k = 0, which happens for d of 0 to 177 codes. For example, d = 0 gives exactly 0x8000, d = -1.0 (0xFF00) gives 12055 (exp(-1) x 2^15 = 12054.7), and every d at or above 178 codes (0.695) gives 0xFFFF. The smallest d that gives a nonzero result is -2839 (-11.09). A maximum that is not the row maximum gives d > 0 and values up to 0xFFFF, which is why the result format has an integer bit.

Reciprocal multiply
~~~~~~~~~~~~~~~~~~~

``vrecmul.vx`` computes v x 2^15 / sum. The divisor is scaled into [1, 2) by its leading one, the reciprocal table gives the mantissa, and one multiply and one rounding shift give the result. The scaling is repeated for every element, so the result does not depend on which element came first.

.. list-table:: vrecmul.vx steps
   :header-rows: 1

   * - Step
     - Operation
     - Result
   * - 1
     - If ``sum == 0``, the result is 0xFFFF. Otherwise ``p = lod(sum)`` and ``w = sum << (31 - p)``
     - p in [0, 31], w unsigned 32 bits with bit 31 set
   * - 2
     - ``index = w[30:25]``, ``t = w[24:9]``, ``rec`` from the reciprocal table
     - UQ0.16, about 2^(16+p) / sum
   * - 3
     - ``prod = v * rec``
     - unsigned 32 bits
   * - 4
     - ``(prod + 2^p) >> (p + 1)`` from a 33-bit sum, saturated to 0xFFFF
     - UQ1.15

For example, the all-equal row of 256 elements has v = 0x8000 and sum = 0x0080_0000, and every element gives 128 (1/256). A row whose sum equals v gives 0x7FFF, because the table value for a mantissa of 1.0 is 0xFFFE.

Inverse square root
~~~~~~~~~~~~~~~~~~~

``vrsqrt.v`` computes 1 / sqrt(v) for v in UQ16.16. With p = lod(v), v = 2^(p-16) x M, and the parity of p decides whether the mantissa is taken in [1, 2) or, with one more bit, in [2, 4), so that the remaining power of two has an even exponent and its square root is a shift.

.. list-table:: vrsqrt.v steps
   :header-rows: 1

   * - Step
     - Operation
     - Result
   * - 1
     - If ``v == 0``, the result is 0xFFFF_FFFF. Otherwise ``p = lod(v)`` and ``w = v << (31 - p)``
     - p in [0, 31]
   * - 2
     - ``index = {p[0], w[30:26]}``, ``t = w[25:10]``, ``rs`` from the inverse square root table
     - UQ0.16
   * - 3
     - ``rs << (16 - (p >> 1))``
     - UQ8.24, shift 1 to 16

The result never overflows because ``rs`` is below 2^16. v = 1.0 (0x0001_0000) gives 0x00FF_FD00, the smallest input 2^-16 gives 0xFFFD_0000 (255.99 for the exact 256), and an input with its leading one in bit 31 gives a result near 2^-8 with 16 significant bits (0x0001_6A04 for 0x8000_0000).

LayerNorm multiply
~~~~~~~~~~~~~~~~~~

``vrsqrtmul.vx`` multiplies a centred Q7.8 element by 1 / sqrt(var) and returns Q5.10. It computes ``rs`` and ``p`` from ``var`` exactly as steps 1 and 2 of ``vrsqrt.v``.

.. list-table:: vrsqrtmul.vx steps
   :header-rows: 1

   * - Step
     - Operation
     - Result
   * - 1
     - If ``var == 0``, the result is 0x7FFF for x > 0, 0x8000 for x < 0 and 0 for x = 0. Otherwise ``p`` and ``rs`` as in ``vrsqrt.v``
     - UQ0.16
   * - 2
     - ``prod = x * (rs >> 1)``, a signed 16 by 16 multiply with a positive second operand
     - signed 32 bits
   * - 3
     - ``s = 5 + (p >> 1)``, ``(prod + 2^(s-1)) >>> s``, saturated to [-32768, 32767]
     - Q5.10, s in [5, 20]

A zero variance saturates because the true quotient is infinite for any nonzero x. A row that is all equal is centred to zeros, which still gives zeros. For example, x = 1.0 (0x0100) with var = 4.0 (0x0004_0000) gives 0.5 (0x0200).

GELU
~~~~

``vgelu.v`` evaluates GELU(x) = x Phi(x) as seven linear pieces. Breakpoint B_i belongs to the segment on its right, so segment j is the number of breakpoints that are less than or equal to x. The slope and intercept of each segment are the minimax line over every Q3.12 code of the segment, found by linear programming in the generator and then rounded, so the error bound holds for every input and not only on average.

.. list-table:: vgelu.v steps
   :header-rows: 1

   * - Step
     - Operation
     - Result
   * - 1
     - ``j`` = number of ``NLU_GELU_BREAK[i] <= x``
     - 0 to 6
   * - 2
     - ``prod = NLU_GELU_SLOPE[j] * x``
     - signed 32 bits, Q5.26
   * - 3
     - ``acc = prod + NLU_GELU_INTERCEPT[j]``
     - signed 32 bits, Q5.26
   * - 4
     - ``(acc + 2^13) >>> 14``, saturated to [-32768, 32767]
     - Q3.12

.. list-table:: GELU breakpoints
   :header-rows: 1

   * - i
     - Breakpoint
     - ``NLU_GELU_BREAK`` (Q3.12)
   * - 0
     - -3
     - -12288
   * - 1
     - -2.1
     - -8602 (-2.10010)
   * - 2
     - -0.75
     - -3072
   * - 3
     - 0
     - 0
   * - 4
     - 0.5
     - 2048
   * - 5
     - 3
     - 12288

.. list-table:: GELU segments
   :header-rows: 1

   * - j
     - Inputs (Q3.12 codes)
     - ``NLU_GELU_SLOPE`` (Q1.14)
     - ``NLU_GELU_INTERCEPT`` (Q5.26)
     - Line
     - Worst error
   * - 0
     - -32768 to -12289
     - -13
     - -325766
     - -0.00079 x - 0.00485
     - 0.0017
   * - 1
     - -12288 to -8603
     - -609
     - -7516522
     - -0.03717 x - 0.11200
     - 0.0037
   * - 2
     - -8602 to -3073
     - -1646
     - -16949044
     - -0.10046 x - 0.25256
     - 0.0073
   * - 3
     - -3072 to -1
     - 3712
     - -1606613
     - 0.22656 x - 0.02394
     - 0.0240
   * - 4
     - 0 to 2047
     - 11328
     - -777975
     - 0.69141 x - 0.01159
     - 0.0117
   * - 5
     - 2048 to 12287
     - 17580
     - -14181191
     - 1.07300 x - 0.21132
     - 0.0207
   * - 6
     - 12288 to 32767
     - 16397
     - -325857
     - 1.00079 x - 0.00486
     - 0.0017

The extremes behave as follows. x = -8.0 (0x8000) gives 6 (0.0015), and every x from 7.9983 up to 0x7FFF gives 0x7FFF. The pieces do not meet exactly at the breakpoints. The largest step, between x = B_i - 2^-12 and x = B_i, is 0.017 at -0.75. For example, x = -2^-12 gives -98 (-0.0239) and x = 0 gives -47 (-0.0115).

Pipeline
~~~~~~~~

We suggest the following split into ``NLU_LATENCY`` = 8 stages. Every operation takes all eight, so results leave in issue order. Each stage holds at most one 16x16 multiply, or an add chain of up to 32 bits, or a 64-entry table read. The two tables are read in stage 5 and interpolated in stage 6, and the product multiplier in stage 7 and the rounding shifter in stage 8 serve every operation except GELU, so an NLU has five multipliers in all.

.. list-table:: Suggested stages
   :header-rows: 1

   * - Stage
     - ``vexp.vx``
     - ``vrecmul.vx``
     - ``vrsqrt.v``, ``vrsqrtmul.vx``
     - ``vgelu.v``
   * - 1
     - ``d = sat16(x - max)``
     - zero test, ``lod``, normalize
     - zero test, ``lod``, normalize
     - segment compare, select slope and intercept
   * - 2
     - ``y = d * LOG2E`` (multiply)
     - carry
     - carry
     - ``prod = slope * x`` (multiply)
   * - 3
     - ``r = u * LN2`` (multiply)
     - carry
     - carry
     - ``acc = prod + intercept``
   * - 4
     - ``q = r * r`` (multiply), ``6r``
     - carry
     - carry
     - carry
   * - 5
     - ``n``, ``den``, table read
     - table read
     - table read
     - carry
   * - 6
     - interpolation multiply and subtract
     - interpolation multiply and subtract
     - interpolation multiply and subtract
     - carry
   * - 7
     - ``(n >> 5) * rec`` (multiply)
     - ``v * rec`` (multiply)
     - ``x * (rs >> 1)`` (multiply, ``vrsqrtmul.vx`` only)
     - carry
   * - 8
     - shift by ``15 - k``, round, saturate
     - shift by ``p + 1``, round, saturate
     - shift left, or shift by ``s``, round, saturate
     - round, saturate

Stage 6 holds a multiply followed by a 16-bit subtract, which is the longest path in the unit (about 2 ns of the 2.5 ns cycle at the slow corner). The subtract must come after the truncating shift, so it cannot be folded into the multiplier as a partial product without changing the result. Stages 2 to 4 are used by ``vexp.vx`` and ``vgelu.v`` only, and the other operations carry ``k``, ``p``, the zero flags and their operands through them. Carry registers of an operation that does not use a stage should hold their value, so that idle paths do not toggle.

Special cases
~~~~~~~~~~~~~

.. list-table:: Special results
   :header-rows: 1

   * - Case
     - Result
   * - ``vexp.vx`` with x - max outside Q7.8
     - The difference saturates to 0x8000 or 0x7FFF before the exponent, giving 0 or 0xFFFF
   * - ``vexp.vx`` with d <= -2840 (below -11.09)
     - 0
   * - ``vexp.vx`` with d >= 178 (0.695 and above)
     - 0xFFFF
   * - ``vrecmul.vx`` with sum = 0
     - 0xFFFF for every v, including v = 0
   * - ``vrecmul.vx`` with v / sum >= 2
     - 0xFFFF, except near a quotient of 2, where the steps above can give
       a code or two less (0xFFFE for v = 2 and sum = 1, because the table
       value for a mantissa of 1.0 is 0xFFFE)
   * - ``vrsqrt.v`` with v = 0
     - 0xFFFF_FFFF
   * - ``vrsqrtmul.vx`` with var = 0
     - 0x7FFF, 0x8000 or 0 by the sign of x
   * - ``vrsqrtmul.vx`` with a quotient outside Q5.10
     - Saturated to 0x7FFF or 0x8000
   * - ``vgelu.v`` with x >= 7.9983
     - 0x7FFF
   * - ``vgelu.v`` with x = -8.0
     - 6 (0.0015)

Accuracy
~~~~~~~~

``make test-nlu-accuracy`` builds the C++ model into a shared library and compares it with float64 NumPy and ``scipy.special.erf``. It covers every input code of the 16-bit operations, every code of ``vrecmul.vx`` and ``vrsqrtmul.vx`` against a set of 32-bit scalars, a dense set of 32-bit inputs for ``vrsqrt.v`` (with 0, 1, every power of two and its neighbours, 2^32 - 1 and values with the leading one in bit 31), and softmax rows of 256 elements. The rows are random rows on fixed seeds, the all-equal row, one dominant element with the other 255 elements 5 to 7 below it, and rows whose spread exceeds the Q7.8 range. The reference for a softmax row is the float64 softmax of the same Q7.8 inputs. The check fails if any bound is exceeded or any step cannot run. The bounds on ``vexp.vx`` and ``vrecmul.vx`` alone are our shares of the softmax budget, and the bound on ``vrsqrtmul.vx`` is the inverse square root bound on top of half an output LSB.

.. list-table:: Measured worst errors
   :header-rows: 1

   * - Check
     - Measure
     - Bound
     - Worst
     - At
   * - ``vgelu.v``
     - absolute, all inputs
     - 0.03
     - 2.40e-02
     - x = -0.354980
   * - ``vgelu.v`` breakpoints
     - absolute, breakpoints and ends
     - 0.03
     - 2.39e-02
     - x = -0.749756
   * - ``vexp.vx``
     - absolute, every difference
     - 2^-10
     - 5.15e-04
     - d = 0.683594
   * - ``vexp.vx`` pairs
     - absolute, x and max with saturation
     - 2^-10
     - 5.15e-04
     - x = -127.0703, max = -127.7539
   * - ``vrecmul.vx``
     - relative, beyond half an LSB
     - 2^-10
     - 4.26e-05
     - v = 0x007b, sum = 0x00000041
   * - ``vrsqrt.v``
     - relative, 3655029 inputs
     - 2^-7
     - 6.42e-05
     - v = 0x83ff3c1a
   * - ``vrsqrtmul.vx``
     - relative, beyond half an LSB
     - 2^-7
     - 7.86e-05
     - x = -2.0000, var = 0x00000801
   * - ``softmax`` random
     - absolute per probability
     - 2^-7
     - 3.58e-04
     - p = 0.905182, exact 0.904824
   * - ``softmax`` all equal
     - absolute per probability
     - 2^-7
     - 0.00e+00
     - p = 0.003906, exact 0.003906
   * - ``softmax`` one dominant
     - absolute per probability
     - 2^-7
     - 8.99e-04
     - p = 0.671021, exact 0.670122
   * - ``softmax`` wide spread
     - absolute per probability
     - 2^-7
     - 8.48e-05
     - p = 0.759491, exact 0.759406

The worst ``vexp.vx`` error comes from the Pade approximant itself, which is 1.4e-4 low in relative terms near r = ln 2. The worst softmax error is in the one-dominant-element rows. When the 255 small elements are equal (6.25 below the maximum, for example), each exponential is rounded to 63 instead of 63.26, and the 255 equal rounding errors add up in the sum, so p_max comes out as 0.67102 instead of 0.67012. The softmax and inverse square root bounds hold with a margin of more than 8. For GELU, the seven given segments leave a minimax error of 0.0239 against the bound of 0.03, and rounding the coefficients adds about 1e-4.

Floating-point instructions
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The five floating-point NLU instructions apply the methods above to FP32 elements. A front end in stage 1 unpacks the FP32 operands and brings them to the fixed-point operands of the steps above, the tables and multipliers are shared with the Q7.8 instructions, and a back end in stage 8 rounds the exact integer result once to BF16. The result is returned as an FP32 value whose low 16 bits are zero, so it feeds any floating-point instruction directly, and its upper half is the BF16 code. The NLU has no FP8 result, because the error bounds cannot hold at FP8 precision. Software converts the BF16 result with ``vfcvt.v`` where it needs FP8.

These instructions use the encoding and the SEW rule of the other floating-point instructions (SEW 32, funct3 100 for ``.vx``, funct3 010 with a zero vs1 field for the unary forms). The scalar is the FP32 bit pattern in all 32 bits of ``x[rs1]``. The model computes them in ``fm_nlu_op`` with funct6 0x30 to 0x34, and ``fm_nlu_sew`` returns 32 for them.

.. list-table:: Floating-point NLU instructions
   :header-rows: 1

   * - funct6
     - Instruction
     - vs2 element
     - Scalar
     - Result element
   * - 110000
     - ``vfexp.vx vd, vs2, rs1``
     - x, FP32
     - max, FP32
     - exp(x - max)
   * - 110001
     - ``vfrecmul.vx vd, vs2, rs1``
     - v, FP32
     - sum, FP32
     - v x (1 / sum)
   * - 110010
     - ``vfrsqrt.v vd, vs2``
     - v, FP32
     - none
     - 1 / sqrt(v)
   * - 110011
     - ``vfrsqrtmul.vx vd, vs2, rs1``
     - x, FP32
     - var, FP32
     - x x (1 / sqrt(var))
   * - 110100
     - ``vfgelu.v vd, vs2``
     - x, FP32
     - none
     - GELU(x)

A softmax row of FP32 values takes its maximum with ``vfredmax.vs``, forms the exponentials with ``vfexp.vx``, adds them with ``vfredsum.vs`` and scales them with ``vfrecmul.vx``. LayerNorm computes the variance of the centred row with the floating-point arithmetic instructions, adds its epsilon, and normalizes with ``vfrsqrtmul.vx``.

Unpacking and rounding
^^^^^^^^^^^^^^^^^^^^^^

An FP32 operand v is unpacked into its sign ``s = v[31]``, its biased exponent ``E = v[30:23]``, its fraction ``f = v[22:0]`` and its 24-bit significand ``M = {1, f}``. A finite nonzero v equals ``M x 2^(E-150)``. An operand with E = 0 (zero or subnormal) is zero of its sign and has M = 0. E = 255 is an infinity (f = 0) or a NaN (f != 0), and these go to the special results below. Where an operand enters the 16x16 product multiplier, its upper 16 significand bits ``m16 = M >> 8`` (UQ1.15) are used, and the lower 8 bits are dropped.

The steps of each instruction end in an unsigned magnitude ``mag`` of at most 32 bits, a sign ``s`` and a signed scale ``sc``, so that the exact value is ``(-1)^s x mag x 2^sc``. The back end rounds this value to BF16 as follows.

.. list-table:: BF16 rounding
   :header-rows: 1

   * - Step
     - Operation
     - Result
   * - 1
     - If ``mag == 0``, the result is zero of sign s. Otherwise ``p = lod(mag)``
     - p in [0, 31]
   * - 2
     - If ``p <= 7``, ``m = mag << (7 - p)``. Otherwise ``m = mag >> (p - 7)``, and m is incremented if the dropped bits ``mag mod 2^(p-7)`` exceed ``2^(p-8)``, or equal it and m is odd
     - m in [128, 256]
   * - 3
     - If ``m == 256``, then ``m = 128`` and ``p = p + 1``
     - m in [128, 255]
   * - 4
     - ``e = p + sc + 127``. If ``e >= 255``, the result is infinity of sign s. If ``e <= 0``, the result is zero of sign s. Otherwise the result is ``{s, e[7:0], m[6:0], 16'h0000}``
     - FP32 bit pattern

This is round to nearest with ties to even. Because step 4 uses the exponent after rounding, tininess is judged after rounding, and a value that rounds up to 2^-126 is kept. The result is never a subnormal, and an infinity is 0x7F800000 or 0xFF800000.

Exponential
^^^^^^^^^^^

``vfexp.vx`` forms d = x - max in Q7.8 and then runs the steps of ``vexp.vx`` on it. Both significands are aligned to the larger exponent, but never to an exponent below 134, and cut to units of 2^(W-150), so operands below 256 keep 16 fraction bits. The difference of the two cut values is then rounded half up to Q7.8. Note that the cut comes first, so bits below 2^(W-150) never reach the rounding: max = 0x3B00_1000 (2^-9 + 2^-20) with x = 0 gives d = 0 and the result 1.0 (0x3F80_0000), where rounding the exact difference would give d = -1. Two large and close operands still give their small difference (1000.0 and 1000.5 give d = -0.5). A saturated d always gives an infinity or zero, because exp(d) leaves the FP32 range at d = 88.72 and d = -87.34.

.. list-table:: vfexp.vx steps
   :header-rows: 1

   * - Step
     - Operation
     - Result
   * - 1
     - ``W = max(Ex, Emax, 134)``
     - 8 bits
   * - 2
     - ``A = Mx >> (W - Ex)`` and ``B = Mmax >> (W - Emax)``, each 0 when its shift is 24 or more
     - unsigned 24 bits, units of 2^(W-150)
   * - 3
     - ``D = (sx ? -A : A) - (smax ? -B : B)``
     - signed 26 bits
   * - 4
     - If ``W <= 141``, ``d = (D + 2^(141-W)) >>> (142 - W)``. If ``W >= 142``, ``d = D x 2^(W-142)``, so any nonzero D saturates for W >= 158. Then d is saturated to [-32768, 32767]
     - Q7.8, shift 1 to 8
   * - 5
     - Steps 2 to 8 of ``vexp.vx`` on d, giving k and ``e = (n >> 5) * rec``
     - k signed, e unsigned 32 bits
   * - 6
     - BF16 rounding of ``mag = e``, ``s = 0``, ``sc = k - 30``
     - BF16

For example, x = max gives d = 0 and e = 0x3FFF_C000, which rounds to 1.0 (0x3F80_0000), so the largest element of a softmax row always gets exactly 1.0. x - max = -1.0 gives d = 0xFF00 and 0x3EBC_0000 (0.3672 for 0.3679). Every d from 22713 codes (88.72) up gives infinity, and every d below -22358 codes (-87.34) gives zero.

Reciprocal multiply
^^^^^^^^^^^^^^^^^^^

``vfrecmul.vx`` takes the exponent of the sum as the scale and the reciprocal table for its significand. The table index and position are the fraction bits of the sum, so no leading-one search is needed.

.. list-table:: vfrecmul.vx steps
   :header-rows: 1

   * - Step
     - Operation
     - Result
   * - 1
     - ``index = fsum[22:17]``, ``t = fsum[16:1]``, ``rec`` from the reciprocal table
     - UQ0.16, about 2^39 / Msum
   * - 2
     - ``mag = m16v * rec``
     - unsigned 32 bits
   * - 3
     - BF16 rounding of mag, ``s = sv ^ ssum``, ``sc = Ev - Esum - 31``
     - BF16

A sum of 256.0 and v = 1.0 give 2^-8 (0x3B80_0000), and v = sum gives 1.0, because 0xFFFE x 0x8000 rounds up to the next power of two.

Inverse square root
^^^^^^^^^^^^^^^^^^^

``vfrsqrt.v`` takes the leading one from the exponent. When the unbiased exponent ``E - 127`` is odd, the significand is taken in [2, 4) with the upper half of the table, so that the remaining power of two has an even exponent and its square root is a shift of the result exponent.

.. list-table:: vfrsqrt.v steps
   :header-rows: 1

   * - Step
     - Operation
     - Result
   * - 1
     - ``q = ~E[0]`` (1 when E - 127 is odd)
     - 1 bit
   * - 2
     - ``index = {q, f[22:18]}``, ``t = f[17:2]``, ``rs`` from the inverse square root table
     - UQ0.16
   * - 3
     - BF16 rounding of ``mag = rs``, ``s = 0``, ``sc = -16 - ((E - 127) >>> 1)``
     - BF16

The result exponent stays within [-64, 63], so a finite positive v never overflows or underflows. v = 1.0, 4.0 and 0.25 give exactly 1.0, 0.5 and 2.0, and v = 2.0 gives 0x3F35_0000 (0.7070 for 0.7071).

LayerNorm multiply
^^^^^^^^^^^^^^^^^^

``vfrsqrtmul.vx`` computes ``rs`` from var as steps 1 and 2 of ``vfrsqrt.v`` and multiplies it by the element.

.. list-table:: vfrsqrtmul.vx steps
   :header-rows: 1

   * - Step
     - Operation
     - Result
   * - 1
     - ``q`` and ``rs`` from var as in ``vfrsqrt.v``
     - UQ0.16
   * - 2
     - ``mag = m16x * rs``
     - unsigned 32 bits
   * - 3
     - BF16 rounding of mag, ``s = sx``, ``sc = Ex - 158 - ((Evar - 127) >>> 1)``
     - BF16

For example, x = 1.0 with var = 4.0 gives 0.5 (0x3F00_0000), and x = -2.0 with var = 0.5 gives 0xC035_0000 (-2.828).

GELU
^^^^

``vfgelu.v`` brings x to Q2.13 by rounding toward minus infinity, picks the segment with the doubled Q3.12 breakpoints, and evaluates the segments 1 to 5 of ``vgelu.v``. Above 3 the result is x itself and below -3 it is zero, which is within 0.0041 of GELU there. Because the rounding is monotonic and every doubled breakpoint is a Q2.13 code, the segment of xq is the segment of x. The breakpoint -2.1 is -17204 / 8192 = -2.10010, as in ``vgelu.v``.

The sign of each line is known before the multiply. Lines 1 to 3 are negative over their whole segment and line 5 is positive. Line 4 is negative up to xq = 137 (x = 0.0167) and positive from 138 on. The negative lines are evaluated with negated slope and intercept, so the multiply-add gives the magnitude, which is never zero.

.. list-table:: vfgelu.v steps
   :header-rows: 1

   * - Step
     - Operation
     - Result
   * - 1
     - If ``E >= 129`` (``|x| >= 4``), ``xq`` is 32767 for sx = 0 and -32768 for sx = 1. Otherwise ``T = M >> (137 - E)`` (0 when the shift is 24 or more), ``st`` = 1 if any bit shifted out of M is set, and ``xq = sx ? -(T + st) : T``
     - Q2.13, signed 16 bits
   * - 2
     - ``j`` = number of ``2 * NLU_GELU_BREAK[i] <= xq``
     - 0 to 6
   * - 3
     - If ``j == 0``, the result is +0. If ``j == 6``, the result is the BF16 rounding of ``mag = M``, ``s = 0``, ``sc = E - 150``
     - BF16
   * - 4
     - ``neg = (j <= 3) || (j == 4 && xq <= 137)``. ``g = neg ? -1 : 1``
     - 1 bit
   * - 5
     - ``mag = (g * NLU_GELU_SLOPE[j]) * xq + 2 * g * NLU_GELU_INTERCEPT[j]``
     - unsigned 29 bits, Q4.27
   * - 6
     - BF16 rounding of mag, ``s = neg``, ``sc = -27``
     - BF16

For example, x = 0 and every subnormal give 0xBC3E_0000 (-0.01160), x = 1.0 gives 0x3F5D_0000 (0.8633), x = -3.0 gives 0xBA01_0000 (-0.000492), the next FP32 value below -3.0 gives +0, and x = 3.0 gives 0x4040_0000. An x at or above 0x7F7F_8000 rounds to +inf.

Floating-point special results
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The rows below are checked in order, and the first that matches gives the result. An operand with E = 0 counts as zero. The cases follow IEEE arithmetic for the operation in the table of instructions, where 0 x inf is invalid, 1 / +-0 and 1 / sqrt(+-0) are infinities of the sign of the zero, and sqrt of a negative value is invalid. Every NaN is the canonical 0x7FC0_0000.

.. list-table:: Floating-point special results
   :header-rows: 1

   * - Instruction
     - Case
     - Result
   * - every instruction
     - vs2 element or scalar is a NaN (the scalar only for ``.vx``)
     - NaN
   * - ``vfexp.vx``
     - x and max are infinities of the same sign (inf - inf)
     - NaN
   * - ``vfexp.vx``
     - x = +inf, or max = -inf
     - +inf
   * - ``vfexp.vx``
     - x = -inf, or max = +inf
     - +0
   * - ``vfrecmul.vx``
     - v is zero and sum is zero, or v and sum are infinities
     - NaN
   * - ``vfrecmul.vx``
     - sum is zero, or v is an infinity
     - infinity of sign sv ^ ssum
   * - ``vfrecmul.vx``
     - sum is an infinity, or v is zero
     - zero of sign sv ^ ssum
   * - ``vfrsqrt.v``
     - v = +0 or v = -0
     - +inf or -inf
   * - ``vfrsqrt.v``
     - sv = 1 (negative v, including -inf)
     - NaN
   * - ``vfrsqrt.v``
     - v = +inf
     - +0
   * - ``vfrsqrtmul.vx``
     - var is negative and not zero (including -inf)
     - NaN
   * - ``vfrsqrtmul.vx``
     - x is zero and var is zero, or x is an infinity and var = +inf
     - NaN
   * - ``vfrsqrtmul.vx``
     - var is zero, or x is an infinity
     - infinity of sign sx ^ svar
   * - ``vfrsqrtmul.vx``
     - var = +inf, or x is zero
     - zero of sign sx
   * - ``vfgelu.v``
     - x = +inf
     - +inf
   * - ``vfgelu.v``
     - x = -inf
     - +0

Every other case runs the steps, and the BF16 rounding gives an infinity or a zero when the result leaves the BF16 range. ``vfrecmul.vx`` and ``vfrsqrtmul.vx`` overflow to an infinity of the result's sign, or flush to zero of that sign, in step 4 of the rounding. A zero variance gives infinities and, for a zero element, NaN, so LayerNorm must add its epsilon before ``vfrsqrtmul.vx``. This differs from ``vrsqrtmul.vx``, which saturates.

Floating-point stages
^^^^^^^^^^^^^^^^^^^^^

The floating-point instructions use the stages of the Q7.8 instructions, with the front end in stage 1 and the BF16 rounding in stage 8. The special results are decided in stage 1 and carried to stage 8, except overflow and underflow, which the rounding finds.

.. list-table:: Suggested floating-point stages
   :header-rows: 1

   * - Stage
     - ``vfexp.vx``
     - ``vfrecmul.vx``, ``vfrsqrt.v``, ``vfrsqrtmul.vx``
     - ``vfgelu.v``
   * - 1
     - unpack, W, align, ``D`` with the rounding constant (one 26-bit add)
     - unpack, table index and position, m16, sc
     - unpack, xq with its increment, segment, sign
   * - 2
     - shift and saturate d, ``y = d * LOG2E``
     - carry
     - carry
   * - 3 to 6
     - as ``vexp.vx``
     - table read in 5, interpolation in 6
     - carry, signed coefficients in 6
   * - 7
     - ``(n >> 5) * rec``, ``sc + 127``
     - ``m16 * rec`` or ``m16 * rs``, ``sc + 127``
     - ``mag`` by one multiply, with the intercept as one more row of its partial products
   * - 8
     - BF16 rounding, special results
     - BF16 rounding, special results
     - BF16 rounding, special results

The rounding in stage 8 is a 32-bit leading-one search, a normalizing shift, an 8-bit increment, the add of the leading-one position p to ``sc + 127``, which stage 7 formed, and a select between that exponent and one more when the increment carries out. A ``vfrsqrt.v`` element passes ``rs`` to stage 8 without a multiply.

Floating-point accuracy
^^^^^^^^^^^^^^^^^^^^^^^

``make test-nlu-accuracy`` also checks the BF16 results against float64 NumPy and ``scipy.special.erf``, over every BF16 input code in range and a dense FP32 set, and it forms softmax rows from ``vfexp.vx``, an FP32 sum and ``vfrecmul.vx``. The bounds are those of the requirements. The check also fails on any result whose low 16 bits are not zero.

.. list-table:: Measured worst errors, floating-point instructions
   :header-rows: 1

   * - Check
     - Measure
     - Bound
     - Worst
     - At
   * - ``vfgelu.v`` every BF16 code
     - absolute, 33282 inputs in [-8, 8]
     - 0.03
     - 2.79e-02
     - x = 2.140625 (0x40090000)
   * - ``vfgelu.v`` dense FP32
     - absolute, 2083434 inputs in [-8, 8]
     - 0.03
     - 2.84e-02
     - x = 2.111928 (0x400729d2)
   * - ``vfrsqrt.v`` every BF16 code
     - relative, 32512 positive normals
     - 2^-7
     - 3.87e-03
     - v = 4.665243e-38 (0x017e0000)
   * - ``vfrsqrt.v`` dense FP32
     - relative, 2096072 positive normals
     - 2^-7
     - 3.90e-03
     - v = 1.830317e+19 (0x5f7e01ef)
   * - ``vfrsqrtmul.vx``
     - relative, 10241 variances
     - 2^-7
     - 3.91e-03
     - x = 0xc2489fe7, var = 0x3b1c0000
   * - ``softmax`` BF16 random
     - absolute per probability
     - 2^-7
     - 2.22e-03
     - p = 0.535156, exact 0.532938, 2 lanes
   * - ``softmax`` BF16 all equal
     - absolute per probability
     - 2^-7
     - 0.00e+00
     - p = 0.003906, exact 0.003906, 2 lanes
   * - ``softmax`` BF16 one dominant
     - absolute per probability
     - 2^-7
     - 1.93e-03
     - p = 0.566406, exact 0.564475, 2 lanes

One BF16 rounding costs up to 2^-8 in relative terms, which is half the inverse square root bound. GELU is the tightest. In segment 5 the line is up to 0.0207 off and the BF16 spacing between 2 and 4 is 2^-6, so the error there can reach 0.0207 + 2^-7 = 0.0285. The exponential adds the cut and the Q7.8 rounding of d (less than 2^-9 + 2^-16 in the argument) to its BF16 rounding.


Table contents
~~~~~~~~~~~~~~

.. list-table:: Table contents
   :header-rows: 1

   * - Index
     - ``NLU_RECIP_VALUE``
     - ``NLU_RECIP_SLOPE``
     - ``NLU_RSQRT_VALUE``
     - ``NLU_RSQRT_SLOPE``
   * - 0
     - 65534
     - 64530
     - 65533
     - 64042
   * - 1
     - 64525
     - 62572
     - 64532
     - 61192
   * - 2
     - 63548
     - 60708
     - 63576
     - 58551
   * - 3
     - 62599
     - 58919
     - 62662
     - 56097
   * - 4
     - 61679
     - 57214
     - 61785
     - 53804
   * - 5
     - 60785
     - 55580
     - 60945
     - 51669
   * - 6
     - 59917
     - 54014
     - 60138
     - 49669
   * - 7
     - 59073
     - 52514
     - 59362
     - 47795
   * - 8
     - 58252
     - 51072
     - 58615
     - 46032
   * - 9
     - 57454
     - 49692
     - 57896
     - 44381
   * - 10
     - 56678
     - 48367
     - 57203
     - 42824
   * - 11
     - 55922
     - 47094
     - 56534
     - 41356
   * - 12
     - 55187
     - 45874
     - 55887
     - 39967
   * - 13
     - 54470
     - 44698
     - 55263
     - 38656
   * - 14
     - 53772
     - 43566
     - 54659
     - 37416
   * - 15
     - 53091
     - 42477
     - 54075
     - 36244
   * - 16
     - 52427
     - 41425
     - 53508
     - 35125
   * - 17
     - 51780
     - 40415
     - 52960
     - 34069
   * - 18
     - 51149
     - 39444
     - 52427
     - 33059
   * - 19
     - 50532
     - 38502
     - 51911
     - 32104
   * - 20
     - 49931
     - 37599
     - 51409
     - 31188
   * - 21
     - 49343
     - 36722
     - 50922
     - 30318
   * - 22
     - 48770
     - 35881
     - 50448
     - 29487
   * - 23
     - 48209
     - 35062
     - 49988
     - 28697
   * - 24
     - 47661
     - 34274
     - 49539
     - 27935
   * - 25
     - 47126
     - 33516
     - 49103
     - 27213
   * - 26
     - 46602
     - 32776
     - 48678
     - 26518
   * - 27
     - 46090
     - 32063
     - 48263
     - 25849
   * - 28
     - 45589
     - 31374
     - 47860
     - 25214
   * - 29
     - 45099
     - 30709
     - 47466
     - 24602
   * - 30
     - 44619
     - 30060
     - 47081
     - 24010
   * - 31
     - 44149
     - 29434
     - 46706
     - 23446
   * - 32
     - 43690
     - 28830
     - 46338
     - 45282
   * - 33
     - 43239
     - 28239
     - 45631
     - 43269
   * - 34
     - 42798
     - 27671
     - 44955
     - 41402
   * - 35
     - 42366
     - 27118
     - 44308
     - 39664
   * - 36
     - 41942
     - 26578
     - 43689
     - 38048
   * - 37
     - 41527
     - 26060
     - 43094
     - 36533
   * - 38
     - 41120
     - 25554
     - 42524
     - 35122
   * - 39
     - 40720
     - 25059
     - 41975
     - 33797
   * - 40
     - 40329
     - 24585
     - 41447
     - 32553
   * - 41
     - 39945
     - 24121
     - 40938
     - 31380
   * - 42
     - 39568
     - 23670
     - 40448
     - 30279
   * - 43
     - 39198
     - 23229
     - 39975
     - 29241
   * - 44
     - 38835
     - 22803
     - 39518
     - 28261
   * - 45
     - 38479
     - 22391
     - 39077
     - 27337
   * - 46
     - 38129
     - 21985
     - 38650
     - 26460
   * - 47
     - 37786
     - 21595
     - 38236
     - 25626
   * - 48
     - 37448
     - 21210
     - 37836
     - 24839
   * - 49
     - 37117
     - 20841
     - 37448
     - 24092
   * - 50
     - 36791
     - 20476
     - 37072
     - 23379
   * - 51
     - 36471
     - 20123
     - 36706
     - 22699
   * - 52
     - 36157
     - 19782
     - 36352
     - 22056
   * - 53
     - 35848
     - 19446
     - 36007
     - 21438
   * - 54
     - 35544
     - 19117
     - 35672
     - 20851
   * - 55
     - 35245
     - 18798
     - 35346
     - 20289
   * - 56
     - 34952
     - 18490
     - 35029
     - 19753
   * - 57
     - 34663
     - 18187
     - 34721
     - 19243
   * - 58
     - 34379
     - 17892
     - 34420
     - 18749
   * - 59
     - 34099
     - 17600
     - 34127
     - 18278
   * - 60
     - 33824
     - 17318
     - 33842
     - 17830
   * - 61
     - 33554
     - 17047
     - 33563
     - 17394
   * - 62
     - 33287
     - 16775
     - 33291
     - 16978
   * - 63
     - 33025
     - 16513
     - 33026
     - 16578

Mesh packets
------------

Routers exchange 128-bit flits. A link carries one flit per cycle with its
virtual network, VC, head, tail and poison flags, and returns one credit bit per VC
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

Protocol rules
--------------

The mesh protocol and the shared-memory bank pipeline were model-checked
before their RTL was written. The rules below came out of that work, and
the RTL follows them. In M-1 and M-2 the RTL holds the cluster reset longer
than the model does, as those rules say.

Network interface
~~~~~~~~~~~~~~~~~

M-1. The NI keeps a count of outstanding requests for each epoch. The counts
are outside the cluster reset. A request increments the count of its epoch when
its head flit is sent, and the count is decremented when its response has
arrived whole (the one flit of a single-flit response, the tail of a burst
response), whether the response is delivered or absorbed. The model decrements
at the head, and decrementing at the tail only makes the hold of M-2 longer.

M-2. The epoch bit flips when the cluster reset is asserted, and the count of
the old epoch is then kept apart from the count of the new one. After the reset
request ends, the NI keeps the cluster in reset while the count of the old
epoch is nonzero, so every response to a request made before the reset has
arrived. The model needs less. It holds the reset only while requests of the
new epoch value, made two resets ago, are outstanding, because releasing it
earlier lets such a response match a new request (see the design review, R-3).
The longer hold of the RTL covers this, because the previous reset was held
until every request with that epoch value had its response.

M-3. A response whose epoch differs from the current one, or that arrives while
the cluster is in reset, is absorbed whole by the NI, including its data flits.

M-4. A requester issues a request only when it has reserved room for the whole
response. An error response to a read burst is shorter than the read response,
and its arrival releases the rest of the reservation.

M-5. The serving NI may wait for a credit on the response network while it holds
a request. Nothing on the response side ever waits for the request network.

M-6. An NI that has sent the head of a packet keeps its VC until the tail, also
across a cluster reset. Write data flits that the cluster can no longer supply
are sent with an empty byte mask, and the target writes nothing for them. The
target answers such a request as usual, and the requester absorbs the answer as
stale.

M-7. While its cluster is in reset, the serving NI still accepts the data flits
of an incoming write, so the VC is freed, and then answers with an error
response. An incoming read is answered at once with a one-flit error response.

M-8. When the cluster reset cuts off a read that the serving NI is answering and
the response head has already been sent, the remaining data flits are sent with
the error bit set. A requester treats a response with any such flit as an error
response. If the head has not been sent yet, the answer is a one-flit error
response. A write whose TCDM access was complete before the reset gets its
normal write response.

The error bit of a data flit is the link's ``poison`` flag. A poisoned write
data flit writes nothing.

Shared-memory bank
~~~~~~~~~~~~~~~~~~

T-1. A request granted in cycle t accesses the SRAM in cycle t+1, and its
response is valid in cycle t+2.

T-2. A partial-word write or AMO granted in cycle t reads the word in cycle t+1
and writes the merged value in cycle t+2. The bank grants nothing in cycle t+1.
Without this hold the SRAM would be read and written in one cycle.

T-3. The reservation table is read, set and cleared only in the SRAM access
cycle t+1 of a request, so it changes in grant order. A read-modify-write
clears matching reservations in its read cycle, which is equivalent because
the bank is held until its write.

T-4. An LR replaces its hart's reservation. An SC clears its own hart's
reservation whether it succeeds or not. A successful SC is a write and clears
every reservation on its word.

T-5. The AMO response returns the old value and the SC response returns the
success flag, both in cycle t+2 like every other response.

T-6. With round robin, a request waits for at most one grant to each other port
on the bank, and each of those may hold the bank for two cycles. With three
ports the model measures at most 4 cycles from request to grant, which is
2 x (ports - 1).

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
slave answers every access during the block reset, and in the cycle after
it, with ``o_pready`` low.

Inside a cluster, a core whose ``FETCH_EN`` bit is set offers its fetch from
``BOOT_ADDR`` to the instruction cache from the second cycle of its unit reset
on, so that the cache can take it in the first cycle after the reset.
This is safe because the cache is in its unit reset in the same cycles and
takes nothing, and the power controller does not count the offer as work.

Reset timing
~~~~~~~~~~~~

The block reset and the cluster reset reach the logic through registers,
so each part of the block enters and leaves reset a fixed number of cycles
after its source. Every unit of the top (each router, the memory tile, the
APB block, the debug module and each cluster) takes ``i_rst_n`` from a
register of its own, and inside a cluster the network interface, the event
unit's always-on part and every unit reset take it from a second register.
The power controller's Q-channel state is the exception. It takes
``i_rst_n`` directly, as the SoC's own controller on the same reset does, so
that both sides of the handshake enter reset in the same cycle.

In the tables, cycle 0 is the first cycle in which the source is asserted
(``i_rst_n`` low or ``ndmreset`` set) and cycle E the first cycle in which
it is deasserted again. A part is in reset in the cycles listed, which
means that its registers take their reset values at the end of each of
those cycles.

.. list-table:: Reset cycles of each part
   :header-rows: 1

   * - Part
     - Block reset
     - ``ndmreset``
   * - Power controller (Q-channel state)
     - 0 to E-1
     - not reset
   * - Routers, memory tile, APB block, debug module
     - 1 to E
     - not reset
   * - Network interface, QACTIVE and doorbells of the event unit
     - 2 to E+1
     - not reset
   * - Cluster reset, as the network interface's cluster side sees it
     - 2 to E+1
     - 1 to E
   * - Cores, vector units, shared memory, instruction cache, DMA,
       peripheral bus, event unit registers (the unit resets)
     - 2 to E+2
     - 2 to E+1

Every unit reset trails the cluster reset by exactly one cycle, except at
the start of a block reset, where the network interface, the cluster reset
and the unit resets all start in cycle 2. All unit resets of a cluster are
asserted and released in the same cycle. Two things can hold the cluster
reset beyond E, and the unit resets then follow it one cycle later: the
network interface, while it waits for responses from before the reset, and
a pending Q-channel stop, described below. As an example, a three-cycle
``ndmreset`` set in cycles 0 to 2 holds the cluster reset in cycles 1 to 3
and the unit resets in cycles 2 to 4, and the cores fetch from
``BOOT_ADDR`` from cycle 5 on. After a block reset that ends in cycle E,
the cores fetch from cycle E+3 on.

``i_rst_n`` must be held low for at least 16 cycles, as the port table
says. ``QREQn`` must be high from cycle 1 to E-1 of a block reset, the
``Q_RUN`` state the Q-channel resets to. Its value in cycle 0 is ignored,
and it can fall in E at the earliest.

Every output shows its reset value in every cycle of the block reset and up
to the cycle given below. ``o_pready``, the AXI valids, ``o_irq``,
``QACCEPTn``, ``QDENY`` and ``QACTIVE`` are gated by ``i_rst_n`` itself for
the cycles in which the logic behind them has not reached its reset yet.
After the last cycle listed an output may change. ``o_prdata``,
``o_pslverr`` and the AXI payload are defined only with their handshake.
``ndmreset`` and a Q-channel stop change none of these outputs, apart from
the Q-channel handshake itself.

.. list-table:: Outputs during a block reset
   :header-rows: 1

   * - Port
     - Reset value
     - Cycles
   * - ``o_pready``
     - low
     - 0 to E
   * - ``o_axi_arvalid``, ``o_axi_awvalid``, ``o_axi_wvalid``
     - low
     - 0 to E+1
   * - ``o_irq``
     - low
     - 0 to E+1
   * - ``o_qaccept_n``
     - high
     - 0 to E
   * - ``o_qdeny``
     - low
     - 0 to E
   * - ``o_qactive``
     - low
     - 0 to E+2
   * - ``o_axi_bready``, ``o_axi_rready``
     - high
     - every cycle (tied high)

A Q-channel stop asserts the cluster reset two cycles after the cycle D in
which the cluster decides to accept (the drain is complete and no deny
cause is present), and the unit resets one cycle after that. From D+1 on,
the power controller counts the cycles in which the unit resets are
asserted, whatever asserted them, and starts the count again from zero
after any cycle in which they are released. The clocks are gated in the
cycle after the fourth cycle of an unbroken count, and ``QACCEPTn`` falls
one cycle later. For a stop alone the counted cycles are D+3 to D+6, the
clocks are gated in D+7 and ``QACCEPTn`` falls in D+8. On the way out,
with X the first cycle in which ``QREQn`` is high again, the clocks are
enabled from X+1, ``QACCEPTn`` rises in X+2, the cluster reset is released
in X+3 and the unit resets in X+4.

A Q-channel stop never ends a release of the cluster reset early. An
asserted cluster reset is not released while a stop is pending, that is
from the cycle in which the power controller sees ``QREQn`` low in its run
state with no deny cause present, up to and including the cycle of its
decision. A stop decided while the cluster is in reset therefore follows
that reset without a break, and its count runs on from D+1. A stop that is
denied releases the cluster reset in the cycle in which ``QDENY`` rises,
unless something else holds it. If the cluster reset is released in cycle
R, a new stop is decided in R+1 at the earliest and its unit resets start
in R+4 at the earliest, so the units run for at least three cycles.

An ``ndmreset`` or a block reset is not held back in this way. One that
starts in the cycle in which the cluster reset is released (for example an
``ndmreset`` set in X+3 after a Q-channel exit, or in the cycle after the
network interface's hold ends) leaves the units out of reset for that one
cycle. The network interface's cluster side is then already in reset, so
the units can make no request to the mesh in that cycle.

As an example, take the shortest ``ndmreset``, whose unit resets are
asserted in E-1 to E+1, and a request with no deny cause whose ``QREQn``
falls in cycle F, so that D is F+1.

.. list-table:: Stop requested during the shortest ``ndmreset``
   :header-rows: 1

   * - ``QREQn`` falls
     - Decision D
     - Counted cycles
     - Clocks gated
     - ``QACCEPTn`` falls
   * - E-3
     - E-2
     - E-1 to E+2
     - E+3
     - E+4
   * - E-2
     - E-1
     - E to E+3
     - E+4
     - E+5
   * - E-1
     - E
     - E+1 to E+4
     - E+5
     - E+6
   * - E
     - E+1
     - E+2 to E+5
     - E+6
     - E+7

A request whose ``QREQn`` falls in E+1 is decided in E+2, when the cores
leave their unit reset, and is denied with ``QDENY`` high from E+3 if a
core has its ``FETCH_EN`` bit set. A core that was running before the
``ndmreset`` is a deny cause for a fall in E-3 or E-2, which then gets
``QDENY`` from F+1, but not for a fall in E-1, because its unit reset has
started by then.

After a block reset the power controller takes ``QREQn`` from cycle E on,
while every core is still in its unit reset, so a request is held and
accepted as above:

.. list-table:: Stop requested after a block reset
   :header-rows: 1

   * - ``QREQn`` falls
     - Outcome
   * - E
     - Decided in E+1 and accepted. Counted cycles E+2 to E+5, clocks gated
       in E+6, ``QACCEPTn`` falls in E+7.
   * - E+1
     - Decided in E+2 and accepted. Counted cycles E+3 to E+6, clocks gated
       in E+7, ``QACCEPTn`` falls in E+8.
   * - E+2
     - Decided in E+3, when the cores leave their unit reset, and denied
       with ``QDENY`` high from E+4 if a core has its ``FETCH_EN`` bit set.
   * - E+3 or later
     - Denied at once, with ``QDENY`` high from F+1, if a core has its
       ``FETCH_EN`` bit set.

After an accept the cores start after the exit. ``FETCH_EN`` can be written
with its access phase in E+1 at the earliest, and it does not change the
first two rows. A ``POWER_REQ`` bit written with its access phase in E+1
is seen from E+2 on. It denies a request whose ``QREQn`` falls in E+1 in
its decision in E+2, with ``QDENY`` high from E+3, and the cluster reset,
held in E+2 by the pending request, is then released in E+3 and the unit
resets in E+4. A request whose ``QREQn`` falls in E is decided before
``POWER_REQ`` is seen.

In the cycles in which a cluster's parts disagree, its ports behave as
follows:

* A hart is unavailable to the debug module exactly while its core's unit
  reset is asserted, and while ``ndmreset`` is set. A hart with a halt
  request whose unit reset is released in cycle R reads as running in R
  and as halted from R+1. In the first cycle of a Q-channel stop, the
  cores still run and answer the debug module, and that cycle's effects
  are discarded with the rest of the core.
* In the first cycle of an ``ndmreset`` or a Q-channel stop, the network
  interface takes no request from the cluster's own units and delivers no
  response to them. The units run for that one cycle and are then reset.
* In cycles 0 and 1 of a block reset the units still run on their state
  from before, and the APB block still executes an access phase in cycle
  0, although ``o_pready`` is low. All of it is cleared by the reset, and
  an access that the host holds is executed again when it completes in
  E+1. In cycle E+1 the routers and the memory tile run while the network
  interfaces are still in reset, and neither side has a flit or a credit
  to pass.
* A core in its unit reset counts as not started for the Q-channel.

A mesh request is served or refused by the serving network interface in
the cycle in which it reaches the head of the NI's port queue. If the
cluster reset, as the network interface sees it, is asserted in that cycle,
the request gets an error response. Otherwise it is taken and served, and
its shared-memory access is granted once the shared memory has left its
unit reset. A reset that starts later cuts the access off as the protocol
rules of the network interface describe. This holds for requests from
other clusters' cores, vector units and DMA and from the system bus alike.

The number of cycles a request takes to get there is fixed on a mesh with
no other traffic. A request offered in cycle s by a network interface or
the memory tile to its link, with a credit available, is on the link in
s+1. Each router on its way takes two cycles, the routers at both ends
included, and the serving NI takes one cycle to buffer the flit and one to
queue the access. With h routers on the path, the request reaches the head
of the port queue in cycle s + 3 + 2h. The memory tile sits at router
(0,0), so h is 1 + x + y for the cluster at (x, y). A system bus access
leaves the debug module's request register one cycle after the access phase
that starts it, so s is t+1 and the head of the port queue is reached in
t + 4 + 2h.

In the table below, an access is counted from cycle t, the first cycle of
the APB access phase that makes it (``PSEL`` and ``PENABLE`` high). The APB
slave answers a host register access in that cycle when it is out of reset,
and a DMI access one cycle later. Each entry gives the first cycle t from
which the access gets its normal outcome. Before it, the access gets the
outcome given in the last column.

.. list-table:: First access served after a reset
   :header-rows: 1

   * - Access
     - Block reset
     - ``ndmreset``
     - Q-channel exit
     - Outcome before
   * - Host register, ``DOORBELL`` or DMI register access
     - E+1
     - any
     - any
     - ``o_pready`` low until E
   * - Abstract command to a hart with a halt request
     - not applicable
     - E+3
     - X+5
     - ``cmderr`` 4
   * - System bus access to the shared memory of a cluster h routers away
     - any
     - E-3-2h
     - X-1-2h
     - ``sberror`` 2
   * - AXI transfer
     - E+2
     - any
     - any
     - no valid from cycle 0 to E+1

An access phase that starts during the block reset is held with
``o_pready`` low and completes in E+1, a host register read then with the
register's reset value. A DMI access with its access phase in E+1
completes in E+2. The debug module is reset with the block, so after a
block reset a halt request cannot be pending, and every system bus access
the host can make after the reset reaches the cluster after its cluster
reset has ended. As an example, take
the last cluster of the large build, at (1,1) with h = 3. A system bus read
whose ``sbaddress0`` write has its access phase in cycle X-7 is served
after a Q-channel exit, and one in X-8 gets ``sberror`` 2. A doorbell
written with its access phase in E+1 after a block reset raises QACTIVE in
cycle E+4.

The host makes ``ndmreset`` with two ``dmcontrol`` writes. Each DMI access
takes an APB transfer of three cycles, so back-to-back writes give the
shortest pulse the ports can make, three cycles. Shorter pulses cannot be
made at the ports, but the cycles in the first table hold for a pulse of
any length.

Power
-----

Every unit of a cluster except its network interface, its event unit and
its power controller runs on a gated clock. A unit's clock is enabled only
while it has work or a request is waiting at its input, and a gated unit
accepts no transfer. Gating is invisible to software, except that the
activity counters count the enabled cycles of their units and that a core's
own counters (``mcycle`` and the event counters) do not advance while its
clock is gated.

.. list-table:: Clock domains of a cluster
   :header-rows: 1

   * - Domain
     - Units
     - Enabled while
   * - Core ``k``
     - Scalar core and its data-port router
     - The core runs, has an access, fetch or vector instruction in flight,
       or offers one. A core whose only access in flight is a pending wait
       load is gated, as is a core in WFI, halted or not yet started. A
       response, an interrupt, a debug request, ``FETCH_EN`` or a wait
       cancel enables it in the cycle it arrives.
   * - Vector unit ``k``
     - Sequencer, lanes with their NLUs, load-store unit
     - The unit is not idle or the core offers an instruction.
   * - Instruction cache
     - Shared cache, tags and every core's L0
     - A fetch, a refill, a flush or a miss event is in flight or offered.
   * - DMA
     - Queue, engine and staging buffer flops
     - A descriptor is queued or in flight, a register access is offered, or
       a completion event is being signalled.
   * - Peripheral bus
     - Core access arbiter and cache control registers
     - An access is offered or answered, or a miss is counted.
   * - Shared memory
     - Crossbar, and behind it each bank's own gate
     - A request is offered or in flight.
   * - Always on
     - Network interface, event unit, power controller, cluster reset
     - Always.

Every enable is forced on while any unit reset of the cluster is asserted,
because the reset is synchronous, except while the cluster is stopped.
Inside the always-on network interface, each entry of its receive buffers
and of its serving queues is clocked only in the cycle in which it is
written. These entries hold no reset value, so their gates are not forced
on by a reset.

When the last participant arrives at a barrier, the wait loads of the other
participants complete two cycles later and each waiting core issues its next
instruction within 8 cycles of the arrival.

The Q-channel follows the AMBA low-power interface. When ``QREQn`` falls
the cluster answers with ``QDENY`` at once if any core is awake or halted
in debug, a core has a wake cause pending, the DMA has a descriptor
queued or active, or ``POWER_REQ`` is set. A core in WFI or with a pending
wait load counts as asleep, and so does a core that has not started and has
its ``FETCH_EN`` bit clear. A core that is out of its unit reset with its
``FETCH_EN`` bit set but has not started yet counts as awake, because it is
about to boot. Otherwise the cluster waits until
the DMA, the network interface (both sides, both networks), every
outstanding load, remote access and cache refill, and every vector queue,
pipe and load-store unit of the cluster have drained, then asserts the
cluster reset, gates its clocks and drives ``QACCEPTn`` low. Wait loads do
not count for the drain. A wake cause (an event for a waiting core, an
enabled event interrupt, a debug halt request, a wait cancel or a failed
posted store of any core, whatever its interrupt enables) that arrives
during the drain turns the answer into a deny. A drain that has not
finished after 4096 cycles is also denied. A deny cause present in the
cycle ``QREQn`` falls (F) drives ``QDENY`` high from F+1. Otherwise the
request is decided in F+1, so a core that wakes or leaves its unit reset
in that cycle gives ``QDENY`` from F+2.

On accept the unit resets are held for at least four cycles with the
clocks running, the clocks are then gated, and ``QACCEPTn`` falls one cycle
later. When ``QREQn`` rises again, ``QACCEPTn`` rises two cycles later, the
clocks are enabled at least two cycles before the unit resets are released,
and each core whose ``FETCH_EN`` bit is set fetches from ``BOOT_ADDR``. The
reset timing section gives every cycle.
