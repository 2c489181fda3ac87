// Unit testbench of fm_vector against the reference model
module tb_vector;
  import fm_pkg::*;

  parameter int LANES = 4;
  parameter int BANKS = 32;
  localparam int CLUSTERS = 4;
  localparam int TCDM_BYTES = BANKS * 1024 * 4;
  localparam int L2_BYTES = LARGE_L2_BYTES;
  localparam int VLENB = LANES * 8;
  localparam int VRF_WORDS = 64;
  localparam bit [1:0] CLUSTER_ID = 2'd1;
  localparam bit [31:0] LOCAL_BASE = 32'h1000_0000 + 32'(CLUSTER_ID) * 32'h0100_0000;
  localparam bit [31:0] REMOTE_BASE = 32'h1000_0000;
  localparam bit [31:0] L2_WINDOW = 32'h1C00_0000;
  localparam bit [31:0] DRAM_WINDOW = 32'h8000_0000;
  localparam bit [31:0] ERROR_BASE = 32'h8000_0800;
  localparam bit [31:0] ERROR_SIZE = 32'h100;

  `include "vector_model.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Device under test
  logic vq_valid;
  vinsn_t vq;
  logic vq_ready;
  logic vdone_valid;
  vdone_t vdone;
  logic vmem_retire;
  logic idle;
  logic scalar_store_pending;
  logic [3:0][7:0] pmp_cfg;
  logic [3:0][31:0] pmp_addr;
  logic priv_user;
  logic [LANES-1:0] tcdm_req_valid;
  tcdm_req_t [LANES-1:0] tcdm_req;
  logic [LANES-1:0] tcdm_req_ready;
  logic [LANES-1:0] tcdm_rsp_valid;
  tcdm_rsp_t [LANES-1:0] tcdm_rsp;
  logic ni_req_valid;
  ni_word_req_t ni_req;
  logic ni_req_ready;
  logic ni_rsp_valid;
  ni_word_rsp_t ni_rsp;
  logic perf_vstall;
  store_trace_t [LANES-1:0] trace_vstore;

  fm_vector #(
      .LANES     (LANES),
      .CLUSTERS  (CLUSTERS),
      .TCDM_BYTES(TCDM_BYTES),
      .L2_BYTES  (L2_BYTES)
  ) dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_test_en             (1'b0),
      .i_cluster_id          (CLUSTER_ID),
      .i_core_id             (2'd2),
      .i_hart_id             (4'd6),
      .i_vq_valid            (vq_valid),
      .i_vq                  (vq),
      .o_vq_ready            (vq_ready),
      .o_vdone_valid         (vdone_valid),
      .o_vdone               (vdone),
      .o_vmem_retire         (vmem_retire),
      .o_idle                (idle),
      .i_scalar_store_pending(scalar_store_pending),
      .i_pmp_cfg             (pmp_cfg),
      .i_pmp_addr            (pmp_addr),
      .i_priv_user           (priv_user),
      .o_tcdm_req_valid      (tcdm_req_valid),
      .o_tcdm_req            (tcdm_req),
      .i_tcdm_req_ready      (tcdm_req_ready),
      .i_tcdm_rsp_valid      (tcdm_rsp_valid),
      .i_tcdm_rsp            (tcdm_rsp),
      .o_ni_req_valid        (ni_req_valid),
      .o_ni_req              (ni_req),
      .i_ni_req_ready        (ni_req_ready),
      .i_ni_rsp_valid        (ni_rsp_valid),
      .i_ni_rsp              (ni_rsp),
      .o_perf_vstall         (perf_vstall),
      .o_trace_vstore        (trace_vstore)
  );

  // Register-file slices seen from outside, word w in bank w mod 2 at row w div 2
  logic [31:0] lane_vrf[LANES][VRF_WORDS];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_peek
    for (genvar word = 0; word < VRF_WORDS; word++) begin : g_word
      assign lane_vrf[lane][word] = dut.g_lane[lane].u_lane.g_bank[word%2].rows_r[word/2];
    end
  end

  vector_model model;
  bit [31:0] dut_memory[int unsigned];
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int stall_percent = 20;
  int ni_stall_percent = 30;
  int pending_percent = 10;
  int error_delay = 0;
  int hold_percent = 0;
  int hold_lane = 0;
  int hold_cycles = 0;
  int hold_word_lane = -1;
  bit [31:0] hold_word_addr = '0;
  int hold_word_cycles = 0;
  longint last_retire_cycle = -1;
  longint first_load_cycle = -1;
  int memory_instructions = 0;
  int retired = 0;
  longint first_request_cycle = -1;
  longint last_store_cycle = -1;
  longint mul_first_cycle = -1;
  longint mul_last_cycle = -1;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // Shared memory: one grant per bank per cycle, random conflict stalls, two-cycle responses
  logic [LANES-1:0] rsp_stage1_valid;
  logic [LANES-1:0][31:0] rsp_stage1_data;

  always @(negedge clk) begin
    bit [BANKS-1:0] bank_taken;
    int order[LANES];
    bank_taken = '0;
    for (int lane = 0; lane < LANES; lane++) order[lane] = lane;
    order.shuffle();
    tcdm_req_ready = '0;
    // A held lane gets no grant for a while, so the other lanes run ahead of it
    if (hold_cycles > 0) begin
      hold_cycles--;
    end else if ($urandom_range(99) < hold_percent) begin
      hold_lane   = $urandom_range(LANES - 1);
      hold_cycles = $urandom_range(24, 4);
    end
    // Another port holds the bank of one word while lane hold_word_lane asks for it
    if (hold_word_lane >= 0 && hold_word_cycles > 0 && tcdm_req_valid[hold_word_lane] &&
        tcdm_req[hold_word_lane].addr[31:2] == hold_word_addr[31:2]) begin
      bank_taken[int'(hold_word_addr[31:2])%BANKS] = 1'b1;
      hold_word_cycles--;
    end
    for (int position = 0; position < LANES; position++) begin
      int lane;
      int bank;
      lane = order[position];
      bank = int'(tcdm_req[lane].addr[31:2]) % BANKS;
      if (tcdm_req_valid[lane] && !bank_taken[bank] && ($urandom_range(99) >= stall_percent) &&
          !(hold_cycles > 0 && lane == hold_lane)) begin
        tcdm_req_ready[lane] = 1'b1;
        bank_taken[bank] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_stage1_valid <= '0;
      tcdm_rsp_valid   <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        bit [29:0] word_addr;
        bit [31:0] word;
        word_addr = tcdm_req[lane].addr[31:2];
        if (tcdm_req_valid[lane] && tcdm_req_ready[lane]) begin
          if (first_request_cycle < 0) first_request_cycle = cycle;
          if (!tcdm_req[lane].we && first_load_cycle < 0) first_load_cycle = cycle;
          word = dut_memory.exists(word_addr) ? dut_memory[word_addr] : 0;
          if ($test$plusargs("trace")) begin
            $display("%0t tcdm lane %0d addr %08x we %0d be %b wdata %08x", $time, lane,
                     tcdm_req[lane].addr, tcdm_req[lane].we, tcdm_req[lane].be,
                     tcdm_req[lane].wdata);
          end
          if (model.route(tcdm_req[lane].addr) != 0)
            check(0, "lane request outside the local shared memory");
          if (tcdm_req[lane].we) begin
            for (int part = 0; part < 4; part++) begin
              if (tcdm_req[lane].be[part]) word[8*part+:8] = tcdm_req[lane].wdata[8*part+:8];
            end
            dut_memory[word_addr] = word;
            last_store_cycle = cycle;
          end
          rsp_stage1_data[lane] <= word;
        end
      end
      rsp_stage1_valid <= tcdm_req_valid & tcdm_req_ready;
      tcdm_rsp_valid   <= rsp_stage1_valid;
      for (int lane = 0; lane < LANES; lane++) begin
        tcdm_rsp[lane].rdata <= rsp_stage1_data[lane];
        tcdm_rsp[lane].err   <= 1'b0;
      end
    end
  end

  // Grant log of the load-store measurements: every accepted lane request
  // and every instruction the unit accepts, by cycle
  typedef struct {
    longint cycle;
    int lane;
    bit [31:0] addr;
    bit store;
  } grant_t;
  grant_t grant_log[$];
  longint accept_log[$];
  bit grant_logging = 1'b0;

  always @(posedge clk) begin
    if (rst_n && grant_logging) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (tcdm_req_valid[lane] && tcdm_req_ready[lane]) begin
          grant_log.push_back('{cycle, lane, tcdm_req[lane].addr, tcdm_req[lane].we});
        end
      end
      if (vq_valid && vq_ready) accept_log.push_back(cycle);
    end
  end

  // Cycle trace of the load-store unit with +vlsu_trace
  always @(negedge clk) begin
    if (rst_n && $test$plusargs("vlsu_trace") && grant_logging) begin
      $display("%0d vlsu gen %0d drain %0d issue %0d stages %0d%0d%0d push %b can_push %0d rows %0d commit %0d req %b ready %b handover %0d start %0d",
               cycle, dut.u_lsu.gen_state_r, dut.u_lsu.drain_state_r, dut.u_lsu.u_gen.issue,
               dut.u_lsu.u_gen.stage2_valid_r, dut.u_lsu.u_gen.stage3_valid_r,
               dut.u_lsu.u_gen.stage4_valid_r, dut.u_lsu.push, dut.u_lsu.can_push,
               dut.u_lsu.u_commit.rows_in_use_r, dut.u_lsu.u_commit.o_commit, tcdm_req_valid,
               tcdm_req_ready, dut.u_lsu.handover, dut.u_lsu.start);
    end
  end

  // Network interface: delayed responses in any order, errors in one window
  typedef struct {
    longint due;
    ni_word_rsp_t rsp;
  } ni_pending_t;
  ni_pending_t ni_pending[$];

  always @(negedge clk) begin
    int candidates[$];
    candidates.delete();
    ni_req_ready = ($urandom_range(99) >= ni_stall_percent);
    ni_rsp_valid = 1'b0;
    foreach (ni_pending[entry]) if (ni_pending[entry].due <= cycle) candidates.push_back(entry);
    if (candidates.size() != 0 && rst_n) begin
      int pick;
      pick = candidates[$urandom_range(candidates.size()-1)];
      ni_rsp_valid = 1'b1;
      ni_rsp = ni_pending[pick].rsp;
      if ($test$plusargs("trace")) $display("%0t ni response tag %0d", $time, ni_rsp.tag);
      ni_pending.delete(pick);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ni_pending.delete();
    end else if (ni_req_valid && ni_req_ready) begin
      ni_pending_t entry;
      bit [29:0] word_addr;
      bit [31:0] word;
      word_addr = ni_req.addr[31:2];
      entry.rsp.tag = ni_req.tag;
      entry.rsp.err = model.in_error_window(ni_req.addr) || (model.route(ni_req.addr) != 1);
      entry.due = cycle + $urandom_range(3, 40);
      if (entry.rsp.err && error_delay > 0) entry.due = cycle + error_delay;
      word = dut_memory.exists(word_addr) ? dut_memory[word_addr] : 0;
      if (!entry.rsp.err && ni_req.we) begin
        for (int part = 0; part < 4; part++) begin
          if (ni_req.be[part]) word[8*part+:8] = ni_req.wdata[8*part+:8];
        end
        dut_memory[word_addr] = word;
      end
      entry.rsp.rdata = entry.rsp.err ? 32'hDEAD_BEEF : word;
      if ($test$plusargs("trace")) begin
        $display("%0t ni request addr %08x we %0d tag %0d err %0d due %0d", $time, ni_req.addr,
                 ni_req.we, ni_req.tag, entry.rsp.err, entry.due);
      end
      ni_pending.push_back(entry);
    end
  end

  always @(posedge clk) scalar_store_pending <= ($urandom_range(99) < pending_percent);

  // Store trace: exactly the store requests that the ports accept, each in its
  // own lane. A network element belongs to lane (element mod LANES).
  int trace_records = 0;
  int trace_errors = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        bit expected;
        bit [31:0] addr;
        bit [3:0] be;
        bit [31:0] data;
        expected = 1'b0;
        addr = '0;
        be = '0;
        data = '0;
        if (tcdm_req_valid[lane] && tcdm_req_ready[lane] && tcdm_req[lane].we) begin
          expected = 1'b1;
          addr = tcdm_req[lane].addr;
          be = tcdm_req[lane].be;
          data = tcdm_req[lane].wdata;
        end
        if (ni_req_valid && ni_req_ready && ni_req.we && (int'(ni_req.tag) % LANES == lane)) begin
          expected = 1'b1;
          addr = ni_req.addr;
          be = ni_req.be;
          data = ni_req.wdata;
        end
        if (trace_vstore[lane].valid) trace_records++;
        if (trace_vstore[lane].valid !== expected || (expected && (trace_vstore[lane].addr !== addr ||
            trace_vstore[lane].be !== be || trace_vstore[lane].data !== data))) begin
          if (trace_errors < 4) begin
            $display("FAIL %0t: store trace of lane %0d: valid %0d addr %08x be %b data %08x",
                     $time, lane, trace_vstore[lane].valid, trace_vstore[lane].addr,
                     trace_vstore[lane].be, trace_vstore[lane].data);
          end
          trace_errors++;
        end
      end
    end
  end

  // Retirements, and a trace of the flow with +trace
  always @(posedge clk) begin
    if (rst_n && vmem_retire) begin
      retired++;
      last_retire_cycle = cycle;
      if ($test$plusargs("trace")) $display("%0t retire id %0d", $time, dut.u_lsu.o_done.id);
    end
  end

  always @(negedge clk) begin
    if ($test$plusargs("trace") && dut.u_seq.dispatch) begin
      $display("%0t dispatch id %0d pipe %0d insn %08x", $time, dut.u_seq.alloc_id,
               dut.u_seq.uop.pipe, dut.u_seq.decode_r.insn);
    end
  end

  // Register file comparison
  function automatic void compare_vrf(string where);
    int mismatches;
    mismatches = 0;
    for (int register = 0; register < 32; register++) begin
      for (int index = 0; index < VLENB; index++) begin
        int word;
        int lane;
        bit [7:0] actual;
        word   = index / 4;
        lane   = word % LANES;
        actual = lane_vrf[lane][register*2+word/LANES][8*(index%4)+:8];
        if (actual !== model.vrf[register][index]) begin
          if (mismatches < 8) begin
            $display("  v%0d byte %0d: dut %02x model %02x", register, index, actual,
                     model.vrf[register][index]);
          end
          mismatches++;
        end
      end
    end
    check(mismatches == 0, $sformatf("register file after %s", where));
    if (mismatches != 0) sync_from_dut();
  endfunction

  function automatic void compare_memory(string where);
    int mismatches;
    mismatches = 0;
    foreach (model.memory[word_addr]) begin
      bit [31:0] actual;
      actual = dut_memory.exists(word_addr) ? dut_memory[word_addr] : 0;
      if (actual !== model.memory[word_addr]) begin
        if (mismatches < 8) begin
          $display("  memory %08x: dut %08x model %08x", word_addr << 2, actual,
                   model.memory[word_addr]);
        end
        mismatches++;
      end
    end
    foreach (dut_memory[word_addr]) begin
      if (!model.memory.exists(word_addr) && dut_memory[word_addr] != 0) mismatches++;
    end
    check(mismatches == 0, $sformatf("memory after %s", where));
    if (mismatches != 0) model.memory = dut_memory;
  endfunction

  function automatic void sync_from_dut();
    for (int register = 0; register < 32; register++) begin
      for (int index = 0; index < VLENB; index++) begin
        int word;
        word = index / 4;
        model.vrf[register][index] = lane_vrf[word%LANES][register*2+word/LANES][8*(index%4)+:8];
      end
    end
    model.memory = dut_memory;
  endfunction

  function automatic void fill_memory(bit [31:0] base, int bytes);
    for (int offset = 0; offset < bytes; offset += 4) begin
      bit [31:0] value;
      value = $urandom();
      dut_memory[(base+offset)>>2] = value;
      model.memory[(base+offset)>>2] = value;
    end
  endfunction

  function automatic void write_word(bit [31:0] addr, bit [31:0] value);
    dut_memory[addr>>2]   = value;
    model.memory[addr>>2] = value;
  endfunction

  // Work for the driver, queued by the sequences
  localparam int K_INSN = 0;
  localparam int K_CHECK = 1;
  localparam int K_TABLE = 2;
  localparam int K_PMP = 3;
  localparam int K_RESET = 4;

  class tb_entry;
    int kind;
    vinsn_t v;
    string name;
    bit [31:0] addr;
    int width;
    bit [31:0] values[$];
    bit [3:0][7:0] cfg;
    bit [3:0][31:0] pmp;
    bit user;
  endclass

  tb_entry entries[$];
  bit driver_busy = 1'b0;
  bit [31:0] last_result;

  function automatic void push_insn(vinsn_t v);
    tb_entry entry;
    entry = new;
    entry.kind = K_INSN;
    entry.v = v;
    entries.push_back(entry);
  endfunction

  function automatic void push_check(string name);
    tb_entry entry;
    entry = new;
    entry.kind = K_CHECK;
    entry.name = name;
    entries.push_back(entry);
  endfunction

  // The driver waits for idle before touching memory or the PMP
  function automatic void push_pmp(bit [3:0][7:0] cfg, bit [3:0][31:0] pmp, bit user);
    tb_entry entry;
    entry = new;
    entry.kind = K_PMP;
    entry.cfg = cfg;
    entry.pmp = pmp;
    entry.user = user;
    entries.push_back(entry);
  endfunction

  function automatic tb_entry new_table(bit [31:0] addr, int width);
    tb_entry entry;
    entry = new;
    entry.kind = K_TABLE;
    entry.addr = addr;
    entry.width = width;
    entries.push_back(entry);
    return entry;
  endfunction

  function automatic void push_reset(vinsn_t first);
    tb_entry entry;
    entry = new;
    entry.kind = K_RESET;
    entry.v = first;
    entries.push_back(entry);
  endfunction

  task automatic drain();
    @(negedge clk);
    while (entries.size() != 0 || driver_busy) @(negedge clk);
  endtask

  // Wait for o_vdone and compare it with the model
  function automatic void check_done(vinsn_t v, vdone_t expected);
    if (v.scalar_result) begin
      check(vdone.result == expected.result && !vdone.fault, $sformatf(
            "scalar result of %08x: dut %08x model %08x", v.insn, vdone.result, expected.result));
    end else begin
      check(
          vdone.fault == expected.fault &&
            (!expected.fault || (vdone.index == expected.index && vdone.cause == expected.cause &&
                                 vdone.tval == expected.tval)),
          $sformatf(
          "completion of %08x: dut fault %0d index %0d cause %0d tval %08x, model %0d %0d %0d %08x",
          v.insn,
          vdone.fault,
          vdone.index,
          vdone.cause,
          vdone.tval,
          expected.fault,
          expected.index,
          expected.cause,
          expected.tval
          ));
    end
    last_result = vdone.result;
  endfunction

  // Driver, standing in for the core's issue queue. Inputs change at the
  // falling edge and are taken at the rising edge.
  initial begin
    vq_valid = 1'b0;
    vq = '0;
    forever begin
      tb_entry entry;
      @(negedge clk);
      driver_busy = 1'b0;
      if (entries.size() == 0) continue;
      entry = entries.pop_front();
      driver_busy = 1'b1;

      if (entry.kind == K_INSN || entry.kind == K_RESET) begin
        vdone_t expected;
        int waited;
        if (entry.kind == K_RESET) begin
          rst_n = 1'b0;
          vq_valid = 1'b0;
          repeat (3) @(negedge clk);
          check(!vq_ready && tcdm_req_valid == '0 && !ni_req_valid,
                "no transfer accepted in reset");
          sync_from_dut();
          memory_instructions = 0;
          retired = 0;
          rst_n = 1'b1;
          vq = entry.v;
          vq_valid = 1'b1;
          #1 check(vq_ready, "issue queue ready in the first cycle after reset");
        end
        vq = entry.v;
        vq_valid = 1'b1;
        while (!vq_ready) @(negedge clk);
        @(posedge clk);
        vq_valid <= 1'b0;
        expected = model.execute(entry.v);
        if ($test$plusargs("trace")) begin
          $display("%0t issue %08x vl %0d vstart %0d sew %0d lmul %0d rs1 %08x rs2 %08x serial %0d",
                   $time, entry.v.insn, entry.v.vl, entry.v.vstart, entry.v.vtype.vsew,
                   entry.v.vtype.vlmul, entry.v.rs1, entry.v.rs2, entry.v.serial);
        end
        if (entry.v.insn[6:0] inside {7'h07, 7'h27}) memory_instructions++;
        if (entry.v.serial || entry.v.scalar_result) begin
          waited = 0;
          @(negedge clk);
          while (!vdone_valid && waited < 20000) begin
            @(negedge clk);
            waited++;
          end
          if (!vdone_valid) check(0, $sformatf("no completion for %08x", entry.v.insn));
          else check_done(entry.v, expected);
        end
      end else begin
        int waited;
        waited = 0;
        while (!idle && waited < 50000) begin
          @(negedge clk);
          waited++;
        end
        check(idle, $sformatf("unit goes idle before %s", entry.name));
        repeat (2) @(negedge clk);
        if (entry.kind == K_CHECK) begin
          compare_vrf(entry.name);
          compare_memory(entry.name);
          check(retired == memory_instructions, $sformatf(
                "memory retirements after %s: %0d of %0d", entry.name, retired, memory_instructions
                ));
        end else if (entry.kind == K_TABLE) begin
          foreach (entry.values[slot]) begin
            bit [31:0] addr;
            bit [31:0] word;
            addr = entry.addr + slot * entry.width;
            model.write_byte_memory(addr, entry.width, entry.values[slot]);
            word = dut_memory.exists(addr >> 2) ? dut_memory[addr>>2] : 0;
            for (int part = 0; part < entry.width; part++) begin
              word[8*(addr%4+part)+:8] = entry.values[slot][8*part+:8];
            end
            dut_memory[addr>>2] = word;
          end
        end else begin
          pmp_cfg   = entry.cfg;
          pmp_addr  = entry.pmp;
          priv_user = entry.user;
          for (int index = 0; index < 4; index++) begin
            model.pmp_cfg[index]  = pmp_cfg[index];
            model.pmp_addr[index] = pmp_addr[index];
          end
          model.priv_user = priv_user;
        end
      end
    end
  end

  `include "vector_sequences.svh"
  `include "vector_fp_cases.svh"
  `include "vector_vlsu_cases.svh"
  `include "vector_fp_reduce_cases.svh"

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new(LANES);
    model.cluster_id = CLUSTER_ID;
    model.tcdm_bytes = TCDM_BYTES;
    model.l2_bytes = L2_BYTES;
    model.error_base = ERROR_BASE;
    model.error_size = ERROR_SIZE;
    pmp_cfg = '0;
    pmp_addr = '0;
    priv_user = 1'b0;
    for (int index = 0; index < 4; index++) begin
      model.pmp_cfg[index]  = 0;
      model.pmp_addr[index] = 0;
    end
    model.priv_user = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    sync_from_dut();
    fill_memory(LOCAL_BASE, 32'h4000);
    fill_memory(REMOTE_BASE, 32'h1000);
    fill_memory(L2_WINDOW, 32'h1000);
    fill_memory(DRAM_WINDOW, 32'h1000);
    run_all();
    check(trace_errors == 0, $sformatf(
          "store trace matches the accepted stores (%0d errors)", trace_errors));
    if (!$test$plusargs("op=") && !$test$plusargs("restart") &&
        !$test$plusargs("short_load_run") && !$test$plusargs("fp_reduce")) begin
      check(trace_records > 0, "store trace has records");
    end
    $display("vector: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "vector: failures");
    $finish;
  end

  // A full run takes about 30,000 cycles, so 200,000 cycles means a hang
  initial begin
    #2us;
    $display("vector: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog time-out");
  end

endmodule
