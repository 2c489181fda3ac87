// Accepted instructions and lane requests of one vector unit, for the harness's timing checks
module fm_dv_lane_monitor
  import fm_pkg::*;
#(
    parameter int LANES = MAX_LANES
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic      [      3:0] i_hart_id,
    input logic                  i_accept,
    input logic      [     31:0] i_accept_insn,
    input logic      [     31:0] i_accept_rs1,
    input logic      [LANES-1:0] i_valid,
    input tcdm_req_t [LANES-1:0] i_request,
    input logic      [LANES-1:0] i_ready
);

  import "DPI-C" function void fm_dv_vector_accept(
    input int unsigned hart,
    input int unsigned insn,
    input int unsigned rs1
  );

  import "DPI-C" function void fm_dv_lane_request(
    input int unsigned hart,
    input int unsigned lane,
    input int unsigned address,
    input bit write,
    input bit granted
  );

  always @(posedge i_clk) begin
    if (i_rst_n && i_accept) fm_dv_vector_accept({28'b0, i_hart_id}, i_accept_insn, i_accept_rs1);
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_rst_n && i_valid[lane]) begin
        fm_dv_lane_request({28'b0, i_hart_id}, lane, i_request[lane].addr, i_request[lane].we,
                           i_ready[lane]);
      end
    end
  end

endmodule
