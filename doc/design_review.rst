Design review
=============

The architecture was reviewed before design work by reviewers who had no
part in it, working concrete cases through it. A second review of the plan
added the cases R-1 to R-4. Each row gives the failing case, how serious it
is, the fix, and the test or run that covers it. The status column says
whether that test exists and passes on the current RTL. The known-issues
list in the README repeats every row that is not yet covered.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 20 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - DR-1
     - ``sw a,X; sw b,X; lw X`` with X in DRAM: AXI orders nothing across
       IDs, so the load can return old data and X can end as ``a``. With X
       in remote shared memory the serving network interface can grant the
       accesses out of order on different word ports.
     - serious
     - The AXI bridge holds a read or write that overlaps an outstanding
       write, and a write that overlaps an outstanding read. The serving
       network interface picks its shared-memory port by address.
     - ``make test-memtile`` (store, store, load to one DRAM word with IDs
       completed out of order); top-level remote case in ``make test``;
       top ``mesh_order`` (a store in one cluster and a load of the same
       DRAM word in the next, ordered by a FENCE and an AMO flag)
     - passes (``make test-memtile``, top ``ordering`` and ``mesh_order``
       on both builds). In ``mesh_order`` on seed 1, 41 racing reads on
       the small build and 79 on the large one reached the AXI port within
       8 cycles of the write response to their word, which shows them
       waiting in the bridge, and every load after the unfenced flag
       already saw the new value.
   * - DR-2
     - A chained ``vse32`` and a later ``vle32`` of one hart to one word:
       a lane of the load is granted before the lane of the store.
     - serious
     - A vector memory instruction that overlaps an older one still in the
       load-store unit waits until all of the older one's requests are
       granted.
     - ``make test-vector`` (store then load and load then store under bank
       contention)
     - passes
   * - DR-3
     - Remote vector load responses return out of order and would be
       written in arrival order with the chaining count advanced.
     - serious
     - Remote element requests carry the element index as tag, responses
       are put in place by it, and the chaining count moves only over the
       contiguous completed prefix.
     - ``make test-vector`` (out-of-order network responses chained into an
       ALU instruction)
     - passes in the unit test and in the top-level ``mesh_vector``
       (remote unit-stride, strided and indexed accesses chained to an ALU
       instruction).
   * - DR-4
     - A 256-element softmax sum formed at 16 bits overflows, and small
       terms round to zero.
     - serious
     - ``vwredsum`` and ``vwredsumu`` are in the subset, and the reciprocal
       takes a 32-bit scalar.
     - ``make test-nlu-accuracy`` (all-equal row and one-dominant row
       against float64)
     - passes (also top ``softmax_equal`` and ``softmax_dominant``)
   * - DR-5
     - A barrier arrival store overtakes the hart's own queued vector
       stores, so a released core reads a stale tile.
     - serious
     - FENCE waits for the hart's vector memory instructions and posted
       stores. Software puts a FENCE before the arrival.
     - Top-level four-core tile exchange in ``make test``
     - passes (top ``tiles``)
   * - DR-6
     - A router gated while it is owed credits never counts the returning
       credit, and the VC stalls for good.
     - serious
     - A router and the network interface's injection side stay clocked
       while owed a credit or while a credit arrives.
     - ``make test-router`` (isolated single-flit packets with gating) and
       the credit-conservation assertion. The top-level tests now run with
       every cluster gate active and the router gates unchanged.
     - passes, and the credit proof of ``make formal`` holds
   * - DR-7
     - A cluster reset in mid-burst leaves a packet without its tail, a cut
       off remote read is never answered, and a stale refill matches a new
       tag.
     - serious
     - The network interface pads started packets, answers cut-off and new
       requests with error responses, and discards stale responses by epoch
       and by counting (see R-3).
     - Top-level ``ndmreset`` cases in ``make test``
     - passes at unit level (``make test-memtile``) and in the top-level
       ``reset_ndmreset_traffic``, ``reset_refill`` and ``debug_ndmreset``.
   * - DR-8
     - ``vlse32`` with base ``0x1000_0000``, stride 2, vl 3 passes a
       first-and-last check with a misaligned middle element. A stride of
       ``0x8000_0000`` wraps. A load from a stopped cluster fails late.
     - serious
     - The fast path needs an aligned base, a stride that is a multiple of
       the element size, no overflow and a range in the local shared memory
       and one PMP region. Everything else is serialized, and an error
       response is a fault of its element.
     - ``make test-core`` (three directed traps with vstart checked)
     - passes
   * - DR-9
     - The Q-channel drain waits for wait loads that only a wake completes,
       a wake during the drain is lost on deny, and a halt of a core at a
       barrier never completes.
     - serious
     - Wait loads do not count for the drain, event status is sticky, and a
       halt request or enabled interrupt cancels a wait load.
     - ``make test-ebp`` (wait cancel); Q-channel cases in ``make test``;
       ``make test-power`` (accept with every core on a wait load, deny on
       a wake during the drain); ``make formal-fm_power_qchannel`` (a deny
       cause before the drain never accepts)
     - wait cancel passes (``make test-ebp``), and the top-level
       ``qchannel_deny_event``, ``power_barrier`` and
       ``debug_barrier_halt`` pass.
   * - DR-10
     - A cluster held in reset with its clocks gated never sees the
       synchronous reset and resumes from its old state.
     - serious
     - The reset is asserted with clocks running before they are gated, and
       clocks run a cycle before the reset is released.
     - Top-level stop, rewrite boot code, restart in ``make test``;
       ``make formal-fm_power_qchannel`` (reset for four cycles with clocks
       running before the gate, clocks on before the release, cluster and
       unit reset registers as built); ``make test-power`` (the exit
       releases the cluster register in X+3 and the unit registers in
       X+4); top ``reset_skew`` (a hart reads as unavailable in X+3 and
       halts from X+5); top ``reset_qchannel_boot``,
       ``reset_qchannel_ndmreset``, ``reset_qchannel_exit`` and
       ``reset_qchannel_in_ndmreset`` (a request as the cores leave a block
       reset, an ndmreset or a stop, or inside the shortest ndmreset, is
       answered in the cycle the Q-channel and reset timing rules give)
     - passes (top ``qchannel_stop`` with the cluster gates active,
       ``reset_skew`` on both builds, ``make test-power`` and the proof;
       the four Q-channel reset tests on the small build, seeds 1 to 5)
   * - DR-11
     - The strided range check in one stage needs a 16x16 multiply and a
       32-bit compare in 2.5 ns.
     - serious
     - The product goes through the core's multiplier in execute, the
       compares are in the memory stage, the decision at write-back.
     - ``make synth`` timing of the core
     - passes: ``make pnr PNR_TOP=fm_core`` signs off at 2500 ps with +23.0 ps setup at the slow corner and +874.9 ps at the fast corner.
   * - DR-12
     - The small build cannot reach the softmax cycle target.
     - minor
     - The targets are held on the large build. The small build's figures
       are reported.
     - Softmax measurement on the large build in ``make test``
     - passes on the large build: the warm second row of ``softmax_target`` takes 250 cycles on every core, alone and four at once, on seeds 1 to 5. The small build takes 564 (reported only). The vector unit alone takes 229 and 461 (``make test-vector``).
   * - DR-13
     - Always-on activity counters use most of the gating allowance.
     - minor
     - Each counter is clocked by its own unit's enable.
     - Gating measurement in ``make test`` (top ``gating_barrier``);
       ``make test-ebp`` (each counter against its own random enable)
     - passes: ``make test-ebp``, and top ``gating_barrier`` with 99.69% of the large cluster's flop bits gated and 99.33% of the small cluster's, with every entry of the NI's buffers on its own gate.
   * - DR-14
     - Reloading B for every dot product caps the GEMM at 67%.
     - minor
     - The kernel loads each word of B once for four rows, with one accumulator per row.
     - ``gemm`` and ``gemm_target`` in ``make test-top``
     - passes: 14.08 MACs per cycle per core over the compute loop of the slowest core (88.0% of peak) on seeds 1 to 3 (``gemm_target``).
   * - DR-15
     - Both ways' tags in one RAM word let one refill rewrite the other
       way's tag.
     - minor
     - Tags are flops, one array per way.
     - ``make test-icache`` (two cores missing into one set)
     - passes
   * - DR-16
     - ``vse32 (a0); lw (a0)`` with the store in write-back while the load
       is in the memory stage.
     - minor
     - The overlap check covers vector memory instructions from the memory
       stage on.
     - ``make test-core`` (the sequence back to back)
     - passes
   * - DR-17
     - A 16-beat read response is 17 flits, so DMA reads reach 16/17 of
       the AXI rate.
     - minor
     - None needed. No target depends on it.
     - DMA throughput measurement in ``make test``
     - passes in the unit test (``make test-dma``: 16.0 bytes per cycle from DRAM, 15.1 to DRAM)
   * - R-1
     - ``vsoxei32`` with equal indices: lanes 0 and 1 meet on one bank,
       the arbiter favours lane 1, and element 0 is written last.
     - serious
     - Ordered indexed stores issue an element only after every earlier
       element has been granted.
     - ``make test-vector`` (ordered indexed store with equal indices)
     - passes
   * - R-2
     - A core in WFI with vector work still queued, or with a posted store
       whose error arrives during the drain, is stopped by the Q-channel.
     - serious
     - Vector queues, pipes and load-store units count for the drain, and
       any wake cause, interrupts and halt requests included, turns the
       answer into a deny.
     - Q-channel cases in ``make test``
     - passes at unit level (``make test-ebp``) and in the top-level
       ``qchannel_vector`` and ``power_store_error``.
   * - R-3
     - Two quick cluster resets flip the epoch bit back, so a refill from
       before the first reset matches a new request.
     - serious
     - The network interface counts outstanding requests across resets and
       holds the cluster reset until every earlier response has been
       absorbed.
     - ``make model`` (mesh protocol model) and a top-level double
       ``ndmreset`` case in ``make test``
     - the model passes and finds the counterexample without the hold
       (``make model``, ``make model-counterexample``), and
       ``make test-memtile`` holds the reset until stale responses are
       absorbed. Top ``reset_epoch`` and ``reset_epoch_load`` pass on both
       builds. They pulse ``ndmreset`` twice while a refill or a core load
       with 2000 to 3000 cycles of latency is out. On seed 1 the refill
       left at cycle 42, the resets ran from 148 to 211 and the response
       came at 2554, on both builds. The cluster stayed in reset until
       then and ran the new boot line, whose own read returned the new
       value. The cluster is also held after the first reset until the
       refill is back, as the reset section of the interface
       specification asks, so no request is made between the two resets.
   * - R-4
     - ``vluxei32 v8,(a0),v8`` with an error at element 2 after element 5
       was written: the restart uses element 5's data as its index.
     - serious
     - A serialized indexed load whose destination overlaps its index
       register issues one lane group at a time, buffers its responses and
       writes only the elements before the first error.
     - ``make test-vector`` (overlapping indexed load with an error
       response)
     - passes. The restart gives the undisturbed result. Rows commit in
       order and an error stops the commit, which alone already keeps
       element 5 from being written.
   * - R-5
     - ``vadd.vv v24,v28,v28`` and ``vmul.vv v4,v8,v12`` at SEW 32,
       LMUL 4 start in the same cycle. The ALU issues groups 0 to 3 in
       cycles 1 to 4 opposite the multiply pipe, then waits in cycles 5 to
       7 and ends in cycle 11 instead of 8. Because the multiply write delay
       (7) minus the ALU's (2) is odd, an ALU group in bank b in cycle s
       meets the multiply pipe either on R0 (multiply in bank b) or on W1
       in cycle s+2 (booked by the multiply group of bank b five cycles
       earlier). While the multiply pipe issues every cycle the ALU never
       issues, so ``vrequant.vx v8,v16,a0`` at LMUL 8 chained into
       ``vmax.vx v8,v8,x0`` runs the max in cycles 16 to 31, after the
       requantize, instead of from cycle 9.
     - serious
     - Give every arithmetic pipe a write delay of the same parity (ALU 3,
       multiply 7 and NLU 9, or ALU 2, multiply 8 and NLU 10). A pipe that
       starts beside a streaming one then finds the opposite bank free on
       its read ports and on W1, and loses at most one cycle. Moving only
       the multiply pipe to 8 is not enough, because dot products and NLU
       instructions then lose three or four cycles in every eight groups on
       R2 and W1. The latency table gives the delays that the bookings use.
     - ``make test-vector``: ``vadd.vv`` at LMUL 1 to 8 dispatched 0 to 3
       instructions into 16 back-to-back dot products, checking that the ALU
       waits at most one cycle for a bank port and that the dot products
       stay back to back, and ``vrequant.vx v8,v16,a0`` at LMUL 8 chained
       into ``vmax.vx v8,v8,x0``, checking that every max group issues at
       most one cycle after its chaining bound
     - passes. The write delays are now ALU 3, multiply 7 and NLU 9. The max
       runs in cycles 9 to 24 of the requantize's 0 to 15 (it used to wait
       for the end of the requantize). Softmax stays at 237 cycles and
       back-to-back ``vdot4.vv`` at 16 MACs per cycle.
   * - R-6
     - A compare books W1 of both banks, so it issues only in cycles in
       which no other pipe writes two cycles later. ``vmslt.vv v1,v2,v3``
       dispatched in cycle 10 beside 32 back-to-back dot-product groups
       issues in cycles 37 and 38, and beside an NLU stream at SEW 32 in
       cycles 39 and 40. Booking only the bank of the mask word does not
       help. That bank is 1 only for groups 8 to 15 at SEW 8 and 0
       otherwise, while the compare's reads alternate, so the groups of one
       parity meet a multiply stream on R0 or on W1 in every cycle,
       whatever the write delays are.
     - minor
     - The destination of a compare stays whole in the scoreboard until
       the compare completes, so its mask words need no fixed write cycle.
       The mask unit keeps each finished mask word and writes it through W1
       of its bank in the first cycle that no booking holds, and the
       compare completes after its last word is written. Compare groups
       then need only their read ports.
     - ``make test-vector``: ``vmslt.vv`` at SEW 8, 16 and 32 and LMUL 1
       to 8 dispatched into 16 back-to-back dot products and beside
       ``vrsqrt.v`` at LMUL 8, with the mask result checked against the
       model and the issue cycles printed
     - passes. The mask unit merges the groups of one word, queues words
       (four entries) and writes them in free W1 cycles. The compare
       completes after its last word. A compare that issued 1 of its 16
       groups while the dot products ran now issues all of them (see the
       measured results in the architecture).
   * - R-7
     - ``sw t2,0(t3)`` to DRAM (posted), ``vse32.v v8,(a1)`` to local
       shared memory, ``fence``, then a barrier arrival. The sequencer holds
       the ``vse32`` until the posted store is acknowledged, so in the
       cycle after the acknowledge no posted store is outstanding and the
       load-store unit is still empty. A FENCE that waits until the
       load-store unit is empty, as the architecture now states it, retires
       there. The arrival goes out and a released core can read the tile
       before the ``vse32`` writes it.
     - serious
     - FENCE waits until the core's table of vector memory ranges is empty
       (every vector memory instruction of the hart has retired) and no
       posted store is outstanding, as the interface specification
       requires. The sentence in the architecture is corrected to match.
     - ``make test-top`` (``fence_vector_store``: core 0 stores to DRAM,
       stores a tile with ``vse32``, fences and arrives at a barrier, and
       core 1 checks the tile from its last word and the DRAM word at
       once, in eight rounds)
     - passes on both builds in lockstep. The core already waited for
       an empty issue queue and an idle vector unit, which covers the case.
       FENCE now also waits for the range table to be empty, as specified.
       On a copy whose FENCE waits only for the issue queue and the posted
       store, the test fails (core 1 reads the previous round's tile).
   * - R-8
     - A 16-bit NLU group issues over two cycles and its two results leave
       the NLU a cycle apart, but the rule books W1 for one write cycle per
       group. ``vexp.vx v16,v8,a0`` at SEW 16 issues group 0 in cycles 0
       and 1, with results in cycles 9 and 10 for bank 0.
       ``vmul.vv v4,v6,v6`` at SEW 32 issues group 0 in cycle 3 and books
       cycle 10 in bank 0. If the NLU booked only cycle 9, two writers meet
       on W1 in cycle 10. The NLU also stays two cycles in one bank, so
       the statement that two pipes settle in opposite banks does not hold
       for it.
     - minor
     - State whether a 16-bit group books both of its write cycles or
       writes once, nine cycles after its second issue, and give that in
       the latency table.
     - ``make test-vector``: ``vexp.vx`` at SEW 16 and LMUL 2 and 4 with
       ``vmul.vv`` and ``vadd.vv`` that become ready 0 to 9 cycles after its
       first group (every offset is checked to occur), results checked
       against the model, with the lane's and the arbiter's write-booking
       assertions on
     - passes. Each of the two issues of a 16-bit group books W1 for its own
       write cycle, as the latency table and the port rules now say.
   * - R-9
     - ``vluxei32.v v8,(a0),v16`` at SEW 8 and LMUL 1 (vl 32 in the large
       build) takes index group k (bank k mod 2) and data group k div 4
       (bank 0 for k below 4) in batch k. The port rule takes the bank from
       "that group". Read as the data group, it gives bank 0 for batch 1,
       so a ``vmul.vv`` issuing an odd group in that cycle gets R1 of bank
       1 together with the index read.
     - minor
     - State that the VLSU asks for R1 in the bank of the index group and
       for R3 in the bank of the data group.
     - ``make test-vector``: ``vluxei`` and ``vsoxei`` with 8-, 16- and
       32-bit indices at every other SEW and LMUL 1 and 2, each beside
       ``vmul.vv`` and ``vadd.vv`` at LMUL 4, checked against the model
     - passes. The RTL already asked for R1 by the index group's word and
       for R3 by the data group's word, and the port rules now say so.
   * - R-10
     - With a register per unit loaded from the cluster reset register, a
       cluster whose ``FETCH_EN`` bits are clear gets a three-cycle
       ``ndmreset``. The enables are forced only while the cluster register
       is low, so the idle units' clocks stop before their registers, if
       they sit on the gated clocks, load the release. The shared memory
       stays in reset, every remote and system bus access to it gets an
       error, and its harts read as unavailable. A Q-channel restart fails
       the same way.
     - serious
     - Every unit reset register runs on the ungated clock, and the power
       controller sees the AND of the unit resets as its cluster reset,
       so it forces the enables until the last unit register is released
       and counts the reset cycles of a stop from them. ``fm_cluster``
       asserts that each unit register equals the cluster register one
       cycle earlier.
     - top ``reset_idle_cluster`` (both builds): a cluster with
       ``FETCH_EN`` clear after the block reset, after a Q-channel stop and
       restart and after back-to-back ``ndmreset`` writes, each followed by
       a system bus write and read of its shared memory and ``dmstatus`` of
       every hart
     - passes on both builds (``make test-top-small`` and
       ``make test-top-large``)
   * - R-11
     - ``ndmreset`` of two cycles with a remote load out. If the NI's
       cluster side took its reset from a unit register, its epoch would
       flip one cycle late, the reset hold would reach the cluster register
       one cycle after it had already risen, and the units would run for
       one cycle between two resets. The epoch then flips back, the old
       response counts against the new epoch, and the cluster stays in
       reset for good.
     - minor
     - The NI's cluster side takes a copy of the cluster reset register
       itself (same inputs, same cycle), so the hold arrives as it did with
       one register. ``fm_cluster`` asserts that no unit register rises
       while the hold is up.
     - top ``reset_epoch``, ``reset_epoch_load``, ``reset_refill`` and
       ``reset_ndmreset_traffic`` with the assertion on; top ``reset_skew``
       (the three-cycle ``ndmreset`` of back-to-back ``dmcontrol`` writes,
       which is the shortest the host can make because every DMI write
       takes a three-cycle APB transfer, with commands and system bus reads
       on both sides of the cycle the specification gives);
       ``make formal-fm_power_qchannel`` (``ndmreset`` of any length, one
       and two cycles included, through the cluster and unit reset
       registers into the power controller)
     - passes on both builds, in the proof and with the assertion on. A
       one- or two-cycle pulse cannot be made at the ports, so the NI's
       epoch and hold with such a pulse are covered only by the assertion.
   * - R-12
     - If the APB block took its reset from a register of its own, an
       access phase in the first cycle of the block reset could complete,
       and a write to ``FETCH_EN`` or ``BOOT_ADDR`` would be reported done
       and then cleared.
     - minor
     - The APB block, the debug module, the routers and the memory tile
       keep taking ``i_rst_n`` directly, so ``o_pready`` stays low from the
       first cycle of the block reset.
     - top ``block_reset`` (PREADY low from the second cycle of the reset
       to its end, an APB access in the first cycle after it); top
       ``reset_skew`` (a ``BOOT_ADDR`` read with its access phase in cycle
       0 of the block reset is held with ``o_pready`` low until E and
       returns the reset value, reads in E-1 and E complete in E, and
       ``o_pready`` is low in every cycle of five block resets)
     - superseded by R-36. The APB block now takes its reset from a
       register of its own, and a gate on ``i_rst_n`` keeps ``o_pready`` low
       from cycle 0 of the block reset.
   * - R-13
     - ``sw a1, 0(a0)`` to the local shared memory retires at write-back
       while it still waits in the core's request queue. If the port holds
       it for two cycles, its store trace record comes after the commit
       record of its instruction, and the core testbench pairs later stores
       with the wrong instructions.
     - minor
     - The store trace shows a store in the cycle after it enters the
       request queue, with the data later driven on the port.
     - ``make test-core``: every program with a random share of stores held
       at the port for one to six cycles (``+store_hold``), and
       ``core_directed/port_hold`` (stores held for 1, 3 and 6 cycles, each
       followed by two ALU instructions)
     - passes. With the trace taken at acceptance, ``port_hold``,
       ``rv32i_loadstore`` and ``random_1`` fail on every seed.
   * - R-14
     - ``lw a0, 0(a1)`` loses its bank for one cycle and is followed by ALU
       instructions. Its trace record now waits two cycles for the value, so
       the four-entry record queue reaches its hold and one cycle of
       conflict costs two cycles of write-back.
     - minor
     - The record queue has five entries and holds write-back at four. One
       cycle of waiting at the port costs nothing and two cycles cost two,
       as the same wait cost in the memory stage before.
     - ``make test-core``: ``core_directed/port_hold`` (a local load held
       for 0, 1 and 2 cycles before eight ALU instructions, checking the
       cycle count and the testbench's count of trace hold cycles)
     - passes. With four entries it fails at the one-cycle case.
   * - R-15
     - The follow start of the load-store unit lets C start unchecked.
       ``vle32.v`` at LMUL 8 (A) is handed over with the decode register
       empty, so the generator goes idle while A drains. A one-batch
       ``vle32.v v1, (a1)`` (B) reaches the decode register and starts
       from the idle generator, and C comes right behind it. A permission
       formed in B's start cycle from B and the stale copy of A reads 1 in
       the next cycle, when B has issued its only batch, so C starts
       without being checked against B. With C = ``vse32.v v2, (a1+4)``,
       C's lane 0 and B's lane 1 go to the same word, and if another port
       holds that bank for a cycle, C's store can win and B loads C's data.
       With C a serialized remote load, C shares the unit and aligns the
       ring before B's row, so its network tags name the wrong rows.
     - serious
     - The permission (``follow_ok_r``) is formed from the instructions
       that the decode register and stage 1 will hold in the next cycle.
       Any start or decode-register load clears it, and it needs a running
       instruction in stage 1 that is neither masked nor serialized and is
       not being handed over. ``p_follow_handover`` checks the result.
     - ``make test-vector``: the sequence with C a store whose lane 0
       meets B's lane 1 while that bank is held for 1 to 4 cycles, and
       with C a serialized remote load, each with B sent 0 to 9 cycles
       after A's handover, checked against the model with
       ``p_no_request_over_older_store`` and ``p_serial_alone`` on
     - passes on both builds. With the permission formed without these
       conditions, the first case of the sequence stops at
       ``p_start_free``.
   * - R-16
     - Every unmasked start from the decode register skipping the init
       cycle puts the older-slot select, two range compares and the
       queue-empty term of the store-overlap rule in front of the
       scoreboard query. Each compare is about half a 32-bit add, about
       0.6 to 0.9 ns in all, on the hazard path that has the worst slack
       in ``fm_vector`` (+0.305 ns).
     - serious
     - Only a start with the registered permission (R-15) skips the init
       cycle. A start into an idle generator, behind a masked instruction
       or behind an overlapping store keeps it.
     - ``make test-vector``: ``vlsu_masked_gap`` and ``vlsu_overlap_gap``
       measure the init cycle (gaps of 2 and 6 cycles). Timing:
       ``make synth SYN_TOP=fm_vector SYN_HIERARCHICAL=1``
     - passes. The gaps hold on both builds, and ``fm_vector`` has a worst
       slow-corner setup slack of +219.4 ps before placement, on the path
       through the follow-start select into the scoreboard (+304.9 ps
       before the change).
   * - R-17
     - Masked after masked. With the handover at the last issue, an idle
       stage 1 no longer means an empty generator. A masked A whose last
       batch is held in stage 2 by a full lane queue for three cycles or
       more lets a masked M start, pass its init and mask cycles and
       overwrite the mask copy. A's batch then leaves stage 2 with M's
       mask, so a masked store writes bytes that are masked off.
     - minor
     - A masked instruction starts only when no batch is left in the
       generator. ``p_masked_start_idle`` checks it.
     - ``make test-vector``: the assertion in every run, including the
       overlapping pairs with held lanes, and ``vlsu_masked_entry_gap``
       (a masked LMUL 8 load starts 6 cycles after the last request of the
       load before it). No directed test holds a masked batch in stage 2.
     - passes on both builds
   * - R-18
     - The specification gave a gap of 0 between any two plain accesses.
       A third access waits until the first one has committed, 9 cycles
       after its last request, so with three LMUL 1 ``vle32.v`` the third
       waits 6 cycles after the second. The gap also grows when the next
       access arrives late or the scoreboard holds its first batch.
     - minor
     - The timing table gives the conditions of the gap of 0 and a row for
       the access after the next one.
     - ``make test-vector``: ``vlsu_load_gap`` and ``vlsu_three_loads``
     - superseded by R-26. With five instruction slots the third load
       follows the second without a gap, and ``vlsu_three_loads`` now
       checks a gap of 0 after each of the first two loads.
   * - R-19
     - "One more batch when the base is not word aligned" is wrong for
       short accesses: ``vle8.v`` with ``vl`` = 4 at ``base mod 4`` = 2
       takes one batch, not two.
     - minor
     - The specification gives ``ceil((base mod 4 + bytes) / (4 x LANES))``.
     - ``make test-vector``: ``vlsu_batch_count`` (4 and 4 x ``LANES``
       bytes at ``base mod 4`` = 2)
     - passes on both builds
   * - R-20
     - An unmasked access behind a masked one was allowed to follow in the
       text, but the permission excludes a masked instruction in stage 1,
       and no row gave its timing.
     - minor
     - One rule: an unmasked access behind a masked one keeps the init
       cycle, and the timing table gives its gap of 2 cycles.
     - ``make test-vector``: ``vlsu_masked_gap``
     - passes on both builds
   * - R-21
     - Widths left at four rows and two queue entries. ``i_window`` of
       ``fm_vlsu_commit`` is 3 bits, the unused count of the lane queues
       in ``fm_vlsu_port`` is 2 bits against a 3-bit count, the copy of
       the queues behind ``p_no_request_over_older_store`` is written for
       two entries, the module headers and the architecture still say two
       entries and four rows, and the gating table's source hash is stale.
     - minor
     - The window and ``i_window`` take ``LSU_ROW_W + 1`` bits, the unused
       count follows the queue depth, the copy shifts over any depth, and
       the headers, the architecture and the gating table are updated.
     - ``make lint-large lint-small``, ``p_shadow_head`` in every
       ``make test-vector`` run, ``make test-gating-table``
     - passes: lint on both builds, the copy check in every run of
       ``make test-vector`` and the regenerated gating table
   * - R-28
     - A response VC that can move starves behind a request VC of its own
       port. The request VC is eligible only in every other cycle, because
       its output VC gets one credit back in every other cycle. The port's
       round-robin offers the request whenever it is eligible, and the
       response's output grants another port in exactly the cycles in which
       the response is offered, so in the separable allocator as first
       proposed neither VC ever moves.
     - serious
     - An offer that loses is held while its VC keeps requesting, and the
       port's pointer moves only on a fresh pick, so a released VC goes
       last. A VC that keeps requesting is granted within 20 cycles, and
       ``a_bounded_wait`` of ``fm_router_allocator`` checks it.
     - ``formal-fm_router_allocator_wait`` (the bound for free requests)
       and its cover run (a wait of 19 cycles is reached);
       ``a_bounded_wait`` in ``make test-router``, ``make test-memtile``
       and the top-level tests; a copy of the allocator without the hold
     - passes: both proofs, ``make test-router`` on seeds 1 to 3 with both
       benches, ``make test-memtile`` and the 75 tests of
       ``make test-top-small``. The copy
       without the hold fails ``a_bounded_wait`` in both benches of
       ``make test-router``.
   * - R-29
     - The two virtual networks are now coupled at every input port. A
       response VC waits while a request VC of its port holds the offer,
       up to four cycles per flit at an output with five sources, where
       the old allocator let it pass.
     - minor
     - The architecture gives the wait per flit and the 20-cycle bound,
       which is what the argument that responses drain now rests on.
       The mesh protocol model abstracts each network to one channel per
       destination and does not see the coupling.
     - The bound as in R-28. Response bandwidth under request traffic on
       other outputs is not measured by ``make test-router``.
     - documented; the bandwidth is not measured
   * - R-30
     - The estimate of the select wiring counted only the registered output
       selects. The read pointers stay, and each one now meets the VC's
       credit return bit at every bit of the port bus, so the selects fall
       from 160 lines to 120 (80 read pointers, 20 credit return bits and
       20 output selects), not to 25.
     - minor
     - The estimate is restated from the synthesized netlist. Each port bus
       sits beside its own buffers, and only the 20 port buses and their 20
       output selects need to cross the core.
     - ``make synth SYN_TOP=fm_router``: 6,601 multiplexer cells (4,725
       AO32, 1,378 AO221 and 498 AO22) against 10,656 before, and 25,992
       cells in all against 30,511; ``make grt PNR_TOP=fm_router``
     - measured up to global routing: 29% less wire, and the selects
       lead in the busiest M2 and M3 cells. ``make pnr PNR_TOP=fm_router``
       then routes with no DRC violation and signs off at both corners.
   * - R-31
     - The proposal quoted the slack of the design it replaces. The new
       allocation path runs through two arbiters in series.
     - minor
     - The slack of the new RTL is measured. The port request is an AND-OR
       of the offered VC's one-hot output requests, with no encoder or
       decoder between the two arbiters.
     - ``make synth SYN_TOP=fm_router``, ``make grt PNR_TOP=fm_router``
     - passes: worst +929.8 ps at the slow corner before placement (a link
       input through route computation into a VC count), against
       +1089.9 ps before, and +395.6 ps at global route against +675.4 ps
   * - R-32
     - The encoding of ``st_input_r`` was not stated, but the router bench
       and the router proofs read it as port times four plus VC.
     - minor
     - ``st_input_r`` keeps that encoding, formed from the output
       arbiter's port index and the offered VC's index.
     - ``make test-router`` (its credit sums read ``st_input_r``),
       ``formal-fm_router_credit`` and ``formal-fm_router_packet``
     - passes
   * - R-33
     - With the cluster reset held while a stop is pending, an ``ndmreset``
       can still start in the cycle in which the cluster reset is
       released: set in X+3 after a Q-channel exit, in the cycle after the
       NI hold ends, or in the cycle in which a pending stop is denied. The
       units then run for one cycle, and a check that every release lasts
       three cycles fails on timing the host can make.
     - minor
     - The rule is that a Q-channel stop never ends a release early. A
       stop decided while the cluster is in reset follows it without a
       break, and one requested after the release leaves the units out of
       reset for at least three cycles. ``p_unit_release_held`` in
       ``fm_cluster`` lets a unit register fall within two cycles of its
       release only when ``ndmreset`` or the NI hold pulled the cluster
       register down. The reset timing section says that an ``ndmreset`` or
       a block reset can still follow a release by one cycle, and that the
       NI's cluster side is then already in reset.
     - ``p_unit_release_held`` in every top-level test;
       ``make formal-fm_power_qchannel`` (``a_release_held``, with
       ``ndmreset`` and the hold as a free source, and the cover
       ``c_stop_hold``); top ``reset_qchannel_in_ndmreset`` and
       ``reset_qchannel_ndmreset``
     - passes in the proof, where ``a_release_held`` also fails at step 6
       of a bounded run with the hold removed, and in ``make
       test-top-small`` on seed 1 with the assertion on.
       ``reset_qchannel_in_ndmreset`` and ``reset_qchannel_ndmreset``,
       rewritten from the reset timing section, pass on the small build,
       seeds 1 to 5 (QACCEPTn low from E+4, E+5 and E+6 for falls in E-3 to
       E-1, and from E+7 for a fall in E).
   * - R-34
     - A block reset during a Q-channel handshake, with the power
       controller on a reset register of its own. The SoC's controller
       withdraws ``QREQn`` from the first cycle of the reset, but the state
       machine runs on for two cycles: a stop in ``Q_REQUEST`` sees
       ``QREQn`` rise without an answer, a deny cause raises ``QDENY`` after
       the request is gone, and a stop in ``Q_GATE`` lowers ``QACCEPTn``
       for two cycles. The handshake assumption and assertions of
       ``fm_power`` fail.
     - minor
     - The Q-channel state takes ``i_rst_n`` directly through the cluster
       input ``i_qchannel_rst_n`` and is in reset from cycle 0, like the
       SoC's controller. ``QREQn`` is required high from cycle 1 to E-1
       only. The power controller runs from E, while every core is still in
       its unit reset.
     - ``make test-power`` (a stop before a block reset); ``make
       formal-fm_power_qchannel`` (the power controller on ``i_rst_n``, the
       cluster and unit registers behind the top's register, ``QREQn`` free
       from E); top ``reset_qchannel_boot``
     - passes in ``make test-power`` (seeds 1 to 3) and in the proof.
       ``reset_qchannel_boot`` passes on the small build, seeds 1 to 5,
       with QACCEPTn falling in E+7 for a request in E.
   * - R-35
     - The harness's Q-channel and interrupt monitors check the outputs
       from cycle 1 of every block reset. With the APB block and the
       power controller on reset registers, ``o_irq`` is random in cycle 1
       at power-up and the Q-channel outputs until cycle 3, so nearly every
       top-level test fails in its first reset.
     - minor
     - ``fm_top`` gates ``o_irq``, ``QACCEPTn``, ``QDENY`` and ``QACTIVE``
       with ``i_rst_n``, as it gates ``o_pready`` and the AXI valids, so
       every output shows its reset value in every cycle of the block
       reset. The outputs table of the reset timing section gives the last
       cycle of each.
     - ``make test-top-small``: every test starts from random state, and
       the Q-channel and interrupt monitors check every block reset
     - passes: ``make test-top-small`` on seed 1, 75 of 75, with the
       rewritten reset tests.
   * - R-36
     - An APB write with its access phase in cycle 0 of a block reset is
       executed by the APB block, which still runs on its old reset
       register value, while ``o_pready`` is held low. A ``POWER_REQ``
       write then pulses QACTIVE in cycles 2 and 3, and the outputs could
       take new values in cycles 0 to 2. This replaces the case of R-12:
       the access is no longer reported done and then cleared, but it is
       executed without being reported.
     - minor
     - The output gates of R-35 hide any such value at the ports. The reset
       timing section states that the units run in cycles 0 and 1 and that
       an access phase of cycle 0 is cleared by the reset and executed
       again when the host's held access completes in E+1. The fix of R-12
       (the APB block on ``i_rst_n``) is replaced by the ``o_pready`` gate.
     - top ``reset_skew`` (a ``BOOT_ADDR`` read with its access phase in
       cycle 0 of the block reset, held until E+1); top ``block_reset``
       (``o_pready`` low through the reset)
     - passes on the small build, seeds 1 to 5; ``reset_skew`` sees the
       held read complete in E+1.
   * - R-37
     - ``csrw mip`` or ``csrs mip`` with bit 16 set sets the bit, so
       software raises local interrupt 16 without a failed store. A
       clearing write in the same cycle as a failed store also drops the
       failure.
     - minor
     - A write to ``mip`` can only clear bit 16. A failed store in the same
       cycle as a clearing write leaves the bit set, as an event does in
       ``EVT_STATUS``. ``a_posted_err_kept`` in ``fm_core_csr`` checks that
       every failure leaves the bit pending.
     - ``make test-core``: ``mip_local16`` (``csrw``, ``csrs``, ``csrrw``
       and ``csrrs`` with bit 16 set, with the bit clear and set by a
       failed store, then ``csrc`` and ``csrw`` clearing it)
     - passes on seeds 1 to 3 and on the reference model. The RTL before
       the fix fails its first check on every seed.
   * - R-38
     - WFI in user mode with ``mstatus.TW`` clear raises an
       illegal-instruction exception, although the interface specification
       makes it legal.
     - minor
     - The CSR unit hands ``mstatus.TW`` to the decoder, which makes WFI
       illegal only in user mode with TW set. A legal WFI in user mode
       sleeps and wakes as one in machine mode does. TW and the privilege
       both come from registers, and a CSR write or MRET flushes the
       younger instructions, so the decoder never sees a stale value.
     - ``make test-core``: ``wfi_user`` (a WFI in user mode woken by the
       external interrupt), and ``trap_illegal`` for TW set
     - passes on seeds 1 to 3 and on the reference model. The RTL before
       the fix traps at the WFI on every seed. The test accepts ``mepc`` at
       the WFI or after it, because the standalone reference model takes an
       interrupt that wakes a WFI at the WFI itself. The core's ``mepc``
       after a wake is checked in machine mode by ``wfi_irq_boundary``.
   * - R-39
     - ``mie`` keeps bits 3, 7 and 17 to 31, although the core has no
       interrupt behind them and the reference model keeps only bits 11
       and 16.
     - minor
     - Only bits 11 and 16 of ``mie`` can be written, and the others read
       zero. The interface specification now says so.
     - ``make test-core``: ``mie_bits`` (all ones written and read back,
       and each set and clear form)
     - passes on seeds 1 to 3 and on the reference model. The RTL before
       the fix fails its first check on every seed.
   * - R-40
     - The instruction-cache control block answers a read of ``FLUSH`` and
       a write of ``MISSES`` with an error, so the core takes an access
       fault where the event unit and the DMA would return zero or ignore
       the write.
     - minor
     - The block follows the rule of the other two: a read of ``FLUSH``
       returns zero, a write of ``MISSES`` is ignored, and only an
       unmapped offset is an error. The interface specification now gives
       the rule once, for every cluster peripheral block.
     - top-level ``register_rules`` (a read of ``FLUSH`` and a write of
       ``MISSES``, compared with the reference model in lockstep)
     - passes on the small build, seeds 1 to 3. The RTL before the fix
       fails it on every seed with an access fault on the read of
       ``FLUSH``.
   * - R-41
     - The special-results table of the interface specification gives
       0xFFFF for ``vrecmul.vx`` whenever v / sum >= 2, but its own steps
       give 0xFFFE for v = 2 and sum = 1, and the RTL and the reference
       model follow the steps.
     - minor
     - The steps decide, and the table now says that a quotient near 2
       can come out a code or two under 0xFFFF.
     - top-level ``nlu_corners`` (every special result of the table,
       including v = 2 with sum = 1)
     - passes on the small build, seeds 1 to 3.

The separable switch allocation of the router was reviewed from a written
proposal against the RTL, the router proofs and the bench, with a cycle
model of the proposed allocator but without simulation, and R-28 to R-32
came out of that review. The review worked these cases through and found
them sound: one grant per port and per output, credits spent only on a
grant and returned only from the traversal, back-to-back grants of one VC,
a link flit that loses in its arrival cycle, two heads racing for one
output VC, a tail and a new head on one output VC in consecutive cycles,
gating, and a reset in mid-traffic.

   * - R-22
     - A serialized ``vse32.v`` with ``vl`` = 16 to a remote range whose
       third element (lane 2 of row 0 in the large build) gets an error
       response. The pending error keeps element 3 in its queue, so row 0
       never completes, the commit never reaches the error and the
       instruction never completes.
     - serious
     - The commit takes the row of the first error of a serialized
       instruction once every lane below the failing one has arrived, and
       the abort clears the unsent lanes.
     - ``make test-vector``: ``vlsu_serial_fault_lanes`` in the directed
       run ``serial_store_fault`` (serialized LMUL 2 loads and stores
       starting 0 to 4 x (2 x LANES + 1) bytes below the error window, so
       the first error falls in every lane of rows 0 and 1, with early,
       late and random error responses)
     - passes on both builds, seeds 1 and 2. On the RTL before the fix the
       stores hang whenever the first error is not in the last lane (24 of
       30 unit-stride store cases on the large build, 9 of 18 on the
       small).
   * - R-23
     - A serialized strided store with local and remote elements. Lane 1
       holds local element 1 on a busy bank with remote element 5 queued
       behind it, and lane 2 sends local element 6, because a local element
       was compared only with the remote elements at the queue heads. An
       error on element 5 then leaves element 6 written.
     - serious
     - A serialized store sends one element at a time in element order, and
       nothing while a network request is outstanding or an error has
       arrived.
     - ``p_serial_store_order`` and ``p_serial_store_oldest`` in every
       ``make test-vector`` run, and ``vlsu_serial_store_order`` in the
       directed run ``serial_store_fault``: indexed stores (the bench's
       only error responses are in one DRAM window, and no strided store
       of up to 16 elements reaches it between two local elements in
       other lanes) with an earlier local element held on a busy bank for
       4, 12 or 40 cycles ahead of a faulting remote one
     - passes on both builds, seeds 1 and 2. On the RTL before the fix,
       seed 2 writes 8 words past the fault on the large build and 2 on
       the small.
   * - R-24
     - The lane request registers: if a grant in the same cycle counted as
       queue room, ``i_tcdm_req_ready`` would reach the stall of stage 4,
       stage 1 and the scoreboard query, a new path from the shared-memory
       arbitration into the scoreboard.
     - minor
     - Queue room is the lane queue's own count. The grant only moves an
       entry into the request register.
     - ``make synth SYN_TOP=fm_vector SYN_HIERARCHICAL=1``, the worst paths
       of the load-store unit and the paths into the lane request outputs
     - passes. The lane and network request outputs start at their request
       registers (134 ps to ``o_tcdm_req_valid``) and otherwise only at the
       reset input. The load-store unit's worst path has +492.7 ps at the
       slow corner, and the worst paths from a grant end in the port's own
       registers with +1269.8 ps.
   * - R-25
     - Five instruction slots with a one-bit slot field in the lane entries:
       a store of slot 0 and a load of slot 2 to one word look like one
       instruction, so ``p_no_request_over_older_store`` cannot fire. The
       row, stage and flush slots have the same width.
     - minor
     - Every slot field is ``LSU_SLOT_W`` bits wide.
     - ``make lint``, and the assertion in every ``make test-vector`` run
     - passes on both builds
   * - R-26
     - LMUL 1 loads A to F start every other cycle from cycle f. F finds
       A's slot free in f+10 only if A's slot is released at the edge of
       its done decision (end of f+9), not when ``o_vdone`` is shown, and
       only if the handover stays in the cycle after the last issue.
       Otherwise every sixth load leaves a hole.
     - minor
     - The slot is released at the done decision, ``o_vdone`` takes its id
       from a register written at that edge, and the handover stays in the
       cycle after the last issue.
     - ``make test-vector``: ``vlsu_three_loads`` (gap 0 after each of the
       first two loads) and ``vlsu_short_load_run`` (eight LMUL 1 loads)
     - three loads request in 6 consecutive cycles and eight in 16, with
       no idle cycle, on both builds, seeds 1 and 2.
   * - R-27
     - The store trace came from the queue head at its pop. With request
       registers a store is accepted from a lane register or from the
       network register, and the lockstep checker would see the wrong
       cycle or lane.
     - minor
     - A record comes from a granted lane register and from the accepted
       network register, in the lane of its element.
     - ``make test-top-small`` (every store compared in lockstep, remote
       vector stores in ``mesh_vector`` and ``serial_store``)
     - passes

The full-rate request path of the load-store unit (eight rows, four-entry
lane queues and the follow start) was reviewed from a written proposal
against the RTL and the proposal's cycle traces, without simulation, and
R-15 to R-21 came out of that review.

The lane request registers and the five instruction slots of the
load-store unit were reviewed from a written proposal against the RTL.
The cases were worked by hand, and R-22 was also run on a copy of the
testbench. R-22 to R-27 came out of that review.

The registered block reset of every unit and the hold of the cluster reset
during a pending stop were reviewed from a written proposal against the
interface specification, the RTL and the top-level harness, without
simulation, and R-33 to R-36 came out of that review.

The interface specification was read against the RTL without simulation,
and R-37 to R-40 came out of that reading. The reference model already
followed the specification in all four cases. R-41 came out of the
top-level test of the NLU's special results, which was written from the
specification without the RTL.

The core's registered data request and the per-unit reset registers were
reviewed from a written proposal against the interface specification, the
architecture and the RTL, and R-10 to R-14 came out of that review.

The register-file banks and the two memory instructions in flight were
reviewed from the architecture and the interface specification without the
RTL, and the cases were worked cycle by cycle from the documented rules.
R-5 to R-9 came out of that review. These rules held in every case tried:

* The overlap rule of the load-store unit gives the ordering the
  specification promises for a store then an overlapping load, a load then
  an overlapping store, and two stores to one word, partial stores
  included, because the bank grants nothing while a read-modify-write
  holds it. The same holds for ranges that meet only in their first or
  last word with a misaligned base, for strided ranges with a negative or
  zero stride, and for unit-stride accesses with nonzero ``vstart``. Words
  that a load fetches outside its range never reach the register file.
* A trap stays precise, because a serialized instruction never shares the
  load-store unit and the core issues nothing after it.
* The sequencer's hold behind older scalar stores and the core's table of
  vector memory ranges keep the hart's scalar and vector accesses in
  program order with two memory instructions in flight.
* Chaining between a load and its consumer is safe when the bank arbiter
  delays the consumer. Read ranges move only when a group issues, and the
  load writes through W0, which never waits.
* A dot product at full rate beside a unit-stride or strided load and
  store shares no port. LMUL 8 groups, the reduction result and the read
  of ``v0`` land in the banks the architecture gives.
* The reduction delay ``REDUCE_LAUNCH_DELAY + log2(4 * LANES) + 2`` gives 8
  and 7, the NLU writes after one operand register and ``NLU_LATENCY``, and
  ``vl - 1`` of the strided product fits in 9 bits (at most 255).

The plan for the BF16 and FP8 paths was reviewed in the same way before
its design work, and DR-18 to DR-23 came out of that review.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 20 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - DR-18
     - ``vfredsum.vs`` at SEW 32 and LMUL 8 gives each lane's accumulator
       a new element in every cycle, and an FP32 add does not fit in one
       2.5 ns cycle. A pipelined adder still holds the last groups when
       the tree starts and the ALU clock gate closes, and a deeper shared
       tree would cost the Q7.8 softmax 12 cycles (262 against its target
       of 256).
     - serious
     - Group ``g`` goes to accumulator ``g mod 4`` of its lane, so the
       adder has four cycles per element, and the accumulators start at
       -0. ``vfredsum.vs`` has its own launch delay, tree latency and W1
       booking, and the ALU clock gate stays open while the adder holds an
       element. The integer reductions, ``vfredmax.vs`` and
       ``vfredmin.vs`` keep their latency.
     - ``make test-vector`` and top ``fp_reduce`` (the three reductions at
       LMUL 1 to 8, masked, beside the other pipes, against the model);
       top ``softmax_target`` unchanged
     - passes (``make test-vector``, top ``fp_reduce`` on both builds, ``softmax_target`` at 250 cycles on seed 1)
   * - DR-19
     - FP8 results of the NLU cannot meet the error bounds. E4M3
       GELU(2.9) = 2.895 rounds to 3.0 (0.105 off), an E4M3 probability
       of 0.97 is at least 0.03 off, and an E4M3 1/sqrt(0.9) at least 5%.
     - serious
     - The NLU returns BF16 only, and FP8 comes from converting the BF16
       result. The bounds apply to BF16 results over the requirements'
       ranges (over [-8, 8] the GELU segment error plus half a BF16 ulp
       stays below 0.03).
     - ``make test-nlu-accuracy`` (every BF16 input code of each
       floating-point NLU instruction against float64)
     - passes (worst 0.0284 for GELU, 2.2e-3 per probability, 3.9e-3 relative for the inverse square root)
   * - DR-20
     - Conversions in the multiply pipe and stage 8 of the NLU reach one
       shared rounding unit in the same cycle, and nothing books it.
     - serious
     - ``fm_vfpu`` has its own rounding to the narrow formats, and the NLU
       rounds to BF16 on its own.
     - top ``fp_nlu_convert`` (a conversion stream beside a ``vfexp.vx``
       stream, against the model)
     - passes (top ``fp_nlu_convert`` on both builds)
   * - DR-21
     - With FP8 result formats, an NLU overflow such as exp(7) in E4M3 has
       no defined result, and an E5M2 infinity does not convert exactly.
     - minor
     - Gone with the FP8 results (DR-19). A BF16 overflow is an infinity,
       and the specification lists every special result.
     - ``make test-nlu`` and top ``fp_nlu_corners`` (every floating-point
       special result)
     - passes (``make test-nlu``, top ``fp_nlu_corners`` on both builds)
   * - DR-22
     - ``vfdot4.e4m3`` with ``vd`` = -0 and four -0 products gives -0 by
       IEEE addition but +0 when an exact fixed-point sum is added to
       ``vd``.
     - minor
     - A zero result takes its sign as IEEE addition of ``vd`` and the four
       products gives it, so it is -0 only when every term is -0.
     - ``make test-vfpu`` (directed signed-zero cases), ``make
       test-fp-model`` and the random top-level programs
     - passes (``make test-vfpu``, ``make test-fp-model``, random programs)
   * - DR-23
     - The plan said narrow codes sit zero-extended as ``vrequant.vx``
       leaves an int8, but ``vrequant.vx`` sign-extends. It also gave the
       large build's dot-product rates as figures per core.
     - minor
     - Conversions to a narrow format zero-extend, and conversions from one
       ignore the upper bits. Rates are given per lane (4 FP8 and 2 BF16
       multiply-accumulates per cycle).
     - top ``fp_convert`` (nonzero upper bits) and top ``fp_rate`` on both
       builds
     - passes (top ``fp_convert`` on both builds, ``fp_rate`` at 4.00 and 2.00 on both builds)

The specification of the floating-point instructions was then read against
the plan by a reviewer who had no part in either, before the lane RTL was
written. FR-1 to FR-5 came out of that reading. FR-6 was found while the
sum reduction was built.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 20 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - FR-1
     - ``vfexp.vx`` with max = ``0x3B00_1000`` (2^-9 + 2^-20) and x = 0.
       The text said the difference is rounded once to Q7.8, which gives
       d = -1 and ``0x3F7F_0000``, but its steps cut both operands to
       units of 2^(W-150) first, which gives d = 0 and 1.0. Two models
       written from the text differed on 390 of 100,000 random pairs.
     - minor
     - The steps stand. The text now says that both operands are cut
       before their difference is rounded, gives this pair as an example,
       and bounds the argument error by 2^-9 + 2^-16.
     - ``make test-nlu`` (the pair above and ``0x4380_0040`` against
       ``0x4348_0001``, checked against the text and then the RTL)
     - passes
   * - FR-2
     - The suggested floating-point NLU stages put GELU's multiply and
       its 29-bit add in stage 7, against the one-multiply rule of the
       same section, and said stage 8 only selects between e and e + 1,
       although the leading-one position p is found in stage 8.
     - minor
     - The intercept enters the stage 7 multiplier as one more row of its
       partial products, as the Q7.8 GELU's product already does in the
       RTL, and the text says so. Stage 8 adds p to ``sc + 127``.
     - ``make synth SYN_TOP=fm_nlu`` and ``make test-nlu``
     - passes (``fm_nlu`` +351.4 ps before placement and +91.8 ps after layout)
   * - FR-3
     - ``vfredsum.vs`` at ``vstart`` = 2 and ``vl`` = 8. The working notes
       of the design summed elements 2 to 7 where the specification
       raises an illegal-instruction exception, and the core decode and
       the model followed the notes at first.
     - minor
     - The specification decides. The core decode, the model and the core
       test now raise the exception, as for the integer reductions.
     - ``make test-core`` (``fp_illegal``), top ``fp_rules`` (each
       floating-point reduction at a nonzero ``vstart``, with ``vstart``
       kept)
     - passes (``fp_illegal``, top ``fp_rules`` on both builds)
   * - FR-4
     - ``vgelu.v`` with a ``vs1`` field of 5, or ``vexp`` with ``funct3``
       ``000``. The text named the illegal forms of the new instructions
       but not those of the integer custom-0 instructions, so one model
       could trap where another ignores the field.
     - minor
     - The text lists the forms of every integer custom-0 instruction and
       makes any other form, a nonzero ``vs1`` field of a unary one and an
       unlisted ``funct6`` illegal, which is what the core and the model
       already did.
     - ``make test-core`` and ``make test-refmodel`` (``fp_illegal``, which
       also tries the integer forms)
     - passes
   * - FR-5
     - The floating-point accuracy table left out ``vfrsqrtmul.vx``, the
       instruction that LayerNorm uses, whose truncation of x to 16 bits
       differs from ``vfrsqrt.v``.
     - minor
     - A row for ``vfrsqrtmul.vx`` against the inverse square root bound.
     - ``make test-nlu-accuracy``
     - passes (3.9e-3)
   * - FR-6
     - A ``vfredsum.vs`` books its W1 write 34 cycles ahead in the large
       build and 26 in the small one, further than any other pipe books
       (at most 9), and two of them write at least 2 x ``LANES`` cycles
       apart. The one-cycle fallback that the plan gave it can never be
       taken, and its logic and cover point could never be reached.
     - minor
     - ``vfredsum.vs`` has no fallback. Its booking always holds, and an
       assertion in the reduction tree checks that its write cycle is
       free. ``vfredmax.vs``, ``vfredmin.vs`` and the integer reductions
       keep theirs.
     - ``make test-vector`` (the assertion, ``vfredsum.vs`` beside a
       stream of dot products)
     - passes

The clock gates on the entries of the network interface's buffers, which
bring the small build's cluster within the gating target, were given to a
reviewer who had no part in them. The reviewer ran the gated FIFO against
the ungated one on the same random traffic with the test enable toggling and
resets in mid-operation, and found no functional fault. GR-1 to GR-4 are the
faults that came out of it.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 30 20 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - GR-1
     - The netlist reset bench of the network interface leaves the new
       test-enable input open, so in the check of a netlist every entry
       gate latches an unknown enable, a mode that never occurs in the
       cluster.
     - minor
     - The bench ties the test enable low, as the cluster does in function.
     - ``make gls-units`` (``fm_ni``)
     - fails in cycle 1 only, on ``o_busy``, ``o_outstanding`` and
       ``o_reset_hold`` (README known issues)
   * - GR-2
     - The power section of the interface specification still called the
       network interface always on, and said that a reset forces every
       enable on, which the entry gates are not.
     - minor
     - The section states that each entry is clocked only when written and
       that, holding no reset value, the entries are not forced on.
     - none (document)
     - done
   * - GR-3
     - ``fm_gated_fifo`` repeats the pointer, count and assertion logic of
       ``fm_fifo``.
     - minor
     - None yet. A parameter and a test-enable port on ``fm_fifo`` would
       serve both, but would change the port list of every FIFO instance,
       and so the netlist of every unit.
     - ``make test-memtile`` and the top-level tests, which run both FIFOs
     - open (README known issues)
   * - GR-4
     - The gating table counts a synchronous read port that Yosys makes of
       a FIFO's storage as flop bits of its own, 1,026 bits of the
       network interface's FIFOs in the small build before the change. The
       gated figures of both builds carry the same count in other, gated
       domains.
     - minor
     - None yet. The count should take only the storage, and a read
       register only where the RTL has one.
     - ``make gating-bits``, top ``gating_barrier``
     - open (README known issues); the target holds either way
