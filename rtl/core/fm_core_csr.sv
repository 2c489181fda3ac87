// Machine, user, vector and debug CSRs, trap entry and interrupt selection
//
// Every CSR instruction executes at write-back, so reads see the state left
// by all older instructions and writes need no forwarding. The debug port
// uses the same read and write path while the hart is halted.
module fm_core_csr
  import fm_pkg::*;
  import fm_core_pkg::*;
#(
    parameter int LANES = LARGE_LANES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [31:0] i_hart_id,

    // CSR access
    input  logic        i_access,
    input  logic        i_debug_access,
    input  logic [11:0] i_addr,
    input  logic [ 1:0] i_op,
    input  logic [31:0] i_operand,
    input  logic        i_write,
    output logic [31:0] o_rdata,
    output logic        o_illegal,
    output logic        o_write_effect,

    // Trap entry and return
    input  logic        i_trap,
    input  logic        i_trap_interrupt,
    input  logic [ 4:0] i_trap_cause,
    input  logic [31:0] i_trap_tval,
    input  logic [31:1] i_trap_pc,
    input  logic        i_mret,
    output logic [31:0] o_mtvec,
    output logic [31:0] o_mepc,

    // Interrupts
    input  logic       i_irq,
    input  logic       i_posted_err,
    output logic       o_irq_pending,
    output logic       o_irq_enabled,
    output logic [4:0] o_irq_cause,

    // Vector state
    input  logic                  i_vset,
    input  logic   [    VL_W-1:0] i_vset_vl,
    input  vtype_t                i_vset_vtype,
    input  logic                  i_vstart_write,
    input  logic   [VSTART_W-1:0] i_vstart,
    input  logic                  i_vector_dirty,
    output logic   [    VL_W-1:0] o_vl,
    output vtype_t                o_vtype,
    output logic   [VSTART_W-1:0] o_vstart,
    output logic                  o_vector_enabled,

    // Debug
    input  logic        i_debug_enter,
    input  logic [ 2:0] i_debug_cause,
    input  logic [31:1] i_debug_pc,
    input  logic        i_debug_resume,
    output logic [31:0] o_dpc,
    output logic        o_step,
    output logic        o_ebreak_debug,

    // Counters
    input logic       i_retire,
    input logic [5:0] i_events,

    // Privilege and protection
    output logic [1:0]       o_priv,
    output logic             o_tw,
    output logic [1:0]       o_data_priv,
    output logic [3:0][ 7:0] o_pmp_cfg,
    output logic [3:0][31:0] o_pmp_addr
);

  localparam int VLEN = LANES * LANE_VREG_BITS;
  localparam logic [31:0] MISA = 32'h4010_1105;
  localparam logic [31:0] MIE_MASK = 32'h0001_0800;
  localparam logic [8:0] COUNTER_MASK = 9'h1FD;
  localparam int HPM_COUNTERS = 6;

  // CSR numbers
  localparam logic [11:0] CSR_VSTART = 12'h008;
  localparam logic [11:0] CSR_VXSAT = 12'h009;
  localparam logic [11:0] CSR_VXRM = 12'h00A;
  localparam logic [11:0] CSR_VCSR = 12'h00F;
  localparam logic [11:0] CSR_MSTATUS = 12'h300;
  localparam logic [11:0] CSR_MISA = 12'h301;
  localparam logic [11:0] CSR_MIE = 12'h304;
  localparam logic [11:0] CSR_MTVEC = 12'h305;
  localparam logic [11:0] CSR_MCOUNTEREN = 12'h306;
  localparam logic [11:0] CSR_MSTATUSH = 12'h310;
  localparam logic [11:0] CSR_MCOUNTINHIBIT = 12'h320;
  localparam logic [11:0] CSR_MSCRATCH = 12'h340;
  localparam logic [11:0] CSR_MEPC = 12'h341;
  localparam logic [11:0] CSR_MCAUSE = 12'h342;
  localparam logic [11:0] CSR_MTVAL = 12'h343;
  localparam logic [11:0] CSR_MIP = 12'h344;
  localparam logic [11:0] CSR_PMPCFG0 = 12'h3A0;
  localparam logic [11:0] CSR_DCSR = 12'h7B0;
  localparam logic [11:0] CSR_DPC = 12'h7B1;
  localparam logic [11:0] CSR_MCYCLE = 12'hB00;
  localparam logic [11:0] CSR_MINSTRET = 12'hB02;
  localparam logic [11:0] CSR_MCYCLEH = 12'hB80;
  localparam logic [11:0] CSR_MINSTRETH = 12'hB82;
  localparam logic [11:0] CSR_VL = 12'hC20;
  localparam logic [11:0] CSR_VTYPE = 12'hC21;
  localparam logic [11:0] CSR_VLENB = 12'hC22;
  localparam logic [11:0] CSR_MVENDORID = 12'hF11;
  localparam logic [11:0] CSR_MCONFIGPTR = 12'hF15;
  localparam logic [11:0] CSR_MHARTID = 12'hF14;

  // State
  logic [1:0] priv_r;
  logic mie_r;
  logic mpie_r;
  logic [1:0] mpp_r;
  logic [1:0] vs_r;
  logic mprv_r;
  logic tw_r;
  logic [31:0] mie_enable_r;
  logic mip_posted_r;
  logic [31:2] mtvec_r;
  logic [31:0] mscratch_r;
  logic [31:1] mepc_r;
  logic mcause_interrupt_r;
  logic [4:0] mcause_code_r;
  logic [31:0] mtval_r;
  logic [8:0] mcounteren_r;
  logic [8:0] mcountinhibit_r;
  logic [63:0] mcycle_r;
  logic [63:0] minstret_r;
  logic [HPM_COUNTERS-1:0][31:0] hpm_r;
  logic [3:0][7:0] pmp_cfg_r;
  logic [3:0][31:0] pmp_addr_r;
  logic [VL_W-1:0] vl_r;
  vtype_t vtype_r;
  logic [VSTART_W-1:0] vstart_r;
  logic [1:0] vxrm_r;
  logic vxsat_r;
  logic dcsr_ebreakm_r;
  logic dcsr_ebreaku_r;
  logic dcsr_step_r;
  logic [1:0] dcsr_prv_r;
  logic [2:0] dcsr_cause_r;
  logic [31:1] dpc_r;

  logic [31:0] mstatus;
  logic [31:0] mip;
  logic [31:0] dcsr;
  logic [31:0] vtype_word;

  assign mstatus = {
    (vs_r == 2'b11),
    8'b0,
    1'b0,
    tw_r,
    3'b0,
    mprv_r,
    4'b0,
    mpp_r,
    vs_r,
    1'b0,
    mpie_r,
    3'b0,
    mie_r,
    3'b0
  };
  assign mip = {15'b0, mip_posted_r, 4'b0, i_irq, 11'b0};
  assign dcsr = {
    4'd4,
    12'b0,
    dcsr_ebreakm_r,
    2'b0,
    dcsr_ebreaku_r,
    3'b0,
    dcsr_cause_r,
    3'b0,
    dcsr_step_r,
    dcsr_prv_r
  };
  assign vtype_word = {vtype_r.vill, 23'b0, vtype_r.vma, vtype_r.vta, vtype_r.vsew, vtype_r.vlmul};

  // Read and legality
  logic exists;
  logic counter_allowed;
  logic vector_csr;
  logic [4:0] counter_index;

  assign counter_index = i_addr[4:0];

  always_comb begin
    o_rdata = '0;
    exists = 1'b1;
    vector_csr = 1'b0;
    counter_allowed = 1'b1;

    unique casez (i_addr)
      CSR_VSTART: begin
        o_rdata = 32'(vstart_r);
        vector_csr = 1'b1;
      end
      CSR_VXSAT: begin
        o_rdata = {31'b0, vxsat_r};
        vector_csr = 1'b1;
      end
      CSR_VXRM: begin
        o_rdata = {30'b0, vxrm_r};
        vector_csr = 1'b1;
      end
      CSR_VCSR: begin
        o_rdata = {29'b0, vxrm_r, vxsat_r};
        vector_csr = 1'b1;
      end
      CSR_VL: begin
        o_rdata = 32'(vl_r);
        vector_csr = 1'b1;
      end
      CSR_VTYPE: begin
        o_rdata = vtype_word;
        vector_csr = 1'b1;
      end
      CSR_VLENB: begin
        o_rdata = 32'(VLEN / 8);
        vector_csr = 1'b1;
      end
      CSR_MSTATUS: o_rdata = mstatus;
      CSR_MSTATUSH: o_rdata = '0;
      CSR_MISA: o_rdata = MISA;
      CSR_MIE: o_rdata = mie_enable_r;
      CSR_MTVEC: o_rdata = {mtvec_r, 2'b00};
      CSR_MCOUNTEREN: o_rdata = {23'b0, mcounteren_r};
      CSR_MCOUNTINHIBIT: o_rdata = {23'b0, mcountinhibit_r};
      CSR_MSCRATCH: o_rdata = mscratch_r;
      CSR_MEPC: o_rdata = {mepc_r, 1'b0};
      CSR_MCAUSE: o_rdata = {mcause_interrupt_r, 26'b0, mcause_code_r};
      CSR_MTVAL: o_rdata = mtval_r;
      CSR_MIP: o_rdata = mip;
      CSR_PMPCFG0: o_rdata = pmp_cfg_r;
      12'h3A1, 12'h3A2, 12'h3A3: o_rdata = '0;
      12'h3B?: o_rdata = (i_addr[3:2] == 2'b00) ? pmp_addr_r[i_addr[1:0]] : '0;
      CSR_DCSR: begin
        o_rdata = dcsr;
        exists  = i_debug_access;
      end
      CSR_DPC: begin
        o_rdata = {dpc_r, 1'b0};
        exists  = i_debug_access;
      end
      12'hB0?, 12'hB1?, 12'hB8?, 12'hB9?, 12'hC0?, 12'hC1?, 12'hC8?, 12'hC9?: begin
        if (i_addr[11:8] == 4'hC)
          counter_allowed = (priv_r == PRIV_M) || i_debug_access ||
                                                     ((counter_index < 5'd9) && mcounteren_r[counter_index[3:0]]);
        if (i_addr[7:5] == 3'b000) begin
          unique case (counter_index)
            5'd0: o_rdata = mcycle_r[31:0];
            5'd1: exists = 1'b0;
            5'd2: o_rdata = minstret_r[31:0];
            5'd3, 5'd4, 5'd5, 5'd6, 5'd7, 5'd8: o_rdata = hpm_r[counter_index-5'd3];
            default: o_rdata = '0;
          endcase
        end else if (i_addr[7:5] == 3'b100) begin
          unique case (counter_index)
            5'd0: o_rdata = mcycle_r[63:32];
            5'd1: exists = 1'b0;
            5'd2: o_rdata = minstret_r[63:32];
            default: o_rdata = '0;
          endcase
        end
      end
      CSR_MVENDORID, 12'hF12, 12'hF13, CSR_MCONFIGPTR: o_rdata = '0;
      CSR_MHARTID: o_rdata = i_hart_id;
      // mhpmevent3 to mhpmevent31 select fixed events and read as zero
      default: exists = (i_addr[11:5] == 7'b0011_001) && (i_addr[4:0] >= 5'd3);
    endcase
  end

  always_comb begin
    o_illegal = !exists || !counter_allowed;
    if (!i_debug_access) begin
      if (i_addr[9:8] > priv_r) o_illegal = 1'b1;
      if (i_addr[11:4] == 8'h7B) o_illegal = 1'b1;
    end
    if (i_write && i_addr[11:10] == 2'b11) o_illegal = 1'b1;
    if (vector_csr && vs_r == 2'b00 && !i_debug_access) o_illegal = 1'b1;
  end

  // Write data
  logic [31:0] wdata;
  logic write;

  always_comb begin
    unique case (i_op)
      2'b10:   wdata = o_rdata | i_operand;
      2'b11:   wdata = o_rdata & ~i_operand;
      default: wdata = i_operand;
    endcase
  end

  assign write = i_access && i_write && !o_illegal;
  assign o_write_effect = i_write && !o_illegal;

  // Interrupts
  logic [31:0] pending;

  assign pending = mip & mie_enable_r;
  assign o_irq_pending = (pending != '0);
  assign o_irq_enabled = (priv_r == PRIV_U) || mie_r;
  assign o_irq_cause = pending[16] ? IRQ_POSTED_STORE : IRQ_EXTERNAL;

  // PMP writes honour the lock bits
  function automatic logic [7:0] legal_cfg(logic [7:0] value);
    logic [7:0] cfg;
    cfg = value & 8'b1001_1111;
    if (cfg[1:0] == 2'b10) cfg[1] = 1'b0;
    return cfg;
  endfunction

  logic [3:0] addr_locked;

  always_comb begin
    for (int region = 0; region < 4; region++) begin
      addr_locked[region] = pmp_cfg_r[region][7];
      if (region < 3 && pmp_cfg_r[(region < 3) ? region+1 : 3][7] &&
          pmp_cfg_r[(region < 3) ? region+1 : 3][4:3] == 2'b01) begin
        addr_locked[region] = 1'b1;
      end
    end
  end

  // Counter halves
  //
  // The 64-bit counters step as two 32-bit halves, so the retire enable and
  // the write decode never meet a 64-bit carry chain. A registered flag says
  // that the low half is all ones, and the high half steps in the same cycle
  // in which the low half wraps, so a read of either half always sees the
  // whole counter.
  logic count_cycle;
  logic count_instret;
  logic mcycle_low_full_r;
  logic minstret_low_full_r;

  assign count_cycle   = !mcountinhibit_r[0];
  assign count_instret = !mcountinhibit_r[2] && i_retire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mcycle_low_full_r   <= 1'b0;
      minstret_low_full_r <= 1'b0;
    end else begin
      if (write && i_addr == CSR_MCYCLE) begin
        mcycle_low_full_r <= (wdata == '1);
      end else if (count_cycle) begin
        mcycle_low_full_r <= (mcycle_r[31:0] == 32'hFFFF_FFFE);
      end
      if (write && i_addr == CSR_MINSTRET) begin
        minstret_low_full_r <= (wdata == '1);
      end else if (count_instret) begin
        minstret_low_full_r <= (minstret_r[31:0] == 32'hFFFF_FFFE);
      end
    end
  end

  // State update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      priv_r <= PRIV_M;
      mie_r <= 1'b0;
      mpie_r <= 1'b0;
      mpp_r <= PRIV_U;
      vs_r <= 2'b00;
      mprv_r <= 1'b0;
      tw_r <= 1'b0;
      mie_enable_r <= '0;
      mip_posted_r <= 1'b0;
      mtvec_r <= '0;
      mcause_interrupt_r <= 1'b0;
      mcause_code_r <= '0;
      mcounteren_r <= '0;
      mcountinhibit_r <= '0;
      mcycle_r <= '0;
      minstret_r <= '0;
      hpm_r <= '0;
      mscratch_r <= '0;
      mepc_r <= '0;
      mtval_r <= '0;
      dpc_r <= '0;
      pmp_cfg_r <= '0;
      pmp_addr_r <= '0;
      vl_r <= '0;
      vtype_r <= '{vill: 1'b1, default: '0};
      vstart_r <= '0;
      vxrm_r <= '0;
      vxsat_r <= 1'b0;
      dcsr_ebreakm_r <= 1'b0;
      dcsr_ebreaku_r <= 1'b0;
      dcsr_step_r <= 1'b0;
      dcsr_prv_r <= PRIV_M;
      dcsr_cause_r <= '0;
    end else begin
      // Counters, where a CSR write below takes precedence
      if (count_cycle) begin
        mcycle_r[31:0] <= mcycle_r[31:0] + 32'd1;
        if (mcycle_low_full_r) mcycle_r[63:32] <= mcycle_r[63:32] + 32'd1;
      end
      if (count_instret) begin
        minstret_r[31:0] <= minstret_r[31:0] + 32'd1;
        if (minstret_low_full_r) minstret_r[63:32] <= minstret_r[63:32] + 32'd1;
      end
      for (int counter = 0; counter < HPM_COUNTERS; counter++) begin
        if (!mcountinhibit_r[counter+3] && i_events[counter])
          hpm_r[counter] <= hpm_r[counter] + 32'd1;
      end

      if (write) begin
        unique casez (i_addr)
          CSR_VSTART: vstart_r <= VSTART_W'(wdata & 32'(VLEN - 1));
          CSR_VXSAT: vxsat_r <= wdata[0];
          CSR_VXRM: vxrm_r <= wdata[1:0];
          CSR_VCSR: begin
            vxsat_r <= wdata[0];
            vxrm_r  <= wdata[2:1];
          end
          CSR_MSTATUS: begin
            mie_r  <= wdata[3];
            mpie_r <= wdata[7];
            mpp_r  <= (wdata[12:11] == PRIV_U) ? PRIV_U : PRIV_M;
            vs_r   <= wdata[10:9];
            mprv_r <= wdata[17];
            tw_r   <= wdata[21];
          end
          CSR_MIE: mie_enable_r <= wdata & MIE_MASK;
          CSR_MTVEC: mtvec_r <= wdata[31:2];
          CSR_MCOUNTEREN: mcounteren_r <= wdata[8:0] & COUNTER_MASK;
          CSR_MCOUNTINHIBIT: mcountinhibit_r <= wdata[8:0] & COUNTER_MASK;
          CSR_MSCRATCH: mscratch_r <= wdata;
          CSR_MEPC: mepc_r <= wdata[31:1];
          CSR_MCAUSE: begin
            mcause_interrupt_r <= wdata[31];
            mcause_code_r <= wdata[4:0];
          end
          CSR_MTVAL: mtval_r <= wdata;
          CSR_MIP: if (!wdata[16]) mip_posted_r <= 1'b0;
          CSR_PMPCFG0: begin
            for (int region = 0; region < 4; region++) begin
              if (!pmp_cfg_r[region][7]) pmp_cfg_r[region] <= legal_cfg(wdata[8*region+:8]);
            end
          end
          12'h3B?: begin
            if (i_addr[3:2] == 2'b00 && !addr_locked[i_addr[1:0]]) pmp_addr_r[i_addr[1:0]] <= wdata;
          end
          CSR_DCSR: begin
            dcsr_ebreakm_r <= wdata[15];
            dcsr_ebreaku_r <= wdata[12];
            dcsr_step_r <= wdata[2];
            if (wdata[1:0] == PRIV_M || wdata[1:0] == PRIV_U) dcsr_prv_r <= wdata[1:0];
          end
          CSR_DPC: dpc_r <= wdata[31:1];
          CSR_MCYCLE: mcycle_r[31:0] <= wdata;
          CSR_MCYCLEH: mcycle_r[63:32] <= wdata;
          CSR_MINSTRET: minstret_r[31:0] <= wdata;
          CSR_MINSTRETH: minstret_r[63:32] <= wdata;
          12'hB03, 12'hB04, 12'hB05, 12'hB06, 12'hB07, 12'hB08: hpm_r[i_addr[3:0]-4'd3] <= wdata;
          default: ;
        endcase
      end

      // A failed store wins over a clearing write in the same cycle, so
      // no failure is lost. Software can never set the bit.
      if (i_posted_err) mip_posted_r <= 1'b1;

      // Vector state from write-back
      if (i_vset) begin
        vl_r <= i_vset_vl;
        vtype_r <= i_vset_vtype;
      end
      if (i_vstart_write) vstart_r <= i_vstart;
      if (i_vector_dirty || (write && (i_addr == CSR_VSTART || i_addr == CSR_VXSAT ||
                                        i_addr == CSR_VXRM || i_addr == CSR_VCSR))) begin
        vs_r <= 2'b11;
      end

      // Trap entry and return
      if (i_trap) begin
        mcause_interrupt_r <= i_trap_interrupt;
        mcause_code_r <= i_trap_cause;
        mtval_r <= i_trap_tval;
        mepc_r <= i_trap_pc;
        mpie_r <= mie_r;
        mie_r <= 1'b0;
        mpp_r <= priv_r;
        priv_r <= PRIV_M;
      end else if (i_mret) begin
        priv_r <= mpp_r;
        mie_r  <= mpie_r;
        mpie_r <= 1'b1;
        mpp_r  <= PRIV_U;
        if (mpp_r != PRIV_M) mprv_r <= 1'b0;
      end

      // Debug mode
      if (i_debug_enter) begin
        dcsr_cause_r <= i_debug_cause;
        dcsr_prv_r <= priv_r;
        dpc_r <= i_debug_pc;
      end else if (i_debug_resume) begin
        priv_r <= dcsr_prv_r;
        if (dcsr_prv_r != PRIV_M) mprv_r <= 1'b0;
      end
    end
  end

  assign o_mtvec = {mtvec_r, 2'b00};
  assign o_mepc = {mepc_r, 1'b0};
  assign o_dpc = {dpc_r, 1'b0};
  assign o_step = dcsr_step_r;
  assign o_ebreak_debug = (priv_r == PRIV_M) ? dcsr_ebreakm_r : dcsr_ebreaku_r;
  assign o_priv = priv_r;
  assign o_tw = tw_r;
  assign o_data_priv = (mprv_r && priv_r == PRIV_M) ? mpp_r : priv_r;
  assign o_pmp_cfg = pmp_cfg_r;
  assign o_pmp_addr = pmp_addr_r;
  assign o_vl = vl_r;
  assign o_vtype = vtype_r;
  assign o_vstart = vstart_r;
  assign o_vector_enabled = (vs_r != 2'b00);

`ifndef SYNTHESIS
  // The wrap flags always match their low halves
  a_mcycle_low_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mcycle_low_full_r == (mcycle_r[31:0] == '1));

  a_minstret_low_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      minstret_low_full_r == (minstret_r[31:0] == '1));

  // A failed store always leaves local interrupt 16 pending
  a_posted_err_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_posted_err |=> mip_posted_r);
`endif

endmodule
