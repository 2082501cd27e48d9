// =============================================================================
// csw_svc.sv : hot-plug slots, INTx wires and PM messages
// =============================================================================

module csw_svc
  import csw_pkg::*;
#(
  parameter bit HOTPLUG_EN = 1'b1,
  parameter bit INTX_EN    = 1'b1
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // Local messages received
  input  svc_evt_t [NUM_PORTS-1:0]               i_svc_evt,
  input  logic [NUM_PORTS-1:0]                   i_link_up,

  // Slot signals, ports 1 to 4
  input  logic [NUM_PORTS-1:1]                   i_attn_button,
  input  logic [NUM_PORTS-1:1]                   i_presence,
  input  logic [NUM_PORTS-1:1]                   i_mrl_open,
  input  logic [NUM_PORTS-1:1]                   i_power_fault,
  output logic [NUM_PORTS-1:1]                   o_power_on,
  output logic [NUM_PORTS-1:1][1:0]              o_attn_ind,
  output logic [NUM_PORTS-1:1][1:0]              o_power_ind,

  // Slot registers and bridge interrupts
  input  slot_wr_t                               i_slot_wr,
  output logic [NUM_PORTS-1:1][31:0]             o_slot_ctl,
  input  logic [NUM_PORTS-1:1]                   i_int_disable,
  output logic [NUM_PORTS-1:1]                   o_int_pending,
  output logic [9:0]                             o_captured_power,
  input  logic [NUM_PORTS-1:0][15:0]             i_bridge_id,

  // Generated messages
  output logic                                   o_msg_valid,
  input  logic                                   i_msg_ready,
  output msg_gen_t                               o_msg
);

  assign o_power_on       = '0;
  assign o_attn_ind       = '0;
  assign o_power_ind      = '0;
  assign o_slot_ctl       = '0;
  assign o_int_pending    = '0;
  assign o_captured_power = '0;
  assign o_msg_valid      = 1'b0;
  assign o_msg            = '0;

  logic unused_ok;
  assign unused_ok = ^{i_clk, i_rst_n, HOTPLUG_EN, INTX_EN, i_svc_evt, i_link_up, i_attn_button, i_presence, i_mrl_open, i_power_fault,
                       i_slot_wr, i_int_disable, i_bridge_id, i_msg_ready};

endmodule
