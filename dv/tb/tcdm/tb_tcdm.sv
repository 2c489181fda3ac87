// Shared-memory testbench: random and directed traffic against a scoreboard
module tb_tcdm;
  import fm_pkg::*;

  parameter int CORES = LARGE_CORES;
  parameter int LANES = LARGE_LANES;
  parameter int BANKS = LARGE_BANKS;
  parameter int BANK_WORDS = LARGE_BANK_WORDS;

  localparam int DMA_PORTS = 4;
  localparam int NI_PORTS = 4;
  localparam int PORTS = CORES * (1 + LANES) + DMA_PORTS + NI_PORTS;
  localparam int HARTS = CORES;
  localparam int WORDS = BANKS * BANK_WORDS;
  localparam int WORD_W = $clog2(WORDS);
  localparam int HOT_WORDS = 2 * BANKS;
  // Every other port may win once before us, each with a read-modify-write,
  // and the bank may be held by one more when we arrive
  localparam int WAIT_LIMIT = 2 * PORTS - 1;
  localparam longint WATCHDOG_CYCLES = 400_000;

  typedef enum {
    KIND_SCALAR,
    KIND_LANE,
    KIND_DMA,
    KIND_NI
  } port_kind_e;

  typedef enum {
    PHASE_IDLE,
    PHASE_FILL,
    PHASE_RANDOM,
    PHASE_ONE_WORD,
    PHASE_ONE_BANK,
    PHASE_PARTIAL,
    PHASE_FIRST_CYCLE,
    PHASE_READ_BACK,
    PHASE_SCRIPT
  } phase_e;

  typedef enum {
    OP_LOAD,
    OP_STORE,
    OP_AMO,
    OP_LR,
    OP_SC
  } op_e;

  typedef struct {
    longint due;
    bit check;
    logic [31:0] data;
    bit learn;
    int word;
    int unsigned version;
    bit writes;
    string what;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic test_en = 1'b0;
  logic [PORTS-1:0] req_valid = '0;
  tcdm_req_t [PORTS-1:0] req;
  logic [PORTS-1:0] req_ready;
  logic [PORTS-1:0] rsp_valid;
  tcdm_rsp_t [PORTS-1:0] rsp;
  logic busy;

  always #1 clk = ~clk;

  fm_tcdm #(
      .PORTS(PORTS),
      .BANKS(BANKS),
      .BANK_WORDS(BANK_WORDS),
      .HARTS(HARTS)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_req_valid(req_valid),
      .i_req      (req),
      .o_req_ready(req_ready),
      .o_rsp_valid(rsp_valid),
      .o_rsp      (rsp),
      .i_test_en  (test_en),
      .o_busy     (busy)
  );

  // Scoreboard state
  logic [31:0] memory[WORDS];
  bit known[WORDS];
  int unsigned version[WORDS];
  bit reserved[HARTS];
  int reserved_word[HARTS];
  expect_t expected[PORTS][$];

  longint cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  phase_e phase = PHASE_IDLE;
  int issue_percent[PORTS];
  int sweep_next[PORTS];
  int wait_cycles[PORTS];
  bit [BANKS-1:0] held_next;
  int one_bank;
  int one_word;
  bit sc_follows[PORTS];

  typedef struct {
    longint at;
    tcdm_req_t request;
  } scripted_t;
  scripted_t script[PORTS][$];
  longint script_start;
  int sc_word[PORTS];

  // Coverage of the interesting outcomes
  int unsigned sc_passed = 0;
  int unsigned sc_failed = 0;
  int unsigned amo_count[amo_e];
  int unsigned merge_count = 0;
  int unsigned max_wait = 0;
  int unsigned first_cycle_grants = 0;
  int unsigned scripted_count = 0;

  function automatic port_kind_e kind_of(int port);
    if (port < CORES * (1 + LANES)) return (port % (1 + LANES) == 0) ? KIND_SCALAR : KIND_LANE;
    if (port < CORES * (1 + LANES) + DMA_PORTS) return KIND_DMA;
    return KIND_NI;
  endfunction

  function automatic int hart_of(int port);
    return port / (1 + LANES);
  endfunction

  function automatic int word_of(logic [31:0] addr);
    return int'(addr[2+:WORD_W]);
  endfunction

  function automatic int bank_of_word(int word);
    return word % BANKS;
  endfunction

  function automatic op_e op_of(tcdm_req_t request);
    case (request.amo)
      AMO_NONE: return request.we ? OP_STORE : OP_LOAD;
      AMO_LR:   return OP_LR;
      AMO_SC:   return OP_SC;
      default:  return OP_AMO;
    endcase
  endfunction

  function automatic bit is_rmw(tcdm_req_t request);
    op_e op;
    op = op_of(request);
    return op == OP_AMO || (op == OP_STORE && request.be != 4'hF);
  endfunction

  function automatic void fail(string message);
    failed++;
    if (failed <= 25) $display("[%0d] FAIL %s", cycle, message);
  endfunction

  // Reference semantics
  function automatic logic [31:0] amo_result(amo_e op, logic [31:0] old, logic [31:0] operand);
    case (op)
      AMO_SWAP: return operand;
      AMO_ADD:  return old + operand;
      AMO_XOR:  return old ^ operand;
      AMO_AND:  return old & operand;
      AMO_OR:   return old | operand;
      AMO_MIN:  return ($signed(old) < $signed(operand)) ? old : operand;
      AMO_MAX:  return ($signed(old) > $signed(operand)) ? old : operand;
      AMO_MINU: return (old < operand) ? old : operand;
      AMO_MAXU: return (old > operand) ? old : operand;
      default:  return 'x;
    endcase
  endfunction

  function automatic void write_word(int word, logic [31:0] data, bit is_known);
    memory[word] = data;
    known[word]  = is_known;
    version[word]++;
    for (int hart = 0; hart < HARTS; hart++) begin
      if (reserved[hart] && reserved_word[hart] == word) reserved[hart] = 1'b0;
    end
  endfunction

  // Apply one granted request in grant order and queue its response
  function automatic void apply(int port, tcdm_req_t request);
    expect_t entry;
    int word;
    int hart;
    logic [31:0] old;
    bit old_known;
    op_e op;

    word = word_of(request.addr);
    hart = int'(request.hart);
    old = memory[word];
    old_known = known[word];
    entry = '{
        due: cycle + 2,
        check: 1'b0,
        data: '0,
        learn: 1'b0,
        word: word,
        version: version[word],
        writes: 1'b0,
        what: ""
    };

    op = op_of(request);
    case (op)
      OP_LOAD: begin
        entry.check = old_known;
        entry.learn = !old_known;
        entry.data  = old;
        entry.what  = "load";
      end
      OP_STORE: begin
        entry.writes = 1'b1;
        entry.what   = "store";
        if (request.be == 4'hF) begin
          write_word(word, request.wdata, 1'b1);
        end else begin
          logic [31:0] merged;
          merge_count++;
          for (int lane = 0; lane < 4; lane++) begin
            merged[8*lane+:8] = request.be[lane] ? request.wdata[8*lane+:8] : old[8*lane+:8];
          end
          write_word(word, merged, old_known || request.be == 4'hF);
        end
      end
      OP_AMO: begin
        entry.writes = 1'b1;
        entry.check  = old_known;
        entry.data   = old;
        entry.what   = $sformatf("%s", request.amo.name());
        amo_count[request.amo]++;
        write_word(word, amo_result(request.amo, old, request.wdata), old_known);
      end
      OP_LR: begin
        entry.check = old_known;
        entry.learn = !old_known;
        entry.data = old;
        entry.what = "LR";
        reserved[hart] = 1'b1;
        reserved_word[hart] = word;
      end
      OP_SC: begin
        bit success;
        success = reserved[hart] && reserved_word[hart] == word;
        reserved[hart] = 1'b0;
        entry.check = 1'b1;
        entry.data = success ? 32'd0 : 32'd1;
        entry.what = "SC";
        if (success) begin
          entry.writes = 1'b1;
          write_word(word, request.wdata, 1'b1);
          sc_passed++;
        end else begin
          sc_failed++;
        end
      end
      default: ;
    endcase
    expected[port].push_back(entry);
  endfunction

  // Requests in flight at a reset may or may not have taken effect
  function automatic void flush_on_reset();
    for (int port = 0; port < PORTS; port++) begin
      foreach (expected[port][index]) begin
        if (expected[port][index].writes) begin
          known[expected[port][index].word] = 1'b0;
          version[expected[port][index].word]++;
        end
      end
      expected[port].delete();
      wait_cycles[port] = 0;
    end
    for (int hart = 0; hart < HARTS; hart++) reserved[hart] = 1'b0;
    held_next = '0;
  endfunction

  function automatic void check_response(int port);
    if (rsp_valid[port]) begin
      if (expected[port].size() == 0 || expected[port][0].due != cycle) begin
        fail($sformatf("port %0d: response without a request due now", port));
        return;
      end
      begin
        expect_t head;
        head = expected[port].pop_front();
        if (head.check && rsp[port].rdata !== head.data) begin
          fail($sformatf(
               "port %0d %s word %0d: rdata %08x, want %08x",
               port,
               head.what,
               head.word,
               rsp[port].rdata,
               head.data
               ));
        end else if (rsp[port].err !== 1'b0) begin
          fail($sformatf("port %0d: error response", port));
        end else begin
          passed++;
        end
        if (head.learn && version[head.word] == head.version) begin
          memory[head.word] = rsp[port].rdata;
          known[head.word]  = 1'b1;
        end
      end
    end else if (expected[port].size() != 0 && expected[port][0].due <= cycle) begin
      fail($sformatf("port %0d: %s response missing", port, expected[port][0].what));
      void'(expected[port].pop_front());
    end
  endfunction

  // Bank rules seen from the ports: one grant per bank and cycle, none in
  // the cycle after a read-modify-write grant, and never an idle bank that
  // has a request.
  function automatic void check_banks();
    int grants[BANKS];
    bit requested[BANKS];
    bit [BANKS-1:0] held;
    held = held_next;
    held_next = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      grants[bank] = 0;
      requested[bank] = 1'b0;
    end
    for (int port = 0; port < PORTS; port++) begin
      int bank;
      bank = bank_of_word(word_of(req[port].addr));
      if (req_valid[port]) requested[bank] = 1'b1;
      if (req_ready[port] && !req_valid[port])
        fail($sformatf("port %0d: ready without valid", port));
      if (req_valid[port] && req_ready[port]) begin
        grants[bank]++;
        if (is_rmw(req[port])) held_next[bank] = 1'b1;
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      if (grants[bank] > 1)
        fail($sformatf("bank %0d: %0d grants in one cycle", bank, grants[bank]));
      if (held[bank] && grants[bank] != 0)
        fail($sformatf("bank %0d: grant during write-back", bank));
      if (requested[bank] && !held[bank] && grants[bank] == 0) begin
        fail($sformatf("bank %0d: request left waiting on an idle bank", bank));
      end
    end
  endfunction

  // Stimulus
  function automatic int pick_word(int port);
    int word;
    case (phase)
      PHASE_ONE_WORD: word = ($urandom_range(9) == 0) ? one_word + BANKS : one_word;
      PHASE_ONE_BANK: word = int'($urandom_range(BANK_WORDS - 1)) * BANKS + one_bank;
      PHASE_PARTIAL:  word = int'($urandom_range(7));
      default: begin
        if ($urandom_range(9) < 6) word = int'($urandom_range(HOT_WORDS - 1));
        else word = int'($urandom_range(WORDS - 1));
      end
    endcase
    return word;
  endfunction

  function automatic logic [3:0] partial_be();
    case ($urandom_range(
        3
    ))
      0: return 4'b0001 << $urandom_range(3);
      1: return $urandom_range(1) ? 4'b1100 : 4'b0011;
      default: return 4'($urandom_range(15));
    endcase
  endfunction

  function automatic tcdm_req_t random_request(int port);
    tcdm_req_t request;
    int word;
    int pick;
    port_kind_e kind;

    kind = kind_of(port);
    word = pick_word(port);
    pick = int'($urandom_range(99));
    request.addr = TCDM_BASE | (32'($urandom_range(3)) << 24) | (32'(word) << 2);
    request.we = 1'b0;
    request.be = 4'hF;
    request.wdata = $urandom();
    request.amo = AMO_NONE;
    request.hart = 2'($urandom_range(3));
    if ($urandom_range(7) == 0) request.wdata = 32'($signed(-int'($urandom_range(4))));

    if (phase == PHASE_ONE_WORD && kind == KIND_SCALAR) begin
      if (pick < 35) request.amo = AMO_LR;
      else if (pick < 75) request.amo = AMO_SC;
      else if (pick < 90) request.amo = amo_e'($urandom_range(int'(AMO_SWAP), int'(AMO_MAXU)));
    end else if (phase == PHASE_ONE_WORD) begin
      if (kind == KIND_NI && pick < 30)
        request.amo = amo_e'($urandom_range(int'(AMO_SWAP), int'(AMO_MAXU)));
      else request.we = 1'b1;
    end else begin
      case (kind)
        KIND_SCALAR: begin
          if (pick < 30) request.we = 1'b0;
          else if (pick < 45) request.we = 1'b1;
          else if (pick < 55) begin
            request.we = 1'b1;
            request.be = partial_be();
          end else if (pick < 80)
            request.amo = amo_e'($urandom_range(int'(AMO_SWAP), int'(AMO_MAXU)));
          else if (pick < 90) request.amo = AMO_LR;
          else request.amo = AMO_SC;
        end
        KIND_LANE, KIND_NI: begin
          if (pick < 45) request.we = 1'b0;
          else if (pick < 70) request.we = 1'b1;
          else if (pick < 90 || kind == KIND_LANE) begin
            request.we = 1'b1;
            request.be = partial_be();
          end else request.amo = amo_e'($urandom_range(int'(AMO_SWAP), int'(AMO_MAXU)));
        end
        default: request.we = (pick < 50);
      endcase
      if (phase == PHASE_PARTIAL && request.we && request.amo == AMO_NONE)
        request.be = partial_be();
    end

    // A hart usually follows its LR with an SC to the same word
    if (kind == KIND_SCALAR) begin
      request.hart = 2'(hart_of(port));
      if (sc_follows[port] && $urandom_range(9) < 8) begin
        request.addr = TCDM_BASE | (32'(sc_word[port]) << 2);
        request.we   = 1'b0;
        request.amo  = AMO_SC;
      end
      sc_follows[port] = (request.amo == AMO_LR);
      sc_word[port] = word_of(request.addr);
    end
    return request;
  endfunction

  // Sweep requests: every port takes every PORTS-th word
  function automatic bit sweep_request(int port, bit write, output tcdm_req_t request);
    int word;
    word = sweep_next[port];
    request = '0;
    if (word >= WORDS) return 1'b0;
    sweep_next[port] += PORTS;
    request.addr = TCDM_BASE | (32'(word) << 2);
    request.we = write;
    request.be = 4'hF;
    request.wdata = $urandom();
    return 1'b1;
  endfunction

  function automatic bit sweep_done();
    foreach (sweep_next[port]) if (sweep_next[port] < WORDS) return 1'b0;
    return 1'b1;
  endfunction

  task automatic start_sweep(phase_e next);
    foreach (sweep_next[port]) sweep_next[port] = port;
    phase = next;
    while (!sweep_done() || !quiet()) @(negedge clk);
    phase = PHASE_IDLE;
  endtask

  // Monitor, scoreboard and drivers run on the clock edge. Inputs change
  // with nonblocking assignments, so everything read here is the value of
  // the cycle that just ended.
  bit first_cycle_pending = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (!rst_n) begin
      if (req_ready != '0) fail("request accepted during reset");
      if (rsp_valid != '0) fail("response during reset");
      flush_on_reset();
    end else begin
      for (int port = 0; port < PORTS; port++) check_response(port);
      check_banks();
      if (first_cycle_pending) begin
        first_cycle_pending = 1'b0;
        if ((req_valid & req_ready) == '0) fail("no grant in the first cycle after reset");
        first_cycle_grants += $countones(req_valid & req_ready);
      end
      for (int port = 0; port < PORTS; port++) begin
        if (req_valid[port] && req_ready[port]) begin
          apply(port, req[port]);
          wait_cycles[port] = 0;
        end else if (req_valid[port]) begin
          wait_cycles[port]++;
          if (wait_cycles[port] > max_wait) max_wait = wait_cycles[port];
          if (wait_cycles[port] == WAIT_LIMIT + 1)
            fail($sformatf("port %0d: no grant for %0d cycles", port, WAIT_LIMIT));
        end
      end
    end

    // Next requests. A request that was not taken stays as it is.
    for (int port = 0; port < PORTS; port++) begin
      bit keep;
      keep = req_valid[port] && !(req_ready[port] && rst_n);
      if (!keep) begin
        tcdm_req_t request;
        bit issue;
        issue   = 1'b0;
        request = '0;
        case (phase)
          PHASE_FILL: issue = sweep_request(port, 1'b1, request);
          PHASE_READ_BACK: issue = sweep_request(port, 1'b0, request);
          PHASE_SCRIPT: begin
            if (script[port].size() != 0 && script[port][0].at <= cycle - script_start) begin
              issue   = 1'b1;
              request = script[port].pop_front().request;
              scripted_count++;
            end
          end
          PHASE_FIRST_CYCLE: begin
            issue   = 1'b1;
            request = random_request(port);
          end
          PHASE_IDLE: issue = 1'b0;
          default: begin
            if (phase == PHASE_ONE_WORD && kind_of(port) == KIND_LANE) issue = 1'b0;
            else issue = ($urandom_range(99) < issue_percent[port]);
            if (issue) request = random_request(port);
          end
        endcase
        req_valid[port] <= issue;
        req[port] <= request;
      end
    end

    if (cycle > WATCHDOG_CYCLES)
      $fatal(1, "tcdm: watchdog expired, %0d passed, %0d failed", passed, failed + 1);
  end

  function automatic bit quiet();
    if (req_valid != '0) return 1'b0;
    for (int port = 0; port < PORTS; port++) if (expected[port].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Test control changes at the falling edge, away from the monitor
  task automatic run_phase(phase_e next, int cycles, int low_percent, int high_percent);
    for (int port = 0; port < PORTS; port++) begin
      issue_percent[port] = int'($urandom_range(high_percent, low_percent));
    end
    phase = next;
    repeat (cycles) @(negedge clk);
    phase = PHASE_IDLE;
    while (!quiet()) @(negedge clk);
    repeat (3) @(negedge clk);
    if (busy) fail("busy with nothing in flight");
  endtask

  // Scripted requests, presented no earlier than their cycle in the script
  function automatic void at(int port, longint when, op_e op, int word, logic [3:0] be = 4'hF,
                             amo_e amo = AMO_ADD);
    scripted_t entry;
    entry.at = when;
    entry.request = '0;
    entry.request.addr = TCDM_BASE | (32'(word) << 2);
    entry.request.be = be;
    entry.request.wdata = $urandom();
    entry.request.hart = 2'(hart_of(port));
    case (op)
      OP_STORE: entry.request.we = 1'b1;
      OP_AMO: entry.request.amo = amo;
      OP_LR: entry.request.amo = AMO_LR;
      OP_SC: entry.request.amo = AMO_SC;
      default: ;
    endcase
    script[port].push_back(entry);
  endfunction

  task automatic run_script();
    script_start = cycle;
    phase = PHASE_SCRIPT;
    while (!quiet() || script.sum() with (item.size()) != 0) @(negedge clk);
    phase = PHASE_IDLE;
  endtask

  // Bank pipeline cases found by the model checker, on one word. A partial
  // store or AMO followed at once by a DMA store must not lose either write,
  // and a DMA store that keeps losing to read-modify-writes of two harts
  // must still be granted within the bound.
  task automatic model_checker_cases();
    int dma;
    int lane;
    int word;
    dma  = CORES * (1 + LANES);
    lane = 1;
    for (int round = 0; round < 8; round++) begin
      word = int'($urandom_range(WORDS - 1));
      at(lane, 0, OP_STORE, word, 4'b0001);
      at(dma, 1, OP_STORE, word);
      at(lane, 4, OP_LOAD, word);
      at(0, 10, OP_AMO, word);
      at(dma, 11, OP_STORE, word);
      at(dma + 1, 11, OP_LOAD, word);
      at(0, 16, OP_LR, word);
      at(dma, 17, OP_STORE, word);
      at(0, 18, OP_SC, word);
      at(dma, 24, OP_STORE, word);
      at(0, 25, OP_AMO, word, 4'hF, AMO_SWAP);
      at(dma, 25, OP_STORE, word);
      at(1 + LANES, 26, OP_STORE, word, 4'b1100);
      at(lane, 30, OP_LOAD, word);
      at(0, 40, OP_LR, word);
      at(1 + LANES, 40, OP_LR, word);
      at(0, 42, OP_SC, word);
      at(1 + LANES, 43, OP_SC, word);
      at(lane, 46, OP_LOAD, word);
      run_script();
    end
  endtask

  task automatic reset_in_traffic(int rounds);
    for (int round = 0; round < rounds; round++) begin
      for (int port = 0; port < PORTS; port++) issue_percent[port] = int'($urandom_range(100, 30));
      phase = PHASE_RANDOM;
      repeat ($urandom_range(3, 40)) @(negedge clk);
      rst_n <= 1'b0;
      repeat ($urandom_range(0, 2)) @(negedge clk);
      phase = PHASE_FIRST_CYCLE;
      @(negedge clk);
      rst_n <= 1'b1;
      first_cycle_pending = 1'b1;
      phase = PHASE_RANDOM;
      repeat ($urandom_range(2, 30)) @(negedge clk);
      phase = PHASE_IDLE;
      while (!quiet()) @(negedge clk);
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int port = 0; port < PORTS; port++) wait_cycles[port] = 0;
    for (int word = 0; word < WORDS; word++) begin
      known[word]   = 1'b0;
      version[word] = 0;
    end
    held_next = '0;

    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    start_sweep(PHASE_FILL);

    run_phase(PHASE_RANDOM, 6000, 10, 100);
    test_en <= 1'b1;
    run_phase(PHASE_RANDOM, 2000, 50, 100);
    test_en <= 1'b0;

    // AMO and LR/SC on one word against a rising rate of DMA and NI writes
    one_word = int'($urandom_range(HOT_WORDS - 1));
    for (int round = 0; round < 4; round++) begin
      int dma_percent;
      dma_percent = (round == 0) ? 0 : 2 << round;
      for (int port = 0; port < PORTS; port++) issue_percent[port] = 60;
      for (int port = CORES * (1 + LANES); port < PORTS; port++) issue_percent[port] = dma_percent;
      phase = PHASE_ONE_WORD;
      repeat (1500) @(negedge clk);
      phase = PHASE_IDLE;
      while (!quiet()) @(negedge clk);
    end

    model_checker_cases();

    one_bank = int'($urandom_range(BANKS - 1));
    run_phase(PHASE_ONE_BANK, 3000, 100, 100);
    one_bank = int'($urandom_range(BANKS - 1));
    run_phase(PHASE_ONE_BANK, 2000, 40, 100);
    run_phase(PHASE_PARTIAL, 3000, 20, 100);
    run_phase(PHASE_RANDOM, 4000, 0, 30);

    reset_in_traffic(30);
    run_phase(PHASE_RANDOM, 3000, 10, 100);
    start_sweep(PHASE_READ_BACK);

    // Outcomes that must have been exercised
    if (sc_passed == 0) fail("no SC succeeded");
    if (sc_failed == 0) fail("no SC failed");
    if (merge_count == 0) fail("no partial store");
    for (int op = int'(AMO_SWAP); op <= int'(AMO_MAXU); op++) begin
      amo_e amo;
      amo = amo_e'(op);
      if (!amo_count.exists(amo)) fail($sformatf("%s never ran", amo.name()));
    end
    if (first_cycle_grants == 0) fail("no access in the first cycle after reset");
    if (scripted_count != 8 * 19) fail($sformatf("%0d scripted requests issued", scripted_count));

    $display("tcdm: %0d ports, %0d banks, SC %0d passed and %0d failed, longest wait %0d cycles",
             PORTS, BANKS, sc_passed, sc_failed, max_wait);
    $display("tcdm: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tcdm: failures");
    $finish;
  end

endmodule
