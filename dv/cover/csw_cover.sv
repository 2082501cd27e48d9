// =============================================================================
// csw_cover.sv : cover points of the verification plan
// =============================================================================

// =============================================================================
// Switch level: starvation, ordering, link-down and resets
// =============================================================================
module csw_cover_top
  import csw_pkg::*;
#(
  parameter int STARVE_CYCLES = 2000
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic  [NUM_PORTS-1:0]                           i_rx_valid,
  input logic  [NUM_PORTS-1:0]                           i_tx_valid,
  input logic  [NUM_PORTS-1:0]                           i_link_up,
  input logic  [NUM_PORTS-1:0]                           i_sec_reset,
  input logic  [NUM_PORTS-1:0][NUM_CLS-1:0]              i_head_valid,
  input desc_t [NUM_PORTS-1:0][NUM_CLS-1:0]              i_head_desc,
  input logic  [NUM_PORTS-1:0][NUM_CLS-1:0]              i_tx_hdr_inf,
  input logic  [NUM_PORTS-1:0][NUM_CLS-1:0][HCRED_W-1:0] i_tx_hdr_avail,
  input logic  [NUM_PORTS-1:0][NUM_CLS-1:0]              i_tx_data_inf,
  input logic  [NUM_PORTS-1:0][NUM_CLS-1:0][DCRED_W-1:0] i_tx_data_avail,
  input logic  [  NUM_PORTS:0]                           i_enq_valid,
  input logic  [  NUM_PORTS:0]                           i_enq_ready,
  input logic  [  NUM_PORTS:0][ PORT_W-1:0]              i_enq_port,
  input logic  [  NUM_PORTS:0][        1:0]              i_enq_cls
);

  localparam int COUNT_W = $clog2(STARVE_CYCLES + 1);

  // ---------------------------------------------------------------------------
  // Traffic in flight
  // ---------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] port_busy;
  logic                 busy;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_busy
    assign port_busy[p] = i_rx_valid[p] || i_tx_valid[p] || (i_head_valid[p] != '0);
  end

  assign busy = (port_busy != '0);

  // ---------------------------------------------------------------------------
  // Starved classes
  // ---------------------------------------------------------------------------
  // A head waits while the partner's header or data credits of its class are
  // spent; the count runs over consecutive cycles of that state.
  logic [NUM_PORTS-1:0][NUM_CLS-1:0]              starving;
  logic [NUM_PORTS-1:0][NUM_CLS-1:0][COUNT_W-1:0] starve_count_r;
  logic [NUM_PORTS-1:0][NUM_CLS-1:0]              starved;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_starve_port
    for (genvar c = 0; c < NUM_CLS; c++) begin : g_starve_cls
      assign starving[p][c] = i_head_valid[p][c] && i_link_up[p]
                              && ((!i_tx_hdr_inf[p][c] && (i_tx_hdr_avail[p][c] == '0))
                                  || (!i_tx_data_inf[p][c] && (i_tx_data_avail[p][c] == '0)));
      assign starved[p][c] = (starve_count_r[p][c] == COUNT_W'(STARVE_CYCLES));

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || !starving[p][c]) begin
          starve_count_r[p][c] <= '0;
        end else if (!starved[p][c]) begin
          starve_count_r[p][c] <= starve_count_r[p][c] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ordering rows met
  // ---------------------------------------------------------------------------
  // A later TLP of class B is enqueued while the head of class A on the same
  // egress port came from the same ingress port. Only the heads are visible
  // here, so a meeting behind another port's head is not counted.
  logic [NUM_CLS-1:0][NUM_CLS-1:0] meet;

  always_comb begin
    meet = '0;
    for (int w = 0; w < NUM_PORTS; w++) begin
      if (i_enq_valid[w] && i_enq_ready[w] && (int'(i_enq_port[w]) < NUM_PORTS)
          && (int'(i_enq_cls[w]) < NUM_CLS)) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          if (i_head_valid[i_enq_port[w]][c]
              && (i_head_desc[i_enq_port[w]][c].stamp_src == SRC_W'(w))) begin
            meet[c][i_enq_cls[w]] = 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Link-down and resets in mid-traffic
  // ---------------------------------------------------------------------------
  logic [NUM_PORTS-1:0][NUM_CLS-1:0] head_valid_r;
  logic [NUM_PORTS-1:0]              port_busy_r;
  logic [NUM_PORTS-1:0]              link_up_r;
  logic [NUM_PORTS-1:0]              sec_reset_r;
  logic                              rst_n_r;
  logic                              busy_r;

  always_ff @(posedge i_clk) begin
    head_valid_r <= i_head_valid;
    port_busy_r  <= port_busy;
    link_up_r    <= i_link_up;
    sec_reset_r  <= i_sec_reset;
    rst_n_r      <= i_rst_n;
    busy_r       <= busy;
  end

  logic [NUM_PORTS-1:0][NUM_CLS-1:0] down_queued;
  logic                              down_busy;
  logic                              hot_reset_busy;
  logic                              up_down_busy;
  logic                              block_reset_busy;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_down
    assign down_queued[p] = (rst_n_r && i_rst_n && link_up_r[p] && !i_link_up[p]) ? head_valid_r[p] : '0;
  end

  assign down_busy        = ((link_up_r[NUM_PORTS-1:1] & ~i_link_up[NUM_PORTS-1:1]
                              & port_busy_r[NUM_PORTS-1:1]) != '0) && rst_n_r && i_rst_n;
  assign hot_reset_busy   = ((~sec_reset_r[NUM_PORTS-1:1] & i_sec_reset[NUM_PORTS-1:1]) != '0)
                            && busy_r && rst_n_r && i_rst_n;
  assign up_down_busy = link_up_r[0] && !i_link_up[0] && busy_r && rst_n_r && i_rst_n;
  assign block_reset_busy = rst_n_r && !i_rst_n && busy_r;

  // ===========================================================================
  // Cover points
  // ===========================================================================
  c_starved_p0_p :
  cover property (@(posedge i_clk) starved[0][CLS_P]);
  c_starved_p0_np :
  cover property (@(posedge i_clk) starved[0][CLS_NP]);
  c_starved_p0_cpl :
  cover property (@(posedge i_clk) starved[0][CLS_CPL]);
  c_starved_p1_p :
  cover property (@(posedge i_clk) starved[1][CLS_P]);
  c_starved_p1_np :
  cover property (@(posedge i_clk) starved[1][CLS_NP]);
  c_starved_p1_cpl :
  cover property (@(posedge i_clk) starved[1][CLS_CPL]);
  c_starved_p2_p :
  cover property (@(posedge i_clk) starved[2][CLS_P]);
  c_starved_p2_np :
  cover property (@(posedge i_clk) starved[2][CLS_NP]);
  c_starved_p2_cpl :
  cover property (@(posedge i_clk) starved[2][CLS_CPL]);
  c_starved_p3_p :
  cover property (@(posedge i_clk) starved[3][CLS_P]);
  c_starved_p3_np :
  cover property (@(posedge i_clk) starved[3][CLS_NP]);
  c_starved_p3_cpl :
  cover property (@(posedge i_clk) starved[3][CLS_CPL]);
  c_starved_p4_p :
  cover property (@(posedge i_clk) starved[4][CLS_P]);
  c_starved_p4_np :
  cover property (@(posedge i_clk) starved[4][CLS_NP]);
  c_starved_p4_cpl :
  cover property (@(posedge i_clk) starved[4][CLS_CPL]);

  c_order_p_then_p :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) meet[CLS_P][CLS_P]);
  c_order_p_then_np :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) meet[CLS_P][CLS_NP]);
  c_order_p_then_cpl :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) meet[CLS_P][CLS_CPL]);
  c_order_np_then_p :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) meet[CLS_NP][CLS_P]);
  c_order_np_then_np :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) meet[CLS_NP][CLS_NP]);
  c_order_np_then_cpl :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) meet[CLS_NP][CLS_CPL]);
  c_order_cpl_then_p :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) meet[CLS_CPL][CLS_P]);
  c_order_cpl_then_np :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) meet[CLS_CPL][CLS_NP]);
  c_order_cpl_then_cpl :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) meet[CLS_CPL][CLS_CPL]);

  c_down_p1_p :
  cover property (@(posedge i_clk) down_queued[1][CLS_P]);
  c_down_p1_np :
  cover property (@(posedge i_clk) down_queued[1][CLS_NP]);
  c_down_p1_cpl :
  cover property (@(posedge i_clk) down_queued[1][CLS_CPL]);
  c_down_p2_p :
  cover property (@(posedge i_clk) down_queued[2][CLS_P]);
  c_down_p2_np :
  cover property (@(posedge i_clk) down_queued[2][CLS_NP]);
  c_down_p2_cpl :
  cover property (@(posedge i_clk) down_queued[2][CLS_CPL]);
  c_down_p3_p :
  cover property (@(posedge i_clk) down_queued[3][CLS_P]);
  c_down_p3_np :
  cover property (@(posedge i_clk) down_queued[3][CLS_NP]);
  c_down_p3_cpl :
  cover property (@(posedge i_clk) down_queued[3][CLS_CPL]);
  c_down_p4_p :
  cover property (@(posedge i_clk) down_queued[4][CLS_P]);
  c_down_p4_np :
  cover property (@(posedge i_clk) down_queued[4][CLS_NP]);
  c_down_p4_cpl :
  cover property (@(posedge i_clk) down_queued[4][CLS_CPL]);

  c_reset_block :
  cover property (@(posedge i_clk) block_reset_busy);
  c_reset_up_link_down :
  cover property (@(posedge i_clk) up_down_busy);
  c_reset_hot_reset :
  cover property (@(posedge i_clk) hot_reset_busy);
  c_reset_link_down :
  cover property (@(posedge i_clk) down_busy);

