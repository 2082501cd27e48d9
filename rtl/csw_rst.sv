// =============================================================================
// csw_rst.sv : core reset, stale links and live link state
// =============================================================================

module csw_rst
  import csw_pkg::*;
#(
  parameter int HOLD_CYCLES = 8
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic [NUM_PORTS-1:0] i_link_up,
  input  logic [NUM_PORTS-1:0] i_link_enable,
  output logic                 o_rst_n_core,
  output logic                 o_up_hot_reset,
  output logic [NUM_PORTS-1:0] o_link_live,
  output logic [NUM_PORTS-1:0] o_link_stale
);

  // The counter runs from HOLD_CYCLES-1 down to 0 behind the hold flop
  localparam int HOLD_W = (HOLD_CYCLES > 2) ? $clog2(HOLD_CYCLES) : 1;

  logic                 rst_n_core;

  // ===========================================================================
  // Stale links
  // ===========================================================================
  // A link_up still high at the end of a core reset belongs to the link from
  // before it. The flop loads link_up in every reset cycle, so it needs no
  // reset value of its own, and clears once link_up is sampled low.
  logic [NUM_PORTS-1:0] stale_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_core) begin
      stale_r <= i_link_up;
    end else begin
      stale_r <= stale_r & i_link_up;
    end
  end

  assign o_link_stale = stale_r & i_link_up;
  assign o_link_live  = i_link_up & ~stale_r & i_link_enable;

  // ===========================================================================
  // Upstream link-down detect
  // ===========================================================================
  // A stale port 0 link never counts as up, so its late fall does not reset
  // the core again.
  logic              link_up_r;
  logic              link_fall;
  logic [HOLD_W-1:0] hold_r;
  logic              hold_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r <= 1'b0;
    end else begin
      link_up_r <= i_link_up[0] && !stale_r[0];
    end
  end

  assign link_fall = link_up_r && !i_link_up[0];

  // ===========================================================================
  // Reset hold
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else if (link_fall) begin
      hold_r <= HOLD_W'(HOLD_CYCLES - 1);
    end else if (hold_r != '0) begin
      hold_r <= hold_r - HOLD_W'(1);
    end
  end

  // The hold is a flop, so the link-up input never reaches the reset tree in
  // the cycle it falls.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_active_r <= 1'b0;
    end else begin
      hold_active_r <= link_fall || (hold_r != '0);
    end
  end

  assign rst_n_core     = i_rst_n && !hold_active_r;
  assign o_rst_n_core   = rst_n_core;
  assign o_up_hot_reset = hold_active_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_core_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rst_n_core);
  a_fall_resets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_fall |=> !o_rst_n_core);
  a_hold_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    link_fall |=> !o_rst_n_core [*HOLD_CYCLES]);
  a_stale_not_live :
  assert property (@(posedge i_clk) (o_link_stale & o_link_live) == '0);
  a_stale_fall_no_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_link_stale[0] |=> i_link_up[0] || !link_fall);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_chk
    a_stale_set_in_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rst_n_core && !stale_r[p] |=> !stale_r[p]);
  end
`endif

endmodule
