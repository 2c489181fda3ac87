// Instruction cache testbench
module tb_icache;
  import fm_pkg::*;

  localparam int CORES = 4;
  localparam int L2_BYTES = 128 * 1024;
  localparam logic [31:0] CODE_L2 = L2_BASE;
  localparam logic [31:0] CODE_DRAM = DRAM_BASE + 32'h0010_0000;
  localparam int CODE_BYTES = 12 * 1024;
  localparam logic [31:0] ERROR_BASE = DRAM_BASE + 32'h0020_0000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic [CORES-1:0] fetch_valid;
  logic [CORES-1:0][31:0] fetch_addr;
  logic [CORES-1:0] fetch_ready;
  logic [CORES-1:0] rsp_valid;
  logic [CORES-1:0][31:0] rsp_data;
  logic [CORES-1:0] rsp_err;
  logic [CORES-1:0] fetch_kill;
  logic [CORES-1:0] fence_i;
  logic refill_valid;
  ni_burst_req_t refill_req;
  logic refill_ready;
  logic refill_rsp_valid;
  ni_burst_rsp_t refill_rsp;
  logic flush;
  logic [CORES-1:0] perf_icache_miss;
  logic [CORES-1:0] perf_l0_miss;
  logic busy;

  fm_icache #(
      .CORES   (CORES),
      .L2_BYTES(L2_BYTES)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_fetch_valid     (fetch_valid),
      .i_fetch_addr      (fetch_addr),
      .o_fetch_ready     (fetch_ready),
      .o_fetch_rsp_valid (rsp_valid),
      .o_fetch_rsp_data  (rsp_data),
      .o_fetch_rsp_err   (rsp_err),
      .i_fetch_kill      (fetch_kill),
      .i_fence_i         (fence_i),
      .o_refill_valid    (refill_valid),
      .o_refill_req      (refill_req),
      .i_refill_ready    (refill_ready),
      .i_refill_rsp_valid(refill_rsp_valid),
      .i_refill_rsp      (refill_rsp),
      .i_flush           (flush),
      .o_perf_icache_miss(perf_icache_miss),
      .o_perf_l0_miss    (perf_l0_miss),
      .o_busy            (busy)
  );

  int cycle = 0;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  int seed = 1;

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("[%0d] ERROR %s", cycle, message);
  endtask

  // Memory model: each line has a version, and a word is a hash of address and version
  int version[int];
  int update_cycle[int];

  function automatic int line_of(logic [31:0] addr);
    return int'(addr[31:5]);
  endfunction

  function automatic int version_of(logic [31:0] addr);
    int line = line_of(addr);
    return version.exists(line) ? version[line] : 0;
  endfunction

  function automatic logic [31:0] word_value(logic [31:0] addr, int ver);
    logic [31:0] value;
    value = {addr[31:2], 2'b00} ^ 32'h9E37_79B9;
    value = (value * 32'h85EB_CA6B) ^ 32'(ver * 32'h27D4_EB2F);
    return value ^ (value >> 13);
  endfunction

  function automatic bit fetchable(logic [31:0] addr);
    return addr[31] || (addr[31:24] == 8'h1C && addr[23:0] < L2_BYTES);
  endfunction

  function automatic bit faulting(logic [31:0] addr);
    return addr[31:12] == ERROR_BASE[31:12];
  endfunction

  // Network interface model: bursts respond after a random latency with the
  // data seen when the request was taken
  typedef struct {
    logic [4:0]   tag;
    logic [31:0]  addr;
    logic [255:0] data;
    bit           err;
    bit           single_error_beat;
    int           ready_cycle;
    int           beat;
  } burst_t;

  burst_t bursts[$];
  int refills = 0;
  int min_latency = 2;
  int max_latency = 30;
  int ready_percent = 80;
  bit tag_busy[32];

  always @(negedge clk) begin
    refill_ready <= rst_n && ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bursts.delete();
      for (int tag = 0; tag < 32; tag++) tag_busy[tag] = 0;
    end else if (refill_valid && refill_ready) begin
      burst_t burst;
      burst.tag  = refill_req.tag;
      burst.addr = refill_req.addr;
      for (int word = 0; word < 8; word++) begin
        logic [31:0] addr;
        addr = refill_req.addr + 32'(4 * word);
        burst.data[32*word+:32] = word_value(addr, version_of(addr));
      end
      burst.err = faulting(refill_req.addr);
      burst.single_error_beat = burst.err && ($urandom_range(1) == 1);
      burst.ready_cycle = cycle + $urandom_range(max_latency, min_latency);
      burst.beat = 0;
      if (refill_req.we || refill_req.beats_m1 != 4'd1 || refill_req.addr[4:0] != '0 ||
          refill_req.first_mask != 4'hF || refill_req.last_mask != 4'hF) begin
        fail($sformatf("malformed refill request %p", refill_req));
      end
      if (int'(refill_req.tag) >= CORES) fail("refill tag out of range");
      if (tag_busy[refill_req.tag]) fail($sformatf("second refill on tag %0d", refill_req.tag));
      if (!fetchable(refill_req.addr)) fail($sformatf("refill from %h", refill_req.addr));
      tag_busy[refill_req.tag] = 1;
      bursts.push_back(burst);
      refills++;
    end
  end

  // One beat per cycle from a random burst that is due; beats of bursts interleave
  always @(negedge clk) begin
    int due[$];
    due.delete();
    refill_rsp_valid <= 1'b0;
    refill_rsp <= '0;
    if (rst_n) begin
      for (int index = 0; index < bursts.size(); index++) begin
        if (bursts[index].ready_cycle <= cycle) due.push_back(index);
      end
      if (due.size() > 0 && $urandom_range(9) != 0) begin
        int pick;
        pick = due[$urandom_range(due.size()-1)];
        refill_rsp_valid <= 1'b1;
        refill_rsp.data <= bursts[pick].data[128*bursts[pick].beat+:128];
        refill_rsp.we <= 1'b0;
        refill_rsp.tag <= bursts[pick].tag;
        refill_rsp.err <= bursts[pick].err;
        if (bursts[pick].beat == 1 || bursts[pick].single_error_beat) begin
          refill_rsp.last <= 1'b1;
          tag_busy[bursts[pick].tag] = 0;
          bursts.delete(pick);
        end else begin
          refill_rsp.last <= 1'b0;
          bursts[pick].beat++;
        end
      end
    end
  end

  // Core drivers
  typedef struct {
    logic [31:0] addr;
    int          accept_cycle;
    int          required_version;
  } expect_t;

  expect_t expected[CORES][$];
  logic [31:0] pc[CORES];
  bit random_mode[CORES];
  logic [31:0] script[CORES][$];
  int last_fence[CORES];
  int responses[CORES];
  int kill_percent = 0;
  int fence_percent = 0;
  int bad_percent = 0;
  int issue_percent = 70;
  bit pending_kill[CORES];
  bit kill_after_accept[CORES];
  bit kill_on_refill_last[CORES];
  bit kill_on_shared_hit[CORES];
  bit pending_fence[CORES];
  bit pending_flush;

  function automatic logic [31:0] random_target();
    int pick = $urandom_range(99);
    if (pick < bad_percent) begin
      case ($urandom_range(
          3
      ))
        0: return TCDM_BASE + ($urandom & 32'hFFFC);
        1: return PERIPH_BASE + ($urandom & 32'hFFC);
        2: return L2_BASE + L2_BYTES + ($urandom & 32'hFFC);
        default: return 32'h0000_1000;
      endcase
    end else if (pick < bad_percent + 3) begin
      return ERROR_BASE + ($urandom & 32'hFFC);
    end else if (pick < 55) begin
      return CODE_L2 + ($urandom_range(CODE_BYTES - 1) & ~32'h3);
    end
    return CODE_DRAM + ($urandom_range(CODE_BYTES - 1) & ~32'h3);
  endfunction

  always @(negedge clk) begin
    for (int core = 0; core < CORES; core++) begin
      bit kill;
      kill = pending_kill[core] || (random_mode[core] && $urandom_range(99) < kill_percent);
      pending_kill[core] = 0;
      fetch_kill[core] <= kill;
      fence_i[core] <= pending_fence[core] || (random_mode[core] && $urandom_range(
          999
      ) < fence_percent);
      pending_fence[core] = 0;
      if (kill) pc[core] = random_target();
      if (!rst_n && random_mode[core]) begin
        // Requests wait through reset, so the first cycle after it carries one
        fetch_valid[core] <= 1'b1;
        fetch_addr[core]  <= pc[core];
      end else if (!fetch_valid[core] || kill || fetch_ready_seen[core]) begin
        if (random_mode[core]) begin
          fetch_valid[core] <= $urandom_range(99) < issue_percent;
          fetch_addr[core]  <= pc[core];
        end else if (script[core].size() > 0) begin
          fetch_valid[core] <= 1'b1;
          fetch_addr[core]  <= script[core][0];
        end else begin
          fetch_valid[core] <= 1'b0;
        end
      end
    end
    flush <= pending_flush;
    pending_flush = 0;
  end

  // Acceptance, kill and response checks on pre-edge values
  bit fetch_ready_seen[CORES];

  always @(posedge clk) begin
    cycle++;
    if (flush) for (int core = 0; core < CORES; core++) last_fence[core] = cycle;
    for (int core = 0; core < CORES; core++) begin
      fetch_ready_seen[core] = 0;
      if (fence_i[core]) last_fence[core] = cycle;
      // Kills timed to land on a fill, found from the refill beats and the lookup stage
      if (kill_on_refill_last[core] && refill_rsp_valid && refill_rsp.last &&
          int'(refill_rsp.tag) == core) begin
        pending_kill[core] = 1;
        kill_on_refill_last[core] = 0;
      end
      if (kill_on_shared_hit[core] && u_dut.lookup_hit && int'(u_dut.s1_core_r) == core) begin
        pending_kill[core] = 1;
        kill_on_shared_hit[core] = 0;
      end
      if (!rst_n) begin
        expected[core].delete();
        if (fetch_ready[core]) fail("fetch ready during reset");
        continue;
      end

      // A kill drops every response not yet delivered, including one in its own cycle
      if (fetch_kill[core]) begin
        if (rsp_valid[core]) fail($sformatf("core %0d response in the cycle of a kill", core));
        expected[core].delete();
      end

      if (rsp_valid[core]) begin
        if (expected[core].size() == 0) begin
          fail($sformatf("core %0d response without request", core));
        end else begin
          expect_t entry;
          bit bad;
          bit ok;
          entry = expected[core].pop_front();
          bad   = !fetchable(entry.addr) || faulting(entry.addr);
          responses[core]++;
          if (rsp_err[core] != bad) begin
            fail($sformatf(
                 "core %0d addr %h err %b expected %b", core, entry.addr, rsp_err[core], bad));
          end else if (!bad) begin
            ok = 0;
            if (entry.required_version >= 0) begin
              ok = rsp_data[core] == word_value(entry.addr, entry.required_version);
            end else begin
              for (int ver = 0; ver <= version_of(entry.addr); ver++) begin
                if (rsp_data[core] == word_value(entry.addr, ver)) ok = 1;
              end
            end
            if (!ok) begin
              fail($sformatf(
                   "core %0d addr %h data %h expected %h (version %0d)",
                   core,
                   entry.addr,
                   rsp_data[core],
                   word_value(
                       entry.addr, version_of(entry.addr)
                   ),
                   entry.required_version
                   ));
            end
          end
        end
      end

      if (fetch_valid[core] && fetch_ready[core]) begin
        expect_t entry;
        int line;
        line = line_of(fetch_addr[core]);
        entry.addr = fetch_addr[core];
        entry.accept_cycle = cycle;
        entry.required_version = -1;
        if (update_cycle.exists(line) && last_fence[core] > update_cycle[line]) begin
          entry.required_version = version_of(fetch_addr[core]);
        end
        expected[core].push_back(entry);
        fetch_ready_seen[core] = 1;
        if (kill_after_accept[core]) begin
          pending_kill[core] = 1;
          kill_after_accept[core] = 0;
        end
        if (random_mode[core]) begin
          pc[core] = ($urandom_range(9) == 0) ? random_target() : pc[core] + 4;
        end else if (script[core].size() > 0) begin
          void'(script[core].pop_front());
        end
      end
    end
  end

  // Scenario helpers
  task automatic update_line(logic [31:0] addr);
    int line = line_of(addr);
    version[line] = version_of(addr) + 1;
    update_cycle[line] = cycle;
  endtask

  task automatic wait_drained(int limit = 20000);
    int waited = 0;
    bit idle;
    do begin
      @(posedge clk);
      waited++;
      idle = 1;
      for (int core = 0; core < CORES; core++) begin
        if (script[core].size() != 0 || expected[core].size() != 0 || fetch_valid[core]) idle = 0;
      end
    end while (!idle && waited < limit);
    if (!idle) begin
      fail("scenario did not drain");
      for (int core = 0; core < CORES; core++) begin
        $display("  core %0d script %0d expected %0d valid %b ready %b", core, script[core].size(),
                 expected[core].size(), fetch_valid[core], fetch_ready[core]);
        script[core].delete();
      end
    end
    repeat (4) @(posedge clk);
    if (busy) fail("busy while idle");
  endtask

  task automatic stop_random();
    for (int core = 0; core < CORES; core++) random_mode[core] = 0;
  endtask

  task automatic finish_test(string name, int errors_at_start);
    if (errors == errors_at_start) begin
      passed++;
      $display("[%0d] PASS %s", cycle, name);
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, name);
    end
  endtask

  task automatic flush_all();
    pending_flush = 1;
    repeat (3) @(posedge clk);
  endtask

  // Scenarios
  task automatic test_two_cores_one_set();
    int errors_at_start = errors;
    int refills_before;
    logic [31:0] line_a = CODE_L2 + 32'h0000_0040;
    logic [31:0] line_b = CODE_DRAM + 32'h0000_1040;
    logic [31:0] line_c = CODE_L2 + 32'h0000_2040;
    flush_all();
    refills_before = refills;
    script[0].push_back(line_a);
    script[1].push_back(line_b + 4);
    wait_drained();
    if (refills != refills_before + 2) fail("expected two refills");
    script[2].push_back(line_b + 8);
    script[3].push_back(line_a + 12);
    wait_drained();
    if (refills != refills_before + 2) fail("a line of the shared set was lost");
    for (int core = 0; core < CORES; core++) script[core].push_back(line_c + 32'(4 * core));
    wait_drained();
    if (refills > refills_before + 2 + CORES) fail("too many refills for one line");
    script[0].push_back(line_c + 16);
    script[1].push_back(line_c + 20);
    wait_drained();
    if (refills > refills_before + 2 + CORES) fail("line fetched by four cores was not kept");
    finish_test("two cores missing into one set", errors_at_start);
  endtask

  task automatic test_fence_in_flight(int fencing_core);
    int errors_at_start = errors;
    logic [31:0] line_x = CODE_DRAM + 32'h0000_0800;
    flush_all();
    min_latency = 60;
    max_latency = 60;
    script[0].push_back(line_x);
    repeat (20) @(posedge clk);
    if (expected[0].size() != 1) fail("fetch not outstanding");
    update_line(line_x);
    @(negedge clk);
    pending_fence[fencing_core] = 1;
    wait_drained();
    min_latency = 2;
    max_latency = 30;
    script[0].push_back(line_x + 4);
    script[fencing_core].push_back(line_x + 8);
    if (fencing_core != 0) begin
      repeat (2) @(posedge clk);
      pending_fence[0] = 1;
      repeat (3) @(posedge clk);
      script[0].push_back(line_x + 12);
    end
    wait_drained();
    finish_test($sformatf("fence.i on core %0d with a refill in flight", fencing_core),
                errors_at_start);
  endtask

  task automatic test_fence_same_cycle();
    int errors_at_start = errors;
    logic [31:0] line_z = CODE_L2 + 32'h0000_1800;
    flush_all();
    script[1].push_back(line_z);
    script[1].push_back(line_z + 4);
    wait_drained();
    update_line(line_z);
    @(posedge clk);
    pending_fence[1] = 1;
    script[1].push_back(line_z + 8);
    wait_drained();
    finish_test("fetch in the cycle of fence.i", errors_at_start);
  endtask

  task automatic test_kill();
    int errors_at_start = errors;
    logic [31:0] line_y = CODE_L2 + 32'h0000_0C00;
    flush_all();
    min_latency = 20;
    max_latency = 20;
    script[1].push_back(line_y);
    repeat (6) @(posedge clk);
    @(negedge clk);
    pending_kill[1] = 1;
    repeat (40) @(posedge clk);
    if (expected[1].size() != 0) fail("killed fetch still expected");
    min_latency = 2;
    max_latency = 30;
    script[1].push_back(line_y + 4);
    script[1].push_back(line_y + 8);
    script[1].push_back(line_y + 12);
    wait_drained();
    // A kill in the cycle that presents an L0 hit drops that response
    kill_after_accept[1] = 1;
    script[1].push_back(line_y + 16);
    wait_drained();
    if (kill_after_accept[1]) fail("hit was not fetched");
    // Kills in the cycle of a refill install and of a shared-cache fill
    kill_on_refill_last[2] = 1;
    script[2].push_back(line_y + 32);
    wait_drained();
    if (kill_on_refill_last[2]) fail("refill kill did not trigger");
    script[2].push_back(line_y + 36);
    wait_drained();
    kill_on_shared_hit[3] = 1;
    script[3].push_back(line_y + 40);
    wait_drained();
    if (kill_on_shared_hit[3]) fail("shared-hit kill did not trigger");
    script[3].push_back(line_y + 44);
    wait_drained();
    finish_test("kill", errors_at_start);
  endtask

  task automatic test_random(int cycles, int kills, int fences, int bad, bit with_resets);
    int errors_at_start = errors;
    kill_percent  = kills;
    fence_percent = fences;
    bad_percent   = bad;
    for (int core = 0; core < CORES; core++) begin
      pc[core] = random_target();
      random_mode[core] = 1;
    end
    for (int elapsed = 0; elapsed < cycles; elapsed += 100) begin
      repeat (100) @(posedge clk);
      if (with_resets && $urandom_range(9) == 0) begin
        @(negedge clk);
        rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        rst_n = 1'b1;
        @(posedge clk);
        if ((fetch_valid & fetch_ready) == '0)
          fail("no fetch accepted in the first cycle after reset");
      end
      if ($urandom_range(4) == 0) update_line(random_target());
    end
    stop_random();
    kill_percent  = 0;
    fence_percent = 0;
    bad_percent   = 0;
    wait_drained();
    finish_test(with_resets ? "random with resets" : "random", errors_at_start);
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else void'($urandom(seed));
    rst_n = 1'b0;
    fetch_valid = '0;
    fetch_addr = '0;
    fetch_kill = '0;
    fence_i = '0;
    flush = 1'b0;
    refill_rsp_valid = 1'b0;
    refill_rsp = '0;
    pending_flush = 0;
    for (int core = 0; core < CORES; core++) begin
      random_mode[core] = 0;
      last_fence[core] = 0;
      responses[core] = 0;
      pending_kill[core] = 0;
      kill_after_accept[core] = 0;
      kill_on_refill_last[core] = 0;
      kill_on_shared_hit[core] = 0;
      pending_fence[core] = 0;
      fetch_ready_seen[core] = 0;
      pc[core] = CODE_L2;
    end
    repeat (16) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    test_two_cores_one_set();
    test_fence_in_flight(0);
    test_fence_in_flight(2);
    test_fence_same_cycle();
    test_kill();
    test_random(6000, 0, 0, 0, 0);
    test_random(6000, 2, 3, 4, 0);
    test_random(8000, 2, 3, 4, 1);

    $display("refills %0d, responses %0d %0d %0d %0d", refills, responses[0], responses[1],
             responses[2], responses[3]);
    $display("icache: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "icache: failures");
    $finish;
  end

  initial begin
    #3_000_000;
    $display("icache: %0d passed, %0d failed (watchdog)", passed, failed + 1);
    $fatal(1, "icache: watchdog time-out");
  end

endmodule
