// Cluster instruction cache with a four-line L0 per core
//
// Each core fetches from its own fully associative L0 and gets a hit back the
// next cycle. An L0 miss blocks that core's port and is looked up in the
// shared two-way cache, one core per cycle in round-robin order, while other
// cores keep hitting. Shared misses are refilled as two-beat bursts through
// the network interface and installed into both the shared cache and the L0.
// fence.i and flush clear valid bits in one cycle, and every refill or fill
// that was in flight at that moment is answered but not installed.
module fm_icache
  import fm_pkg::*;
#(
    parameter int CORES = LARGE_CORES,
    parameter int L2_BYTES = LARGE_L2_BYTES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Fetch ports, one per core
    input  logic [CORES-1:0]       i_fetch_valid,
    input  logic [CORES-1:0][31:0] i_fetch_addr,
    output logic [CORES-1:0]       o_fetch_ready,
    output logic [CORES-1:0]       o_fetch_rsp_valid,
    output logic [CORES-1:0][31:0] o_fetch_rsp_data,
    output logic [CORES-1:0]       o_fetch_rsp_err,
    input  logic [CORES-1:0]       i_fetch_kill,
    input  logic [CORES-1:0]       i_fence_i,

    // Line refills through the network interface
    output logic          o_refill_valid,
    output ni_burst_req_t o_refill_req,
    input  logic          i_refill_ready,
    input  logic          i_refill_rsp_valid,
    input  ni_burst_rsp_t i_refill_rsp,

    // Control register (invalidate all)
    input logic i_flush,

    output logic [CORES-1:0] o_perf_icache_miss,
    output logic [CORES-1:0] o_perf_l0_miss,
    output logic             o_busy
);

  localparam int SETS = 128;
  localparam int WAYS = 2;
  localparam int L0_LINES = 4;
  localparam int OFFSET_W = $clog2(LINE_BYTES);
  localparam int INDEX_W = $clog2(SETS);
  localparam int TAG_W = 32 - OFFSET_W - INDEX_W;
  localparam int LINE_ADDR_W = 32 - OFFSET_W;
  localparam int LINE_W = LINE_BYTES * 8;
  localparam int HALF_W = LINE_W / 2;
  localparam int WORDS = LINE_BYTES / 4;
  localparam int WORD_W = $clog2(WORDS);
  localparam int ROW_W = $clog2(WAYS * SETS);
  localparam int CORE_W = (CORES > 1) ? $clog2(CORES) : 1;
  localparam int L0_INDEX_W = $clog2(L0_LINES);

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [INDEX_W-1:0] index_t;

  typedef enum logic [2:0] {
    MISS_IDLE,
    MISS_LOOKUP,
    MISS_PIPE,
    MISS_REFILL_REQ,
    MISS_REFILL_DATA
  } miss_e;

  function automatic logic [31:0] word_of(line_t line, logic [WORD_W-1:0] word);
    return line[32*word+:32];
  endfunction

  function automatic logic fetchable(logic [31:0] addr);
    return addr[31] || (addr[31:24] == L2_BASE[31:24] && {8'd0, addr[23:0]} < 32'(L2_BYTES));
  endfunction

  logic fence_any;
  assign fence_any = (i_fence_i != '0) || i_flush;

  // Per-core miss state
  miss_e [CORES-1:0] miss_state_r;
  line_addr_t [CORES-1:0] miss_line_r;
  logic [CORES-1:0][WORD_W-1:0] miss_word_r;
  logic [CORES-1:0] miss_dropped_r;
  logic [CORES-1:0] miss_noinstall_r;

  // L0 per core
  logic [CORES-1:0][L0_LINES-1:0] l0_valid_r;
  line_addr_t [CORES-1:0][L0_LINES-1:0] l0_tag_r;
  line_t [CORES-1:0][L0_LINES-1:0] l0_data_r;
  logic [CORES-1:0][L0_INDEX_W-1:0] l0_next_r;

  // Shared tags, valid bits and LRU
  tag_t [WAYS-1:0][SETS-1:0] tag_r;
  logic [WAYS-1:0][SETS-1:0] valid_r;
  logic [SETS-1:0] lru_r;

  // Fetch accept and L0 lookup
  logic [CORES-1:0] accept;
  logic [CORES-1:0] accept_ok;
  logic [CORES-1:0] l0_hit;
  logic [CORES-1:0][31:0] l0_word;

  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      o_fetch_ready[core] = i_rst_n && (miss_state_r[core] == MISS_IDLE);
      accept[core] = i_fetch_valid[core] && o_fetch_ready[core];
      accept_ok[core] = fetchable(i_fetch_addr[core]);
      l0_hit[core] = 1'b0;
      l0_word[core] = '0;
      for (int line = 0; line < L0_LINES; line++) begin
        if (l0_valid_r[core][line] && l0_tag_r[core][line] == i_fetch_addr[core][31:OFFSET_W]) begin
          l0_hit[core]  = 1'b1;
          l0_word[core] = word_of(l0_data_r[core][line], i_fetch_addr[core][OFFSET_W-1:2]);
        end
      end
      // A request in the cycle of a fence sees the cleared L0
      if (i_fence_i[core] || i_flush) l0_hit[core] = 1'b0;
    end
  end

  // Lookup arbitration into stage 1
  logic [CORES-1:0] lookup_request;
  logic [CORES-1:0] lookup_grant;
  logic [CORE_W-1:0] lookup_grant_index;
  logic s1_load;
  logic s1_valid_r;
  logic [CORE_W-1:0] s1_core_r;
  line_addr_t s1_line_r;
  logic install_r;

  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      lookup_request[core] = miss_state_r[core] == MISS_LOOKUP;
    end
  end

  assign s1_load = (lookup_request != '0) && (!s1_valid_r || !install_r);

  fm_rr_arbiter #(
      .N(CORES)
  ) u_lookup_arbiter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (lookup_request),
      .i_advance  (s1_load),
      .o_gnt      (lookup_grant),
      .o_gnt_index(lookup_grant_index)
  );

  // Stage 2: tag compare for a lookup, or the install of a refilled line
  logic [CORE_W-1:0] install_core_r;
  line_addr_t install_line_r;
  line_t install_data_r;
  logic install_err_r;

  logic lookup_go;
  index_t lookup_set;
  logic [WAYS-1:0] lookup_way_hit;
  logic lookup_hit;
  logic lookup_way;

  assign lookup_go  = s1_valid_r && !install_r;
  assign lookup_set = s1_line_r[INDEX_W-1:0];

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      lookup_way_hit[way] = valid_r[way][lookup_set] &&
          tag_r[way][lookup_set] == s1_line_r[LINE_ADDR_W-1:INDEX_W];
    end
  end

  assign lookup_hit = lookup_go && (lookup_way_hit != '0);
  assign lookup_way = lookup_way_hit[1];

  index_t install_set;
  tag_t install_tag;
  logic [WAYS-1:0] install_way_hit;
  logic install_way;
  logic install_write;

  assign install_set = install_line_r[INDEX_W-1:0];
  assign install_tag = install_line_r[LINE_ADDR_W-1:INDEX_W];

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      install_way_hit[way] = valid_r[way][install_set] && tag_r[way][install_set] == install_tag;
    end
  end

  // A line that another core already installed is rewritten in place, so no
  // set ever holds two copies
  always_comb begin
    if (install_way_hit != '0) install_way = install_way_hit[1];
    else if (!valid_r[0][install_set]) install_way = 1'b0;
    else if (!valid_r[1][install_set]) install_way = 1'b1;
    else install_way = lru_r[install_set];
  end

  assign install_write = install_r && !install_err_r && !miss_noinstall_r[install_core_r] &&
      !fence_any;

  // Data RAMs, one per line half, with the way in the row address
  logic data_req;
  logic data_we;
  logic [ROW_W-1:0] data_row;
  logic [HALF_W-1:0] data_rdata_low;
  logic [HALF_W-1:0] data_rdata_high;

  assign data_req = install_write || lookup_hit;
  assign data_we  = install_r;
  assign data_row = install_r ? {install_way, install_set} : {lookup_way, lookup_set};

  fm_sram_1rw #(
      .WIDTH(HALF_W),
      .DEPTH(WAYS * SETS)
  ) u_data_low (
      .i_clk  (i_clk),
      .i_req  (data_req),
      .i_we   (data_we),
      .i_addr (data_row),
      .i_wdata(install_data_r[HALF_W-1:0]),
      .o_rdata(data_rdata_low)
  );

  fm_sram_1rw #(
      .WIDTH(HALF_W),
      .DEPTH(WAYS * SETS)
  ) u_data_high (
      .i_clk  (i_clk),
      .i_req  (data_req),
      .i_we   (data_we),
      .i_addr (data_row),
      .i_wdata(install_data_r[LINE_W-1:HALF_W]),
      .o_rdata(data_rdata_high)
  );

  // Stage 3: RAM data of a hit goes to the core
  logic s3_valid_r;
  logic [CORE_W-1:0] s3_core_r;
  line_addr_t s3_line_r;
  line_t s3_data;

  assign s3_data = {data_rdata_high, data_rdata_low};

  // Fills: a stage-3 hit or an install, at most one per core per cycle
  logic [CORES-1:0] fill;
  logic [CORES-1:0] fill_l0;
  line_t [CORES-1:0] fill_data;
  line_addr_t [CORES-1:0] fill_line;
  logic [CORES-1:0] fill_err;

  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      fill[core] = 1'b0;
      fill_data[core] = s3_data;
      fill_line[core] = s3_line_r;
      fill_err[core] = 1'b0;
      if (s3_valid_r && s3_core_r == CORE_W'(core)) begin
        fill[core] = 1'b1;
      end
      if (install_r && install_core_r == CORE_W'(core)) begin
        fill[core] = 1'b1;
        fill_data[core] = install_data_r;
        fill_line[core] = install_line_r;
        fill_err[core] = install_err_r;
      end
      fill_l0[core] = fill[core] && !fill_err[core] && !miss_noinstall_r[core] && !fence_any;
    end
  end

  // Refill requests, one output register shared by the cores
  logic [CORES-1:0] refill_request;
  logic [CORES-1:0] refill_grant;
  logic [CORE_W-1:0] refill_grant_index;
  logic refill_load;
  logic refill_valid_r;
  ni_burst_req_t refill_req_r;

  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      refill_request[core] = miss_state_r[core] == MISS_REFILL_REQ;
    end
  end

  assign refill_load = (refill_request != '0) && (!refill_valid_r || i_refill_ready);

  fm_rr_arbiter #(
      .N(CORES)
  ) u_refill_arbiter (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (refill_request),
      .i_advance  (refill_load),
      .o_gnt      (refill_grant),
      .o_gnt_index(refill_grant_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refill_valid_r <= 1'b0;
    end else if (refill_load) begin
      refill_valid_r <= 1'b1;
    end else if (i_refill_ready) begin
      refill_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (refill_load) begin
      refill_req_r.addr <= {miss_line_r[refill_grant_index], OFFSET_W'(0)};
      refill_req_r.we <= 1'b0;
      refill_req_r.beats_m1 <= 4'd1;
      refill_req_r.first_mask <= 4'hF;
      refill_req_r.last_mask <= 4'hF;
      refill_req_r.tag <= 5'(refill_grant_index);
    end
  end

  assign o_refill_valid = refill_valid_r;
  assign o_refill_req   = refill_req_r;

  // Refill beats: the first half waits in a per-core buffer
  logic [CORE_W-1:0] beat_core;
  logic [CORES-1:0][HALF_W-1:0] beat_buffer_r;
  logic [CORES-1:0] beat_err_r;
  logic beat_last;

  assign beat_core = i_refill_rsp.tag[CORE_W-1:0];
  assign beat_last = i_refill_rsp_valid && i_refill_rsp.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_err_r <= '0;
    end else if (i_refill_rsp_valid) begin
      beat_err_r[beat_core] <= !i_refill_rsp.last && i_refill_rsp.err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_refill_rsp_valid && !i_refill_rsp.last) begin
      beat_buffer_r[beat_core] <= i_refill_rsp.data;
    end
  end

  // Pipeline registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      install_r  <= 1'b0;
    end else begin
      if (s1_load) s1_valid_r <= 1'b1;
      else if (lookup_go) s1_valid_r <= 1'b0;
      s3_valid_r <= lookup_hit;
      install_r  <= beat_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_load) begin
      s1_core_r <= lookup_grant_index;
      s1_line_r <= miss_line_r[lookup_grant_index];
    end
    if (lookup_hit) begin
      s3_core_r <= s1_core_r;
      s3_line_r <= s1_line_r;
    end
    if (beat_last) begin
      install_core_r <= beat_core;
      install_line_r <= miss_line_r[beat_core];
      install_data_r <= {i_refill_rsp.data, beat_buffer_r[beat_core]};
      install_err_r  <= i_refill_rsp.err || beat_err_r[beat_core];
    end
  end

  // Shared tag state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      lru_r   <= '0;
    end else begin
      if (lookup_hit) lru_r[lookup_set] <= !lookup_way;
      if (install_write) begin
        valid_r[install_way][install_set] <= 1'b1;
        lru_r[install_set] <= !install_way;
      end
      if (fence_any) valid_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (install_write) tag_r[install_way][install_set] <= install_tag;
  end

  // Per-core state
  logic [CORES-1:0] lookup_miss;

  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      lookup_miss[core] = lookup_go && !lookup_hit && s1_core_r == CORE_W'(core);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      miss_state_r <= '{default: MISS_IDLE};
      miss_dropped_r <= '0;
      miss_noinstall_r <= '0;
      l0_valid_r <= '0;
      l0_next_r <= '0;
    end else begin
      for (int core = 0; core < CORES; core++) begin
        case (miss_state_r[core])
          MISS_IDLE: begin
            if (accept[core] && accept_ok[core] && !l0_hit[core]) miss_state_r[core] <= MISS_LOOKUP;
          end
          MISS_LOOKUP: begin
            if (s1_load && lookup_grant[core]) miss_state_r[core] <= MISS_PIPE;
          end
          MISS_PIPE: begin
            if (lookup_miss[core]) miss_state_r[core] <= MISS_REFILL_REQ;
            else if (fill[core]) miss_state_r[core] <= MISS_IDLE;
          end
          MISS_REFILL_REQ: begin
            if (refill_load && refill_grant[core]) miss_state_r[core] <= MISS_REFILL_DATA;
          end
          MISS_REFILL_DATA: begin
            if (fill[core]) miss_state_r[core] <= MISS_IDLE;
          end
          default: miss_state_r[core] <= MISS_IDLE;
        endcase

        if (accept[core]) begin
          miss_dropped_r[core]   <= 1'b0;
          miss_noinstall_r[core] <= 1'b0;
        end else begin
          if (i_fetch_kill[core]) miss_dropped_r[core] <= 1'b1;
          if (fence_any) miss_noinstall_r[core] <= 1'b1;
        end

        if (fill_l0[core]) begin
          l0_valid_r[core][l0_next_r[core]] <= 1'b1;
          l0_next_r[core] <= l0_next_r[core] + 1'b1;
        end
        if (i_fence_i[core] || i_flush) l0_valid_r[core] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int core = 0; core < CORES; core++) begin
      if (accept[core]) begin
        miss_line_r[core] <= i_fetch_addr[core][31:OFFSET_W];
        miss_word_r[core] <= i_fetch_addr[core][OFFSET_W-1:2];
      end
      if (fill_l0[core]) begin
        l0_tag_r[core][l0_next_r[core]]  <= fill_line[core];
        l0_data_r[core][l0_next_r[core]] <= fill_data[core];
      end
    end
  end

  // Responses
  logic [CORES-1:0] rsp_valid_r;
  logic [CORES-1:0][31:0] rsp_data_r;
  logic [CORES-1:0] rsp_err_r;
  logic [CORES-1:0] perf_icache_miss_r;
  logic [CORES-1:0] perf_l0_miss_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= '0;
      perf_icache_miss_r <= '0;
      perf_l0_miss_r <= '0;
    end else begin
      for (int core = 0; core < CORES; core++) begin
        rsp_valid_r[core] <= (accept[core] && (!accept_ok[core] || l0_hit[core])) ||
            (fill[core] && !miss_dropped_r[core] && !i_fetch_kill[core]);
      end
      perf_icache_miss_r <= lookup_miss;
      perf_l0_miss_r <= accept & accept_ok & ~l0_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int core = 0; core < CORES; core++) begin
      if (accept[core]) begin
        rsp_data_r[core] <= l0_word[core];
        rsp_err_r[core]  <= !accept_ok[core];
      end else if (fill[core]) begin
        rsp_data_r[core] <= word_of(fill_data[core], miss_word_r[core]);
        rsp_err_r[core]  <= fill_err[core];
      end
    end
  end

  // A kill drops a response presented in its own cycle
  assign o_fetch_rsp_valid = rsp_valid_r & ~i_fetch_kill;
  assign o_fetch_rsp_data = rsp_data_r;
  assign o_fetch_rsp_err = rsp_err_r;
  assign o_perf_icache_miss = perf_icache_miss_r;
  assign o_perf_l0_miss = perf_l0_miss_r;

  always_comb begin
    o_busy = refill_valid_r || s1_valid_r || s3_valid_r || install_r || (rsp_valid_r != '0);
    for (int core = 0; core < CORES; core++) begin
      if (miss_state_r[core] != MISS_IDLE) o_busy = 1'b1;
    end
  end

  logic unused_refill;
  assign unused_refill = ^{i_refill_rsp.we, i_refill_rsp.tag};

`ifndef SYNTHESIS
  property p_refill_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_refill_valid && !i_refill_ready |=> o_refill_valid && $stable(
        o_refill_req
    );
  endproperty
  assert property (p_refill_stable);

  property p_refill_beat_expected;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_refill_rsp_valid |-> int'(beat_core) < CORES && !i_refill_rsp.we &&
        i_refill_rsp.tag[4:CORE_W] == '0 && miss_state_r[beat_core] == MISS_REFILL_DATA;
  endproperty
  assert property (p_refill_beat_expected);

  property p_install_fits;
    @(posedge i_clk) disable iff (!i_rst_n) install_r |-> miss_state_r[install_core_r] ==
        MISS_REFILL_DATA;
  endproperty
  assert property (p_install_fits);

  property p_one_copy_per_set;
    @(posedge i_clk) disable iff (!i_rst_n)
        !(valid_r[0][lookup_set] && valid_r[1][lookup_set] &&
          tag_r[0][lookup_set] == tag_r[1][lookup_set]);
  endproperty
  assert property (p_one_copy_per_set);

  property p_install_one_copy;
    @(posedge i_clk) disable iff (!i_rst_n) install_r |=> !(valid_r[0][$past(
        install_set
    )] && valid_r[1][$past(
        install_set
    )] && tag_r[0][$past(
        install_set
    )] == tag_r[1][$past(
        install_set
    )]);
  endproperty
  assert property (p_install_one_copy);

  for (genvar core = 0; core < CORES; core++) begin : g_assert_core
    property p_no_response_without_request;
      @(posedge i_clk) disable iff (!i_rst_n) rsp_valid_r[core] |-> $past(
          accept[core]
      ) || $past(
          fill[core]
      );
    endproperty
    assert property (p_no_response_without_request);

    logic [L0_LINES-1:0] l0_match;

    always_comb begin
      for (int line = 0; line < L0_LINES; line++) begin
        l0_match[line] = l0_valid_r[core][line] &&
            l0_tag_r[core][line] == i_fetch_addr[core][31:OFFSET_W];
      end
    end

    property p_l0_unique;
      @(posedge i_clk) disable iff (!i_rst_n) accept[core] |-> $onehot0(
          l0_match
      );
    endproperty
    assert property (p_l0_unique);

    property p_fill_owner;
      @(posedge i_clk) disable iff (!i_rst_n)
          fill[core] |-> miss_state_r[core] inside {MISS_PIPE, MISS_REFILL_DATA};
    endproperty
    assert property (p_fill_owner);
  end
`endif

endmodule
