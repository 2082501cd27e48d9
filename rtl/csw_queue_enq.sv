// =============================================================================
// csw_queue_enq.sv : enqueue arbitration and stage register
// =============================================================================

module csw_queue_enq
  import csw_pkg::*;
#(
  parameter int NE = NUM_PORTS + 1
) (
  input  logic                      i_clk,
  input  logic                      i_rst_n,

  // Enqueuers
  input  logic [NE-1:0]             i_enq_valid,
  output logic [NE-1:0]             o_enq_ready,
  input  logic [NE-1:0][PORT_W-1:0] i_enq_port,
  input  logic [NE-1:0][1:0]        i_enq_cls,
  input  desc_t [NE-1:0]            i_enq_desc,

  // Stage towards the lists
  output logic                      o_valid,
  output logic [PORT_W-1:0]         o_port,
  output logic [1:0]                o_cls,
  output desc_t                     o_desc,
  input  logic                      i_take
);

  localparam int NE_W = $clog2(NE);

  // ===========================================================================
  // Round robin over the enqueuers
  // ===========================================================================
  logic [NE_W-1:0] ptr_r;
  logic [NE_W-1:0] pick;
  logic            any;
  logic            room;
  logic            accept;
  logic [PORT_W-1:0] pick_port;
  logic [1:0]      pick_cls;
  desc_t           pick_desc;

  // Lowest requester at or after the pointer, else the lowest overall
  always_comb begin
    pick = '0;
    any  = 1'b0;
    for (int i = NE - 1; i >= 0; i--) begin
      if (i_enq_valid[i]) begin
        pick = NE_W'(i);
        any  = 1'b1;
      end
    end
    for (int i = NE - 1; i >= 0; i--) begin
      if (i_enq_valid[i] && NE_W'(i) >= ptr_r) begin
        pick = NE_W'(i);
      end
    end
  end

  assign pick_port = i_enq_port[pick];
  assign pick_cls  = i_enq_cls[pick];
  assign pick_desc = i_enq_desc[pick];

  assign room   = !o_valid || i_take;
  assign accept = room && any;

  always_comb begin
    o_enq_ready = '0;
    o_enq_ready[pick] = accept;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
    end else if (accept) begin
      ptr_r <= (pick == NE_W'(NE - 1)) ? '0 : pick + 1'b1;
    end
  end

  // ===========================================================================
  // Stage register
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= accept || (o_valid && !i_take);
    end
  end

  // The queue writes the stamp, so the stage does not hold it
  desc_t stage_desc_r;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      o_port       <= pick_port;
      o_cls        <= pick_cls;
      stage_desc_r <= pick_desc;
    end
  end

  always_comb begin
    o_desc       = stage_desc_r;
    o_desc.stamp = '0;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_accept : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(o_enq_ready & i_enq_valid));
  a_ready_with_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_enq_ready & ~i_enq_valid) == '0);
  a_take_full : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> o_valid);
  a_accept_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_enq_ready != '0) |-> room);
  a_stage_loaded : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |=> o_valid && o_port == $past(pick_port) && o_cls == $past(pick_cls) &&
               stage_desc_r == $past(pick_desc));
  a_stage_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_take |=> o_valid && $stable(o_port) && $stable(o_cls) && $stable(o_desc));

  // A waiting enqueuer is taken before any other enqueuer is taken twice
  logic [NE-1:0][NE_W:0] passed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
    end else begin
      for (int i = 0; i < NE; i++) begin
        if (!i_enq_valid[i] || o_enq_ready[i]) begin
          passed_r[i] <= '0;
        end else if (accept) begin
          passed_r[i] <= passed_r[i] + 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < NE; i++) begin : g_fair_chk
    a_fair : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(passed_r[i]) < NE);
  end
`endif

endmodule