endmodule

// =============================================================================
// Ingress decode: routing kinds and malformed checks at the header
// =============================================================================
module csw_cover_decode
  import csw_pkg::*;
  import csw_ingress_pkg::*;
(
  input logic        i_clk,
  input logic        i_rst_n,
  input logic        i_parse,
  input route_kind_e i_kind,
  input logic        i_known,
  input logic        i_bad_mps,
  input logic        i_bad_4k,
  input logic        i_bad_cfg_io,
  input logic        i_bad_be,
  input logic        i_route_valid,
  input route_t      i_route
);

  c_route_mem :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_parse && (i_kind == RK_MEM));
  c_route_io :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_parse && (i_kind == RK_IO));
  c_route_msg_address :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_parse && (i_kind == RK_MSG_ADR));
  c_route_id :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_parse && (i_kind == RK_ID));
  c_route_cfg :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_parse && (i_kind == RK_CFG));
  c_route_to_rc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_parse && (i_kind == RK_TO_RC));
  c_route_unsupported :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_parse && (i_kind == RK_UR));
  c_route_silent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_parse && (i_kind == RK_SILENT));

  c_outcome_forward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_route_valid && (i_route.outcome == RT_FWD));
  c_outcome_local :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_route_valid && (i_route.outcome == RT_LOCAL));
  c_outcome_unsup :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_route_valid && (i_route.outcome == RT_UNSUP));
  c_outcome_quiet :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_route_valid && (i_route.outcome == RT_QUIET));

  c_malformed_type :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_parse && !i_known);
  c_malformed_mps :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_parse && i_bad_mps);
  c_malformed_4k :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_parse && i_bad_4k);
  c_malformed_cfg_io :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_parse && i_bad_cfg_io);
  c_malformed_be :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_parse && i_bad_be);

