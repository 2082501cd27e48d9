// =============================================================================
// csw_err_report.sv : error status, ERR_ messages and drop counters
// =============================================================================

module csw_err_report
  import csw_pkg::*;
(
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  logic                                   i_sticky_rst_n,

  // Events
  input  ing_evt_t [NUM_PORTS-1:0]               i_ing_evt,
  input  logic [NUM_PORTS-1:0]                   i_drop_valid,
  input  logic [NUM_PORTS-1:0][1:0]              i_drop_cls,
  input  logic [NUM_PORTS-1:0]                   i_flush_ur,

  // Bridges
  input  bridge_err_cfg_t [NUM_PORTS-1:0]        i_err_cfg,
  output bridge_err_set_t [NUM_PORTS-1:0]        o_err_set,
  output err_cnt_t [NUM_PORTS-1:0]               o_err_cnt,

  // Messages to the local writer
  output logic                                   o_msg_valid,
  input  logic                                   i_msg_ready,
  output msg_gen_t                               o_msg
);

  assign o_err_set   = '0;
  assign o_err_cnt   = '0;
  assign o_msg_valid = 1'b0;
  assign o_msg       = '0;

  logic unused_ok;
  assign unused_ok = i_clk ^ i_rst_n ^ i_sticky_rst_n ^ (^i_ing_evt) ^ (^i_drop_valid)
                   ^ (^i_drop_cls) ^ (^i_flush_ur) ^ (^i_err_cfg) ^ i_msg_ready;

endmodule
