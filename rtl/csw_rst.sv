// =============================================================================
// csw_rst.sv : core reset from block reset and upstream link-down
// =============================================================================

module csw_rst
  import csw_pkg::*;
#(
  parameter int HOLD_CYCLES = 8
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_up_link_up,
  output logic o_rst_n_core,
  output logic o_up_hot_reset
);

  // The counter runs from HOLD_CYCLES-1 down to 0 behind the hold flop
  localparam int HOLD_W = (HOLD_CYCLES > 2) ? $clog2(HOLD_CYCLES) : 1;

  // ===========================================================================
  // Upstream link-down detect
  // ===========================================================================
  logic              link_up_r;
  logic              link_fall;
  logic [HOLD_W-1:0] hold_r;
  logic              hold_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r <= 1'b0;
    end else begin
      link_up_r <= i_up_link_up;
    end
  end

  assign link_fall = link_up_r && !i_up_link_up;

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

  assign o_rst_n_core   = i_rst_n && !hold_active_r;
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
`endif

endmodule
