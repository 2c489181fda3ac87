// Scalar core testbench: fetch, data, posted-store and vector-queue models
//
// The program image is loaded into the DRAM model at 0x8000_0000. A store to
// the test mailbox (0x9000_0000) ends the run with code = value >> 1. Test
// controls sit in the peripheral window at 0x1F00_F000, see tb_core.md.
module tb_core;

  import fm_pkg::*;

  // Memory map of the models
  localparam logic [31:0] DRAM_WORDS = 32'h0008_0000;
  localparam logic [31:0] TCDM_WORDS = 32'h0000_8000;
  localparam int CLUSTERS = 4;
  localparam logic [31:0] L2_WORDS = 32'h0002_0000;
  localparam logic [31:0] MAILBOX = 32'h9000_0000;
  localparam logic [31:0] CONTROL_BASE = 32'h1F00_F000;
  localparam logic [31:0] ERROR_BASE = 32'h1F00_E000;
  localparam logic [31:0] WAIT_ADDR = 32'h1F00_001C;

  // Test controls
  localparam logic [11:0] CTRL_IRQ_AT = 12'h000;
  localparam logic [11:0] CTRL_POSTED_FAIL = 12'h004;
  localparam logic [11:0] CTRL_VDONE_FAULT = 12'h008;
  localparam logic [11:0] CTRL_VDONE_TVAL = 12'h00C;
  localparam logic [11:0] CTRL_VDONE_RESULT = 12'h010;
  localparam logic [11:0] CTRL_HALT_AT = 12'h014;
  localparam logic [11:0] CTRL_VMEM_DELAY = 12'h018;
  localparam logic [11:0] CTRL_WAIT_DELAY = 12'h01C;
  localparam logic [11:0] CTRL_CYCLE = 12'h020;
  localparam logic [11:0] CTRL_DEBUG_VALUE = 12'h024;
  localparam logic [11:0] CTRL_PORT_HOLD = 12'h028;
  localparam logic [11:0] CTRL_TRACE_HOLD = 12'h02C;
  localparam logic [11:0] CTRL_VECTOR_BUSY = 12'h030;
  localparam logic [11:0] CTRL_REMOTE_LATENCY = 12'h034;
  localparam int unsigned STORE_HOLD_MAX = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Run options
  string image;
  string log_name;
  string vcd_name;
  int unsigned seed;
  int unsigned max_cycles;
  int unsigned fetch_miss_percent;
  int unsigned fetch_stall_percent;
  int unsigned data_stall_percent;
  int unsigned vq_stall_percent;
  int unsigned local_delay_percent;
  int unsigned store_hold_percent;
  int unsigned reset_at;
  int unsigned trace_hold_cycles;
  int unsigned min_parked_done;
  int unsigned min_parked_entry;
  int unsigned min_arrive_done;
  int unsigned min_arrive_entry;
  int unsigned cycle;
  int log_file;
  int simple_file;

  // DUT ports
  logic fetch_enable;
  logic fetch_valid;
  logic [31:0] fetch_addr;
  logic fetch_ready;
  logic fetch_rsp_valid;
  logic [31:0] fetch_rsp_data;
  logic fetch_rsp_err;
  logic fetch_kill;
  logic fence_i;
  logic dmem_valid;
  dmem_req_t dmem_req;
  logic dmem_ready;
  logic dmem_ready_random;
  logic dmem_rsp_valid;
  dmem_rsp_t dmem_rsp;
  logic dmem_cancel;
  logic posted_ack;
  logic posted_err;
  logic irq;
  logic vq_valid;
  vinsn_t vq;
  logic vq_ready;
  logic vdone_valid;
  vdone_t vdone;
  logic vmem_retire;
  logic vec_idle;
  logic scalar_store_pending;
  logic [3:0][7:0] pmp_cfg;
  logic [3:0][31:0] pmp_addr;
  logic priv_user;
  logic debug_halt_req;
  logic debug_resume_req;
  logic debug_halted;
  logic dbg_reg_valid;
  logic dbg_reg_write;
  logic [15:0] dbg_reg_num;
  logic [31:0] dbg_reg_wdata;
  logic dbg_reg_done;
  logic [31:0] dbg_reg_rdata;
  logic dbg_reg_err;
  logic sleeping;
  logic busy;
  commit_trace_t trace_commit;
  store_trace_t trace_store;

  fm_core u_core (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_hart_id             (32'd0),
      .i_cluster_id          (2'd0),
      .i_core_id             (2'd0),
      .i_boot_addr           (32'h8000_0000),
      .i_fetch_enable        (fetch_enable),
      .o_fetch_valid         (fetch_valid),
      .o_fetch_addr          (fetch_addr),
      .i_fetch_ready         (fetch_ready),
      .i_fetch_rsp_valid     (fetch_rsp_valid),
      .i_fetch_rsp_data      (fetch_rsp_data),
      .i_fetch_rsp_err       (fetch_rsp_err),
      .o_fetch_kill          (fetch_kill),
      .o_fence_i             (fence_i),
      .o_dmem_valid          (dmem_valid),
      .o_dmem_req            (dmem_req),
      .i_dmem_ready          (dmem_ready),
      .i_dmem_rsp_valid      (dmem_rsp_valid),
      .i_dmem_rsp            (dmem_rsp),
      .o_dmem_cancel         (dmem_cancel),
      .i_posted_ack          (posted_ack),
      .i_posted_err          (posted_err),
      .i_irq                 (irq),
      .o_vq_valid            (vq_valid),
      .o_vq                  (vq),
      .i_vq_ready            (vq_ready),
      .i_vdone_valid         (vdone_valid),
      .i_vdone               (vdone),
      .i_vmem_retire         (vmem_retire),
      .i_vec_idle            (vec_idle),
      .o_scalar_store_pending(scalar_store_pending),
      .o_pmp_cfg             (pmp_cfg),
      .o_pmp_addr            (pmp_addr),
      .o_priv_user           (priv_user),
      .i_debug_halt_req      (debug_halt_req),
      .i_debug_resume_req    (debug_resume_req),
      .o_debug_halted        (debug_halted),
      .i_dbg_reg_valid       (dbg_reg_valid),
      .i_dbg_reg_write       (dbg_reg_write),
      .i_dbg_reg_num         (dbg_reg_num),
      .i_dbg_reg_wdata       (dbg_reg_wdata),
      .o_dbg_reg_done        (dbg_reg_done),
      .o_dbg_reg_rdata       (dbg_reg_rdata),
      .o_dbg_reg_err         (dbg_reg_err),
      .i_perf_icache_miss    (1'b0),
      .i_perf_l0_miss        (fetch_valid && fetch_ready && fetch_miss_next),
      .o_sleeping            (sleeping),
      .o_busy                (busy),
      .o_trace_commit        (trace_commit),
      .o_trace_store         (trace_store)
  );

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------

  logic [31:0] dram[DRAM_WORDS];
  logic [31:0] tcdm[CLUSTERS * TCDM_WORDS];
  logic [31:0] l2[L2_WORDS];

  function automatic logic is_tcdm(logic [31:0] address);
    return address[31:28] == 4'h1 && address[27:24] < 4'(CLUSTERS) && address[23:0] < TCDM_WORDS * 4;
  endfunction

  function automatic int tcdm_index(logic [31:0] address);
    return int'(address[25:24]) * TCDM_WORDS + int'(address[23:2]);
  endfunction

  // DRAM wraps around the model's array, except for the error window
  logic [31:0] error_base;
  logic [31:0] error_size;

  function automatic logic mapped(logic [31:0] address);
    if (address[31]) return !(address >= error_base && address - error_base < error_size);
    return is_tcdm(address) || (address >= 32'h1C00_0000 && address < 32'h1C00_0000 + L2_WORDS * 4);
  endfunction

  function automatic logic [31:0] read_word(logic [31:0] address);
    if (address[31]) return dram[address[20:2]];
    if (is_tcdm(address)) return tcdm[tcdm_index(address)];
    return l2[(address-32'h1C00_0000)>>2];
  endfunction

  task automatic write_word(logic [31:0] address, logic [31:0] data, logic [3:0] be);
    logic [31:0] old;
    logic [31:0] merged;
    old = read_word(address);
    for (int lane = 0; lane < 4; lane++)
      merged[8*lane+:8] = be[lane] ? data[8*lane+:8] : old[8*lane+:8];
    if (address[31]) dram[address[20:2]] = merged;
    else if (is_tcdm(address)) tcdm[tcdm_index(address)] = merged;
    else l2[(address-32'h1C00_0000)>>2] = merged;
  endtask

  task automatic load_image();
    for (int word = 0; word < DRAM_WORDS; word++) dram[word] = 32'h0000_0000;
    for (int word = 0; word < CLUSTERS * TCDM_WORDS; word++) tcdm[word] = 32'h0000_0000;
    $readmemh(image, dram);
  endtask

  // ---------------------------------------------------------------------------
  // Fetch model: one word per request, in order, with random miss delays
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [31:0] addr;
    int unsigned due;
  } fetch_entry_t;

  fetch_entry_t fetch_queue[$];
  logic fetch_miss_next;
  int unsigned fetch_last_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_queue.delete();
      fetch_ready <= 1'b0;
      fetch_rsp_valid <= 1'b0;
      fetch_miss_next <= 1'b0;
      fetch_last_due = 0;
    end else begin
      // A kill drops every request accepted before this cycle
      if (fetch_kill) fetch_queue.delete();
      if (fetch_valid && fetch_ready) begin
        int unsigned due;
        due = cycle + 1 + (fetch_miss_next ? 2 + $urandom_range(8) : 0);
        if (fetch_queue.size() != 0 && due <= fetch_last_due) due = fetch_last_due + 1;
        fetch_queue.push_back('{addr: fetch_addr, due: due});
        fetch_last_due = due;
      end
      fetch_miss_next <= ($urandom_range(99) < fetch_miss_percent);
      fetch_ready <= ($urandom_range(99) >= fetch_stall_percent);

      // Responses are decided before the kill of the next cycle is seen
      fetch_rsp_valid <= 1'b0;
      if (fetch_queue.size() != 0 && fetch_queue[0].due <= cycle + 1) begin
        fetch_entry_t entry;
        entry = fetch_queue.pop_front();
        fetch_rsp_valid <= 1'b1;
        fetch_rsp_err   <= !mapped(entry.addr);
        fetch_rsp_data  <= mapped(entry.addr) ? read_word(entry.addr) : $urandom();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Data model: shared-memory timing for local accesses, in-order responses
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned due;
    logic [31:0] rdata;
    logic err;
    logic wait_load;
  } data_entry_t;

  typedef struct {
    int unsigned due;
    logic err;
  } ack_t;

  data_entry_t data_queue[$];
  int unsigned data_last_due;
  ack_t posted_acks[$];
  logic posted_fail_next;
  logic [EVT_W-1:0] event_status;
  logic [EVT_W-1:0] event_mask;
  logic [EVT_W-1:0] event_irq_mask;
  logic control_irq;
  int unsigned retired;
  int unsigned irq_bit;
  int unsigned irq_step;
  int unsigned irq_level;
  logic [31:0] reservation;
  logic reservation_valid;

  // Controls written by the program
  int unsigned irq_at;
  int unsigned halt_at;
  logic [31:0] vdone_fault_config;
  logic [31:0] vdone_tval_config;
  logic [31:0] vdone_result_config;
  int unsigned vmem_delay;
  int unsigned wait_delay;
  logic [31:0] debug_value;
  int unsigned port_hold_armed;
  int unsigned vector_busy;
  int unsigned remote_latency;
  logic [31:0] exit_value;
  logic exit_seen;

  // Port holds. A request that is new at the port is held for as many cycles
  // as the program armed, or a store for one to STORE_HOLD_MAX cycles at
  // random, on top of the random ready stalls.
  logic port_new_r;
  int unsigned hold_left_r;
  int unsigned store_hold_draw_r;
  int unsigned new_hold;

  always @* begin
    new_hold = 0;
    if (port_new_r && dmem_valid) begin
      if (port_hold_armed != 0) new_hold = port_hold_armed;
      else if (dmem_req.we && dmem_req.amo == AMO_NONE) new_hold = store_hold_draw_r;
    end
  end

  assign dmem_ready = dmem_ready_random && hold_left_r == 0 && new_hold == 0;

  function automatic logic [31:0] amo_result(amo_e op, logic [31:0] old, logic [31:0] operand);
    unique case (op)
      AMO_SWAP: return operand;
      AMO_ADD:  return old + operand;
      AMO_XOR:  return old ^ operand;
      AMO_AND:  return old & operand;
      AMO_OR:   return old | operand;
      AMO_MIN:  return ($signed(old) < $signed(operand)) ? old : operand;
      AMO_MAX:  return ($signed(old) > $signed(operand)) ? old : operand;
      AMO_MINU: return (old < operand) ? old : operand;
      AMO_MAXU: return (old > operand) ? old : operand;
      default:  return old;
    endcase
  endfunction

  task automatic control_write(logic [11:0] offset, logic [31:0] value);
    unique case (offset)
      CTRL_IRQ_AT: begin
        irq_at = (value == 0) ? 0 : cycle + value;
        if (value == 0) control_irq = 1'b0;
      end
      CTRL_POSTED_FAIL: posted_fail_next = value[0];
      CTRL_VDONE_FAULT: vdone_fault_config = value;
      CTRL_VDONE_TVAL: vdone_tval_config = value;
      CTRL_VDONE_RESULT: vdone_result_config = value;
      CTRL_HALT_AT: halt_at = cycle + value;
      CTRL_VMEM_DELAY: vmem_delay = value;
      CTRL_WAIT_DELAY: wait_delay = value;
      CTRL_DEBUG_VALUE: debug_value = value;
      CTRL_PORT_HOLD: port_hold_armed = value;
      CTRL_VECTOR_BUSY: vector_busy = value;
      CTRL_REMOTE_LATENCY: remote_latency = value;
      default: ;
    endcase
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      data_queue.delete();
      posted_acks.delete();
      dmem_ready_random <= 1'b0;
      dmem_rsp_valid <= 1'b0;
      posted_ack <= 1'b0;
      posted_err <= 1'b0;
      irq <= 1'b0;
      control_irq = 1'b0;
      event_status = '0;
      event_mask = '0;
      event_irq_mask = '0;
      data_last_due = 0;
      posted_fail_next = 1'b0;
      reservation_valid = 1'b0;
      irq_at = 0;
      halt_at = 0;
      vdone_fault_config = '0;
      vdone_tval_config = '0;
      vdone_result_config = '0;
      vmem_delay = 0;
      wait_delay = 0;
      debug_value = '0;
      port_hold_armed = 0;
      vector_busy = 0;
      remote_latency = 0;
      port_new_r <= 1'b1;
      hold_left_r <= 0;
      store_hold_draw_r <= 0;
      exit_seen = 1'b0;
    end else begin
      // Port holds, decided before this cycle's control writes
      port_new_r <= !dmem_valid || dmem_ready;
      if (port_new_r && dmem_valid) begin
        if (port_hold_armed != 0) begin
          port_hold_armed = 0;
        end else if (dmem_req.we && dmem_req.amo == AMO_NONE) begin
          store_hold_draw_r <= ($urandom_range(99) < store_hold_percent) ?
              1 + $urandom_range(STORE_HOLD_MAX - 1) : 0;
        end
      end
      if (new_hold != 0) hold_left_r <= new_hold - 1;
      else if (hold_left_r != 0) hold_left_r <= hold_left_r - 1;

      // Request
      if (dmem_valid && dmem_ready) begin
        data_entry_t entry;
        logic [31:0] address;
        logic local_access;
        logic posted;
        address = dmem_req.addr;
        entry.rdata = '0;
        entry.err = 1'b0;
        entry.wait_load = 1'b0;
        local_access = is_tcdm(address) && address[25:24] == 2'd0;
        posted = dmem_req.we && dmem_req.amo == AMO_NONE && !local_access && address[31:16] != 16'h1F00;
        if (local_access) begin
          // The cluster answers in exactly two cycles, and the extra delay
          // only tests that the core does not depend on it
          entry.due = cycle + 2;
          if (local_delay_percent != 0 && $urandom_range(99) < local_delay_percent)
            entry.due += 1 + $urandom_range(5);
          entry.rdata = read_word(address);
          if (dmem_req.amo == AMO_LR) begin
            reservation = address;
            reservation_valid = 1'b1;
          end else if (dmem_req.amo == AMO_SC) begin
            entry.rdata = (reservation_valid && reservation == address) ? 32'd0 : 32'd1;
            if (entry.rdata == 0) write_word(address, dmem_req.wdata, 4'hF);
            reservation_valid = 1'b0;
          end else if (dmem_req.amo != AMO_NONE) begin
            write_word(address, amo_result(dmem_req.amo, entry.rdata, dmem_req.wdata), 4'hF);
            if (reservation == address) reservation_valid = 1'b0;
          end else if (dmem_req.we) begin
            write_word(address, dmem_req.wdata, dmem_req.be);
            if (reservation == address) reservation_valid = 1'b0;
          end
        end else if (posted) begin
          ack_t ack;
          entry.due = cycle + 1;
          ack.due   = cycle + 3 + $urandom_range(20);
          ack.err   = 1'b0;
          if (address == MAILBOX) begin
            exit_value = dmem_req.wdata;
            exit_seen  = 1'b1;
          end else if (posted_fail_next || !mapped(address)) begin
            posted_fail_next = 1'b0;
            ack.err = 1'b1;
          end else begin
            write_word(address, dmem_req.wdata, dmem_req.be);
          end
          posted_acks.push_back(ack);
        end else if (address[31:16] == 16'h1F00) begin
          entry.due = cycle + 2 + $urandom_range(6);
          if (address[15:12] == 4'hF) begin
            if (dmem_req.we) control_write(address[11:0], dmem_req.wdata);
            else if (address[11:0] == CTRL_CYCLE) entry.rdata = cycle;
            else if (address[11:0] == CTRL_TRACE_HOLD) entry.rdata = trace_hold_cycles;
          end else if (address[15:12] == 4'hE) begin
            entry.err = 1'b1;
          end else if (address == WAIT_ADDR && !dmem_req.we) begin
            entry.wait_load = 1'b1;
            entry.rdata = 32'd1;
            entry.due = (wait_delay != 0) ? cycle + 2 + wait_delay : 32'hFFFF_FFFF;
          end else if (address[15:12] == 4'h0) begin
            // Event unit registers of core 0
            if (dmem_req.we) begin
              unique case (address[11:0])
                12'h010: event_mask = dmem_req.wdata[EVT_W-1:0];
                12'h014: event_status = event_status & ~dmem_req.wdata[EVT_W-1:0];
                12'h018: event_irq_mask = dmem_req.wdata[EVT_W-1:0];
                12'h020: if (dmem_req.wdata[0]) event_status[EVT_SOFTWARE] = 1'b1;
                default: ;
              endcase
            end else begin
              unique case (address[11:0])
                12'h010: entry.rdata = 32'(event_mask);
                12'h014: entry.rdata = 32'(event_status);
                12'h018: entry.rdata = 32'(event_irq_mask);
                default: entry.rdata = '0;
              endcase
            end
          end
        end else begin
          // Blocking load or AMO outside the local shared memory
          entry.due = (remote_latency != 0) ? cycle + remote_latency :
              cycle + 3 + $urandom_range(12);
          if (!mapped(address)) begin
            entry.err = 1'b1;
          end else begin
            entry.rdata = read_word(address);
            if (dmem_req.amo != AMO_NONE)
              write_word(address, amo_result(dmem_req.amo, entry.rdata, dmem_req.wdata), 4'hF);
          end
        end
        if (data_queue.size() != 0 && entry.due <= data_last_due) entry.due = data_last_due + 1;
        data_queue.push_back(entry);
        data_last_due = entry.due;
      end
      dmem_ready_random <= ($urandom_range(99) >= data_stall_percent);

      // Response, with wait loads cut short by a cancel
      dmem_rsp_valid <= 1'b0;
      dmem_rsp.cancelled <= 1'b0;
      if (data_queue.size() != 0) begin
        if (data_queue[0].wait_load && (event_status & event_mask) != 0) begin
          data_queue[0].due   = cycle + 1;
          data_queue[0].rdata = 32'(event_status & event_mask);
        end
        if (data_queue[0].wait_load && dmem_cancel && data_queue[0].due > cycle + 1) begin
          data_queue[0].due = cycle + 1;
          data_queue[0].err = 1'b0;
          data_queue[0].rdata = '0;
          data_queue[0].wait_load = 1'b0;
          dmem_rsp_valid <= 1'b1;
          dmem_rsp.cancelled <= 1'b1;
          dmem_rsp.rdata <= '0;
          dmem_rsp.err <= 1'b0;
          void'(data_queue.pop_front());
        end else if (data_queue[0].due <= cycle + 1) begin
          data_entry_t entry;
          entry = data_queue.pop_front();
          dmem_rsp_valid <= 1'b1;
          dmem_rsp.rdata <= entry.rdata;
          dmem_rsp.err   <= entry.err;
        end
      end

      // Posted-store acknowledges, an error flagged with its acknowledge
      posted_ack <= 1'b0;
      posted_err <= 1'b0;
      if (posted_acks.size() != 0 && posted_acks[0].due <= cycle + 1) begin
        posted_ack <= 1'b1;
        posted_err <= posted_acks[0].err;
        if (posted_acks[0].err) event_status[EVT_BUS_ERROR] = 1'b1;
        void'(posted_acks.pop_front());
      end

      if (irq_at != 0 && cycle + 1 >= irq_at) control_irq = 1'b1;

      // Interrupt events tied to the retired-instruction count
      // A hart that waits does not retire, so the step also elapses in cycles
      if (irq_step != 0 && (retired >= irq_step || cycle >= 4 * irq_step)) begin
        if (irq_bit == 16) begin
          if (irq_level != 0) posted_err <= 1'b1;
        end else begin
          control_irq = (irq_level != 0);
        end
        irq_step = 0;
      end
      irq <= control_irq || ((event_status & event_irq_mask) != 0);
    end
  end

  // ---------------------------------------------------------------------------
  // Vector queue stub
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned due;
    logic memory;
    logic done;
    vdone_t result;
  } vector_entry_t;

  vector_entry_t vector_queue[$];
  int unsigned vector_accepted;
  int unsigned vector_busy_left;

  function automatic int unsigned group_registers(vtype_t vtype);
    return vtype.vlmul[2] ? 1 : 1 << vtype.vlmul[1:0];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      vector_queue.delete();
      vq_ready <= 1'b0;
      vdone_valid <= 1'b0;
      vmem_retire <= 1'b0;
      vector_accepted  = 0;
      vector_busy_left = 0;
    end else begin
      if (vector_busy_left != 0) vector_busy_left--;
      if (vq_valid && vq_ready) begin
        vector_entry_t entry;
        logic [6:0] opcode;
        opcode = vq.insn[6:0];
        entry.memory = (opcode == OPC_LOADFP) || (opcode == OPC_STOREFP);
        entry.done = vq.serial || vq.scalar_result;
        entry.due = cycle + 2 + (entry.memory ? vmem_delay : 0);
        entry.result = '0;
        entry.result.result = vdone_result_config;
        // Unit-stride and strided accesses fault at their first misaligned or
        // unmapped element. Indexed ones only fault as configured.
        if (vq.serial && entry.memory && vq.insn[27:26] inside {2'b00, 2'b10}) begin
          int unsigned size;
          int unsigned count;
          logic [31:0] stride;
          logic store;
          store = (opcode == OPC_STOREFP);
          size  = (vq.insn[14:12] == 3'b101) ? 2 : (vq.insn[14:12] == 3'b110) ? 4 : 1;
          count = vq.vl;
          if (vq.insn[27:26] == 2'b00 && vq.insn[24:20] == 5'h0B) count = (vq.vl + 7) / 8;
          stride = (vq.insn[27:26] == 2'b10) ? vq.rs2 : size;
          for (int unsigned element = vq.vstart; element < count; element++) begin
            logic [31:0] address;
            address = vq.rs1 + element * stride;
            if (address % size != 0 || !mapped(address)) begin
              entry.result.fault = 1'b1;
              entry.result.cause = (address % size != 0) ? (store ? 4'd6 : 4'd4) : (store ? 4'd7 : 4'd5);
              entry.result.index = VSTART_W'(element);
              entry.result.tval = address;
              break;
            end
          end
        end
        if (vq.serial && vdone_fault_config[31]) begin
          entry.result.fault = 1'b1;
          entry.result.cause = vdone_fault_config[27:24];
          entry.result.index = VSTART_W'(vdone_fault_config[7:0]);
          entry.result.tval  = vdone_tval_config;
          vdone_fault_config = '0;
        end
        if (vector_queue.size() != 0 && entry.due <= vector_queue[$].due)
          entry.due = vector_queue[$].due + 1;
        vector_queue.push_back(entry);
        vector_accepted++;
        vector_busy_left = vector_busy * group_registers(vq.vtype);
      end
      vq_ready <= ($urandom_range(99) >= vq_stall_percent) && vector_busy_left == 0;

      vdone_valid <= 1'b0;
      vmem_retire <= 1'b0;
      if (vector_queue.size() != 0 && vector_queue[0].due <= cycle + 1) begin
        vector_entry_t entry;
        entry = vector_queue.pop_front();
        vdone_valid <= entry.done;
        vdone <= entry.result;
        vmem_retire <= entry.memory;
      end
    end
  end

  assign vec_idle = (vector_queue.size() == 0);

  // ---------------------------------------------------------------------------
  // Blocking responses that meet an older vector instruction in write-back
  // ---------------------------------------------------------------------------

  // A blocking access can be issued from the memory stage while an older
  // vector instruction waits in write-back, for its completion or for a
  // queue entry. We count the cycles in which that instruction leaves
  // write-back while the response is parked or arriving, so that a program
  // can ask for them with plusargs.
  int unsigned parked_done;
  int unsigned parked_entry;
  int unsigned arrive_done;
  int unsigned arrive_entry;
  logic older_vector_fire;

  assign older_vector_fire = u_core.wb_fire && u_core.wb_r.ctrl.op == fm_core_pkg::OP_VECTOR &&
                             !u_core.u_memory.wb_waits_blocking;

  always @(posedge clk) begin
    if (!rst_n) begin
      parked_done  <= 0;
      parked_entry <= 0;
      arrive_done  <= 0;
      arrive_entry <= 0;
    end else if (older_vector_fire) begin
      if (u_core.u_memory.parked_valid_r) begin
        if (vdone_valid) parked_done <= parked_done + 1;
        if (u_core.vq_push) parked_entry <= parked_entry + 1;
      end
      if (u_core.u_memory.blocking_rsp_valid) begin
        if (vdone_valid) arrive_done <= arrive_done + 1;
        if (u_core.vq_push) arrive_entry <= arrive_entry + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Debug sequence: halt, read and write registers, single step, resume
  // ---------------------------------------------------------------------------

  int debug_errors;

  task automatic debug_access(input logic write, input logic [15:0] number,
                              input logic [31:0] wdata, output logic [31:0] rdata,
                              output logic err);
    @(posedge clk);
    dbg_reg_valid <= 1'b1;
    dbg_reg_write <= write;
    dbg_reg_num   <= number;
    dbg_reg_wdata <= wdata;
    @(posedge clk);
    dbg_reg_valid <= 1'b0;
    do @(posedge clk); while (!dbg_reg_done);
    rdata = dbg_reg_rdata;
    err   = dbg_reg_err;
  endtask

  task automatic debug_expect(logic [15:0] number, logic [31:0] mask, logic [31:0] expected,
                              string what);
    logic [31:0] value;
    logic err;
    debug_access(1'b0, number, '0, value, err);
    if (err || (value & mask) != expected) begin
      $display("tb_core: debug %s read 0x%08x (err %0d), expected 0x%08x", what, value, err,
               expected);
      debug_errors++;
    end
  endtask

  task automatic debug_sequence();
    logic [31:0] value;
    logic [31:0] dpc;
    logic err;

    // Halted by request: a0 holds the value the program announced
    debug_expect(16'h07B0, 32'h0000_01C0, {23'b0, 3'd3, 6'b0}, "dcsr cause");
    debug_expect(16'h100A, '1, debug_value, "a0");
    debug_access(1'b0, 16'h07B1, '0, dpc, err);
    debug_access(1'b1, 16'h100C, 32'h5A5A_0000 | debug_value[15:0], value, err);
    debug_access(1'b0, 16'h0F14, '0, value, err);
    if (err || value != 0) debug_errors++;
    debug_access(1'b0, 16'h2000, '0, value, err);
    if (!err) begin
      $display("tb_core: debug access to an unknown register did not fail");
      debug_errors++;
    end

    // One step, then run on
    debug_access(1'b0, 16'h07B0, '0, value, err);
    debug_access(1'b1, 16'h07B0, value | 32'h4, value, err);
    @(posedge clk);
    debug_resume_req <= 1'b1;
    @(posedge clk);
    debug_resume_req <= 1'b0;
    do @(posedge clk); while (!debug_halted);
    debug_expect(16'h07B0, 32'h0000_01C0, {23'b0, 3'd4, 6'b0}, "dcsr cause after step");
    debug_access(1'b0, 16'h07B1, '0, value, err);
    if (value == dpc) begin
      $display("tb_core: single step did not move dpc from 0x%08x", dpc);
      debug_errors++;
    end
    debug_access(1'b0, 16'h07B0, '0, value, err);
    debug_access(1'b1, 16'h07B0, value & ~32'h4, value, err);
    @(posedge clk);
    debug_resume_req <= 1'b1;
    @(posedge clk);
    debug_resume_req <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      debug_halt_req <= 1'b0;
    end else if (halt_at != 0 && cycle >= halt_at) begin
      debug_halt_req <= 1'b1;
      if (debug_halted) begin
        halt_at = 0;
        debug_halt_req <= 1'b0;
        fork
          debug_sequence();
        join_none
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit log from the trace ports
  // ---------------------------------------------------------------------------

  // Privilege and mtval are not part of the trace, so we take them from
  // inside the core when write-back hands over a record.
  typedef struct {
    logic [1:0]  priv;
    logic [31:0] tval;
  } side_t;

  side_t side_queue[$];
  store_trace_t store_queue[$];
  int trace_errors;

  function automatic string hex(logic [31:0] value, int digits);
    string text;
    unique case (digits)
      2: text = $sformatf("%02x", value[7:0]);
      4: text = $sformatf("%04x", value[15:0]);
      default: text = $sformatf("%08x", value);
    endcase
    return text;
  endfunction

  function automatic logic is_store(logic [31:0] insn);
    if (insn[1:0] == 2'b11) return insn[6:0] == 7'b010_0011;
    return insn[15:13] == 3'b110 && insn[1:0] != 2'b01;
  endfunction

  // Store text in the reference format: the address and the unshifted data
  function automatic string store_text(store_trace_t store);
    int size;
    size = $countones(store.be);
    return $sformatf(" mem 0x%08x 0x%s", store.addr, hex(store.data, 2 * size));
  endfunction

  task automatic log_commit(commit_trace_t commit);
    side_t side;
    string text;
    string simple;
    int digits;
    if (side_queue.size() == 0) begin
      $display("tb_core: trace record at pc 0x%08x without a write-back commit", commit.pc);
      trace_errors++;
      return;
    end
    side = side_queue.pop_front();
    if (commit.irq) begin
      $fdisplay(log_file, "0 %0d 0x%08x interrupt 0x%08x", side.priv, commit.pc, commit.cause);
      return;
    end
    digits = (commit.insn[1:0] == 2'b11 || commit.trap && commit.cause == 32'd1) ? 8 : 4;
    if (digits == 4 && commit.insn[31:16] != 0) begin
      $display("tb_core: compressed instruction 0x%08x at 0x%08x has upper bits set", commit.insn,
               commit.pc);
      trace_errors++;
    end
    text   = $sformatf("0 %0d 0x%08x (0x%s)", side.priv, commit.pc, hex(commit.insn, digits));
    simple = $sformatf("%08x %08x", commit.pc, commit.insn);
    if (commit.trap) begin
      text = {text, $sformatf(" trap 0x%08x 0x%08x", commit.cause, side.tval)};
      // A peripheral store that failed has left the hart
      if (is_store(commit.insn) && store_queue.size() != 0) void'(store_queue.pop_front());
      $fdisplay(log_file, "%s", text);
      return;
    end
    if (commit.rd_we) begin
      text   = {text, $sformatf(" x%0d 0x%08x", commit.rd, commit.rd_value)};
      simple = {simple, $sformatf(" %0d %08x", commit.rd, commit.rd_value)};
    end else begin
      simple = {simple, " 0 00000000"};
    end
    if (is_store(commit.insn)) begin
      if (store_queue.size() == 0) begin
        $display("tb_core: store at 0x%08x missing from the store trace", commit.pc);
        trace_errors++;
      end else begin
        text = {text, store_text(store_queue.pop_front())};
      end
    end
    $fdisplay(log_file, "%s", text);
    $fdisplay(simple_file, "%s", simple);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_core.trace_hold) trace_hold_cycles++;
      if (u_core.trace_commit)
        side_queue.push_back('{priv: u_core.priv, tval: u_core.wb_trap_tval});
      if (trace_store.valid) store_queue.push_back(trace_store);
      if (trace_commit.valid) log_commit(trace_commit);
    end
  end

  // ---------------------------------------------------------------------------
  // Reset, run and checks
  // ---------------------------------------------------------------------------

  int   errors;
  logic first_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle   <= 0;
      retired <= 0;
    end else begin
      cycle <= cycle + 1;
      if (trace_commit.valid && !trace_commit.trap) retired <= retired + 1;
    end
  end

  // The first fetch goes out in the first cycle after reset
  always @(posedge clk) begin
    if (first_cycle && rst_n) begin
      if (!fetch_valid) begin
        $display("tb_core: no fetch request in the first cycle after reset");
        errors++;
      end
    end
  end

  // From the second reset cycle on, the boot fetch is already offered
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n && reset_seen && !(fetch_valid && fetch_addr == 32'h8000_0000 && !fetch_kill)) begin
      $display("tb_core: no boot fetch offered in a reset cycle at time %0t", $time);
      errors++;
    end
  end

  task automatic apply_reset();
    rst_n <= 1'b0;
    repeat (16) @(posedge clk);
    load_image();
    side_queue.delete();
    store_queue.delete();
    if (log_file != 0) $fclose(log_file);
    if (simple_file != 0) $fclose(simple_file);
    log_file = $fopen(log_name, "w");
    simple_file = $fopen({log_name, ".simple"}, "w");
    first_cycle <= 1'b1;
    rst_n <= 1'b1;
    @(posedge clk);
    first_cycle <= 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("image=%s", image)) $fatal(1, "tb_core: +image= is missing");
    if (!$value$plusargs("log=%s", log_name)) log_name = "commit.log";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("fetch_miss=%d", fetch_miss_percent)) fetch_miss_percent = 10;
    if (!$value$plusargs("fetch_stall=%d", fetch_stall_percent)) fetch_stall_percent = 10;
    if (!$value$plusargs("data_stall=%d", data_stall_percent)) data_stall_percent = 20;
    if (!$value$plusargs("vq_stall=%d", vq_stall_percent)) vq_stall_percent = 20;
    if (!$value$plusargs("local_delay=%d", local_delay_percent)) local_delay_percent = 0;
    if (!$value$plusargs("store_hold=%d", store_hold_percent)) store_hold_percent = 10;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("irq_bit=%d", irq_bit)) irq_bit = 0;
    if (!$value$plusargs("error_base=%h", error_base)) error_base = '0;
    if (!$value$plusargs("error_size=%h", error_size)) error_size = '0;
    if (!$value$plusargs("irq_step=%d", irq_step)) irq_step = 0;
    if (!$value$plusargs("irq_level=%d", irq_level)) irq_level = 0;
    if (!$value$plusargs("min_parked_done=%d", min_parked_done)) min_parked_done = 0;
    if (!$value$plusargs("min_parked_entry=%d", min_parked_entry)) min_parked_entry = 0;
    if (!$value$plusargs("min_arrive_done=%d", min_arrive_done)) min_arrive_done = 0;
    if (!$value$plusargs("min_arrive_entry=%d", min_arrive_entry)) min_arrive_entry = 0;
    void'($urandom(seed));
    if ($value$plusargs("vcd=%s", vcd_name)) begin
      $dumpfile(vcd_name);
      $dumpvars(0, tb_core);
    end

    errors = 0;
    debug_errors = 0;
    trace_errors = 0;
    trace_hold_cycles = 0;
    log_file = 0;
    simple_file = 0;
    first_cycle = 1'b0;
    fetch_enable = 1'b1;
    dbg_reg_valid = 1'b0;
    dbg_reg_write = 1'b0;
    dbg_reg_num = '0;
    dbg_reg_wdata = '0;
    debug_resume_req = 1'b0;

    apply_reset();
    if (reset_at != 0) begin
      wait (cycle == reset_at);
      $display("tb_core: reset at cycle %0d", cycle);
      apply_reset();
    end

    wait (exit_seen || cycle >= max_cycles);
    repeat (8) @(posedge clk);
    $fclose(log_file);
    $fclose(simple_file);
    if (!exit_seen) begin
      $display("tb_core: watchdog after %0d cycles", cycle);
      errors++;
    end else if (exit_value[31:1] != 0) begin
      $display("tb_core: program failed with code 0x%0x", exit_value[31:1]);
      errors++;
    end
    if (exit_seen && store_queue.size() != 0) begin
      $display("tb_core: %0d traced stores without a commit", store_queue.size());
      errors++;
    end
    $display(
        "tb_core: blocking responses at an older vector write-back: parked %0d/%0d, arriving %0d/%0d",
        parked_done, parked_entry, arrive_done, arrive_entry);
    if (parked_done < min_parked_done || parked_entry < min_parked_entry ||
        arrive_done < min_arrive_done || arrive_entry < min_arrive_entry) begin
      $display("tb_core: fewer than the %0d/%0d parked and %0d/%0d arriving responses asked for",
               min_parked_done, min_parked_entry, min_arrive_done, min_arrive_entry);
      errors++;
    end
    errors += debug_errors + trace_errors;
    if (errors == 0)
      $display(
          "tb_core: PASS after %0d cycles, %0d vector instructions, %0d trace hold cycles",
          cycle,
          vector_accepted,
          trace_hold_cycles
      );
    else $display("tb_core: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
