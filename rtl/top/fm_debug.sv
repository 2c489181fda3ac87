// RISC-V external debug module (version 0.13) for every hart of the block
//
// The host reaches the registers through the DMI window of the APB block, and
// every DMI access is answered in the next cycle. Halt requests are levels
// per hart, a resume is a one-cycle pulse, and an abstract command reads or
// writes one GPR or CSR through the core's register port while its hart is
// halted. System bus accesses are handled by fm_debug_sba.
module fm_debug
  import fm_pkg::*;
  import fm_debug_pkg::*;
#(
    parameter int HARTS = LARGE_CLUSTERS * LARGE_CORES
) (
    input logic i_clk,
    input logic i_rst_n,

    // DMI from the host registers
    input  logic                  i_dmi_valid,
    input  logic                  i_dmi_write,
    input  logic [DMI_ADDR_W-1:0] i_dmi_addr,
    input  logic [          31:0] i_dmi_wdata,
    output logic                  o_dmi_rsp_valid,
    output logic [          31:0] o_dmi_rsp_rdata,

    // Cluster reset
    output logic o_ndmreset,

    // Run control, one bit per hart
    output logic [HARTS-1:0] o_halt_req,
    output logic [HARTS-1:0] o_resume_req,
    input  logic [HARTS-1:0] i_halted,
    input  logic [HARTS-1:0] i_unavailable,

    // Register port of the cores
    output logic [HARTS-1:0]       o_reg_valid,
    output logic                   o_reg_write,
    output logic [     15:0]       o_reg_num,
    output logic [     31:0]       o_reg_wdata,
    input  logic [HARTS-1:0]       i_reg_done,
    input  logic [HARTS-1:0][31:0] i_reg_rdata,
    input  logic [HARTS-1:0]       i_reg_err,

    // System bus access through the memory tile
    output logic        o_sba_valid,
    output logic        o_sba_we,
    output logic [31:0] o_sba_addr,
    output logic [31:0] o_sba_wdata,
    input  logic        i_sba_ready,
    input  logic        i_sba_rsp_valid,
    input  logic [31:0] i_sba_rsp_rdata,
    input  logic        i_sba_rsp_err
);

  localparam int HART_W = $clog2(HARTS);
  // One spare select bit, so that a debugger scanning hartsel finds the end
  localparam int HARTSEL_W = HART_W + 1;
  localparam int HART_SLOTS = 2 ** HARTSEL_W;

  typedef enum logic {
    CMD_IDLE = 1'b0,
    CMD_WAIT = 1'b1
  } cmd_state_e;

  logic dmactive_r;
  logic ndmreset_r;
  logic [HARTSEL_W-1:0] hartsel_r;
  logic [HARTS-1:0] haltreq_r;
  logic [HARTS-1:0] resume_pending_r;
  logic [HARTS-1:0] resume_sent_r;
  logic [HARTS-1:0] resumeack_r;
  logic [HARTS-1:0] havereset_r;
  logic [31:0] data0_r;
  cmderr_e cmderr_r;

  cmd_state_e cmd_state_r;
  logic [HART_W-1:0] cmd_hart_r;
  logic cmd_discard_r;
  logic [HARTS-1:0] reg_valid_r;
  logic reg_write_r;
  logic [15:0] reg_num_r;
  logic [31:0] reg_wdata_r;

  logic dmi_rsp_valid_r;
  logic [31:0] dmi_rsp_rdata_r;

  // DMI decode
  logic dmi_write;
  logic dmi_read;
  logic write_dmcontrol;
  logic write_data0;
  logic read_data0;
  logic write_abstractcs;
  logic write_command;
  logic write_abstractauto;

  assign dmi_write = i_dmi_valid && i_dmi_write;
  assign dmi_read = i_dmi_valid && !i_dmi_write;
  assign write_dmcontrol = dmi_write && (i_dmi_addr == DMI_DMCONTROL);
  assign write_data0 = dmi_write && dmactive_r && (i_dmi_addr == DMI_DATA0);
  assign read_data0 = dmi_read && dmactive_r && (i_dmi_addr == DMI_DATA0);
  assign write_abstractcs = dmi_write && dmactive_r && (i_dmi_addr == DMI_ABSTRACTCS);
  assign write_command = dmi_write && dmactive_r && (i_dmi_addr == DMI_COMMAND);
  assign write_abstractauto = dmi_write && dmactive_r && (i_dmi_addr == DMI_ABSTRACTAUTO);

  // Hart state as the debugger sees it
  logic [HARTS-1:0] unavailable;
  logic [HARTS-1:0] halted;
  logic [HARTS-1:0] running;
  logic [HART_SLOTS-1:0] exists_slot;
  logic [HART_SLOTS-1:0] halted_slot;
  logic [HART_SLOTS-1:0] running_slot;
  logic [HART_SLOTS-1:0] unavailable_slot;
  logic [HART_SLOTS-1:0] resumeack_slot;
  logic [HART_SLOTS-1:0] havereset_slot;
  logic [HART_SLOTS-1:0] resume_pending_slot;

  assign unavailable = i_unavailable | {HARTS{ndmreset_r}};
  assign halted = i_halted & ~unavailable;
  assign running = ~i_halted & ~unavailable;

  assign exists_slot = HART_SLOTS'({HARTS{1'b1}});
  assign halted_slot = HART_SLOTS'(halted);
  assign running_slot = HART_SLOTS'(running);
  assign unavailable_slot = HART_SLOTS'(unavailable);
  assign resumeack_slot = HART_SLOTS'(resumeack_r);
  assign havereset_slot = HART_SLOTS'(havereset_r);
  assign resume_pending_slot = HART_SLOTS'(resume_pending_r);

  // dmcontrol
  // Fields of features we do not have are ignored on writes
  /* verilator lint_off UNUSEDSIGNAL */
  dmcontrol_t control_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  logic control_apply;
  logic [HARTSEL_W-1:0] hartsel_written;

  assign control_fields  = dmcontrol_t'(i_dmi_wdata);
  // While dmactive is low, or in the write that clears it, only dmactive changes
  assign control_apply   = write_dmcontrol && dmactive_r && control_fields.dmactive;
  assign hartsel_written = control_fields.hartsello[HARTSEL_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dmactive_r <= 1'b0;
    end else if (write_dmcontrol) begin
      dmactive_r <= control_fields.dmactive;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !dmactive_r) begin
      ndmreset_r <= 1'b0;
      hartsel_r <= '0;
      haltreq_r <= '0;
      resume_pending_r <= '0;
      resume_sent_r <= '0;
      resumeack_r <= '0;
    end else begin
      if (control_apply) begin
        ndmreset_r <= control_fields.ndmreset;
        hartsel_r  <= hartsel_written;
      end

      for (int h = 0; h < HARTS; h++) begin
        if (control_apply && hartsel_written == HARTSEL_W'(h)) begin
          haltreq_r[h] <= control_fields.haltreq;
          if (control_fields.haltreq) begin
            resume_pending_r[h] <= 1'b0;
          end else if (control_fields.resumereq) begin
            resume_pending_r[h] <= 1'b1;
            // A pulse leaving in this cycle already serves the new request
            resume_sent_r[h] <= o_resume_req[h];
            resumeack_r[h] <= 1'b0;
          end
        end else if (resume_pending_r[h]) begin
          if (o_resume_req[h]) resume_sent_r[h] <= 1'b1;

          // A hart seen running counts as resumed, even if it was never halted
          if (unavailable[h]) begin
            resume_pending_r[h] <= 1'b0;
          end else if (!i_halted[h]) begin
            resume_pending_r[h] <= 1'b0;
            resumeack_r[h] <= 1'b1;
          end
        end
      end
    end
  end

  // havereset follows the harts, not dmactive
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      havereset_r <= '1;
    end else begin
      for (int h = 0; h < HARTS; h++) begin
        if (unavailable[h]) begin
          havereset_r[h] <= 1'b1;
        end else if (control_apply && control_fields.ackhavereset &&
                     hartsel_written == HARTSEL_W'(h)) begin
          havereset_r[h] <= 1'b0;
        end
      end
    end
  end

  // Abstract commands
  /* verilator lint_off UNUSEDSIGNAL */
  command_t command_fields;
  abstractcs_t abstractcs_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cmd_busy;
  logic sel_ready;
  logic command_start;
  logic command_unsupported;
  logic command_issue;
  logic reg_done;
  logic reg_err;
  logic [31:0] reg_rdata;
  logic cmd_hart_lost;
  cmderr_e cmderr_event;

  assign command_fields = command_t'(i_dmi_wdata);
  assign abstractcs_fields = abstractcs_t'(i_dmi_wdata);
  assign cmd_busy = (cmd_state_r != CMD_IDLE);
  assign sel_ready = halted_slot[hartsel_r] && !resume_pending_slot[hartsel_r];
  assign command_start = write_command && !cmd_busy && (cmderr_r == CMDERR_NONE);
  assign command_unsupported = (command_fields.cmdtype != CMDTYPE_ACCESS_REGISTER) ||
      (command_fields.transfer && command_fields.aarsize != AARSIZE_32) ||
      command_fields.aarpostincrement || command_fields.postexec;
  assign command_issue = command_start && !command_unsupported && sel_ready &&
      command_fields.transfer;

  assign reg_done = i_reg_done[cmd_hart_r];
  assign reg_err = i_reg_err[cmd_hart_r];
  assign reg_rdata = i_reg_rdata[cmd_hart_r];
  assign cmd_hart_lost = unavailable[cmd_hart_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_state_r   <= CMD_IDLE;
      cmd_discard_r <= 1'b0;
      reg_valid_r   <= '0;
    end else begin
      reg_valid_r <= '0;
      unique case (cmd_state_r)
        CMD_IDLE: begin
          cmd_discard_r <= 1'b0;
          if (command_issue) begin
            cmd_state_r <= CMD_WAIT;
            reg_valid_r <= HARTS'(1) << hartsel_r;
          end
        end
        default: begin
          if (!dmactive_r) cmd_discard_r <= 1'b1;
          if (reg_done || cmd_hart_lost) cmd_state_r <= CMD_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (command_issue) begin
      cmd_hart_r  <= HART_W'(hartsel_r);
      reg_write_r <= command_fields.write;
      reg_num_r   <= command_fields.regno;
      reg_wdata_r <= data0_r;
    end
  end

  // The first error of a command sticks until the debugger clears it
  always_comb begin
    cmderr_event = CMDERR_NONE;
    if (cmd_busy && (write_command || write_abstractcs || write_abstractauto || write_data0 ||
                     read_data0)) begin
      cmderr_event = CMDERR_BUSY;
    end
    if (command_start && command_unsupported) begin
      cmderr_event = CMDERR_NOT_SUPPORTED;
    end else if (command_start && !sel_ready) begin
      cmderr_event = CMDERR_HALT_RESUME;
    end
    if (cmd_busy && !cmd_discard_r) begin
      if (reg_done && reg_err) cmderr_event = CMDERR_EXCEPTION;
      else if (!reg_done && cmd_hart_lost) cmderr_event = CMDERR_HALT_RESUME;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !dmactive_r) begin
      cmderr_r <= CMDERR_NONE;
      data0_r  <= '0;
    end else begin
      if (write_abstractcs && !cmd_busy) begin
        cmderr_r <= cmderr_e'(cmderr_r & ~abstractcs_fields.cmderr);
      end else if (cmderr_r == CMDERR_NONE && cmderr_event != CMDERR_NONE) begin
        cmderr_r <= cmderr_event;
      end

      if (write_data0 && !cmd_busy) begin
        data0_r <= i_dmi_wdata;
      end else if (cmd_busy && !cmd_discard_r && reg_done && !reg_err && !reg_write_r) begin
        data0_r <= reg_rdata;
      end
    end
  end

  // System bus access
  sbcs_t sbcs;
  logic [31:0] sbaddress0;
  logic [31:0] sbdata0;

  fm_debug_sba u_sba (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_active       (dmactive_r),
      .i_sbcs_write   (dmi_write && i_dmi_addr == DMI_SBCS),
      .i_address_write(dmi_write && i_dmi_addr == DMI_SBADDRESS0),
      .i_data_write   (dmi_write && i_dmi_addr == DMI_SBDATA0),
      .i_data_read    (dmi_read && i_dmi_addr == DMI_SBDATA0),
      .i_wdata        (i_dmi_wdata),
      .o_sbcs         (sbcs),
      .o_address      (sbaddress0),
      .o_data         (sbdata0),
      .o_sba_valid    (o_sba_valid),
      .o_sba_we       (o_sba_we),
      .o_sba_addr     (o_sba_addr),
      .o_sba_wdata    (o_sba_wdata),
      .i_sba_ready    (i_sba_ready),
      .i_sba_rsp_valid(i_sba_rsp_valid),
      .i_sba_rsp_rdata(i_sba_rsp_rdata),
      .i_sba_rsp_err  (i_sba_rsp_err)
  );

  // Read mux
  dmstatus_t status;
  abstractcs_t abstractcs;
  dmcontrol_t control;
  logic [31:0] read_value;

  always_comb begin
    status = '0;
    status.allhavereset = havereset_slot[hartsel_r];
    status.anyhavereset = havereset_slot[hartsel_r];
    status.allresumeack = resumeack_slot[hartsel_r];
    status.anyresumeack = resumeack_slot[hartsel_r];
    status.allnonexistent = !exists_slot[hartsel_r];
    status.anynonexistent = !exists_slot[hartsel_r];
    status.allunavail = unavailable_slot[hartsel_r];
    status.anyunavail = unavailable_slot[hartsel_r];
    status.allrunning = running_slot[hartsel_r];
    status.anyrunning = running_slot[hartsel_r];
    status.allhalted = halted_slot[hartsel_r];
    status.anyhalted = halted_slot[hartsel_r];
    status.authenticated = 1'b1;
    status.version = DM_VERSION_0_13;

    abstractcs = '0;
    abstractcs.busy = cmd_busy;
    abstractcs.cmderr = cmderr_r;
    abstractcs.datacount = 4'd1;

    control = '0;
    control.hartsello = 10'(hartsel_r);
    control.ndmreset = ndmreset_r;
    control.dmactive = dmactive_r;

    unique case (i_dmi_addr)
      DMI_DATA0: read_value = data0_r;
      DMI_DMCONTROL: read_value = control;
      DMI_DMSTATUS: read_value = status;
      DMI_ABSTRACTCS: read_value = abstractcs;
      DMI_SBCS: read_value = sbcs;
      DMI_SBADDRESS0: read_value = sbaddress0;
      DMI_SBDATA0: read_value = sbdata0;
      DMI_HALTSUM0: read_value = 32'(halted);
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dmi_rsp_valid_r <= 1'b0;
      dmi_rsp_rdata_r <= '0;
    end else begin
      dmi_rsp_valid_r <= i_dmi_valid;
      dmi_rsp_rdata_r <= dmi_read ? read_value : '0;
    end
  end

  assign o_dmi_rsp_valid = dmi_rsp_valid_r;
  assign o_dmi_rsp_rdata = dmi_rsp_rdata_r;

  assign o_ndmreset = ndmreset_r;
  assign o_halt_req = haltreq_r;
  assign o_resume_req = resume_pending_r & ~resume_sent_r & ~haltreq_r & {HARTS{!cmd_busy}};
  assign o_reg_valid = reg_valid_r;
  assign o_reg_write = reg_write_r;
  assign o_reg_num = reg_num_r;
  assign o_reg_wdata = reg_wdata_r;

`ifndef SYNTHESIS
  a_dmi_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dmi_valid |=> o_dmi_rsp_valid);

  a_dmi_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_dmi_valid && o_dmi_rsp_valid));

  a_reg_valid_one_hart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_reg_valid));

  a_reg_valid_in_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_valid != '0 |-> cmd_busy);

  a_reg_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reg_done != '0 |-> cmd_busy && i_reg_done == (HARTS'(1) << cmd_hart_r));

  a_resume_is_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_resume_req != '0 |=> (o_resume_req & $past(
      o_resume_req
  )) == '0);

  a_resume_not_with_halt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_resume_req & o_halt_req) == '0);

  a_resume_not_in_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_resume_req != '0 |-> !cmd_busy);

  initial begin
    assert (HARTS >= 2 && HARTS <= 32)
    else $fatal(1, "fm_debug supports 2 to 32 harts");
  end
`endif

endmodule
