// Memory tile testbench: router (0,0) with a cluster NI and the memory tile
//
// Two core ports, the DMA port and the system bus access drive random traffic
// into private regions of DRAM, L2 and the cluster's shared memory. Expected
// values come from a reference memory updated in issue order, which is the
// order the specification promises for one requester.
module tb_memtile;
  import fm_pkg::*;

  localparam int CORES = 2;
  localparam int L2_BYTES = SMALL_L2_BYTES;
  localparam int BANKS = SMALL_BANKS;
  localparam int BANK_WORDS = SMALL_BANK_WORDS;
  localparam int MAX_CORE_OUTSTANDING = 16;
  localparam int MAX_DMA_OUTSTANDING = 8;
  localparam logic [31:0] SLVERR_BASE = 32'h9000_0000;
  localparam logic [31:0] DECERR_BASE = 32'h9000_1000;

  logic clk;
  logic rst_n;
  logic cluster_reset_request;
  logic cluster_rst_n;
  int   cycle;
  int   check_errors;
  int   checked;

  initial clk = 1'b0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Mesh
  flit_t [NUM_PORTS-1:0] router_in;
  flit_t [NUM_PORTS-1:0] router_out;
  credit_t [NUM_PORTS-1:0] credit_in;
  credit_t [NUM_PORTS-1:0] credit_out;
  logic router_busy;

  fm_router #(
      .MESH_X(2),
      .MESH_Y(1)
  ) u_router (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_test_en(1'b0),
      .i_x      (2'd0),
      .i_y      (2'd0),
      .i_flit   (router_in),
      .o_credit (credit_out),
      .o_flit   (router_out),
      .i_credit (credit_in),
      .o_busy   (router_busy)
  );

  assign router_in[PORT_NORTH] = '0;
  assign router_in[PORT_EAST]  = '0;
  assign router_in[PORT_SOUTH] = '0;
  assign credit_in[PORT_NORTH] = '0;
  assign credit_in[PORT_EAST]  = '0;
  assign credit_in[PORT_SOUTH] = '0;

  // Memory tile and AXI memory
  logic [3:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awvalid;
  logic awready;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [3:0] arid;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic arready;
  logic [3:0] rid;
  logic [127:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  int axi_stall;
  bit hold_okay_writes;
  int axi_errors;

  logic sba_valid;
  logic sba_we;
  logic [31:0] sba_addr;
  logic [31:0] sba_wdata;
  logic sba_ready;
  logic sba_rsp_valid;
  logic [31:0] sba_rsp_rdata;
  logic sba_rsp_err;
  logic memtile_busy;

  fm_memtile #(
      .L2_BYTES(L2_BYTES),
      .CLUSTERS(1)
  ) u_memtile (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_flit         (router_out[PORT_WEST]),
      .o_credit       (credit_in[PORT_WEST]),
      .o_flit         (router_in[PORT_WEST]),
      .i_credit       (credit_out[PORT_WEST]),
      .i_sba_valid    (sba_valid),
      .i_sba_we       (sba_we),
      .i_sba_addr     (sba_addr),
      .i_sba_wdata    (sba_wdata),
      .o_sba_ready    (sba_ready),
      .o_sba_rsp_valid(sba_rsp_valid),
      .o_sba_rsp_rdata(sba_rsp_rdata),
      .o_sba_rsp_err  (sba_rsp_err),
      .o_axi_awid     (awid),
      .o_axi_awaddr   (awaddr),
      .o_axi_awlen    (awlen),
      .o_axi_awsize   (awsize),
      .o_axi_awburst  (awburst),
      .o_axi_awlock   (awlock),
      .o_axi_awcache  (awcache),
      .o_axi_awprot   (awprot),
      .o_axi_awqos    (awqos),
      .o_axi_awvalid  (awvalid),
      .i_axi_awready  (awready),
      .o_axi_wdata    (wdata),
      .o_axi_wstrb    (wstrb),
      .o_axi_wlast    (wlast),
      .o_axi_wvalid   (wvalid),
      .i_axi_wready   (wready),
      .i_axi_bid      (bid),
      .i_axi_bresp    (bresp),
      .i_axi_bvalid   (bvalid),
      .o_axi_bready   (bready),
      .o_axi_arid     (arid),
      .o_axi_araddr   (araddr),
      .o_axi_arlen    (arlen),
      .o_axi_arsize   (arsize),
      .o_axi_arburst  (arburst),
      .o_axi_arlock   (arlock),
      .o_axi_arcache  (arcache),
      .o_axi_arprot   (arprot),
      .o_axi_arqos    (arqos),
      .o_axi_arvalid  (arvalid),
      .i_axi_arready  (arready),
      .i_axi_rid      (rid),
      .i_axi_rdata    (rdata),
      .i_axi_rresp    (rresp),
      .i_axi_rlast    (rlast),
      .i_axi_rvalid   (rvalid),
      .o_axi_rready   (rready),
      .o_busy         (memtile_busy)
  );

  tb_axi_memory #(
      .SLVERR_BASE(SLVERR_BASE),
      .DECERR_BASE(DECERR_BASE)
  ) u_axi_memory (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_stall_percent   (axi_stall),
      .i_hold_okay_writes(hold_okay_writes),
      .i_awid            (awid),
      .i_awaddr          (awaddr),
      .i_awlen           (awlen),
      .i_awsize          (awsize),
      .i_awvalid         (awvalid),
      .o_awready         (awready),
      .i_wdata           (wdata),
      .i_wstrb           (wstrb),
      .i_wlast           (wlast),
      .i_wvalid          (wvalid),
      .o_wready          (wready),
      .o_bid             (bid),
      .o_bresp           (bresp),
      .o_bvalid          (bvalid),
      .i_bready          (bready),
      .i_arid            (arid),
      .i_araddr          (araddr),
      .i_arlen           (arlen),
      .i_arsize          (arsize),
      .i_arvalid         (arvalid),
      .o_arready         (arready),
      .o_rid             (rid),
      .o_rdata           (rdata),
      .o_rresp           (rresp),
      .o_rlast           (rlast),
      .o_rvalid          (rvalid),
      .i_rready          (rready),
      .o_errors          (axi_errors)
  );

  // Network interface
  logic refill_ready;
  logic refill_rsp_valid;
  ni_burst_rsp_t refill_rsp;
  logic dma_req_valid;
  ni_burst_req_t dma_req;
  logic dma_req_ready;
  logic dma_wdata_valid;
  logic [FLIT_W-1:0] dma_wdata;
  logic dma_wdata_ready;
  logic dma_rsp_valid;
  ni_burst_rsp_t dma_rsp;
  logic [CORES-1:0] core_req_valid;
  ni_word_req_t [CORES-1:0] core_req;
  logic [CORES-1:0] core_req_ready;
  logic [CORES-1:0] core_rsp_valid;
  ni_word_rsp_t [CORES-1:0] core_rsp;
  logic [CORES-1:0] vlsu_req_ready;
  logic [CORES-1:0] vlsu_rsp_valid;
  ni_word_rsp_t [CORES-1:0] vlsu_rsp;
  logic [3:0] tcdm_req_valid;
  tcdm_req_t [3:0] tcdm_req;
  logic [3:0] tcdm_req_ready;
  logic [3:0] tcdm_rsp_valid;
  tcdm_rsp_t [3:0] tcdm_rsp;
  logic ni_busy;
  logic outstanding;
  logic wake_request;
  logic reset_hold;

  assign cluster_rst_n = rst_n && !cluster_reset_request && !reset_hold;

  fm_ni #(
      .CORES     (CORES),
      .CLUSTERS  (1),
      .BANKS     (BANKS),
      .BANK_WORDS(BANK_WORDS)
  ) u_ni (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cluster_rst_n   (cluster_rst_n),
      .i_test_en         (1'b0),
      .i_x               (2'd0),
      .i_y               (2'd0),
      .i_flit            (router_out[PORT_LOCAL]),
      .o_credit          (credit_in[PORT_LOCAL]),
      .o_flit            (router_in[PORT_LOCAL]),
      .i_credit          (credit_out[PORT_LOCAL]),
      .i_refill_valid    (1'b0),
      .i_refill_req      ('0),
      .o_refill_ready    (refill_ready),
      .o_refill_rsp_valid(refill_rsp_valid),
      .o_refill_rsp      (refill_rsp),
      .i_dma_req_valid   (dma_req_valid),
      .i_dma_req         (dma_req),
      .o_dma_req_ready   (dma_req_ready),
      .i_dma_wdata_valid (dma_wdata_valid),
      .i_dma_wdata       (dma_wdata),
      .o_dma_wdata_ready (dma_wdata_ready),
      .o_dma_rsp_valid   (dma_rsp_valid),
      .o_dma_rsp         (dma_rsp),
      .i_core_req_valid  (core_req_valid),
      .i_core_req        (core_req),
      .o_core_req_ready  (core_req_ready),
      .o_core_rsp_valid  (core_rsp_valid),
      .o_core_rsp        (core_rsp),
      .i_vlsu_req_valid  ('0),
      .i_vlsu_req        ('0),
      .o_vlsu_req_ready  (vlsu_req_ready),
      .o_vlsu_rsp_valid  (vlsu_rsp_valid),
      .o_vlsu_rsp        (vlsu_rsp),
      .o_tcdm_req_valid  (tcdm_req_valid),
      .o_tcdm_req        (tcdm_req),
      .i_tcdm_req_ready  (tcdm_req_ready),
      .i_tcdm_rsp_valid  (tcdm_rsp_valid),
      .i_tcdm_rsp        (tcdm_rsp),
      .o_busy            (ni_busy),
      .o_outstanding     (outstanding),
      .o_wake_request    (wake_request),
      .o_reset_hold      (reset_hold)
  );

  // Shared memory model: random grants, answers two cycles after the grant
  logic [31:0] tcdm_memory[logic [29:0]];
  logic [3:0] tcdm_stage1_valid;
  logic [3:0] tcdm_stage2_valid;
  tcdm_rsp_t [3:0] tcdm_stage1;
  tcdm_rsp_t [3:0] tcdm_stage2;
  int tcdm_stall;

  always @(posedge clk) begin
    if (!cluster_rst_n) begin
      tcdm_stage1_valid <= '0;
      tcdm_stage2_valid <= '0;
      tcdm_req_ready <= '0;
    end else begin
      tcdm_stage2_valid <= tcdm_stage1_valid;
      tcdm_stage2 <= tcdm_stage1;
      for (int p = 0; p < 4; p++) begin
        tcdm_stage1_valid[p] <= tcdm_req_valid[p] && tcdm_req_ready[p];
        if (tcdm_req_valid[p] && tcdm_req_ready[p]) begin
          logic [29:0] word;
          logic [31:0] value;
          word  = tcdm_req[p].addr[31:2];
          value = tcdm_memory.exists(word) ? tcdm_memory[word] : 32'hDEAD_0000 ^ 32'(word);
          if (tcdm_req[p].addr[3:2] != 2'(p)) begin
            $display("cycle %0d: shared-memory access %h on port %0d", cycle, tcdm_req[p].addr, p);
            check_errors++;
          end
          tcdm_stage1[p] <= '{rdata: value, err: 1'b0};
          if (tcdm_req[p].we) begin
            for (int b = 0; b < 4; b++) begin
              if (tcdm_req[p].be[b]) value[8*b+:8] = tcdm_req[p].wdata[8*b+:8];
            end
            tcdm_memory[word] = value;
          end
        end
        tcdm_req_ready[p] <= int'($urandom_range(99)) >= tcdm_stall;
      end
    end
  end

  assign tcdm_rsp_valid = tcdm_stage2_valid;
  assign tcdm_rsp = tcdm_stage2;

  // Reference memory
  //
  // A word is known once the test has written it, or for DRAM once we know
  // it still holds its initial hash. Writes cut off by a reset make their
  // words unknown again.
  logic [31:0] reference[logic [29:0]];
  bit known[logic [29:0]];
  bit dram_touched[logic [29:0]];
  function automatic bit is_error_address(logic [31:0] addr);
    return addr[31:13] == SLVERR_BASE[31:13] || addr[31:24] == 8'h11 || addr[31:24] == 8'h20;
  endfunction

  function automatic bit expected_known(logic [29:0] word, output logic [31:0] value);
    if (known.exists(word)) begin
      value = reference[word];
      return 1'b1;
    end
    if (word[29] && !dram_touched.exists(word)) begin
      value = u_axi_memory.initial_word(word);
      return 1'b1;
    end
    value = '0;
    return 1'b0;
  endfunction

  function automatic void reference_write(logic [29:0] word, logic [3:0] be, logic [31:0] data);
    logic [31:0] value;
    bit have;
    have = expected_known(word, value);
    if (word[29]) dram_touched[word] = 1'b1;
    if (!have && be != 4'hF) begin
      known.delete(word);
      return;
    end
    for (int b = 0; b < 4; b++) begin
      if (be[b]) value[8*b+:8] = data[8*b+:8];
    end
    reference[word] = value;
    known[word] = 1'b1;
  endfunction

  function automatic void forget(logic [29:0] word);
    known.delete(word);
    if (word[29]) dram_touched[word] = 1'b1;
  endfunction

  // Core ports
  typedef struct {
    bit          valid;
    bit          write;
    bit          error;
    bit          data_known;
    logic [31:0] data;
    logic [29:0] word;
  } expect_t;

  expect_t core_expect[CORES][256];
  int core_outstanding[CORES];
  logic [7:0] core_tag[CORES];
  bit traffic_on;
  int core_error_percent;

  // Directed accesses go through this queue ahead of random ones
  typedef struct {
    bit          write;
    logic [31:0] addr;
    logic [3:0]  be;
    logic [31:0] data;
  } access_t;

  access_t core_directed[CORES][$];

  function automatic access_t random_core_access(int c);
    access_t access;
    int pick;
    pick = $urandom_range(99);
    access.write = $urandom_range(1);
    access.data = $urandom;
    case ($urandom_range(
        5
    ))
      0: access.be = 4'b0001 << $urandom_range(3);
      1: access.be = $urandom_range(1) ? 4'b0011 : 4'b1100;
      default: access.be = 4'hF;
    endcase
    if (pick < core_error_percent) begin
      case ($urandom_range(
          3
      ))
        0: access.addr = SLVERR_BASE + 32'($urandom_range(1023) * 4);
        1: access.addr = DECERR_BASE + 32'($urandom_range(1023) * 4);
        2: access.addr = 32'h1100_0000 + 32'($urandom_range(255) * 4);
        default: access.addr = 32'h2000_0000 + 32'($urandom_range(255) * 4);
      endcase
    end else if (pick < 50) begin
      access.addr = 32'h8000_0000 + 32'(c * 32'h2000) + 32'($urandom_range(63) * 4);
    end else if (pick < 85) begin
      access.addr = L2_BASE + 32'(c * 32'h2000) + 32'($urandom_range(63) * 4);
    end else begin
      access.addr = TCDM_BASE + 32'(c * 32'h1000) + 32'($urandom_range(63) * 4);
    end
    return access;
  endfunction

  for (genvar c = 0; c < CORES; c++) begin : g_core
    access_t current;
    bit holding;

    always @(posedge clk) begin
      if (!cluster_rst_n) begin
        core_req_valid[c] <= 1'b0;
        holding = 1'b0;
      end else begin
        if (core_req_valid[c] && core_req_ready[c]) begin
          expect_t entry;
          logic [31:0] value;
          entry.valid = 1'b1;
          entry.write = current.write;
          entry.word = current.addr[31:2];
          entry.error = is_error_address(current.addr);
          entry.data_known = 1'b0;
          if (!entry.error) begin
            if (current.write) reference_write(entry.word, current.be, current.data);
            else entry.data_known = expected_known(entry.word, value);
          end
          entry.data = value;
          core_expect[c][core_tag[c]] = entry;
          core_tag[c] = core_tag[c] + 8'd1;
          core_outstanding[c]++;
          holding = 1'b0;
        end
        if (!holding) begin
          if (core_directed[c].size() != 0) begin
            current = core_directed[c].pop_front();
            holding = 1'b1;
          end else if (traffic_on && core_outstanding[c] < MAX_CORE_OUTSTANDING && $urandom_range(
                  99
              ) < 40) begin
            current = random_core_access(c);
            holding = 1'b1;
          end
        end
        core_req_valid[c] <= holding && !core_expect[c][core_tag[c]].valid;
        core_req[c] <= '{
            addr: current.addr,
            we: current.write,
            be: current.be,
            wdata: current.data,
            amo: AMO_NONE,
            tag: core_tag[c]
        };
      end

      if (core_rsp_valid[c]) begin
        expect_t entry;
        entry = core_expect[c][core_rsp[c].tag];
        checked++;
        if (!entry.valid) begin
          $display("cycle %0d: core %0d response with unexpected tag %0d", cycle, c,
                   core_rsp[c].tag);
          check_errors++;
        end else if (core_rsp[c].err != entry.error) begin
          $display("cycle %0d: core %0d word %h error %0d, expected %0d", cycle, c, {
                   entry.word, 2'b00}, core_rsp[c].err, entry.error);
          check_errors++;
        end else if (!entry.write && entry.data_known && !entry.error &&
                     core_rsp[c].rdata != entry.data) begin
          $display("cycle %0d: core %0d read %h = %h, expected %h", cycle, c, {entry.word, 2'b00},
                   core_rsp[c].rdata, entry.data);
          check_errors++;
        end
        core_expect[c][core_rsp[c].tag].valid = 1'b0;
        core_outstanding[c]--;
      end
    end
  end

  // DMA port
  typedef struct {
    bit           valid;
    bit           write;
    bit           error;
    int           beats;
    int           received;
    logic [31:0]  addr;
    logic [127:0] data[16];
    bit           word_known[16][4];
  } burst_expect_t;

  burst_expect_t dma_expect[32];
  int dma_outstanding;
  logic [4:0] dma_tag;
  bit dma_holding;
  bit dma_in_data;
  int dma_data_left;
  int dma_data_beat;
  ni_burst_req_t dma_current;
  logic [127:0] dma_write_data[16];

  function automatic logic [3:0] beat_mask(ni_burst_req_t req, int beat);
    logic [3:0] mask;
    mask = 4'hF;
    if (beat == 0) mask &= req.first_mask;
    if (beat == int'(req.beats_m1)) mask &= req.last_mask;
    return mask;
  endfunction

  always @(posedge clk) begin
    if (!cluster_rst_n) begin
      dma_req_valid   <= 1'b0;
      dma_wdata_valid <= 1'b0;
      dma_holding = 1'b0;
      dma_in_data = 1'b0;
    end else begin
      if (dma_wdata_valid && dma_wdata_ready) begin
        dma_data_left--;
        dma_data_beat++;
        if (dma_data_left == 0) dma_in_data = 1'b0;
      end
      if (dma_req_valid && dma_req_ready) begin
        burst_expect_t entry;
        int beats;
        beats = int'(dma_current.beats_m1) + 1;
        entry.valid = 1'b1;
        entry.write = dma_current.we;
        entry.error = is_error_address(dma_current.addr);
        entry.beats = beats;
        entry.received = 0;
        entry.addr = dma_current.addr;
        for (int beat = 0; beat < beats; beat++) begin
          for (int w = 0; w < 4; w++) begin
            logic [29:0] word;
            logic [31:0] value;
            word = {dma_current.addr[31:4] + 28'(beat), 2'(w)};
            if (entry.error) begin
              entry.word_known[beat][w] = 1'b0;
            end else if (dma_current.we) begin
              if (beat_mask(dma_current, beat) [w]) begin
                reference_write(word, 4'hF, dma_write_data[beat][32*w+:32]);
              end
            end else begin
              entry.word_known[beat][w]  = expected_known(word, value);
              entry.data[beat][32*w+:32] = value;
            end
          end
        end
        dma_expect[dma_tag] = entry;
        dma_tag = dma_tag + 5'd1;
        dma_outstanding++;
        dma_holding = 1'b0;
        if (dma_current.we) begin
          dma_in_data   = 1'b1;
          dma_data_left = beats;
          dma_data_beat = 0;
        end
      end
      if (!dma_holding && !dma_in_data && traffic_on && dma_outstanding < MAX_DMA_OUTSTANDING &&
          !dma_expect[dma_tag].valid && $urandom_range(
              99
          ) < 10) begin
        int beats;
        int row;
        int pick;
        pick = $urandom_range(99);
        beats = $urandom_range(16, 1);
        row = $urandom_range(255 - beats + 1);
        dma_current.we = $urandom_range(1);
        dma_current.beats_m1 = 4'(beats - 1);
        dma_current.first_mask = dma_current.we ? 4'($urandom_range(15, 1)) : 4'hF;
        dma_current.last_mask = dma_current.we ? 4'($urandom_range(15, 1)) : 4'hF;
        dma_current.tag = dma_tag;
        if (pick < 5) dma_current.addr = SLVERR_BASE + 32'(row * 16);
        else if (pick < 50) dma_current.addr = 32'h8001_0000 + 32'(row * 16);
        else if (pick < 85) dma_current.addr = L2_BASE + 32'h1_0000 + 32'(row * 16);
        else dma_current.addr = TCDM_BASE + 32'h4000 + 32'(row * 16);
        for (int beat = 0; beat < 16; beat++) begin
          dma_write_data[beat] = {$urandom, $urandom, $urandom, $urandom};
        end
        dma_holding = 1'b1;
      end
      dma_req_valid <= dma_holding;
      dma_req <= dma_current;
      dma_wdata_valid <= dma_in_data && ($urandom_range(99) < 80);
    end

    if (dma_rsp_valid) begin
      burst_expect_t entry;
      entry = dma_expect[dma_rsp.tag];
      checked++;
      if (!entry.valid) begin
        $display("cycle %0d: DMA response with unexpected tag %0d", cycle, dma_rsp.tag);
        check_errors++;
      end else if (dma_rsp.we != entry.write || dma_rsp.err != entry.error) begin
        $display("cycle %0d: DMA response for %h: we %0d err %0d, expected %0d %0d", cycle,
                 entry.addr, dma_rsp.we, dma_rsp.err, entry.write, entry.error);
        check_errors++;
      end else if (!entry.write) begin
        for (int w = 0; w < 4; w++) begin
          if (entry.word_known[entry.received][w] && !entry.error &&
              dma_rsp.data[32*w+:32] != entry.data[entry.received][32*w+:32]) begin
            $display("cycle %0d: DMA read %h beat %0d word %0d = %h, expected %h", cycle,
                     entry.addr, entry.received, w, dma_rsp.data[32*w+:32],
                     entry.data[entry.received][32*w+:32]);
            check_errors++;
          end
        end
      end
      if (entry.valid && dma_rsp.last != (entry.write || entry.received == entry.beats - 1)) begin
        $display("cycle %0d: DMA response last flag wrong for %h", cycle, entry.addr);
        check_errors++;
      end
      dma_expect[dma_rsp.tag].received++;
      if (dma_rsp.last) begin
        dma_expect[dma_rsp.tag].valid = 1'b0;
        dma_outstanding--;
      end
    end
  end

  // The DMA presents the data of the current beat
  always_comb begin
    dma_wdata = dma_write_data[dma_data_beat];
  end

  // System bus access
  bit sba_busy;
  expect_t sba_expect;
  bit sba_traffic_on;
  bit sba_tcdm_error;

  always @(posedge clk) begin
    if (!rst_n) begin
      sba_valid <= 1'b0;
      sba_busy = 1'b0;
    end else begin
      if (sba_valid && sba_ready) begin
        sba_valid <= 1'b0;
      end
      if (!sba_busy && sba_traffic_on && $urandom_range(99) < 20) begin
        logic [31:0] addr;
        logic [31:0] value;
        int pick;
        pick = $urandom_range(99);
        if (sba_tcdm_error) addr = TCDM_BASE + 32'h6000 + 32'($urandom_range(63) * 4);
        else if (pick < 40) addr = 32'h8002_0000 + 32'($urandom_range(63) * 4);
        else if (pick < 75) addr = L2_BASE + 32'h2_0000 - 32'h100 + 32'($urandom_range(63) * 4);
        else if (pick < 90) addr = TCDM_BASE + 32'h6000 + 32'($urandom_range(63) * 4);
        else addr = DECERR_BASE + 32'($urandom_range(63) * 4);
        sba_expect.valid = 1'b1;
        sba_expect.write = $urandom_range(1);
        sba_expect.word = addr[31:2];
        sba_expect.error = is_error_address(addr) || sba_tcdm_error;
        sba_expect.data_known = 1'b0;
        sba_expect.data = $urandom;
        sba_valid <= 1'b1;
        sba_we <= sba_expect.write;
        sba_addr <= addr;
        sba_wdata <= sba_expect.data;
        if (!sba_expect.error) begin
          if (sba_expect.write) begin
            reference_write(sba_expect.word, 4'hF, sba_expect.data);
          end else begin
            sba_expect.data_known = expected_known(sba_expect.word, value);
            sba_expect.data = value;
          end
        end
        sba_busy = 1'b1;
      end
      if (sba_rsp_valid) begin
        checked++;
        if (!sba_busy) begin
          $display("cycle %0d: unexpected system bus response", cycle);
          check_errors++;
        end else if (sba_rsp_err != sba_expect.error) begin
          $display("cycle %0d: system bus %h error %0d, expected %0d", cycle, {
                   sba_expect.word, 2'b00}, sba_rsp_err, sba_expect.error);
          check_errors++;
        end else if (!sba_expect.write && sba_expect.data_known && !sba_expect.error &&
                     sba_rsp_rdata != sba_expect.data) begin
          $display("cycle %0d: system bus read %h = %h, expected %h", cycle, {
                   sba_expect.word, 2'b00}, sba_rsp_rdata, sba_expect.data);
          check_errors++;
        end
        sba_busy = 1'b0;
      end
    end
  end

  // Phases
  int passed;
  int failed;

  // Counted by the gate watch bound into every clock gate
  int ni_gates = 0;
  int ni_rx_gates = 0;
  longint ni_gate_edges = 0;

  function automatic bit all_idle();
    return core_outstanding[0] == 0 && core_outstanding[1] == 0 && dma_outstanding == 0 &&
        !sba_busy && !dma_holding && !dma_in_data && core_directed[0].size() == 0 &&
        core_directed[1].size() == 0 && !g_core[0].holding && !g_core[1].holding;
  endfunction

  task automatic drain(output bit ok);
    int waited;
    traffic_on = 1'b0;
    sba_traffic_on = 1'b0;
    waited = 0;
    while (!all_idle() && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    repeat (20) @(negedge clk);
    ok = all_idle() && !ni_busy && !memtile_busy && !router_busy;
    if (!ok) begin
      $display("drain timed out: core %0d %0d, DMA %0d, SBA %0d, busy %0d %0d %0d",
               core_outstanding[0], core_outstanding[1], dma_outstanding, sba_busy, ni_busy,
               memtile_busy, router_busy);
    end
  endtask

  task automatic finish_phase(string name, int errors_before, bit extra_ok);
    bit ok;
    drain(ok);
    if (ok && extra_ok && check_errors + axi_errors == errors_before) begin
      $display("PASS %s (%0d responses checked so far)", name, checked);
      passed++;
    end else begin
      $display("FAIL %s: drained %0d, new errors %0d", name, ok,
               check_errors + axi_errors - errors_before);
      failed++;
    end
  endtask

  task automatic forget_outstanding_writes();
    for (int c = 0; c < CORES; c++) begin
      for (int t = 0; t < 256; t++) begin
        if (core_expect[c][t].valid && core_expect[c][t].write) forget(core_expect[c][t].word);
        core_expect[c][t].valid = 1'b0;
      end
      core_outstanding[c] = 0;
      core_directed[c].delete();
    end
    for (int t = 0; t < 32; t++) begin
      if (dma_expect[t].valid && dma_expect[t].write) begin
        for (int beat = 0; beat < dma_expect[t].beats; beat++) begin
          for (int w = 0; w < 4; w++) forget({dma_expect[t].addr[31:4] + 28'(beat), 2'(w)});
        end
      end
      dma_expect[t].valid = 1'b0;
    end
    dma_outstanding = 0;
  endtask

  task automatic store_store_load(logic [31:0] addr);
    int errors_before;
    bit ok;
    errors_before = check_errors + axi_errors;
    core_directed[0].push_back('{write: 1'b1, addr: addr, be: 4'hF, data: 32'h1111_1111});
    core_directed[0].push_back('{write: 1'b1, addr: addr, be: 4'hF, data: 32'h2222_2222});
    core_directed[0].push_back('{write: 1'b0, addr: addr, be: 4'hF, data: 32'h0});
    drain(ok);
    finish_phase($sformatf("store, store, load to %h", addr), errors_before, ok && known.exists(
                 addr[31:2]) && reference[addr[31:2]] == 32'h2222_2222);
  endtask

  // A failed write is answered while an earlier write still waits for its B
  task automatic failed_write_not_held();
    int errors_before;
    int waited;
    bit overtaken;
    errors_before = check_errors + axi_errors;
    hold_okay_writes = 1'b1;
    core_directed[0].push_back('{write: 1'b1, addr: 32'h8000_3000, be: 4'hF, data: 32'h3333_3333
                               });
    core_directed[0].push_back('{write: 1'b1, addr: SLVERR_BASE + 32'h40, be: 4'hF, data: 32'h0
                               });
    waited = 0;
    while (core_outstanding[0] != 1 || core_directed[0].size() != 0 || g_core[0].holding) begin
      if (waited++ > 2000) break;
      @(negedge clk);
    end
    overtaken = core_outstanding[0] == 1 && core_expect[0][core_tag[0]-8'd2].valid;
    hold_okay_writes = 1'b0;
    finish_phase("failed write answered while an earlier write is outstanding", errors_before,
                 overtaken);
  endtask

  task automatic random_traffic(string name, int cycles, int stall, int error_percent);
    int errors_before;
    errors_before = check_errors + axi_errors;
    axi_stall = stall;
    tcdm_stall = stall;
    core_error_percent = error_percent;
    traffic_on = 1'b1;
    sba_traffic_on = 1'b1;
    repeat (cycles) @(negedge clk);
    finish_phase(name, errors_before, 1'b1);
  endtask

  task automatic cluster_reset_in_traffic();
    int errors_before;
    bit held;
    bit ok;
    int hold_cycles;
    errors_before = check_errors + axi_errors;
    traffic_on = 1'b1;
    sba_traffic_on = 1'b1;
    axi_stall = 30;
    repeat (1500) @(negedge clk);

    // Pulse the cluster reset while the long DRAM latencies keep requests out
    sba_traffic_on = 1'b0;
    while (sba_busy) @(negedge clk);
    traffic_on = 1'b0;
    cluster_reset_request = 1'b1;
    forget_outstanding_writes();
    @(negedge clk);
    cluster_reset_request = 1'b0;

    // A system bus access to the shared memory gets an error while we wait
    held = 1'b0;
    hold_cycles = 0;
    sba_tcdm_error = 1'b1;
    sba_traffic_on = 1'b1;
    while (!cluster_rst_n) begin
      @(negedge clk);
      held |= reset_hold;
      hold_cycles++;
      if (sba_busy) sba_traffic_on = 1'b0;
    end
    while (sba_busy && !sba_rsp_valid) @(negedge clk);
    @(negedge clk);
    sba_tcdm_error = 1'b0;
    $display("cluster reset held for %0d cycles", hold_cycles);

    // First cycle after the reset: a load from DRAM
    core_directed[0].push_back('{write: 1'b0, addr: 32'h8000_0040, be: 4'hF, data: 32'h0});
    drain(ok);
    finish_phase("cluster reset in mid-traffic, held until stale responses are absorbed",
                 errors_before, held && ok);
  endtask

  task automatic block_reset_in_traffic();
    int errors_before;
    errors_before = check_errors + axi_errors;
    traffic_on = 1'b1;
    sba_traffic_on = 1'b1;
    axi_stall = 30;
    repeat (1200) @(negedge clk);
    traffic_on = 1'b0;
    sba_traffic_on = 1'b0;
    rst_n = 1'b0;
    forget_outstanding_writes();
    known.delete();
    sba_busy = 1'b0;
    repeat (20) @(negedge clk);
    rst_n = 1'b1;
    core_directed[0].push_back('{write: 1'b1, addr: 32'h8000_0080, be: 4'hF, data: 32'hCAFE_F00D
                               });
    core_directed[0].push_back('{write: 1'b0, addr: 32'h8000_0080, be: 4'hF, data: 32'h0});
    core_directed[1].push_back('{write: 1'b0, addr: L2_BASE + 32'h2000, be: 4'hF, data: 32'h0});
    finish_phase("block reset in mid-traffic, then accesses in the first cycle", errors_before,
                 1'b1);
  endtask

  // Every entry of the NI's receive buffers sits on a gate of its own, and an
  // idle NI clocks none of its gated entries
  task automatic ni_entry_gates();
    longint edges_before;
    longint edges_idle;
    int errors_before;
    errors_before = check_errors + axi_errors;
    repeat (50) @(negedge clk);
    edges_before = ni_gate_edges;
    repeat (200) @(negedge clk);
    edges_idle = ni_gate_edges - edges_before;
    core_directed[0].push_back('{write: 1'b0, addr: L2_BASE + 32'h40, be: 4'hF, data: 32'h0});
    repeat (300) @(negedge clk);
    finish_phase($sformatf(
                 "NI entry gates: %0d in the receive buffers, %0d in all, %0d edges while idle",
                 ni_rx_gates,
                 ni_gates,
                 edges_idle
                 ), errors_before,
                 ni_rx_gates == fm_pkg::NUM_VCS * 4 && ni_gates > ni_rx_gates && edges_idle == 0 &&
                 ni_gate_edges > edges_before + edges_idle);
  endtask

  initial begin
    int seed;
    passed = 0;
    failed = 0;
    check_errors = 0;
    checked = 0;
    traffic_on = 1'b0;
    sba_traffic_on = 1'b0;
    sba_tcdm_error = 1'b0;
    cluster_reset_request = 1'b0;
    axi_stall = 0;
    hold_okay_writes = 1'b0;
    tcdm_stall = 0;
    core_error_percent = 0;
    dma_outstanding = 0;
    dma_tag = '0;
    for (int c = 0; c < CORES; c++) begin
      core_outstanding[c] = 0;
      core_tag[c] = '0;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_memtile: seed %0d", seed);
    rst_n = 1'b0;
    repeat (20) @(negedge clk);
    rst_n = 1'b1;

    ni_entry_gates();
    store_store_load(32'h8000_1000);
    store_store_load(L2_BASE + 32'h100);
    store_store_load(TCDM_BASE + 32'h200);
    random_traffic("random traffic, no stalls", 3000, 0, 0);
    random_traffic("random traffic with stalls on every channel", 6000, 40, 0);
    random_traffic("random traffic with SLVERR, DECERR and unmapped targets", 4000, 20, 15);
    store_store_load(32'h8000_1004);
    failed_write_not_held();
    cluster_reset_in_traffic();
    block_reset_in_traffic();
    random_traffic("random traffic after the resets", 3000, 20, 5);

    $display("tb_memtile: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(2 * 300000);
    $display("tb_memtile: watchdog expired");
    $display("tb_memtile: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
