// Clock, output checks and verdict of the netlist reset benches, included in each bench

  localparam int CLOCK_PERIOD = 2500;
  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 128;
  localparam int REPORT_LIMIT = 8;

  logic i_clk = 1'b0;
  string unknown_outputs;
  string wrong_outputs;
  string failure_report;
  int failed_cycles = 0;
  int first_failure = -1;
  bit checking = 1'b1;

  always #(CLOCK_PERIOD / 2) i_clk = ~i_clk;

  // Cycles are counted as in the reset timing of the specification. Cycle 0
  // ends with the first rising edge, and a reset that is low from time 0 and
  // rises at the falling edge of cycle E is asserted in cycles 0 to E-1.
  function automatic int current_cycle();
    return int'($time / CLOCK_PERIOD);
  endfunction

  task automatic expect_known(input string name, input logic [4095:0] value);
    if ($isunknown(value)) unknown_outputs = {unknown_outputs, " ", name};
  endtask

  // Payload may be unknown while its valid is low
  task automatic expect_known_when(input logic valid, input string name,
                                   input logic [4095:0] value);
    if (valid === 1'b1 && $isunknown(value)) unknown_outputs = {unknown_outputs, " ", name};
  endtask

  task automatic expect_value(input string name, input logic [4095:0] value,
                              input logic [4095:0] expected);
    if (value !== expected) wrong_outputs = {wrong_outputs, " ", name};
  endtask

  // Benches change inputs at the falling edge, so we check a little later
  always @(negedge i_clk) begin
    #(CLOCK_PERIOD * 2 / 5);
    if (checking && current_cycle() >= 1) begin
      unknown_outputs = "";
      wrong_outputs = "";
      check_outputs();
      if (unknown_outputs != "" || wrong_outputs != "") begin
        failed_cycles++;
        if (first_failure < 0) first_failure = current_cycle();
        if (failed_cycles <= REPORT_LIMIT) begin
          failure_report = "";
          if (unknown_outputs != "") failure_report = {" unknown", unknown_outputs};
          if (wrong_outputs != "") failure_report = {failure_report, " wrong", wrong_outputs};
          $display("cycle %0d:%s", current_cycle(), failure_report);
        end
      end
    end
  end

  // Waits out the idle cycles after the last reset release, then reports
  task automatic finish_check(input string unit, input int release_cycle);
    repeat (IDLE_CYCLES) @(negedge i_clk);
    #(CLOCK_PERIOD / 2);
    checking = 1'b0;
    if (failed_cycles == 0) begin
      $display("gls %s reset: PASS", unit);
    end else begin
      $display("gls %s reset: FAIL in %0d cycles from cycle %0d (reset released in cycle %0d)",
               unit, failed_cycles, first_failure, release_cycle);
    end
    $finish;
  endtask
