// Vector register scoreboard with element-group chaining
//
// Every dispatched instruction holds one entry from dispatch until it is done.
// An entry keeps the words it has yet to write and, per source operand, the
// words it has yet to read, as ranges whose lower end moves up as the pipe
// works through its element groups. A pipe asks before it issues a group:
// the group may not read a word an older entry has yet to write, nor write
// one an older entry has yet to read or write. Entries are freed as soon as
// they are done, in any order, and an age matrix keeps program order.
module fm_vsb
  import fm_pkg::*;
  import fm_vector_pkg::*;
#(
    parameter int NUM_QUERIES = 4,
    parameter int NUM_PIPES = 4,
    parameter int NUM_DONE = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation at dispatch, in program order
    input  logic                  i_alloc_valid,
    input  vrange_t               i_alloc_dest,
    input  vrange_t               i_alloc_src_a,
    input  vrange_t               i_alloc_src_b,
    input  logic                  i_alloc_mask,
    output logic                  o_alloc_ready,
    output logic    [SB_ID_W-1:0] o_alloc_id,

    input  sb_query_t [NUM_QUERIES-1:0] i_query,
    output logic      [NUM_QUERIES-1:0] o_hazard,

    input sb_read_update_t  [NUM_PIPES-1:0] i_read_update,
    input sb_event_t        [NUM_PIPES-1:0] i_mask_read,
    input sb_write_update_t [NUM_PIPES-1:0] i_write_update,
    input sb_event_t        [ NUM_DONE-1:0] i_done,

    output logic o_empty
);

  localparam vrange_t V0_RANGE = '{lo: VFRONT_W'(0), hi: VFRONT_W'(LANE_VREG_WORDS)};

  logic [SB_ENTRIES-1:0] valid_r;
  logic [SB_ENTRIES-1:0] done_r;
  logic [SB_ENTRIES-1:0] mask_pending_r;
  vrange_t [SB_ENTRIES-1:0] pending_write_r;
  vrange_t [SB_ENTRIES-1:0] pending_a_r;
  vrange_t [SB_ENTRIES-1:0] pending_b_r;

  // Row e holds the entries that were live when e was allocated
  logic [SB_ENTRIES-1:0][SB_ENTRIES-1:0] older_r;

  logic alloc;
  logic [SB_ENTRIES-1:0] free;
  logic [SB_ID_W-1:0] free_id;
  logic [SB_ENTRIES-1:0] release_entries;

  function automatic logic overlaps(vrange_t x, vrange_t y);
    return (x.lo < x.hi) && (y.lo < y.hi) && (x.lo < y.hi) && (y.lo < x.hi);
  endfunction

  // Lowest free entry
  always_comb begin
    free = ~valid_r;
    free_id = '0;
    for (int entry = SB_ENTRIES - 1; entry >= 0; entry--) begin
      if (free[entry]) free_id = SB_ID_W'(entry);
    end
  end

  assign o_alloc_ready = (free != '0);
  assign o_alloc_id = free_id;
  assign alloc = i_alloc_valid && o_alloc_ready;
  assign release_entries = valid_r & done_r;
  assign o_empty = (valid_r == '0);

  // Hazard checks against older live entries
  always_comb begin
    for (int query = 0; query < NUM_QUERIES; query++) begin
      logic [SB_ENTRIES-1:0] older_row;
      o_hazard[query] = 1'b0;
      older_row = older_r[i_query[query].id];
      for (int entry = 0; entry < SB_ENTRIES; entry++) begin
        logic older;
        logic conflict;
        older = valid_r[entry] && !done_r[entry] && older_row[entry];
        conflict = overlaps(i_query[query].write, pending_write_r[entry]) ||
            overlaps(i_query[query].write, pending_a_r[entry]) ||
            overlaps(i_query[query].write, pending_b_r[entry]) ||
            (mask_pending_r[entry] && overlaps(i_query[query].write, V0_RANGE));
        for (int read = 0; read < 3; read++) begin
          conflict |= overlaps(i_query[query].reads[read], pending_write_r[entry]);
        end
        if (i_query[query].valid && older && conflict) o_hazard[query] = 1'b1;
      end
    end
  end

  // Ages. A new entry is younger than every live one, and no live entry is
  // younger than the slot it takes over.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      older_r <= '0;
    end else if (alloc) begin
      for (int entry = 0; entry < SB_ENTRIES; entry++) older_r[entry][free_id] <= 1'b0;
      older_r[free_id] <= valid_r & ~release_entries;
    end
  end

  // Entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      done_r <= '0;
      mask_pending_r <= '0;
      pending_write_r <= '0;
      pending_a_r <= '0;
      pending_b_r <= '0;
    end else begin
      valid_r <= valid_r & ~release_entries;
      done_r  <= done_r & ~release_entries;
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        if (i_read_update[pipe].valid) begin
          pending_a_r[i_read_update[pipe].id].lo <= i_read_update[pipe].front_a;
          pending_b_r[i_read_update[pipe].id].lo <= i_read_update[pipe].front_b;
        end
        if (i_mask_read[pipe].valid) mask_pending_r[i_mask_read[pipe].id] <= 1'b0;
        if (i_write_update[pipe].valid) begin
          pending_write_r[i_write_update[pipe].id].lo <= i_write_update[pipe].front;
        end
      end
      for (int slot = 0; slot < NUM_DONE; slot++) begin
        if (i_done[slot].valid) begin
          done_r[i_done[slot].id] <= 1'b1;
          mask_pending_r[i_done[slot].id] <= 1'b0;
          pending_write_r[i_done[slot].id] <= EMPTY_RANGE;
          pending_a_r[i_done[slot].id] <= EMPTY_RANGE;
          pending_b_r[i_done[slot].id] <= EMPTY_RANGE;
        end
      end
      if (alloc) begin
        valid_r[free_id] <= 1'b1;
        done_r[free_id] <= 1'b0;
        mask_pending_r[free_id] <= i_alloc_mask;
        pending_write_r[free_id] <= i_alloc_dest;
        pending_a_r[free_id] <= i_alloc_src_a;
        pending_b_r[free_id] <= i_alloc_src_b;
      end
    end
  end

`ifndef SYNTHESIS
  // Only live entries report progress, and an entry completes once
  for (genvar slot = 0; slot < NUM_DONE; slot++) begin : g_done_checks
    property p_done_live;
      @(posedge i_clk) disable iff (!i_rst_n)
          i_done[slot].valid |-> valid_r[i_done[slot].id] && !done_r[i_done[slot].id];
    endproperty
    assert property (p_done_live);
  end

  // A done entry may be handed out again in the next cycle, so nothing reports to it late
  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_update_checks
    property p_write_live;
      @(posedge i_clk) disable iff (!i_rst_n)
          i_write_update[pipe].valid |->
          valid_r[i_write_update[pipe].id] && !done_r[i_write_update[pipe].id];
    endproperty
    assert property (p_write_live);

    property p_read_live;
      @(posedge i_clk) disable iff (!i_rst_n)
          i_read_update[pipe].valid |->
          valid_r[i_read_update[pipe].id] && !done_r[i_read_update[pipe].id];
    endproperty
    assert property (p_read_live);

    // The pending range of an entry only shrinks from below
    property p_write_front_monotonic;
      @(posedge i_clk) disable iff (!i_rst_n)
          i_write_update[pipe].valid |->
          i_write_update[pipe].front >= pending_write_r[i_write_update[pipe].id].lo;
    endproperty
    assert property (p_write_front_monotonic);
  end

  property p_alloc_free;
    @(posedge i_clk) disable iff (!i_rst_n) alloc |-> !valid_r[free_id];
  endproperty
  assert property (p_alloc_free);

  // An entry is never older than itself
  for (genvar entry = 0; entry < SB_ENTRIES; entry++) begin : g_age_checks
    property p_age_irreflexive;
      @(posedge i_clk) disable iff (!i_rst_n) !older_r[entry][entry];
    endproperty
    assert property (p_age_irreflexive);
  end
`endif

endmodule
