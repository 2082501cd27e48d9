// =============================================================================
// csw_egress.sv : class arbitration, credit check, cell reading and TX stream
// =============================================================================

module csw_egress
  import csw_pkg::*;
#(
  parameter int PORT_ID = 0,
  parameter int BEAT_DW = UP_DW
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // Own list heads
  input  logic [NUM_CLS-1:0]                     i_head_valid,
  input  logic [NUM_CLS-1:0]                     i_head_eligible,
  input  desc_t [NUM_CLS-1:0]                    i_head_desc,
  output logic [NUM_CLS-1:0]                     o_deq,

  // Partner credits
  input  logic [NUM_CLS-1:0]                     i_tx_hdr_inf,
  input  logic [NUM_CLS-1:0][HCRED_W-1:0]        i_tx_hdr_avail,
  input  logic [NUM_CLS-1:0]                     i_tx_data_inf,
  input  logic [NUM_CLS-1:0][DCRED_W-1:0]        i_tx_data_avail,
  output logic                                   o_tx_cons_valid,
  output logic [1:0]                             o_tx_cons_cls,
  output logic [TLP_DCRED_W-1:0]                 o_tx_cons_data,

  // Cell reader
  output logic                                   o_rd_req,
  output logic [CELL_W-1:0]                      o_rd_cell,
  input  logic                                   i_rd_gnt,
  input  logic                                   i_rd_valid,
  input  logic [CELL_BITS-1:0]                   i_rd_data,
  input  link_t                                  i_rd_link,
  output logic [1:0]                             o_free_valid,
  output logic [1:0][CELL_W-1:0]                 o_free_cell,

  // Credit return to the source
  output logic                                   o_ret_valid,
  output logic [SRC_W-1:0]                       o_ret_src,
  output logic [1:0]                             o_ret_cls,
  output logic [TLP_DCRED_W-1:0]                 o_ret_data,

  // TX stream
  input  logic                                   i_link_up,
  output logic                                   o_tx_valid,
  input  logic                                   i_tx_ready,
  output logic [BEAT_DW*32-1:0]                  o_tx_data,
  output logic [BEAT_DW-1:0]                     o_tx_dwen,
  output logic                                   o_tx_sop,
  output logic                                   o_tx_eop
);

endmodule
