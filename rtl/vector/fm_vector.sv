// Vector unit of one core: sequencer, lanes with their NLUs, load-store unit
module fm_vector
  import fm_pkg::*;
  import fm_vector_pkg::*;
#(
    parameter int LANES = LARGE_LANES,
    parameter int CLUSTERS = LARGE_CLUSTERS,
    parameter int TCDM_BYTES = LARGE_BANKS * LARGE_BANK_WORDS * 4,
    parameter int L2_BYTES = LARGE_L2_BYTES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    input logic [1:0] i_cluster_id,
    input logic [1:0] i_core_id,
    input logic [3:0] i_hart_id,

    // Issue queue and completions, to and from the core
    input  logic   i_vq_valid,
    input  vinsn_t i_vq,
    output logic   o_vq_ready,
    output logic   o_vdone_valid,
    output vdone_t o_vdone,
    output logic   o_vmem_retire,
    output logic   o_idle,
    input  logic   i_scalar_store_pending,

    input logic [3:0][ 7:0] i_pmp_cfg,
    input logic [3:0][31:0] i_pmp_addr,
    input logic             i_priv_user,

    // One shared-memory port per lane
    output logic      [LANES-1:0] o_tcdm_req_valid,
    output tcdm_req_t [LANES-1:0] o_tcdm_req,
    input  logic      [LANES-1:0] i_tcdm_req_ready,
    input  logic      [LANES-1:0] i_tcdm_rsp_valid,
    input  tcdm_rsp_t [LANES-1:0] i_tcdm_rsp,

    // Remote elements through the network interface
    output logic         o_ni_req_valid,
    output ni_word_req_t o_ni_req,
    input  logic         i_ni_req_ready,
    input  logic         i_ni_rsp_valid,
    input  ni_word_rsp_t i_ni_rsp,

    output logic o_perf_vstall,

    // Verification output, which synthesis may leave unconnected
    output store_trace_t [LANES-1:0] o_trace_vstore
);

  localparam int NUM_DONE = 5;

  // Sequencer and scoreboard
  logic [3:0] uop_valid;
  uop_t uop;
  logic [3:0] uop_ready;
  sb_query_t [3:0] query;
  logic [3:0] sb_hazard;
  logic [3:0] hazard;
  logic [VRF_BANKS-1:0][VRF_READ_PORTS-1:0][VROW_W-1:0] read_row;
  logic [VRF_BANKS-1:0] w1_booked;
  logic [TREES-1:0] tree_slot;
  sb_read_update_t [3:0] read_update;
  sb_event_t [3:0] mask_read;
  sb_write_update_t [3:0] write_update;
  sb_event_t [NUM_DONE-1:0] done;
  vdone_t [NUM_DONE-1:0] done_info;

  // Lane connections
  logic [LANES-1:0][LANE_VREG_WORDS-1:0][31:0] v0;
  pipe_issue_t alu_issue;
  logic [LANES-1:0][3:0] alu_active;
  logic [LANES-1:0][3:0] alu_mask_bits;
  vrf_write_t [LANES-1:0] alu_write;
  logic alu_write_mask;
  vrf_write_t alu_scalar_write;
  logic [LANES-1:0][31:0] lane_a;
  logic [LANES-1:0][31:0] lane_b;
  logic [LANES-1:0][3:0] lane_compare;
  logic [LANES-1:0][3:0][31:0] red_acc;

  pipe_issue_t mul_issue;
  vrf_write_t [LANES-1:0] mul_write;
  pipe_issue_t nlu_issue;
  vrf_write_t [LANES-1:0] nlu_write;

  // Element enables that only the ALU uses, and stages that only time the lane clocks
  logic [LANES-1:0][3:0] mul_active;
  logic [LANES-1:0][3:0] mul_mask_bits;
  pipe_stage_t [MUL_WRITE_DELAY-1:0] mul_stages;
  logic [LANES-1:0][3:0] nlu_active;
  logic [LANES-1:0][3:0] nlu_mask_bits;
  pipe_stage_t [NLU_WRITE_DELAY-1:0] nlu_stages;
  logic unused_pipe_outputs;

  assign unused_pipe_outputs = ^{mul_active, mul_mask_bits, mul_stages, nlu_active, nlu_mask_bits,
                                 nlu_stages};

  // Clocks of the multiply and NLU controllers, the lane pipes and the
  // load-store unit
  logic [SB_ID_W:0] mul_pending_r;
  logic [SB_ID_W:0] nlu_pending_r;
  logic [SB_ID_W:0] lsu_pending_r;
  logic mul_clk_en;
  logic mul_clk;
  logic nlu_clk_en;
  logic nlu_clk;
  logic lsu_clk_en;
  logic lsu_clk;
  logic mul_in_flight;
  logic nlu_in_flight;

  logic [VADDR_W-1:0] lsu_raddr_data;
  logic [VADDR_W-1:0] lsu_raddr_index;
  logic [LANES-1:0][31:0] lsu_data;
  logic [LANES-1:0][31:0] lsu_index;
  vrf_write_t [LANES-1:0] lsu_write;

  fm_vseq #(
      .LANES   (LANES),
      .NUM_DONE(NUM_DONE)
  ) u_seq (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_vq_valid            (i_vq_valid),
      .i_vq                  (i_vq),
      .o_vq_ready            (o_vq_ready),
      .i_scalar_store_pending(i_scalar_store_pending),
      .o_uop_valid           (uop_valid),
      .o_uop                 (uop),
      .i_uop_ready           (uop_ready),
      .i_query               (query),
      .o_hazard              (sb_hazard),
      .i_read_update         (read_update),
      .i_mask_read           (mask_read),
      .i_write_update        (write_update),
      .i_done                (done),
      .i_done_info           (done_info),
      .o_vdone_valid         (o_vdone_valid),
      .o_vdone               (o_vdone),
      .o_idle                (o_idle),
      .o_stall               (o_perf_vstall)
  );

  // Register-file bank ports of all lanes
  fm_vbank_arbiter #(
      .LANES(LANES)
  ) u_bank_arbiter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_query    (query),
      .i_sb_hazard(sb_hazard),
      .o_hazard   (hazard),
      .o_read_row (read_row),
      .o_w1_booked(w1_booked),
      .o_tree_slot(tree_slot)
  );

  // ALU pipe with the mask unit and the reduction tree
  fm_valu_ctrl #(
      .LANES(LANES)
  ) u_alu (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_uop_valid   (uop_valid[PIPE_ALU]),
      .i_uop         (uop),
      .o_uop_ready   (uop_ready[PIPE_ALU]),
      .i_v0          (v0),
      .i_w1_booked   (w1_booked),
      .i_tree_slot   (tree_slot),
      .o_query       (query[PIPE_ALU]),
      .i_hazard      (hazard[PIPE_ALU]),
      .o_read_update (read_update[PIPE_ALU]),
      .o_mask_read   (mask_read[PIPE_ALU]),
      .o_write_update(write_update[PIPE_ALU]),
      .o_done        (done[0]),
      .o_done_info   (done_info[0]),
      .o_reduce_done (done[1]),
      .o_issue       (alu_issue),
      .o_active      (alu_active),
      .o_mask_bits   (alu_mask_bits),
      .i_lane_a      (lane_a),
      .i_lane_b      (lane_b),
      .i_lane_compare(lane_compare),
      .i_red_acc     (red_acc),
      .o_write       (alu_write),
      .o_write_mask  (alu_write_mask),
      .o_scalar_write(alu_scalar_write)
  );

  assign done_info[1] = '0;

  // Controller and load-store clocks
  //
  // Each unit counts the micro-ops handed to it and not yet done. A multiply
  // or NLU micro-op is done at the write stage of its last group, and the
  // load-store unit is done once its queues, rows and responses have drained,
  // so after that clock the unit is empty and may stop. Forced on in reset
  // because the reset is synchronous.
  function automatic logic [SB_ID_W:0] pending_next(logic [SB_ID_W:0] pending, logic handed,
                                                    logic finished);
    return pending + (SB_ID_W + 1)'(handed) - (SB_ID_W + 1)'(finished);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_pending_r <= '0;
      nlu_pending_r <= '0;
      lsu_pending_r <= '0;
    end else begin
      mul_pending_r <= pending_next(mul_pending_r, uop_valid[PIPE_MUL], done[2].valid);
      nlu_pending_r <= pending_next(nlu_pending_r, uop_valid[PIPE_NLU], done[3].valid);
      lsu_pending_r <= pending_next(lsu_pending_r, uop_valid[PIPE_LSU], done[4].valid);
    end
  end

  assign mul_clk_en = uop_valid[PIPE_MUL] || (mul_pending_r != '0) || !i_rst_n;
  assign nlu_clk_en = uop_valid[PIPE_NLU] || (nlu_pending_r != '0) || !i_rst_n;
  assign lsu_clk_en = uop_valid[PIPE_LSU] || (lsu_pending_r != '0) || !i_rst_n;

  fm_clock_gate u_mul_gate (
      .i_clk    (i_clk),
      .i_en     (mul_clk_en),
      .i_test_en(i_test_en),
      .o_clk    (mul_clk)
  );

  fm_clock_gate u_nlu_gate (
      .i_clk    (i_clk),
      .i_en     (nlu_clk_en),
      .i_test_en(i_test_en),
      .o_clk    (nlu_clk)
  );

  fm_clock_gate u_lsu_gate (
      .i_clk    (i_clk),
      .i_en     (lsu_clk_en),
      .i_test_en(i_test_en),
      .o_clk    (lsu_clk)
  );

  // Multiply pipe
  fm_vpipe #(
      .LANES      (LANES),
      .KIND       (PIPE_MUL),
      .WRITE_DELAY(MUL_WRITE_DELAY)
  ) u_mul (
      .i_clk         (mul_clk),
      .i_rst_n       (i_rst_n),
      .i_uop_valid   (uop_valid[PIPE_MUL]),
      .i_uop         (uop),
      .o_uop_ready   (uop_ready[PIPE_MUL]),
      .i_v0          (v0),
      .o_query       (query[PIPE_MUL]),
      .i_hazard      (hazard[PIPE_MUL]),
      .o_read_update (read_update[PIPE_MUL]),
      .o_mask_read   (mask_read[PIPE_MUL]),
      .o_write_update(write_update[PIPE_MUL]),
      .o_done        (done[2]),
      .o_issue       (mul_issue),
      .o_active      (mul_active),
      .o_mask_bits   (mul_mask_bits),
      .o_stages      (mul_stages),
      .o_write       (mul_write)
  );

  assign done_info[2] = '0;

  // Non-linear pipe
  fm_vpipe #(
      .LANES      (LANES),
      .KIND       (PIPE_NLU),
      .WRITE_DELAY(NLU_WRITE_DELAY)
  ) u_nlu (
      .i_clk         (nlu_clk),
      .i_rst_n       (i_rst_n),
      .i_uop_valid   (uop_valid[PIPE_NLU]),
      .i_uop         (uop),
      .o_uop_ready   (uop_ready[PIPE_NLU]),
      .i_v0          (v0),
      .o_query       (query[PIPE_NLU]),
      .i_hazard      (hazard[PIPE_NLU]),
      .o_read_update (read_update[PIPE_NLU]),
      .o_mask_read   (mask_read[PIPE_NLU]),
      .o_write_update(write_update[PIPE_NLU]),
      .o_done        (done[3]),
      .o_issue       (nlu_issue),
      .o_active      (nlu_active),
      .o_mask_bits   (nlu_mask_bits),
      .o_stages      (nlu_stages),
      .o_write       (nlu_write)
  );

  assign done_info[3] = '0;

  // Groups on their way through the lane pipes, one stage bit per cycle
  always_comb begin
    mul_in_flight = 1'b0;
    for (int stage = 0; stage < MUL_WRITE_DELAY; stage++) begin
      mul_in_flight = mul_in_flight || mul_stages[stage].valid;
    end
    nlu_in_flight = 1'b0;
    for (int stage = 0; stage < NLU_WRITE_DELAY; stage++) begin
      nlu_in_flight = nlu_in_flight || nlu_stages[stage].valid;
    end
  end

  // Load-store unit
  fm_vlsu #(
      .LANES     (LANES),
      .CLUSTERS  (CLUSTERS),
      .TCDM_BYTES(TCDM_BYTES),
      .L2_BYTES  (L2_BYTES)
  ) u_lsu (
      .i_clk           (lsu_clk),
      .i_rst_n         (i_rst_n),
      .i_cluster_id    (i_cluster_id),
      .i_core_id       (i_core_id),
      .i_uop_valid     (uop_valid[PIPE_LSU]),
      .i_uop           (uop),
      .o_uop_ready     (uop_ready[PIPE_LSU]),
      .i_v0            (v0),
      .o_query         (query[PIPE_LSU]),
      .i_hazard        (hazard[PIPE_LSU]),
      .o_read_update   (read_update[PIPE_LSU]),
      .o_mask_read     (mask_read[PIPE_LSU]),
      .o_write_update  (write_update[PIPE_LSU]),
      .o_done          (done[4]),
      .o_done_info     (done_info[4]),
      .o_retire        (o_vmem_retire),
      .o_raddr_data    (lsu_raddr_data),
      .i_data          (lsu_data),
      .o_raddr_index   (lsu_raddr_index),
      .i_index         (lsu_index),
      .o_write         (lsu_write),
      .i_pmp_cfg       (i_pmp_cfg),
      .i_pmp_addr      (i_pmp_addr),
      .i_priv_user     (i_priv_user),
      .o_tcdm_req_valid(o_tcdm_req_valid),
      .o_tcdm_req      (o_tcdm_req),
      .i_tcdm_req_ready(i_tcdm_req_ready),
      .i_tcdm_rsp_valid(i_tcdm_rsp_valid),
      .i_tcdm_rsp      (i_tcdm_rsp),
      .o_ni_req_valid  (o_ni_req_valid),
      .o_ni_req        (o_ni_req),
      .i_ni_req_ready  (i_ni_req_ready),
      .i_ni_rsp_valid  (i_ni_rsp_valid),
      .i_ni_rsp        (i_ni_rsp),
      .o_trace_vstore  (o_trace_vstore)
  );

  // The hart number only labels the trace records of the harness monitor
  logic unused_hart_id;
  assign unused_hart_id = ^i_hart_id;

  // Lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    fm_vlane u_lane (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_test_en        (i_test_en),
        .i_alu            (alu_issue),
        .i_alu_active     (alu_active[lane]),
        .i_alu_mask       (alu_mask_bits[lane]),
        .i_alu_write      (alu_write[lane]),
        .i_alu_write_mask (alu_write_mask),
        .o_alu_a          (lane_a[lane]),
        .o_alu_b          (lane_b[lane]),
        .o_alu_compare    (lane_compare[lane]),
        .o_red_acc        (red_acc[lane]),
        .i_mul            (mul_issue),
        .i_mul_in_flight  (mul_in_flight),
        .i_mul_write      (mul_write[lane]),
        .i_nlu            (nlu_issue),
        .i_nlu_in_flight  (nlu_in_flight),
        .i_nlu_write      (nlu_write[lane]),
        .i_lsu_raddr_data (lsu_raddr_data),
        .o_lsu_data       (lsu_data[lane]),
        .i_lsu_raddr_index(lsu_raddr_index),
        .o_lsu_index      (lsu_index[lane]),
        .i_lsu_write      (lsu_write[lane]),
        .i_scalar_write   ((lane == 0) ? alu_scalar_write : '0),
        .i_read_row       (read_row),
        .o_v0             (v0[lane])
    );
  end

