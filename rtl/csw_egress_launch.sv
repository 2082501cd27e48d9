// =============================================================================
// csw_egress_launch.sv : egress class arbitration and credit check
// =============================================================================

module csw_egress_launch
  import csw_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Own list heads
  input  logic  [NUM_CLS-1:0] i_head_valid,
  input  logic  [NUM_CLS-1:0] i_head_eligible,
  input  desc_t [NUM_CLS-1:0] i_head_desc,
  output logic  [NUM_CLS-1:0] o_deq,

  // Partner credits
  input  logic [    NUM_CLS-1:0]              i_tx_hdr_inf,
  input  logic [    NUM_CLS-1:0][HCRED_W-1:0] i_tx_hdr_avail,
  input  logic [    NUM_CLS-1:0]              i_tx_data_inf,
  input  logic [    NUM_CLS-1:0][DCRED_W-1:0] i_tx_data_avail,
  output logic                                o_tx_cons_valid,
  output logic [            1:0]              o_tx_cons_cls,
  output logic [TLP_DCRED_W-1:0]              o_tx_cons_data,

  // Link state and room behind the launch
  input  logic i_link_up,
  input  logic i_flush,
  input  logic i_pend_valid,
  input  logic i_tlp_room,
  output logic o_live,

  output logic        o_launch,
  output logic  [1:0] o_launch_cls,
  output desc_t       o_launch_desc
);

  // ===========================================================================
  // Weights
  // ===========================================================================
  localparam logic [1:0] WEIGHT_P = 2'd2;
  localparam logic [1:0] WEIGHT_NP = 2'd1;
  localparam logic [1:0] WEIGHT_CPL = 2'd2;

  if (NUM_CLS != 3) begin : g_bad_class
    $error("csw_egress_launch: class order assumes three classes");
  end

  if ((WEIGHT_P == 2'd0) || (WEIGHT_NP == 2'd0) || (WEIGHT_CPL == 2'd0) ||
      (WEIGHT_P > 2'd2) || (WEIGHT_NP > 2'd2) || (WEIGHT_CPL > 2'd2)) begin : g_bad_weight
    $error("csw_egress_launch: class weights must be one or two");
  end

  function automatic logic [1:0] class_weight(input logic [1:0] cls);
    case (cls)
      CLS_P:   return WEIGHT_P;
      CLS_NP:  return WEIGHT_NP;
      default: return WEIGHT_CPL;
    endcase
  endfunction

  // Class order P, NP, CPL, then P again
  function automatic logic [1:0] class_after(input logic [1:0] cls);
    return {cls[0], !(cls[1] || cls[0])};
  endfunction

  // Available credits at least those needed. The highest differing bit
  // decides, written as a ripple of multiplexers because the adder form of
  // the compare is three times larger.
  function automatic logic credits_cover(input logic [TLP_DCRED_W-1:0] avail,
                                         input logic [TLP_DCRED_W-1:0] need);
    logic enough;
    enough = 1'b1;
    for (int b = 0; b < TLP_DCRED_W; b++) begin
      enough = (avail[b] ^ need[b]) ? avail[b] : enough;
    end
    return enough;
  endfunction

  // ===========================================================================
  // Link state
  // ===========================================================================
  // The launch decision sees link-up one cycle late, which keeps the input
  // off the dequeue path into the queue. A TLP launched in the cycle the link
  // falls is dropped with the others, and its consumption is not reported.
  // A flush counts as the link falling, because Link Disable starts it while
  // link-up is still high.
  logic live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= i_link_up && !i_flush;
    end
  end

  assign o_live = live_r;

  // ===========================================================================
  // Credit check and class arbitration
  // ===========================================================================
  logic [NUM_CLS-1:0] hdr_ok;
  logic [NUM_CLS-1:0] data_ok;
  logic [NUM_CLS-1:0] cls_ready;
  logic               launch_room;
  logic               launch;
  logic [        1:0] launch_cls;

  logic [        1:0] rr_ptr_r;
  logic               rr_again_r;
  logic [        1:0] rr_ptr_nxt;
  logic               rr_again_nxt;

  // A TLP needs at most 32 data credits, so only the low bits are compared
  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      hdr_ok[c] = i_tx_hdr_inf[c] || (i_tx_hdr_avail[c] != '0);
      data_ok[c]   = i_tx_data_inf[c] ||
                     (i_tx_data_avail[c][DCRED_W-1:TLP_DCRED_W] != '0) ||
                     credits_cover(i_tx_data_avail[c][TLP_DCRED_W-1:0], i_head_desc[c].tx_data);
      cls_ready[c] = i_head_valid[c] && i_head_eligible[c] && (i_flush || (hdr_ok[c] && data_ok[c]));
    end
  end

  // Launch room is all registered, so the read grant never reaches o_deq.
  // A flush launches without credits or link, and every such TLP is dropped.
  assign launch_room = (live_r || i_flush) && !i_pend_valid && i_tlp_room;
  assign launch      = launch_room && (cls_ready != '0);

  // Rotating priority from the class holding the turn
  always_comb begin
    logic [1:0] cls;
    logic       found;
    launch_cls = rr_ptr_r;
    found      = 1'b0;
    cls        = rr_ptr_r;
    for (int k = 0; k < NUM_CLS; k++) begin
      if (!found && cls_ready[cls]) begin
        launch_cls = cls;
        found      = 1'b1;
      end
      cls = class_after(cls);
    end
  end

  // Weighted turn, a class keeps the turn until it has used its weight.
  // Weights are one or two, so one flop tells whether the turn is half used.
  always_comb begin
    logic turn_done;
    turn_done    = ((launch_cls == rr_ptr_r) && rr_again_r) || (class_weight(launch_cls) == 2'd1);
    rr_ptr_nxt   = rr_ptr_r;
    rr_again_nxt = rr_again_r;
    if (launch) begin
      rr_ptr_nxt   = turn_done ? class_after(launch_cls) : launch_cls;
      rr_again_nxt = !turn_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_ptr_r   <= CLS_P;
      rr_again_r <= 1'b0;
    end else begin
      rr_ptr_r   <= rr_ptr_nxt;
      rr_again_r <= rr_again_nxt;
    end
  end

  // ===========================================================================
  // Launch outputs
  // ===========================================================================
  always_comb begin
    o_deq             = '0;
    o_deq[launch_cls] = launch;
  end

  assign o_launch = launch;
  assign o_launch_cls = launch_cls;
  assign o_launch_desc = (launch_cls == CLS_P)  ? i_head_desc[CLS_P]
                       : (launch_cls == CLS_NP) ? i_head_desc[CLS_NP]
                                                : i_head_desc[CLS_CPL];

  assign o_tx_cons_valid = launch && i_link_up && !i_flush;
  assign o_tx_cons_cls = launch_cls;
  assign o_tx_cons_data = o_launch_desc.tx_data;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [NUM_CLS-1:0] chk_hdr_ok;
  logic [NUM_CLS-1:0] chk_data_ok;

  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      chk_hdr_ok[c] = i_tx_hdr_inf[c] || (i_tx_hdr_avail[c] >= HCRED_W'(1));
      chk_data_ok[c] = i_tx_data_inf[c] || (32'(i_tx_data_avail[c]) >= 32'(i_head_desc[c].tx_data));
    end
  end

  a_deq_valid_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_deq & ~i_head_valid) == '0);
  a_deq_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_deq & ~i_head_eligible) == '0);
  a_deq_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_deq));
  a_cons_with_deq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_cons_valid == ((o_deq != '0) && i_link_up && !i_flush));
  a_launch_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_deq != '0) && !i_flush |-> chk_hdr_ok[o_tx_cons_cls] && chk_data_ok[o_tx_cons_cls]);
  a_launch_link_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_cons_valid |-> i_link_up);
  a_deq_link_seen_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_deq != '0) |-> $past(
      i_link_up
  ) || i_flush);
  a_launch_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch |-> i_tlp_room && !i_pend_valid);

  // Posted progress, also proved by formal/posted_progress_*.sby. A posted
  // head waits while it is valid with partner credits on a live link and is
  // not launched. It launches in every cycle with launch room, unless another
  // class takes the cycle, which it can do three times.
  logic       posted_waiting;
  logic [1:0] others_r;

  assign posted_waiting = i_link_up && !i_flush && i_head_valid[CLS_P] && i_head_eligible[CLS_P] &&
                          chk_hdr_ok[CLS_P] && chk_data_ok[CLS_P] && !o_deq[CLS_P];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !posted_waiting) begin
      others_r <= '0;
    end else if (launch && others_r != '1) begin
      others_r <= others_r + 2'd1;
    end
  end

  a_posted_room_launch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) posted_waiting && launch_room |-> launch);
  a_posted_turns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(posted_waiting && others_r == 2'd3 && launch_room));
`endif

endmodule
