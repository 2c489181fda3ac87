// One-row stand-in for the bank RAM in the shared-memory data proof
//
// Only the row of the word that the proof follows is stored. Every other
// row reads back a free value, which covers whatever it might hold.
module fm_sram_1rw #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_req,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [ADDR_W-1:0] watch_row;
  logic [ WIDTH-1:0] watched_r;

  assign watch_row = fm_tcdm_formal.watch_row;

  always_ff @(posedge i_clk) begin
    if (i_req) begin
      if (i_we) begin
        if (i_addr == watch_row) watched_r <= i_wdata;
      end else begin
        o_rdata <= (i_addr == watch_row) ? watched_r : fm_tcdm_formal.i_other_rows;
      end
    end
  end

endmodule
