// =============================================================================
// csw_err.sv : local TLP writer, link enables and error events
// =============================================================================

module csw_err
  import csw_pkg::*;
(
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  logic                                   i_sticky_rst_n,

  // Completions from csw_cfg
  input  logic                                   i_cpl_valid,
  output logic                                   o_cpl_ready,
  input  cpl_gen_t                               i_cpl,

  // Local cell writer
  input  logic [PREALLOC-1:0][CELL_W-1:0]        i_pre_cell,
  input  logic                                   i_pre_valid,
  output logic                                   o_wr_req,
  output logic [CELL_W-1:0]                      o_wr_cell,
  output logic [CELL_BITS-1:0]                   o_wr_data,
  output link_t                                  o_wr_link,
  output logic                                   o_wr_pop,
  input  logic                                   i_wr_gnt,

  // Chain discard
  output logic                                   o_disc_valid,
  output logic [CELL_W-1:0]                      o_disc_cell0,
  output logic [CELL_W-1:0]                      o_disc_cell1,
  output logic [CELL_CNT_W-1:0]                  o_disc_cells,
  input  logic                                   i_disc_ready,

  // Local enqueue
  output logic                                   o_enq_valid,
  input  logic                                   i_enq_ready,
  output logic [PORT_W-1:0]                      o_enq_port,
  output logic [1:0]                             o_enq_cls,
  output desc_t                                  o_enq_desc,

  // Departures of locally generated TLPs
  input  logic [NUM_PORTS-1:0]                   i_egr_ret_valid,
  input  logic [NUM_PORTS-1:0][SRC_W-1:0]        i_egr_ret_src,
  input  logic [NUM_PORTS-1:0][TLP_DCRED_W-1:0]  i_egr_ret_data,

  input  ing_evt_t [NUM_PORTS-1:0]               i_ing_evt,
  input  logic [CELL_W:0]                        i_free_count,
  input  logic [NUM_PORTS-1:0]                   i_link_up,
  output logic [NUM_PORTS-1:0]                   o_link_enable,

  // Link-down flush
  input  logic [NUM_PORTS-1:0]                   i_ur_valid,
  output logic [NUM_PORTS-1:0]                   o_ur_ready,
  input  ur_req_t [NUM_PORTS-1:0]                i_ur,
  input  logic [NUM_PORTS-1:0]                   i_drop_valid,
  input  logic [NUM_PORTS-1:0][1:0]              i_drop_cls,
  output logic [NUM_PORTS-1:0]                   o_flush,
  input  logic [NUM_PORTS-1:0]                   i_egr_idle,
  input  logic [NUM_PORTS-1:0]                   i_port_empty,
  input  logic [NUM_PORTS-1:0]                   i_ing_busy,
  input  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]    i_ing_route_up,
  input  logic [NUM_PORTS-1:0]                   i_rx_idle,
  output logic [NUM_PORTS-1:0]                   o_fc_restart,

  // Error controls, status and counters
  input  bridge_err_cfg_t [NUM_PORTS-1:0]        i_err_cfg,
  output bridge_err_set_t [NUM_PORTS-1:0]        o_err_set,
  output err_cnt_t [NUM_PORTS-1:0]               o_err_cnt
);

  // ===========================================================================
  // Completion header
  // ===========================================================================
  localparam int CPL_HDR_DW = 3;

  typedef enum logic [1:0] {
    S_IDLE  = 2'd0,
    S_WRITE = 2'd1,
    S_ENQ   = 2'd2
  } state_e;

  state_e      state_r;
  cpl_gen_t    cpl_r;
  logic        accept;
  logic [31:0] hdr_dw0;
  logic [31:0] hdr_dw1;
  logic [31:0] hdr_dw2;

  // Byte 0 of the TLP travels in bits 7:0, so each header dword as drawn in
  // the base specification is byte-reversed into the cell.
  function automatic logic [31:0] wire_order(input logic [31:0] dw);
    return {dw[7:0], dw[15:8], dw[23:16], dw[31:24]};
  endfunction

  assign hdr_dw0 = {cpl_r.with_data ? FMT_3DW_DATA : FMT_3DW,
                    TYPE_CPL,
                    1'b0,                                   // T9
                    cpl_r.tc,
                    1'b0,                                   // T8
                    cpl_r.attr[2],                          // IDO
                    1'b0,                                   // LN
                    1'b0,                                   // TH
                    1'b0,                                   // TD
                    1'b0,                                   // EP
                    cpl_r.attr[1:0],                        // RO, NS
                    2'b00,                                  // AT
                    cpl_r.with_data ? 10'd1 : 10'd0};
  assign hdr_dw1 = {cpl_r.cpl_id, cpl_r.status, 1'b0, cpl_r.byte_count};
  assign hdr_dw2 = {cpl_r.req_id, cpl_r.tag, 1'b0, cpl_r.lower_addr};

  // ===========================================================================
  // Sequencing
  // ===========================================================================
  assign o_cpl_ready = (state_r == S_IDLE);
  assign accept      = i_cpl_valid && o_cpl_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
    end else begin
      case (state_r)
        S_IDLE:  if (accept) state_r <= S_WRITE;
        S_WRITE: if (i_wr_gnt) state_r <= S_ENQ;
        S_ENQ:   if (i_enq_ready) state_r <= S_IDLE;
        default: state_r <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      cpl_r <= i_cpl;
    end
  end

  // ===========================================================================
  // Cell write in place
  // ===========================================================================
  assign o_wr_req  = (state_r == S_WRITE);
  assign o_wr_cell = cpl_r.head_cell;
  assign o_wr_pop  = 1'b0;
  assign o_wr_data = {{(CELL_DW - CPL_HDR_DW - 1) * 32{1'b0}},
                      cpl_r.with_data ? cpl_r.data : 32'h0000_0000,
                      wire_order(hdr_dw2),
                      wire_order(hdr_dw1),
                      wire_order(hdr_dw0)};

  always_comb begin
    o_wr_link          = '0;
    o_wr_link.last     = 1'b1;
    o_wr_link.dw_count = cpl_r.with_data ? 4'(CPL_HDR_DW + 1) : 4'(CPL_HDR_DW);
  end

  // ===========================================================================
  // Enqueue after the write grant
  // ===========================================================================
  assign o_enq_valid = (state_r == S_ENQ);
  assign o_enq_port  = cpl_r.port;
  assign o_enq_cls   = CLS_CPL;

  always_comb begin
    o_enq_desc           = '0;
    o_enq_desc.cell0     = cpl_r.head_cell;
    o_enq_desc.dwords    = cpl_r.with_data ? TLP_DW_W'(CPL_HDR_DW + 1) : TLP_DW_W'(CPL_HDR_DW);
    o_enq_desc.tx_data   = cpl_r.with_data ? TLP_DCRED_W'(1) : '0;
    o_enq_desc.ro        = cpl_r.attr[1];
    o_enq_desc.stamp_src = SRC_LOCAL;
    o_enq_desc.ret_src   = cpl_r.ret_src;
    o_enq_desc.ret_cls   = cpl_r.ret_cls;
    o_enq_desc.ret_data  = cpl_r.ret_data;
  end

  // ===========================================================================
  // Chain discard
  // ===========================================================================
  assign o_disc_valid = 1'b0;
  assign o_disc_cell0 = '0;
  assign o_disc_cell1 = '0;
  assign o_disc_cells = '0;

  // ===========================================================================
  // Link enables
  // ===========================================================================
  logic link_enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_enable_r <= 1'b0;
    end else begin
      link_enable_r <= 1'b1;
    end
  end

  assign o_link_enable = {NUM_PORTS{link_enable_r}};

  // ===========================================================================
  // Error reporting
  // ===========================================================================
  logic     msg_valid;
  msg_gen_t msg;

  csw_err_report u_report (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_sticky_rst_n (i_sticky_rst_n),
    .i_ing_evt      (i_ing_evt),
    .i_drop_valid   (i_drop_valid),
    .i_drop_cls     (i_drop_cls),
    .i_flush_ur     ('0),
    .i_err_cfg      (i_err_cfg),
    .o_err_set      (o_err_set),
    .o_err_cnt      (o_err_cnt),
    .o_msg_valid    (msg_valid),
    .i_msg_ready    (1'b0),
    .o_msg          (msg)
  );

  // ===========================================================================
  // Link-down flush
  // ===========================================================================
  assign o_ur_ready   = '0;
  assign o_flush      = '0;
  assign o_fc_restart = '0;

  // Completions are written into the request's own cell, so no local cell is
  // drawn yet. The flush inputs and messages are not used yet.
  logic unused_ok;
  assign unused_ok = (^i_pre_cell) ^ i_pre_valid ^ i_disc_ready
                   ^ (^i_free_count) ^ (^i_link_up) ^ (^i_egr_ret_valid)
                   ^ (^i_egr_ret_src) ^ (^i_egr_ret_data) ^ (^i_ur_valid) ^ (^i_ur)
                   ^ (^i_egr_idle) ^ (^i_port_empty) ^ (^i_ing_busy) ^ (^i_ing_route_up)
                   ^ (^i_rx_idle) ^ msg_valid ^ (^msg);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_cpl_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_valid && !o_cpl_ready |=> i_cpl_valid && $stable(i_cpl));
  a_cpl_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_valid |-> !$isunknown(i_cpl));
  a_cpl_port : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_valid |-> i_cpl.port < PORT_W'(NUM_PORTS));
  a_wr_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req && !i_wr_gnt |=> o_wr_req && $stable(o_wr_cell) && $stable(o_wr_data)
                              && $stable(o_wr_link));
  a_gnt_requested : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_gnt |-> o_wr_req);
  a_enq_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_enq_valid && !i_enq_ready |=> o_enq_valid && $stable(o_enq_port) && $stable(o_enq_desc));
  a_enq_after_write : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $rose(o_enq_valid) |-> $past(o_wr_req && i_wr_gnt));
  a_no_disc : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_disc_valid);
  a_link_enable_reset : assert property (@(posedge i_clk)
    !i_rst_n |=> o_link_enable == '0);
  a_link_enable_run : assert property (@(posedge i_clk)
    i_rst_n |=> o_link_enable == '1 || !i_rst_n);

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_ret_chk
    a_no_local_ret : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_egr_ret_valid[e] |-> i_egr_ret_src[e] != SRC_LOCAL);
  end
`endif

endmodule
