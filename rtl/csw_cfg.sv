// =============================================================================
// csw_cfg.sv : Type 1 configuration spaces of the five virtual bridges
// =============================================================================

module csw_cfg
  import csw_pkg::*;
  import csw_cfg_pkg::*;
#(
  parameter bit          HOTPLUG_EN   = 1'b1,
  parameter bit          INTX_EN      = 1'b1,
  parameter logic [15:0] VENDOR_ID    = 16'h0000,  // assigned by the integrator
  parameter logic [15:0] UP_DEVICE_ID = 16'h0001,
  parameter logic [15:0] DN_DEVICE_ID = 16'h0002
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_sticky_rst_n,

  // Requests from ingress 0
  input  logic     i_req_valid,
  output logic     o_req_ready,
  input  cfg_req_t i_req,

  // Completions to the local writer
  output logic     o_cpl_valid,
  input  logic     i_cpl_ready,
  output cpl_gen_t o_cpl,

  input  logic        [NUM_PORTS-1:0] i_link_up,
  output bridge_cfg_t [NUM_PORTS-1:0] o_bridge_cfg,
  output logic        [NUM_PORTS-1:0] o_hot_reset,
  output logic                        o_up_sec_reset,
  output logic                        o_ur_evt,

  // Error controls, status and counters
  output bridge_err_cfg_t [NUM_PORTS-1:0] o_err_cfg,
  input  bridge_err_set_t [NUM_PORTS-1:0] i_err_set,
  input  err_cnt_t        [NUM_PORTS-1:0] i_err_cnt,

  // Port services
  output slot_wr_t                       o_slot_wr,
  input  logic     [NUM_PORTS-1:1][31:0] i_slot_ctl,
  output logic     [NUM_PORTS-1:1]       o_int_disable,
  input  logic     [NUM_PORTS-1:1]       i_int_pending,
  input  logic     [          9:0]       i_captured_power
);

  // ===========================================================================
  // Request decode
  // ===========================================================================
  localparam int BRIDGE_W = $clog2(NUM_PORTS);

  typedef enum logic [1:0] {
    S_IDLE = 2'd0,
    S_READ = 2'd1,
    S_CPL  = 2'd2
  } state_e;

  state_e                    state_r;
  logic                      accept;
  logic                      up_hit;
  logic                      dn_hit;
  logic                      ur;
  cfg_slot_e                 slot;
  logic      [NUM_SLOTS-1:0] slot_sel;
  logic      [ BRIDGE_W-1:0] target;

  assign o_req_ready = (state_r == S_IDLE);
  assign accept      = i_req_valid && o_req_ready;

  assign up_hit      = !i_req.type1 && (i_req.func == 3'd0);
  assign dn_hit      = i_req.type1 && (i_req.dev < 5'(NUM_PORTS - 1)) && (i_req.func == 3'd0);
  assign ur          = !up_hit && !dn_hit;
  assign target      = up_hit ? '0 : BRIDGE_W'(i_req.dev) + 1'b1;

  // One offset decode serves the five bridges. The dword index is split into
  // a region and two 3-bit fields, each decoded once, so a slot hit is one AND.
  logic                 in_header;
  logic                 in_vsec;
  logic [          7:0] row_hit;
  logic [          7:0] col_hit;
  logic [NUM_SLOTS-1:0] slot_hit;

  assign in_header = (i_req.reg_num[9:6] == 4'h0);
  assign in_vsec   = (i_req.reg_num[9:3] == 7'h08);

  for (genvar n = 0; n < 8; n++) begin : g_predecode
    assign row_hit[n] = (i_req.reg_num[5:3] == 3'(n));
    assign col_hit[n] = (i_req.reg_num[2:0] == 3'(n));
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    localparam logic [11:0] OFFSET = slot_offset(cfg_slot_e'(s));

    if (!slot_used(
            cfg_slot_e'(s)
        ) || (slot_hotplug(
            cfg_slot_e'(s)
        ) && !HOTPLUG_EN)) begin : g_unused
      assign slot_hit[s] = 1'b0;
    end else if (OFFSET[11:8] == 4'h0) begin : g_header
      assign slot_hit[s] = in_header && row_hit[OFFSET[7:5]] && col_hit[OFFSET[4:2]];
    end else begin : g_vsec
      assign slot_hit[s] = in_vsec && col_hit[OFFSET[4:2]];
    end

    if (slot_writable(cfg_slot_e'(s))) begin : g_writable
      assign slot_sel[s] = slot_hit[s];
    end else begin : g_read_only
      assign slot_sel[s] = 1'b0;
    end
  end

  // At most one slot hits, so the slot number is the OR of the hits
  logic [CFG_SLOT_W-1:0] slot_code;

  always_comb begin
    slot_code = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_code = slot_code | (slot_hit[s] ? CFG_SLOT_W'(s) : '0);
    end
  end

  assign slot = cfg_slot_e'(slot_code);

  // ===========================================================================
  // Bridges
  // ===========================================================================
  logic            [NUM_PORTS-1:0]       wr_en;
  logic            [NUM_PORTS-1:0][31:0] rd_data;
  logic            [NUM_PORTS-1:0]       sec_bus_reset;
  bridge_err_cfg_t [NUM_PORTS-1:0]       err_cfg;
  cfg_slot_e                             rd_slot_r;
  logic            [NUM_PORTS-1:0]       int_pending;
  logic            [NUM_PORTS-1:0]       int_disable;

  assign int_pending = {i_int_pending, 1'b0};

  for (genvar b = 0; b < NUM_PORTS; b++) begin : g_bridge
    assign wr_en[b] = accept && i_req.write && !ur && (target == BRIDGE_W'(b));

    csw_cfg_bridge #(
      .PORT_INDEX(b),
      .HOTPLUG_EN(HOTPLUG_EN),
      .INTX_EN   (INTX_EN),
      .VENDOR_ID (VENDOR_ID),
      .DEVICE_ID ((b == 0) ? UP_DEVICE_ID : DN_DEVICE_ID)
    ) u_bridge (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sticky_rst_n  (i_sticky_rst_n),
      .i_wr_en         (wr_en[b]),
      .i_wr_sel        (slot_sel),
      .i_wr_be         (i_req.first_be),
      .i_wr_data       (i_req.wdata),
      .i_rd_slot       (rd_slot_r),
      .o_rd_data       (rd_data[b]),
      .i_link_up       (i_link_up[b]),
      .i_err_set       (i_err_set[b]),
      .i_err_cnt       (i_err_cnt[b]),
      .o_cfg           (o_bridge_cfg[b]),
      .o_err_cfg       (err_cfg[b]),
      .o_sec_bus_reset (sec_bus_reset[b]),
      .i_int_pending   (int_pending[b]),
      .i_captured_power(i_captured_power),
      .o_int_disable   (int_disable[b])
    );
  end

  assign o_hot_reset    = {sec_bus_reset[NUM_PORTS-1:1], 1'b0};
  assign o_up_sec_reset = sec_bus_reset[0];
  assign o_int_disable  = int_disable[NUM_PORTS-1:1];

  // ===========================================================================
  // Slot register writes
  // ===========================================================================
  // The slot registers live in the port services, which see each accepted
  // write to 64h or 68h of a downstream bridge.
  if (HOTPLUG_EN) begin : g_slot_wr
    logic [NUM_PORTS-1:1] ctl_wr;
    logic [NUM_PORTS-1:1] cap_wr;
    logic                 slot_write;

    assign ctl_wr     = wr_en[NUM_PORTS-1:1] & {(NUM_PORTS - 1) {slot_hit[SLOT_SLOT_CTL]}};
    assign cap_wr     = wr_en[NUM_PORTS-1:1] & {(NUM_PORTS - 1) {slot_hit[SLOT_SLOT_CAP]}};
    assign slot_write = (ctl_wr != '0) || (cap_wr != '0);

    always_comb begin
      o_slot_wr        = '0;
      o_slot_wr.ctl_wr = ctl_wr;
      o_slot_wr.cap_wr = cap_wr;
      o_slot_wr.be     = slot_write ? i_req.first_be : 4'h0;
      o_slot_wr.data   = slot_write ? i_req.wdata : 32'h0;
    end
  end else begin : g_no_slot_wr
    assign o_slot_wr = '0;
  end

  logic unused_svc;
  assign unused_svc = ^{int_disable[0], i_slot_ctl, i_int_pending};

  // ===========================================================================
  // Upstream bus number
  // ===========================================================================
  logic [7:0] own_bus_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_bus_r <= '0;
    end else if (accept && up_hit && i_req.write) begin
      own_bus_r <= i_req.bus;
    end
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
    end else begin
      case (state_r)
        S_IDLE:  if (accept) state_r <= S_READ;
        S_READ:  state_r <= S_CPL;
        S_CPL:   if (i_cpl_ready) state_r <= S_IDLE;
        default: state_r <= S_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Completion
  // ===========================================================================
  logic                   write_r;
  logic                   ur_r;
  logic [   BRIDGE_W-1:0] target_r;
  logic [     CELL_W-1:0] head_cell_r;
  logic [           15:0] req_id_r;
  logic [      TAG_W-1:0] tag_r;
  logic [            2:0] tc_r;
  logic [            2:0] attr_r;
  logic [TLP_DCRED_W-1:0] req_data_r;
  logic [           31:0] data_r;
  logic                   with_data;
  logic [           15:0] cpl_id;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      write_r   <= i_req.write;
      ur_r      <= ur;
      target_r  <= target;
      rd_slot_r <= slot;
    end
  end

  assign with_data = !write_r && !ur_r;

  // Slot Control and Status are held in the port services and read beside
  // the bridges, which saves a multiplexer input in each of them. The
  // upstream bridge's entry is zero, so the bridge index needs no check.
  logic [31:0] rd_value;

  if (HOTPLUG_EN) begin : g_slot_rd
    logic [NUM_PORTS-1:0][31:0] slot_ctl;

    assign slot_ctl = {i_slot_ctl, 32'h0};
    assign rd_value = (rd_slot_r == SLOT_SLOT_CTL) ? (slot_ctl[target_r] & SLOT_CTL_BITS)
                                                   : rd_data[target_r];
  end else begin : g_no_slot_rd
    assign rd_value = rd_data[target_r];
  end

  // Absent devices answer with the upstream bridge's ID. Only an accepted
  // request writes the bus numbers, so the ID holds while the completion waits.
  always_comb begin
    if (ur_r || (target_r == '0)) begin
      cpl_id = {own_bus_r, 5'd0, 3'd0};
    end else begin
      cpl_id = {o_bridge_cfg[0].sec_bus, 5'(target_r - 1'b1), 3'd0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      head_cell_r <= i_req.head_cell;
      req_id_r    <= i_req.req_id;
      tag_r       <= i_req.tag;
      tc_r        <= i_req.tc;
      attr_r      <= i_req.attr;
      req_data_r  <= i_req.req_data;
    end
    if (state_r == S_READ) begin
      data_r <= with_data ? rd_value : '0;
    end
  end

  always_comb begin
    o_cpl            = '0;
    o_cpl.head_cell  = head_cell_r;
    o_cpl.cpl_id     = cpl_id;
    o_cpl.status     = ur_r ? CPL_UR : CPL_SC;
    o_cpl.with_data  = with_data;
    o_cpl.data       = data_r;
    o_cpl.byte_count = with_data ? 12'd4 : 12'd0;
    o_cpl.req_id     = req_id_r;
    o_cpl.tag        = tag_r;
    o_cpl.tc         = tc_r;
    o_cpl.attr       = attr_r;
    o_cpl.ret_cls    = CLS_NP;
    o_cpl.ret_data   = req_data_r;
  end

  assign o_cpl_valid = (state_r == S_CPL);
  assign o_ur_evt    = o_cpl_valid && i_cpl_ready && ur_r;

  // ===========================================================================
  // Error controls
  // ===========================================================================
  always_comb begin
    for (int b = 0; b < NUM_PORTS; b++) begin
      o_err_cfg[b] = err_cfg[b];
      o_err_cfg[b].bdf = (b == 0) ? {own_bus_r, 8'h00} : {o_bridge_cfg[0].sec_bus, 5'(b - 1), 3'd0};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ));
  a_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> $onehot0(slot_hit));
  a_cpl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cpl_valid && !i_cpl_ready |=> o_cpl_valid && $stable(
      o_cpl
  ));
  a_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cpl_valid |-> !o_req_ready);
  a_cpl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cpl_valid |-> !$isunknown(o_cpl));
  a_slot_wr_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_slot_wr.ctl_wr, o_slot_wr.cap_wr}
  ));
  a_slot_wr_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ({o_slot_wr.ctl_wr, o_slot_wr.cap_wr} != '0) |-> accept && i_req.write);
  a_req_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> !$isunknown(
      {i_req.type1, i_req.dev, i_req.func, i_req.reg_num, i_req.write, i_req.first_be}
  ));
`endif

endmodule
