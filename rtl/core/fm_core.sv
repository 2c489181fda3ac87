// RV32IMC scalar core
//
// Five stages (fetch, decode, execute, memory, write-back) with full
// forwarding. Execute, memory and write-back advance together, so a stall in
// any of them holds all three and forwarding distances never change; only
// write-back may retire in place, keeping its result for forwarding. Traps,
// interrupts and debug entry are taken at write-back: interrupts and halt
// requests enter the pipe as bubbles in front of the next instruction, and
// nothing younger than a write-back instruction that may still trap touches
// memory. Vector instructions are checked here and sent to the vector unit
// from write-back through a four-entry queue.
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

    // Power
    output logic o_sleeping,
    output logic o_busy
);

  localparam int VQ_DEPTH = 4;
  localparam int VORDER_ENTRIES = 8;
  localparam int BHT_ENTRIES = 64;
  localparam int VLMAX_BASE = LANES * LANE_VREG_BITS / 8;
  localparam int OFFSET_W = 42;

  typedef enum logic [1:0] {
    BUBBLE_NONE,
    BUBBLE_IRQ,
    BUBBLE_HALT
  } bubble_e;

  typedef enum logic [1:0] {
    FWD_NONE,
    FWD_MEM,
    FWD_WB
  } fwd_e;

  typedef enum logic [1:0] {
    RUN_IDLE,
    RUN_ACTIVE,
    RUN_HALTING,
    RUN_HALTED
  } run_e;

  // Decode to execute
  typedef struct packed {
    bubble_e         bubble;
    logic [2:0]      halt_cause;
    logic [31:0]     pc;
    logic [31:0]     pc_next;
    logic [31:0]     insn;
    ctrl_t           ctrl;
    vinfo_t          vinfo;
    logic [31:0]     tval;
    logic [31:0]     rs1_value;
    logic [31:0]     rs2_value;
    fwd_e            rs1_fwd;
    fwd_e            rs2_fwd;
    logic            predict_taken;
    logic [31:0]     target;
    logic [VL_W-1:0] vl;
    logic [10:0]     length_m1;
    logic            vl_zero;
  } ex_t;

  // Execute to memory
  typedef struct packed {
    bubble_e     bubble;
    logic [2:0]  halt_cause;
    logic [31:0] pc;
    logic [31:0] pc_next;
    logic [31:0] insn;
    ctrl_t       ctrl;
    vinfo_t      vinfo;
    logic [31:0] tval;
    logic [31:0] result;
    logic [31:0] operand;
    vtype_t      vtype;
    vrange_t     range;
    logic        range_ok;
  } mem_t;

  // Memory to write-back
  typedef struct packed {
    bubble_e     bubble;
    logic [2:0]  halt_cause;
    logic [31:0] pc;
    logic [31:0] pc_next;
    logic [31:0] insn;
    ctrl_t       ctrl;
    vinfo_t      vinfo;
    logic [31:0] tval;
    logic [31:0] result;
    logic [31:0] operand;
    vtype_t      vtype;
    vrange_t     range;
    logic        fast;
    logic        blocking;
    logic        deferred;
  } wb_t;

  ex_t ex_r;
  mem_t mem_r;
  wb_t wb_r;
  logic ex_valid_r;
  logic mem_valid_r;
  logic wb_valid_r;

  // Control between stages
  logic backend_advance;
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

  // Hazards and forwarding
  //
  // A producer in execute must have its result by the end of execute, and
  // one in memory by the end of memory. Loads, CSR reads and vector scalar
  // results are only available from the register-file write ports, which we
  // bypass into decode.
  function automatic logic ready_after_execute(op_e op);
    return op inside {OP_ALU, OP_JAL, OP_JALR, OP_DIV, OP_VSET};
  endfunction

  function automatic logic ready_after_memory(op_e op);
    return ready_after_execute(op) || op == OP_MUL;
  endfunction

  function automatic logic is_load(op_e op);
    return op == OP_LOAD || op == OP_AMO;
  endfunction

  logic ex_writes;
  logic mem_writes;
  logic wb_writes;
  logic id_hazard;
  fwd_e rs1_fwd;
  fwd_e rs2_fwd;
  logic [31:0] rs1_value;
  logic [31:0] rs2_value;

  assign ex_writes  = ex_valid_r && ex_r.ctrl.rd_we;
  assign mem_writes = mem_valid_r && mem_r.ctrl.rd_we;
  assign wb_writes  = wb_valid_r && wb_r.ctrl.rd_we;

  always_comb begin
    logic [1:0][4:0] sources;
    logic [1:0] used;
    logic [1:0][31:0] files;
    fwd_e [1:0] forward;
    logic [1:0][31:0] values;
    logic stall;

    sources = {id_ctrl.rs2, id_ctrl.rs1};
    used = {id_ctrl.rs2_used, id_ctrl.rs1_used};
    files = {rf_rdata2, rf_rdata1};
    stall = 1'b0;
    for (int index = 0; index < 2; index++) begin
      forward[index] = FWD_NONE;
      values[index]  = files[index];
      if (used[index] && sources[index] != 5'd0) begin
        if (ex_writes && ex_r.ctrl.rd == sources[index]) begin
          if (ready_after_execute(ex_r.ctrl.op)) forward[index] = FWD_MEM;
          else stall = 1'b1;
        end else if (mem_writes && mem_r.ctrl.rd == sources[index]) begin
          if (ready_after_memory(mem_r.ctrl.op)) forward[index] = FWD_WB;
          else stall = 1'b1;
        end else if (wb_writes && wb_r.ctrl.rd == sources[index]) begin
          if (rf_we_a && rf_waddr_a == sources[index]) values[index] = rf_wdata_a;
          else stall = 1'b1;
        end else if (load_pending[sources[index]]) begin
          if (load_we && load_rd == sources[index]) values[index] = load_data;
          else stall = 1'b1;
        end
      end
    end

    // A younger write must not land before an older load's data
    if (id_ctrl.rd_we) begin
      if (load_pending[id_ctrl.rd] || (ex_writes && is_load(
              ex_r.ctrl.op
          ) && ex_r.ctrl.rd == id_ctrl.rd) || (mem_writes && is_load(
              mem_r.ctrl.op
          ) && mem_r.ctrl.rd == id_ctrl.rd) || (wb_writes && is_load(
              wb_r.ctrl.op
          ) && wb_r.ctrl.rd == id_ctrl.rd)) begin
        stall = 1'b1;
      end
    end

    // Vector legality needs the vtype of an older vset once it has left execute
    if ((id_ctrl.op == OP_VECTOR || id_ctrl.op == OP_VSET || scalar_ctrl.op == OP_VECTOR) &&
        ex_valid_r && ex_r.ctrl.op == OP_VSET) begin
      stall = 1'b1;
    end

    id_hazard = stall;
    rs1_fwd   = forward[0];
    rs2_fwd   = forward[1];
    rs1_value = values[0];
    rs2_value = values[1];
  end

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

  logic [31:0] ex_rs1;
  logic [31:0] ex_rs2;
  logic [31:0] alu_a;
  logic [31:0] alu_b;
  logic [31:0] alu_result;
  logic branch_taken;
  logic ex_done;
  logic [31:0] ex_result;
  logic [31:0] ex_operand;
  vtype_t ex_vtype;
  vrange_t ex_range;
  logic ex_range_ok;

  always_comb begin
    unique case (ex_r.rs1_fwd)
      FWD_MEM: ex_rs1 = mem_r.result;
      FWD_WB:  ex_rs1 = wb_r.result;
      default: ex_rs1 = ex_r.rs1_value;
    endcase
    unique case (ex_r.rs2_fwd)
      FWD_MEM: ex_rs2 = mem_r.result;
      FWD_WB:  ex_rs2 = wb_r.result;
      default: ex_rs2 = ex_r.rs2_value;
    endcase
  end

  assign alu_a = ex_r.ctrl.a_pc ? ex_r.pc : ex_r.ctrl.a_zero ? '0 : ex_rs1;
  assign alu_b = ex_r.ctrl.b_imm ? ex_r.ctrl.imm : ex_rs2;

  fm_core_alu u_alu (
      .i_op           (ex_r.ctrl.alu_op),
      .i_a            (alu_a),
      .i_b            (alu_b),
      .o_result       (alu_result),
      .i_branch_funct3(ex_r.ctrl.funct3),
      .i_rs1          (ex_rs1),
      .i_rs2          (ex_rs2),
      .o_branch_taken (branch_taken)
  );

  // Multiply, divide and the strided range product
  logic ex_active;
  logic ex_strided;
  logic mul_valid;
  logic mul_ready;
  logic [63:0] mul_sum;
  logic [33:0] mul_product;
  logic mul_busy;
  logic div_ready;
  logic [31:0] div_result;
  logic div_busy;

  assign ex_active = ex_valid_r && ex_r.bubble == BUBBLE_NONE && !ex_r.ctrl.exc;
  assign ex_strided = ex_active && ex_r.ctrl.op == OP_VECTOR && ex_r.vinfo.mem == VMEM_STRIDED &&
                      !ex_r.vl_zero;
  assign mul_valid = ex_active && (ex_r.ctrl.op == OP_MUL) || ex_strided;

  fm_core_mul u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (mul_valid),
      .i_advance(backend_advance),
      .i_kill   (wb_flush),
      .i_funct  (ex_r.ctrl.funct3[1:0]),
      .i_stride (ex_strided),
      .i_a      (ex_strided ? ex_rs2 : ex_rs1),
      .i_b      (ex_strided ? 32'(ex_r.vl - VL_W'(1)) : ex_rs2),
      .o_ready  (mul_ready),
      .o_sum    (mul_sum),
      .o_product(mul_product),
      .o_busy   (mul_busy)
  );

  fm_core_div u_div (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (ex_active && ex_r.ctrl.op == OP_DIV),
      .i_advance(backend_advance),
      .i_kill   (wb_flush),
      .i_funct  (ex_r.ctrl.funct3[1:0]),
      .i_a      (ex_rs1),
      .i_b      (ex_rs2),
      .o_ready  (div_ready),
      .o_result (div_result),
      .o_busy   (div_busy)
  );

  // The strided offset is registered once the product is in, and the range
  // is formed in the following cycle.
  logic offset_valid_r;
  logic signed [OFFSET_W-1:0] offset_r;
  logic signed [OFFSET_W-1:0] range_low;
  logic signed [OFFSET_W-1:0] range_high;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || wb_flush || backend_advance) begin
      offset_valid_r <= 1'b0;
    end else if (ex_strided && mul_ready && !offset_valid_r) begin
      offset_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ex_strided && mul_ready && !offset_valid_r) begin
      offset_r <= OFFSET_W'($signed(mul_sum)) + (OFFSET_W'($signed(mul_product)) <<< 16);
    end
  end

  assign range_low  = $signed({10'b0, ex_rs1}) + ((offset_r < 0) ? offset_r : OFFSET_W'(0));
  assign range_high = $signed({10'b0, ex_rs1}) + ((offset_r < 0) ? OFFSET_W'(0) : offset_r);

  // Range of a vector memory access
  logic [32:0] unit_last;
  logic base_aligned;
  logic stride_aligned;

  assign unit_last = {1'b0, ex_rs1} + {22'b0, ex_r.length_m1};

  always_comb begin
    unique case (ex_r.vinfo.eew_log)
      2'd0: begin
        base_aligned   = 1'b1;
        stride_aligned = 1'b1;
      end
      2'd1: begin
        base_aligned   = !ex_rs1[0];
        stride_aligned = !ex_rs2[0];
      end
      default: begin
        base_aligned   = (ex_rs1[1:0] == 2'b00);
        stride_aligned = (ex_rs2[1:0] == 2'b00);
      end
    endcase
  end

  always_comb begin
    ex_range = '0;
    ex_range.first = ex_rs1;
    ex_range_ok = 1'b0;
    unique case (ex_r.vinfo.mem)
      VMEM_UNIT: begin
        ex_range.empty = ex_r.vl_zero;
        ex_range.last = unit_last[31:0];
        ex_range_ok = base_aligned && !unit_last[32];
      end
      VMEM_STRIDED: begin
        ex_range.empty = ex_r.vl_zero;
        ex_range.first = range_low[31:0];
        ex_range.last = range_high[31:0] | 32'((1 << ex_r.vinfo.eew_log) - 1);
        ex_range_ok = base_aligned && stride_aligned && (range_low[OFFSET_W-1:32] == '0) &&
                      (range_high[OFFSET_W-1:32] == '0);
      end
      default: ex_range.all = 1'b1;
    endcase
  end

  // vsetvl, vsetvli and vsetivli
  logic [31:0] vset_request;
  logic [31:0] vset_avl;
  logic vset_legal;
  logic [VL_W-1:0] vset_vlmax;
  logic [VL_W-1:0] vset_vl;

  always_comb begin
    if (ex_r.insn[31:30] == 2'b11) begin
      vset_request = {22'b0, ex_r.insn[29:20]};
      vset_avl = {27'b0, ex_r.insn[19:15]};
    end else begin
      vset_request = ex_r.insn[31] ? ex_rs2 : {21'b0, ex_r.insn[30:20]};
      if (ex_r.ctrl.rs1 != 5'd0) vset_avl = ex_rs1;
      else if (ex_r.ctrl.rd != 5'd0) vset_avl = '1;
      else vset_avl = 32'(ex_r.vl);
    end
  end

  assign vset_legal = (vset_request[31:8] == '0) && (vset_request[5:3] <= 3'd2) && !vset_request[2];
  assign vset_vlmax = VL_W'((VLMAX_BASE << vset_request[1:0]) >> vset_request[4:3]);
  assign vset_vl = !vset_legal ? '0 : (vset_avl > 32'(vset_vlmax)) ? vset_vlmax : VL_W'(vset_avl);

  always_comb begin
    ex_vtype = '0;
    if (vset_legal) begin
      ex_vtype.vma   = vset_request[7];
      ex_vtype.vta   = vset_request[6];
      ex_vtype.vsew  = vset_request[5:3];
      ex_vtype.vlmul = vset_request[2:0];
    end else begin
      ex_vtype.vill = 1'b1;
    end
  end

  // Result, redirect and completion
  logic mispredict;

  always_comb begin
    ex_result  = alu_result;
    ex_operand = ex_rs2;
    unique case (ex_r.ctrl.op)
      OP_JAL, OP_JALR: ex_result = ex_r.pc_next;
      OP_DIV: ex_result = div_result;
      OP_VSET: ex_result = 32'(vset_vl);
      OP_CSR: ex_result = ex_r.ctrl.funct3[2] ? {27'b0, ex_r.ctrl.rs1} : ex_rs1;
      OP_VECTOR: ex_result = ex_rs1;
      OP_MUL: begin
        if (ex_r.ctrl.funct3[1:0] == 2'b00) begin
          ex_result  = mul_sum[31:0];
          ex_operand = {mul_product[15:0], 16'b0};
        end else begin
          ex_result  = mul_sum[63:32];
          ex_operand = mul_product[31:0];
        end
      end
      default: ;
    endcase
  end

  always_comb begin
    ex_done = 1'b1;
    if (ex_active) begin
      unique case (ex_r.ctrl.op)
        OP_MUL: ex_done = mul_ready;
        OP_DIV: ex_done = div_ready;
        OP_VECTOR: ex_done = !ex_strided || offset_valid_r;
        default: ;
      endcase
    end
  end

  assign mispredict = (ex_r.ctrl.op == OP_BRANCH) && (branch_taken != ex_r.predict_taken);
  assign ex_redirect = ex_active && backend_advance && !wb_flush &&
                       (mispredict || ex_r.ctrl.op == OP_JALR);
  assign ex_redirect_pc = (ex_r.ctrl.op == OP_JALR) ? {alu_result[31:1], 1'b0} :
                          branch_taken ? ex_r.target : ex_r.pc_next;

  assign bht_update = ex_active && backend_advance && !wb_flush && ex_r.ctrl.op == OP_BRANCH;
  assign bht_update_index = ex_r.pc[$clog2(BHT_ENTRIES):1];
  assign bht_update_taken = branch_taken;

  // ---------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------

  logic mem_active;
  logic mem_access;
  logic mem_issued_r;
  logic lsu_fault;
  logic [4:0] lsu_fault_cause;
  logic lsu_blocking;
  logic lsu_issued;
  logic lsu_stall;
  logic lsu_wait_load;
  logic vector_fast;
  logic wb_blocks_younger;
  logic order_overlap;
  logic issue_enable;
  logic blocking_rsp_valid;
  logic [31:0] blocking_rsp_data;
  logic blocking_rsp_err;
  logic blocking_rsp_cancelled;
  logic lsu_outstanding;
  logic store_pending;
  logic posted_pending;
  logic [31:0] mem_final;
  logic mem_vector_access;

  assign mem_active = mem_valid_r && mem_r.bubble == BUBBLE_NONE && !mem_r.ctrl.exc;
  assign mem_access = mem_active &&
                      (mem_r.ctrl.op inside {OP_LOAD, OP_STORE, OP_AMO}) && !mem_issued_r;
  assign mem_vector_access = mem_active && mem_r.ctrl.op == OP_VECTOR && mem_r.vinfo.mem != VMEM_NONE;

  // Nothing younger may reach memory while write-back can still trap or
  // redirect, or while an older vector access covers the same bytes.
  always_comb begin
    wb_blocks_younger = 1'b0;
    if (wb_valid_r) begin
      if (wb_r.bubble != BUBBLE_NONE || wb_r.ctrl.exc || wb_r.blocking) wb_blocks_younger = 1'b1;
      if (wb_r.ctrl.op inside {OP_CSR, OP_MRET, OP_FENCE, OP_FENCE_I}) wb_blocks_younger = 1'b1;
      if (wb_r.ctrl.op == OP_VECTOR && (wb_r.vinfo.needs_vstart0 || wb_r.vinfo.scalar_result)) begin
        wb_blocks_younger = 1'b1;
      end
    end
  end

  logic wb_vector_access;
  vrange_t wb_pending_range;
  logic order_push;
  logic order_full;
  logic order_empty;

  assign wb_vector_access = wb_valid_r && wb_r.bubble == BUBBLE_NONE && !wb_r.ctrl.exc &&
                            wb_r.ctrl.op == OP_VECTOR && wb_r.vinfo.mem != VMEM_NONE;

  always_comb begin
    wb_pending_range = wb_r.range;
    if (!wb_r.fast) wb_pending_range.all = 1'b1;
  end

  fm_core_vorder #(
      .ENTRIES(VORDER_ENTRIES)
  ) u_vorder (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_push         (order_push),
      .i_push_range   (wb_pending_range),
      .i_retire       (i_vmem_retire),
      .o_full         (order_full),
      .o_empty        (order_empty),
      .i_pending_valid(wb_vector_access),
      .i_pending_range(wb_pending_range),
      .i_first        ({mem_r.result[31:2], 2'b00}),
      .i_last         ({mem_r.result[31:2], 2'b11}),
      .o_overlap      (order_overlap)
  );

  assign issue_enable = !wb_blocks_younger && !order_overlap;

  fm_core_lsu #(
      .CLUSTERS  (CLUSTERS),
      .TCDM_BYTES(TCDM_BYTES),
      .L2_BYTES  (L2_BYTES)
  ) u_lsu (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_cluster_id            (i_cluster_id),
      .i_valid                 (mem_access),
      .i_store                 (mem_r.ctrl.op == OP_STORE || mem_r.ctrl.op == OP_AMO),
      .i_amo                   (mem_r.ctrl.op == OP_AMO ? mem_r.ctrl.amo : AMO_NONE),
      .i_size                  (mem_r.ctrl.op == OP_AMO ? 2'd2 : mem_r.ctrl.funct3[1:0]),
      .i_sign                  (!mem_r.ctrl.funct3[2]),
      .i_rd                    (mem_r.ctrl.rd_we ? mem_r.ctrl.rd : 5'd0),
      .i_addr                  (mem_r.result),
      .i_wdata                 (mem_r.operand),
      .i_issue_enable          (issue_enable),
      .o_fault                 (lsu_fault),
      .o_fault_cause           (lsu_fault_cause),
      .o_blocking              (lsu_blocking),
      .o_issued                (lsu_issued),
      .o_stall                 (lsu_stall),
      .o_wait_load             (lsu_wait_load),
      .i_vector                (mem_vector_access),
      .i_vector_store          (mem_r.vinfo.mem_store),
      .i_vector_first          (mem_r.range.first),
      .i_vector_last           (mem_r.range.last),
      .o_vector_fast           (vector_fast),
      .i_pmp_cfg               (pmp_cfg),
      .i_pmp_addr              (pmp_addr),
      .i_data_priv             (data_priv),
      .o_dmem_valid            (o_dmem_valid),
      .o_dmem_req              (o_dmem_req),
      .i_dmem_ready            (i_dmem_ready),
      .i_dmem_rsp_valid        (i_dmem_rsp_valid),
      .i_dmem_rsp              (i_dmem_rsp),
      .i_posted_ack            (i_posted_ack),
      .o_blocking_rsp_valid    (blocking_rsp_valid),
      .o_blocking_rsp_data     (blocking_rsp_data),
      .o_blocking_rsp_err      (blocking_rsp_err),
      .o_blocking_rsp_cancelled(blocking_rsp_cancelled),
      .o_load_we               (load_we),
      .o_load_rd               (load_rd),
      .o_load_data             (load_data),
      .o_load_pending          (load_pending),
      .o_outstanding           (lsu_outstanding),
      .o_store_pending         (store_pending),
      .o_posted_pending        (posted_pending)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || backend_advance || wb_flush) begin
      mem_issued_r <= 1'b0;
    end else if (lsu_issued) begin
      mem_issued_r <= 1'b1;
    end
  end

  // A blocking response can come back while its instruction is still held in
  // the memory stage behind a multi-cycle execute, so we park it for
  // write-back. Only one blocking access is ever outstanding.
  logic parked_valid_r;
  logic [31:0] parked_data_r;
  logic parked_err_r;
  logic parked_cancelled_r;
  logic rsp_valid;
  logic [31:0] rsp_data;
  logic rsp_err;
  logic rsp_cancelled;
  logic wb_waits_blocking;

  assign wb_waits_blocking = wb_valid_r && wb_r.blocking && wb_r.bubble == BUBBLE_NONE && !wb_r.ctrl.exc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || wb_flush || wb_fire) begin
      parked_valid_r <= 1'b0;
    end else if (blocking_rsp_valid && !wb_waits_blocking) begin
      parked_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (blocking_rsp_valid && !wb_waits_blocking) begin
      parked_data_r <= blocking_rsp_data;
      parked_err_r <= blocking_rsp_err;
      parked_cancelled_r <= blocking_rsp_cancelled;
    end
  end

  assign rsp_valid = blocking_rsp_valid || parked_valid_r;
  assign rsp_data = parked_valid_r ? parked_data_r : blocking_rsp_data;
  assign rsp_err = parked_valid_r ? parked_err_r : blocking_rsp_err;
  assign rsp_cancelled = parked_valid_r ? parked_cancelled_r : blocking_rsp_cancelled;

  // The multiplier's last addition
  assign mem_final = (mem_r.ctrl.op == OP_MUL) ? mem_r.result + mem_r.operand : mem_r.result;

  // Write-back entry
  wb_t  wb_next;
  logic mem_blocking_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || backend_advance || wb_flush) begin
      mem_blocking_r <= 1'b0;
    end else if (lsu_issued) begin
      mem_blocking_r <= lsu_blocking;
    end
  end

  always_comb begin
    wb_next.bubble = mem_r.bubble;
    wb_next.halt_cause = mem_r.halt_cause;
    wb_next.pc = mem_r.pc;
    wb_next.pc_next = mem_r.pc_next;
    wb_next.insn = mem_r.insn;
    wb_next.ctrl = mem_r.ctrl;
    wb_next.vinfo = mem_r.vinfo;
    wb_next.tval = mem_r.tval;
    wb_next.result = mem_final;
    wb_next.operand = mem_r.operand;
    wb_next.vtype = mem_r.vtype;
    wb_next.range = mem_r.range;
    wb_next.fast = mem_r.range_ok && vector_fast && (mem_r.vinfo.mem != VMEM_INDEXED);
    wb_next.blocking = (lsu_issued && lsu_blocking) || (mem_issued_r && mem_blocking_r);
    wb_next.deferred = (lsu_issued && !lsu_blocking && is_load(mem_r.ctrl.op)) ||
        (mem_issued_r && !mem_blocking_r && is_load(mem_r.ctrl.op));
    if (mem_r.range.empty && mem_r.vinfo.mem != VMEM_INDEXED) wb_next.fast = 1'b1;
    if (mem_access && lsu_fault) begin
      wb_next.ctrl.exc = 1'b1;
      wb_next.ctrl.cause = lsu_fault_cause;
      wb_next.ctrl.rd_we = 1'b0;
      wb_next.tval = mem_r.result;
    end
  end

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
  logic vq_push;
  logic vq_ready;
  logic vq_empty;
  logic vwait_r;
  logic vpushed_r;
  logic sleeping_r;
  logic wb_serial;
  logic wb_vector_stall;
  logic wb_wfi_enter;
  logic drained;
  vinsn_t vq_entry;

  assign drained   = !lsu_outstanding && !posted_pending && vq_empty && i_vec_idle;
  assign wb_serial = (wb_r.vinfo.mem != VMEM_NONE) && (!wb_r.fast || csr_vstart != '0);

  always_comb begin
    vq_entry.insn = wb_r.insn;
    vq_entry.rs1 = wb_r.result;
    vq_entry.rs2 = wb_r.operand;
    vq_entry.vl = csr_vl;
    vq_entry.vtype = csr_vtype;
    vq_entry.vstart = csr_vstart;
    vq_entry.serial = wb_serial;
    vq_entry.scalar_result = wb_r.vinfo.scalar_result;
  end

  always_comb begin
    wb_ready = 1'b1;
    wb_retire = 1'b0;
    wb_flush = 1'b0;
    wb_redirect_pc = wb_r.pc_next;
    wb_fence_i = 1'b0;
    wb_trap = 1'b0;
    wb_trap_interrupt = 1'b0;
    wb_trap_cause = wb_r.ctrl.cause;
    wb_trap_tval = wb_r.tval;
    wb_mret = 1'b0;
    wb_csr_access = 1'b0;
    wb_vset = 1'b0;
    wb_vstart_write = 1'b0;
    wb_vstart = '0;
    wb_vector_dirty = 1'b0;
    wb_sleeping = 1'b0;
    wb_vector_stall = 1'b0;
    wb_wfi_enter = 1'b0;
    halt_enter = 1'b0;
    halt_enter_cause = DCAUSE_HALTREQ;
    halt_enter_pc = wb_r.pc[31:1];
    vq_push = 1'b0;
    rf_we_a = 1'b0;
    rf_waddr_a = wb_r.ctrl.rd;
    rf_wdata_a = wb_r.result;
    order_push = 1'b0;

    if (!wb_valid_r) begin
      wb_ready = 1'b1;
    end else if (wb_r.bubble == BUBBLE_IRQ) begin
      if (irq_pending && irq_enabled && !dcsr_step) begin
        wb_trap = 1'b1;
        wb_trap_interrupt = 1'b1;
        wb_trap_cause = irq_cause;
        wb_trap_tval = '0;
      end
    end else if (wb_r.bubble == BUBBLE_HALT) begin
      halt_enter = 1'b1;
      halt_enter_cause = wb_r.halt_cause;
    end else if (wb_r.ctrl.exc) begin
      if (wb_r.ctrl.cause == CAUSE_BREAKPOINT && ebreak_debug) begin
        halt_enter = 1'b1;
        halt_enter_cause = DCAUSE_EBREAK;
      end else begin
        wb_trap = 1'b1;
      end
    end else if (wb_r.blocking) begin
      wb_ready = rsp_valid;
      if (rsp_valid) begin
        if (rsp_cancelled) begin
          if (i_debug_halt_req) begin
            halt_enter = 1'b1;
          end else if (irq_pending && irq_enabled) begin
            wb_trap = 1'b1;
            wb_trap_interrupt = 1'b1;
            wb_trap_cause = irq_cause;
            wb_trap_tval = '0;
          end else begin
            wb_flush = 1'b1;
            wb_redirect_pc = wb_r.pc;
          end
        end else if (rsp_err) begin
          wb_trap = 1'b1;
          wb_trap_cause = (wb_r.ctrl.op == OP_LOAD || wb_r.ctrl.amo == AMO_LR) ? CAUSE_LOAD_ACCESS :
                          CAUSE_STORE_ACCESS;
          wb_trap_tval = wb_r.result;
        end else begin
          wb_retire = 1'b1;
          rf_we_a = wb_r.ctrl.rd_we && wb_r.ctrl.op != OP_STORE;
          rf_wdata_a = rsp_data;
        end
      end
    end else begin
      unique case (wb_r.ctrl.op)
        OP_CSR: begin
          wb_csr_access = 1'b1;
          if (csr_illegal) begin
            wb_trap = 1'b1;
            wb_trap_cause = CAUSE_ILLEGAL;
          end else begin
            wb_retire = 1'b1;
            rf_we_a = wb_r.ctrl.rd_we;
            rf_wdata_a = csr_rdata;
            wb_flush = csr_write_effect;
          end
        end
        OP_MRET: begin
          wb_retire = 1'b1;
          wb_mret = 1'b1;
          wb_flush = 1'b1;
          wb_redirect_pc = mepc;
        end
        OP_WFI: begin
          if (irq_pending || i_debug_halt_req || dcsr_step) begin
            wb_retire = 1'b1;
          end else begin
            wb_ready = 1'b0;
            wb_sleeping = 1'b1;
          end
        end
        OP_FENCE: begin
          wb_ready  = drained;
          wb_retire = drained;
        end
        OP_FENCE_I: begin
          wb_ready   = drained;
          wb_retire  = drained;
          wb_flush   = drained;
          wb_fence_i = drained;
        end
        OP_VSET: begin
          wb_retire = 1'b1;
          rf_we_a = wb_r.ctrl.rd_we;
          wb_vset = 1'b1;
          wb_vstart_write = 1'b1;
          wb_vector_dirty = 1'b1;
        end
        OP_VECTOR: begin
          if (wb_r.vinfo.needs_vstart0 && csr_vstart != '0) begin
            wb_trap = 1'b1;
            wb_trap_cause = CAUSE_ILLEGAL;
          end else if (vwait_r || vpushed_r && (wb_serial || wb_r.vinfo.scalar_result)) begin
            wb_ready = i_vdone_valid;
            wb_vector_stall = !i_vdone_valid;
            if (i_vdone_valid) begin
              if (i_vdone.fault) begin
                wb_trap = 1'b1;
                wb_trap_cause = {1'b0, i_vdone.cause};
                wb_trap_tval = i_vdone.tval;
                wb_vstart_write = 1'b1;
                wb_vstart = i_vdone.index;
              end else begin
                wb_retire = 1'b1;
                rf_we_a = wb_r.ctrl.rd_we;
                rf_wdata_a = i_vdone.result;
              end
            end
          end else if (vpushed_r) begin
            wb_retire = 1'b1;
          end else begin
            vq_push = vq_ready && !(wb_vector_access && order_full);
            wb_vector_stall = !vq_push;
            order_push = vq_push && wb_vector_access;
            if (vq_push) begin
              wb_vstart_write = 1'b1;
              wb_vector_dirty = wb_r.vinfo.writes_vreg;
            end
            if (wb_serial || wb_r.vinfo.scalar_result) begin
              wb_ready = 1'b0;
            end else begin
              wb_ready  = vq_push;
              wb_retire = vq_push;
            end
          end
        end
        default: begin
          wb_retire = 1'b1;
          rf_we_a   = wb_r.ctrl.rd_we && !wb_r.deferred;
        end
      endcase
    end

    if (wb_trap || halt_enter) begin
      wb_flush = 1'b1;
      wb_redirect_pc = mtvec;
      wb_retire = 1'b0;
      rf_we_a = 1'b0;
    end
    if (!wb_ready) rf_we_a = 1'b0;
    wb_wfi_enter = wb_sleeping && !sleeping_r;
  end

  // A serialized or scalar-returning instruction waits for its completion.
  // Any vector instruction is pushed once even if write-back has to wait
  // for execute or memory.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || wb_fire) begin
      vwait_r   <= 1'b0;
      vpushed_r <= 1'b0;
    end else if (vq_push) begin
      vwait_r   <= wb_serial || wb_r.vinfo.scalar_result;
      vpushed_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sleeping_r <= 1'b0;
    else sleeping_r <= wb_sleeping;
  end

  // Vector issue queue
  logic [$clog2(VQ_DEPTH+1)-1:0] vq_count;

  fm_fifo #(
      .T    (vinsn_t),
      .DEPTH(VQ_DEPTH)
  ) u_vq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(vq_push),
      .o_ready(vq_ready),
      .i_data (vq_entry),
      .o_valid(o_vq_valid),
      .i_ready(i_vq_ready),
      .o_data (o_vq),
      .o_count(vq_count)
  );

  assign vq_empty = (vq_count == '0);

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------

  logic ex_ready;
  logic mem_ready;

  assign ex_ready = !ex_valid_r || ex_done;
  assign mem_ready = !mem_valid_r || !lsu_stall;
  assign backend_advance = ex_ready && mem_ready && (!wb_valid_r || wb_ready) && !wb_flush;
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

  assign retire_count = wb_retire && wb_fire;
  assign events = {
    wb_wfi_enter || lsu_wait_load,
    wb_vector_stall || (mem_access && order_overlap),
    vq_push,
    o_dmem_valid && !i_dmem_ready,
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

  assign o_dmem_cancel = wb_waits_blocking && !parked_valid_r && wb_r.ctrl.op == OP_LOAD && (i_debug_halt_req || irq_pending && irq_enabled);
  assign o_scalar_store_pending = store_pending;
  assign o_sleeping = wb_sleeping;
  assign o_busy = ((run_r == RUN_ACTIVE) && !wb_sleeping) || (run_r == RUN_HALTING) || fetch_busy ||
                  lsu_outstanding || posted_pending || !vq_empty || !order_empty || dbg_done_r;

  // ---------------------------------------------------------------------------
  // Commit trace for the testbench
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Read by the testbench through hierarchical references
  /* verilator lint_off UNUSEDSIGNAL */
  logic trace_retire;
  logic trace_trap;
  logic trace_interrupt;
  logic trace_deferred;
  logic trace_store;

  assign trace_retire = wb_retire && wb_fire;
  assign trace_trap = wb_trap && !wb_trap_interrupt;
  assign trace_interrupt = wb_trap && wb_trap_interrupt;
  assign trace_deferred = wb_r.deferred && wb_r.ctrl.rd_we;
  assign trace_store = wb_r.ctrl.op == OP_STORE;
  /* verilator lint_on UNUSEDSIGNAL */
`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_flush_spares_issued_access;
    @(posedge i_clk) disable iff (!i_rst_n) wb_flush |-> !mem_issued_r && !lsu_issued;
  endproperty
  assert property (p_flush_spares_issued_access);

  property p_vdone_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_vdone_valid |-> vwait_r;
  endproperty
  assert property (p_vdone_expected);

  property p_vq_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_vq_valid && !i_vq_ready |=> o_vq_valid && $stable(
        o_vq
    );
  endproperty
  assert property (p_vq_stable);

  property p_take_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) id_advance |-> f_valid && !inject;
  endproperty
  assert property (p_take_in_order);

  property p_one_bubble;
    @(posedge i_clk) disable iff (!i_rst_n) inject_fire |-> !bubble_inflight_r;
  endproperty
  assert property (p_one_bubble);

  property p_cancel_holds;
    @(posedge i_clk) disable iff (!i_rst_n) o_dmem_cancel && !i_dmem_rsp_valid |=> wb_r.blocking || wb_flush;
  endproperty
  assert property (p_cancel_holds);

  property p_halted_quiet;
    @(posedge i_clk) disable iff (!i_rst_n) o_debug_halted |-> !o_dmem_valid && !o_fetch_valid;
  endproperty
  assert property (p_halted_quiet);
`endif

endmodule
