// RV32IMC scalar core
//
// Five stages (fetch, decode, execute, memory, write-back) with full
// forwarding. Execute, memory and write-back advance together, so a stall in
// any of them holds all three and forwarding distances never change. Traps,
// interrupts and debug entry are taken at write-back, and nothing younger
// than an instruction that may still trap touches memory. This level holds
// decode, the pipeline registers, the run state and the CSRs, and the other
// stages sit in their own modules.
module fm_core
  import fm_pkg::*;
  import fm_core_pkg::*;
#(
    parameter int CLUSTERS = LARGE_CLUSTERS,
    parameter int TCDM_BYTES = LARGE_BANKS * LARGE_BANK_WORDS * 4,
    parameter int L2_BYTES = LARGE_L2_BYTES,
    parameter int LANES = LARGE_LANES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration, stable while out of reset
    input logic [31:0] i_hart_id,
    input logic [ 1:0] i_cluster_id,
    // The hart ID already carries the core index
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ 1:0] i_core_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [31:0] i_boot_addr,
    input logic        i_fetch_enable,

    // Instruction fetch, one response per accepted request, in order
    output logic        o_fetch_valid,
    output logic [31:0] o_fetch_addr,
    input  logic        i_fetch_ready,
    input  logic        i_fetch_rsp_valid,
    input  logic [31:0] i_fetch_rsp_data,
    input  logic        i_fetch_rsp_err,
    output logic        o_fetch_kill,
    output logic        o_fence_i,

    // Data port
    output logic      o_dmem_valid,
    output dmem_req_t o_dmem_req,
    input  logic      i_dmem_ready,
    input  logic      i_dmem_rsp_valid,
    input  dmem_rsp_t i_dmem_rsp,
    output logic      o_dmem_cancel,
    input  logic      i_posted_ack,
    input  logic      i_posted_err,

    // Interrupts
    input logic i_irq,

    // Vector issue queue and completions
    output logic   o_vq_valid,
    output vinsn_t o_vq,
    input  logic   i_vq_ready,
    input  logic   i_vdone_valid,
    input  vdone_t i_vdone,
    input  logic   i_vmem_retire,
    input  logic   i_vec_idle,
    output logic   o_scalar_store_pending,

    // Protection state for the vector unit's element checks
    output logic [3:0][ 7:0] o_pmp_cfg,
    output logic [3:0][31:0] o_pmp_addr,
    output logic             o_priv_user,

    // Debug
    input  logic        i_debug_halt_req,
    input  logic        i_debug_resume_req,
    output logic        o_debug_halted,
    input  logic        i_dbg_reg_valid,
    input  logic        i_dbg_reg_write,
    input  logic [15:0] i_dbg_reg_num,
    input  logic [31:0] i_dbg_reg_wdata,
    output logic        o_dbg_reg_done,
    output logic [31:0] o_dbg_reg_rdata,
    output logic        o_dbg_reg_err,

    // Events for the performance counters
    input logic i_perf_icache_miss,
    input logic i_perf_l0_miss,
    input logic i_perf_vstall,

    // Power
    output logic o_sleeping,
    output logic o_busy,
    output logic o_quiet,

    // Trace outputs for verification, which synthesis may leave unconnected
    output commit_trace_t o_trace_commit,
    output store_trace_t  o_trace_store
);

  localparam int BHT_ENTRIES = 64;
  // A local load's record waits two cycles in the queue for its value, so five
  // entries leave room for one cycle of waiting at the port without a hold
  localparam int TRACE_DEPTH = 5;

  typedef enum logic [1:0] {
    RUN_IDLE,
    RUN_ACTIVE,
    RUN_HALTING,
    RUN_HALTED
  } run_e;

  ex_t ex_r;
  mem_t mem_r;
  wb_t wb_r;
  logic ex_valid_r;
  logic mem_valid_r;
  logic wb_valid_r;

  // Control between stages
  logic backend_advance;
  logic trace_hold;
  logic trace_busy;
  logic wb_fire;
  logic wb_flush;
  logic [31:0] wb_redirect_pc;
  logic wb_fence_i;
  logic ex_redirect;
  logic [31:0] ex_redirect_pc;
  logic id_redirect;
  logic id_advance;
  logic inject;
  bubble_e inject_kind;
  logic [2:0] inject_cause;
  logic bubble_inflight_r;

  run_e run_r;
  logic step_armed_r;
  logic step_halt_r;
  logic halt_enter;
  logic idle_halt;
  logic [2:0] halt_enter_cause;
  logic [31:1] halt_enter_pc;
  logic resume;

  // CSR unit outputs
  logic [1:0] priv;
  logic tw;
  logic [1:0] data_priv;
  logic [3:0][7:0] pmp_cfg;
  logic [3:0][31:0] pmp_addr;
  logic [VL_W-1:0] csr_vl;
  vtype_t csr_vtype;
  logic [VSTART_W-1:0] csr_vstart;
  logic vector_enabled;
  logic [31:0] mtvec;
  logic [31:0] mepc;
  logic [31:0] dpc;
  logic dcsr_step;
  logic ebreak_debug;
  logic irq_pending;
  logic irq_enabled;
  logic [4:0] irq_cause;
  logic [31:0] csr_rdata;
  logic csr_illegal;
  logic csr_write_effect;

  // ---------------------------------------------------------------------------
  // Fetch
  // ---------------------------------------------------------------------------

  logic fetch_run;
  logic fetch_redirect;
  logic [31:0] fetch_redirect_pc;
  logic f_valid;
  logic [31:0] f_pc;
  logic [31:0] f_pc_next;
  logic [31:0] f_insn;
  logic f_compressed;
  logic f_fault;
  logic [31:0] f_fault_tval;
  logic fetch_busy;

  assign fetch_run = (run_r == RUN_ACTIVE) || (run_r == RUN_IDLE && i_fetch_enable && !i_debug_halt_req);

  fm_core_fetch #(
      .L2_BYTES(L2_BYTES)
  ) u_fetch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_boot_addr      (i_boot_addr),
      .i_idle           (run_r == RUN_IDLE),
      .i_run            (fetch_run),
      .i_redirect       (fetch_redirect),
      .i_redirect_pc    (fetch_redirect_pc),
      .i_fence_i        (wb_fence_i),
      .i_pmp_cfg        (pmp_cfg),
      .i_pmp_addr       (pmp_addr),
      .i_priv           (priv),
      .o_fetch_valid    (o_fetch_valid),
      .o_fetch_addr     (o_fetch_addr),
      .i_fetch_ready    (i_fetch_ready),
      .i_fetch_rsp_valid(i_fetch_rsp_valid),
      .i_fetch_rsp_data (i_fetch_rsp_data),
      .i_fetch_rsp_err  (i_fetch_rsp_err),
      .o_fetch_kill     (o_fetch_kill),
      .o_fence_i        (o_fence_i),
      .o_valid          (f_valid),
      .o_pc             (f_pc),
      .o_pc_next        (f_pc_next),
      .o_insn           (f_insn),
      .o_compressed     (f_compressed),
      .o_fault          (f_fault),
      .o_fault_tval     (f_fault_tval),
      .i_take           (id_advance),
      .o_busy           (fetch_busy)
  );

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------

  logic [31:0] expanded;
  logic compressed_illegal;
  logic [31:0] id_insn;
  ctrl_t scalar_ctrl;
  ctrl_t id_ctrl;
  vinfo_t id_vinfo;
  logic vector_illegal;
  // Tail and mask policies do not affect legality
  /* verilator lint_off UNUSEDSIGNAL */
  vtype_t id_vtype;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [VL_W-1:0] id_vl;
  logic [31:0] id_tval;
  logic id_predict_taken;
  logic [31:0] id_target;

  fm_core_expand u_expand (
      .i_insn   (f_insn[15:0]),
      .o_insn   (expanded),
      .o_illegal(compressed_illegal)
  );

  assign id_insn = f_compressed ? expanded : f_insn;

  fm_core_decode u_decode (
      .i_insn(id_insn),
      .i_priv(priv),
      .i_tw  (tw),
      .o_ctrl(scalar_ctrl)
  );

  // vtype and vl as left by older vsets still in the pipe
  always_comb begin
    if (mem_valid_r && mem_r.ctrl.op == OP_VSET) begin
      id_vtype = mem_r.vtype;
      id_vl = VL_W'(mem_r.result);
    end else if (wb_valid_r && wb_r.ctrl.op == OP_VSET) begin
      id_vtype = wb_r.vtype;
      id_vl = VL_W'(wb_r.result);
    end else begin
      id_vtype = csr_vtype;
      id_vl = csr_vl;
    end
  end

  fm_core_vdecode u_vdecode (
      .i_insn   (id_insn),
      .i_vill   (id_vtype.vill),
      .i_vsew   (id_vtype.vsew),
      .i_vlmul  (id_vtype.vlmul[1:0]),
      .i_enabled(vector_enabled),
      .o_info   (id_vinfo),
      .o_illegal(vector_illegal)
  );

  always_comb begin
    id_ctrl = scalar_ctrl;
    id_tval = f_insn;
    if (f_fault) begin
      id_ctrl = '0;
      id_ctrl.exc = 1'b1;
      id_ctrl.cause = CAUSE_FETCH_ACCESS;
      id_tval = f_fault_tval;
    end else if (f_compressed && compressed_illegal) begin
      id_ctrl = '0;
      id_ctrl.exc = 1'b1;
      id_ctrl.cause = CAUSE_ILLEGAL;
    end else if (scalar_ctrl.op == OP_VECTOR) begin
      if (vector_illegal) begin
        id_ctrl = '0;
        id_ctrl.exc = 1'b1;
        id_ctrl.cause = CAUSE_ILLEGAL;
      end else begin
        id_ctrl.op = id_vinfo.vset ? OP_VSET : OP_VECTOR;
        id_ctrl.rs1_used = id_vinfo.rs1_used && (scalar_ctrl.rs1 != 5'd0);
        id_ctrl.rs2_used = id_vinfo.rs2_used;
        id_ctrl.rd_we = (id_vinfo.vset || id_vinfo.scalar_result) && (scalar_ctrl.rd != 5'd0);
      end
    end else if (scalar_ctrl.op == OP_CSR) begin
      id_tval = f_insn;
    end else if (scalar_ctrl.exc && scalar_ctrl.cause == CAUSE_BREAKPOINT) begin
      id_tval = f_pc;
    end else if (scalar_ctrl.exc && scalar_ctrl.cause != CAUSE_ILLEGAL) begin
      id_tval = '0;
    end
    if (f_fault || f_compressed && compressed_illegal) id_ctrl.op = OP_NONE;
  end

  // Branch prediction and taken targets
  logic bht_predict;
  logic bht_update;
  logic [$clog2(BHT_ENTRIES)-1:0] bht_update_index;
  logic bht_update_taken;

  fm_core_bht #(
      .ENTRIES(BHT_ENTRIES)
  ) u_bht (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lookup_index (f_pc[$clog2(BHT_ENTRIES):1]),
      .o_predict_taken(bht_predict),
      .i_update       (bht_update),
      .i_update_index (bht_update_index),
      .i_update_taken (bht_update_taken)
  );

  assign id_target = f_pc + id_ctrl.imm;
  assign id_predict_taken = (id_ctrl.op == OP_JAL) || (id_ctrl.op == OP_BRANCH && bht_predict);

  // Register file
  logic [4:0] rf_raddr1;
  logic [31:0] rf_rdata1;
  logic [31:0] rf_rdata2;
  logic rf_we_a;
  logic [4:0] rf_waddr_a;
  logic [31:0] rf_wdata_a;
  logic load_we;
  logic [4:0] load_rd;
  logic [31:0] load_data;
  logic [31:0] load_pending;
  logic debug_gpr_write;
  logic regfile_we_a;
  logic [4:0] regfile_waddr_a;
  logic [31:0] regfile_wdata_a;

  assign regfile_we_a = (rf_we_a && wb_fire) || debug_gpr_write;
  assign regfile_waddr_a = debug_gpr_write ? i_dbg_reg_num[4:0] : rf_waddr_a;
  assign regfile_wdata_a = debug_gpr_write ? i_dbg_reg_wdata : rf_wdata_a;

  fm_core_regfile u_regfile (
      .i_clk    (i_clk),
      .i_raddr1 (rf_raddr1),
      .o_rdata1 (rf_rdata1),
      .i_raddr2 (id_ctrl.rs2),
      .o_rdata2 (rf_rdata2),
      .i_we_a   (regfile_we_a),
      .i_waddr_a(regfile_waddr_a),
      .i_wdata_a(regfile_wdata_a),
      .i_we_b   (load_we),
      .i_waddr_b(load_rd),
      .i_wdata_b(load_data)
  );

  assign rf_raddr1 = (run_r == RUN_HALTED) ? i_dbg_reg_num[4:0] : id_ctrl.rs1;

  // Operands and interlocks
  logic id_vector;
  logic id_hazard;
  fwd_e rs1_fwd;
  fwd_e rs2_fwd;
  logic [31:0] rs1_value;
  logic [31:0] rs2_value;

  assign id_vector = id_ctrl.op inside {OP_VECTOR, OP_VSET} || scalar_ctrl.op == OP_VECTOR;

  fm_core_hazard u_hazard (
      .i_id_ctrl     (id_ctrl),
      .i_id_vector   (id_vector),
      .i_ex_valid    (ex_valid_r),
      .i_ex_ctrl     (ex_r.ctrl),
      .i_mem_valid   (mem_valid_r),
      .i_mem_ctrl    (mem_r.ctrl),
      .i_wb_valid    (wb_valid_r),
      .i_wb_ctrl     (wb_r.ctrl),
      .i_rf_rdata1   (rf_rdata1),
      .i_rf_rdata2   (rf_rdata2),
      .i_rf_we_a     (rf_we_a),
      .i_rf_waddr_a  (rf_waddr_a),
      .i_rf_wdata_a  (rf_wdata_a),
      .i_load_we     (load_we),
      .i_load_rd     (load_rd),
      .i_load_data   (load_data),
      .i_load_pending(load_pending),
      .o_stall       (id_hazard),
      .o_rs1_fwd     (rs1_fwd),
      .o_rs2_fwd     (rs2_fwd),
      .o_rs1_value   (rs1_value),
      .o_rs2_value   (rs2_value)
  );

  // Vector lengths for the range check
  logic [VL_W-1:0] effective_vl;
  logic [10:0] id_length;

  assign effective_vl = id_vinfo.mem_mask ? VL_W'((id_vl + VL_W'(7)) >> 3) : id_vl;
  assign id_length = 11'(effective_vl) << id_vinfo.eew_log;

  // Interrupt and halt bubbles
  logic halt_wanted;
  logic irq_wanted;

  assign halt_wanted = (i_debug_halt_req || step_halt_r) && (run_r == RUN_ACTIVE);
  assign irq_wanted = irq_pending && irq_enabled && !dcsr_step && (run_r == RUN_ACTIVE);
  assign inject = (halt_wanted || irq_wanted) && !bubble_inflight_r;
  assign inject_kind = halt_wanted ? BUBBLE_HALT : BUBBLE_IRQ;
  assign inject_cause = step_halt_r ? DCAUSE_STEP : DCAUSE_HALTREQ;

  assign id_advance = backend_advance && !wb_flush && !ex_redirect && f_valid && !id_hazard && !inject &&
                      (run_r == RUN_ACTIVE) && !(step_halt_r);
  assign id_redirect = id_advance && id_predict_taken;

  // ---------------------------------------------------------------------------
  // Execute
  // ---------------------------------------------------------------------------

  logic ex_done;
  logic [31:0] ex_result;
  logic [31:0] ex_operand;
  vtype_t ex_vtype;
  vrange_t ex_range;
  logic ex_range_ok;
  logic mul_busy;
  logic div_busy;

  fm_core_execute #(
      .LANES(LANES)
  ) u_execute (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ex_valid   (ex_valid_r),
      .i_ex         (ex_r),
      .i_mem_result (mem_r.result),
      .i_wb_result  (wb_r.result),
      .i_advance    (backend_advance),
      .i_flush      (wb_flush),
      .o_done       (ex_done),
      .o_result     (ex_result),
      .o_operand    (ex_operand),
      .o_vtype      (ex_vtype),
      .o_range      (ex_range),
      .o_range_ok   (ex_range_ok),
      .o_redirect   (ex_redirect),
      .o_redirect_pc(ex_redirect_pc),
      .o_bht_update (bht_update),
      .o_bht_taken  (bht_update_taken),
      .o_mul_busy   (mul_busy),
      .o_div_busy   (div_busy)
  );

  assign bht_update_index = ex_r.pc[$clog2(BHT_ENTRIES):1];

  // ---------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------

  wb_t wb_next;
  logic lsu_stall;
  logic lsu_wait_load;
  logic lsu_issued;
  dmem_req_t lsu_issued_req;
  logic order_stall;
  logic wb_vector_access;
  logic order_push;
  logic order_full;
  logic order_empty;
  logic rsp_valid;
  logic [31:0] rsp_data;
  logic rsp_err;
  logic rsp_cancelled;
  logic lsu_outstanding;
  logic store_pending;
  logic posted_pending;

  fm_core_memory #(
      .CLUSTERS  (CLUSTERS),
      .TCDM_BYTES(TCDM_BYTES),
      .L2_BYTES  (L2_BYTES)
  ) u_memory (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cluster_id      (i_cluster_id),
      .i_mem_valid       (mem_valid_r),
      .i_mem             (mem_r),
      .i_wb_valid        (wb_valid_r),
      .i_wb              (wb_r),
      .i_advance         (backend_advance),
      .i_flush           (wb_flush),
      .i_wb_fire         (wb_fire),
      .o_wb_next         (wb_next),
      .o_stall           (lsu_stall),
      .o_wait_load       (lsu_wait_load),
      .o_order_stall     (order_stall),
      .o_issued          (lsu_issued),
      .o_issued_req      (lsu_issued_req),
      .i_pmp_cfg         (pmp_cfg),
      .i_pmp_addr        (pmp_addr),
      .i_data_priv       (data_priv),
      .o_wb_vector_access(wb_vector_access),
      .i_order_push      (order_push),
      .i_vmem_retire     (i_vmem_retire),
      .o_order_full      (order_full),
      .o_order_empty     (order_empty),
      .o_dmem_valid      (o_dmem_valid),
      .o_dmem_req        (o_dmem_req),
      .i_dmem_ready      (i_dmem_ready),
      .i_dmem_rsp_valid  (i_dmem_rsp_valid),
      .i_dmem_rsp        (i_dmem_rsp),
      .o_dmem_cancel     (o_dmem_cancel),
      .i_cancel_request  (i_debug_halt_req || irq_pending && irq_enabled),
      .i_posted_ack      (i_posted_ack),
      .o_rsp_valid       (rsp_valid),
      .o_rsp_data        (rsp_data),
      .o_rsp_err         (rsp_err),
      .o_rsp_cancelled   (rsp_cancelled),
      .o_load_we         (load_we),
      .o_load_rd         (load_rd),
      .o_load_data       (load_data),
      .o_load_pending    (load_pending),
      .o_outstanding     (lsu_outstanding),
      .o_store_pending   (store_pending),
      .o_posted_pending  (posted_pending)
  );

  // ---------------------------------------------------------------------------
  // Write-back
  // ---------------------------------------------------------------------------

  logic wb_ready;
  logic wb_retire;
  logic wb_trap;
  logic wb_trap_interrupt;
  logic [4:0] wb_trap_cause;
  logic [31:0] wb_trap_tval;
  logic wb_mret;
  logic wb_csr_access;
  logic wb_vset;
  logic wb_vstart_write;
  logic [VSTART_W-1:0] wb_vstart;
  logic wb_vector_dirty;
  logic wb_sleeping;
  logic wb_wfi_enter;
  logic wb_vector_stall;
  logic vq_push;
  logic vq_empty;

  fm_core_writeback u_writeback (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wb_valid        (wb_valid_r),
      .i_wb              (wb_r),
      .i_wb_vector_access(wb_vector_access),
      .o_ready           (wb_ready),
      .o_retire          (wb_retire),
      .o_flush           (wb_flush),
      .o_redirect_pc     (wb_redirect_pc),
      .o_fence_i         (wb_fence_i),
      .o_rf_we           (rf_we_a),
      .o_rf_waddr        (rf_waddr_a),
      .o_rf_wdata        (rf_wdata_a),
      .i_rsp_valid       (rsp_valid),
      .i_rsp_data        (rsp_data),
      .i_rsp_err         (rsp_err),
      .i_rsp_cancelled   (rsp_cancelled),
      .i_lsu_outstanding (lsu_outstanding),
      .i_posted_pending  (posted_pending),
      .i_order_full      (order_full),
      .i_order_empty     (order_empty),
      .o_order_push      (order_push),
      .i_irq_pending     (irq_pending),
      .i_irq_enabled     (irq_enabled),
      .i_irq_cause       (irq_cause),
      .i_step            (dcsr_step),
      .i_ebreak_debug    (ebreak_debug),
      .i_debug_halt_req  (i_debug_halt_req),
      .i_mtvec           (mtvec),
      .i_mepc            (mepc),
      .o_trap            (wb_trap),
      .o_trap_interrupt  (wb_trap_interrupt),
      .o_trap_cause      (wb_trap_cause),
      .o_trap_tval       (wb_trap_tval),
      .o_mret            (wb_mret),
      .o_halt_enter      (halt_enter),
      .o_halt_cause      (halt_enter_cause),
      .o_halt_pc         (halt_enter_pc),
      .o_sleeping        (wb_sleeping),
      .o_wfi_enter       (wb_wfi_enter),
      .i_csr_illegal     (csr_illegal),
      .i_csr_write_effect(csr_write_effect),
      .i_csr_rdata       (csr_rdata),
      .o_csr_access      (wb_csr_access),
      .i_vl              (csr_vl),
      .i_vtype           (csr_vtype),
      .i_vstart          (csr_vstart),
      .o_vset            (wb_vset),
      .o_vstart_write    (wb_vstart_write),
      .o_vstart          (wb_vstart),
      .o_vector_dirty    (wb_vector_dirty),
      .o_vector_stall    (wb_vector_stall),
      .o_vq_push         (vq_push),
      .o_vq_empty        (vq_empty),
      .o_vq_valid        (o_vq_valid),
      .o_vq              (o_vq),
      .i_vq_ready        (i_vq_ready),
      .i_vdone_valid     (i_vdone_valid),
      .i_vdone           (i_vdone),
      .i_vec_idle        (i_vec_idle)
  );

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------

  logic ex_ready;
  logic mem_ready;

  assign ex_ready = !ex_valid_r || ex_done;
  assign mem_ready = !mem_valid_r || !lsu_stall;

  // The trace queue keeps new instructions out of write-back while it is
  // nearly full. Only a local load that waits two cycles or more at the port,
  // or a slower response, can fill it.
  assign backend_advance = ex_ready && mem_ready && (!wb_valid_r || wb_ready) && !wb_flush &&
                           !trace_hold;
  assign wb_fire = wb_valid_r && wb_ready;

  ex_t ex_next;

  always_comb begin
    ex_next = '0;
    if (inject) begin
      ex_next.bubble = inject_kind;
      ex_next.halt_cause = inject_cause;
      ex_next.pc = f_pc;
      ex_next.ctrl.op = OP_NONE;
    end else begin
      ex_next.bubble = BUBBLE_NONE;
      ex_next.pc = f_pc;
      ex_next.pc_next = f_pc_next;
      ex_next.insn = f_insn;
      ex_next.ctrl = id_ctrl;
      ex_next.vinfo = id_vinfo;
      ex_next.tval = id_tval;
      ex_next.rs1_value = rs1_value;
      ex_next.rs2_value = rs2_value;
      ex_next.rs1_fwd = rs1_fwd;
      ex_next.rs2_fwd = rs2_fwd;
      ex_next.predict_taken = id_predict_taken;
      ex_next.target = id_target;
      ex_next.vl = id_vl;
      ex_next.length_m1 = id_length - 11'd1;
      ex_next.vl_zero = (id_vl == '0);
    end
  end

  logic inject_fire;

  assign inject_fire = inject && backend_advance && !ex_redirect;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || wb_flush) begin
      ex_valid_r  <= 1'b0;
      mem_valid_r <= 1'b0;
      wb_valid_r  <= 1'b0;
    end else if (backend_advance) begin
      ex_valid_r  <= id_advance || inject_fire;
      mem_valid_r <= ex_valid_r;
      wb_valid_r  <= mem_valid_r;
    end else if (wb_fire) begin
      wb_valid_r <= 1'b0;
    end
  end

  // Payload registers are not reset
  always_ff @(posedge i_clk) begin
    if (backend_advance) begin
      ex_r <= ex_next;

      mem_r.bubble <= ex_r.bubble;
      mem_r.halt_cause <= ex_r.halt_cause;
      mem_r.pc <= ex_r.pc;
      mem_r.pc_next <= ex_r.pc_next;
      mem_r.insn <= ex_r.insn;
      mem_r.ctrl <= ex_r.ctrl;
      mem_r.vinfo <= ex_r.vinfo;
      mem_r.tval <= ex_r.tval;
      mem_r.result <= ex_result;
      mem_r.operand <= ex_operand;
      mem_r.vtype <= ex_vtype;
      mem_r.range <= ex_range;
      mem_r.range_ok <= ex_range_ok;

      wb_r.bubble <= wb_next.bubble;
      wb_r.halt_cause <= wb_next.halt_cause;
      wb_r.pc <= wb_next.pc;
      wb_r.pc_next <= wb_next.pc_next;
      wb_r.insn <= wb_next.insn;
      wb_r.ctrl <= wb_next.ctrl;
      wb_r.vinfo <= wb_next.vinfo;
      wb_r.tval <= wb_next.tval;
      wb_r.result <= wb_next.result;
      wb_r.operand <= wb_next.operand;
      wb_r.vtype <= wb_next.vtype;
      wb_r.range <= wb_next.range;
      wb_r.fast <= wb_next.fast;
      wb_r.blocking <= wb_next.blocking;
      wb_r.deferred <= wb_next.deferred;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || wb_flush) begin
      bubble_inflight_r <= 1'b0;
    end else if (inject_fire) begin
      bubble_inflight_r <= 1'b1;
    end else if (wb_fire && wb_r.bubble != BUBBLE_NONE) begin
      bubble_inflight_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Redirects
  // ---------------------------------------------------------------------------

  assign fetch_redirect = wb_flush || ex_redirect || id_redirect || resume;
  assign fetch_redirect_pc = resume ? dpc : wb_flush ? wb_redirect_pc :
                             ex_redirect ? ex_redirect_pc : id_target;

  // ---------------------------------------------------------------------------
  // Run state and debug
  // ---------------------------------------------------------------------------

  logic debug_access;
  logic debug_csr;
  logic dbg_done_r;
  logic [31:0] dbg_rdata_r;
  logic dbg_err_r;

  assign resume = (run_r == RUN_HALTED) && i_debug_resume_req && !i_dbg_reg_valid;
  assign idle_halt = (run_r == RUN_IDLE) && i_debug_halt_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= RUN_IDLE;
      step_armed_r <= 1'b0;
      step_halt_r <= 1'b0;
    end else begin
      unique case (run_r)
        RUN_IDLE: begin
          if (i_debug_halt_req) run_r <= RUN_HALTED;
          else if (i_fetch_enable) run_r <= RUN_ACTIVE;
        end
        RUN_ACTIVE: begin
          if (halt_enter) begin
            run_r <= RUN_HALTING;
            step_armed_r <= 1'b0;
            step_halt_r <= 1'b0;
          end else if (id_advance && step_armed_r) begin
            step_armed_r <= 1'b0;
            step_halt_r  <= 1'b1;
          end
        end
        RUN_HALTING: begin
          if (!lsu_outstanding && !mul_busy && !div_busy) run_r <= RUN_HALTED;
        end
        default: begin
          if (resume) begin
            run_r <= RUN_ACTIVE;
            step_armed_r <= dcsr_step;
          end
        end
      endcase
    end
  end

  // Abstract register access while halted
  assign debug_access = (run_r == RUN_HALTED) && i_dbg_reg_valid;
  assign debug_csr = debug_access && (i_dbg_reg_num[15:12] == 4'h0);
  assign debug_gpr_write = debug_access && i_dbg_reg_write && (i_dbg_reg_num[15:5] == 11'h080);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dbg_done_r <= 1'b0;
      dbg_err_r  <= 1'b0;
    end else begin
      dbg_done_r <= i_dbg_reg_valid;
      dbg_err_r <= i_dbg_reg_valid && !(debug_access && (i_dbg_reg_num[15:5] == 11'h080 ||
                                                          (debug_csr && !csr_illegal)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dbg_reg_valid) dbg_rdata_r <= debug_csr ? csr_rdata : rf_rdata1;
  end

  assign o_dbg_reg_done  = dbg_done_r;
  assign o_dbg_reg_rdata = dbg_rdata_r;
  assign o_dbg_reg_err   = dbg_err_r;
  assign o_debug_halted  = (run_r == RUN_HALTED);

  // ---------------------------------------------------------------------------
  // CSRs
  // ---------------------------------------------------------------------------

  logic [5:0] events;
  logic retire_count;
  logic dmem_wait_r;

  // The data port's ready comes from the shared memory's arbitration over
  // every port of the cluster, so its wait event is counted a cycle late
  // from a register to keep that arbitration out of the counter's adder.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dmem_wait_r <= 1'b0;
    end else begin
      dmem_wait_r <= o_dmem_valid && !i_dmem_ready;
    end
  end

  assign retire_count = wb_retire && wb_fire;
  assign events = {
    wb_wfi_enter || lsu_wait_load,
    wb_vector_stall || order_stall || i_perf_vstall,
    vq_push,
    dmem_wait_r,
    i_perf_l0_miss,
    i_perf_icache_miss
  };

  fm_core_csr #(
      .LANES(LANES)
  ) u_csr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_hart_id(i_hart_id),
      .i_access(wb_csr_access && wb_fire || debug_csr),
      .i_debug_access(run_r == RUN_HALTED),
      .i_addr((run_r == RUN_HALTED) ? i_dbg_reg_num[11:0] : wb_r.insn[31:20]),
      .i_op((run_r == RUN_HALTED) ? 2'b01 : wb_r.ctrl.funct3[1:0]),
      .i_operand((run_r == RUN_HALTED) ? i_dbg_reg_wdata : wb_r.result),
      .i_write         ((run_r == RUN_HALTED) ? i_dbg_reg_write :
                        (wb_r.ctrl.funct3[1:0] == 2'b01) || (wb_r.ctrl.rs1 != 5'd0)),
      .o_rdata(csr_rdata),
      .o_illegal(csr_illegal),
      .o_write_effect(csr_write_effect),
      .i_trap(wb_trap),
      .i_trap_interrupt(wb_trap_interrupt),
      .i_trap_cause(wb_trap_cause),
      .i_trap_tval(wb_trap_tval),
      .i_trap_pc(wb_r.pc[31:1]),
      .i_mret(wb_mret && wb_fire),
      .o_mtvec(mtvec),
      .o_mepc(mepc),
      .i_irq(i_irq),
      .i_posted_err(i_posted_err),
      .o_irq_pending(irq_pending),
      .o_irq_enabled(irq_enabled),
      .o_irq_cause(irq_cause),
      .i_vset(wb_vset && wb_fire),
      .i_vset_vl(VL_W'(wb_r.result)),
      .i_vset_vtype(wb_r.vtype),
      .i_vstart_write(wb_vstart_write && (wb_fire || vq_push)),
      .i_vstart(wb_vstart),
      .i_vector_dirty(wb_vector_dirty && (wb_fire || vq_push)),
      .o_vl(csr_vl),
      .o_vtype(csr_vtype),
      .o_vstart(csr_vstart),
      .o_vector_enabled(vector_enabled),
      .i_debug_enter(halt_enter || idle_halt),
      .i_debug_cause(halt_enter_cause),
      .i_debug_pc(idle_halt ? i_boot_addr[31:1] : halt_enter_pc),
      .i_debug_resume(resume),
      .o_dpc(dpc),
      .o_step(dcsr_step),
      .o_ebreak_debug(ebreak_debug),
      .i_retire(retire_count),
      .i_events(events),
      .o_priv(priv),
      .o_tw(tw),
      .o_data_priv(data_priv),
      .o_pmp_cfg(pmp_cfg),
      .o_pmp_addr(pmp_addr)
  );

  assign o_pmp_cfg = pmp_cfg;
  assign o_pmp_addr = pmp_addr;
  assign o_priv_user = (data_priv == PRIV_U);

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  // A vector memory instruction also waits for older scalar loads that are
  // still in the request queue, so that it cannot overtake them
  assign o_scalar_store_pending = store_pending || o_dmem_valid;

  // A WFI counts as asleep only once the request queue has drained, because
  // the power controller does not count a request waiting at the network
  // interface
  assign o_sleeping = wb_sleeping && !o_dmem_valid;
  assign o_busy = ((run_r == RUN_ACTIVE) && !wb_sleeping) || (run_r == RUN_HALTING) || fetch_busy ||
                  lsu_outstanding || posted_pending || !vq_empty || !order_empty || dbg_done_r ||
                  trace_busy;

  // Nothing in flight except blocking data accesses, and no request offered
  assign o_quiet = !o_fetch_valid && !fetch_busy && !o_dmem_valid && !posted_pending && vq_empty &&
                   !o_vq_valid && order_empty && !dbg_done_r && !trace_busy &&
                   (run_r != RUN_HALTING);

  // ---------------------------------------------------------------------------
  // Trace
  // ---------------------------------------------------------------------------

  logic trace_commit;
  logic trace_fetch_fault;
  logic [31:0] trace_insn;

  assign trace_commit = (wb_retire && wb_fire) || wb_trap;
  assign trace_fetch_fault = wb_trap && !wb_trap_interrupt && wb_trap_cause == CAUSE_FETCH_ACCESS;
  assign trace_insn = (wb_trap_interrupt || trace_fetch_fault) ? '0 : wb_r.insn;

  fm_core_trace #(
      .DEPTH(TRACE_DEPTH)
  ) u_trace (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_commit      (trace_commit),
      .i_trap        (wb_trap),
      .i_irq         (wb_trap_interrupt),
      .i_cause       ({wb_trap_interrupt, 26'b0, wb_trap_cause}),
      .i_pc          (wb_r.pc),
      .i_insn        (trace_insn),
      .i_rd_we       (wb_retire && (wb_r.deferred ? wb_r.ctrl.rd_we : rf_we_a && rf_waddr_a != '0)),
      .i_rd          (wb_r.ctrl.rd),
      .i_rd_value    (rf_wdata_a),
      .i_deferred    (wb_retire && wb_r.deferred && wb_r.ctrl.rd_we),
      .o_hold        (trace_hold),
      .i_load_we     (load_we),
      .i_load_data   (load_data),
      .i_store       (lsu_issued && lsu_issued_req.we && lsu_issued_req.amo == AMO_NONE),
      .i_store_addr  (lsu_issued_req.addr),
      .i_store_be    (lsu_issued_req.be),
      .i_store_data  (lsu_issued_req.wdata),
      .o_trace_commit(o_trace_commit),
      .o_trace_store (o_trace_store),
      .o_busy        (trace_busy)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_take_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) id_advance |-> f_valid && !inject;
  endproperty
  assert property (p_take_in_order);

  property p_one_bubble;
    @(posedge i_clk) disable iff (!i_rst_n) inject_fire |-> !bubble_inflight_r;
  endproperty
  assert property (p_one_bubble);

  property p_halted_quiet;
    @(posedge i_clk) disable iff (!i_rst_n) o_debug_halted |-> !o_dmem_valid && !o_fetch_valid;
  endproperty
  assert property (p_halted_quiet);
`endif

endmodule
