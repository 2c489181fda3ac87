// Instruction fetch and compressed realignment
//
// We request aligned words ahead of decode and keep them in a four-word
// buffer, issuing only while the buffer has room for every outstanding
// response. The aligner cuts 16- and 32-bit instructions out of the two
// oldest words, so an instruction may straddle words and cache lines. A
// redirect empties the buffer at once and asserts o_fetch_kill in the next
// cycle together with the first request on the new path; the cache drops
// every request accepted before that cycle, and responses shown while the
// kill is pending are ignored.
module fm_core_fetch
  import fm_pkg::*;
  import fm_core_pkg::*;
#(
    parameter int L2_BYTES = LARGE_L2_BYTES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [31:0] i_boot_addr,
    input logic        i_idle,
    input logic        i_run,
    input logic        i_redirect,
    input logic [31:0] i_redirect_pc,
    input logic        i_fence_i,

    // Fetch protection
    input logic [3:0][7:0] i_pmp_cfg,
    input logic [3:0][31:0] i_pmp_addr,
    input logic [1:0] i_priv,

    // Cache port
    output logic        o_fetch_valid,
    output logic [31:0] o_fetch_addr,
    input  logic        i_fetch_ready,
    input  logic        i_fetch_rsp_valid,
    input  logic [31:0] i_fetch_rsp_data,
    input  logic        i_fetch_rsp_err,
    output logic        o_fetch_kill,
    output logic        o_fence_i,

    // Instruction to decode
    output logic        o_valid,
    output logic [31:0] o_pc,
    output logic [31:0] o_pc_next,
    output logic [31:0] o_insn,
    output logic        o_compressed,
    output logic        o_fault,
    output logic [31:0] o_fault_tval,
    input  logic        i_take,

    output logic o_busy
);

  localparam int DEPTH = 4;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [31:0] data;
    logic        err;
  } word_t;

  word_t words_r[DEPTH];
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] outstanding_r;
  logic [31:0] fetch_pc_r;
  logic [31:0] fetch_addr;
  logic [31:0] pc_r;
  logic kill_r;
  logic fence_i_r;
  logic stopped_r;

  // Request side
  logic allowed;
  logic pmp_allowed;
  region_e region;
  logic room;
  logic request;
  logic request_fire;
  logic fault_push;
  logic response_push;
  logic push;
  logic pop;

  // A core that has not started has its clock gated, so its pc cannot
  // follow the boot address. Its first request takes the address directly.
  assign fetch_addr = i_idle ? {i_boot_addr[31:2], 2'b00} : fetch_pc_r;
  assign region = region_of(fetch_addr, 3'd0, 24'd0, 24'(L2_BYTES));

  fm_core_pmp u_pmp (
      .i_cfg    (i_pmp_cfg),
      .i_addr   (i_pmp_addr),
      .i_first  (fetch_addr[31:2]),
      .i_last   (fetch_addr[31:2]),
      .i_priv   (i_priv),
      .i_read   (1'b0),
      .i_write  (1'b0),
      .i_execute(1'b1),
      .o_allowed(pmp_allowed)
  );

  assign allowed = pmp_allowed && (region == REGION_L2 || region == REGION_DRAM);
  assign room = ({1'b0, count_r} + {1'b0, outstanding_r}) < (COUNT_W + 1)'(DEPTH);
  assign request = i_run && !stopped_r && room && allowed;
  assign request_fire = request && i_fetch_ready;

  // A word that may not be fetched becomes a faulting entry once every
  // earlier response is in, and fetch stops until the next redirect.
  assign fault_push = i_run && !stopped_r && room && !allowed && (outstanding_r == '0) && !i_redirect;
  assign response_push = i_fetch_rsp_valid && !kill_r && !i_redirect;
  assign push = response_push || fault_push;

  assign o_fetch_valid = request;
  assign o_fetch_addr = fetch_addr;
  assign o_fetch_kill = kill_r;
  assign o_fence_i = fence_i_r;

  // Aligner
  word_t first_word;
  word_t second_word;
  logic upper_half;
  logic [15:0] low_parcel;
  logic compressed;
  logic needs_second;

  assign first_word = words_r[head_r];
  assign second_word = words_r[head_r+PTR_W'(1)];
  assign upper_half = pc_r[1];
  assign low_parcel = upper_half ? first_word.data[31:16] : first_word.data[15:0];
  assign compressed = (low_parcel[1:0] != 2'b11);
  assign needs_second = upper_half && !compressed && !first_word.err;

  assign o_valid = (count_r != '0) && (!needs_second || count_r >= COUNT_W'(2));
  assign o_pc = pc_r;
  assign o_compressed = compressed && !first_word.err;
  assign o_insn = o_compressed ? {16'b0, low_parcel} :
                  upper_half ? {second_word.data[15:0], first_word.data[31:16]} : first_word.data;
  assign o_fault = first_word.err || (needs_second && second_word.err);
  assign o_fault_tval = first_word.err ? pc_r : {pc_r[31:2] + 30'd1, 2'b00};
  assign o_pc_next = pc_r + (o_compressed ? 32'd2 : 32'd4);

  assign pop = i_take && (upper_half || !compressed || first_word.err);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      outstanding_r <= '0;
      fetch_pc_r <= {i_boot_addr[31:2], 2'b00};
      pc_r <= i_boot_addr;
      kill_r <= 1'b0;
      fence_i_r <= 1'b0;
      stopped_r <= 1'b0;
    end else if (i_redirect) begin
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      outstanding_r <= '0;
      fetch_pc_r <= {i_redirect_pc[31:2], 2'b00};
      pc_r <= i_redirect_pc;
      kill_r <= 1'b1;
      fence_i_r <= i_fence_i;
      stopped_r <= 1'b0;
    end else begin
      kill_r <= 1'b0;
      fence_i_r <= 1'b0;
      if (push) tail_r <= tail_r + PTR_W'(1);
      if (pop) head_r <= head_r + PTR_W'(1);
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
      if (kill_r) begin
        outstanding_r <= COUNT_W'(request_fire);
      end else begin
        outstanding_r <= outstanding_r + COUNT_W'(request_fire) - COUNT_W'(i_fetch_rsp_valid);
      end
      if (request_fire) fetch_pc_r <= fetch_addr + 32'd4;
      else if (i_idle) fetch_pc_r <= fetch_addr;
      if (fault_push) stopped_r <= 1'b1;
      if (i_take) pc_r <= o_pc_next;
      if (i_idle) pc_r <= i_boot_addr;
    end
  end

  // Word storage is not reset
  always_ff @(posedge i_clk) begin
    if (push) begin
      words_r[tail_r].data <= i_fetch_rsp_data;
      words_r[tail_r].err  <= fault_push || i_fetch_rsp_err;
    end
  end

  assign o_busy = (outstanding_r != '0) || kill_r || fence_i_r;

`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) push |-> (count_r != COUNT_W'(DEPTH)) || pop;
  endproperty
  assert property (p_no_overflow);

  property p_response_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_fetch_rsp_valid && !kill_r |-> outstanding_r != '0;
  endproperty
  assert property (p_response_expected);

  property p_take_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid;
  endproperty
  assert property (p_take_valid);

  // Until the core starts, the pc is the boot address
  property p_idle_boot_pc;
    @(posedge i_clk) disable iff (!i_rst_n) i_idle && !i_redirect |=> pc_r == $past(
        i_boot_addr
    );
  endproperty
  assert property (p_idle_boot_pc);

  property p_request_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_fetch_valid && !i_fetch_ready && !i_redirect |=>
        o_fetch_valid && $stable(
        o_fetch_addr
    ) || kill_r;
  endproperty
  assert property (p_request_stable);
`endif

endmodule
