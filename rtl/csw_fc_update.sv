// =============================================================================
// csw_fc_update.sv : UpdateFC request for one port and class
// =============================================================================

module csw_fc_update #(
  parameter int GAP = 16
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_link_up,
  input  logic i_tick,     // periodic refresh
  input  logic i_bump,     // limit changes at this edge
  output logic o_req,
  input  logic i_ack,
  output logic o_dirty     // limit differs from the last one sent
);

  localparam int GAP_W = $clog2(GAP);

  logic             dirty_r;
  logic [GAP_W-1:0] since_ack_r;
  logic             req_r;
  logic             gap_done;

  assign gap_done = (since_ack_r == GAP_W'(GAP - 1));

  // ===========================================================================
  // Limit changed since the last acknowledge
  // ===========================================================================
  // The DLLP carries the limit presented in the ack cycle, and a bump lands at
  // the edge after it, so a bump in the ack cycle keeps the class dirty.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      dirty_r <= 1'b0;
    end else begin
      dirty_r <= (dirty_r && !i_ack) || i_bump;
    end
  end

  // ===========================================================================
  // Spacing after an acknowledge
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      since_ack_r <= GAP_W'(GAP - 1);
    end else if (i_ack) begin
      since_ack_r <= '0;
    end else if (!gap_done) begin
      since_ack_r <= since_ack_r + 1'b1;
    end
  end

  // ===========================================================================
  // Request, held until acknowledged
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      req_r <= 1'b0;
    end else if (i_ack) begin
      req_r <= 1'b0;
    end else if (i_tick || (dirty_r && gap_done)) begin
      req_r <= 1'b1;
    end
  end

  assign o_req   = req_r;
  assign o_dirty = dirty_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (GAP < 2) begin : g_gap_check
    $error("csw_fc_update: GAP must be at least 2");
  end

  a_ack_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up) i_ack |-> o_req);
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_req && !i_ack && i_link_up |=> o_req || !i_link_up);
  a_gap_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_req
  ) && !$past(
      i_tick
  ) |-> gap_done);
`endif

endmodule
