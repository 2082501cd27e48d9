// =============================================================================
// csw_rr_arb.sv : round-robin arbiter with one-hot grant
// =============================================================================

module csw_rr_arb #(
  parameter int N = 4
) (
  input  logic         i_clk,
  input  logic         i_rst_n,
  input  logic [N-1:0] i_req,
  input  logic         i_advance,                  // grant taken, move priority past it
  output logic [N-1:0] o_gnt
);

  // ---------------------------------------------------------------------------
  // Priority pointer, one-hot, starts at requester 0
  // ---------------------------------------------------------------------------
  logic [N-1:0] prio_r;
  logic [N-1:0] prio_nxt;

  // Double-width scan from the priority position
  logic [2*N-1:0] req_dbl;
  logic [2*N-1:0] gnt_dbl;

  assign req_dbl = {i_req, i_req};

  always_comb begin
    logic [2*N-1:0] mask;
    mask    = {{N{1'b0}}, prio_r} - 1'b1;
    mask    = ~mask;                               // bits at or above the pointer
    gnt_dbl = req_dbl & mask;
    gnt_dbl = gnt_dbl & ~(gnt_dbl - 1'b1);         // lowest set bit
    o_gnt   = gnt_dbl[N-1:0] | gnt_dbl[2*N-1:N];
  end

  assign prio_nxt = (i_advance && |o_gnt) ? {o_gnt[N-2:0], o_gnt[N-1]} : prio_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_r <= N'(1);
    end else begin
      prio_r <= prio_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_onehot_gnt : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(o_gnt));
  a_gnt_requested : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_gnt & ~i_req) == '0);
  a_gnt_when_req : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |i_req |-> |o_gnt);
  a_prio_onehot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot(prio_r));
`endif

endmodule
