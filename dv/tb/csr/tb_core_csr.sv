// Counter testbench for the core CSR unit against a 64-bit counter model
module tb_core_csr;
  import fm_pkg::*;
  import fm_core_pkg::*;

  localparam logic [11:0] CSR_MCOUNTINHIBIT = 12'h320;
  localparam logic [11:0] CSR_MCYCLE = 12'hB00;
  localparam logic [11:0] CSR_MINSTRET = 12'hB02;
  localparam logic [11:0] CSR_MCYCLEH = 12'hB80;
  localparam logic [11:0] CSR_MINSTRETH = 12'hB82;
  localparam logic [11:0] CSR_CYCLE = 12'hC00;
  localparam logic [11:0] CSR_CYCLEH = 12'hC80;
  localparam logic [11:0] CSR_INSTRET = 12'hC02;
  localparam logic [11:0] CSR_INSTRETH = 12'hC82;
  localparam int CYCLES = 200000;

  logic clk;
  logic rst_n;

  // Access port
  logic access;
  logic debug_access;
  logic [11:0] addr;
  logic [1:0] op;
  logic [31:0] operand;
  logic write;
  logic [31:0] rdata;
  logic illegal;
  logic write_effect;
  logic retire;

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
  logic [1:0] priv;
  logic [1:0] data_priv;
  logic [3:0][7:0] pmp_cfg;
  logic [3:0][31:0] pmp_addr;

  fm_core_csr u_csr (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_hart_id       (32'd0),
      .i_access        (access),
      .i_debug_access  (debug_access),
      .i_addr          (addr),
      .i_op            (op),
      .i_operand       (operand),
      .i_write         (write),
      .o_rdata         (rdata),
      .o_illegal       (illegal),
      .o_write_effect  (write_effect),
      .i_trap          (1'b0),
      .i_trap_interrupt(1'b0),
      .i_trap_cause    (5'd0),
      .i_trap_tval     (32'd0),
      .i_trap_pc       (31'd0),
      .i_mret          (1'b0),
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
      .i_events        (6'd0),
      .o_priv          (priv),
      .o_tw            (),
      .o_data_priv     (data_priv),
      .o_pmp_cfg       (pmp_cfg),
      .o_pmp_addr      (pmp_addr)
  );

  // Model
  logic [63:0] cycle_model;
  logic [63:0] instret_model;
  logic [2:0] inhibit_model;
  int passed;
  int failed;
  int reported;

  initial clk = 1'b0;
  always #10 clk = ~clk;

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

  // Reads both halves of a counter in one cycle through the combinational read port
  task automatic read_pair(logic [11:0] low, logic [11:0] high, output logic [63:0] value);
    addr = low;
    #1;
    value[31:0] = rdata;
    addr = high;
    #1;
    value[63:32] = rdata;
  endtask

  task automatic check_counters(string phase);
    logic [63:0] value;
    read_pair(CSR_MCYCLE, CSR_MCYCLEH, value);
    check({phase, " mcycle"}, value, cycle_model);
    read_pair(CSR_MINSTRET, CSR_MINSTRETH, value);
    check({phase, " minstret"}, value, instret_model);
    read_pair(CSR_CYCLE, CSR_CYCLEH, value);
    check({phase, " cycle"}, value, cycle_model);
    read_pair(CSR_INSTRET, CSR_INSTRETH, value);
    check({phase, " instret"}, value, instret_model);
  endtask

  // Drives one cycle: an optional CSR write and a retire pulse, then steps the model
  task automatic step_cycle(logic do_write, logic [11:0] target, logic [31:0] value,
                            logic do_retire);
    logic [63:0] next_cycle;
    logic [63:0] next_instret;
    access = do_write;
    write = do_write;
    op = 2'b01;
    operand = value;
    addr = do_write ? target : CSR_MCYCLE;
    retire = do_retire;
    #1;
    if (do_write && illegal) begin
      failed++;
      $display("FAIL write to %03h flagged illegal", target);
    end
    @(posedge clk);
    next_cycle   = cycle_model + 64'(!inhibit_model[0]);
    next_instret = instret_model + 64'(!inhibit_model[2] && do_retire);
    if (do_write) begin
      unique case (target)
        CSR_MCYCLE: next_cycle[31:0] = value;
        CSR_MCYCLEH: next_cycle[63:32] = value;
        CSR_MINSTRET: next_instret[31:0] = value;
        CSR_MINSTRETH: next_instret[63:32] = value;
        CSR_MCOUNTINHIBIT: inhibit_model = {value[2], 1'b0, value[0]};
        default: ;
      endcase
    end
    cycle_model   = next_cycle;
    instret_model = next_instret;
    #1;
    access = 1'b0;
    write  = 1'b0;
  endtask

  task automatic reset_unit(int cycles);
    rst_n  = 1'b0;
    access = 1'b0;
    write  = 1'b0;
    retire = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle_model = '0;
    instret_model = '0;
    inhibit_model = '0;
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

  initial begin
    int seed;
    logic [11:0] targets[5];
    passed = 0;
    failed = 0;
    reported = 0;
    debug_access = 1'b0;
    op = 2'b01;
    operand = '0;
    addr = CSR_MCYCLE;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    targets = '{CSR_MCYCLE, CSR_MCYCLEH, CSR_MINSTRET, CSR_MINSTRETH, CSR_MCOUNTINHIBIT};

    // Directed wraps of both counters, with a write in the first cycle after reset
    reset_unit(3);
    step_cycle(1'b1, CSR_MCYCLE, 32'hFFFF_FFFC, 1'b1);
    check_counters("after reset");
    step_cycle(1'b1, CSR_MINSTRET, 32'hFFFF_FFFD, 1'b0);
    step_cycle(1'b1, CSR_MCYCLEH, 32'h0000_0007, 1'b1);
    repeat (8) begin
      step_cycle(1'b0, '0, '0, 1'b1);
      check_counters("directed wrap");
    end

    // A write of the low half while it wraps keeps the carry
    step_cycle(1'b1, CSR_MCYCLE, 32'hFFFF_FFFF, 1'b0);
    check_counters("low written to ones");
    step_cycle(1'b1, CSR_MCYCLE, 32'h1234_5678, 1'b0);
    check_counters("low written during wrap");

    // Inhibited counters hold their wrap flag
    step_cycle(1'b1, CSR_MINSTRET, 32'hFFFF_FFFF, 1'b0);
    step_cycle(1'b1, CSR_MCOUNTINHIBIT, 32'h5, 1'b1);
    repeat (4) begin
      step_cycle(1'b0, '0, '0, 1'b1);
      check_counters("inhibited");
    end
    step_cycle(1'b1, CSR_MCOUNTINHIBIT, 32'h0, 1'b1);
    repeat (3) begin
      step_cycle(1'b0, '0, '0, 1'b1);
      check_counters("released");
    end

    // Random writes near the wrap, random retires and inhibits, and resets
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if ($urandom_range(999) == 0) begin
        reset_unit(1 + $urandom_range(3));
        check_counters("reset");
      end
      if ($urandom_range(9) == 0) begin
        logic [11:0] target;
        logic [31:0] value;
        target = targets[$urandom_range(4)];
        value = (target == CSR_MCOUNTINHIBIT) ? ($urandom_range(3) == 0 ? 32'h5 : 32'h0) :
            near_wrap();
        step_cycle(1'b1, target, value, $urandom_range(1));
      end else begin
        step_cycle(1'b0, '0, '0, $urandom_range(3) != 0);
      end
      check_counters("random");
    end

    $display("tb_core_csr: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Watchdog
  initial begin
    #(40 * CYCLES * 10);
    $display("tb_core_csr: watchdog expired");
    $display("tb_core_csr: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
