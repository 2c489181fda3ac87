// Vector store trace of one vector unit, for the harness's lockstep check
module fm_dv_vector_store_monitor
  import fm_pkg::*;
#(
    parameter int LANES = MAX_LANES
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic         [      3:0] i_hart_id,
    input store_trace_t [LANES-1:0] i_store
);

  import "DPI-C" function void fm_dv_store(
    input int unsigned hart,
    input int unsigned address,
    input int unsigned strobe,
    input int unsigned data
  );

  always @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_rst_n && i_store[lane].valid) begin
        fm_dv_store({28'b0, i_hart_id}, i_store[lane].addr, {28'b0, i_store[lane].be},
                    i_store[lane].data);
      end
    end
  end

endmodule
