// Five-port mesh router with two virtual networks of two VCs each
module fm_router
  import fm_pkg::*;
#(
    parameter int MESH_X = LARGE_MESH_X,
    parameter int MESH_Y = LARGE_MESH_Y
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    input logic [1:0] i_x,
    input logic [1:0] i_y,

    // Ports indexed by port_e
    input  flit_t   [NUM_PORTS-1:0] i_flit,
    output credit_t [NUM_PORTS-1:0] o_credit,
    output flit_t   [NUM_PORTS-1:0] o_flit,
    input  credit_t [NUM_PORTS-1:0] i_credit,

    output logic o_busy
);

endmodule
