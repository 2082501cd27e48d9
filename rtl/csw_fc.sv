// =============================================================================
// csw_fc.sv : credit advertisement, UpdateFC scheduling and partner credits
// =============================================================================

module csw_fc
  import csw_pkg::*;
#(
  parameter int PORTS = NUM_PORTS
) (
  input  logic                                            i_clk,
  input  logic                                            i_rst_n,
  input  logic [PORTS-1:0]                            i_link_up,

  // Advertised limits and UpdateFC requests
  output logic [PORTS-1:0][NUM_CLS-1:0][HCRED_W-1:0]  o_cl_hdr,
  output logic [PORTS-1:0][NUM_CLS-1:0][DCRED_W-1:0]  o_cl_data,
  output logic [PORTS-1:0][NUM_CLS-1:0]               o_upd_req,
  input  logic [PORTS-1:0][NUM_CLS-1:0]               i_upd_ack,
  input  logic [PORTS-1:0][NUM_CLS-1:0][HCRED_W-1:0]  i_cr_hdr,
  input  logic [PORTS-1:0][NUM_CLS-1:0][DCRED_W-1:0]  i_cr_data,

  // Credit returns: TLPs dropped at ingress, TLPs departed at egress
  input  logic [PORTS-1:0]                            i_ing_ret_valid,
  input  logic [PORTS-1:0][1:0]                       i_ing_ret_cls,
  input  logic [PORTS-1:0][LEN_DCRED_W-1:0]           i_ing_ret_data,
  input  logic [PORTS-1:0]                            i_egr_ret_valid,
  input  logic [PORTS-1:0][SRC_W-1:0]                 i_egr_ret_src,
  input  logic [PORTS-1:0][1:0]                       i_egr_ret_cls,
  input  logic [PORTS-1:0][TLP_DCRED_W-1:0]           i_egr_ret_data,

  // Partner InitFC and UpdateFC
  input  logic [PORTS-1:0]                            i_pfc_valid,
  input  logic [PORTS-1:0]                            i_pfc_init,
  input  logic [PORTS-1:0][1:0]                       i_pfc_cls,
  input  logic [PORTS-1:0][HCRED_W-1:0]               i_pfc_hdr,
  input  logic [PORTS-1:0][DCRED_W-1:0]               i_pfc_data,

  // Partner credits available to egress
  output logic [PORTS-1:0][NUM_CLS-1:0]               o_tx_hdr_inf,
  output logic [PORTS-1:0][NUM_CLS-1:0][HCRED_W-1:0]  o_tx_hdr_avail,
  output logic [PORTS-1:0][NUM_CLS-1:0]               o_tx_data_inf,
  output logic [PORTS-1:0][NUM_CLS-1:0][DCRED_W-1:0]  o_tx_data_avail,
  input  logic [PORTS-1:0]                            i_tx_cons_valid,
  input  logic [PORTS-1:0][1:0]                       i_tx_cons_cls,
  input  logic [PORTS-1:0][TLP_DCRED_W-1:0]           i_tx_cons_data
);

  // ===========================================================================
  // Initial advertisement
  // ===========================================================================
  localparam int GROW_N     = 2 * PORTS;
  localparam int RET_N      = PORTS + 1;                      // ingress drop and every egress
  localparam int RET_HDR_W  = $clog2(RET_N + 1);
  localparam int RET_DATA_W = LEN_DCRED_W + $clog2(RET_N);
  localparam int REFRESH    = 18000;
  localparam int REFRESH_W  = $clog2(REFRESH);
  localparam int HUNGRY_DATA = 32;                            // one largest TLP

  typedef logic [PORTS-1:0][NUM_CLS-1:0][HCRED_W-1:0] hdr_table_t;
  typedef logic [PORTS-1:0][NUM_CLS-1:0][DCRED_W-1:0] data_table_t;

  function automatic hdr_table_t init_hdr_table();
    hdr_table_t table_v;
    for (int p = 0; p < PORTS; p++) begin
      table_v[p][CLS_P]   = (p == 0) ? HCRED_W'(29) : HCRED_W'(1);
      table_v[p][CLS_NP]  = HCRED_W'(4);
      table_v[p][CLS_CPL] = (p == 0) ? HCRED_W'(17) : HCRED_W'(1);
    end
    return table_v;
  endfunction

  function automatic data_table_t init_data_table();
    data_table_t table_v;
    for (int p = 0; p < PORTS; p++) begin
      table_v[p][CLS_P]   = (p == 0) ? DCRED_W'(464) : DCRED_W'(32);
      table_v[p][CLS_NP]  = DCRED_W'(2);
      table_v[p][CLS_CPL] = (p == 0) ? DCRED_W'(544) : DCRED_W'(32);
    end
    return table_v;
  endfunction

  localparam hdr_table_t  INIT_HDR  = init_hdr_table();
  localparam data_table_t INIT_DATA = init_data_table();

  // Growable classes, index 2p posted and 2p+1 completion
  function automatic int grow_cls(input int g);
    return (g == 0) ? int'(CLS_P) : int'(CLS_CPL);
  endfunction

  function automatic logic [GROW_N-1:0][HCRED_W-1:0] grow_init_hdr();
    logic [GROW_N-1:0][HCRED_W-1:0] table_v;
    for (int k = 0; k < GROW_N; k++) begin
      table_v[k] = INIT_HDR[k/2][grow_cls(k%2)];
    end
    return table_v;
  endfunction

  function automatic logic [GROW_N-1:0][DCRED_W-1:0] grow_init_data();
    logic [GROW_N-1:0][DCRED_W-1:0] table_v;
    for (int k = 0; k < GROW_N; k++) begin
      table_v[k] = INIT_DATA[k/2][grow_cls(k%2)];
    end
    return table_v;
  endfunction

  // ===========================================================================
  // Credit returns summed per port and class
  // ===========================================================================
  logic [PORTS-1:0][NUM_CLS-1:0][RET_HDR_W-1:0]  ret_hdr_r;
  logic [PORTS-1:0][NUM_CLS-1:0][RET_DATA_W-1:0] ret_data_r;

  for (genvar p = 0; p < PORTS; p++) begin : g_ret
    for (genvar c = 0; c < NUM_CLS; c++) begin : g_cls
      logic [RET_HDR_W-1:0]  hdr_sum;
      logic [RET_DATA_W-1:0] data_sum;

      always_comb begin
        hdr_sum  = '0;
        data_sum = '0;
        if (i_ing_ret_valid[p] && (i_ing_ret_cls[p] == 2'(c))) begin
          hdr_sum  = RET_HDR_W'(1);
          data_sum = RET_DATA_W'(i_ing_ret_data[p]);
        end
        for (int e = 0; e < PORTS; e++) begin
          if (i_egr_ret_valid[e] && (i_egr_ret_src[e] == SRC_W'(p))
              && (i_egr_ret_cls[e] == 2'(c))) begin
            hdr_sum  = hdr_sum + RET_HDR_W'(1);
            data_sum = data_sum + RET_DATA_W'(i_egr_ret_data[e]);
          end
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          ret_hdr_r[p][c]  <= '0;
          ret_data_r[p][c] <= '0;
        end else begin
          ret_hdr_r[p][c]  <= hdr_sum;
          ret_data_r[p][c] <= data_sum;
        end
      end
    end
  end

  // ===========================================================================
  // Window growth
  // ===========================================================================
  logic [GROW_N-1:0]               hungry_r;
  logic [GROW_N-1:0]               grow;
  logic [GROW_N-1:0][HCRED_W-1:0]  grow_win_hdr;
  logic [GROW_N-1:0][DCRED_W-1:0]  grow_win_data;

  csw_fc_pool #(
    .PORTS     (PORTS),
    .INIT_HDR  (grow_init_hdr()),
    .INIT_DATA (grow_init_data())
  ) u_pool (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_link_up  (i_link_up),
    .i_hungry   (hungry_r),
    .o_grow     (grow),
    .o_win_hdr  (grow_win_hdr),
    .o_win_data (grow_win_data)
  );

  // ===========================================================================
  // Advertised limits
  // ===========================================================================
  logic [PORTS-1:0][NUM_CLS-1:0][HCRED_W-1:0] cl_hdr_r;
  logic [PORTS-1:0][NUM_CLS-1:0][DCRED_W-1:0] cl_data_r;
  logic [PORTS-1:0][NUM_CLS-1:0]              cls_grow;
  logic [PORTS-1:0][NUM_CLS-1:0]              bump;

  for (genvar p = 0; p < PORTS; p++) begin : g_cl
    for (genvar c = 0; c < NUM_CLS; c++) begin : g_cls
      if (c == int'(CLS_NP)) begin : g_fixed
        assign cls_grow[p][c] = 1'b0;
      end else begin : g_grown
        assign cls_grow[p][c] = grow[2*p + ((c == int'(CLS_CPL)) ? 1 : 0)];
      end

      assign bump[p][c] = i_link_up[p] && ((ret_hdr_r[p][c] != '0) || cls_grow[p][c]);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || !i_link_up[p]) begin
          cl_hdr_r[p][c]  <= INIT_HDR[p][c];
          cl_data_r[p][c] <= INIT_DATA[p][c];
        end else begin
          cl_hdr_r[p][c]  <= cl_hdr_r[p][c] + HCRED_W'(ret_hdr_r[p][c])
                           + HCRED_W'(cls_grow[p][c]);
          cl_data_r[p][c] <= cl_data_r[p][c] + DCRED_W'(ret_data_r[p][c])
                           + (cls_grow[p][c] ? DCRED_W'(32) : '0);
        end
      end
    end
  end

  assign o_cl_hdr  = cl_hdr_r;
  assign o_cl_data = cl_data_r;

  // ===========================================================================
  // Partner short of credits
  // ===========================================================================
  for (genvar k = 0; k < GROW_N; k++) begin : g_hungry
    localparam int P = k / 2;
    localparam int C = grow_cls(k % 2);

    logic [HCRED_W-1:0] hdr_left;
    logic [DCRED_W-1:0] data_left;

    assign hdr_left  = cl_hdr_r[P][C] - i_cr_hdr[P][C];
    assign data_left = cl_data_r[P][C] - i_cr_data[P][C];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hungry_r[k] <= 1'b0;
      end else begin
        hungry_r[k] <= i_link_up[P]
                    && ((hdr_left == '0) || (data_left < DCRED_W'(HUNGRY_DATA)));
      end
    end
  end

  // ===========================================================================
  // UpdateFC scheduling
  // ===========================================================================
  logic [REFRESH_W-1:0] refresh_r;
  logic                 tick;

  assign tick = (refresh_r == REFRESH_W'(REFRESH - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || tick) begin
      refresh_r <= '0;
    end else begin
      refresh_r <= refresh_r + 1'b1;
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_upd
    for (genvar c = 0; c < NUM_CLS; c++) begin : g_cls
      csw_fc_update u_update (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_link_up (i_link_up[p]),
        .i_tick    (tick),
        .i_bump    (bump[p][c]),
        .o_req     (o_upd_req[p][c]),
        .i_ack     (i_upd_ack[p][c])
      );
    end
  end

  // ===========================================================================
  // Partner credits
  // ===========================================================================
  for (genvar p = 0; p < PORTS; p++) begin : g_partner
    csw_fc_partner u_partner (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_link_up    (i_link_up[p]),
      .i_pfc_valid  (i_pfc_valid[p]),
      .i_pfc_init   (i_pfc_init[p]),
      .i_pfc_cls    (i_pfc_cls[p]),
      .i_pfc_hdr    (i_pfc_hdr[p]),
      .i_pfc_data   (i_pfc_data[p]),
      .i_cons_valid (i_tx_cons_valid[p]),
      .i_cons_cls   (i_tx_cons_cls[p]),
      .i_cons_data  (i_tx_cons_data[p]),
      .o_hdr_inf    (o_tx_hdr_inf[p]),
      .o_hdr_avail  (o_tx_hdr_avail[p]),
      .o_data_inf   (o_tx_data_inf[p]),
      .o_data_avail (o_tx_data_avail[p])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [PORTS-1:0] link_up_d;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_d <= '0;
    end else begin
      link_up_d <= i_link_up;
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_chk
    for (genvar c = 0; c < NUM_CLS; c++) begin : g_cls
      logic [HCRED_W-1:0] win_hdr;
      logic [DCRED_W-1:0] win_data;

      if (c == int'(CLS_NP)) begin : g_fixed
        assign win_hdr  = INIT_HDR[p][c];
        assign win_data = INIT_DATA[p][c];
      end else begin : g_grown
        assign win_hdr  = grow_win_hdr[2*p + ((c == int'(CLS_CPL)) ? 1 : 0)];
        assign win_data = grow_win_data[2*p + ((c == int'(CLS_CPL)) ? 1 : 0)];
      end

      // Partner never holds more than the window
      a_hdr_within_window : assert property (@(posedge i_clk)
        disable iff (!i_rst_n || !i_link_up[p] || !link_up_d[p])
        (cl_hdr_r[p][c] - i_cr_hdr[p][c]) <= win_hdr);
      a_data_within_window : assert property (@(posedge i_clk)
        disable iff (!i_rst_n || !i_link_up[p] || !link_up_d[p])
        (cl_data_r[p][c] - i_cr_data[p][c]) <= win_data);
      a_init_while_down : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_link_up[p] |=> (o_cl_hdr[p][c] == INIT_HDR[p][c])
                         && (o_cl_data[p][c] == INIT_DATA[p][c]));
    end
  end

  for (genvar e = 0; e < PORTS; e++) begin : g_ret_chk
    a_egr_ret_src : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_egr_ret_valid[e] |-> i_egr_ret_src[e] <= SRC_LOCAL);
    a_egr_ret_cls : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_egr_ret_valid[e] |-> i_egr_ret_cls[e] != 2'd3);
    a_ing_ret_cls : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ing_ret_valid[e] |-> i_ing_ret_cls[e] != 2'd3);
  end
`endif

endmodule
