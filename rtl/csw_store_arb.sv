// =============================================================================
// csw_store_arb.sv : round-robin slot arbiter with binary select
// =============================================================================

module csw_store_arb #(
  parameter  int N     = 4,
  localparam int SEL_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [    N-1:0] i_req,
  input  logic             i_advance,  // grant taken, move priority past it
  output logic             o_valid,
  output logic [SEL_W-1:0] o_sel
);

  // ===========================================================================
  // Priority from the pointer upward, then wrap to the lowest request
  // ===========================================================================
  // mask_r marks the requesters at or above the priority position
  logic [    N-1:0] mask_r;
  logic [    N-1:0] upper;
  logic [SEL_W-1:0] upper_sel;
  logic [SEL_W-1:0] lower_sel;

  assign upper = i_req & mask_r;

  always_comb begin
    upper_sel = '0;
    lower_sel = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (upper[i]) begin
        upper_sel = SEL_W'(i);
      end
      if (i_req[i]) begin
        lower_sel = SEL_W'(i);
      end
    end
  end

  assign o_valid = |i_req;
  assign o_sel   = (|upper) ? upper_sel : lower_sel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_advance && o_valid) begin
      for (int i = 0; i < N; i++) begin
        mask_r[i] <= (SEL_W'(i) > o_sel);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_sel_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || i_req[o_sel]);
  a_mask_thermometer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (mask_r & (mask_r << 1)) == (mask_r << 1) || mask_r == '0);
`endif

endmodule
