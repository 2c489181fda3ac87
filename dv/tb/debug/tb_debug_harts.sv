// Core side of the debug ports, with LATENCY register stages each way
module tb_debug_harts #(
    parameter int CLUSTERS = 4,
    parameter int CORES = 4,
    parameter int LATENCY = 0,
    localparam int HARTS = CLUSTERS * CORES
) (
    input logic clk,
    input logic rst_n,

    input logic [31:0]    boot_addr,
    input logic [HARTS-1:0] fetch_enable,

    input  logic                   ndmreset,
    input  logic [HARTS-1:0]       halt_req,
    input  logic [HARTS-1:0]       resume_req,
    output logic [HARTS-1:0]       halted,
    output logic [HARTS-1:0]       unavailable,
    input  logic [HARTS-1:0]       reg_valid,
    input  logic                   reg_write,
    input  logic [     15:0]       reg_num,
    input  logic [     31:0]       reg_wdata,
    output logic [HARTS-1:0]       reg_done,
    output logic [HARTS-1:0][31:0] reg_rdata,
    output logic [HARTS-1:0]       reg_err
);

  localparam logic [2:0] CAUSE_HALTREQ = 3'd3;
  localparam logic [2:0] CAUSE_STEP = 3'd4;

  typedef enum int {
    HART_IDLE,
    HART_RUNNING,
    HART_STEPPING,
    HART_HALTING,
    HART_HALTED
  } hart_state_e;

  typedef struct packed {
    logic ndmreset;
    logic [HARTS-1:0] halt_req;
    logic [HARTS-1:0] resume_req;
    logic [HARTS-1:0] reg_valid;
    logic reg_write;
    logic [15:0] reg_num;
    logic [31:0] reg_wdata;
  } down_t;

  typedef struct packed {
    logic [HARTS-1:0] halted;
    logic [HARTS-1:0] unavailable;
    logic [HARTS-1:0] done;
    logic [HARTS-1:0][31:0] rdata;
    logic [HARTS-1:0] err;
  } up_t;

  // State the testbench reads and steers
  hart_state_e state[HARTS];
  logic [31:0] gpr[HARTS][32];
  logic [31:0] pc[HARTS];
  logic [31:0] dpc[HARTS];
  logic [31:0] mscratch[HARTS];
  logic dcsr_step[HARTS];
  logic dcsr_ebreakm[HARTS];
  logic [2:0] dcsr_cause[HARTS];
  bit model_halted[HARTS];
  bit stop[CLUSTERS];
  bit in_reset[CLUSTERS];
  int reset_hold_max;
  int reset_entries[CLUSTERS];
  int done_delay;
  int accesses[HARTS];
  int resumes[HARTS];
  int halts[HARTS];
  int protocol_errors;

  down_t down_dm;
  down_t down_core;
  up_t up_core;
  up_t up_dm;

  assign down_dm = '{
          ndmreset: ndmreset,
          halt_req: halt_req,
          resume_req: resume_req,
          reg_valid: reg_valid,
          reg_write: reg_write,
          reg_num: reg_num,
          reg_wdata: reg_wdata
      };

  assign halted = up_dm.halted;
  assign unavailable = up_dm.unavailable;
  assign reg_done = up_dm.done;
  assign reg_rdata = up_dm.rdata;
  assign reg_err = up_dm.err;

  // Cluster pipeline
  if (LATENCY == 0) begin : g_direct
    assign down_core = down_dm;
    assign up_dm = up_core;
  end else begin : g_pipe
    down_t down_q[LATENCY];
    up_t   up_q  [LATENCY];
    always @(posedge clk) begin
      if (!rst_n) begin
        for (int i = 0; i < LATENCY; i++) begin
          down_q[i] <= '0;
          up_q[i]   <= '0;
        end
      end else begin
        down_q[0] <= down_dm;
        up_q[0]   <= up_core;
        for (int i = 1; i < LATENCY; i++) begin
          down_q[i] <= down_q[i-1];
          up_q[i]   <= up_q[i-1];
        end
      end
    end
    assign down_core = down_q[LATENCY-1];
    assign up_dm = up_q[LATENCY-1];
  end

  initial begin
    for (int h = 0; h < HARTS; h++) begin
      for (int r = 0; r < 32; r++) gpr[h][r] = (r == 0) ? 32'd0 : $urandom;
      mscratch[h] = $urandom;
      pc[h] = '0;
      dpc[h] = '0;
      accesses[h] = 0;
      resumes[h] = 0;
      halts[h] = 0;
    end
    for (int c = 0; c < CLUSTERS; c++) begin
      stop[c] = 1'b0;
      in_reset[c] = 1'b1;
      reset_entries[c] = 0;
    end
    reset_hold_max = 6;
    done_delay = 0;
    protocol_errors = 0;
  end

  function automatic logic [31:0] dcsr_value(int h);
    return {4'd4, 12'd0, dcsr_ebreakm[h], 3'd0, 3'd0, dcsr_cause[h], 3'd0, dcsr_step[h], 2'b11};
  endfunction

  // One abstract register access, as the core performs it
  function automatic void register_access(int h, logic write, logic [15:0] num, logic [31:0] wdata,
                                          output logic [31:0] rdata, output logic err);
    rdata = '0;
    err   = 1'b0;
    accesses[h]++;
    if (state[h] != HART_HALTED) begin
      err = 1'b1;
    end else if (num >= 16'h1000 && num <= 16'h101F) begin
      if (write) begin
        if (num[4:0] != 5'd0) gpr[h][num[4:0]] = wdata;
      end else begin
        rdata = gpr[h][num[4:0]];
      end
    end else begin
      case (num)
        16'h07B0: begin
          if (write) begin
            dcsr_step[h] = wdata[2];
            dcsr_ebreakm[h] = wdata[15];
          end
          rdata = dcsr_value(h);
        end
        16'h07B1: begin
          if (write) dpc[h] = {wdata[31:1], 1'b0};
          rdata = dpc[h];
        end
        16'h0340: begin
          if (write) mscratch[h] = wdata;
          rdata = mscratch[h];
        end
        16'h0F14: begin
          err   = write;
          rdata = 32'(h);
        end
        default: err = 1'b1;
      endcase
    end
  endfunction

  function automatic void enter_halt(int h, logic [31:0] at, logic [2:0] cause);
    state[h] = HART_HALTED;
    dpc[h] = at;
    dcsr_cause[h] = cause;
    halts[h]++;
  endfunction

  int hold[CLUSTERS];
  int halt_countdown[HARTS];
  logic [2:0] halt_cause[HARTS];
  bit done_pending[HARTS];
  int done_countdown[HARTS];
  logic [31:0] done_rdata[HARTS];
  logic done_err[HARTS];

  always @(posedge clk) begin
    // Cluster reset, held a few cycles longer as the network interface may do
    for (int c = 0; c < CLUSTERS; c++) begin
      if (!rst_n || down_core.ndmreset || stop[c]) begin
        if (!in_reset[c]) reset_entries[c]++;
        in_reset[c] = 1'b1;
        hold[c] = $urandom_range(reset_hold_max, 0);
      end else if (hold[c] > 0) begin
        hold[c]--;
      end else begin
        in_reset[c] = 1'b0;
      end
    end

    for (int h = 0; h < HARTS; h++) begin
      automatic int c = h / CORES;
      automatic logic [31:0] rdata;
      automatic logic err;
      up_core.done[h] <= 1'b0;
      up_core.err[h]  <= 1'b0;

      if (in_reset[c]) begin
        state[h] = HART_IDLE;
        dcsr_step[h] = 1'b0;
        dcsr_ebreakm[h] = 1'b0;
        dcsr_cause[h] = '0;
        done_pending[h] = 1'b0;
      end else begin
        // Register port
        if (done_pending[h]) begin
          if (done_countdown[h] == 0) begin
            up_core.done[h]  <= 1'b1;
            up_core.rdata[h] <= done_rdata[h];
            up_core.err[h]   <= done_err[h];
            done_pending[h] = 1'b0;
          end else begin
            done_countdown[h]--;
          end
        end
        if (down_core.reg_valid[h]) begin
          if (done_pending[h]) begin
            $display("ERROR hart %0d: register access while one is pending", h);
            protocol_errors++;
          end
          if (state[h] != HART_HALTED) begin
            $display("ERROR hart %0d: register access while not halted", h);
            protocol_errors++;
          end
          register_access(h, down_core.reg_write, down_core.reg_num, down_core.reg_wdata, rdata,
                          err);
          if (done_delay == 0) begin
            up_core.done[h]  <= 1'b1;
            up_core.rdata[h] <= rdata;
            up_core.err[h]   <= err;
          end else begin
            done_pending[h] = 1'b1;
            done_countdown[h] = done_delay - 1;
            done_rdata[h] = rdata;
            done_err[h] = err;
          end
        end

        // Run control
        case (state[h])
          HART_IDLE: begin
            if (down_core.halt_req[h]) begin
              enter_halt(h, boot_addr, CAUSE_HALTREQ);
            end else if (fetch_enable[h]) begin
              state[h] = HART_RUNNING;
              pc[h] = boot_addr;
            end
          end
          HART_RUNNING: begin
            pc[h] += 4;
            if (down_core.halt_req[h]) begin
              state[h] = HART_HALTING;
              halt_countdown[h] = $urandom_range(4, 0);
              halt_cause[h] = CAUSE_HALTREQ;
            end
          end
          HART_STEPPING: begin
            pc[h] += 4;
            state[h] = HART_HALTING;
            halt_countdown[h] = $urandom_range(4, 1);
            halt_cause[h] = CAUSE_STEP;
          end
          HART_HALTING: begin
            if (halt_countdown[h] == 0) enter_halt(h, pc[h], halt_cause[h]);
            else halt_countdown[h]--;
          end
          HART_HALTED: begin
            if (down_core.resume_req[h] && !down_core.reg_valid[h]) begin
              resumes[h]++;
              pc[h] = dpc[h];
              state[h] = dcsr_step[h] ? HART_STEPPING : HART_RUNNING;
            end
          end
          default: ;
        endcase
      end

      model_halted[h] = !in_reset[c] && state[h] == HART_HALTED;
      up_core.halted[h] <= model_halted[h];
      up_core.unavailable[h] <= in_reset[c];
    end
  end

endmodule
