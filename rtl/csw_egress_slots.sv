// =============================================================================
// csw_egress_slots.sv : egress TLP slots, head free, return, flush handover
// =============================================================================

module csw_egress_slots
  import csw_pkg::*;
#(
  parameter int TLP_SLOTS = 4,
  parameter bit FLUSH_EN  = 1'b0
) (
  input logic i_clk,
  input logic i_rst_n,

  // Launched TLP
  input  logic        i_launch,
  input  logic  [1:0] i_launch_cls,
  input  desc_t       i_launch_desc,
  output logic        o_tlp_room,

  // Link state
  input  logic i_live,
  input  logic i_link_up,
  input  logic i_flush,
  output logic o_keep,
  output logic o_tx_open,

  // Output register
  input  logic        i_out_valid,
  input  logic        i_out_sop,
  input  logic [63:0] i_out_first,
  input  logic        i_beat_take,
  input  logic        i_tlp_end,
  output logic        o_out_block,

  // Head free
  output logic              o_head_free,
  output logic [CELL_W-1:0] o_head_cell,
  input  logic              i_head_gnt,

  // Credit return to the source
  output logic                   o_ret_valid,
  output logic [      SRC_W-1:0] o_ret_src,
  output logic [            1:0] o_ret_cls,
  output logic [TLP_DCRED_W-1:0] o_ret_data,
  input  logic                   i_ret_ready,

  // Link-down flush
  output logic          o_drop_valid,
  output logic    [1:0] o_drop_cls,
  output logic          o_ur_valid,
  input  logic          i_ur_ready,
  output ur_req_t       o_ur,
  output logic          o_ur_take,
  output logic          o_idle
);

  localparam int TLP_CNT_W = $clog2(TLP_SLOTS + 1);
  localparam int TLP_PTR_W = $clog2(TLP_SLOTS);

  function automatic logic [TLP_PTR_W-1:0] tlp_after(input logic [TLP_PTR_W-1:0] ptr);
    return (ptr == TLP_PTR_W'(TLP_SLOTS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // ===========================================================================
  // TLP slots
  // ===========================================================================
  // A TLP holds its slot from launch until its head cell is freed or handed
  // over. Slots end and leave in launch order, so the end pointer names the
  // TLP whose beats are in the output register, and the read pointer the
  // next head to serve.
  logic [     CELL_W-1:0] tlp_cell_r    [TLP_SLOTS];
  logic [      SRC_W-1:0] tlp_ret_src_r [TLP_SLOTS];
  logic [            1:0] tlp_ret_cls_r [TLP_SLOTS];
  logic [TLP_DCRED_W-1:0] tlp_ret_data_r[TLP_SLOTS];
  logic [  TLP_PTR_W-1:0] tlp_wr_r;
  logic [  TLP_PTR_W-1:0] tlp_out_r;
  logic [  TLP_PTR_W-1:0] tlp_rd_r;
  logic [  TLP_CNT_W-1:0] tlp_count_r;
  logic [  TLP_CNT_W-1:0] ended_r;
  logic [  TLP_CNT_W-1:0] drop_cnt_r;
  logic [  TLP_CNT_W-1:0] drop_cnt_nxt;
  logic                   keep_r;
  logic                   tx_open;
  logic                   head_ended;
  logic                   head_ur;
  logic                   head_free;
  logic                   head_take;
  logic                   ur_take;
  logic                   head_pop;

  logic                   ret_valid_r;
  logic [      SRC_W-1:0] ret_src_r;
  logic [            1:0] ret_cls_r;
  logic [TLP_DCRED_W-1:0] ret_data_r;

  assign o_tlp_room = (tlp_count_r != TLP_CNT_W'(TLP_SLOTS));
  assign head_pop   = head_take || ur_take;

  // Pointers and counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tlp_wr_r    <= '0;
      tlp_out_r   <= '0;
      tlp_rd_r    <= '0;
      tlp_count_r <= '0;
      ended_r     <= '0;
    end else begin
      if (i_launch) begin
        tlp_wr_r <= tlp_after(tlp_wr_r);
      end
      if (i_tlp_end) begin
        tlp_out_r <= tlp_after(tlp_out_r);
      end
      if (head_pop) begin
        tlp_rd_r <= tlp_after(tlp_rd_r);
      end
      tlp_count_r <= tlp_count_r + TLP_CNT_W'(i_launch) - TLP_CNT_W'(head_pop);
      ended_r     <= ended_r + TLP_CNT_W'(i_tlp_end) - TLP_CNT_W'(head_pop);
    end
  end

  // Entries are read only between launch and pop, so they need no reset
  always_ff @(posedge i_clk) begin
    if (i_launch) begin
      tlp_cell_r[tlp_wr_r]     <= i_launch_desc.cell0;
      tlp_ret_src_r[tlp_wr_r]  <= i_launch_desc.ret_src;
      tlp_ret_cls_r[tlp_wr_r]  <= i_launch_desc.ret_cls;
      tlp_ret_data_r[tlp_wr_r] <= i_launch_desc.ret_data;
    end
  end

  // ===========================================================================
  // Link-down drop
  // ===========================================================================
  // Every TLP launched before the link was seen down is dropped whole,
  // because its credits were taken from the old partner and part of it may
  // already have gone out. Its beats are drained with tx_valid low.
  always_comb begin
    drop_cnt_nxt = drop_cnt_r;
    if (!i_live) begin
      drop_cnt_nxt = tlp_count_r - ended_r - TLP_CNT_W'(i_tlp_end);
    end else if (i_tlp_end && (drop_cnt_r != '0)) begin
      drop_cnt_nxt = drop_cnt_r - TLP_CNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_cnt_r <= '0;
      keep_r     <= 1'b0;
    end else begin
      drop_cnt_r <= drop_cnt_nxt;
      keep_r     <= i_link_up && !i_flush && (drop_cnt_nxt == '0);
    end
  end

  // The link-up and flush inputs gate the stream directly, because the drop
  // state only follows them a cycle later.
  assign tx_open     = keep_r && i_link_up && !i_flush;
  assign o_keep      = keep_r;
  assign o_tx_open   = tx_open;

  // ===========================================================================
  // Head free and credit return
  // ===========================================================================
  // A return still presented holds the next head free back. Only the flop is
  // looked at, so the return ready never reaches the free request.
  assign head_ended  = (ended_r != '0);
  assign head_free   = head_ended && !head_ur && !ret_valid_r;
  assign head_take   = head_free && i_head_gnt;
  assign o_head_free = head_free;
  assign o_head_cell = tlp_cell_r[tlp_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= head_take || (ret_valid_r && !i_ret_ready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_take) begin
      ret_src_r  <= tlp_ret_src_r[tlp_rd_r];
      ret_cls_r  <= tlp_ret_cls_r[tlp_rd_r];
      ret_data_r <= tlp_ret_data_r[tlp_rd_r];
    end
  end

  assign o_ret_valid = ret_valid_r;
  assign o_ret_src   = ret_src_r;
  assign o_ret_cls   = ret_cls_r;
  assign o_ret_data  = ret_data_r;
  assign o_ur_take   = ur_take;

  // Nothing launched is left, and the last return has been taken. A drop
  // pulse is never pending alone, because it rises with the return.
  assign o_idle      = (tlp_count_r == '0) && !ret_valid_r;

  // ===========================================================================
  // Link-down flush
  // ===========================================================================
  if (FLUSH_EN) begin : g_flush
    logic [      1:0]      tlp_cls_r    [TLP_SLOTS];
    logic                  tlp_drop_r   [TLP_SLOTS];
    logic                  end_drop;
    logic                  out_np;
    logic [      1:0]      head_cls;
    logic                  head_drop;
    logic                  drop_valid_r;
    logic                  drop_cpl_r;
    logic                  hdr_load;
    logic                  ur_hold_set;
    logic                  ur_hold_r;
    // verilator lint_off UNUSEDSIGNAL
    // Only the TC, attribute, requester and tag bits are taken
    logic [      7:0][7:0] first_bytes;
    // verilator lint_on UNUSEDSIGNAL
    logic [     15:0]      hdr_req_id_r;
    logic [TAG_W-1:0]      hdr_tag_r;
    logic [      2:0]      hdr_tc_r;
    logic [      2:0]      hdr_attr_r;

    // A TLP is sent only when its end beat leaves on an open stream
    assign end_drop = !tx_open;

    always_ff @(posedge i_clk) begin
      if (i_launch) begin
        tlp_cls_r[tlp_wr_r] <= i_launch_cls;
      end
      if (i_tlp_end) begin
        tlp_drop_r[tlp_out_r] <= end_drop;
      end
    end

    // Dropped request at the head, handed over with its head cell
    assign head_cls  = tlp_cls_r[tlp_rd_r];
    assign head_drop = tlp_drop_r[tlp_rd_r];
    assign head_ur   = head_ended && head_drop && (head_cls == CLS_NP);
    assign ur_take   = head_ur && i_ur_ready;

    // Posted and completion drops, counted once freed
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        drop_valid_r <= 1'b0;
      end else begin
        drop_valid_r <= head_take && head_drop;
      end
    end

    always_ff @(posedge i_clk) begin
      if (head_take) begin
        drop_cpl_r <= (head_cls == CLS_CPL);
      end
    end

    assign o_drop_valid = drop_valid_r;
    assign o_drop_cls   = drop_cpl_r ? CLS_CPL : CLS_P;

    // Request header fields, taken from every request's first beat because
    // the link can fall after that beat has gone out. One request at a time
    // is held for its handover, so the first beat of the next one waits.
    assign out_np       = (tlp_cls_r[tlp_out_r] == CLS_NP);
    assign o_out_block  = ur_hold_r && i_out_valid && i_out_sop && out_np;
    assign hdr_load     = i_beat_take && i_out_sop && out_np;
    assign ur_hold_set  = i_tlp_end && out_np && end_drop;
    assign first_bytes  = i_out_first;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ur_hold_r <= 1'b0;
      end else if (ur_hold_set) begin
        ur_hold_r <= 1'b1;
      end else if (ur_take) begin
        ur_hold_r <= 1'b0;
      end
    end

    // Header bytes in wire order, byte k at bits 8k+7 to 8k
    always_ff @(posedge i_clk) begin
      if (hdr_load) begin
        hdr_tc_r     <= first_bytes[1][6:4];
        hdr_attr_r   <= {first_bytes[1][2], first_bytes[2][5:4]};
        hdr_req_id_r <= {first_bytes[4], first_bytes[5]};
        hdr_tag_r    <= {first_bytes[1][7], first_bytes[1][3], first_bytes[6]};
      end
    end

    assign o_ur_valid     = head_ur;
    assign o_ur.head_cell = tlp_cell_r[tlp_rd_r];
    assign o_ur.ret_src   = tlp_ret_src_r[tlp_rd_r];
    assign o_ur.ret_cls   = tlp_ret_cls_r[tlp_rd_r];
    assign o_ur.ret_data  = tlp_ret_data_r[tlp_rd_r];
    assign o_ur.req_id    = hdr_req_id_r;
    assign o_ur.tag       = hdr_tag_r;
    assign o_ur.tc        = hdr_tc_r;
    assign o_ur.attr      = hdr_attr_r;

`ifndef SYNTHESIS
    a_ur_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ur_valid && !i_ur_ready |=> o_ur_valid && $stable(
        o_ur
    ));
    a_ur_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ur_valid |-> ur_hold_r);
    a_hold_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ur_hold_set |-> !ur_hold_r);
    a_drop_class :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drop_valid |-> (o_drop_cls == CLS_P) || (o_drop_cls == CLS_CPL));
    a_drop_with_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drop_valid |-> o_ret_valid);
`endif
  end else begin : g_no_flush
    assign head_ur      = 1'b0;
    assign ur_take      = 1'b0;
    assign o_out_block  = 1'b0;
    assign o_drop_valid = 1'b0;
    assign o_drop_cls   = CLS_P;
    assign o_ur_valid   = 1'b0;
    assign o_ur         = '0;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_flush;
    assign unused_flush = ^{i_ur_ready, tlp_out_r, i_launch_cls, i_out_first, i_out_valid,
                            i_out_sop, i_beat_take};
    // verilator lint_on UNUSEDSIGNAL
  end

  // verilator lint_off UNUSEDSIGNAL
  // Only the head cell and the credits to return are kept
  logic unused_desc;
  assign unused_desc = ^i_launch_desc;
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_ended_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ended_r <= tlp_count_r);
  a_drop_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(drop_cnt_r) + 32'(ended_r) <= 32'(tlp_count_r));
  a_one_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(head_take && ur_take));
  a_launch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_launch |-> o_tlp_room);
  a_ret_after_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ret_valid == $past(
      head_take || (o_ret_valid && !i_ret_ready)
  ));
  a_ret_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ret_valid && !i_ret_ready |=> o_ret_valid && $stable(
      {o_ret_src, o_ret_cls, o_ret_data}
  ));
  a_head_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_head_free && !i_head_gnt |=> o_head_free && $stable(
      o_head_cell
  ));
  a_end_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tlp_end |-> ended_r < tlp_count_r);
`endif

endmodule
