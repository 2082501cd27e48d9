// =============================================================================
// csw_cfg.sv : Type 1 configuration spaces of the five virtual bridges
// =============================================================================

module csw_cfg
  import csw_pkg::*;
#(
  parameter bit HOTPLUG_EN = 1'b1,
  parameter bit INTX_EN    = 1'b1
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // Requests from ingress 0
  input  logic                                   i_req_valid,
  output logic                                   o_req_ready,
  input  cfg_req_t                               i_req,

  // Completions to the local writer
  output logic                                   o_cpl_valid,
  input  logic                                   i_cpl_ready,
  output cpl_gen_t                               o_cpl,

  input  logic [NUM_PORTS-1:0]                   i_link_up,
  output bridge_cfg_t [NUM_PORTS-1:0]            o_bridge_cfg,
  output logic [NUM_PORTS-1:0]                   o_hot_reset
);

endmodule
