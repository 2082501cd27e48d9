// =============================================================================
// csw_err_writer.sv : local TLP writer for completions and messages
// =============================================================================

module csw_err_writer
  import csw_pkg::*;
#(
  parameter int LOCAL_CELLS = 8
) (
  input logic i_clk,
  input logic i_rst_n,

  // Configuration completions, written in place
  input  logic     i_cpl_valid,
  output logic     o_cpl_ready,
  input  cpl_gen_t i_cpl,

  // Flush UR completions, written in place
  input  logic            [NUM_PORTS-1:0] i_ur_valid,
  input  logic            [NUM_PORTS-1:1] i_ur_open,
  output logic            [NUM_PORTS-1:0] o_ur_ready,
  input  ur_req_t         [NUM_PORTS-1:0] i_ur,
  input  bridge_err_cfg_t [NUM_PORTS-1:0] i_err_cfg,
  output logic            [NUM_PORTS-1:0] o_ur_busy,
  output logic            [NUM_PORTS-1:0] o_flush_ur,

  // Messages, written into a new cell
  input  logic     i_msg_valid,
  output logic     o_msg_ready,
  input  msg_gen_t i_msg,

  // Cell writer
  input  logic  [ PREALLOC-1:0][CELL_W-1:0] i_pre_cell,
  input  logic                              i_pre_valid,
  output logic                              o_wr_req,
  output logic  [   CELL_W-1:0]             o_wr_cell,
  output logic  [CELL_BITS-1:0]             o_wr_data,
  output link_t                             o_wr_link,
  output logic                              o_wr_pop,
  input  logic                              i_wr_gnt,

  // Enqueue
  output logic               o_enq_valid,
  input  logic               i_enq_ready,
  output logic  [PORT_W-1:0] o_enq_port,
  output logic  [       1:0] o_enq_cls,
  output desc_t              o_enq_desc,

  // Departures of local cells
  input logic [NUM_PORTS-1:0]                  i_egr_ret_valid,
  input logic [NUM_PORTS-1:0][      SRC_W-1:0] i_egr_ret_src,
  input logic [NUM_PORTS-1:0][TLP_DCRED_W-1:0] i_egr_ret_data
);

  localparam int CPL_HDR_DW = 3;
  localparam int MSG_HDR_DW = 4;
  localparam int REQ_N = NUM_PORTS + 1;  // completion, UR of ports 1 up, message
  localparam int REQ_MSG = NUM_PORTS;
  localparam int USED_W = $clog2(LOCAL_CELLS + 1);
  localparam int RET_W = $clog2(NUM_PORTS + 1);
  localparam int JOB_W = $clog2(REQ_N);

  // ===========================================================================
  // Request arbitration
  // ===========================================================================
  // Slot 0 is the configuration completion, slots 1 to 4 the flush UR of
  // that port, slot 5 the message. A UR is not taken before its port's
  // ingress has been seen idle, and a message only with a local cell to spare.
  typedef enum logic [1:0] {
    S_IDLE  = 2'd0,
    S_WRITE = 2'd1,
    S_ENQ   = 2'd2
  } state_e;

  state_e              state_r;
  logic   [ JOB_W-1:0] job_r;
  logic   [USED_W-1:0] used_r;
  logic                cell_free;
  logic   [ REQ_N-1:0] req;
  logic   [ REQ_N-1:0] prio;
  logic   [ REQ_N-1:0] req_high;
  logic   [ REQ_N-1:0] req_pick;
  logic   [ REQ_N-1:0] gnt;
  logic                accept;
  logic                done;
  logic   [ JOB_W-1:0] gnt_index;
  logic   [ REQ_N-1:0] job_hot;

  assign cell_free    = (used_r != USED_W'(LOCAL_CELLS)) && i_pre_valid;

  assign req[0]       = i_cpl_valid;
  assign req[REQ_MSG] = i_msg_valid && cell_free;
  for (genvar n = 1; n < NUM_PORTS; n++) begin : g_req
    assign req[n] = i_ur_valid[n] && i_ur_open[n];
  end

  // Round robin from the slot after the job served last
  always_comb begin
    for (int r = 0; r < REQ_N; r++) begin
      prio[r] = (JOB_W'(r) > job_r);
    end
  end

  assign req_high = req & prio;
  assign req_pick = (req_high != '0) ? req_high : req;
  assign gnt      = (state_r == S_IDLE) ? (req_pick & ~(req_pick - 1'b1)) : '0;
  assign accept   = (gnt != '0);
  assign done     = (state_r == S_ENQ) && i_enq_ready;

  always_comb begin
    gnt_index = '0;
    for (int r = 0; r < REQ_N; r++) begin
      if (gnt[r]) begin
        gnt_index = JOB_W'(r);
      end
    end
  end

  // The job register is also the round-robin pointer, so it is reset to the
  // last slot and the first grant after reset goes to the lowest request.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r <= JOB_W'(REQ_MSG);
    end else if (accept) begin
      job_r <= gnt_index;
    end
  end

  for (genvar r = 0; r < REQ_N; r++) begin : g_job_hot
    assign job_hot[r] = (job_r == JOB_W'(r));
  end

  // Every source holds its request until the enqueue, so the writer keeps
  // no copy of it. The source is released in the enqueue cycle.
  assign o_cpl_ready = done && job_hot[0];
  assign o_msg_ready = done && job_hot[REQ_MSG];
  assign o_ur_ready  = done ? {job_hot[NUM_PORTS-1:1], 1'b0} : '0;

  // ===========================================================================
  // Job fields
  // ===========================================================================
  // The Completer ID of a flush UR names its bridge. A bus number write can
  // land while the UR waits for the store, so the bus is taken at the grant.
  // The device and function are constants of the port.
  logic                  msg_job;
  logic                  ur_job;
  logic     [       7:0] gnt_bus;
  logic     [       7:0] ur_bus_r;
  logic     [CELL_W-1:0] msg_cell_r;
  cpl_gen_t              job;
  ur_req_t               ur_pick;
  logic     [PORT_W-1:0] ur_port;

  assign msg_job = job_hot[REQ_MSG];
  assign ur_job  = !job_hot[0] && !msg_job;

  always_comb begin
    gnt_bus = '0;
    for (int n = 1; n < NUM_PORTS; n++) begin
      if (gnt[n]) begin
        gnt_bus = i_err_cfg[n].bdf[15:8];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (gnt[NUM_PORTS-1:1] != '0) begin
      ur_bus_r <= gnt_bus;
    end
  end

  always_comb begin
    ur_pick = '0;
    ur_port = '0;
    for (int n = 1; n < NUM_PORTS; n++) begin
      if (job_hot[n]) begin
        ur_pick = i_ur[n];
        ur_port = PORT_W'(n);
      end
    end
  end

  // Fields of the job, read from its source
  always_comb begin
    job = '0;
    if (job_hot[0]) begin
      job = i_cpl;
    end else if (msg_job) begin
      job.port      = i_msg.port;
      job.req_id    = i_msg.req_id;
      job.with_data = i_msg.with_data;
      job.data      = i_msg.data;
    end else begin
      job.head_cell = ur_pick.head_cell;
      job.port      = PORT_W'(ur_pick.ret_src);
      job.cpl_id    = {ur_bus_r, i_err_cfg[ur_port].bdf[7:0]};
      job.status    = CPL_UR;
      job.req_id    = ur_pick.req_id;
      job.tag       = ur_pick.tag;
      job.tc        = ur_pick.tc;
      job.attr      = ur_pick.attr;
      job.ret_src   = ur_pick.ret_src;
      job.ret_cls   = ur_pick.ret_cls;
      job.ret_data  = ur_pick.ret_data;
    end
  end

  // A flush UR stays offered until its enqueue
  assign o_ur_busy  = i_ur_valid;
  assign o_flush_ur = done ? {job_hot[NUM_PORTS-1:1], 1'b0} : '0;

  // ===========================================================================
  // Sequencing
  // ===========================================================================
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
    if ((state_r == S_WRITE) && i_wr_gnt) begin
      msg_cell_r <= i_pre_cell[0];
    end
  end

  // ===========================================================================
  // Headers
  // ===========================================================================
  // Byte 0 of the TLP travels in bits 7:0, so each header dword as drawn in
  // the base specification is byte-reversed into the cell.
  function automatic logic [31:0] wire_order(input logic [31:0] dw);
    return {dw[7:0], dw[15:8], dw[23:16], dw[31:24]};
  endfunction

  logic [31:0] cpl_dw0;
  logic [31:0] cpl_dw1;
  logic [31:0] cpl_dw2;
  logic [31:0] msg_dw0;
  logic [31:0] msg_dw1;

  assign cpl_dw0 = {
    job.with_data ? FMT_3DW_DATA : FMT_3DW,
    TYPE_CPL,
    job.tag[9],  // T9
    job.tc,
    job.tag[8],  // T8
    job.attr[2],  // IDO
    1'b0,  // LN
    1'b0,  // TH
    1'b0,  // TD
    1'b0,  // EP
    job.attr[1:0],  // RO, NS
    2'b00,  // AT
    job.with_data ? 10'd1 : 10'd0
  };
  assign cpl_dw1 = {job.cpl_id, job.status, 1'b0, job.byte_count};
  assign cpl_dw2 = {job.req_id, job.tag[7:0], 1'b0, job.lower_addr};

  // TC 0, no attributes, Tag 0, Length 1 for a MsgD and 0 for a Msg
  assign msg_dw0 = {
    job.with_data ? FMT_4DW_DATA : FMT_4DW,
    TYPE_MSG_HI,
    i_msg.routing,
    14'h0000,
    job.with_data ? 10'd1 : 10'd0
  };
  assign msg_dw1 = {job.req_id, 8'h00, i_msg.code};

  // ===========================================================================
  // Cell write
  // ===========================================================================
  assign o_wr_req = (state_r == S_WRITE);
  assign o_wr_pop = (state_r == S_WRITE) && msg_job;
  assign o_wr_cell = msg_job ? i_pre_cell[0] : job.head_cell;

  always_comb begin
    if (msg_job) begin
      o_wr_data = {
        {(CELL_DW - MSG_HDR_DW - 1) * 32{1'b0}},
        job.with_data ? job.data : 32'h0000_0000,
        32'h0000_0000,
        32'h0000_0000,
        wire_order(msg_dw1),
        wire_order(msg_dw0)
      };
    end else begin
      o_wr_data = {
        {(CELL_DW - CPL_HDR_DW - 1) * 32{1'b0}},
        job.with_data ? job.data : 32'h0000_0000,
        wire_order(cpl_dw2),
        wire_order(cpl_dw1),
        wire_order(cpl_dw0)
      };
    end
  end

  always_comb begin
    o_wr_link = '0;
    o_wr_link.last = 1'b1;
    o_wr_link.dw_count = msg_job ? (job.with_data ? 4'(MSG_HDR_DW + 1) : 4'(MSG_HDR_DW))
                       : (job.with_data ? 4'(CPL_HDR_DW + 1) : 4'(CPL_HDR_DW));
  end

  // ===========================================================================
  // Enqueue after the write grant
  // ===========================================================================
  assign o_enq_valid = (state_r == S_ENQ);
  assign o_enq_port  = job.port;
  assign o_enq_cls   = msg_job ? CLS_P : CLS_CPL;

  always_comb begin
    o_enq_desc           = '0;
    o_enq_desc.ro        = job_hot[0] && i_cpl.attr[1];
    o_enq_desc.stamp_src = ur_job ? SRC_W'(ur_port) : SRC_LOCAL;
    if (msg_job) begin
      o_enq_desc.cell0    = msg_cell_r;
      o_enq_desc.dwords   = job.with_data ? TLP_DW_W'(MSG_HDR_DW + 1) : TLP_DW_W'(MSG_HDR_DW);
      o_enq_desc.tx_data  = job.with_data ? TLP_DCRED_W'(1) : '0;
      o_enq_desc.ret_src  = SRC_LOCAL;
      o_enq_desc.ret_cls  = CLS_P;
      o_enq_desc.ret_data = TLP_DCRED_W'(1);
    end else begin
      o_enq_desc.cell0    = job.head_cell;
      o_enq_desc.dwords   = job.with_data ? TLP_DW_W'(CPL_HDR_DW + 1) : TLP_DW_W'(CPL_HDR_DW);
      o_enq_desc.tx_data  = job.with_data ? TLP_DCRED_W'(1) : '0;
      o_enq_desc.ret_src  = job.ret_src;
      o_enq_desc.ret_cls  = job.ret_cls;
      o_enq_desc.ret_data = job.ret_data;
    end
  end

  // ===========================================================================
  // Local cells in use
  // ===========================================================================
  // Each message holds one cell, taken at its write grant and given back by
  // the egress departure that names the local writer. Broadcast copies
  // return with their own source and are not counted here.
  logic [NUM_PORTS-1:0] local_ret;
  logic [    RET_W-1:0] ret_count;
  logic                 take_cell;

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_ret
    assign local_ret[e] = i_egr_ret_valid[e] && (i_egr_ret_src[e] == SRC_LOCAL);
  end

  assign ret_count = RET_W'($countones(local_ret));
  assign take_cell = o_wr_pop && i_wr_gnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else begin
      used_r <= used_r + USED_W'(take_cell) - USED_W'(ret_count);
    end
  end

  logic unused_ret;
  assign unused_ret = ^i_egr_ret_data ^ (^i_pre_cell[PREALLOC-1:1]);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  int issued;
  int answered;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued   <= 0;
      answered <= 0;
    end else begin
      issued   <= issued + $countones(i_ur_valid & o_ur_ready);
      answered <= answered + $countones(o_flush_ur);
    end
  end

  a_cpl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_valid && !o_cpl_ready |=> i_cpl_valid && $stable(
      i_cpl
  ));
  a_cpl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_valid |-> !$isunknown(i_cpl));
  a_cpl_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_valid |-> i_cpl.port < PORT_W'(NUM_PORTS));
  a_msg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_msg_valid && !o_msg_ready |=> i_msg_valid && $stable(
      {i_msg.port, i_msg.routing, i_msg.code, i_msg.req_id, i_msg.with_data}
  ));
  a_msg_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_msg_valid && !o_msg_ready && i_msg.with_data |=> $stable(
      i_msg.data
  ));
  a_msg_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_msg_valid |-> i_msg.port < PORT_W'(NUM_PORTS));
  a_msg_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msg_valid |-> !$isunknown(
      {i_msg.port, i_msg.routing, i_msg.code, i_msg.with_data}
  ));
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(gnt));
  a_job_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_r < JOB_W'(REQ_N));
  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != S_IDLE) |-> (job_hot[0] && i_cpl_valid) || (msg_job && i_msg_valid)
                            || ((i_ur_valid & job_hot[NUM_PORTS-1:0]) != '0));
  a_ready_at_enqueue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_cpl_ready || o_msg_ready || (o_ur_ready != '0)) |-> o_enq_valid && i_enq_ready);
  a_wr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req && !i_wr_gnt |=> o_wr_req && $stable(
      o_wr_cell
  ) && $stable(
      o_wr_data
  ) && $stable(
      o_wr_link
  ) && $stable(
      o_wr_pop
  ));
  a_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_gnt |-> o_wr_req);
  a_pop_has_cell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_pop |-> i_pre_valid);
  a_enq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_enq_valid && !i_enq_ready |=> o_enq_valid && $stable(
      o_enq_port
  ) && $stable(
      o_enq_desc
  ) && $stable(
      o_enq_cls
  ));
  a_enq_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_enq_valid
  ) |-> $past(
      o_wr_req && i_wr_gnt
  ));
  a_local_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= USED_W'(LOCAL_CELLS));
  a_local_ret_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) USED_W'(ret_count) <= used_r);
  a_ur_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (answered <= issued) && (issued - answered <= 1));
  a_ur_port_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ur_valid[0]);

  for (genvar n = 1; n < NUM_PORTS; n++) begin : g_ur_chk
    a_ur_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ur_valid[n] && !o_ur_ready[n] |=> i_ur_valid[n] && $stable(
        i_ur[n]
    ));
    a_ur_requester :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ur_valid[n] |-> i_ur[n].ret_src < SRC_W'(NUM_PORTS) && i_ur[n].ret_src != SRC_W'(n));
    a_ur_closed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ur_ready[n] |-> i_ur_open[n]);
  end

  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_ret_chk
    a_local_ret_cell :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      local_ret[e] |-> i_egr_ret_data[e] == TLP_DCRED_W'(1));
  end
`endif

endmodule
