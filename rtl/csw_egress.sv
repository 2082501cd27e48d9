// =============================================================================
// csw_egress.sv : egress port, launch, chain reader and TLP slots
// =============================================================================

module csw_egress
  import csw_pkg::*;
#(
  parameter int PORT_ID = 0,
  parameter int BEAT_DW = UP_DW
) (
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

  // Cell reader
  output logic                   o_rd_req,
  output rd_op_e                 o_rd_op,
  output logic   [   CELL_W-1:0] o_rd_cell,
  input  logic                   i_rd_gnt,
  input  logic                   i_rd_valid,
  input  logic   [CELL_BITS-1:0] i_rd_data,
  input  link_t                  i_rd_link,

  // Head free, on the store's last reader slot
  output logic              o_head_free,
  output logic [CELL_W-1:0] o_head_cell,
  input  logic              i_head_gnt,

  // Credit return to the source
  output logic                   o_ret_valid,
  output logic [      SRC_W-1:0] o_ret_src,
  output logic [            1:0] o_ret_cls,
  output logic [TLP_DCRED_W-1:0] o_ret_data,
  input  logic                   i_ret_ready,

  // TX stream
  input  logic                  i_link_up,
  output logic                  o_tx_valid,
  input  logic                  i_tx_ready,
  output logic [BEAT_DW*32-1:0] o_tx_data,
  output logic [   BEAT_DW-1:0] o_tx_dwen,
  output logic                  o_tx_sop,
  output logic                  o_tx_eop,

  // Link-down flush
  input  logic          i_flush,
  output logic          o_idle,
  output logic          o_drop_valid,
  output logic    [1:0] o_drop_cls,
  output logic          o_ur_valid,
  input  logic          i_ur_ready,
  output ur_req_t       o_ur
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam bit WIDE = (BEAT_DW == CELL_DW);
  localparam int BEAT_BITS = BEAT_DW * 32;

  // Two skid cells carry one cell per cycle on port 0 and one cell every two
  // cycles on ports 1 to 4, with one cycle of grant wait on ports 1 to 4.
  localparam int SKID_CELLS = 2;
  localparam int TLP_SLOTS = WIDE ? 4 : 3;

  // Port 0 is never flushed, because its link-down resets the core
  localparam bit FLUSH_EN = !WIDE;

  if ((PORT_ID == 0) != WIDE) begin : g_bad_width
    $error("csw_egress: port 0 takes full cells per beat, ports 1 to 4 half cells");
  end

`ifndef SYNTHESIS
  if (!FLUSH_EN) begin : g_no_flush_check
    a_no_flush :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_flush);
  end
`endif

  // ===========================================================================
  // Launch
  // ===========================================================================
  logic        flush;
  logic        live;
  logic        launch;
  logic  [1:0] launch_cls;
  desc_t       launch_desc;
  logic        pend_valid;
  logic        tlp_room;

  assign flush = FLUSH_EN && i_flush;

  csw_egress_launch u_launch (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_head_valid   (i_head_valid),
    .i_head_eligible(i_head_eligible),
    .i_head_desc    (i_head_desc),
    .o_deq          (o_deq),
    .i_tx_hdr_inf   (i_tx_hdr_inf),
    .i_tx_hdr_avail (i_tx_hdr_avail),
    .i_tx_data_inf  (i_tx_data_inf),
    .i_tx_data_avail(i_tx_data_avail),
    .o_tx_cons_valid(o_tx_cons_valid),
    .o_tx_cons_cls  (o_tx_cons_cls),
    .o_tx_cons_data (o_tx_cons_data),
    .i_link_up      (i_link_up),
    .i_flush        (flush),
    .i_pend_valid   (pend_valid),
    .i_tlp_room     (tlp_room),
    .o_live         (live),
    .o_launch       (launch),
    .o_launch_cls   (launch_cls),
    .o_launch_desc  (launch_desc)
  );

  // ===========================================================================
  // Chain reader and output register
  // ===========================================================================
  logic                 keep;
  logic                 tx_open;
  logic                 out_block;
  logic                 out_valid;
  logic                 out_sop;
  logic                 out_eop;
  logic [BEAT_BITS-1:0] out_data;
  logic [  BEAT_DW-1:0] out_dwen;
  logic                 beat_take;
  logic                 tlp_end;
  logic                 reader_empty;
  logic                 ur_take;

  csw_egress_reader #(
    .BEAT_DW   (BEAT_DW),
    .SKID_CELLS(SKID_CELLS)
  ) u_reader (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_launch     (launch),
    .i_launch_desc(launch_desc),
    .o_pend_valid (pend_valid),
    .o_rd_req     (o_rd_req),
    .o_rd_op      (o_rd_op),
    .o_rd_cell    (o_rd_cell),
    .i_rd_gnt     (i_rd_gnt),
    .i_rd_valid   (i_rd_valid),
    .i_rd_data    (i_rd_data),
    .i_rd_link    (i_rd_link),
    .i_tx_ready   (i_tx_ready),
    .i_keep       (keep),
    .i_out_block  (out_block),
    .o_out_valid  (out_valid),
    .o_out_sop    (out_sop),
    .o_out_eop    (out_eop),
    .o_out_data   (out_data),
    .o_out_dwen   (out_dwen),
    .o_beat_take  (beat_take),
    .o_tlp_end    (tlp_end),
    .o_empty      (reader_empty)
  );

  // ===========================================================================
  // TLP slots, head free, credit return and flush
  // ===========================================================================
  csw_egress_slots #(
    .TLP_SLOTS(TLP_SLOTS),
    .FLUSH_EN (FLUSH_EN)
  ) u_slots (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_launch     (launch),
    .i_launch_cls (launch_cls),
    .i_launch_desc(launch_desc),
    .o_tlp_room   (tlp_room),
    .i_live       (live),
    .i_link_up    (i_link_up),
    .i_flush      (flush),
    .o_keep       (keep),
    .o_tx_open    (tx_open),
    .i_out_valid  (out_valid),
    .i_out_sop    (out_sop),
    .i_out_first  (out_data[63:0]),
    .i_beat_take  (beat_take),
    .i_tlp_end    (tlp_end),
    .o_out_block  (out_block),
    .o_head_free  (o_head_free),
    .o_head_cell  (o_head_cell),
    .i_head_gnt   (i_head_gnt),
    .o_ret_valid  (o_ret_valid),
    .o_ret_src    (o_ret_src),
    .o_ret_cls    (o_ret_cls),
    .o_ret_data   (o_ret_data),
    .i_ret_ready  (i_ret_ready),
    .o_drop_valid (o_drop_valid),
    .o_drop_cls   (o_drop_cls),
    .o_ur_valid   (o_ur_valid),
    .i_ur_ready   (i_ur_ready),
    .o_ur         (o_ur),
    .o_ur_take    (ur_take),
    .o_idle       (o_idle)
  );

  // ===========================================================================
  // TX stream
  // ===========================================================================
  assign o_tx_valid = out_valid && tx_open && !out_block;
  assign o_tx_data  = out_data;
  assign o_tx_dwen  = out_dwen;
  assign o_tx_sop   = out_sop;
  assign o_tx_eop   = out_eop;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic              in_tlp_r;
  logic [CELL_W-1:0] heads_q  [$];

  a_rd_gnt_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_gnt |-> o_rd_req);
  a_rd_op_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_req |-> o_rd_op != RD_FREE);
  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> reader_empty);
  a_flush_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush |-> !o_tx_valid);

  // TX stream rules
  a_tx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_valid && !i_tx_ready |=> !i_link_up || flush ||
      (o_tx_valid && $stable(
      o_tx_data
  ) && $stable(
      o_tx_dwen
  ) && $stable(
      o_tx_sop
  ) && $stable(
      o_tx_eop
  )));
  a_tx_link_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_link_up |-> !o_tx_valid);
  a_tx_dwen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_valid |-> (o_tx_dwen[0] && ((o_tx_dwen & (o_tx_dwen + 1'b1)) == '0) &&
                    (o_tx_eop || (&o_tx_dwen))));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up || flush) begin
      in_tlp_r <= 1'b0;
    end else if (o_tx_valid && i_tx_ready) begin
      in_tlp_r <= !o_tx_eop;
    end
  end

  a_sop_pairing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_valid && i_tx_ready |-> (o_tx_sop == !in_tlp_r));

  // Head cells freed once each, in launch order, never by a body read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      heads_q.delete();
    end else begin
      if (o_head_free && i_head_gnt) begin
        a_head_free_once : assert (heads_q.size() != 0 && heads_q[0] == o_head_cell);
        if (heads_q.size() != 0) begin
          void'(heads_q.pop_front());
        end
      end
      if (ur_take) begin
        a_head_kept_once : assert (heads_q.size() != 0 && heads_q[0] == o_ur.head_cell);
        if (heads_q.size() != 0) begin
          void'(heads_q.pop_front());
        end
      end
      if (o_rd_req && i_rd_gnt && o_rd_op == RD_READ_FREE) begin
        foreach (heads_q[i]) begin
          a_body_not_head : assert (heads_q[i] != o_rd_cell);
        end
      end
      if (launch) begin
        heads_q.push_back(launch_desc.cell0);
      end
    end
  end

`endif

endmodule
