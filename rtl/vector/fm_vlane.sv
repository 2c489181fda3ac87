// Vector lane: register-file banks, ALU, multiply pipe and non-linear unit
//
// The slice holds 64 bits of each of the 32 vector registers as 64 words in
// two banks of flops, even words in bank 0 and odd words in bank 1. The banks'
// read rows and write-port bookings are decided in front of the lanes for all
// of them, so the lane only picks each operand from its port in the bank of
// its word. The pipes' controllers also sit in front and drive every lane
// alike, and the lane adds its own element enables. Each pipe and each bank
// runs on its own gated clock, which only ticks while that part has work.
module fm_vlane
  import fm_pkg::*;
  import fm_vector_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_en,

    // ALU pipe: read in the issue cycle, execute, write ALU_WRITE_DELAY cycles after issue
    input pipe_issue_t       i_alu,
    input logic        [3:0] i_alu_active,
    input logic        [3:0] i_alu_mask,
    input vrf_write_t        i_alu_write,
    input logic              i_alu_write_mask,

    output logic [31:0]       o_alu_a,
    output logic [31:0]       o_alu_b,
    output logic [ 3:0]       o_alu_compare,
    output logic [ 3:0][31:0] o_red_acc,

    // Multiply pipe, written MUL_WRITE_DELAY cycles after issue
    input pipe_issue_t i_mul,
    input logic        i_mul_in_flight,
    input vrf_write_t  i_mul_write,

    // Non-linear unit, written NLU_WRITE_DELAY cycles after issue
    input pipe_issue_t i_nlu,
    input logic        i_nlu_in_flight,
    input vrf_write_t  i_nlu_write,

    // Load-store unit
    input  logic       [VADDR_W-1:0] i_lsu_raddr_data,
    output logic       [       31:0] o_lsu_data,
    input  logic       [VADDR_W-1:0] i_lsu_raddr_index,
    output logic       [       31:0] o_lsu_index,
    input  vrf_write_t               i_lsu_write,

    // Reduction results
    input vrf_write_t i_scalar_write,

    // Row of every bank read port, granted in front of the lanes
    input logic [VRF_BANKS-1:0][VRF_READ_PORTS-1:0][VROW_W-1:0] i_read_row,

    output logic [LANE_VREG_WORDS-1:0][31:0] o_v0
);

  localparam int PORTS = 5;
  localparam int SHARED = 4;

  logic [VRF_BANKS-1:0][VRF_READ_PORTS-1:0][31:0] port_data;
  vrf_write_t [PORTS-1:0] writes;
  vrf_write_t [VRF_BANKS-1:0] w0;
  vrf_write_t [VRF_BANKS-1:0] w1;
  logic [VRF_BANKS-1:0][SHARED-1:0] w1_select;

  // Bank and pipe clocks
  logic [VRF_BANKS-1:0] bank_clk_en;
  logic [VRF_BANKS-1:0] bank_clk;
  logic alu_clk_en;
  logic alu_clk;
  logic mul_clk_en;
  logic mul_clk;
  logic nlu_clk_en;
  logic nlu_clk;

  // ALU pipe registers
  logic alu_valid_r;
  alu_op_e alu_op_r;
  ew_e alu_ew_r;
  logic alu_first_r;
  logic [1:0] alu_group_low_r;
  logic [31:0] alu_a_r;
  logic [31:0] alu_b_r;
  logic [3:0] alu_active_r;
  logic [3:0] alu_mask_r;
  logic [31:0] alu_result_r;
  logic [31:0] alu_result;
  logic alu_result_valid_r;
  logic [31:0] alu_write_data_r;
  logic [3:0][31:0] red_acc_r;

  // FP32 sum adder of the reduction accumulators
  logic red_step;
  logic fsum_group;
  logic fsum_valid;
  logic [31:0] fsum_previous;
  logic fsum_return;
  logic [31:0] fsum_result;
  logic [FADD_LATENCY-1:0] fsum_pending_r;
  logic [FADD_LATENCY-1:0][1:0] fsum_slot_r;

  // Multiply pipe operand registers
  logic mul_valid_r;
  logic [5:0] mul_op_r;
  ew_e mul_ew_r;
  logic [31:0] mul_a_r;
  logic [31:0] mul_b_r;
  logic [31:0] mul_c_r;
  logic int_valid;
  logic fp_valid;
  logic int_result_valid;
  logic [31:0] int_result;
  logic fp_result_valid;
  logic [31:0] fp_result;
  logic mul_result_valid;
  logic [31:0] mul_result;

  // Non-linear unit operand registers
  logic nlu_valid_r;
  nlu_op_e nlu_op_r;
  logic [31:0] nlu_operand_r;
  logic [31:0] nlu_scalar_r;
  logic [7:0] nlu_tag_r;
  logic [31:0] nlu_result;
  logic nlu_result_valid;
  logic [7:0] nlu_result_tag;

  // Register-file writes
  always_comb begin
    writes[0] = i_alu_write;
    if (!i_alu_write_mask) writes[0].data = alu_write_data_r;
    writes[1] = i_mul_write;
    writes[1].data = mul_result;
    writes[2] = i_nlu_write;
    writes[2].data = nlu_result;
    writes[3] = i_scalar_write;
    writes[4] = i_lsu_write;
  end

  // W0 carries loads, W1 whichever arithmetic write was booked for the bank
  always_comb begin
    for (int bank = 0; bank < VRF_BANKS; bank++) begin
      w0[bank] = writes[4];
      if (writes[4].addr[0] != 1'(bank)) w0[bank].bits = '0;
      w1[bank] = '0;
      for (int source = 0; source < SHARED; source++) begin
        w1_select[bank][source] = (writes[source].bits != '0) &&
            (writes[source].addr[0] == 1'(bank));
        if (w1_select[bank][source]) begin
          w1[bank].bits |= writes[source].bits;
          w1[bank].addr |= writes[source].addr;
          w1[bank].data |= writes[source].data;
        end
      end
    end
  end

  // Banks, each clocked only in cycles in which it is written
  for (genvar bank = 0; bank < VRF_BANKS; bank++) begin : g_bank
    logic [31:0] rows_r[NUM_VREGS];

    assign bank_clk_en[bank] = (w0[bank].bits != '0) || (w1[bank].bits != '0);

    fm_clock_gate u_bank_gate (
        .i_clk    (i_clk),
        .i_en     (bank_clk_en[bank]),
        .i_test_en(i_test_en),
        .o_clk    (bank_clk[bank])
    );

    always_ff @(posedge bank_clk[bank]) begin
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        if (w0[bank].bits[bit_index]) begin
          rows_r[w0[bank].addr[VADDR_W-1:1]][bit_index] <= w0[bank].data[bit_index];
        end
        if (w1[bank].bits[bit_index]) begin
          rows_r[w1[bank].addr[VADDR_W-1:1]][bit_index] <= w1[bank].data[bit_index];
        end
      end
    end

    for (genvar port = 0; port < VRF_READ_PORTS; port++) begin : g_port
      assign port_data[bank][port] = rows_r[i_read_row[bank][port]];
    end

    // Row 0 is v0, and word w of it sits in bank w
    assign o_v0[bank] = rows_r[0];
  end

  // Each operand comes from its own port in the bank of its word
  logic [31:0] alu_a_word;
  logic [31:0] alu_b_word;
  logic [31:0] mul_a_word;
  logic [31:0] mul_b_word;
  logic [31:0] mul_c_word;
  logic [31:0] nlu_word;

  assign alu_a_word = port_data[i_alu.raddr_a[0]][READ_A];
  assign alu_b_word = port_data[i_alu.raddr_b[0]][READ_B];
  assign mul_a_word = port_data[i_mul.raddr_a[0]][READ_A];
  assign mul_b_word = port_data[i_mul.raddr_b[0]][READ_B];
  assign mul_c_word = port_data[i_mul.raddr_c[0]][READ_C];
  assign nlu_word = port_data[i_nlu.raddr_a[0]][READ_C];

  assign o_lsu_data = port_data[i_lsu_raddr_data[0]][READ_STORE];
  assign o_lsu_index = port_data[i_lsu_raddr_index[0]][READ_B];

  // ALU clock, for an issue, a group in execute or a sum in the adder
  //
  // Forced on in reset because the reset is synchronous.
  assign alu_clk_en = i_alu.valid || alu_valid_r || (fsum_pending_r != '0) || !i_rst_n;

  fm_clock_gate u_alu_gate (
      .i_clk    (i_clk),
      .i_en     (alu_clk_en),
      .i_test_en(i_test_en),
      .o_clk    (alu_clk)
  );

  // ALU operands, held while the pipe is idle
  always_ff @(posedge alu_clk) begin
    if (!i_rst_n) begin
      alu_valid_r <= 1'b0;
    end else begin
      alu_valid_r <= i_alu.valid;
    end
  end

  always_ff @(posedge alu_clk) begin
    if (i_alu.valid) begin
      alu_op_r <= alu_op_e'(i_alu.op);
      alu_ew_r <= i_alu.ew;
      alu_first_r <= i_alu.first;
      alu_group_low_r <= i_alu.group_low;
      alu_a_r <= alu_a_word;
      alu_b_r <= i_alu.vs1_vector ? alu_b_word : replicate(i_alu.scalar, i_alu.ew);
      alu_active_r <= i_alu_active;
      alu_mask_r <= i_alu_mask;
    end
  end

  assign o_alu_a = alu_a_r;
  assign o_alu_b = alu_b_r;

  // SIMD ALU: four byte slices, two halfword slices, one word slice
  logic [3:0][7:0] result_8;
  logic [1:0][15:0] result_16;
  logic [31:0] result_32;
  logic [3:0] compare_8;
  logic [1:0] compare_16;
  logic compare_32;

  for (genvar slot = 0; slot < 4; slot++) begin : g_alu_8
    fm_valu_element #(
        .W(8)
    ) u_element (
        .i_op     (alu_op_r),
        .i_a      (alu_a_r[8*slot+:8]),
        .i_b      (alu_b_r[8*slot+:8]),
        .i_merge_b(alu_mask_r[slot]),
        .o_result (result_8[slot]),
        .o_compare(compare_8[slot])
    );
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_alu_16
    fm_valu_element #(
        .W(16)
    ) u_element (
        .i_op     (alu_op_r),
        .i_a      (alu_a_r[16*slot+:16]),
        .i_b      (alu_b_r[16*slot+:16]),
        .i_merge_b(alu_mask_r[2*slot]),
        .o_result (result_16[slot]),
        .o_compare(compare_16[slot])
    );
  end

  fm_valu_element #(
      .W(32)
  ) u_element_32 (
      .i_op     (alu_op_r),
      .i_a      (alu_a_r),
      .i_b      (alu_b_r),
      .i_merge_b(alu_mask_r[0]),
      .o_result (result_32),
      .o_compare(compare_32)
  );

  always_comb begin
    unique case (alu_ew_r)
      EW_8: begin
        alu_result = result_8;
        o_alu_compare = compare_8;
      end
      EW_16: begin
        alu_result = result_16;
        o_alu_compare = {2'b00, compare_16};
      end
      default: begin
        alu_result = result_32;
        o_alu_compare = {3'b000, compare_32};
      end
    endcase
  end

  always_ff @(posedge alu_clk) begin
    if (alu_valid_r) alu_result_r <= alu_result;
  end

  // Spare stage, so that the ALU write delay has the parity of the other pipes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alu_result_valid_r <= 1'b0;
    end else begin
      alu_result_valid_r <= alu_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (alu_result_valid_r) alu_write_data_r <= alu_result_r;
  end

  // Reduction accumulators, one per element slot, 32 bits wide
  //
  // vfredsum.vs sends group g through the adder into accumulator g mod 4, so
  // the sum of a group is back by the time that accumulator's next group
  // arrives. It may be back in that very cycle, and is then bypassed.
  assign red_step = alu_valid_r &&
      (alu_op_r inside {[ALU_REDSUM : ALU_WREDSUM], ALU_FREDMAX, ALU_FREDMIN});
  assign fsum_group = alu_valid_r && (alu_op_r == ALU_FREDSUM);
  assign fsum_valid = fsum_group && alu_active_r[0];

  always_comb begin
    fsum_previous = red_acc_r[alu_group_low_r];
    if (fsum_return && fsum_slot_r[FADD_LATENCY-1] == alu_group_low_r) fsum_previous = fsum_result;
    if (alu_first_r) fsum_previous = FSUM_IDENTITY;
  end

  fm_vfadd u_fsum (
      .i_clk  (alu_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fsum_valid),
      .i_a    (fsum_previous),
      .i_b    (alu_a_r),
      .o_valid(fsum_return),
      .o_sum  (fsum_result)
  );

  // Accumulator of each sum in the adder
  always_ff @(posedge alu_clk) begin
    if (!i_rst_n) begin
      fsum_pending_r <= '0;
    end else begin
      fsum_pending_r <= {fsum_pending_r[FADD_LATENCY-2:0], fsum_valid};
    end
  end

  always_ff @(posedge alu_clk) begin
    if (fsum_valid) fsum_slot_r[0] <= alu_group_low_r;
    for (int stage = 1; stage < FADD_LATENCY; stage++) begin
      if (fsum_pending_r[stage-1]) fsum_slot_r[stage] <= fsum_slot_r[stage-1];
    end
  end

  always_ff @(posedge alu_clk) begin
    if (red_step) begin
      red_op_e red_op;
      logic is_signed;
      red_op = red_op_of(alu_op_r);
      is_signed = alu_op_r inside {ALU_REDMAX, ALU_REDMIN, ALU_WREDSUM};
      for (int slot = 0; slot < 4; slot++) begin
        logic [31:0] previous;
        logic [31:0] element;
        logic slot_active;
        previous = alu_first_r ? red_identity(red_op) : red_acc_r[slot];
        unique case (alu_ew_r)
          EW_8: begin
            element = red_extend({24'd0, alu_a_r[8*slot+:8]}, EW_8, is_signed);
            slot_active = alu_active_r[slot];
          end
          EW_16: begin
            element = red_extend({16'd0, alu_a_r[16*(slot%2)+:16]}, EW_16, is_signed);
            slot_active = (slot < 2) && alu_active_r[2*slot];
          end
          default: begin
            element = alu_a_r;
            slot_active = (slot == 0) && alu_active_r[0];
          end
        endcase
        red_acc_r[slot] <= slot_active ? red_combine(red_op, previous, element) : previous;
      end
    end else begin
      if (fsum_group && alu_first_r) red_acc_r <= {4{FSUM_IDENTITY}};
      if (fsum_return) red_acc_r[fsum_slot_r[FADD_LATENCY-1]] <= fsum_result;
    end
  end

  assign o_red_acc  = red_acc_r;

  // Multiply clock, for an issue or a group anywhere in the pipe
  assign mul_clk_en = i_mul.valid || i_mul_in_flight || !i_rst_n;

  fm_clock_gate u_mul_gate (
      .i_clk    (i_clk),
      .i_en     (mul_clk_en),
      .i_test_en(i_test_en),
      .o_clk    (mul_clk)
  );

  // Multiply pipe
  always_ff @(posedge mul_clk) begin
    if (!i_rst_n) begin
      mul_valid_r <= 1'b0;
    end else begin
      mul_valid_r <= i_mul.valid;
    end
  end

  always_ff @(posedge mul_clk) begin
    if (i_mul.valid) begin
      mul_op_r <= i_mul.op;
      mul_ew_r <= i_mul.ew;
      mul_a_r  <= mul_a_word;
      mul_b_r  <= i_mul.vs1_vector ? mul_b_word : replicate(i_mul.scalar, i_mul.ew);
      mul_c_r  <= mul_c_word;
    end
  end

  // Bit 5 of the operation marks an FP operation, so that only one unit's
  // stages load for each group
  assign int_valid = mul_valid_r && !mul_op_r[5];
  assign fp_valid  = mul_valid_r && mul_op_r[5];

  fm_vmul u_mul (
      .i_clk   (mul_clk),
      .i_rst_n (i_rst_n),
      .i_valid (int_valid),
      .i_op    (mul_op_e'(mul_op_r[2:0])),
      .i_ew    (mul_ew_r),
      .i_a     (mul_a_r),
      .i_b     (mul_b_r),
      .i_c     (mul_c_r),
      .o_valid (int_result_valid),
      .o_result(int_result)
  );

  fm_vfpu u_fpu (
      .i_clk   (mul_clk),
      .i_rst_n (i_rst_n),
      .i_valid (fp_valid),
      .i_op    (fpu_op_e'(mul_op_r[4:0])),
      .i_a     (mul_a_r),
      .i_b     (mul_b_r),
      .i_c     (mul_c_r),
      .o_valid (fp_result_valid),
      .o_result(fp_result)
  );

  // Both units take MUL_STAGES, so at most one has a result in a cycle
  assign mul_result_valid = int_result_valid || fp_result_valid;
  assign mul_result = fp_result_valid ? fp_result : int_result;

  // Non-linear clock, for an issue or an element anywhere in the unit
  assign nlu_clk_en = i_nlu.valid || i_nlu_in_flight || !i_rst_n;

  fm_clock_gate u_nlu_gate (
      .i_clk    (i_clk),
      .i_en     (nlu_clk_en),
      .i_test_en(i_test_en),
      .o_clk    (nlu_clk)
  );

  // Non-linear unit, one element per cycle
  always_ff @(posedge nlu_clk) begin
    if (!i_rst_n) begin
      nlu_valid_r <= 1'b0;
    end else begin
      nlu_valid_r <= i_nlu.valid;
    end
  end

  always_ff @(posedge nlu_clk) begin
    if (i_nlu.valid) begin
      logic [31:0] word;
      word = nlu_word;
      nlu_op_r <= nlu_op_e'(i_nlu.op[3:0]);
      nlu_scalar_r <= i_nlu.scalar;
      nlu_tag_r <= {i_nlu.raddr_c, i_nlu.step, 1'b0};
      if (i_nlu.ew == EW_32) nlu_operand_r <= word;
      else nlu_operand_r <= {16'd0, i_nlu.step ? word[31:16] : word[15:0]};
    end
  end

  logic [31:0] nlu_raw_result;

  fm_nlu #(
      .TAG_W(8)
  ) u_nlu (
      .i_clk    (nlu_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (nlu_valid_r),
      .i_op     (nlu_op_r),
      .i_operand(nlu_operand_r),
      .i_scalar (nlu_scalar_r),
      .i_tag    (nlu_tag_r),
      .o_valid  (nlu_result_valid),
      .o_result (nlu_raw_result),
      .o_tag    (nlu_result_tag)
  );

  // A 16-bit result goes to the half its element came from
  assign nlu_result = nlu_result_tag[1] ? {nlu_raw_result[15:0], 16'd0} : nlu_raw_result;

  // Fields of the shared issue structs that this lane does not use
  logic unused_issue;
  assign unused_issue = ^{i_lsu_raddr_data[VADDR_W-1:1], i_lsu_raddr_index[VADDR_W-1:1], i_alu.raddr_c, i_alu.step, i_mul.first, i_mul.step, i_mul.group_low, i_nlu.raddr_b, i_nlu.group_low,
                          i_nlu.vs1_vector, i_nlu.first, nlu_result_tag[0]};

`ifndef SYNTHESIS
  // Pipes never write one bit of one word in the same cycle
  for (genvar port = 0; port < PORTS; port++) begin : g_port_checks
    for (genvar other = port + 1; other < PORTS; other++) begin : g_other
      property p_no_write_collision;
        @(posedge i_clk) disable iff (!i_rst_n)
            (writes[port].bits != '0) && (writes[other].bits != '0) &&
            (writes[port].addr == writes[other].addr) |->
            (writes[port].bits & writes[other].bits) == '0;
      endproperty
      assert property (p_no_write_collision);
    end
  end

  // Booking in front of the lanes leaves one arithmetic write per bank and cycle
  for (genvar bank = 0; bank < VRF_BANKS; bank++) begin : g_bank_checks
    property p_one_w1_writer;
      @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
          w1_select[bank]
      );
    endproperty
    assert property (p_one_w1_writer);
  end

  property p_mul_write_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) (i_mul_write.bits != '0) |-> mul_result_valid;
  endproperty
  assert property (p_mul_write_aligned);

  property p_mul_one_result;
    @(posedge i_clk) disable iff (!i_rst_n) !(int_result_valid && fp_result_valid);
  endproperty
  assert property (p_mul_one_result);

  // Each multiply unit returns exactly its own operations
  property p_int_on_time;
    @(posedge i_clk) disable iff (!i_rst_n) int_valid |-> ##(MUL_STAGES-1) int_result_valid;
  endproperty
  assert property (p_int_on_time);

  property p_fp_on_time;
    @(posedge i_clk) disable iff (!i_rst_n) fp_valid |-> ##(MUL_STAGES-1) fp_result_valid;
  endproperty
  assert property (p_fp_on_time);

  property p_nlu_write_aligned;
    @(posedge i_clk) disable iff (!i_rst_n)
        (i_nlu_write.bits != '0) |-> nlu_result_valid && (nlu_result_tag[7:2] == i_nlu_write.addr);
  endproperty
  assert property (p_nlu_write_aligned);

  // A pipe is valid only for a group the sequencer issued the cycle before
  property p_alu_issued;
    @(posedge i_clk) disable iff (!i_rst_n) alu_valid_r |-> $past(
        i_alu.valid
    );
  endproperty
  assert property (p_alu_issued);

  property p_mul_issued;
    @(posedge i_clk) disable iff (!i_rst_n) mul_valid_r |-> $past(
        i_mul.valid
    );
  endproperty
  assert property (p_mul_issued);

  property p_nlu_issued;
    @(posedge i_clk) disable iff (!i_rst_n) nlu_valid_r |-> $past(
        i_nlu.valid
    );
  endproperty
  assert property (p_nlu_issued);

  // Operand isolation of idle pipes
  property p_held(load, value);
    @(posedge i_clk) disable iff (!i_rst_n) !load |=> $stable(
        value
    );
  endproperty

  assert property (p_held(
      i_alu.valid,
      {
        alu_op_r, alu_ew_r, alu_first_r, alu_group_low_r, alu_a_r, alu_b_r, alu_active_r, alu_mask_r
      }
  ));
  assert property (p_held(alu_valid_r, alu_result_r));
  assert property (p_held(alu_result_valid_r, alu_write_data_r));
  assert property (p_held(i_mul.valid, {mul_op_r, mul_ew_r, mul_a_r, mul_b_r, mul_c_r}));
  assert property (p_held(i_nlu.valid, {nlu_op_r, nlu_operand_r, nlu_scalar_r, nlu_tag_r}));

  // The reduction tree reads the accumulators after the last group or sum
  assert property (p_held(alu_valid_r || fsum_return, red_acc_r));
  assert property (p_held(fsum_valid || (fsum_pending_r != '0), fsum_slot_r));

  // A sum leaves the adder FADD_LATENCY cycles after it entered
  property p_fsum_on_time;
    @(posedge i_clk) disable iff (!i_rst_n) fsum_return == fsum_pending_r[FADD_LATENCY-1];
  endproperty
  assert property (p_fsum_on_time);

  // A new reduction starts only once the sums of the one before have left the adder
  property p_fsum_drained;
    @(posedge i_clk) disable iff (!i_rst_n)
        (red_step || (fsum_group && alu_first_r)) |-> (fsum_pending_r == '0) && !fsum_return;
  endproperty
  assert property (p_fsum_drained);

  // A gated pipe holds no valid stage and gets no issue
  property p_alu_gated_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
        !alu_clk_en |-> !i_alu.valid && !alu_valid_r && !fsum_return;
  endproperty
  assert property (p_alu_gated_idle);

  property p_mul_gated_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
        !mul_clk_en |-> !i_mul.valid && !mul_valid_r && !mul_result_valid;
  endproperty
  assert property (p_mul_gated_idle);

  property p_nlu_gated_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
        !nlu_clk_en |-> !i_nlu.valid && !nlu_valid_r && !nlu_result_valid;
  endproperty
  assert property (p_nlu_gated_idle);

  // Results leave on time counted on the unit clock. A pipe clock that
  // stopped with a group inside would hold that group back or repeat it.
  property p_mul_on_time;
    @(posedge i_clk) disable iff (!i_rst_n) i_mul.valid |-> ##(MUL_WRITE_DELAY) mul_result_valid;
  endproperty
  assert property (p_mul_on_time);

  property p_mul_result_issued;
    @(posedge i_clk) disable iff (!i_rst_n) mul_result_valid |-> $past(
        i_mul.valid, MUL_WRITE_DELAY
    );
  endproperty
  assert property (p_mul_result_issued);

  property p_nlu_on_time;
    @(posedge i_clk) disable iff (!i_rst_n) i_nlu.valid |-> ##(NLU_WRITE_DELAY) nlu_result_valid;
  endproperty
  assert property (p_nlu_on_time);

  property p_nlu_result_issued;
    @(posedge i_clk) disable iff (!i_rst_n) nlu_result_valid |-> $past(
        i_nlu.valid, NLU_WRITE_DELAY
    );
  endproperty
  assert property (p_nlu_result_issued);

  // A gated bank has no writer
  for (genvar bank = 0; bank < VRF_BANKS; bank++) begin : g_bank_gate_checks
    logic written;
    always_comb begin
      written = 1'b0;
      for (int port = 0; port < PORTS; port++) begin
        if ((writes[port].bits != '0) && (writes[port].addr[0] == 1'(bank))) written = 1'b1;
      end
    end

    property p_bank_gated_idle;
      @(posedge i_clk) disable iff (!i_rst_n) !bank_clk_en[bank] |-> !written;
    endproperty
    assert property (p_bank_gated_idle);
  end
`endif

endmodule