`ifndef SYNTHESIS
  property p_vq_no_accept_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_vq_ready && (o_tcdm_req_valid == '0) && !o_ni_req_valid;
  endproperty
  assert property (p_vq_no_accept_in_reset);

  property p_idle_exact;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_idle |-> (o_tcdm_req_valid == '0) && !o_ni_req_valid && !o_vdone_valid;
  endproperty
  assert property (p_idle_exact);

  // An arithmetic write reaches a bank only in a cycle that was booked for it.
  // Mask words go in unbooked cycles, which the ALU controller checks.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_booking_checks
    for (genvar bank = 0; bank < VRF_BANKS; bank++) begin : g_bank
      logic arithmetic_write;
      assign arithmetic_write =
          ((alu_write[lane].bits != '0) && !alu_write_mask && (alu_write[lane].addr[0] == 1'(bank))) ||
          ((mul_write[lane].bits != '0) && (mul_write[lane].addr[0] == 1'(bank))) ||
          ((nlu_write[lane].bits != '0) && (nlu_write[lane].addr[0] == 1'(bank))) ||
          ((lane == 0) && (alu_scalar_write.bits != '0) && (alu_scalar_write.addr[0] == 1'(bank)));

      property p_w1_booked;
        @(posedge i_clk) disable iff (!i_rst_n) arithmetic_write |-> w1_booked[bank];
      endproperty
      assert property (p_w1_booked);
    end
  end

  // A gated controller has no micro-op, query, group in flight or event
  property p_mul_gated_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
        !mul_clk_en |-> !uop_valid[PIPE_MUL] && !query[PIPE_MUL].valid && !mul_issue.valid &&
        !mul_in_flight && !read_update[PIPE_MUL].valid && !mask_read[PIPE_MUL].valid &&
        !write_update[PIPE_MUL].valid && !done[2].valid;
  endproperty
  assert property (p_mul_gated_idle);

  property p_nlu_gated_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
        !nlu_clk_en |-> !uop_valid[PIPE_NLU] && !query[PIPE_NLU].valid && !nlu_issue.valid &&
        !nlu_in_flight && !read_update[PIPE_NLU].valid && !mask_read[PIPE_NLU].valid &&
        !write_update[PIPE_NLU].valid && !done[3].valid;
  endproperty
  assert property (p_nlu_gated_idle);

  // A gated load-store unit has nothing queued, offered or arriving
  logic lsu_writes;
  always_comb begin
    lsu_writes = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      lsu_writes = lsu_writes || (lsu_write[lane].bits != '0);
    end
  end

  property p_lsu_gated_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
        !lsu_clk_en |-> !uop_valid[PIPE_LSU] && !query[PIPE_LSU].valid && !done[4].valid &&
        (o_tcdm_req_valid == '0) && !o_ni_req_valid && (i_tcdm_rsp_valid == '0) &&
        !i_ni_rsp_valid && !lsu_writes;
  endproperty
  assert property (p_lsu_gated_idle);

  // The counts stay within the scoreboard and never wrap
  property p_pending_bounded;
    @(posedge i_clk) disable iff (!i_rst_n)
        (mul_pending_r <= (SB_ID_W + 1)'(SB_ENTRIES)) &&
        (nlu_pending_r <= (SB_ID_W + 1)'(SB_ENTRIES)) &&
        (lsu_pending_r <= (SB_ID_W + 1)'(SB_ENTRIES));
  endproperty
  assert property (p_pending_bounded);

  property p_done_pending;
    @(posedge i_clk) disable iff (!i_rst_n)
        (!done[2].valid || (mul_pending_r != '0)) && (!done[3].valid || (nlu_pending_r != '0)) &&
        (!done[4].valid || (lsu_pending_r != '0));
  endproperty
  assert property (p_done_pending);

  // A trace record stands for a store that a port accepted in the same cycle
  for (genvar lane = 0; lane < LANES; lane++) begin : g_trace_checks
    property p_trace_accepted;
      @(posedge i_clk) disable iff (!i_rst_n)
          o_trace_vstore[lane].valid |->
          (o_tcdm_req_valid[lane] && i_tcdm_req_ready[lane] && o_tcdm_req[lane].we) ||
          (o_ni_req_valid && i_ni_req_ready && o_ni_req.we);
    endproperty
    assert property (p_trace_accepted);
  end
`endif

endmodule
