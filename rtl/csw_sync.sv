// =============================================================================
// csw_sync.sv : two-flop synchronizer for asynchronous inputs
// =============================================================================

module csw_sync #(
  parameter int WIDTH = 1
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [WIDTH-1:0] i_async,
  output logic [WIDTH-1:0] o_sync
);

  // Two ordinary library flops, because ASAP7 has no synchronizer cell and
  // no flow step inserts one. The synchronous reset puts a gate in front of
  // each stage, which takes part of the first stage's settling time.
  logic [WIDTH-1:0] meta_r;
  logic [WIDTH-1:0] sync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= '0;
      sync_r <= '0;
    end else begin
      meta_r <= i_async;
      sync_r <= meta_r;
    end
  end

  assign o_sync = sync_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_reset_low :
  assert property (@(posedge i_clk) !i_rst_n |=> (o_sync == '0));
  a_two_stages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |=> (o_sync == $past(
      i_async, 2
  )));
`endif

endmodule
