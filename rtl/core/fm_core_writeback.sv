// Write-back: retirement, traps, debug entry and the vector issue queue
//
// Every decision that changes architectural state is taken here, one
// instruction at a time. Exceptions arrive with their instruction,
// interrupts and halt requests as bubbles, and a bubble is dropped if its
// cause has gone away by now. Vector instructions are pushed into the issue
// queue once, and serial or scalar-returning ones then wait for their
// completion.
module fm_core_writeback
  import fm_pkg::*;
  import fm_core_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_wb_valid,
    // The vector range and vtype of the record are used elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input wb_t i_wb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_wb_vector_access,
    output logic o_ready,
    output logic o_retire,
    output logic o_flush,
    output logic [31:0] o_redirect_pc,
    output logic o_fence_i,

    // Register-file write port
    output logic        o_rf_we,
    output logic [ 4:0] o_rf_waddr,
    output logic [31:0] o_rf_wdata,

    // Blocking response and memory state
    input  logic        i_rsp_valid,
    input  logic [31:0] i_rsp_data,
    input  logic        i_rsp_err,
    input  logic        i_rsp_cancelled,
    input  logic        i_lsu_outstanding,
    input  logic        i_posted_pending,
    input  logic        i_order_full,
    input  logic        i_order_empty,
    output logic        o_order_push,

    // Traps and debug entry
    input  logic        i_irq_pending,
    input  logic        i_irq_enabled,
    input  logic [ 4:0] i_irq_cause,
    input  logic        i_step,
    input  logic        i_ebreak_debug,
    input  logic        i_debug_halt_req,
    input  logic [31:0] i_mtvec,
    input  logic [31:0] i_mepc,
    output logic        o_trap,
    output logic        o_trap_interrupt,
    output logic [ 4:0] o_trap_cause,
    output logic [31:0] o_trap_tval,
    output logic        o_mret,
    output logic        o_halt_enter,
    output logic [ 2:0] o_halt_cause,
    output logic [31:1] o_halt_pc,
    output logic        o_sleeping,
    output logic        o_wfi_enter,

    // CSR access
    input  logic        i_csr_illegal,
    input  logic        i_csr_write_effect,
    input  logic [31:0] i_csr_rdata,
    output logic        o_csr_access,

    // Vector state
    input  logic   [    VL_W-1:0] i_vl,
    input  vtype_t                i_vtype,
    input  logic   [VSTART_W-1:0] i_vstart,
    output logic                  o_vset,
    output logic                  o_vstart_write,
    output logic   [VSTART_W-1:0] o_vstart,
    output logic                  o_vector_dirty,
    output logic                  o_vector_stall,

    // Vector issue queue and completions
    output logic   o_vq_push,
    output logic   o_vq_empty,
    output logic   o_vq_valid,
    output vinsn_t o_vq,
    input  logic   i_vq_ready,
    input  logic   i_vdone_valid,
    input  vdone_t i_vdone,
    input  logic   i_vec_idle
);

  localparam int VQ_DEPTH = 4;

  logic   vq_ready;
  logic   vwait_r;
  logic   vpushed_r;
  logic   sleeping_r;
  logic   wb_serial;
  logic   drained;
  logic   fire;
  vinsn_t vq_entry;

  assign fire = i_wb_valid && o_ready;

  // FENCE waits for every vector memory instruction of the hart to retire
  // from the range table, not only for the vector unit to look idle
  assign drained = !i_lsu_outstanding && !i_posted_pending && o_vq_empty && i_vec_idle &&
      i_order_empty;
  assign wb_serial = (i_wb.vinfo.mem != VMEM_NONE) && (!i_wb.fast || i_vstart != '0);

  always_comb begin
    vq_entry.insn = i_wb.insn;
    vq_entry.rs1 = i_wb.result;
    vq_entry.rs2 = i_wb.operand;
    vq_entry.vl = i_vl;
    vq_entry.vtype = i_vtype;
    vq_entry.vstart = i_vstart;
    vq_entry.serial = wb_serial;
    vq_entry.scalar_result = i_wb.vinfo.scalar_result;
  end

  always_comb begin
    o_ready = 1'b1;
    o_retire = 1'b0;
    o_flush = 1'b0;
    o_redirect_pc = i_wb.pc_next;
    o_fence_i = 1'b0;
    o_trap = 1'b0;
    o_trap_interrupt = 1'b0;
    o_trap_cause = i_wb.ctrl.cause;
    o_trap_tval = i_wb.tval;
    o_mret = 1'b0;
    o_csr_access = 1'b0;
    o_vset = 1'b0;
    o_vstart_write = 1'b0;
    o_vstart = '0;
    o_vector_dirty = 1'b0;
    o_sleeping = 1'b0;
    o_vector_stall = 1'b0;
    o_wfi_enter = 1'b0;
    o_halt_enter = 1'b0;
    o_halt_cause = DCAUSE_HALTREQ;
    o_halt_pc = i_wb.pc[31:1];
    o_vq_push = 1'b0;
    o_rf_we = 1'b0;
    o_rf_waddr = i_wb.ctrl.rd;
    o_rf_wdata = i_wb.result;
    o_order_push = 1'b0;

    if (!i_wb_valid) begin
      o_ready = 1'b1;
    end else if (i_wb.bubble == BUBBLE_IRQ) begin
      if (i_irq_pending && i_irq_enabled && !i_step) begin
        o_trap = 1'b1;
        o_trap_interrupt = 1'b1;
        o_trap_cause = i_irq_cause;
        o_trap_tval = '0;
      end
    end else if (i_wb.bubble == BUBBLE_HALT) begin
      o_halt_enter = 1'b1;
      o_halt_cause = i_wb.halt_cause;
    end else if (i_wb.ctrl.exc) begin
      if (i_wb.ctrl.cause == CAUSE_BREAKPOINT && i_ebreak_debug) begin
        o_halt_enter = 1'b1;
        o_halt_cause = DCAUSE_EBREAK;
      end else begin
        o_trap = 1'b1;
      end
    end else if (i_wb.blocking) begin
      o_ready = i_rsp_valid;
      if (i_rsp_valid) begin
        if (i_rsp_cancelled) begin
          if (i_debug_halt_req) begin
            o_halt_enter = 1'b1;
          end else if (i_irq_pending && i_irq_enabled) begin
            o_trap = 1'b1;
            o_trap_interrupt = 1'b1;
            o_trap_cause = i_irq_cause;
            o_trap_tval = '0;
          end else begin
            o_flush = 1'b1;
            o_redirect_pc = i_wb.pc;
          end
        end else if (i_rsp_err) begin
          o_trap = 1'b1;
          o_trap_cause = (i_wb.ctrl.op == OP_LOAD || i_wb.ctrl.amo == AMO_LR) ? CAUSE_LOAD_ACCESS :
                          CAUSE_STORE_ACCESS;
          o_trap_tval = i_wb.result;
        end else begin
          o_retire = 1'b1;
          o_rf_we = i_wb.ctrl.rd_we && i_wb.ctrl.op != OP_STORE;
          o_rf_wdata = i_rsp_data;
        end
      end
    end else begin
      unique case (i_wb.ctrl.op)
        OP_CSR: begin
          o_csr_access = 1'b1;
          if (i_csr_illegal) begin
            o_trap = 1'b1;
            o_trap_cause = CAUSE_ILLEGAL;
          end else begin
            o_retire = 1'b1;
            o_rf_we = i_wb.ctrl.rd_we;
            o_rf_wdata = i_csr_rdata;
            o_flush = i_csr_write_effect;
          end
        end
        OP_MRET: begin
          o_retire = 1'b1;
          o_mret = 1'b1;
          o_flush = 1'b1;
          o_redirect_pc = i_mepc;
        end
        OP_WFI: begin
          // The wake flushes the two younger instructions in execute and
          // memory, so that an interrupt or halt bubble goes in ahead of them
          // and is taken with mepc at the instruction after the WFI.
          if (i_irq_pending || i_debug_halt_req || i_step) begin
            o_retire = 1'b1;
            o_flush  = 1'b1;
          end else begin
            o_ready = 1'b0;
            o_sleeping = 1'b1;
          end
        end
        OP_FENCE: begin
          o_ready  = drained;
          o_retire = drained;
        end
        OP_FENCE_I: begin
          o_ready   = drained;
          o_retire  = drained;
          o_flush   = drained;
          o_fence_i = drained;
        end
        OP_VSET: begin
          o_retire = 1'b1;
          o_rf_we = i_wb.ctrl.rd_we;
          o_vset = 1'b1;
          o_vstart_write = 1'b1;
          o_vector_dirty = 1'b1;
        end
        OP_VECTOR: begin
          if (i_wb.vinfo.needs_vstart0 && i_vstart != '0) begin
            o_trap = 1'b1;
            o_trap_cause = CAUSE_ILLEGAL;
          end else if (vwait_r || vpushed_r && (wb_serial || i_wb.vinfo.scalar_result)) begin
            o_ready = i_vdone_valid;
            o_vector_stall = !i_vdone_valid;
            if (i_vdone_valid) begin
              if (i_vdone.fault) begin
                o_trap = 1'b1;
                o_trap_cause = {1'b0, i_vdone.cause};
                o_trap_tval = i_vdone.tval;
                o_vstart_write = 1'b1;
                o_vstart = i_vdone.index;
              end else begin
                o_retire = 1'b1;
                o_rf_we = i_wb.ctrl.rd_we;
                o_rf_wdata = i_vdone.result;
              end
            end
          end else if (vpushed_r) begin
            o_retire = 1'b1;
          end else begin
            o_vq_push = vq_ready && !(i_wb_vector_access && i_order_full);
            o_vector_stall = !o_vq_push;
            o_order_push = o_vq_push && i_wb_vector_access;
            if (o_vq_push) begin
              o_vstart_write = 1'b1;
              o_vector_dirty = i_wb.vinfo.writes_vreg;
            end
            if (wb_serial || i_wb.vinfo.scalar_result) begin
              o_ready = 1'b0;
            end else begin
              o_ready  = o_vq_push;
              o_retire = o_vq_push;
            end
          end
        end
        default: begin
          o_retire = 1'b1;
          o_rf_we  = i_wb.ctrl.rd_we && !i_wb.deferred;
        end
      endcase
    end

    if (o_trap || o_halt_enter) begin
      o_flush = 1'b1;
      o_redirect_pc = i_mtvec;
      o_retire = 1'b0;
      o_rf_we = 1'b0;
    end
    if (!o_ready) o_rf_we = 1'b0;
    o_wfi_enter = o_sleeping && !sleeping_r;
  end

  // A serialized or scalar-returning instruction waits for its completion.
  // Any vector instruction is pushed once even if write-back has to wait
  // for execute or memory.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || fire) begin
      vwait_r   <= 1'b0;
      vpushed_r <= 1'b0;
    end else if (o_vq_push) begin
      vwait_r   <= wb_serial || i_wb.vinfo.scalar_result;
      vpushed_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sleeping_r <= 1'b0;
    else sleeping_r <= o_sleeping;
  end

  // Vector issue queue
  logic [$clog2(VQ_DEPTH+1)-1:0] vq_count;

  fm_fifo #(
      .T    (vinsn_t),
      .DEPTH(VQ_DEPTH)
  ) u_vq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(o_vq_push),
      .o_ready(vq_ready),
      .i_data (vq_entry),
      .o_valid(o_vq_valid),
      .i_ready(i_vq_ready),
      .o_data (o_vq),
      .o_count(vq_count)
  );

  assign o_vq_empty = (vq_count == '0);

`ifndef SYNTHESIS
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
`endif

endmodule
