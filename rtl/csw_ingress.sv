// =============================================================================
// csw_ingress.sv : ingress ports sharing one header decoder
// =============================================================================

module csw_ingress
  import csw_pkg::*;
  import csw_ingress_pkg::*;
#(
  parameter int PORT_ID = 0,
  parameter int MEMBERS = 1,     // ports PORT_ID to PORT_ID + MEMBERS - 1
  parameter int BEAT_DW = UP_DW
) (
  input logic i_clk,
  input logic i_rst_n,

  // RX streams
  input  logic [MEMBERS-1:0]                 i_rx_valid,
  output logic [MEMBERS-1:0]                 o_rx_ready,
  input  logic [MEMBERS-1:0][BEAT_DW*32-1:0] i_rx_data,
  input  logic [MEMBERS-1:0][   BEAT_DW-1:0] i_rx_dwen,
  input  logic [MEMBERS-1:0]                 i_rx_sop,
  input  logic [MEMBERS-1:0]                 i_rx_eop,

  // Routing snapshot sources
  input bridge_cfg_t [NUM_PORTS-1:0] i_bridge_cfg,
  input logic        [NUM_PORTS-1:0] i_port_up,

  // Receive credits
  input  logic [MEMBERS-1:0][    NUM_CLS-1:0][HCRED_W-1:0] i_cl_hdr,
  input  logic [MEMBERS-1:0][    NUM_CLS-1:0][DCRED_W-1:0] i_cl_data,
  output logic [MEMBERS-1:0][    NUM_CLS-1:0][HCRED_W-1:0] o_cr_hdr,
  output logic [MEMBERS-1:0][    NUM_CLS-1:0][DCRED_W-1:0] o_cr_data,
  output logic [MEMBERS-1:0]                               o_ret_valid,
  output logic [MEMBERS-1:0][            1:0]              o_ret_cls,
  output logic [MEMBERS-1:0][LEN_DCRED_W-1:0]              o_ret_data,
  input  logic [MEMBERS-1:0]                               i_ret_ready,

  // Cell writers
  input  logic  [    MEMBERS-1:0][ PREALLOC-1:0][CELL_W-1:0] i_pre_cell,
  input  logic  [    MEMBERS-1:0]                            i_pre_valid,
  input  logic  [PREALLOC_UP-1:0][   CELL_W-1:0]             i_pre_up_cell,
  input  logic                                               i_pre_up_valid,
  output logic  [    MEMBERS-1:0]                            o_wr_req,
  output logic  [    MEMBERS-1:0][   CELL_W-1:0]             o_wr_cell,
  output logic  [    MEMBERS-1:0][CELL_BITS-1:0]             o_wr_data,
  output link_t [    MEMBERS-1:0]                            o_wr_link,
  output logic  [    MEMBERS-1:0]                            o_wr_pop,
  input  logic  [    MEMBERS-1:0]                            i_wr_gnt,

  // Chain discard
  output logic [MEMBERS-1:0]                 o_disc_valid,
  output logic [MEMBERS-1:0][    CELL_W-1:0] o_disc_cell0,
  output logic [MEMBERS-1:0][    CELL_W-1:0] o_disc_cell1,
  output logic [MEMBERS-1:0][CELL_CNT_W-1:0] o_disc_cells,
  input  logic [MEMBERS-1:0]                 i_disc_ready,

  // Enqueue
  output logic  [MEMBERS-1:0]             o_enq_valid,
  input  logic  [MEMBERS-1:0]             i_enq_ready,
  output logic  [MEMBERS-1:0][PORT_W-1:0] o_enq_port,
  output logic  [MEMBERS-1:0][       1:0] o_enq_cls,
  output desc_t [MEMBERS-1:0]             o_enq_desc,

  // Configuration requests, port 0 only
  output logic     o_cfg_valid,
  input  logic     i_cfg_ready,
  output cfg_req_t o_cfg_req,

  output ing_evt_t [MEMBERS-1:0] o_evt,
  output svc_evt_t [MEMBERS-1:0] o_svc_evt,

  // Broadcast copies leaving, port 0 only
  input logic [NUM_PORTS-1:0]                  i_repl_ret_valid,
  input logic [NUM_PORTS-1:0][TLP_DCRED_W-1:0] i_repl_ret_cells,

  // Pipeline occupancy, for the link-down flush
  output logic [MEMBERS-1:0]                o_busy,
  output logic [MEMBERS-1:0][NUM_PORTS-1:0] o_route_up
);

  // ===========================================================================
  // Decoder requests and grants
  // ===========================================================================
  logic      [MEMBERS-1:0]                 dec_req_nxt;
  logic      [MEMBERS-1:0]                 dec_gnt_nxt;
  logic      [MEMBERS-1:0]                 dec_gnt_r;
  logic      [MEMBERS-1:0]                 parse;
  logic      [MEMBERS-1:0][    SLOT_W-1:0] parse_slot;
  logic      [MEMBERS-1:0][BEAT_DW*32-1:0] hdr;
  logic      [MEMBERS-1:0][   BEAT_DW-1:0] hdr_dwen;
  logic      [MEMBERS-1:0][           9:0] power;
  logic      [MEMBERS-1:0][ NUM_PORTS-1:0] snap_up;
  logic      [MEMBERS-1:0]                 route_valid;

  logic                                    member;
  logic                                    hdr_found;
  tlp_info_t                               info;
  cfg_info_t                               cfg_info;
  logic      [ NEED_W-1:0]                 need;
  logic      [  LEN_W-1:0]                 implied_dw;
  logic                                    convert;
  logic                                    dec_route_valid;
  logic                                    dec_route_member;
  logic      [ SLOT_W-1:0]                 route_slot;
  route_t                                  route;

  // A header asks for the decoder in the cycle before it waits in the beat
  // stage, and the grant is registered, so the registered ready of each port
  // already knows whether its header will be parsed. When both ask, the
  // member that was not granted last goes first.
  if (MEMBERS > 1) begin : g_arbiter
    logic turn_r;

    assign dec_gnt_nxt[0] = dec_req_nxt[0] && (!dec_req_nxt[1] || !turn_r);
    assign dec_gnt_nxt[1] = dec_req_nxt[1] && (!dec_req_nxt[0] || turn_r);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        turn_r    <= 1'b0;
        dec_gnt_r <= '0;
      end else begin
        dec_gnt_r <= dec_gnt_nxt;
        if (dec_gnt_nxt[0]) begin
          turn_r <= 1'b1;
        end else if (dec_gnt_nxt[1]) begin
          turn_r <= 1'b0;
        end
      end
    end

    assign member = dec_gnt_r[1];
  end else begin : g_alone
    assign dec_gnt_nxt = dec_req_nxt;
    assign dec_gnt_r   = '1;
    assign member      = 1'b0;
  end

  // ===========================================================================
  // Shared header decoder
  // ===========================================================================
  csw_ingress_decode #(
    .PORT_ID(PORT_ID),
    .MEMBERS(MEMBERS),
    .BEAT_DW(BEAT_DW)
  ) u_decode (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_parse       (|parse),
    .i_member      (member),
    .i_slot        (parse_slot[member]),
    .i_hdr         (hdr[member]),
    .i_hdr_dwen    (hdr_dwen[member]),
    .i_power       (power[member]),
    .i_bridge_cfg  (i_bridge_cfg),
    .i_port_up     (snap_up[member]),
    .o_hdr_found   (hdr_found),
    .o_info        (info),
    .o_cfg         (cfg_info),
    .o_need        (need),
    .o_implied_dw  (implied_dw),
    .o_convert     (convert),
    .o_route_valid (dec_route_valid),
    .o_route_member(dec_route_member),
    .o_route_slot  (route_slot),
    .o_route       (route)
  );

  // ===========================================================================
  // Ports
  // ===========================================================================
  for (genvar m = 0; m < MEMBERS; m++) begin : g_port
    logic     cfg_valid;
    cfg_req_t cfg_req;

    assign route_valid[m] = dec_route_valid && (dec_route_member == 1'(m));

    csw_ingress_port #(
      .PORT_ID(PORT_ID + m),
      .BEAT_DW(BEAT_DW)
    ) u_port (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rx_valid      (i_rx_valid[m]),
      .o_rx_ready      (o_rx_ready[m]),
      .i_rx_data       (i_rx_data[m]),
      .i_rx_dwen       (i_rx_dwen[m]),
      .i_rx_sop        (i_rx_sop[m]),
      .i_rx_eop        (i_rx_eop[m]),
      .i_port_up       (i_port_up),
      .o_dec_req_nxt   (dec_req_nxt[m]),
      .i_dec_gnt_nxt   (dec_gnt_nxt[m]),
      .i_dec_gnt       (dec_gnt_r[m]),
      .o_parse         (parse[m]),
      .o_parse_slot    (parse_slot[m]),
      .o_hdr           (hdr[m]),
      .o_hdr_dwen      (hdr_dwen[m]),
      .i_hdr_found     (hdr_found),
      .o_power         (power[m]),
      .o_snap_up       (snap_up[m]),
      .i_info          (info),
      .i_cfg_info      (cfg_info),
      .i_need          (need),
      .i_implied_dw    (implied_dw),
      .i_convert       (convert),
      .i_route_valid   (route_valid[m]),
      .i_route_slot    (route_slot),
      .i_route         (route),
      .i_cl_hdr        (i_cl_hdr[m]),
      .i_cl_data       (i_cl_data[m]),
      .o_cr_hdr        (o_cr_hdr[m]),
      .o_cr_data       (o_cr_data[m]),
      .o_ret_valid     (o_ret_valid[m]),
      .o_ret_cls       (o_ret_cls[m]),
      .o_ret_data      (o_ret_data[m]),
      .i_ret_ready     (i_ret_ready[m]),
      .i_pre_cell      (i_pre_cell[m]),
      .i_pre_valid     (i_pre_valid[m]),
      .i_pre_up_cell   (i_pre_up_cell),
      .i_pre_up_valid  (i_pre_up_valid),
      .o_wr_req        (o_wr_req[m]),
      .o_wr_cell       (o_wr_cell[m]),
      .o_wr_data       (o_wr_data[m]),
      .o_wr_link       (o_wr_link[m]),
      .o_wr_pop        (o_wr_pop[m]),
      .i_wr_gnt        (i_wr_gnt[m]),
      .o_disc_valid    (o_disc_valid[m]),
      .o_disc_cell0    (o_disc_cell0[m]),
      .o_disc_cell1    (o_disc_cell1[m]),
      .o_disc_cells    (o_disc_cells[m]),
      .i_disc_ready    (i_disc_ready[m]),
      .o_enq_valid     (o_enq_valid[m]),
      .i_enq_ready     (i_enq_ready[m]),
      .o_enq_port      (o_enq_port[m]),
      .o_enq_cls       (o_enq_cls[m]),
      .o_enq_desc      (o_enq_desc[m]),
      .o_cfg_valid     (cfg_valid),
      .i_cfg_ready     (i_cfg_ready),
      .o_cfg_req       (cfg_req),
      .o_evt           (o_evt[m]),
      .o_svc_evt       (o_svc_evt[m]),
      .i_repl_ret_valid(i_repl_ret_valid),
      .i_repl_ret_cells(i_repl_ret_cells),
      .o_busy          (o_busy[m]),
      .o_route_up      (o_route_up[m])
    );

    // Configuration requests and broadcast copies exist on port 0 alone
    if (m == 0) begin : g_cfg
      assign o_cfg_valid = cfg_valid;
      assign o_cfg_req   = cfg_req;
    end else begin : g_no_cfg
      logic unused_cfg;
      assign unused_cfg = cfg_valid ^ (^cfg_req);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_parse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(parse));
  a_parse_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (parse & ~dec_gnt_r) == '0);
  a_gnt_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (MEMBERS == 1) || $onehot0(dec_gnt_nxt));
  a_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dec_gnt_nxt & ~dec_req_nxt) == '0);
`endif

endmodule
