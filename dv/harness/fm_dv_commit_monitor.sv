// Commit and scalar store trace of one core, for the harness's lockstep check
module fm_dv_commit_monitor
  import fm_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic          [3:0] i_hart_id,
    input commit_trace_t       i_commit,
    input store_trace_t        i_store
);

  import "DPI-C" function void fm_dv_commit(
    input int unsigned hart,
    input int unsigned pc,
    input int unsigned insn,
    input bit trap,
    input bit is_irq,
    input int unsigned cause,
    input bit rd_we,
    input int unsigned rd,
    input int unsigned rd_value
  );

  import "DPI-C" function void fm_dv_store(
    input int unsigned hart,
    input int unsigned address,
    input int unsigned strobe,
    input int unsigned data
  );

  always @(posedge i_clk) begin
    if (i_rst_n && i_commit.valid) begin
      fm_dv_commit({28'b0, i_hart_id}, i_commit.pc, i_commit.insn, i_commit.trap, i_commit.irq,
                   i_commit.cause, i_commit.rd_we, {27'b0, i_commit.rd}, i_commit.rd_value);
    end
    if (i_rst_n && i_store.valid) begin
      fm_dv_store({28'b0, i_hart_id}, i_store.addr, {28'b0, i_store.be}, i_store.data);
    end
  end

endmodule
