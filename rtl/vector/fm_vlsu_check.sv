// Address check of one vector element: route, alignment, map and PMP
module fm_vlsu_check
  import fm_pkg::*;
  import fm_vector_pkg::*;
#(
    parameter int CLUSTERS   = LARGE_CLUSTERS,
    parameter int TCDM_BYTES = LARGE_BANKS * LARGE_BANK_WORDS * 4,
    parameter int L2_BYTES   = LARGE_L2_BYTES
) (
    input logic [ 1:0] i_cluster_id,
    input logic [31:0] i_addr,
    input sew_e        i_sew,
    input logic        i_store,

    input logic [3:0][ 7:0] i_pmp_cfg,
    input logic [3:0][31:0] i_pmp_addr,
    // Bits that a NAPOT region ignores, pmpaddr ^ (pmpaddr + 1)
    input logic [3:0][31:0] i_pmp_span,
    input logic             i_priv_user,

    output logic       o_remote,
    output logic       o_fault,
    output logic [3:0] o_cause
);

  localparam int PMP_A_OFF = 0;
  localparam int PMP_A_TOR = 1;
  localparam int PMP_A_NA4 = 2;

  region_e region;
  logic misaligned;
  logic pmp_ok;

  assign region   = region_of(i_addr, 3'(CLUSTERS), 24'(TCDM_BYTES), 24'(L2_BYTES));
  assign o_remote = !(region == REGION_TCDM && tcdm_cluster_of(i_addr) == i_cluster_id);

  always_comb begin
    unique case (i_sew)
      SEW_16:  misaligned = i_addr[0];
      SEW_32:  misaligned = (i_addr[1:0] != 2'b00);
      default: misaligned = 1'b0;
    endcase
  end

  // Elements are naturally aligned, so one word address decides every match
  always_comb begin
    logic matched;
    logic [31:0] word;
    word = {2'b00, i_addr[31:2]};
    matched = 1'b0;
    pmp_ok = !i_priv_user;
    for (int entry = 0; entry < 4; entry++) begin
      logic hit;
      logic [31:0] lower;
      lower = (entry == 0) ? 32'd0 : i_pmp_addr[(entry+3)%4];
      unique case (int'(i_pmp_cfg[entry][4:3]))
        PMP_A_OFF: hit = 1'b0;
        PMP_A_TOR: hit = (word >= lower) && (word < i_pmp_addr[entry]);
        PMP_A_NA4: hit = (word == i_pmp_addr[entry]);
        default:   hit = ((word ^ i_pmp_addr[entry]) & ~i_pmp_span[entry]) == '0;
      endcase
      if (hit && !matched) begin
        matched = 1'b1;
        if (i_priv_user || i_pmp_cfg[entry][7]) begin
          pmp_ok = i_store ? i_pmp_cfg[entry][1] : i_pmp_cfg[entry][0];
        end else begin
          pmp_ok = 1'b1;
        end
      end
    end
  end

  always_comb begin
    o_fault = 1'b1;
    o_cause = i_store ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
    if (misaligned) begin
      o_cause = i_store ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
    end else if (region == REGION_NONE || region == REGION_PERIPH || !pmp_ok) begin
      o_cause = i_store ? CAUSE_STORE_FAULT : CAUSE_LOAD_FAULT;
    end else begin
      o_fault = 1'b0;
    end
  end

endmodule
