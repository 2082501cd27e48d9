// =============================================================================
// csw_fc.sv : credit advertisement, UpdateFC scheduling and partner credits
// =============================================================================

module csw_fc
  import csw_pkg::*;
#(
  parameter int PORTS = NUM_PORTS
) (
  input  logic                                            i_clk,
  input  logic                                            i_rst_n,
  input  logic [PORTS-1:0]                            i_link_up,

  // Advertised limits and UpdateFC requests
  output logic [PORTS-1:0][NUM_CLS-1:0][HCRED_W-1:0]  o_cl_hdr,
  output logic [PORTS-1:0][NUM_CLS-1:0][DCRED_W-1:0]  o_cl_data,
  output logic [PORTS-1:0][NUM_CLS-1:0]               o_upd_req,
  input  logic [PORTS-1:0][NUM_CLS-1:0]               i_upd_ack,
  input  logic [PORTS-1:0][NUM_CLS-1:0][HCRED_W-1:0]  i_cr_hdr,
  input  logic [PORTS-1:0][NUM_CLS-1:0][DCRED_W-1:0]  i_cr_data,

  // Credit returns: TLPs dropped at ingress, TLPs departed at egress
  input  logic [PORTS-1:0]                            i_ing_ret_valid,
  input  logic [PORTS-1:0][1:0]                       i_ing_ret_cls,
  input  logic [PORTS-1:0][TLP_DCRED_W-1:0]           i_ing_ret_data,
  input  logic [PORTS-1:0]                            i_egr_ret_valid,
  input  logic [PORTS-1:0][SRC_W-1:0]                 i_egr_ret_src,
  input  logic [PORTS-1:0][1:0]                       i_egr_ret_cls,
  input  logic [PORTS-1:0][TLP_DCRED_W-1:0]           i_egr_ret_data,

  // Partner InitFC and UpdateFC
  input  logic [PORTS-1:0]                            i_pfc_valid,
  input  logic [PORTS-1:0]                            i_pfc_init,
  input  logic [PORTS-1:0][1:0]                       i_pfc_cls,
  input  logic [PORTS-1:0][HCRED_W-1:0]               i_pfc_hdr,
  input  logic [PORTS-1:0][DCRED_W-1:0]               i_pfc_data,

  // Partner credits available to egress
  output logic [PORTS-1:0][NUM_CLS-1:0]               o_tx_hdr_inf,
  output logic [PORTS-1:0][NUM_CLS-1:0][HCRED_W-1:0]  o_tx_hdr_avail,
  output logic [PORTS-1:0][NUM_CLS-1:0]               o_tx_data_inf,
  output logic [PORTS-1:0][NUM_CLS-1:0][DCRED_W-1:0]  o_tx_data_avail,
  input  logic [PORTS-1:0]                            i_tx_cons_valid,
  input  logic [PORTS-1:0][1:0]                       i_tx_cons_cls,
  input  logic [PORTS-1:0][TLP_DCRED_W-1:0]           i_tx_cons_data
);

endmodule
