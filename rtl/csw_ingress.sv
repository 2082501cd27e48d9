// =============================================================================
// csw_ingress.sv : receive pipeline, decode, routing and cell writing
// =============================================================================

module csw_ingress
  import csw_pkg::*;
#(
  parameter int PORT_ID = 0,
  parameter int BEAT_DW = UP_DW
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // RX stream
  input  logic                                   i_rx_valid,
  output logic                                   o_rx_ready,
  input  logic [BEAT_DW*32-1:0]                  i_rx_data,
  input  logic [BEAT_DW-1:0]                     i_rx_dwen,
  input  logic                                   i_rx_sop,
  input  logic                                   i_rx_eop,

  // Routing snapshot sources
  input  bridge_cfg_t [NUM_PORTS-1:0]            i_bridge_cfg,
  input  logic [NUM_PORTS-1:0]                   i_port_up,

  // Receive credits
  input  logic [NUM_CLS-1:0][HCRED_W-1:0]        i_cl_hdr,
  input  logic [NUM_CLS-1:0][DCRED_W-1:0]        i_cl_data,
  output logic [NUM_CLS-1:0][HCRED_W-1:0]        o_cr_hdr,
  output logic [NUM_CLS-1:0][DCRED_W-1:0]        o_cr_data,
  output logic                                   o_ret_valid,
  output logic [1:0]                             o_ret_cls,
  output logic [TLP_DCRED_W-1:0]                 o_ret_data,

  // Cell writer
  input  logic [PREALLOC-1:0][CELL_W-1:0]        i_pre_cell,
  input  logic                                   i_pre_valid,
  output logic                                   o_wr_req,
  output logic [CELL_W-1:0]                      o_wr_cell,
  output logic [CELL_BITS-1:0]                   o_wr_data,
  output link_t                                  o_wr_link,
  output logic                                   o_wr_pop,
  input  logic                                   i_wr_gnt,

  // Chain discard
  output logic                                   o_disc_valid,
  output logic [CELL_W-1:0]                      o_disc_cell0,
  output logic [CELL_W-1:0]                      o_disc_cell1,
  output logic [CELL_CNT_W-1:0]                  o_disc_cells,
  input  logic                                   i_disc_ready,

  // Enqueue
  output logic                                   o_enq_valid,
  input  logic                                   i_enq_ready,
  output logic [PORT_W-1:0]                      o_enq_port,
  output logic [1:0]                             o_enq_cls,
  output desc_t                                  o_enq_desc,

  // Configuration requests, port 0 only
  output logic                                   o_cfg_valid,
  input  logic                                   i_cfg_ready,
  output cfg_req_t                               o_cfg_req,

  output ing_evt_t                               o_evt
);

endmodule
