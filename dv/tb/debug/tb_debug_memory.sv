// System bus target in place of the memory tile
module tb_debug_memory (
    input logic clk,
    input logic rst_n,

    input  logic        sba_valid,
    input  logic        sba_we,
    input  logic [31:0] sba_addr,
    input  logic [31:0] sba_wdata,
    output logic        sba_ready,
    output logic        sba_rsp_valid,
    output logic [31:0] sba_rsp_rdata,
    output logic        sba_rsp_err
);

  logic [31:0] memory[logic [31:0]];
  int ready_percent;
  int latency_min;
  int latency_max;
  int requests;
  int responses;
  int protocol_errors;

  bit pending;
  int countdown;
  logic pending_we;
  logic [31:0] pending_addr;
  logic [31:0] pending_wdata;

  initial begin
    ready_percent = 100;
    latency_min = 1;
    latency_max = 8;
    requests = 0;
    responses = 0;
    protocol_errors = 0;
  end

  // Every address in 0x4000_0000 to 0x4FFF_FFFF answers with an error
  function automatic bit is_error(logic [31:0] addr);
    return addr[31:28] == 4'h4;
  endfunction

  // Words never written read as a fixed pattern of their address
  function automatic logic [31:0] peek(logic [31:0] addr);
    if (memory.exists(addr)) return memory[addr];
    return addr ^ 32'h5A5A_0F0F;
  endfunction

  always @(posedge clk) begin
    sba_rsp_valid <= 1'b0;
    if (!rst_n) begin
      pending = 1'b0;
      sba_ready <= 1'b0;
    end else begin
      if (sba_valid && sba_ready) begin
        if (pending) begin
          $display("ERROR system bus: request accepted while one is outstanding");
          protocol_errors++;
        end
        if (sba_addr[1:0] != 2'b00) begin
          $display("ERROR system bus: misaligned address 0x%08x", sba_addr);
          protocol_errors++;
        end
        pending = 1'b1;
        pending_we = sba_we;
        pending_addr = sba_addr;
        pending_wdata = sba_wdata;
        countdown = $urandom_range(latency_max, latency_min) - 1;
        requests++;
      end else if (pending) begin
        if (countdown == 0) begin
          sba_rsp_valid <= 1'b1;
          sba_rsp_err   <= is_error(pending_addr);
          sba_rsp_rdata <= pending_we ? $urandom : peek(pending_addr);
          if (pending_we && !is_error(pending_addr)) memory[pending_addr] = pending_wdata;
          pending = 1'b0;
          responses++;
        end else begin
          countdown--;
        end
      end
      sba_ready <= ($urandom_range(99, 0) < ready_percent);
    end
  end

endmodule
