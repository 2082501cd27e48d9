// =============================================================================
// csw_svc.sv : hot-plug slots, INTx wires and PM messages
// =============================================================================

module csw_svc
  import csw_pkg::*;
#(
  parameter bit HOTPLUG_EN = 1'b1,
  parameter bit INTX_EN    = 1'b1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Local messages received
  input svc_evt_t [NUM_PORTS-1:0] i_svc_evt,
  input logic     [NUM_PORTS-1:0] i_link_up,

  // Slot signals, ports 1 to 4
  input  logic [NUM_PORTS-1:1]      i_attn_button,
  input  logic [NUM_PORTS-1:1]      i_presence,
  input  logic [NUM_PORTS-1:1]      i_mrl_open,
  input  logic [NUM_PORTS-1:1]      i_power_fault,
  output logic [NUM_PORTS-1:1]      o_power_on,
  output logic [NUM_PORTS-1:1][1:0] o_attn_ind,
  output logic [NUM_PORTS-1:1][1:0] o_power_ind,

  // Slot registers and bridge interrupts
  input  slot_wr_t                       i_slot_wr,
  output logic     [NUM_PORTS-1:1][31:0] o_slot_ctl,
  input  logic     [NUM_PORTS-1:1]       i_int_disable,
  output logic     [NUM_PORTS-1:1]       o_int_pending,
  output logic     [          9:0]       o_captured_power,
  input  logic     [NUM_PORTS-1:0][15:0] i_bridge_id,
  input  logic     [NUM_PORTS-1:1]       i_local_ret,

  // Generated messages
  output logic     o_msg_valid,
  input  logic     i_msg_ready,
  output msg_gen_t o_msg
);

  localparam int NUM_DN = NUM_PORTS - 1;
  localparam int NUM_WIRES = 4;

  // Slot Control and Slot Status bits (68h)
  localparam int SC_ABP_EN = 0;
  localparam int SC_PFD_EN = 1;
  localparam int SC_MRLSC_EN = 2;
  localparam int SC_PDC_EN = 3;
  localparam int SC_CC_EN = 4;
  localparam int SC_HPI_EN = 5;
  localparam int SC_AIC = 6;
  localparam int SC_PIC = 8;
  localparam int SC_PCC = 10;
  localparam int SC_DLLSC_EN = 12;
  localparam int SC_ASPL_DIS = 13;
  localparam int SS_ABP = 16;
  localparam int SS_PFD = 17;
  localparam int SS_MRLSC = 18;
  localparam int SS_PDC = 19;
  localparam int SS_CC = 20;
  localparam int SS_MRLS = 21;
  localparam int SS_PDS = 22;
  localparam int SS_DLLSC = 24;

  // Writable Slot Control bits and RW1C Slot Status bits
  localparam logic [31:0] SC_RW_MASK = 32'h0000_37FF;
  localparam logic [31:0] SS_RW1C_MASK = 32'h011F_0000;

  localparam logic [15:0] SC_RESET = 16'h01C0;  // attention off, power indicator on

  // Message request sources, in round-robin order
  localparam int NUM_REQ = 2 + NUM_DN;
  localparam int REQ_W = $clog2(NUM_REQ);
  localparam int REQ_INTX = 0;
  localparam int REQ_PME = 1;
  localparam int REQ_SSPL = 2;  // ports 1 to 4 follow

  typedef enum logic [1:0] {
    MK_ASSERT   = 2'd0,
    MK_DEASSERT = 2'd1,
    MK_PME_ACK  = 2'd2,
    MK_SSPL     = 2'd3
  } msg_kind_e;

  localparam logic [31:0] SSPL_DATA = {16'h0000, 6'b0, SLOT_POWER_SCALE, SLOT_POWER_VALUE};

  // ===========================================================================
  // Declarations
  // ===========================================================================
  logic      [NUM_PORTS-1:1] link_dn;
  logic      [NUM_PORTS-1:1] evt_assert;
  logic      [NUM_PORTS-1:1] evt_deassert;
  logic      [NUM_PORTS-1:1] evt_pme_ack;
  logic                      evt_turn_off;
  logic                      evt_slot_power;

  logic      [NUM_PORTS-1:1] own_int;
  logic      [NUM_PORTS-1:1] sspl_req;
  logic      [NUM_WIRES-1:0] intx_agg;
  logic      [NUM_WIRES-1:0] intx_sent;
  logic                      intx_req;
  logic      [          1:0] intx_wire;
  logic                      pme_req;

  logic      [  NUM_REQ-1:0] req;
  logic      [  NUM_REQ-1:0] grant;
  logic                      load;
  logic                      fire;

  logic                      msg_valid_r;
  msg_kind_e                 msg_kind_r;
  logic      [          1:0] msg_sel_r;
  logic      [          7:0] msg_bus_r;
  logic      [         15:0] msg_req_id;

  logic      [NUM_PORTS-1:1] awaited_r;
  logic                      ack_owed_r;
  logic      [          9:0] captured_r;

  // ===========================================================================
  // Received message events
  // ===========================================================================
  always_comb begin
    for (int k = 1; k < NUM_PORTS; k++) begin
      link_dn[k]      = !i_link_up[k];
      evt_assert[k]   = (i_svc_evt[k].kind == SVC_ASSERT);
      evt_deassert[k] = (i_svc_evt[k].kind == SVC_DEASSERT);
      evt_pme_ack[k]  = (i_svc_evt[k].kind == SVC_PME_ACK);
    end
  end

  assign evt_turn_off   = (i_svc_evt[0].kind == SVC_TURN_OFF);
  assign evt_slot_power = (i_svc_evt[0].kind == SVC_SLOT_POWER);

  assign fire           = msg_valid_r && i_msg_ready;

  // ===========================================================================
  // Hot-plug slots
  // ===========================================================================
  if (HOTPLUG_EN) begin : g_hotplug
    logic [1:0] settle_r;
    logic       settled;

    // Slot input edges are ignored for three cycles after reset, until the
    // synchronizers and the previous samples both hold the inputs. An input
    // already high at reset is then never taken for an event.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        settle_r <= '0;
      end else if (!settled) begin
        settle_r <= settle_r + 2'd1;
      end
    end

    assign settled = (settle_r == 2'd3);

    for (genvar k = 1; k < NUM_PORTS; k++) begin : g_slot
      logic        attn;
      logic        fault;
      logic        mrl;
      logic        present;
      logic        attn_prev_r;
      logic        fault_prev_r;
      logic        mrl_prev_r;
      logic        present_prev_r;
      logic        link_prev_r;
      logic        link_rise;
      logic        link_edge;
      logic        command;
      logic [15:0] ctl_r;
      logic [15:0] ctl_nxt;
      logic [31:0] status_r;
      logic [31:0] status_set;
      logic [31:0] status_clr;
      logic [31:0] status_nxt;
      logic [31:0] wr_mask;
      logic        sspl_owed_r;
      logic        sspl_queued_r;

      csw_sync #(
        .WIDTH(4)
      ) u_sync (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_async({i_attn_button[k], i_power_fault[k], i_mrl_open[k], i_presence[k]}),
        .o_sync ({attn, fault, mrl, present})
      );

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          attn_prev_r    <= 1'b0;
          fault_prev_r   <= 1'b0;
          mrl_prev_r     <= 1'b0;
          present_prev_r <= 1'b0;
          link_prev_r    <= 1'b0;
        end else begin
          attn_prev_r    <= attn;
          fault_prev_r   <= fault;
          mrl_prev_r     <= mrl;
          present_prev_r <= present;
          link_prev_r    <= i_link_up[k];
        end
      end

      assign link_rise = settled && i_link_up[k] && !link_prev_r;
      assign link_edge = settled && (i_link_up[k] ^ link_prev_r);

      // Byte-enabled write of the RW bits
      assign wr_mask = {
        {8{i_slot_wr.be[3]}}, {8{i_slot_wr.be[2]}}, {8{i_slot_wr.be[1]}}, {8{i_slot_wr.be[0]}}
      };
      assign command = i_slot_wr.ctl_wr[k] && (i_slot_wr.be[0] || i_slot_wr.be[1]);

      // Slot Control
      always_comb begin
        ctl_nxt = ctl_r;
        if (i_slot_wr.ctl_wr[k]) begin
          ctl_nxt = (ctl_r & ~(SC_RW_MASK[15:0] & wr_mask[15:0]))
                    | (i_slot_wr.data[15:0] & SC_RW_MASK[15:0] & wr_mask[15:0]);
        end
      end

      // Slot Status: an event wins over a clearing write in the same cycle
      always_comb begin
        status_set           = '0;
        status_set[SS_ABP]   = settled && attn && !attn_prev_r;
        status_set[SS_PFD]   = settled && fault && !fault_prev_r;
        status_set[SS_MRLSC] = settled && (mrl ^ mrl_prev_r);
        status_set[SS_PDC]   = settled && (present ^ present_prev_r);
        status_set[SS_CC]    = command;
        status_set[SS_DLLSC] = link_edge;

        status_clr           = '0;
        if (i_slot_wr.ctl_wr[k]) begin
          status_clr = i_slot_wr.data & wr_mask & SS_RW1C_MASK;
        end

        status_nxt = ((status_r & ~status_clr) | status_set) & SS_RW1C_MASK;
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          ctl_r    <= SC_RESET;
          status_r <= '0;
        end else begin
          ctl_r    <= ctl_nxt;
          status_r <= status_nxt;
        end
      end

      always_comb begin
        o_slot_ctl[k]          = status_r | {16'h0000, ctl_r};
        o_slot_ctl[k][SS_MRLS] = mrl;
        o_slot_ctl[k][SS_PDS]  = present;
      end

      assign o_power_on[k]  = !ctl_r[SC_PCC];
      assign o_attn_ind[k]  = ctl_r[SC_AIC+:2];
      assign o_power_ind[k] = ctl_r[SC_PIC+:2];

      // Hot-plug interrupt, the bridge's own INTA
      if (INTX_EN) begin : g_pending
        logic pending;

        assign pending = ctl_r[SC_HPI_EN]
                         && ((status_r[SS_ABP] && ctl_r[SC_ABP_EN])
                          || (status_r[SS_PFD] && ctl_r[SC_PFD_EN])
                          || (status_r[SS_MRLSC] && ctl_r[SC_MRLSC_EN])
                          || (status_r[SS_PDC] && ctl_r[SC_PDC_EN])
                          || (status_r[SS_CC] && ctl_r[SC_CC_EN])
                          || (status_r[SS_DLLSC] && ctl_r[SC_DLLSC_EN]));

        assign o_int_pending[k] = pending;
        assign own_int[k] = pending && !i_int_disable[k];
      end else begin : g_no_pending
        assign o_int_pending[k] = 1'b0;
        assign own_int[k]       = 1'b0;

        logic unused_disable;
        assign unused_disable = i_int_disable[k];
      end

      // Set_Slot_Power_Limit owed to the link. A link-down drops it, because
      // the flush of the port would drop the message anyway. One message of
      // the port stays in the store at most: a request made while one is
      // queued merges with it, so a starved or idle link cannot hold more
      // than one of the local writer's cells. The local writer's only TLPs
      // to ports 1 to 4 are these messages, so any local return of the port
      // is this one leaving.
      //
      // A 64h write also merges with the port's message while it is offered
      // to the writer, which holds it until the enqueue. A link-up does not,
      // because an offered message was chosen before the link fell.
      logic sspl_offered;

      assign sspl_offered = msg_valid_r && (msg_kind_r == MK_SSPL) && (msg_sel_r == 2'(k - 1));

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          sspl_owed_r <= 1'b0;
        end else if (link_dn[k]) begin
          sspl_owed_r <= 1'b0;
        end else if ((link_rise && !ctl_r[SC_ASPL_DIS] && !sspl_queued_r)
                     || (i_slot_wr.cap_wr[k] && !sspl_queued_r && !sspl_offered)) begin
          sspl_owed_r <= 1'b1;
        end else if (load && grant[REQ_SSPL+k-1]) begin
          sspl_owed_r <= 1'b0;
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          sspl_queued_r <= 1'b0;
        end else if (fire && (msg_kind_r == MK_SSPL) && (msg_sel_r == 2'(k - 1))) begin
          sspl_queued_r <= 1'b1;
        end else if (i_local_ret[k]) begin
          sspl_queued_r <= 1'b0;
        end
      end

      assign sspl_req[k] = sspl_owed_r;
    end
  end else begin : g_no_hotplug
    // Slot outputs hold the default build's reset values of Slot Control
    assign o_power_on    = '1;
    assign o_attn_ind    = {(NUM_PORTS - 1) {2'b11}};
    assign o_power_ind   = {(NUM_PORTS - 1) {2'b01}};
    assign o_slot_ctl    = '0;
    assign o_int_pending = '0;
    assign own_int       = '0;
    assign sspl_req      = '0;

    logic unused_slot;
    assign unused_slot = ^{i_attn_button, i_presence, i_mrl_open, i_power_fault, i_slot_wr,
                           i_int_disable, i_local_ret};
  end

  // ===========================================================================
  // INTx virtual wires
  // ===========================================================================
  if (INTX_EN) begin : g_intx
    logic [NUM_PORTS-1:1][NUM_WIRES-1:0] wire_r;
    logic [NUM_PORTS-1:1][NUM_WIRES-1:0] wire_in;
    logic [NUM_WIRES-1:0]                sent_r;
    logic [NUM_WIRES-1:0]                diff;

    // Received wires, held clear while the link is down
    for (genvar k = 1; k < NUM_PORTS; k++) begin : g_port
      for (genvar w = 0; w < NUM_WIRES; w++) begin : g_wire
        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            wire_r[k][w] <= 1'b0;
          end else if (link_dn[k]) begin
            wire_r[k][w] <= 1'b0;
          end else if (evt_assert[k] && (i_svc_evt[k].intx == 2'(w))) begin
            wire_r[k][w] <= 1'b1;
          end else if (evt_deassert[k] && (i_svc_evt[k].intx == 2'(w))) begin
            wire_r[k][w] <= 1'b0;
          end
        end
      end

      // The bridge's own interrupt is INTA of its port. It is not masked by
      // link-down, because slot events are raised while the link is down.
      always_comb begin
        wire_in[k]    = wire_r[k];
        wire_in[k][0] = wire_r[k][0] || own_int[k];
      end
    end

    // Swizzle by device number (k-1) and OR per upstream wire
    always_comb begin
      intx_agg = '0;
      for (int k = 1; k < NUM_PORTS; k++) begin
        for (int w = 0; w < NUM_WIRES; w++) begin
          intx_agg[(w+k-1)%NUM_WIRES] = intx_agg[(w+k-1)%NUM_WIRES] || wire_in[k][w];
        end
      end
    end

    // Lowest differing wire
    assign diff     = intx_agg ^ sent_r;
    assign intx_req = |diff;

    always_comb begin
      intx_wire = '0;
      for (int w = NUM_WIRES - 1; w >= 0; w--) begin
        if (diff[w]) begin
          intx_wire = 2'(w);
        end
      end
    end

    // The sent state follows the message taken, not the aggregate. A request
    // holds still while it waits, so it can go out stale after the aggregate
    // has changed back. The next comparison then sends the correcting message.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sent_r <= '0;
      end else if (fire && (msg_kind_r == MK_ASSERT)) begin
        sent_r[msg_sel_r] <= 1'b1;
      end else if (fire && (msg_kind_r == MK_DEASSERT)) begin
        sent_r[msg_sel_r] <= 1'b0;
      end
    end

    assign intx_sent = sent_r;
  end else begin : g_no_intx
    assign intx_agg  = '0;
    assign intx_sent = '0;
    assign intx_req  = 1'b0;
    assign intx_wire = '0;

    logic unused_intx;
    assign unused_intx = ^{evt_assert, evt_deassert, own_int};
  end

  // ===========================================================================
  // PME_TO_Ack gathering and captured slot power
  // ===========================================================================
  // A Turn_Off adds its ports in the same cycle that an older port acks, and
  // the ack owed is cleared when its message is chosen, so a Turn_Off that
  // arrives while the ack waits is answered by a second ack.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awaited_r <= '0;
    end else begin
      for (int k = 1; k < NUM_PORTS; k++) begin
        awaited_r[k] <= !link_dn[k]
                        && ((awaited_r[k] && !evt_pme_ack[k])
                         || (evt_turn_off && i_svc_evt[0].copies[k]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_owed_r <= 1'b0;
    end else if (evt_turn_off) begin
      ack_owed_r <= 1'b1;
    end else if (load && grant[REQ_PME]) begin
      ack_owed_r <= 1'b0;
    end
  end

  assign pme_req = ack_owed_r && (awaited_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      captured_r <= '0;
    end else if (evt_slot_power) begin
      captured_r <= i_svc_evt[0].power;
    end
  end

  assign o_captured_power = captured_r;

  // ===========================================================================
  // Message choice
  // ===========================================================================
  assign req              = {sspl_req, pme_req, intx_req};
  assign load             = !msg_valid_r && (req != '0);

  // Round robin from the source after the one served last
  if (HOTPLUG_EN || INTX_EN) begin : g_round_robin
    logic [REQ_W-1:0] last_r;

    // The index wraps with one subtraction, since last_r and the step are
    // each below NUM_REQ + 1.
    always_comb begin
      logic [REQ_W:0] index;
      grant = '0;
      for (int step = NUM_REQ; step >= 1; step--) begin
        index = {1'b0, last_r} + (REQ_W + 1)'(step);
        if (index >= (REQ_W + 1)'(NUM_REQ)) begin
          index = index - (REQ_W + 1)'(NUM_REQ);
        end
        if (req[index[REQ_W-1:0]]) begin
          grant                   = '0;
          grant[index[REQ_W-1:0]] = 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        last_r <= '0;
      end else if (load) begin
        for (int r = 0; r < NUM_REQ; r++) begin
          if (grant[r]) begin
            last_r <= REQ_W'(r);
          end
        end
      end
    end
  end else begin : g_pme_only
    assign grant = req;
  end

  // ===========================================================================
  // Message request
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_valid_r <= 1'b0;
    end else if (load) begin
      msg_valid_r <= 1'b1;
    end else if (fire) begin
      msg_valid_r <= 1'b0;
    end
  end

  // The bus of the Requester ID is taken at the choice, so it holds while the
  // message waits. The device and function are constants of the bridge.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_kind_r <= MK_PME_ACK;
      msg_sel_r  <= '0;
      msg_bus_r  <= '0;
    end else if (load) begin
      msg_kind_r <= MK_PME_ACK;
      msg_sel_r  <= '0;
      msg_bus_r  <= i_bridge_id[0][15:8];
      if (grant[REQ_INTX]) begin
        msg_kind_r <= intx_agg[intx_wire] ? MK_ASSERT : MK_DEASSERT;
        msg_sel_r  <= intx_wire;
      end
      for (int k = 1; k < NUM_PORTS; k++) begin
        if (grant[REQ_SSPL+k-1]) begin
          msg_kind_r <= MK_SSPL;
          msg_sel_r  <= 2'(k - 1);
          msg_bus_r  <= i_bridge_id[k][15:8];
        end
      end
    end
  end

  // Only a slot power message names a downstream bridge
  always_comb begin
    msg_req_id = {msg_bus_r, i_bridge_id[0][7:0]};
    for (int k = 1; k < NUM_PORTS; k++) begin
      if ((msg_kind_r == MK_SSPL) && (msg_sel_r == 2'(k - 1))) begin
        msg_req_id = {msg_bus_r, i_bridge_id[k][7:0]};
      end
    end
  end

  always_comb begin
    o_msg         = '0;
    o_msg.req_id  = msg_req_id;
    o_msg.routing = MSG_RT_LOCAL;
    case (msg_kind_r)
      MK_ASSERT:   o_msg.code = MSG_ASSERT_INTA | {6'b0, msg_sel_r};
      MK_DEASSERT: o_msg.code = MSG_DEASSERT_INTA | {6'b0, msg_sel_r};
      MK_PME_ACK: begin
        o_msg.code    = MSG_PME_TO_ACK;
        o_msg.routing = MSG_RT_GATH;
      end
      default: begin
        o_msg.code      = MSG_SET_SLOT_PWR;
        o_msg.port      = PORT_W'(msg_sel_r) + PORT_W'(1);
        o_msg.with_data = 1'b1;
        o_msg.data      = SSPL_DATA;
      end
    endcase
  end

  assign o_msg_valid = msg_valid_r;

  logic unused_ok;
  assign unused_ok = ^{i_svc_evt[0].intx, i_svc_evt[NUM_PORTS-1:1], intx_sent, i_link_up[0]};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  for (genvar k = 1; k < NUM_PORTS; k++) begin : g_port_assert
    a_dn_event_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_svc_evt[k].kind inside {SVC_NONE, SVC_ASSERT, SVC_DEASSERT, SVC_PME_ACK}));
    a_awaited_link :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) link_dn[k] |=> !awaited_r[k]);
  end

  a_up_event_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_svc_evt[0].kind inside {SVC_NONE, SVC_TURN_OFF, SVC_SLOT_POWER}));

  // Valid/ready: the request holds still until it is taken
  a_msg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_msg_valid && !i_msg_ready) |=> (o_msg_valid && $stable(
      o_msg
  )));
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> $onehot(grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~req) == '0);
  a_msg_kind_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_msg_valid |-> ((msg_kind_r == MK_PME_ACK)
                  || (INTX_EN && (msg_kind_r inside {MK_ASSERT, MK_DEASSERT}))
                  || (HOTPLUG_EN && (msg_kind_r == MK_SSPL))));
  a_pme_ack_gathered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load && grant[REQ_PME] |-> (awaited_r == '0));

  if (INTX_EN) begin : g_intx_assert
    // A stale request may disagree with the aggregate, never with the sent state
    a_intx_changes_sent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_msg_valid && (msg_kind_r == MK_ASSERT)) |-> !intx_sent[msg_sel_r]);
    a_intx_deassert_sent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_msg_valid && (msg_kind_r == MK_DEASSERT)) |-> intx_sent[msg_sel_r]);
    for (genvar k = 1; k < NUM_PORTS; k++) begin : g_wire_assert
      a_wires_clear_link_down :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        link_dn[k] |=> (g_intx.wire_r[k] == '0));
    end
  end

  if (HOTPLUG_EN) begin : g_slot_assert
    for (genvar k = 1; k < NUM_PORTS; k++) begin : g_slot_k
      a_reserved_zero :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_slot_ctl[k] & ~(SC_RW_MASK | SS_RW1C_MASK | (32'h1 << SS_MRLS) | (32'h1 << SS_PDS))) == '0);
      a_command_completes :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_slot_wr.ctl_wr[k] && (i_slot_wr.be[1:0] != 2'b00)) |=> o_slot_ctl[k][SS_CC]);
      a_power_follows :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_power_on[k] == !o_slot_ctl[k][SC_PCC]);
    end
  end
`endif

endmodule
