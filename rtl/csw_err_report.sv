// =============================================================================
// csw_err_report.sv : error status, ERR_ messages and drop counters
// =============================================================================

module csw_err_report
  import csw_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_sticky_rst_n,

  // Events
  input ing_evt_t [NUM_PORTS-1:0]      i_ing_evt,
  input logic     [NUM_PORTS-1:0]      i_drop_valid,
  input logic     [NUM_PORTS-1:0][1:0] i_drop_cls,
  input logic     [NUM_PORTS-1:0]      i_flush_ur,

  // Bridges
  input  bridge_err_cfg_t [NUM_PORTS-1:0] i_err_cfg,
  output bridge_err_set_t [NUM_PORTS-1:0] o_err_set,
  output err_cnt_t        [NUM_PORTS-1:0] o_err_cnt,

  // Messages to the local writer
  output logic     o_msg_valid,
  input  logic     i_msg_ready,
  output msg_gen_t o_msg
);

  // Severities, also the bit order of the pending flags
  localparam int NUM_SEV = 3;
  localparam int SEV_COR = 0;
  localparam int SEV_NONFATAL = 1;
  localparam int SEV_FATAL = 2;

  // Register bits set by the events
  localparam int DEV_COR = 0;
  localparam int DEV_NONFATAL = 1;
  localparam int DEV_FATAL = 2;
  localparam int DEV_UR = 3;
  localparam int ST_MASTER_PE = 8;
  localparam int ST_SIG_SERR = 14;
  localparam int ST_RCV_SERR = 14;
  localparam int ST_DETECT_PE = 15;

  localparam logic [ERR_CNT_W-1:0] CNT_MAX = '1;

  // Ripple incrementer, the carry out marks a saturated count
  function automatic logic [ERR_CNT_W:0] bump(input logic [ERR_CNT_W-1:0] value);
    logic [ERR_CNT_W:0] result;
    logic               carry;
    carry = 1'b1;
    for (int i = 0; i < ERR_CNT_W; i++) begin
      result[i] = value[i] ^ carry;
      carry     = carry && value[i];
    end
    result[ERR_CNT_W] = carry;
    return result;
  endfunction

  // ===========================================================================
  // Declarations
  // ===========================================================================
  logic [NUM_PORTS-1:0][NUM_SEV-1:0] send;
  logic [NUM_PORTS-1:0][NUM_SEV-1:0] pend_r;
  logic                              msg_valid_r;
  logic [   PORT_W-1:0]              msg_bridge_r;
  logic [          1:0]              msg_sev_r;
  logic [          7:0]              msg_bus_r;
  logic [         15:0]              msg_req_id;
  logic                              msg_fire;

  // ===========================================================================
  // Status bits and message requests per bridge
  // ===========================================================================
  for (genvar b = 0; b < NUM_PORTS; b++) begin : g_bridge
    ing_evt_t        evt;
    bridge_err_cfg_t cfg;
    logic            fatal_evt;
    logic            poison_evt;
    logic            parity_resp;

    assign evt         = i_ing_evt[b];
    assign cfg         = i_err_cfg[b];
    assign fatal_evt   = evt.malformed || evt.overflow;
    assign poison_evt  = evt.poisoned || evt.poisoned_cpl;
    assign parity_resp = (b == 0) ? cfg.parity_resp : cfg.bc_parity_resp;

    // The bus is read at the offer, the rest serves the ingress and the flush
    logic unused_cfg;
    assign unused_cfg = (^cfg.bdf) ^ cfg.bc_serr_en ^ cfg.link_disable;

    // Message requests under the enables
    assign send[b][SEV_FATAL] = fatal_evt && (cfg.fatal_rep_en || cfg.serr_en);
    assign send[b][SEV_NONFATAL] = evt.ur_posted && cfg.ur_rep_en
                                   && (cfg.nonfatal_rep_en || cfg.serr_en);
    assign send[b][SEV_COR] = cfg.cor_rep_en && (evt.cpl_drop || (evt.ur_np && cfg.ur_rep_en));

    always_comb begin
      o_err_set[b] = '0;

      o_err_set[b].dev_status[DEV_COR] = evt.ur_np || evt.cpl_drop;
      o_err_set[b].dev_status[DEV_NONFATAL] = evt.ur_posted;
      o_err_set[b].dev_status[DEV_FATAL] = fatal_evt;
      o_err_set[b].dev_status[DEV_UR] = evt.ur_np || evt.ur_posted;

      o_err_set[b].status[ST_SIG_SERR] = cfg.serr_en
                                         && (send[b][SEV_FATAL] || send[b][SEV_NONFATAL]);

      // Poisoned TLPs are seen on the primary side of the upstream bridge
      // and on the secondary side of a downstream bridge.
      if (b == 0) begin
        o_err_set[b].status[ST_DETECT_PE] = poison_evt;
        o_err_set[b].status[ST_MASTER_PE] = evt.poisoned_cpl && parity_resp;
      end else begin
        o_err_set[b].sec_status[ST_DETECT_PE] = poison_evt;
        o_err_set[b].sec_status[ST_MASTER_PE] = evt.poisoned_cpl && parity_resp;
        o_err_set[b].sec_status[ST_RCV_SERR]  = evt.sys_err_rx;
      end
    end

    // Pending flags: an error while its message waits makes no second one
    for (genvar s = 0; s < NUM_SEV; s++) begin : g_sev
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          pend_r[b][s] <= 1'b0;
        end else if (send[b][s]) begin
          pend_r[b][s] <= 1'b1;
        end else if (msg_fire && (msg_bridge_r == PORT_W'(b)) && (msg_sev_r == 2'(s))) begin
          pend_r[b][s] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Sticky counters
  // ===========================================================================
  // The malformed and unsupported counts of a bridge share one incrementer,
  // because the events of one port are one-hot. Saturation is the carry out.
  for (genvar b = 0; b < NUM_PORTS; b++) begin : g_count
    logic                 err_evt;
    logic                 fatal_evt;
    logic [ERR_CNT_W-1:0] malformed_r;
    logic [ERR_CNT_W-1:0] unsupported_r;
    logic [ERR_CNT_W-1:0] err_pick;
    logic [  ERR_CNT_W:0] err_sum;

    assign fatal_evt = i_ing_evt[b].malformed || i_ing_evt[b].overflow;
    assign err_evt   = fatal_evt || i_ing_evt[b].ur_np || i_ing_evt[b].ur_posted
                       || i_ing_evt[b].cpl_drop;
    assign err_pick = fatal_evt ? malformed_r : unsupported_r;
    assign err_sum = bump(err_pick);

    always_ff @(posedge i_clk) begin
      if (!i_sticky_rst_n) begin
        malformed_r   <= '0;
        unsupported_r <= '0;
      end else if (err_evt && !err_sum[ERR_CNT_W]) begin
        if (fatal_evt) begin
          malformed_r <= err_sum[ERR_CNT_W-1:0];
        end else begin
          unsupported_r <= err_sum[ERR_CNT_W-1:0];
        end
      end
    end

    assign o_err_cnt[b].malformed   = malformed_r;
    assign o_err_cnt[b].unsupported = unsupported_r;

    // Port 0 has no flush, so its flush counts are constant zero
    if (b == 0) begin : g_no_flush
      logic unused_flush;
      assign unused_flush            = i_drop_valid[b] ^ i_flush_ur[b];
      assign o_err_cnt[b].flush_drop = '0;
      assign o_err_cnt[b].flush_ur   = '0;
    end else begin : g_flush
      logic [ERR_CNT_W-1:0] drop_r;
      logic [ERR_CNT_W-1:0] ur_r;
      logic [  ERR_CNT_W:0] drop_sum;
      logic [  ERR_CNT_W:0] ur_sum;

      assign drop_sum = bump(drop_r);
      assign ur_sum   = bump(ur_r);

      always_ff @(posedge i_clk) begin
        if (!i_sticky_rst_n) begin
          drop_r <= '0;
          ur_r   <= '0;
        end else begin
          if (i_drop_valid[b] && !drop_sum[ERR_CNT_W]) begin
            drop_r <= drop_sum[ERR_CNT_W-1:0];
          end
          if (i_flush_ur[b] && !ur_sum[ERR_CNT_W]) begin
            ur_r <= ur_sum[ERR_CNT_W-1:0];
          end
        end
      end

      assign o_err_cnt[b].flush_drop = drop_r;
      assign o_err_cnt[b].flush_ur   = ur_r;
    end
  end

  // Both dropped classes count alike
  logic unused_cls;
  assign unused_cls = ^i_drop_cls;

  // ===========================================================================
  // Message choice
  // ===========================================================================
  // The bridge after the one served last goes first, and within a bridge the
  // most severe message. A message is chosen only while none is offered, so
  // the offer holds until it is taken.
  logic [NUM_PORTS-1:0] any_pend;
  logic                 pick_valid;
  logic [   PORT_W-1:0] pick_bridge;
  logic [          1:0] pick_sev;
  logic [          2:0] pick_flags;
  logic [NUM_PORTS-1:0] later;

  always_comb begin
    for (int b = 0; b < NUM_PORTS; b++) begin
      any_pend[b] = |pend_r[b];
      later[b]    = any_pend[b] && (PORT_W'(b) > msg_bridge_r);
    end
  end

  // Bridges above the one served last first, then the rest from bridge 0
  always_comb begin
    pick_valid  = 1'b0;
    pick_bridge = '0;
    for (int b = NUM_PORTS - 1; b >= 0; b--) begin
      if (any_pend[b]) begin
        pick_valid  = 1'b1;
        pick_bridge = PORT_W'(b);
      end
    end
    for (int b = NUM_PORTS - 1; b >= 0; b--) begin
      if (later[b]) begin
        pick_valid  = 1'b1;
        pick_bridge = PORT_W'(b);
      end
    end
  end

  assign pick_flags = pend_r[pick_bridge];

  always_comb begin
    if (pick_flags[SEV_FATAL]) begin
      pick_sev = 2'(SEV_FATAL);
    end else if (pick_flags[SEV_NONFATAL]) begin
      pick_sev = 2'(SEV_NONFATAL);
    end else begin
      pick_sev = 2'(SEV_COR);
    end
  end

  // ===========================================================================
  // Message offer
  // ===========================================================================
  assign msg_fire = msg_valid_r && i_msg_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_valid_r  <= 1'b0;
      msg_bridge_r <= '0;
    end else if (!msg_valid_r) begin
      msg_valid_r <= pick_valid;
      if (pick_valid) begin
        msg_bridge_r <= pick_bridge;
      end
    end else if (i_msg_ready) begin
      msg_valid_r <= 1'b0;
    end
  end

  // The bus number is held with the offer, because a bus number write can
  // change the bridge's ID while the message waits. Downstream bridges share
  // the internal bus, so their IDs differ only in the device number.
  logic [7:0] pick_bus;

  assign pick_bus = (pick_bridge == '0) ? i_err_cfg[0].bdf[15:8] : i_err_cfg[1].bdf[15:8];

  always_ff @(posedge i_clk) begin
    if (!msg_valid_r && pick_valid) begin
      msg_sev_r <= pick_sev;
      msg_bus_r <= pick_bus;
    end
  end

  always_comb begin
    msg_req_id = {msg_bus_r, 8'h00};
    if (msg_bridge_r != '0) begin
      msg_req_id[7:3] = 5'(msg_bridge_r - 1'b1);
    end
  end

  always_comb begin
    o_msg         = '0;
    o_msg.port    = '0;
    o_msg.routing = MSG_RT_RC;
    o_msg.req_id  = msg_req_id;
    case (msg_sev_r)
      2'(SEV_FATAL):    o_msg.code = MSG_ERR_FATAL;
      2'(SEV_NONFATAL): o_msg.code = MSG_ERR_NONFATAL;
      default:          o_msg.code = MSG_ERR_COR;
    endcase
  end

  assign o_msg_valid = msg_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_msg_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_msg_valid && !i_msg_ready |=> o_msg_valid && $stable(
      o_msg
  ));
  a_msg_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_msg_valid |-> pend_r[msg_bridge_r][msg_sev_r]);
  a_msg_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_msg_valid |-> !$isunknown(
      o_msg
  ) && (msg_sev_r != 2'd3));
  a_bridge_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) msg_bridge_r < PORT_W'(NUM_PORTS));
  a_offer_when_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_msg_valid && (pend_r != '0) |=> o_msg_valid);
  a_no_flush_port0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_drop_valid[0] && !i_flush_ur[0] && !i_ing_evt[0].sys_err_rx);

  for (genvar b = 0; b < NUM_PORTS; b++) begin : g_chk
    a_evt_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_ing_evt[b]));
    a_evt_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {i_ing_evt[b], i_drop_valid[b], i_flush_ur[b]}
    ));
    a_cnt_rises :
    assert property (@(posedge i_clk) disable iff (!i_sticky_rst_n)
      i_sticky_rst_n |=> (o_err_cnt[b].malformed >= $past(
        o_err_cnt[b].malformed
    )) && (o_err_cnt[b].unsupported >= $past(
        o_err_cnt[b].unsupported
    )) && (o_err_cnt[b].flush_drop >= $past(
        o_err_cnt[b].flush_drop
    )) && (o_err_cnt[b].flush_ur >= $past(
        o_err_cnt[b].flush_ur
    )));
    a_cnt_saturates :
    assert property (@(posedge i_clk) disable iff (!i_sticky_rst_n)
      (o_err_cnt[b].malformed == CNT_MAX) |=> (o_err_cnt[b].malformed == CNT_MAX));
  end
`endif

endmodule
