// =============================================================================
// csw_err.sv : local TLP writer, link enables and error events
// =============================================================================

module csw_err
  import csw_pkg::*;
(
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // Completions from csw_cfg
  input  logic                                   i_cpl_valid,
  output logic                                   o_cpl_ready,
  input  cpl_gen_t                               i_cpl,

  // Local cell writer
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

  // Local enqueue
  output logic                                   o_enq_valid,
  input  logic                                   i_enq_ready,
  output logic [PORT_W-1:0]                      o_enq_port,
  output logic [1:0]                             o_enq_cls,
  output desc_t                                  o_enq_desc,

  // Departures of locally generated TLPs
  input  logic [NUM_PORTS-1:0]                   i_egr_ret_valid,
  input  logic [NUM_PORTS-1:0][SRC_W-1:0]        i_egr_ret_src,
  input  logic [NUM_PORTS-1:0][TLP_DCRED_W-1:0]  i_egr_ret_data,

  input  ing_evt_t [NUM_PORTS-1:0]               i_ing_evt,
  input  logic [CELL_W:0]                        i_free_count,
  input  logic [NUM_PORTS-1:0]                   i_link_up,
  output logic [NUM_PORTS-1:0]                   o_link_enable
);

endmodule
