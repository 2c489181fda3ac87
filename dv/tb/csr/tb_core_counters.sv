// Performance counters, mcountinhibit and mcounteren of the core CSR unit against a counter model
module tb_core_counters;
  import fm_pkg::*;
  import fm_core_pkg::*;

  localparam logic [11:0] CSR_MSTATUS = 12'h300;
  localparam logic [11:0] CSR_MCOUNTEREN = 12'h306;
  localparam logic [11:0] CSR_MCOUNTINHIBIT = 12'h320;
  localparam logic [11:0] CSR_MCYCLE = 12'hB00;
  localparam logic [11:0] CSR_MINSTRET = 12'hB02;
  localparam logic [11:0] CSR_MHPMCOUNTER3 = 12'hB03;
  localparam logic [11:0] CSR_MCYCLEH = 12'hB80;
  localparam logic [11:0] CSR_MINSTRETH = 12'hB82;
  localparam logic [11:0] CSR_MHPMCOUNTER3H = 12'hB83;
  localparam logic [11:0] CSR_CYCLE = 12'hC00;
  localparam logic [11:0] CSR_INSTRET = 12'hC02;
  localparam logic [11:0] CSR_HPMCOUNTER3 = 12'hC03;
  localparam logic [11:0] CSR_CYCLEH = 12'hC80;
  localparam logic [11:0] CSR_INSTRETH = 12'hC82;
  localparam logic [11:0] CSR_HPMCOUNTER3H = 12'hC83;
  localparam logic [1:0] OP_WRITE = 2'b01;
  localparam logic [1:0] OP_SET = 2'b10;
  localparam int EVENTS = 6;
  localparam logic [31:0] COUNTER_BITS = 32'h1FD;
  localparam int CYCLES = 20000;

  logic clk;
  logic rst_n;

  // Access port
  logic access;
  logic [11:0] addr;
  logic [1:0] op;
  logic [31:0] operand;
  logic write;
  logic [31:0] rdata;
  logic illegal;
  logic write_effect;
  logic retire;
  logic [EVENTS-1:0] events;
  logic trap;
  logic mret;
  logic [1:0] priv;

  // Unused outputs
  logic [31:0] mtvec;
  logic [31:0] mepc;
  logic irq_pending;
  logic irq_enabled;
  logic [4:0] irq_cause;
  logic [VL_W-1:0] vl;
  vtype_t vtype;
  logic [VSTART_W-1:0] vstart;
  logic vector_enabled;
  logic [31:0] dpc;
  logic step;
  logic ebreak_debug;
  logic [1:0] data_priv;
  logic [3:0][7:0] pmp_cfg;
  logic [3:0][31:0] pmp_addr;

  fm_core_csr u_csr (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_hart_id       (32'd0),
      .i_access        (access),
      .i_debug_access  (1'b0),
      .i_addr          (addr),
      .i_op            (op),
      .i_operand       (operand),
      .i_write         (write),
      .o_rdata         (rdata),
      .o_illegal       (illegal),
      .o_write_effect  (write_effect),
      .i_trap          (trap),
      .i_trap_interrupt(1'b0),
      .i_trap_cause    (5'd2),
      .i_trap_tval     (32'd0),
      .i_trap_pc       (31'd0),
      .i_mret          (mret),
      .o_mtvec         (mtvec),
      .o_mepc          (mepc),
      .i_irq           (1'b0),
      .i_posted_err    (1'b0),
      .o_irq_pending   (irq_pending),
      .o_irq_enabled   (irq_enabled),
      .o_irq_cause     (irq_cause),
      .i_vset          (1'b0),
      .i_vset_vl       ('0),
      .i_vset_vtype    ('0),
      .i_vstart_write  (1'b0),
      .i_vstart        ('0),
      .i_vector_dirty  (1'b0),
      .o_vl            (vl),
      .o_vtype         (vtype),
      .o_vstart        (vstart),
      .o_vector_enabled(vector_enabled),
      .i_debug_enter   (1'b0),
      .i_debug_cause   (3'd0),
      .i_debug_pc      (31'd0),
      .i_debug_resume  (1'b0),
      .o_dpc           (dpc),
      .o_step          (step),
      .o_ebreak_debug  (ebreak_debug),
      .i_retire        (retire),
      .i_events        (events),
      .o_priv          (priv),
      .o_tw            (),
      .o_data_priv     (data_priv),
      .o_pmp_cfg       (pmp_cfg),
      .o_pmp_addr      (pmp_addr)
  );

  // Model
  logic [63:0] cycle_model;
  logic [63:0] instret_model;
  logic [31:0] event_model[EVENTS];
  logic [31:0] inhibit_model;
  logic [31:0] enable_model;
  int passed;
  int failed;
  int reported;
  int user_reads;
  logic user_mode;

  // The checks between two edges take up to 40 steps of 1, so the period is 200
  initial clk = 1'b0;
  always #100 clk = ~clk;

  task automatic check(string what, logic [63:0] got, logic [63:0] expected);
    if (got === expected) begin
      passed++;
    end else begin
      failed++;
      if (reported < 20) begin
        $display("FAIL %s: got %016h, expected %016h at %0t", what, got, expected, $time);
        reported++;
      end
    end
  endtask

  // Combinational read port, outside any access
  task automatic read_csr(logic [11:0] number, output logic [31:0] value);
    addr = number;
    #1;
    value = rdata;
  endtask

  // Counter number of a counter CSR: 0 mcycle, 2 minstret, 3 to 8 the events
  function automatic logic [63:0] model_value(int counter);
    unique case (counter)
      0: return cycle_model;
      2: return instret_model;
      default: return {32'd0, event_model[counter-3]};
    endcase
  endfunction

  task automatic check_counters(string phase);
    logic [31:0] low;
    logic [31:0] high;
    for (int counter = 0; counter <= 8; counter++) begin
      if (counter == 1) continue;
      read_csr(CSR_MCYCLE + 12'(counter), low);
      read_csr(CSR_MCYCLEH + 12'(counter), high);
      check($sformatf("%s machine counter %0d", phase, counter), {high, low}, model_value(counter));
      read_csr(CSR_CYCLE + 12'(counter), low);
      read_csr(CSR_CYCLEH + 12'(counter), high);
      check($sformatf("%s user counter %0d", phase, counter), {high, low}, model_value(counter));
    end
    read_csr(CSR_MCOUNTINHIBIT, low);
    check({phase, " mcountinhibit"}, 64'(low), 64'(inhibit_model));
    read_csr(CSR_MCOUNTEREN, low);
    check({phase, " mcounteren"}, 64'(low), 64'(enable_model));
  endtask

  // One cycle with an optional machine-mode CSR write, a retire and events.
  // The counters advance under the inhibit bits from before the write.
  task automatic step_cycle(logic do_write, logic [11:0] target, logic [31:0] value,
                            logic do_retire, logic [EVENTS-1:0] fired);
    logic [63:0] next_cycle;
    logic [63:0] next_instret;
    logic [31:0] next_event[EVENTS];
    access  = do_write;
    write   = do_write;
    op      = OP_WRITE;
    operand = value;
    addr    = do_write ? target : CSR_MCYCLE;
    retire  = do_retire;
    events  = fired;
    #1;
    if (do_write && illegal) begin
      failed++;
      $display("FAIL write to %03h flagged illegal at %0t", target, $time);
    end
    @(posedge clk);
    next_cycle   = cycle_model + 64'(!inhibit_model[0]);
    next_instret = instret_model + 64'(!inhibit_model[2] && do_retire);
    for (int e = 0; e < EVENTS; e++) begin
      next_event[e] = event_model[e] + 32'(!inhibit_model[3+e] && fired[e]);
    end
    if (do_write) begin
      if (target == CSR_MCYCLE) next_cycle[31:0] = value;
      if (target == CSR_MCYCLEH) next_cycle[63:32] = value;
      if (target == CSR_MINSTRET) next_instret[31:0] = value;
      if (target == CSR_MINSTRETH) next_instret[63:32] = value;
      if (target >= CSR_MHPMCOUNTER3 && target < CSR_MHPMCOUNTER3 + 12'(EVENTS)) begin
        next_event[target-CSR_MHPMCOUNTER3] = value;
      end
      if (target == CSR_MCOUNTINHIBIT) inhibit_model = value & COUNTER_BITS;
      if (target == CSR_MCOUNTEREN) enable_model = value & COUNTER_BITS;
    end
    cycle_model   = next_cycle;
    instret_model = next_instret;
    event_model   = next_event;
    #1;
    access = 1'b0;
    write  = 1'b0;
    retire = 1'b0;
    events = '0;
  endtask

  task automatic idle_cycle();
    step_cycle(1'b0, '0, '0, 1'b0, '0);
  endtask

  task automatic reset_unit(int cycles);
    rst_n = 1'b0;
    access = 1'b0;
    write = 1'b0;
    retire = 1'b0;
    events = '0;
    trap = 1'b0;
    mret = 1'b0;
    user_mode = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle_model = '0;
    instret_model = '0;
    event_model = '{default: '0};
    inhibit_model = '0;
    enable_model = '0;
  endtask

  // An MRET with mstatus.MPP cleared drops to user mode. The counters run on
  // through both cycles.
  task automatic enter_user();
    step_cycle(1'b1, CSR_MSTATUS, 32'd0, 1'b0, '0);
    mret = 1'b1;
    step_cycle(1'b0, '0, '0, 1'b1, '0);
    mret = 1'b0;
    user_mode = 1'b1;
    if (priv !== PRIV_U) begin
      failed++;
      $display("FAIL no user mode after MRET, priv %0d at %0t", priv, $time);
    end
  endtask

  task automatic leave_user();
    trap = 1'b1;
    step_cycle(1'b0, '0, '0, 1'b0, '0);
    trap = 1'b0;
    user_mode = 1'b0;
    if (priv !== PRIV_M) begin
      failed++;
      $display("FAIL no machine mode after a trap, priv %0d at %0t", priv, $time);
    end
  endtask

  // Every user counter read, low and high half. In user mode it traps when
  // its mcounteren bit is clear, and in machine mode never.
  task automatic user_reads_check(string phase);
    for (int counter = 0; counter <= 8; counter++) begin
      if (counter == 1) continue;
      for (int half = 0; half < 2; half++) begin
        logic [11:0] number;
        logic [63:0] expected;
        number   = (half != 0 ? CSR_CYCLEH : CSR_CYCLE) + 12'(counter);
        expected = model_value(counter);
        access   = 1'b1;
        write    = 1'b0;
        op       = OP_SET;
        operand  = '0;
        addr     = number;
        #1;
        check($sformatf("%s illegal flag of user read %03h", phase, number), 64'(illegal),
              64'(user_mode && !enable_model[counter]));
        if (!illegal) begin
          check($sformatf("%s user read %03h", phase, number), 64'(rdata),
                64'(half != 0 ? expected[63:32] : expected[31:0]));
        end
        user_reads += int'(user_mode);
        access = 1'b0;
        #1;
      end
    end
  endtask

  // Values that put the low half within a few steps of its wrap
  function automatic logic [31:0] near_wrap();
    unique case ($urandom_range(
        3
    ))
      0: return 32'hFFFF_FFFF - 32'($urandom_range(6));
      1: return 32'($urandom_range(3));
      2: return 32'hFFFF_FFFF;
      default: return $urandom;
    endcase
  endfunction

  function automatic logic [11:0] random_target();
    unique case ($urandom_range(
        6
    ))
      0: return CSR_MCYCLE;
      1: return CSR_MCYCLEH;
      2: return CSR_MINSTRET;
      3: return CSR_MINSTRETH;
      4: return CSR_MCOUNTINHIBIT;
      5: return CSR_MCOUNTEREN;
      default: return CSR_MHPMCOUNTER3 + 12'($urandom_range(EVENTS - 1));
    endcase
  endfunction

  initial begin
    int seed;
    passed = 0;
    failed = 0;
    reported = 0;
    user_reads = 0;
    op = OP_WRITE;
    operand = '0;
    addr = CSR_MCYCLE;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Reset values and the implemented bits
    reset_unit(3);
    check_counters("after reset");
    step_cycle(1'b1, CSR_MCOUNTINHIBIT, 32'hFFFF_FFFF, 1'b1, '1);
    step_cycle(1'b1, CSR_MCOUNTEREN, 32'hFFFF_FFFF, 1'b1, '1);
    check_counters("all ones written");
    step_cycle(1'b1, CSR_MCOUNTINHIBIT, 32'h0, 1'b1, '1);
    step_cycle(1'b1, CSR_MCOUNTEREN, 32'h0, 1'b1, '1);
    check_counters("zeros written");

    // Each event counter alone, then a wrap of each
    for (int e = 0; e < EVENTS; e++) begin
      repeat (3) step_cycle(1'b0, '0, '0, 1'b0, EVENTS'(1) << e);
      check_counters($sformatf("event %0d alone", e + 3));
    end
    for (int e = 0; e < EVENTS; e++) begin
      step_cycle(1'b1, CSR_MHPMCOUNTER3 + 12'(e), 32'hFFFF_FFFE, 1'b0, '1);
      repeat (3) begin
        step_cycle(1'b0, '0, '0, 1'b0, '1);
        check_counters($sformatf("event %0d wrap", e + 3));
      end
    end

    // Each inhibit bit alone
    for (int counter = 0; counter <= 8; counter++) begin
      if (counter == 1) continue;
      step_cycle(1'b1, CSR_MCOUNTINHIBIT, 32'd1 << counter, 1'b1, '1);
      repeat (3) begin
        step_cycle(1'b0, '0, '0, 1'b1, '1);
        check_counters($sformatf("inhibit bit %0d", counter));
      end
    end
    step_cycle(1'b1, CSR_MCOUNTINHIBIT, 32'h0, 1'b1, '1);

    // User reads with each mcounteren bit alone, then all and none
    for (int counter = 0; counter <= 9; counter++) begin
      if (counter == 1) continue;
      step_cycle(1'b1, CSR_MCOUNTEREN, counter == 9 ? 32'hFFFF_FFFF : 32'd1 << counter, 1'b1, '1);
      enter_user();
      user_reads_check($sformatf("mcounteren %08h", enable_model));
      repeat (2) step_cycle(1'b0, '0, '0, 1'b1, '1);
      user_reads_check($sformatf("mcounteren %08h later", enable_model));
      leave_user();
    end
    step_cycle(1'b1, CSR_MCOUNTEREN, 32'h0, 1'b1, '1);
    enter_user();
    user_reads_check("mcounteren clear");
    leave_user();
    user_reads_check("machine mode");

    // Random writes near the wrap, random events, retires and inhibits,
    // user-mode visits and resets
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if ($urandom_range(1999) == 0) begin
        reset_unit(1 + $urandom_range(3));
        check_counters("reset");
      end
      if ($urandom_range(199) == 0) begin
        enter_user();
        user_reads_check("random");
        leave_user();
      end
      if ($urandom_range(9) == 0) begin
        logic [11:0] target;
        logic [31:0] value;
        target = random_target();
        if (target == CSR_MCOUNTINHIBIT || target == CSR_MCOUNTEREN) begin
          value = $urandom_range(3) == 0 ? $urandom : 32'h0;
        end else begin
          value = near_wrap();
        end
        step_cycle(1'b1, target, value, 1'($urandom_range(1)), EVENTS'($urandom));
      end else begin
        step_cycle(1'b0, '0, '0, $urandom_range(3) != 0, EVENTS'($urandom));
      end
      check_counters("random");
    end

    if (user_reads == 0) begin
      failed++;
      $display("FAIL no user-mode read was checked");
    end
    $display("tb_core_counters: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Watchdog
  initial begin
    #(2 * CYCLES * 200);
    $display("tb_core_counters: watchdog expired");
    $display("tb_core_counters: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
