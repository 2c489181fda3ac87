// PMP check of an inclusive byte range against four regions
//
// Regions have a four-byte grain, so we compare word addresses. The range
// passes only if the lowest region that touches any of its bytes holds all
// of them and grants the access, or if no region touches it and the access
// is made in machine mode.
module fm_core_pmp
  import fm_core_pkg::*;
(
    input logic [3:0][7:0] i_cfg,
    input logic [3:0][31:0] i_addr,
    input logic [31:2] i_first,
    input logic [31:2] i_last,
    input logic [1:0] i_priv,
    input logic i_read,
    input logic i_write,
    input logic i_execute,
    output logic o_allowed
);

  localparam logic [1:0] MODE_OFF = 2'd0;
  localparam logic [1:0] MODE_TOR = 2'd1;
  localparam logic [1:0] MODE_NA4 = 2'd2;

  logic [31:0] first_word;
  logic [31:0] last_word;
  logic [ 3:0] touches;
  logic [ 3:0] holds;
  logic [ 3:0] grants;

  assign first_word = {2'b00, i_first};
  assign last_word  = {2'b00, i_last};

  for (genvar region = 0; region < 4; region++) begin : g_region
    logic [1:0] mode;
    logic [31:0] napot_mask;
    logic [31:0] low;
    logic [31:0] high;
    logic inclusive;
    logic first_above_low;
    logic last_above_low;
    logic first_below_high;
    logic last_below_high;

    assign mode = i_cfg[region][4:3];

    // Trailing ones of pmpaddr plus the zero above them
    assign napot_mask[0] = 1'b1;
    for (genvar bit_index = 1; bit_index < 32; bit_index++) begin : g_mask
      assign napot_mask[bit_index] = napot_mask[bit_index-1] & i_addr[region][bit_index-1];
    end

    always_comb begin
      if (mode == MODE_TOR) begin
        low = (region == 0) ? 32'd0 : i_addr[(region==0)?0 : region-1];
        high = i_addr[region];
        inclusive = 1'b0;
      end else if (mode == MODE_NA4) begin
        low = i_addr[region];
        high = i_addr[region];
        inclusive = 1'b1;
      end else begin
        low = i_addr[region] & ~napot_mask;
        high = i_addr[region] | napot_mask;
        inclusive = 1'b1;
      end
    end

    assign first_above_low = (first_word >= low);
    assign last_above_low = (last_word >= low);
    assign first_below_high = inclusive ? (first_word <= high) : (first_word < high);
    assign last_below_high = inclusive ? (last_word <= high) : (last_word < high);

    assign touches[region] = (mode != MODE_OFF) && last_above_low && first_below_high;
    assign holds[region] = first_above_low && first_below_high && last_above_low && last_below_high;
    assign grants[region] = ((i_priv == PRIV_M) && !i_cfg[region][7]) ||
                            ((!i_read || i_cfg[region][0]) && (!i_write || i_cfg[region][1]) &&
                             (!i_execute || i_cfg[region][2]));
  end

  always_comb begin
    o_allowed = (i_priv == PRIV_M);
    for (int region = 3; region >= 0; region--) begin
      if (touches[region]) o_allowed = holds[region] && grants[region];
    end
  end

endmodule
