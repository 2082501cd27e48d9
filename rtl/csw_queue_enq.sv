// =============================================================================
// csw_queue_enq.sv : round-robin choice of one enqueuer per cycle
// =============================================================================

module csw_queue_enq
  import csw_pkg::*;
#(
  parameter int NE = NUM_PORTS + 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Enqueuers
  input  logic  [NE-1:0]             i_enq_valid,
  output logic  [NE-1:0]             o_enq_ready,
  input  logic  [NE-1:0][PORT_W-1:0] i_enq_port,
  input  logic  [NE-1:0][       1:0] i_enq_cls,
  input  desc_t [NE-1:0]             i_enq_desc,

  // Chosen request, taken by the lists or held
  output logic               o_valid,
  output logic  [PORT_W-1:0] o_port,
  output logic  [       1:0] o_cls,
  output desc_t              o_desc,
  input  logic               i_take
);

  localparam int NE_W = $clog2(NE);

  // ===========================================================================
  // Round robin over the enqueuers
  // ===========================================================================
  // A request that is chosen and not taken keeps the pointer, so it stays
  // chosen until it is taken.
  logic [NE_W-1:0] ptr_r;
  logic [NE_W-1:0] pick;

  // Lowest requester at or after the pointer, else the lowest overall
  always_comb begin
    pick    = '0;
    o_valid = 1'b0;
    for (int i = NE - 1; i >= 0; i--) begin
      if (i_enq_valid[i]) begin
        pick    = NE_W'(i);
        o_valid = 1'b1;
      end
    end
    for (int i = NE - 1; i >= 0; i--) begin
      if (i_enq_valid[i] && NE_W'(i) >= ptr_r) begin
        pick = NE_W'(i);
      end
    end
  end

  assign o_port = i_enq_port[pick];
  assign o_cls  = i_enq_cls[pick];
  // The queue writes the stamp, so none is passed on
  always_comb begin
    o_desc       = i_enq_desc[pick];
    o_desc.stamp = '0;
  end

  always_comb begin
    o_enq_ready       = '0;
    o_enq_ready[pick] = i_take;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
    end else begin
      if (i_take) begin
        ptr_r <= (pick == NE_W'(NE - 1)) ? '0 : pick + 1'b1;
      end else if (o_valid) begin
        ptr_r <= pick;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_enq_ready));
  a_ready_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_enq_ready & ~i_enq_valid) == '0);
  a_take_chosen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid);
  a_held_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_take |=> o_valid);
  a_held_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_take |=> $stable(pick));

  // A waiting enqueuer is taken before any other enqueuer is taken twice
  logic [NE-1:0][NE_W:0] passed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
    end else begin
      for (int i = 0; i < NE; i++) begin
        if (!i_enq_valid[i] || o_enq_ready[i]) begin
          passed_r[i] <= '0;
        end else if (i_take) begin
          passed_r[i] <= passed_r[i] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < NE; i++) begin : g_fair_chk
    a_fair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(passed_r[i]) < NE);
  end
`endif

endmodule
