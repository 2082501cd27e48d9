// =============================================================================
// csw_store.sv : shared cell store, allocation, bank scheduling and discard
// =============================================================================

module csw_store
  import csw_pkg::*;
#(
  parameter int PORTS = NUM_PORTS,
  parameter int CELLS = NUM_CELLS,
  parameter int BANKS = NUM_BANKS,
  localparam int NW    = PORTS + 1
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // Cell writers: ingress ports, then the local writer
  output logic [NW-1:0][PREALLOC-1:0][CELL_W-1:0] o_pre_cell,
  output logic [NW-1:0]                          o_pre_valid,
  input  logic [NW-1:0]                          i_wr_req,
  input  logic [NW-1:0][CELL_W-1:0]              i_wr_cell,
  input  logic [NW-1:0][CELL_BITS-1:0]           i_wr_data,
  input  link_t [NW-1:0]                         i_wr_link,
  input  logic [NW-1:0]                          i_wr_pop,
  output logic [NW-1:0]                          o_wr_gnt,

  // Cell readers: egress ports
  input  logic [PORTS-1:0]                   i_rd_req,
  input  logic [PORTS-1:0][CELL_W-1:0]       i_rd_cell,
  output logic [PORTS-1:0]                   o_rd_gnt,
  output logic [PORTS-1:0]                   o_rd_valid,
  output logic [PORTS-1:0][CELL_BITS-1:0]    o_rd_data,
  output link_t [PORTS-1:0]                  o_rd_link,
  input  logic [PORTS-1:0][1:0]              i_free_valid,
  input  logic [PORTS-1:0][1:0][CELL_W-1:0]  i_free_cell,

  // Chain discard: ingress ports, then csw_err
  input  logic [NW-1:0]                          i_disc_valid,
  input  logic [NW-1:0][CELL_W-1:0]              i_disc_cell0,
  input  logic [NW-1:0][CELL_W-1:0]              i_disc_cell1,
  input  logic [NW-1:0][CELL_CNT_W-1:0]          i_disc_cells,
  output logic [NW-1:0]                          o_disc_ready,

  output logic [CELL_W:0]                        o_free_count
);

endmodule