endmodule

// =============================================================================
// Ingress port: Length against payload
// =============================================================================
module csw_cover_ingress_port (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_end_now,
  input logic i_len_err
);

  c_malformed_length :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_end_now && i_len_err);

endmodule

// =============================================================================
// Error reporting: messages handed to the local writer
// =============================================================================
module csw_cover_err_report
  import csw_pkg::*;
(
  input logic     i_clk,
  input logic     i_rst_n,
  input logic     i_msg_fire,
  input msg_gen_t i_msg
);

  c_err_cor_sent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_msg_fire && (i_msg.code == MSG_ERR_COR));
  c_err_nonfatal_sent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_msg_fire && (i_msg.code == MSG_ERR_NONFATAL));
  c_err_fatal_sent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_msg_fire && (i_msg.code == MSG_ERR_FATAL));

endmodule

// =============================================================================
// Flow control pool and broadcast reserve
// =============================================================================
module csw_cover_fc_pool #(
  parameter int ROOM_W = 8
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic [ROOM_W-1:0] i_room
);

  c_pool_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_room == '0);

endmodule

module csw_cover_bcast (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_wait
);

  c_bcast_reserve_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wait);

endmodule

// =============================================================================
// Binds
// =============================================================================
bind csw_top csw_cover_top u_cover_top (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_rx_valid     (rx_valid),
  .i_tx_valid     (tx_valid),
  .i_link_up      (link_up),
  .i_sec_reset    (sec_reset),
  .i_head_valid   (head_valid),
  .i_head_desc    (head_desc),
  .i_tx_hdr_inf   (tx_hdr_inf),
  .i_tx_hdr_avail (tx_hdr_avail),
  .i_tx_data_inf  (tx_data_inf),
  .i_tx_data_avail(tx_data_avail),
  .i_enq_valid    (enq_valid),
  .i_enq_ready    (enq_ready),
  .i_enq_port     (enq_port),
  .i_enq_cls      (enq_cls)
);

bind csw_ingress_decode csw_cover_decode u_cover_decode (
  .i_clk        (i_clk),
  .i_rst_n      (i_rst_n),
  .i_parse      (i_parse),
  .i_kind       (kind),
  .i_known      (known),
  .i_bad_mps    (bad_mps),
  .i_bad_4k     (bad_4k),
  .i_bad_cfg_io (bad_cfg_io),
  .i_bad_be     (bad_be),
  .i_route_valid(o_route_valid),
  .i_route      (o_route)
);

bind csw_ingress_port csw_cover_ingress_port u_cover_ingress_port (
  .i_clk    (i_clk),
  .i_rst_n  (i_rst_n),
  .i_end_now(end_now),
  .i_len_err(len_err)
);

bind csw_err_report csw_cover_err_report u_cover_err_report (
  .i_clk     (i_clk),
  .i_rst_n   (i_rst_n),
  .i_msg_fire(msg_fire),
  .i_msg     (o_msg)
);

bind csw_fc_pool csw_cover_fc_pool #(
  .ROOM_W(ROOM_W)
) u_cover_fc_pool (
  .i_clk  (i_clk),
  .i_rst_n(i_rst_n),
  .i_room (room)
);

bind csw_ingress_bcast csw_cover_bcast u_cover_bcast (
  .i_clk  (i_clk),
  .i_rst_n(i_rst_n),
  .i_wait (o_wait)
);
