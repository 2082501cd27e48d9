// =============================================================================
// csw_fc.sv : credit advertisement, UpdateFC scheduling and partner credits
// =============================================================================

module csw_fc
  import csw_pkg::*;
#(
  parameter int PORTS = NUM_PORTS
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic [PORTS-1:0] i_link_up,

  // Advertised limits and UpdateFC requests
  output logic [PORTS-1:0][NUM_CLS-1:0][HCRED_W-1:0] o_cl_hdr,
  output logic [PORTS-1:0][NUM_CLS-1:0][DCRED_W-1:0] o_cl_data,
  output logic [PORTS-1:0][NUM_CLS-1:0]              o_upd_req,
  input  logic [PORTS-1:0][NUM_CLS-1:0]              i_upd_ack,
  input  logic [PORTS-1:0][NUM_CLS-1:0][HCRED_W-1:0] i_cr_hdr,
  input  logic [PORTS-1:0][NUM_CLS-1:0][DCRED_W-1:0] i_cr_data,

  // Credit returns: TLPs dropped at ingress, TLPs departed at egress
  input  logic [PORTS-1:0]                  i_ing_ret_valid,
  input  logic [PORTS-1:0][            1:0] i_ing_ret_cls,
  input  logic [PORTS-1:0][LEN_DCRED_W-1:0] i_ing_ret_data,
  output logic [PORTS-1:0]                  o_ing_ret_ready,
  input  logic [PORTS-1:0]                  i_egr_ret_valid,
  input  logic [PORTS-1:0][      SRC_W-1:0] i_egr_ret_src,
  input  logic [PORTS-1:0][            1:0] i_egr_ret_cls,
  input  logic [PORTS-1:0][TLP_DCRED_W-1:0] i_egr_ret_data,
  output logic [PORTS-1:0]                  o_egr_ret_ready,

  // Partner InitFC and UpdateFC
  input logic [PORTS-1:0]              i_pfc_valid,
  input logic [PORTS-1:0]              i_pfc_init,
  input logic [PORTS-1:0][        1:0] i_pfc_cls,
  input logic [PORTS-1:0][HCRED_W-1:0] i_pfc_hdr,
  input logic [PORTS-1:0][DCRED_W-1:0] i_pfc_data,

  // Partner credits available to egress
  output logic [PORTS-1:0][    NUM_CLS-1:0]              o_tx_hdr_inf,
  output logic [PORTS-1:0][    NUM_CLS-1:0][HCRED_W-1:0] o_tx_hdr_avail,
  output logic [PORTS-1:0][    NUM_CLS-1:0]              o_tx_data_inf,
  output logic [PORTS-1:0][    NUM_CLS-1:0][DCRED_W-1:0] o_tx_data_avail,
  input  logic [PORTS-1:0]                               i_tx_cons_valid,
  input  logic [PORTS-1:0][            1:0]              i_tx_cons_cls,
  input  logic [PORTS-1:0][TLP_DCRED_W-1:0]              i_tx_cons_data,

  // Link-down flush
  output logic [PORTS-1:0] o_rx_idle,
  input  logic [PORTS-1:0] i_restart,
  input  logic [PORTS-1:0] i_ing_busy
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int LIM_N = PORTS * NUM_CLS;  // flat index 3p + c
  localparam int GROW_N = 2 * (PORTS - 1);
  localparam int GROW_W = $clog2(GROW_N);
  localparam int STEP_W = 4;
  localparam int REQ_N = 2 * PORTS + 1;  // ingress, egress, growth
  localparam int REQ_GROW = 2 * PORTS;
  localparam int INC_HDR_W = STEP_W;
  localparam int INC_W = LEN_DCRED_W;
  localparam int REFRESH = 18000;
  localparam int REFRESH_W = $clog2(REFRESH);
  localparam int UPD_GAP = 16;  // cycles from an acknowledge
  localparam int TIGHT_GAP = 4;  // port 0 posted

  typedef logic [LIM_N-1:0][HCRED_W-1:0] hdr_table_t;
  typedef logic [LIM_N-1:0][DCRED_W-1:0] data_table_t;

  function automatic hdr_table_t init_hdr_table();
    hdr_table_t table_v;
    for (int p = 0; p < PORTS; p++) begin
      table_v[3*p+int'(CLS_P)]   = (p == 0) ? HCRED_W'(29) : HCRED_W'(1);
      table_v[3*p+int'(CLS_NP)]  = HCRED_W'(4);
      table_v[3*p+int'(CLS_CPL)] = (p == 0) ? HCRED_W'(17) : HCRED_W'(1);
    end
    return table_v;
  endfunction

  function automatic data_table_t init_data_table();
    data_table_t table_v;
    for (int p = 0; p < PORTS; p++) begin
      table_v[3*p+int'(CLS_P)]   = (p == 0) ? DCRED_W'(464) : DCRED_W'(32);
      table_v[3*p+int'(CLS_NP)]  = DCRED_W'(2);
      table_v[3*p+int'(CLS_CPL)] = (p == 0) ? DCRED_W'(544) : DCRED_W'(32);
    end
    return table_v;
  endfunction

  localparam hdr_table_t INIT_HDR = init_hdr_table();
  localparam data_table_t INIT_DATA = init_data_table();

  // ===========================================================================
  // Store budget
  // ===========================================================================
  // Every cell not backing an initial window, the local writer, the
  // broadcast copies or a writer's preallocation forms the shared pool.
  localparam int LOCAL_CELLS = 8;
  localparam int HELD_CELLS = PREALLOC_UP + (PORTS - 1) * PREALLOC + PREALLOC;

  function automatic int initial_cells();
    int cells;
    cells = 0;
    for (int i = 0; i < LIM_N; i++) begin
      cells += window_cells(int'(INIT_HDR[i]), int'(INIT_DATA[i]));
    end
    return cells;
  endfunction

  localparam int POOL = NUM_CELLS - initial_cells() - LOCAL_CELLS - REPL_CELLS - HELD_CELLS;

  // Growable class k is posted (even k) or completion (odd k) of port 1 + k/2
  function automatic int grow_index(input int k);
    return 3 * (1 + k / 2) + ((k % 2 == 0) ? int'(CLS_P) : int'(CLS_CPL));
  endfunction

  function automatic logic [GROW_N-1:0][PORT_W-1:0] grow_port_table();
    logic [GROW_N-1:0][PORT_W-1:0] table_v;
    for (int k = 0; k < GROW_N; k++) begin
      table_v[k] = PORT_W'(grow_index(k) / NUM_CLS);
    end
    return table_v;
  endfunction

  function automatic logic [GROW_N-1:0][1:0] grow_cls_table();
    logic [GROW_N-1:0][1:0] table_v;
    for (int k = 0; k < GROW_N; k++) begin
      table_v[k] = 2'(grow_index(k) % NUM_CLS);
    end
    return table_v;
  endfunction

  localparam logic [GROW_N-1:0][PORT_W-1:0] GROW_PORT = grow_port_table();
  localparam logic [GROW_N-1:0][1:0] GROW_CLS = grow_cls_table();

  // ===========================================================================
  // Return arbitration
  // ===========================================================================
  // Each returner holds its return until ready, so its own output register is
  // the pending entry. One return (or one growth) is chosen per cycle, and the
  // winner is told ready in the next cycle, when the shared adder takes it.
  // The fields are captured at the choice and are unchanged at the transfer.
  logic [ REQ_N-1:0] req_valid;
  logic [ REQ_N-1:0] req_keep;
  logic [ REQ_N-1:0] take_r;
  logic [ REQ_N-1:0] gnt;

  logic              grow_valid;
  logic [GROW_W-1:0] grow_class;
  logic [STEP_W-1:0] grow_steps;

  // A return counts whatever the state of its port's link, because the
  // flush of a port waits for all of its credits before the restart.
  for (genvar p = 0; p < PORTS; p++) begin : g_req
    // A return to the local writer or of a broadcast copy is taken and dropped
    assign req_valid[p]       = i_ing_ret_valid[p];
    assign req_valid[PORTS+p] = i_egr_ret_valid[p];
    assign req_keep[p]        = 1'b1;
    assign req_keep[PORTS+p]  = (i_egr_ret_src[p] < SRC_W'(PORTS));
  end

  assign req_valid[REQ_GROW] = grow_valid;
  assign req_keep[REQ_GROW]  = 1'b1;

  // Round robin from a thermometer pointer: requests at or above it first
  logic [REQ_N-1:0] prio_r;
  logic [REQ_N-1:0] req_open;
  logic [REQ_N-1:0] req_high;
  logic [REQ_N-1:0] req_pick;

  assign req_open = req_valid & ~take_r;
  assign req_high = req_open & prio_r;
  assign req_pick = (req_high != '0) ? req_high : req_open;
  assign gnt      = req_pick & ~(req_pick - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_r <= '1;
    end else if (gnt != '0) begin
      prio_r <= ~((gnt << 1) - 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= '0;
    end else begin
      take_r <= gnt;
    end
  end

  assign o_ing_ret_ready = take_r[PORTS-1:0];
  assign o_egr_ret_ready = take_r[2*PORTS-1:PORTS];

  // ===========================================================================
  // Chosen return
  // ===========================================================================
  logic [   PORT_W-1:0] pick_port;
  logic [          1:0] pick_cls;
  logic [INC_HDR_W-1:0] pick_hdr;
  logic [    INC_W-1:0] pick_data;

  always_comb begin
    pick_port = '0;
    pick_cls  = '0;
    pick_data = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (gnt[p]) begin
        pick_port = pick_port | PORT_W'(p);
        pick_cls  = pick_cls | i_ing_ret_cls[p];
        pick_data = pick_data | INC_W'(i_ing_ret_data[p]);
      end
      if (gnt[PORTS+p]) begin
        pick_port = pick_port | PORT_W'(i_egr_ret_src[p]);
        pick_cls  = pick_cls | i_egr_ret_cls[p];
        pick_data = pick_data | INC_W'(i_egr_ret_data[p]);
      end
    end
    if (gnt[REQ_GROW]) begin
      pick_port = pick_port | GROW_PORT[grow_class];
      pick_cls  = pick_cls | GROW_CLS[grow_class];
      pick_data = pick_data | (INC_W'(grow_steps) << 5);
    end
  end

  assign pick_hdr = gnt[REQ_GROW] ? INC_HDR_W'(grow_steps) : INC_HDR_W'(1);

  logic                 stage_valid_r;
  logic                 stage_grow_r;
  logic [   PORT_W-1:0] stage_port_r;
  logic [          1:0] stage_cls_r;
  logic [INC_HDR_W-1:0] stage_hdr_r;
  logic [    INC_W-1:0] stage_data_r;
  logic [    PORTS-1:0] stage_hit_r;

  // stage_hit_r repeats stage_valid_r and stage_port_r decoded per port for
  // the receive idle logic. Synthesis otherwise shares that decode with the
  // limit enables, which puts the growth judgement on the path to o_rx_idle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
      stage_grow_r  <= 1'b0;
      stage_hit_r   <= '0;
    end else begin
      stage_valid_r <= |(gnt & req_keep);
      stage_grow_r  <= gnt[REQ_GROW];
      for (int p = 0; p < PORTS; p++) begin
        stage_hit_r[p] <= |(gnt & req_keep) && (pick_port == PORT_W'(p));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    stage_port_r <= pick_port;
    stage_cls_r  <= pick_cls;
    stage_hdr_r  <= pick_hdr;
    stage_data_r <= pick_data;
  end

  // ===========================================================================
  // Advertised limits
  // ===========================================================================
  // One adder serves every port and class. The limits of a port keep
  // counting while its link is down and load their initial values only on
  // a restart.
  logic [  PORTS-1:0][NUM_CLS-1:0][HCRED_W-1:0] cl_hdr_r;
  logic [  PORTS-1:0][NUM_CLS-1:0][DCRED_W-1:0] cl_data_r;
  logic [  LIM_N-1:0]                           link_of;
  logic [  LIM_N-1:0]                           restart_of;
  logic                                         stage_live;
  logic                                         withhold;
  logic [HCRED_W-1:0]                           sum_hdr;
  logic [DCRED_W-1:0]                           sum_data;
  logic [  LIM_N-1:0]                           bump;

  // Class first, then port; a class field never holds 3
  logic [  PORTS-1:0][HCRED_W-1:0]              port_hdr;
  logic [  PORTS-1:0][DCRED_W-1:0]              port_data;

  for (genvar p = 0; p < PORTS; p++) begin : g_read
    assign port_hdr[p]  = stage_cls_r[1] ? cl_hdr_r[p][2]
                        : (stage_cls_r[0] ? cl_hdr_r[p][1] : cl_hdr_r[p][0]);
    assign port_data[p] = stage_cls_r[1] ? cl_data_r[p][2]
                        : (stage_cls_r[0] ? cl_data_r[p][1] : cl_data_r[p][0]);
  end

  assign stage_live = stage_valid_r && !withhold;
  assign sum_hdr    = port_hdr[stage_port_r] + HCRED_W'(stage_hdr_r);
  assign sum_data   = port_data[stage_port_r] + DCRED_W'(stage_data_r);

  for (genvar i = 0; i < LIM_N; i++) begin : g_cl
    localparam int P = i / NUM_CLS;
    localparam int C = i % NUM_CLS;

    assign link_of[i]    = i_link_up[P];
    assign restart_of[i] = i_restart[P];
    assign bump[i]       = stage_live && (stage_port_r == PORT_W'(P)) && (stage_cls_r == 2'(C));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || restart_of[i]) begin
        cl_hdr_r[P][C]  <= INIT_HDR[i];
        cl_data_r[P][C] <= INIT_DATA[i];
      end else if (bump[i]) begin
        cl_hdr_r[P][C]  <= sum_hdr;
        cl_data_r[P][C] <= sum_data;
      end
    end
  end

  assign o_cl_hdr  = cl_hdr_r;
  assign o_cl_data = cl_data_r;

  // ===========================================================================
  // Window growth
  // ===========================================================================
  logic [GROW_N-1:0]              grow_link_up;
  logic [GROW_N-1:0]              grow_restart;
  logic [GROW_N-1:0][HCRED_W-1:0] grow_cl_hdr;
  logic [GROW_N-1:0]              grow_ack;
  logic [GROW_N-1:0]              grow_dirty;
  logic [ LIM_N-1:0]              upd_dirty;
  logic [GROW_N-1:0][HCRED_W-1:0] grow_cr_hdr;
  logic [GROW_N-1:0]              grow_done;
  logic [GROW_N-1:0][ STEP_W-1:0] grow_win_steps;
  logic [GROW_N-1:0]              reclaim_want;
  logic [GROW_N-1:0]              reclaim_take;
  logic [ LIM_N-1:0]              upd_ack_flat;
  logic [ LIM_N-1:0][HCRED_W-1:0] cr_hdr_flat;

  assign upd_ack_flat = i_upd_ack;
  assign cr_hdr_flat  = i_cr_hdr;

  // A return of a full step to a class that gives steps back is not added
  always_comb begin
    reclaim_take = '0;
    for (int k = 0; k < GROW_N; k++) begin
      if (stage_valid_r && !stage_grow_r && reclaim_want[k]
          && (stage_port_r == GROW_PORT[k]) && (stage_cls_r == GROW_CLS[k])
          && (stage_hdr_r == INC_HDR_W'(1)) && (stage_data_r == INC_W'(32))) begin
        reclaim_take[k] = 1'b1;
      end
    end
  end

  assign withhold = (reclaim_take != '0);

  for (genvar k = 0; k < GROW_N; k++) begin : g_grow
    localparam int I = grow_index(k);

    assign grow_link_up[k] = link_of[I];
    assign grow_restart[k] = restart_of[I];
    assign grow_cl_hdr[k]  = cl_hdr_r[I/NUM_CLS][I%NUM_CLS];
    assign grow_ack[k]     = upd_ack_flat[I];
    assign grow_dirty[k]   = upd_dirty[I];
    assign grow_cr_hdr[k]  = cr_hdr_flat[I];
    assign grow_done[k]    = bump[I] && stage_grow_r;
  end

  csw_fc_pool #(
    .PORTS    (PORTS),
    .INIT_HDR (INIT_HDR[3]),
    .INIT_DATA(INIT_DATA[3]),
    .POOL     (POOL)
  ) u_pool (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_link_up   (grow_link_up),
    .i_restart   (grow_restart),
    .i_cl_hdr    (grow_cl_hdr),
    .i_upd_ack   (grow_ack),
    .i_dirty     (grow_dirty),
    .i_cr_hdr    (grow_cr_hdr),
    .o_grow_valid(grow_valid),
    .o_grow_class(grow_class),
    .o_grow_steps(grow_steps),
    .i_grow_take (take_r[REQ_GROW]),
    .i_grow_done (grow_done),
    .o_reclaim   (reclaim_want),
    .i_reclaim   (reclaim_take),
    .o_steps     (grow_win_steps)
  );

  // ===========================================================================
  // UpdateFC scheduling
  // ===========================================================================
  logic [REFRESH_W-1:0] refresh_r;
  logic                 tick;
  logic [    LIM_N-1:0] upd_req;

  assign tick = (refresh_r == REFRESH_W'(REFRESH - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || tick) begin
      refresh_r <= '0;
    end else begin
      refresh_r <= refresh_r + 1'b1;
    end
  end

  // Port 0's posted window covers its loop at the upstream rate with less
  // than one TLP to spare, so its UpdateFC follows a return after 4 cycles
  // rather than 16. Two returns close together would otherwise hold back the
  // second for up to 19 cycles of that loop.
  for (genvar i = 0; i < LIM_N; i++) begin : g_upd
    localparam int GAP = (i == int'(CLS_P)) ? TIGHT_GAP : UPD_GAP;

    csw_fc_update #(
      .GAP(GAP)
    ) u_update (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_link_up(link_of[i]),
      .i_tick   (tick),
      .i_bump   (bump[i]),
      .o_req    (upd_req[i]),
      .i_ack    (upd_ack_flat[i]),
      .o_dirty  (upd_dirty[i])
    );
  end

  assign o_upd_req = upd_req;

  // ===========================================================================
  // Partner credits
  // ===========================================================================
  for (genvar p = 0; p < PORTS; p++) begin : g_partner
    csw_fc_partner u_partner (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_link_up   (i_link_up[p]),
      .i_restart   (i_restart[p]),
      .i_pfc_valid (i_pfc_valid[p]),
      .i_pfc_init  (i_pfc_init[p]),
      .i_pfc_cls   (i_pfc_cls[p]),
      .i_pfc_hdr   (i_pfc_hdr[p]),
      .i_pfc_data  (i_pfc_data[p]),
      .i_cons_valid(i_tx_cons_valid[p]),
      .i_cons_cls  (i_tx_cons_cls[p]),
      .i_cons_data (i_tx_cons_data[p]),
      .o_hdr_inf   (o_tx_hdr_inf[p]),
      .o_hdr_avail (o_tx_hdr_avail[p]),
      .o_data_inf  (o_tx_data_inf[p]),
      .o_data_avail(o_tx_data_avail[p])
    );
  end

  // ===========================================================================
  // Receive idle
  // ===========================================================================
  // TLPs received and not yet returned, per port. The ingress counts one
  // header credit per TLP it takes in, also for a TLP received whole before
  // link-up fell and parsed after it, and clears its counts only while the
  // link is down and the ingress idle. A change of bit 0 is therefore a
  // receipt exactly when the link was up or the ingress busy in the cycle
  // before. Every return, from either side, gives back one header.
  localparam int OUT_W = $clog2(INIT_HDR[0] + INIT_HDR[1] + INIT_HDR[2] + 1);

  logic [PORTS-1:0][NUM_CLS-1:0] cr_lsb_r;
  logic [PORTS-1:0]              rx_link_r;
  logic [PORTS-1:0][  OUT_W-1:0] out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cr_lsb_r  <= '0;
      rx_link_r <= '0;
    end else begin
      rx_link_r <= i_link_up | i_ing_busy;
      for (int p = 0; p < PORTS; p++) begin
        for (int c = 0; c < NUM_CLS; c++) begin
          cr_lsb_r[p][c] <= i_cr_hdr[p][c][0];
        end
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_out
    logic received;
    logic returned;

    assign received = rx_link_r[p] && (cr_lsb_r[p] != {i_cr_hdr[p][2][0], i_cr_hdr[p][1][0],
                                                       i_cr_hdr[p][0][0]});
    assign returned = stage_hit_r[p] && !stage_grow_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_r[p] <= '0;
      end else if (received != returned) begin
        out_r[p] <= received ? out_r[p] + 1'b1 : out_r[p] - 1'b1;
      end
    end

    // A growth step on its way to the limits counts as a return in flight
    assign o_rx_idle[p] = (out_r[p] == '0) && !stage_hit_r[p]
                          && !(grow_valid && (GROW_PORT[grow_class] == PORT_W'(p)));
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [PORTS-1:0]              link_up_d;
  logic [LIM_N-1:0][DCRED_W-1:0] cr_data_flat;
  logic [REQ_N-1:0]              req_fire;
  logic [REQ_N-1:0][  SRC_W-1:0] req_port;
  logic [REQ_N-1:0][        1:0] req_cls;
  logic [REQ_N-1:0][  INC_W-1:0] req_data;
  logic [LIM_N-1:0][       31:0] offered_hdr;
  logic [LIM_N-1:0][       31:0] offered_data;
  logic [LIM_N-1:0][       31:0] added_hdr;
  logic [LIM_N-1:0][       31:0] added_data;
  logic [REQ_N-1:0][        4:0] wait_r;

  assign cr_data_flat = i_cr_data;

  function automatic int flat(input logic [SRC_W-1:0] port, input logic [1:0] cls);
    return NUM_CLS * int'(port) + int'(cls);
  endfunction
  assign req_fire = {1'b0, o_egr_ret_ready & i_egr_ret_valid, o_ing_ret_ready & i_ing_ret_valid};

  for (genvar p = 0; p < PORTS; p++) begin : g_req_fields
    assign req_port[p]       = SRC_W'(p);
    assign req_cls[p]        = i_ing_ret_cls[p];
    assign req_data[p]       = INC_W'(i_ing_ret_data[p]);
    assign req_port[PORTS+p] = i_egr_ret_src[p];
    assign req_cls[PORTS+p]  = i_egr_ret_cls[p];
    assign req_data[PORTS+p] = INC_W'(i_egr_ret_data[p]);
  end
  assign req_port[REQ_GROW] = SRC_LOCAL;
  assign req_cls[REQ_GROW]  = '0;
  assign req_data[REQ_GROW] = '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_d <= '0;
    end else begin
      link_up_d <= i_link_up;
    end
  end

  // Credits accepted at the handshake, against credits added to the limits
  // or withheld to give a step back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offered_hdr  <= '0;
      offered_data <= '0;
      added_hdr    <= '0;
      added_data   <= '0;
    end else begin
      for (int r = 0; r < REQ_N; r++) begin
        if (req_fire[r] && (req_port[r] < SRC_W'(PORTS))) begin
          offered_hdr[flat(
              req_port[r], req_cls[r]
          )] <= offered_hdr[flat(
              req_port[r], req_cls[r]
          )] + 32'd1;
          offered_data[flat(
              req_port[r], req_cls[r]
          )] <= offered_data[flat(
              req_port[r], req_cls[r]
          )] + 32'(req_data[r]);
        end
      end
      if (stage_valid_r && !stage_grow_r) begin
        added_hdr[flat(
            stage_port_r, stage_cls_r
        )] <= added_hdr[flat(
            stage_port_r, stage_cls_r
        )] + 32'(stage_hdr_r);
        added_data[flat(
            stage_port_r, stage_cls_r
        )] <= added_data[flat(
            stage_port_r, stage_cls_r
        )] + 32'(stage_data_r);
      end
    end
  end

  for (genvar i = 0; i < LIM_N; i++) begin : g_once
    a_return_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (offered_hdr[i] == added_hdr[i]) && (offered_data[i] == added_data[i]));
  end

  // Every pending return is taken within one round of the arbiter, and the
  // transfer carries the fields captured at the choice
  for (genvar r = 0; r < REQ_N; r++) begin : g_wait
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !req_valid[r] || take_r[r]) begin
        wait_r[r] <= '0;
      end else begin
        wait_r[r] <= wait_r[r] + 1'b1;
      end
    end

    a_return_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[r] <= 5'(REQ_N));
    if (r < REQ_GROW) begin : g_match
      a_ready_offered :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) take_r[r] |-> req_valid[r]);
      a_stage_matches :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take_r[r] |-> (req_data[r] == stage_data_r)
                      && ((req_port[r] >= SRC_W'(PORTS)) || ((req_port[r] == stage_port_r) && (req_cls[r] == stage_cls_r))));
    end
  end

  for (genvar i = 0; i < LIM_N; i++) begin : g_chk
    localparam int P = i / NUM_CLS;
    localparam int C = i % NUM_CLS;

    logic [HCRED_W-1:0] win_hdr;
    logic [DCRED_W-1:0] win_data;

    if ((P == 0) || (C == int'(CLS_NP))) begin : g_fixed
      assign win_hdr  = INIT_HDR[i];
      assign win_data = INIT_DATA[i];
    end else begin : g_grown
      localparam int K = 2 * (P - 1) + ((C == int'(CLS_CPL)) ? 1 : 0);
      assign win_hdr  = INIT_HDR[i] + HCRED_W'(grow_win_steps[K]);
      assign win_data = INIT_DATA[i] + (DCRED_W'(grow_win_steps[K]) << 5);
    end

    // Partner never holds more than the window
    a_hdr_within_window :
    assert property (@(posedge i_clk)
      disable iff (!i_rst_n || !i_link_up[P] || !link_up_d[P])
      (cl_hdr_r[P][C] - cr_hdr_flat[i]) <= win_hdr);
    a_data_within_window :
    assert property (@(posedge i_clk)
      disable iff (!i_rst_n || !i_link_up[P] || !link_up_d[P])
      (cl_data_r[P][C] - cr_data_flat[i]) <= win_data);
    a_init_after_restart :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restart[P] |=> (cl_hdr_r[P][C] == INIT_HDR[i]) && (cl_data_r[P][C] == INIT_DATA[i]));
  end

  // Every credit of a restarted port is back, so no return of the old link
  // reaches the new limits and no growth step is lost
  for (genvar p = 0; p < PORTS; p++) begin : g_restart_chk
    a_restart_down :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart[p] |-> !i_link_up[p]);
    a_restart_no_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restart[p] |-> !i_ing_ret_valid[p] && !(stage_valid_r && (stage_port_r == PORT_W'(p))));
    a_stage_hit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_hit_r[p] == (stage_valid_r && (stage_port_r == PORT_W'(p))));
  end

  for (genvar e = 0; e < PORTS; e++) begin : g_ret_chk
    a_egr_ret_src :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_egr_ret_valid[e] |-> i_egr_ret_src[e] <= SRC_REPL);
    a_egr_ret_cls :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_egr_ret_valid[e] |-> i_egr_ret_cls[e] != 2'd3);
    a_ing_ret_cls :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ing_ret_valid[e] |-> i_ing_ret_cls[e] != 2'd3);
    a_egr_ret_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_egr_ret_valid[e] && !o_egr_ret_ready[e] |=>
        i_egr_ret_valid[e] && $stable(
        {i_egr_ret_src[e], i_egr_ret_cls[e], i_egr_ret_data[e]}
    ));
    a_ing_ret_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ing_ret_valid[e] && !o_ing_ret_ready[e] |=>
        i_ing_ret_valid[e] && $stable(
        {i_ing_ret_cls[e], i_ing_ret_data[e]}
    ));
  end
`endif

endmodule
