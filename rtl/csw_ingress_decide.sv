// =============================================================================
// csw_ingress_decide.sv : decision and output stage of one port
// =============================================================================

module csw_ingress_decide
  import csw_pkg::*;
  import csw_ingress_pkg::*;
#(
  parameter int PORT_ID = 0
) (
  input logic i_clk,
  input logic i_rst_n,

  // Configuration request fields, held from the parse
  input logic      i_parse,
  input cfg_info_t i_cfg_info,

  // Oldest slot
  input  logic                       i_complete,
  input  tlp_info_t                  i_head,
  input  route_t                     i_head_route,
  input  logic      [CELL_CNT_W-1:0] i_head_cells,
  input  logic      [ NUM_PORTS-1:0] i_head_up,
  input  logic                       i_head_abandon,
  input  logic                       i_head_overflow,
  input  logic                       i_head_len_err,
  input  logic                       i_head_charged,
  input  logic                       i_head_barrier,
  input  logic      [    CELL_W-1:0] i_head_cell0,
  input  logic      [    CELL_W-1:0] i_head_cell1,
  input  logic      [    CELL_W-1:0] i_head_cell2,
  output logic                       o_take,
  output logic                       o_is_copy,
  output logic                       o_is_drop,

  // Broadcast copies, port 0
  input  logic [  NUM_PORTS-1:1] i_bc_mask,
  input  logic [  NUM_PORTS-1:1] i_bc_rest,
  input  logic                   i_bc_repl,
  input  logic [TLP_DCRED_W-1:0] i_bc_repl_cells,
  input  logic [     PORT_W-1:0] i_bc_first_port,
  input  logic [     PORT_W-1:0] i_bc_next_port,
  input  logic [     CELL_W-1:0] i_bc_cell0,
  input  logic [     CELL_W-1:0] i_bc_cell1,
  output logic                   o_advance,

  // Head rewrite for a UR completion
  output logic               o_rw_req,
  output logic [ CELL_W-1:0] o_rw_cell,
  output logic [RW_BITS-1:0] o_rw_data,
  input  logic               i_rw_gnt,

  // Output stage state
  output logic                 o_valid,
  output logic                 o_more,
  output logic                 o_barrier_done,
  output logic [NUM_PORTS-1:0] o_out_up,

  // Credit return of a dropped TLP
  output logic                   o_ret_valid,
  output logic [            1:0] o_ret_cls,
  output logic [LEN_DCRED_W-1:0] o_ret_data,
  input  logic                   i_ret_ready,

  // Chain discard
  output logic                  o_disc_valid,
  output logic [    CELL_W-1:0] o_disc_cell0,
  output logic [    CELL_W-1:0] o_disc_cell1,
  output logic [CELL_CNT_W-1:0] o_disc_cells,
  input  logic                  i_disc_ready,

  // Enqueue
  output logic               o_enq_valid,
  input  logic               i_enq_ready,
  output logic  [PORT_W-1:0] o_enq_port,
  output logic  [       1:0] o_enq_cls,
  output desc_t              o_enq_desc,

  // Configuration requests, port 0 only
  output logic     o_cfg_valid,
  input  logic     i_cfg_ready,
  output cfg_req_t o_cfg_req,

  output ing_evt_t o_evt,
  output svc_evt_t o_svc_evt
);

  // ===========================================================================
  // Declarations
  // ===========================================================================
  logic                       take;
  logic                       d4_valid_r;
  logic                       d4_enq_r;
  logic                       d4_cfg_r;
  logic                       d4_rw_r;
  logic                       d4_disc_r;
  logic                       d4_ret_r;
  logic                       d4_barrier_r;
  logic                       d4_done;
  logic     [     PORT_W-1:0] d4_port_r;
  logic     [            1:0] d4_cls_r;
  logic     [     CELL_W-1:0] d4_cell0_r;
  logic     [     CELL_W-1:0] d4_cell1_r;
  logic     [   TLP_DW_W-1:0] d4_dwords_r;
  logic                       d4_tx_data_r;
  logic                       d4_ro_r;
  logic     [            1:0] d4_ret_cls_r;
  logic     [LEN_DCRED_W-1:0] d4_ret_data_r;
  logic     [           15:0] d4_req_id_r;
  logic     [            7:0] d4_tag_r;
  logic                       d4_tag9_r;
  logic                       d4_tag8_r;
  logic     [            2:0] d4_tc_r;
  logic     [            2:0] d4_attr_r;
  logic     [      BUS_W-1:0] d4_cpl_bus_r;
  logic     [     CELL_W-1:0] d4_disc_cell0_r;
  logic     [     CELL_W-1:0] d4_disc_cell1_r;
  logic     [ CELL_CNT_W-1:0] d4_disc_cells_r;
  logic     [    RW_BITS-1:0] ur_hdr;
  logic                       more;
  logic                       advance;
  ing_evt_t                   evt_r;
  svc_evt_t                   svc_evt_r;
  logic     [  NUM_PORTS-1:1] bc_mask;
  logic     [  NUM_PORTS-1:1] bc_rest;
  logic                       bc_repl;
  logic     [TLP_DCRED_W-1:0] bc_repl_cells;
  logic     [     PORT_W-1:0] bc_first_port;
  logic     [     PORT_W-1:0] bc_next_port;
  logic     [     CELL_W-1:0] bc_cell0;
  logic     [     CELL_W-1:0] bc_cell1;

  // Copies exist on port 0 alone, so the other ports drop these inputs here
  // and the copy logic folds away in a hierarchical build
  if (PORT_ID == 0) begin : g_copies
    assign bc_mask       = i_bc_mask;
    assign bc_rest       = i_bc_rest;
    assign bc_repl       = i_bc_repl;
    assign bc_repl_cells = i_bc_repl_cells;
    assign bc_first_port = i_bc_first_port;
    assign bc_next_port  = i_bc_next_port;
    assign bc_cell0      = i_bc_cell0;
    assign bc_cell1      = i_bc_cell1;
  end else begin : g_no_copies
    logic unused_copies;
    assign unused_copies = ^{i_bc_mask, i_bc_rest, i_bc_repl, i_bc_repl_cells, i_bc_first_port,
                             i_bc_next_port, i_bc_cell0, i_bc_cell1, i_head.bcast};
    assign bc_mask = '0;
    assign bc_rest = '0;
    assign bc_repl = 1'b0;
    assign bc_repl_cells = '0;
    assign bc_first_port = '0;
    assign bc_next_port = '0;
    assign bc_cell0 = '0;
    assign bc_cell1 = '0;
  end


  // ===========================================================================
  // Configuration request fields, port 0 only
  // ===========================================================================
  // Every configuration request holds the barrier until its decision has
  // been taken, so one register serves it.
  cfg_info_t cfg_r;

  if (PORT_ID == 0) begin : g_cfg_hold
    always_ff @(posedge i_clk) begin
      if (i_parse && i_cfg_info.request) begin
        cfg_r <= i_cfg_info;
      end
    end
  end else begin : g_no_cfg_hold
    logic unused_parse;
    assign unused_parse = i_parse;
    assign cfg_r        = '0;
  end

  // ===========================================================================
  // Decision
  // ===========================================================================
  tlp_info_t                  head;
  route_t                     head_route;
  logic      [CELL_CNT_W-1:0] head_cells;
  logic                       is_fwd;
  logic                       is_local;
  logic                       is_ur_cpl;
  logic                       is_drop;
  logic                       is_copy;
  ing_evt_t                   evt_nxt;
  svc_evt_t                   svc_nxt;

  always_comb begin
    head = i_head;
    if (PORT_ID != 0) begin
      head.bcast = 1'b0;
    end
  end
  assign head_cells = i_head_cells;
  assign head_route = i_head_route;
  assign take       = i_complete && (!d4_valid_r || d4_done);

  always_comb begin
    is_fwd    = 1'b0;
    is_local  = 1'b0;
    is_ur_cpl = 1'b0;
    is_drop   = 1'b0;
    is_copy   = 1'b0;
    evt_nxt   = '0;
    svc_nxt   = '0;
    if (i_head_abandon) begin
      is_drop = 1'b1;
    end else if (i_head_overflow) begin
      is_drop          = 1'b1;
      evt_nxt.overflow = 1'b1;
    end else if (head.bad || i_head_len_err) begin
      is_drop           = 1'b1;
      evt_nxt.malformed = 1'b1;
    end else begin
      case (head_route.outcome)
        RT_FWD: begin
          is_fwd               = 1'b1;
          evt_nxt.sys_err_rx   = head.sys_err;
          evt_nxt.poisoned     = head.ep && !head.sys_err && (head.cls != CLS_CPL);
          evt_nxt.poisoned_cpl = head.ep && !head.sys_err && (head.cls == CLS_CPL);
        end
        RT_LOCAL: begin
          is_local = 1'b1;
        end
        RT_UNSUP: begin
          if (head.cls == CLS_NP) begin
            is_ur_cpl     = 1'b1;
            evt_nxt.ur_np = 1'b1;
          end else begin
            is_drop           = 1'b1;
            evt_nxt.ur_posted = (head.cls == CLS_P);
            evt_nxt.cpl_drop  = (head.cls == CLS_CPL);
          end
        end
        default: begin
          if (head.bcast && (bc_mask != '0)) begin
            is_fwd           = 1'b1;
            is_copy          = 1'b1;
            evt_nxt.poisoned = head.ep;
          end else begin
            is_drop            = 1'b1;
            evt_nxt.sys_err_rx = head.sys_err;
          end
          svc_nxt.kind   = svc_kind_e'((PORT_ID == 0) ? head.tag[2:0] : {1'b0, head.tag[1:0]});
          svc_nxt.intx   = (PORT_ID == 0) ? 2'd0 : head.tag[4:3];
          svc_nxt.power  = (PORT_ID == 0) ? head.req_id[9:0] : 10'd0;
          svc_nxt.copies = head.bcast ? bc_mask : '0;
        end
      endcase
    end
  end

  // ===========================================================================
  // Output stage
  // ===========================================================================
  logic enq_fire;
  logic cfg_fire;
  logic disc_fire;
  logic ret_fire;

  assign o_enq_valid  = d4_valid_r && d4_enq_r && !d4_rw_r;
  assign o_enq_port   = d4_port_r;
  assign o_enq_cls    = d4_cls_r;
  assign o_disc_valid = d4_valid_r && d4_disc_r;
  assign o_disc_cell0 = d4_disc_cell0_r;
  assign o_disc_cell1 = d4_disc_cell1_r;
  assign o_disc_cells = d4_disc_cells_r;
  assign o_ret_valid  = d4_valid_r && d4_ret_r && !d4_disc_r;
  assign o_ret_cls    = d4_ret_cls_r;
  assign o_ret_data   = d4_ret_data_r;
  assign o_evt        = evt_r;
  assign o_svc_evt    = svc_evt_r;

  always_comb begin
    o_enq_desc           = '0;
    o_enq_desc.cell0     = d4_cell0_r;
    o_enq_desc.cell1     = d4_cell1_r;
    o_enq_desc.dwords    = d4_dwords_r;
    o_enq_desc.tx_data   = d4_tx_data_r ? TLP_DCRED_W'(d4_ret_data_r) : '0;
    o_enq_desc.ro        = d4_ro_r;
    o_enq_desc.stamp_src = SRC_W'(PORT_ID);
    o_enq_desc.ret_src   = bc_repl ? SRC_REPL : SRC_W'(PORT_ID);
    o_enq_desc.ret_cls   = d4_ret_cls_r;
    o_enq_desc.ret_data  = bc_repl ? bc_repl_cells : TLP_DCRED_W'(d4_ret_data_r);
  end

  // UR completion header in stream byte order
  always_comb begin
    ur_hdr[31:0] = {
      8'h00,
      {2'b00, d4_attr_r[1:0], 4'b0000},
      {d4_tag9_r, d4_tc_r, d4_tag8_r, d4_attr_r[2], 2'b00},
      {FMT_3DW, TYPE_CPL}
    };
    if (PORT_ID == 0) begin
      ur_hdr[63:32] = {8'h00, {CPL_UR, 5'b00000}, 8'h00, d4_cpl_bus_r};
    end else begin
      ur_hdr[63:32] = {8'h00, {CPL_UR, 5'b00000}, {5'(PORT_ID - 1), 3'd0}, d4_cpl_bus_r};
    end
    ur_hdr[95:64] = {8'h00, d4_tag_r, d4_req_id_r[7:0], d4_req_id_r[15:8]};
  end

  assign enq_fire = o_enq_valid && i_enq_ready;
  assign cfg_fire = o_cfg_valid && i_cfg_ready;
  assign disc_fire = o_disc_valid && i_disc_ready;
  assign ret_fire = o_ret_valid && i_ret_ready;
  assign d4_done   = (!d4_enq_r || enq_fire) && (!d4_cfg_r || cfg_fire) && !d4_disc_r
                     && (!d4_ret_r || ret_fire) && !more;

  // Each further copy of a broadcast is loaded as the previous one leaves
  assign more = (bc_rest != '0);
  assign advance = (enq_fire || disc_fire) && more;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d4_valid_r   <= 1'b0;
      d4_enq_r     <= 1'b0;
      d4_cfg_r     <= 1'b0;
      d4_rw_r      <= 1'b0;
      d4_disc_r    <= 1'b0;
      d4_ret_r     <= 1'b0;
      d4_barrier_r <= 1'b0;
      evt_r        <= '0;
      svc_evt_r    <= '0;
    end else begin
      evt_r     <= take ? evt_nxt : '0;
      svc_evt_r <= take ? svc_nxt : '0;
      if (take) begin
        d4_valid_r   <= 1'b1;
        d4_enq_r     <= is_fwd || is_ur_cpl;
        d4_cfg_r     <= is_local;
        d4_rw_r      <= is_ur_cpl;
        d4_disc_r    <= (is_drop && (head_cells != '0)) || (is_ur_cpl && (head_cells > 1));
        d4_ret_r     <= is_drop && i_head_charged;
        d4_barrier_r <= i_head_barrier;
      end else begin
        if (d4_done) begin
          d4_valid_r <= 1'b0;
        end
        if (enq_fire && !more) begin
          d4_enq_r <= 1'b0;
        end
        if (cfg_fire) begin
          d4_cfg_r <= 1'b0;
        end
        if (i_rw_gnt) begin
          d4_rw_r <= 1'b0;
        end
        if (disc_fire && !more) begin
          d4_disc_r <= 1'b0;
        end
        if (ret_fire) begin
          d4_ret_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      d4_port_r     <= is_copy ? bc_first_port : is_fwd ? head_route.port : PORT_W'(PORT_ID);
      d4_cls_r      <= is_fwd ? head.cls : CLS_CPL;
      d4_cell0_r    <= is_copy ? bc_cell0 : i_head_cell0;
      d4_cell1_r    <= is_copy ? bc_cell1 : i_head_cell1;
      d4_dwords_r   <= is_fwd ? head.dwords : TLP_DW_W'(UR_DWORDS);
      d4_tx_data_r  <= is_fwd;
      d4_ro_r       <= is_fwd ? ((head.cls == CLS_CPL) && head.attr[1]) : head.attr[1];
      d4_ret_cls_r  <= head.cls;
      d4_ret_data_r <= head.credits;
      d4_req_id_r   <= head.req_id;
      d4_tag_r      <= head.tag;
      d4_tag9_r     <= head.tag9;
      d4_tag8_r     <= head.tag8;
      d4_tc_r       <= head.tc;
      d4_attr_r     <= head.attr;
      d4_cpl_bus_r  <= head.cpl_bus;
      if (is_ur_cpl) begin
        d4_disc_cell0_r <= i_head_cell1;
        d4_disc_cell1_r <= i_head_cell2;
        d4_disc_cells_r <= head_cells - 1'b1;
      end else if (head.bcast) begin
        d4_disc_cell0_r <= bc_cell0;
        d4_disc_cell1_r <= bc_cell1;
        d4_disc_cells_r <= head_cells;
      end else begin
        d4_disc_cell0_r <= i_head_cell0;
        d4_disc_cell1_r <= i_head_cell1;
        d4_disc_cells_r <= head_cells;
      end
    end else if (advance) begin
      d4_port_r       <= bc_next_port;
      d4_cell0_r      <= bc_cell0;
      d4_cell1_r      <= bc_cell1;
      d4_disc_cell0_r <= bc_cell0;
      d4_disc_cell1_r <= bc_cell1;
    end
  end

  // Configuration requests leave port 0 only
  if (PORT_ID == 0) begin : g_cfg
    always_comb begin
      o_cfg_req           = '0;
      o_cfg_req.head_cell = d4_cell0_r;
      o_cfg_req.type1     = cfg_r.type1;
      o_cfg_req.bus       = cfg_r.bus;
      o_cfg_req.dev       = cfg_r.dev;
      o_cfg_req.func      = cfg_r.func;
      o_cfg_req.reg_num   = cfg_r.reg_num;
      o_cfg_req.first_be  = cfg_r.first_be;
      o_cfg_req.write     = cfg_r.write;
      o_cfg_req.wdata     = cfg_r.wdata;
      o_cfg_req.req_id    = d4_req_id_r;
      o_cfg_req.tag       = {d4_tag9_r, d4_tag8_r, d4_tag_r};
      o_cfg_req.tc        = d4_tc_r;
      o_cfg_req.attr      = d4_attr_r;
      o_cfg_req.req_data  = TLP_DCRED_W'(d4_ret_data_r);
    end
    assign o_cfg_valid = d4_valid_r && d4_cfg_r;
  end else begin : g_no_cfg
    logic unused_cfg;
    assign o_cfg_valid = 1'b0;
    assign o_cfg_req   = '0;
    assign unused_cfg  = i_cfg_ready ^ (^cfg_r) ^ (^i_cfg_info);
  end

  logic unused_fields;
  assign unused_fields = head.known ^ cfg_r.request;

  // ===========================================================================
  // Outputs to the port
  // ===========================================================================
  assign o_take = take;
  assign o_is_copy = is_copy;
  assign o_is_drop = is_drop;
  assign o_advance = advance;
  assign o_rw_req = d4_valid_r && d4_rw_r;
  assign o_rw_cell = d4_cell0_r;
  assign o_rw_data = ur_hdr;
  assign o_valid = d4_valid_r;
  assign o_more = more;
  assign o_barrier_done = d4_valid_r && d4_done && d4_barrier_r;

  // The output stage names the one port it still enqueues to, and the
  // copies of a broadcast still to go
  assign o_out_up = (d4_valid_r && d4_enq_r) ? ((NUM_PORTS'(1) << d4_port_r) | {bc_rest, 1'b0})
                                             : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_enq_after_rewrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_enq_valid |-> !d4_rw_r);
  a_disc_has_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_disc_valid |-> o_disc_cells != '0);
  a_fwd_has_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && (is_fwd || is_local || is_ur_cpl) |-> head_cells != '0);
  a_fwd_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && is_fwd |-> head.credits <= LEN_DCRED_W'(32));
  a_snapshot_fwd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && is_fwd && !is_copy |-> i_head_up[head_route.port]);
  a_snapshot_ur :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && is_ur_cpl |-> i_head_up[PORT_ID]);
  a_copies_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_enq_valid && more |-> ((bc_rest & ((NUM_PORTS - 1)'(1) << (d4_port_r - 1'b1)))
                             == '0) && (d4_port_r != '0));
`endif

endmodule
