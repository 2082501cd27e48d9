// =============================================================================
// csw_fc_update_miter.sv : product against mutant, UpdateFC request output
// =============================================================================

module csw_fc_update_miter (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_link_up,
  input logic i_tick,
  input logic i_bump,
  input logic i_ack
);

  logic req_product;
  logic req_mutant;
  logic started = 1'b0;

  csw_fc_update u_product (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_link_up (i_link_up),
    .i_tick    (i_tick),
    .i_bump    (i_bump),
    .o_req     (req_product),
    .i_ack     (i_ack)
  );

  csw_fc_update_mutant u_mutant (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_link_up (i_link_up),
    .i_tick    (i_tick),
    .i_bump    (i_bump),
    .o_req     (req_mutant),
    .i_ack     (i_ack)
  );

  // Both copies start in reset, every input is free afterwards
  always @(posedge i_clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!i_rst_n);
    end else begin
      assert (req_product == req_mutant);
    end
  end

endmodule
