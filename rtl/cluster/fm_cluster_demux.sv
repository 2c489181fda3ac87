// Core data-port router
//
// Steers each request of one core to its own shared-memory port, to the
// peripheral bus or to the network interface by address, and returns the
// responses in request order. Requests to one target may overlap, but we
// switch targets only once every earlier response is back. A posted store
// (L2, DRAM or another cluster's memory) is answered here the next cycle,
// and its write response from the mesh comes back on the acknowledge lines.
module fm_cluster_demux
  import fm_pkg::*;
#(
    parameter int CLUSTERS   = LARGE_CLUSTERS,
    parameter int TCDM_BYTES = LARGE_BANKS * LARGE_BANK_WORDS * 4,
    parameter int L2_BYTES   = LARGE_L2_BYTES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_cluster_id,
    input logic [1:0] i_core_id,

    // Core side
    input  logic      i_req_valid,
    input  dmem_req_t i_req,
    output logic      o_req_ready,
    output logic      o_rsp_valid,
    output dmem_rsp_t o_rsp,
    output logic      o_posted_ack,
    output logic      o_posted_err,

    // Own shared-memory port
    output logic      o_tcdm_req_valid,
    output tcdm_req_t o_tcdm_req,
    input  logic      i_tcdm_req_ready,
    input  logic      i_tcdm_rsp_valid,
    input  tcdm_rsp_t i_tcdm_rsp,

    // Peripheral bus
    output logic        o_periph_req_valid,
    output periph_req_t o_periph_req,
    input  logic        i_periph_req_ready,
    input  logic        i_periph_rsp_valid,
    input  dmem_rsp_t   i_periph_rsp,

    // Network interface word port
    output logic         o_ni_req_valid,
    output ni_word_req_t o_ni_req,
    input  logic         i_ni_req_ready,
    input  logic         i_ni_rsp_valid,
    input  ni_word_rsp_t i_ni_rsp,

    output logic o_busy,
    output logic o_posted_idle
);

  localparam int MAX_OUTSTANDING = 3;
  localparam int TAG_POSTED = 0;

  typedef enum logic [1:0] {
    TARGET_TCDM,
    TARGET_PERIPH,
    TARGET_NI,
    TARGET_POSTED
  } target_e;

  target_e target;
  target_e target_r;
  logic [1:0] outstanding_r;
  logic [1:0] outstanding_nxt;
  logic local_tcdm;
  logic target_free;
  logic target_ready;
  logic accept;
  logic rsp_done;
  logic posted_rsp_r;
  logic [15:0] posted_count_r;

  // Target decode
  always_comb begin
    local_tcdm = (region_of(i_req.addr, 3'(CLUSTERS), 24'(TCDM_BYTES), 24'(L2_BYTES)) ==
                  REGION_TCDM) && (tcdm_cluster_of(i_req.addr) == i_cluster_id);
    if (local_tcdm) begin
      target = TARGET_TCDM;
    end else if (i_req.addr[31:16] == PERIPH_BASE[31:16]) begin
      target = TARGET_PERIPH;
    end else if (i_req.we && i_req.amo == AMO_NONE) begin
      target = TARGET_POSTED;
    end else begin
      target = TARGET_NI;
    end
  end

  // A new target waits until every earlier response is back
  always_comb begin
    target_free = (outstanding_r == '0);
    if (outstanding_r != '0 && target == target_r && target == TARGET_TCDM) begin
      target_free = (outstanding_r < 2'(MAX_OUTSTANDING));
    end
  end

  always_comb begin
    unique case (target)
      TARGET_TCDM:   target_ready = i_tcdm_req_ready;
      TARGET_PERIPH: target_ready = i_periph_req_ready;
      default:       target_ready = i_ni_req_ready;
    endcase
  end

  assign o_req_ready = target_free && target_ready;
  assign accept = i_req_valid && o_req_ready;

  // Requests
  assign o_tcdm_req_valid = i_req_valid && target_free && (target == TARGET_TCDM);
  assign o_tcdm_req = '{
          addr: i_req.addr,
          we: i_req.we,
          be: i_req.be,
          wdata: i_req.wdata,
          amo: i_req.amo,
          hart: i_core_id
      };

  assign o_periph_req_valid = i_req_valid && target_free && (target == TARGET_PERIPH);
  assign o_periph_req = '{
          addr: i_req.addr[15:0],
          we: i_req.we,
          be: i_req.be,
          wdata: i_req.wdata,
          core: i_core_id
      };

  assign o_ni_req_valid = i_req_valid && target_free &&
      (target == TARGET_NI || target == TARGET_POSTED);
  always_comb begin
    o_ni_req = '{
        addr: i_req.addr,
        we: i_req.we,
        be: i_req.be,
        wdata: i_req.wdata,
        amo: i_req.amo,
        tag: '0
    };
    o_ni_req.tag[TAG_POSTED] = (target == TARGET_POSTED);
  end

  // Responses, in request order
  always_comb begin
    o_rsp_valid = 1'b0;
    o_rsp = '0;
    if (i_tcdm_rsp_valid) begin
      o_rsp_valid = 1'b1;
      o_rsp.rdata = i_tcdm_rsp.rdata;
      o_rsp.err   = i_tcdm_rsp.err;
    end else if (i_periph_rsp_valid) begin
      o_rsp_valid = 1'b1;
      o_rsp = i_periph_rsp;
    end else if (i_ni_rsp_valid && !i_ni_rsp.tag[TAG_POSTED]) begin
      o_rsp_valid = 1'b1;
      o_rsp.rdata = i_ni_rsp.rdata;
      o_rsp.err   = i_ni_rsp.err;
    end else if (posted_rsp_r) begin
      o_rsp_valid = 1'b1;
    end
  end

  assign rsp_done = o_rsp_valid;
  assign o_posted_ack = i_ni_rsp_valid && i_ni_rsp.tag[TAG_POSTED];
  assign o_posted_err = o_posted_ack && i_ni_rsp.err;

  always_comb begin
    outstanding_nxt = outstanding_r;
    if (accept && !rsp_done) outstanding_nxt = outstanding_r + 1'b1;
    if (!accept && rsp_done) outstanding_nxt = outstanding_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_r <= TARGET_TCDM;
      outstanding_r <= '0;
      posted_rsp_r <= 1'b0;
      posted_count_r <= '0;
    end else begin
      outstanding_r <= outstanding_nxt;
      if (accept) target_r <= target;
      posted_rsp_r <= accept && (target == TARGET_POSTED);
      case ({
        accept && (target == TARGET_POSTED), o_posted_ack
      })
        2'b10:   posted_count_r <= posted_count_r + 1'b1;
        2'b01:   posted_count_r <= posted_count_r - 1'b1;
        default: posted_count_r <= posted_count_r;
      endcase
    end
  end

  assign o_busy = (outstanding_r != '0) || (posted_count_r != '0);
  assign o_posted_idle = (posted_count_r == '0) && !posted_rsp_r;

`ifndef SYNTHESIS
  // Only the target of the outstanding requests may answer
  property p_single_response;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {
          i_tcdm_rsp_valid,
          i_periph_rsp_valid,
          i_ni_rsp_valid && !i_ni_rsp.tag[TAG_POSTED],
          posted_rsp_r
        }
    );
  endproperty
  assert property (p_single_response);

  property p_no_unexpected_response;
    @(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> outstanding_r != '0;
  endproperty
  assert property (p_no_unexpected_response);

  property p_posted_ack_expected;
    @(posedge i_clk) disable iff (!i_rst_n) o_posted_ack |-> posted_count_r != '0;
  endproperty
  assert property (p_posted_ack_expected);
`endif

endmodule
