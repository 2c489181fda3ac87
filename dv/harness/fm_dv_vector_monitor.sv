// Class of every cycle of one vector unit, per pipe and in the sequencer, for the harness
module fm_dv_vector_monitor
  import fm_pkg::*;
  import fm_vector_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [3:0] i_hart_id,

    // Sequencer
    input logic       i_decode_valid,
    input logic       i_dispatch,
    input pipe_e      i_decode_pipe,
    input logic [3:0] i_pipe_ready,
    input logic       i_alloc_ready,
    input logic       i_store_pending,

    // Pipes, indexed by pipe_e
    input sb_query_t [3:0] i_query,
    input logic      [3:0] i_sb_hazard,
    input logic      [3:0] i_hazard,
    input logic      [3:0] i_issue,

    // Scoreboard entries
    input logic    [SB_ENTRIES-1:0]                 i_sb_valid,
    input logic    [SB_ENTRIES-1:0]                 i_sb_done,
    input logic    [SB_ENTRIES-1:0][SB_ENTRIES-1:0] i_sb_older,
    input logic    [SB_ENTRIES-1:0]                 i_sb_mask,
    input vrange_t [SB_ENTRIES-1:0]                 i_sb_write,
    input vrange_t [SB_ENTRIES-1:0]                 i_sb_read_a,
    input vrange_t [SB_ENTRIES-1:0]                 i_sb_read_b,

    // Load-store unit
    input logic             i_lsu_busy,
    input logic [LANES-1:0] i_tcdm_valid,
    input logic [LANES-1:0] i_tcdm_ready
);

  import "DPI-C" function void fm_dv_vector_cycle(
    input int unsigned hart,
    input int unsigned pipes,
    input int unsigned sequencer,
    input int unsigned conflicts
  );

  // Pipe classes, as the harness names them
  localparam int unsigned CLASS_BUSY = 0;
  localparam int unsigned CLASS_RAW = 1;
  localparam int unsigned CLASS_WAW = 2;
  localparam int unsigned CLASS_WAR = 3;
  localparam int unsigned CLASS_BANK_RULE = 4;
  localparam int unsigned CLASS_TCDM = 5;
  localparam int unsigned CLASS_HOLD = 6;
  localparam int unsigned CLASS_EMPTY = 7;

  // Sequencer classes: dispatch, a full pipe queue (one per pipe), then these
  localparam int unsigned SEQ_DISPATCH = 0;
  localparam int unsigned SEQ_SB_FULL = 5;
  localparam int unsigned SEQ_STORE_WAIT = 6;
  localparam int unsigned SEQ_EMPTY = 7;

  vrange_t v0_range;
  assign v0_range = '{lo: '0, hi: VFRONT_W'(LANE_VREG_WORDS)};

  function automatic logic overlaps(vrange_t x, vrange_t y);
    return (x.lo < x.hi) && (y.lo < y.hi) && (x.lo < y.hi) && (y.lo < x.hi);
  endfunction

  // Scoreboard hazard of one query by kind, as fm_vsb finds it
  function automatic logic [2:0] hazard_kinds(sb_query_t request);
    logic raw;
    logic waw;
    logic war;
    raw = 1'b0;
    waw = 1'b0;
    war = 1'b0;
    for (int entry = 0; entry < SB_ENTRIES; entry++) begin
      if (i_sb_valid[entry] && !i_sb_done[entry] && i_sb_older[request.id][entry]) begin
        for (int read = 0; read < 3; read++) begin
          raw |= overlaps(request.reads[read], i_sb_write[entry]);
        end
        waw |= overlaps(request.write, i_sb_write[entry]);
        war |= overlaps(request.write, i_sb_read_a[entry]) || overlaps(request.write, i_sb_read_b[entry]) ||
            (i_sb_mask[entry] && overlaps(request.write, v0_range));
      end
    end
    return {war, waw, raw};
  endfunction

  logic [3:0][2:0] pipe_class;
  logic [2:0] sequencer_class;
  logic [LANES-1:0] waiting;

  assign waiting = i_tcdm_valid & ~i_tcdm_ready;

  always_comb begin
    for (int pipe = 0; pipe < 4; pipe++) begin
      logic [2:0] kinds;
      kinds = hazard_kinds(i_query[pipe]);
      if (i_issue[pipe]) pipe_class[pipe] = 3'(CLASS_BUSY);
      else if (pipe == int'(PIPE_LSU) && waiting != '0) pipe_class[pipe] = 3'(CLASS_TCDM);
      else if (i_query[pipe].valid && i_sb_hazard[pipe] && kinds[0]) pipe_class[pipe] = 3'(CLASS_RAW);
      else if (i_query[pipe].valid && i_sb_hazard[pipe] && kinds[1]) pipe_class[pipe] = 3'(CLASS_WAW);
      else if (i_query[pipe].valid && i_sb_hazard[pipe]) pipe_class[pipe] = 3'(CLASS_WAR);
      else if (i_query[pipe].valid && i_hazard[pipe]) pipe_class[pipe] = 3'(CLASS_BANK_RULE);
      else if (i_query[pipe].valid || (pipe == int'(PIPE_LSU) && i_lsu_busy)) begin
        pipe_class[pipe] = 3'(CLASS_HOLD);
      end else pipe_class[pipe] = 3'(CLASS_EMPTY);
    end

    if (i_dispatch) sequencer_class = 3'(SEQ_DISPATCH);
    else if (!i_decode_valid) sequencer_class = 3'(SEQ_EMPTY);
    else if (!i_pipe_ready[i_decode_pipe]) sequencer_class = 3'(int'(i_decode_pipe) + 1);
    else if (!i_alloc_ready) sequencer_class = 3'(SEQ_SB_FULL);
    else if (i_store_pending) sequencer_class = 3'(SEQ_STORE_WAIT);
    else sequencer_class = 3'(SEQ_EMPTY);
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      fm_dv_vector_cycle({28'b0, i_hart_id}, {20'b0, pipe_class}, {29'b0, sequencer_class},
                         $countones(waiting));
    end
  end

endmodule
