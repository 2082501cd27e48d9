// =============================================================================
// csw_err.sv : local writer, link-down flush and error reporting
// =============================================================================

module csw_err
  import csw_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_sticky_rst_n,

  // Completions from csw_cfg
  input  logic     i_cpl_valid,
  output logic     o_cpl_ready,
  input  cpl_gen_t i_cpl,

  // Local cell writer
  input  logic  [ PREALLOC-1:0][CELL_W-1:0] i_pre_cell,
  input  logic                              i_pre_valid,
  output logic                              o_wr_req,
  output logic  [   CELL_W-1:0]             o_wr_cell,
  output logic  [CELL_BITS-1:0]             o_wr_data,
  output link_t                             o_wr_link,
  output logic                              o_wr_pop,
  input  logic                              i_wr_gnt,

  // Chain discard
  output logic                  o_disc_valid,
  output logic [    CELL_W-1:0] o_disc_cell0,
  output logic [    CELL_W-1:0] o_disc_cell1,
  output logic [CELL_CNT_W-1:0] o_disc_cells,
  input  logic                  i_disc_ready,

  // Local enqueue
  output logic               o_enq_valid,
  input  logic               i_enq_ready,
  output logic  [PORT_W-1:0] o_enq_port,
  output logic  [       1:0] o_enq_cls,
  output desc_t              o_enq_desc,

  // Departures of locally generated TLPs
  input logic [NUM_PORTS-1:0]                  i_egr_ret_valid,
  input logic [NUM_PORTS-1:0][      SRC_W-1:0] i_egr_ret_src,
  input logic [NUM_PORTS-1:0][TLP_DCRED_W-1:0] i_egr_ret_data,

  input  ing_evt_t [NUM_PORTS-1:0] i_ing_evt,
  input  logic                     i_cfg_ur,
  input  logic     [     CELL_W:0] i_free_count,
  input  logic     [NUM_PORTS-1:0] i_link_up,
  input  logic     [NUM_PORTS-1:0] i_link_live,
  output logic     [NUM_PORTS-1:0] o_link_enable,

  // Link-down flush
  input  logic    [NUM_PORTS-1:0]                i_ur_valid,
  output logic    [NUM_PORTS-1:0]                o_ur_ready,
  input  ur_req_t [NUM_PORTS-1:0]                i_ur,
  input  logic    [NUM_PORTS-1:0]                i_drop_valid,
  input  logic    [NUM_PORTS-1:0][          1:0] i_drop_cls,
  output logic    [NUM_PORTS-1:0]                o_flush,
  input  logic    [NUM_PORTS-1:0]                i_egr_idle,
  input  logic    [NUM_PORTS-1:0]                i_port_empty,
  input  logic    [NUM_PORTS-1:0]                i_ing_busy,
  input  logic    [NUM_PORTS-1:0][NUM_PORTS-1:0] i_ing_route_up,
  input  logic    [NUM_PORTS-1:0]                i_rx_idle,
  output logic    [NUM_PORTS-1:0]                o_fc_restart,

  // Error controls, status and counters
  input  bridge_err_cfg_t [NUM_PORTS-1:0] i_err_cfg,
  output bridge_err_set_t [NUM_PORTS-1:0] o_err_set,
  output err_cnt_t        [NUM_PORTS-1:0] o_err_cnt,

  // Port services messages
  input  logic     i_svc_msg_valid,
  output logic     o_svc_msg_ready,
  input  msg_gen_t i_svc_msg
);

  // ===========================================================================
  // Link-down flush
  // ===========================================================================
  logic [NUM_PORTS-1:0] link_disable;
  logic [NUM_PORTS-1:1] ur_open;
  logic [NUM_PORTS-1:0] ur_busy;
  logic [NUM_PORTS-1:0] enq_busy;
  logic [NUM_PORTS-1:0] flush_ur;

  for (genvar n = 0; n < NUM_PORTS; n++) begin : g_port
    assign link_disable[n] = (n != 0) && i_err_cfg[n].link_disable;
    assign enq_busy[n]     = o_enq_valid && (o_enq_port == PORT_W'(n));
  end

  csw_err_flush #(
    .PORTS(NUM_PORTS)
  ) u_flush (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_link_up     (i_link_up),
    .i_link_live   (i_link_live),
    .i_link_disable(link_disable),
    .o_link_enable (o_link_enable),
    .o_flush       (o_flush),
    .o_ur_open     (ur_open),
    .i_ur_busy     (ur_busy),
    .i_enq_busy    (enq_busy),
    .i_egr_idle    (i_egr_idle),
    .i_port_empty  (i_port_empty),
    .i_ing_busy    (i_ing_busy),
    .i_ing_route_up(i_ing_route_up),
    .i_rx_idle     (i_rx_idle),
    .o_fc_restart  (o_fc_restart)
  );

  // ===========================================================================
  // Local writer
  // ===========================================================================
  logic     msg_valid;
  logic     msg_ready;
  msg_gen_t msg;
  logic     rep_msg_valid;
  logic     rep_msg_ready;
  msg_gen_t rep_msg;

  csw_err_writer u_writer (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cpl_valid    (i_cpl_valid),
    .o_cpl_ready    (o_cpl_ready),
    .i_cpl          (i_cpl),
    .i_ur_valid     (i_ur_valid),
    .i_ur_open      (ur_open),
    .o_ur_ready     (o_ur_ready),
    .i_ur           (i_ur),
    .i_err_cfg      (i_err_cfg),
    .o_ur_busy      (ur_busy),
    .o_flush_ur     (flush_ur),
    .i_msg_valid    (msg_valid),
    .o_msg_ready    (msg_ready),
    .i_msg          (msg),
    .i_pre_cell     (i_pre_cell),
    .i_pre_valid    (i_pre_valid),
    .o_wr_req       (o_wr_req),
    .o_wr_cell      (o_wr_cell),
    .o_wr_data      (o_wr_data),
    .o_wr_link      (o_wr_link),
    .o_wr_pop       (o_wr_pop),
    .i_wr_gnt       (i_wr_gnt),
    .o_enq_valid    (o_enq_valid),
    .i_enq_ready    (i_enq_ready),
    .o_enq_port     (o_enq_port),
    .o_enq_cls      (o_enq_cls),
    .o_enq_desc     (o_enq_desc),
    .i_egr_ret_valid(i_egr_ret_valid),
    .i_egr_ret_src  (i_egr_ret_src),
    .i_egr_ret_data (i_egr_ret_data)
  );

  // ===========================================================================
  // Error reporting
  // ===========================================================================
  // A UR answered by the configuration space counts as a UR of port 0. It
  // waits for a cycle without an ingress 0 event, so each port's events stay
  // one-hot; requests are at least three cycles apart, so one flag is enough.
  logic                     cfg_ur_pend_r;
  logic                     cfg_ur_take;
  ing_evt_t [NUM_PORTS-1:0] report_evt;

  assign cfg_ur_take = (i_cfg_ur || cfg_ur_pend_r) && (i_ing_evt[0] == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_ur_pend_r <= 1'b0;
    end else begin
      cfg_ur_pend_r <= (i_cfg_ur || cfg_ur_pend_r) && !cfg_ur_take;
    end
  end

  always_comb begin
    report_evt          = i_ing_evt;
    report_evt[0].ur_np = i_ing_evt[0].ur_np || cfg_ur_take;
  end

  csw_err_report u_report (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_sticky_rst_n(i_sticky_rst_n),
    .i_ing_evt     (report_evt),
    .i_drop_valid  (i_drop_valid),
    .i_drop_cls    (i_drop_cls),
    .i_flush_ur    (flush_ur),
    .i_err_cfg     (i_err_cfg),
    .o_err_set     (o_err_set),
    .o_err_cnt     (o_err_cnt),
    .o_msg_valid   (rep_msg_valid),
    .i_msg_ready   (rep_msg_ready),
    .o_msg         (rep_msg)
  );

  // ===========================================================================
  // Message arbitration
  // ===========================================================================
  // Error and port services messages alternate when both wait. The flop
  // follows the source on offer until the writer takes it, so the writer's
  // request never changes under it, and then passes the turn to the other.
  logic pick_svc;
  logic turn_svc_r;

  assign pick_svc  = i_svc_msg_valid && (!rep_msg_valid || turn_svc_r);
  assign msg_valid = i_svc_msg_valid || rep_msg_valid;

  // Error messages carry no data, so the data dword always comes from the
  // port services and the writer ignores it without with_data
  always_comb begin
    msg      = pick_svc ? i_svc_msg : rep_msg;
    msg.data = i_svc_msg.data;
  end
  assign o_svc_msg_ready = msg_ready && pick_svc;
  assign rep_msg_ready   = msg_ready && !pick_svc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_svc_r <= 1'b0;
    end else if (msg_valid) begin
      turn_svc_r <= msg_ready ? !pick_svc : pick_svc;
    end
  end

  // ===========================================================================
  // Chain discard
  // ===========================================================================
  // Every TLP the writer handles keeps its cells, so no chain is dropped here.
  assign o_disc_valid = 1'b0;
  assign o_disc_cell0 = '0;
  assign o_disc_cell1 = '0;
  assign o_disc_cells = '0;

  logic unused_ok;
  assign unused_ok = i_disc_ready ^ (^i_free_count);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_no_disc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_disc_valid);
  a_link_enable_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_link_enable == '0);
  a_cfg_ur_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg_ur |-> !cfg_ur_pend_r);
  a_rep_msg_no_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rep_msg_valid |-> !rep_msg.with_data);
  a_svc_msg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_svc_msg_valid && !o_svc_msg_ready |=> i_svc_msg_valid && $stable(
      i_svc_msg
  ));
  a_svc_msg_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_svc_msg_valid |-> !$isunknown(
      i_svc_msg
  ));
  a_msg_pick_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) msg_valid && !msg_ready |=> $stable(
      pick_svc
  ));
  a_msg_turns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    msg_ready && pick_svc ##1 rep_msg_valid |-> !pick_svc);
  a_msg_turns_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rep_msg_ready && rep_msg_valid ##1 i_svc_msg_valid |-> pick_svc);
`endif

endmodule
