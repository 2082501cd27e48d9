// =============================================================================
// csw_ingress_decode.sv : header parse, malformed checks and routing
// =============================================================================

module csw_ingress_decode
  import csw_pkg::*;
  import csw_ingress_pkg::*;
#(
  parameter int PORT_ID = 0,
  parameter int MEMBERS = 1,     // ports served, PORT_ID upwards
  parameter int BEAT_DW = UP_DW
) (
  input logic i_clk,
  input logic i_rst_n,

  // Parse, first decode stage
  input logic                         i_parse,
  input logic                         i_member,
  input logic        [    SLOT_W-1:0] i_slot,
  input logic        [BEAT_DW*32-1:0] i_hdr,
  input logic        [   BEAT_DW-1:0] i_hdr_dwen,
  input logic        [           9:0] i_power,
  input bridge_cfg_t [ NUM_PORTS-1:0] i_bridge_cfg,
  input logic        [ NUM_PORTS-1:0] i_port_up,

  output logic                   o_hdr_found,
  output tlp_info_t              o_info,
  output cfg_info_t              o_cfg,
  output logic      [NEED_W-1:0] o_need,
  output logic      [ LEN_W-1:0] o_implied_dw,
  output logic                   o_convert,

  // Route, second decode stage
  output logic                o_route_valid,
  output logic                o_route_member,
  output logic   [SLOT_W-1:0] o_route_slot,
  output route_t              o_route
);

  localparam int BRIDGES = NUM_PORTS;

  // ===========================================================================
  // Ingress bridge of the header
  // ===========================================================================
  // A shared decoder serves two downstream ports, so the fields of the
  // ingress bridge are picked by the member that holds the parse.
  logic [ PORT_W-1:0] own_port;
  logic [BRIDGES-1:0] own_mask;
  logic [        2:0] own_mps;
  logic               own_master;
  logic               own_d3hot;

  if (MEMBERS > 1) begin : g_member
    assign own_port = PORT_W'(PORT_ID) + PORT_W'(i_member);
  end else begin : g_single
    logic unused_member;
    assign unused_member = i_member;
    assign own_port      = PORT_W'(PORT_ID);
  end

  assign own_mask   = BRIDGES'(1) << own_port;
  assign own_mps    = i_bridge_cfg[own_port].mps;
  assign own_master = i_bridge_cfg[own_port].bus_master;
  assign own_d3hot  = i_bridge_cfg[own_port].d3hot;

  // ===========================================================================
  // Compare helpers
  // ===========================================================================
  // Ripple compares of mux cells: a bit that differs decides, a bit that is
  // equal passes the lower result on. Segments are at most 12 bits deep.
  function automatic logic seg_above(input logic [NARROW_W-1:0] a, input logic [NARROW_W-1:0] b);
    logic above;
    above = 1'b0;
    for (int i = 0; i < NARROW_W; i++) begin
      above = (a[i] ^ b[i]) ? a[i] : above;
    end
    return above;
  endfunction

  function automatic logic seg_at_least(input logic [NARROW_W-1:0] a, input logic [NARROW_W-1:0] b);
    logic at_least;
    at_least = 1'b1;
    for (int i = 0; i < NARROW_W; i++) begin
      at_least = (a[i] ^ b[i]) ? a[i] : at_least;
    end
    return at_least;
  endfunction

  // ===========================================================================
  // Header fields
  // ===========================================================================
  logic [         2:0] fmt;
  logic [         4:0] tlp_type;
  logic [         9:0] len_field;
  logic [   LEN_W-1:0] len_dw;
  logic                hdr4;
  logic                has_data;
  logic                td;
  logic [         3:0] first_be;
  logic [         3:0] last_be;
  logic [         2:0] tc;
  logic [         7:0] msg_code;
  logic [   BUS_W-1:0] bus;
  logic [         4:0] dev;
  logic [        63:2] addr;
  logic [HDR_BITS-1:0] hdr;

  assign hdr = i_hdr[HDR_BITS-1:0];
  assign fmt = hdr_byte(hdr, 0) [7:5];
  assign tlp_type = hdr_byte(hdr, 0) [4:0];
  assign tc = hdr_byte(hdr, 1) [6:4];
  assign td = hdr_byte(hdr, 2) [7];
  assign len_field = {hdr_byte(hdr, 2) [1:0], hdr_byte(hdr, 3)};
  assign len_dw = (len_field == '0) ? LEN_W'(1024) : LEN_W'(len_field);
  assign hdr4 = fmt[0];
  assign has_data = fmt[1];
  assign first_be = hdr_byte(hdr, 7) [3:0];
  assign last_be = hdr_byte(hdr, 7) [7:4];
  assign msg_code = hdr_byte(hdr, 7);
  assign bus = hdr_byte(hdr, 8);
  assign dev = hdr_byte(hdr, 9) [7:3];
  assign addr = hdr4 ? {hdr_dword(
      hdr, 2
  ), hdr_dword(
      hdr, 3
  ) [31:2]} : {32'd0, hdr_dword(
      hdr, 2
  ) [31:2]};

  // ===========================================================================
  // Type decode
  // ===========================================================================
  logic is_mem;
  logic is_mem_lock;
  logic is_io;
  logic is_cfg;
  logic is_cpl;
  logic is_atomic;
  logic is_msg;

  always_comb begin
    is_mem = (tlp_type == TYPE_MEM) && (fmt[2] == 1'b0);
    is_mem_lock = (tlp_type == TYPE_MEM_LK) && !fmt[2] && !has_data;
    is_io = (tlp_type == TYPE_IO) && !fmt[2] && !hdr4;
    is_cfg = ((tlp_type == TYPE_CFG0) || (tlp_type == TYPE_CFG1)) && !fmt[2] && !hdr4;
    is_cpl = ((tlp_type == TYPE_CPL) || (tlp_type == TYPE_CPL_LK)) && !fmt[2] && !hdr4;
    is_atomic   = ((tlp_type == TYPE_FETCHADD) || (tlp_type == TYPE_SWAP) || (tlp_type == TYPE_CAS))
                  && !fmt[2] && has_data;
    is_msg = (tlp_type[4:3] == TYPE_MSG_HI) && !fmt[2] && hdr4 && (tlp_type[2:0] <= MSG_RT_GATH);
  end

  // ===========================================================================
  // TLP prefixes
  // ===========================================================================
  // A TLP that starts with prefix dwords is malformed but carries the class
  // and credits of the header behind them. They come from the first enabled
  // dword of the beat that is not a prefix, which is dword 0 for any other
  // TLP. The later beats of a prefixed TLP are searched the same way until
  // the header is found, without a parse.
  logic       prefixed;
  logic       lead_found;
  logic [7:0] lead_byte0;
  logic [9:0] lead_len;

  assign prefixed    = (fmt == FMT_PREFIX);
  assign o_hdr_found = lead_found;

  always_comb begin
    lead_found = 1'b0;
    lead_byte0 = '0;
    lead_len   = '0;
    for (int i = BEAT_DW - 1; i >= 0; i--) begin
      if (i_hdr_dwen[i] && (i_hdr[32*i+5+:3] != FMT_PREFIX)) begin
        lead_found = 1'b1;
        lead_byte0 = i_hdr[32*i+:8];
        lead_len   = {i_hdr[32*i+16+:2], i_hdr[32*i+24+:8]};
      end
    end
  end

  // ===========================================================================
  // Class, credits and size
  // ===========================================================================
  hdr_credit_t credit;
  logic        known;

  assign credit       = header_credits(lead_byte0, lead_len);
  assign known        = lead_found && credit.known;
  assign o_need       = credit.need;
  assign o_implied_dw = (hdr4 ? LEN_W'(4) : LEN_W'(3)) + (has_data ? len_dw : '0) + LEN_W'(td);

  // ===========================================================================
  // Malformed at the header
  // ===========================================================================
  logic [LEN_W-1:0] mps_dw;
  logic             bad_mps;
  logic             bad_4k;
  logic             bad_cfg_io;
  logic             bad_be;
  logic [  LEN_W:0] page_end;

  always_comb begin
    case (own_mps)
      3'b000:  mps_dw = LEN_W'(32);
      3'b001:  mps_dw = LEN_W'(64);
      default: mps_dw = LEN_W'(128);
    endcase
  end

  assign page_end = {2'b00, addr[11:2]} + {1'b0, len_dw};
  assign bad_mps = has_data && (len_dw > mps_dw);
  assign bad_4k = (is_mem || is_mem_lock || is_atomic) && (page_end > (LEN_W + 1)'(1024));
  assign bad_cfg_io = (is_cfg || is_io) && ((len_field != 10'd1) || (last_be != 4'd0) || (tc != 3'd0));
  assign bad_be     = (is_mem || is_mem_lock)
                      && (((len_dw == LEN_W'(1)) && (last_be != 4'd0))
                          || ((len_dw != LEN_W'(1)) && ((first_be == 4'd0) || (last_be == 4'd0))));

  // ===========================================================================
  // Routing method
  // ===========================================================================
  // Port services codes are accepted only with the routing and port listed
  // for them, and are unsupported otherwise.
  route_kind_e       kind;
  logic        [2:0] msg_route;
  logic              svc_code;
  logic              intx_code;
  logic              vdm_type1;
  logic              local_ok;
  logic              gather_ok;
  logic              slot_power;

  assign msg_route = tlp_type[2:0];
  assign intx_code = (msg_code[7:3] == MSG_INTX_HI);
  assign vdm_type1 = (msg_code == MSG_VDM_TYPE1);
  assign svc_code   = (msg_code == MSG_PM_NAK) || (msg_code == MSG_PM_PME) || (msg_code == MSG_PME_OFF)
                      || (msg_code == MSG_PME_TO_ACK) || intx_code || (msg_code == MSG_SET_SLOT_PWR);
  assign slot_power = (PORT_ID == 0) && (msg_code == MSG_SET_SLOT_PWR) && has_data && (len_field == 10'd1);
  assign local_ok = (PORT_ID == 0) ? ((msg_code == MSG_PM_NAK) || slot_power) : intx_code;
  assign gather_ok = (PORT_ID != 0) && (msg_code == MSG_PME_TO_ACK);

  always_comb begin
    kind = RK_UR;
    if (is_mem || is_atomic) begin
      kind = RK_MEM;
    end else if (is_io) begin
      kind = RK_IO;
    end else if (is_cfg) begin
      kind = RK_CFG;
    end else if (is_cpl) begin
      kind = RK_ID;
    end else if (is_msg) begin
      case (msg_route)
        MSG_RT_RC:    kind = (svc_code && (msg_code != MSG_PM_PME)) ? RK_UR : RK_TO_RC;
        MSG_RT_ADDR:  kind = svc_code ? RK_UR : RK_MSG_ADR;
        MSG_RT_ID:    kind = svc_code ? RK_UR : RK_ID;
        MSG_RT_BCAST: kind = ((PORT_ID == 0) || vdm_type1) ? RK_SILENT : RK_UR;
        MSG_RT_LOCAL: kind = (vdm_type1 || local_ok) ? RK_SILENT : RK_UR;
        MSG_RT_GATH:  kind = gather_ok ? RK_SILENT : RK_UR;
        default:      kind = RK_UR;
      endcase
    end
  end

  // Local message event
  svc_kind_e svc;

  always_comb begin
    svc = SVC_NONE;
    if (is_msg) begin
      if (PORT_ID == 0) begin
        if ((msg_route == MSG_RT_BCAST) && (msg_code == MSG_PME_OFF)) begin
          svc = SVC_TURN_OFF;
        end else if ((msg_route == MSG_RT_LOCAL) && slot_power) begin
          svc = SVC_SLOT_POWER;
        end
      end else begin
        if ((msg_route == MSG_RT_LOCAL) && intx_code) begin
          svc = msg_code[2] ? SVC_DEASSERT : SVC_ASSERT;
        end else if ((msg_route == MSG_RT_GATH) && gather_ok) begin
          svc = SVC_PME_ACK;
        end
      end
    end
  end

  // Operand choice from the Type field alone, to keep it off the kind decode.
  // Kinds that use no window ignore the result.
  cmp_op_e op;

  always_comb begin
    if (tlp_type == TYPE_IO) begin
      op = OP_IO;
    end else if ((tlp_type[4:1] == TYPE_CPL[4:1]) || (tlp_type[4:1] == TYPE_CFG0[4:1])
                 || (tlp_type == {TYPE_MSG_HI, MSG_RT_ID})) begin
      op = OP_BUS;
    end else begin
      op = OP_MEM;
    end
  end

  // ===========================================================================
  // Window compares, first stage
  // ===========================================================================
  // One comparator set per bridge. The wide pair compares the upper 32
  // prefetchable address bits, or the I/O window in its low 20 bits, or the
  // bus range in its low 8 bits. The narrow pairs compare address bits 31:20
  // against the prefetchable low bits and the memory window. A port never
  // routes back to itself, so its own bridge has no comparator set.
  logic [  WIDE_W-1:0] wide_addr;
  logic [NARROW_W-1:0] narrow_addr;
  logic                addr_hi_zero;

  assign narrow_addr  = addr[31:20];
  assign addr_hi_zero = (addr[63:32] == 32'd0);

  always_comb begin
    wide_addr[31:20] = addr[63:52];
    wide_addr[19:8]  = (op == OP_MEM) ? addr[51:40] : addr[31:20];
    case (op)
      OP_MEM:  wide_addr[7:0] = addr[39:32];
      OP_IO:   wide_addr[7:0] = addr[19:12];
      default: wide_addr[7:0] = bus;
    endcase
  end

  win_cmp_t [BRIDGES-1:0] cmp;
  logic     [BRIDGES-1:0] bus_at_sec;

  for (genvar b = 0; b < BRIDGES; b++) begin : g_bridge
    if ((MEMBERS > 1) || (b != PORT_ID)) begin : g_cmp
      logic     [WIDE_W-1:0] base_op;
      logic     [WIDE_W-1:0] limit_op;
      logic     [       2:0] base_above;
      logic     [       2:0] base_diff;
      logic     [       2:0] limit_above;
      logic     [       2:0] limit_diff;
      logic                  base_above_20;
      logic                  base_diff_20;
      logic                  limit_above_20;
      logic                  base_above_32;
      logic                  base_diff_32;
      logic                  limit_above_32;
      logic                  limit_diff_32;
      logic                  mem_hit;
      logic                  io_hit;
      logic                  bus_named;
      logic                  bus_hit;
      win_cmp_t              result;

      // Operands by kind
      always_comb begin
        base_op[31:20]  = i_bridge_cfg[b].pref_base[43:32];
        limit_op[31:20] = i_bridge_cfg[b].pref_limit[43:32];
        if (op == OP_MEM) begin
          base_op[19:0]  = i_bridge_cfg[b].pref_base[31:12];
          limit_op[19:0] = i_bridge_cfg[b].pref_limit[31:12];
        end else begin
          base_op[19:8]  = i_bridge_cfg[b].io_base[19:8];
          limit_op[19:8] = i_bridge_cfg[b].io_limit[19:8];
          if (op == OP_IO) begin
            base_op[7:0]  = i_bridge_cfg[b].io_base[7:0];
            limit_op[7:0] = i_bridge_cfg[b].io_limit[7:0];
          end else begin
            base_op[7:0]  = i_bridge_cfg[b].sec_bus;
            limit_op[7:0] = i_bridge_cfg[b].sub_bus;
          end
        end
      end

      // Wide pair in three segments: bits 7:0, 19:8 and 31:20
      always_comb begin
        base_above[0]  = seg_above({4'd0, wide_addr[7:0]}, {4'd0, base_op[7:0]});
        base_diff[0]   = (wide_addr[7:0] != base_op[7:0]);
        limit_above[0] = seg_above({4'd0, wide_addr[7:0]}, {4'd0, limit_op[7:0]});
        limit_diff[0]  = (wide_addr[7:0] != limit_op[7:0]);
        for (int s = 1; s < 3; s++) begin
          base_above[s]  = seg_above(wide_addr[8+12*(s-1)+:12], base_op[8+12*(s-1)+:12]);
          base_diff[s]   = (wide_addr[8+12*(s-1)+:12] != base_op[8+12*(s-1)+:12]);
          limit_above[s] = seg_above(wide_addr[8+12*(s-1)+:12], limit_op[8+12*(s-1)+:12]);
          limit_diff[s]  = (wide_addr[8+12*(s-1)+:12] != limit_op[8+12*(s-1)+:12]);
        end
        base_above_20  = base_diff[1] ? base_above[1] : base_above[0];
        base_diff_20   = base_diff[1] || base_diff[0];
        limit_above_20 = limit_diff[1] ? limit_above[1] : limit_above[0];
        base_above_32  = base_diff[2] ? base_above[2] : base_above_20;
        base_diff_32   = base_diff[2] || base_diff_20;
        limit_above_32 = limit_diff[2] ? limit_above[2] : limit_above_20;
        limit_diff_32  = limit_diff[2] || limit_diff[1] || limit_diff[0];
      end

      // Narrow pairs and the small windows
      assign mem_hit = addr_hi_zero && seg_at_least(
          narrow_addr, i_bridge_cfg[b].mem_base
      ) && seg_at_least(
          i_bridge_cfg[b].mem_limit, narrow_addr
      );
      assign io_hit = (base_above_20 || !base_diff_20) && !limit_above_20;

      // A bridge whose secondary bus is still 0 claims no bus, because bus 0
      // is never below a bridge and enumeration numbers one bridge at a time
      assign bus_named = (i_bridge_cfg[b].sec_bus != '0);
      assign bus_hit = bus_named && (base_above[0] || !base_diff[0]) && !limit_above[0];

      always_comb begin
        case (op)
          OP_MEM:  result.small_hit = mem_hit;
          OP_IO:   result.small_hit = io_hit;
          default: result.small_hit = bus_hit;
        endcase
        result.pref_gt_base     = base_above_32;
        result.pref_eq_base     = !base_diff_32;
        result.pref_lo_ge_base  = seg_at_least(narrow_addr, i_bridge_cfg[b].pref_base[11:0]);
        result.pref_lt_limit    = !limit_above_32 && limit_diff_32;
        result.pref_eq_limit    = !limit_diff_32;
        result.pref_lo_le_limit = seg_at_least(i_bridge_cfg[b].pref_limit[11:0], narrow_addr);
      end

      assign cmp[b]        = result;
      assign bus_at_sec[b] = bus_named && !base_diff[0];
    end else begin : g_own
      assign cmp[b]        = '0;
      assign bus_at_sec[b] = 1'b0;
    end
  end

  // ===========================================================================
  // Enables of the snapshot, per bridge
  // ===========================================================================
  // space_ok: the claiming bridge may forward (link up and, for memory and
  // I/O requests, its space enable). own_ok: the ingress bridge lets the
  // request through. up_ok: a request may leave through port 0. A bridge in
  // D3hot passes no request routed by address and no Type 1 request.
  logic               addr_req;
  logic               addr_kind;
  logic [BRIDGES-1:0] space_ok;
  logic               own_ok;
  logic               up_ok;
  logic               mem_kind;
  logic               io_kind;
  logic               d3_kind;

  assign mem_kind  = (kind == RK_MEM);
  assign io_kind   = (kind == RK_IO);
  assign addr_req  = mem_kind || io_kind;
  assign addr_kind = addr_req || (kind == RK_MSG_ADR);
  assign d3_kind   = addr_kind || (kind == RK_CFG);

  always_comb begin
    for (int b = 0; b < BRIDGES; b++) begin
      space_ok[b] = i_port_up[b]
                    && (!mem_kind || i_bridge_cfg[b].mem_en)
                    && (!io_kind || i_bridge_cfg[b].io_en)
                    && !(d3_kind && i_bridge_cfg[b].d3hot);
    end
    if (PORT_ID == 0) begin
      own_ok = (!mem_kind || i_bridge_cfg[0].mem_en)
               && (!io_kind || i_bridge_cfg[0].io_en)
               && !(addr_kind && i_bridge_cfg[0].d3hot);
      up_ok = 1'b0;
    end else begin
      own_ok = (!addr_req || own_master) && !(addr_kind && own_d3hot);
      up_ok  = i_port_up[0] && (!addr_req || i_bridge_cfg[0].bus_master)
               && !(addr_kind && i_bridge_cfg[0].d3hot);
    end
  end

  // ===========================================================================
  // ERR_ messages from below
  // ===========================================================================
  // ERR_COR, ERR_NONFATAL and ERR_FATAL received on ports 1 to 4 go upstream
  // only under the SERR# Enables of this bridge and the upstream bridge, and
  // are otherwise discarded without an error.
  logic err_msg;
  logic err_ok;
  logic sys_err;

  if (PORT_ID != 0) begin : g_err_msg
    logic err_code;
    logic err_cor;
    logic err_bc_en;
    logic err_cmd_en;

    // Codes 30h, 31h and 33h
    assign err_code   = (msg_code[7:2] == 6'b001100) && (msg_code[1:0] != 2'b10);
    assign err_cor    = !msg_code[0];
    assign err_msg    = (fmt == FMT_4DW) && (tlp_type == {TYPE_MSG_HI, MSG_RT_RC}) && err_code;
    assign sys_err    = err_msg && msg_code[0];
    assign err_bc_en  = i_bridge_cfg[own_port].bc_serr_en && i_bridge_cfg[0].bc_serr_en;
    assign err_cmd_en = i_bridge_cfg[own_port].serr_en && i_bridge_cfg[0].serr_en;
    assign err_ok     = err_bc_en && (err_cor || err_cmd_en);
  end else begin : g_no_err_msg
    assign err_msg = 1'b0;
    assign err_ok  = 1'b0;
    assign sys_err = 1'b0;
  end

  // ===========================================================================
  // Configuration routing, port 0 only
  // ===========================================================================
  logic              cfg_local;
  logic              cfg_ur;
  logic [PORT_W-1:0] cfg_port;

  if (PORT_ID == 0) begin : g_cfg_route
    logic internal_named;

    // The internal bus is claimed only once the upstream bridge has numbered it
    assign internal_named = (i_bridge_cfg[0].sec_bus != '0);

    always_comb begin
      cfg_local = (tlp_type == TYPE_CFG0) || (internal_named && (bus == i_bridge_cfg[0].sec_bus));
      cfg_ur    = 1'b1;
      cfg_port  = '0;
      for (int b = BRIDGES - 1; b >= 1; b--) begin
        if (cmp[b].small_hit) begin
          cfg_port = PORT_W'(b);
          cfg_ur   = bus_at_sec[b] && (dev != 5'd0);
        end
      end
    end

    // Clear Type bit 0 as the head cell is stored, so no rewrite is needed later
    assign o_convert = is_cfg && (tlp_type == TYPE_CFG1) && !cfg_local && !cfg_ur
                       && bus_at_sec[cfg_port];

    always_comb begin
      o_cfg          = '0;
      o_cfg.request  = is_cfg;
      o_cfg.write    = is_cfg && has_data;
      o_cfg.type1    = (tlp_type == TYPE_CFG1);
      o_cfg.bus      = bus;
      o_cfg.dev      = dev;
      o_cfg.func     = hdr_byte(hdr, 9) [2:0];
      o_cfg.reg_num  = {hdr_byte(hdr, 10) [3:0], hdr_byte(hdr, 11) [7:2]};
      o_cfg.first_be = first_be;
      o_cfg.wdata    = hdr[96+:32];
    end
  end else begin : g_no_cfg_route
    logic unused_cfg_fields;
    assign unused_cfg_fields = (^dev) ^ (^bus_at_sec);
    assign cfg_local         = 1'b0;
    assign cfg_ur            = 1'b1;
    assign cfg_port          = '0;
    assign o_convert         = 1'b0;
    assign o_cfg             = '0;
  end

  // ===========================================================================
  // Fields kept until the decision
  // ===========================================================================
  always_comb begin
    o_info         = '0;
    o_info.known   = known;
    o_info.bad     = prefixed || !known || bad_mps || bad_4k || bad_cfg_io || bad_be;
    o_info.cls     = credit.cls;
    o_info.credits = LEN_DCRED_W'(credit.need);
    o_info.dwords  = TLP_DW_W'(o_implied_dw);
    o_info.ep      = hdr_byte(hdr, 2) [6];
    o_info.sys_err = sys_err;
    o_info.req_id  = {hdr_byte(hdr, 4), hdr_byte(hdr, 5)};
    o_info.tag     = hdr_byte(hdr, 6);
    // A message is posted and never answered, so its Requester ID and Tag
    // fields carry the port services event to the decision instead
    if (is_msg) begin
      o_info.tag[2:0] = svc;
      if (PORT_ID == 0) begin
        o_info.req_id[9:0] = i_power;
      end else begin
        o_info.tag[4:3] = msg_code[1:0];
      end
    end
    o_info.tag9    = hdr_byte(hdr, 1) [7];
    o_info.tag8    = hdr_byte(hdr, 1) [3];
    o_info.tc      = tc;
    o_info.attr    = {hdr_byte(hdr, 1) [2], hdr_byte(hdr, 2) [5:4]};
    o_info.cpl_bus = (PORT_ID == 0) ? i_bridge_cfg[0].pri_bus : i_bridge_cfg[0].sec_bus;
    o_info.bcast   = (PORT_ID == 0) && is_msg && (msg_route == MSG_RT_BCAST);
  end

  // ===========================================================================
  // Second stage: finish the window compares and route
  // ===========================================================================
  logic                      d2_valid_r;
  logic                      d2_member_r;
  logic        [BRIDGES-1:0] d2_own_r;
  logic        [ SLOT_W-1:0] d2_slot_r;
  route_kind_e               d2_kind_r;
  logic                      d2_mem_r;
  win_cmp_t    [BRIDGES-1:0] d2_cmp_r;
  logic        [BRIDGES-1:0] d2_space_ok_r;
  logic                      d2_own_ok_r;
  logic                      d2_up_ok_r;
  logic                      d2_err_msg_r;
  logic                      d2_err_ok_r;
  logic                      d2_cfg_local_r;
  logic                      d2_cfg_ur_r;
  logic        [ PORT_W-1:0] d2_cfg_port_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d2_valid_r <= 1'b0;
    end else begin
      d2_valid_r <= i_parse;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_parse) begin
      d2_member_r    <= i_member;
      d2_own_r       <= own_mask;
      d2_slot_r      <= i_slot;
      d2_kind_r      <= kind;
      d2_mem_r       <= (op == OP_MEM);
      d2_cmp_r       <= cmp;
      d2_space_ok_r  <= space_ok;
      d2_own_ok_r    <= own_ok;
      d2_up_ok_r     <= up_ok;
      d2_err_msg_r   <= err_msg;
      d2_err_ok_r    <= err_ok;
      d2_cfg_local_r <= cfg_local;
      d2_cfg_ur_r    <= cfg_ur;
      d2_cfg_port_r  <= cfg_port;
    end
  end

  // A port never routes back to itself, so its own bridge never claims
  logic [BRIDGES-1:0] hit;

  always_comb begin
    for (int b = 0; b < BRIDGES; b++) begin
      hit[b] = !d2_own_r[b]
               && d2_cmp_r[b].small_hit
               || !d2_own_r[b]
                  && d2_mem_r
                  && (d2_cmp_r[b].pref_gt_base
                      || (d2_cmp_r[b].pref_eq_base && d2_cmp_r[b].pref_lo_ge_base))
                  && (d2_cmp_r[b].pref_lt_limit
                      || (d2_cmp_r[b].pref_eq_limit && d2_cmp_r[b].pref_lo_le_limit));
    end
  end

  // Lowest downstream bridge claims
  logic              claim;
  logic [PORT_W-1:0] claim_port;
  logic              claim_ok;

  always_comb begin
    claim      = 1'b0;
    claim_port = '0;
    claim_ok   = 1'b0;
    for (int b = BRIDGES - 1; b >= 1; b--) begin
      if (hit[b]) begin
        claim      = 1'b1;
        claim_port = PORT_W'(b);
        claim_ok   = d2_space_ok_r[b];
      end
    end
  end

  // Port 0 has no upstream window compare: a TLP outside every downstream
  // window would go back out of port 0, which is unsupported.
  logic target_ok;
  logic local_req;
  logic silent;
  logic up_free;

  assign up_free = (PORT_ID != 0) && !hit[0] && d2_up_ok_r;

  // Only the kinds routed by address or ID take the port of a window claim.
  // Every other kind ignores the claim, whatever its address bytes hold.
  always_comb begin
    target_ok    = 1'b0;
    o_route.port = '0;
    local_req    = 1'b0;
    silent       = 1'b0;
    case (d2_kind_r)
      RK_MEM, RK_IO, RK_MSG_ADR: begin
        target_ok    = d2_own_ok_r && (claim ? claim_ok : up_free);
        o_route.port = claim_port;
      end
      RK_ID: begin
        target_ok    = claim ? claim_ok : up_free;
        o_route.port = claim_port;
      end
      RK_CFG: begin
        if (PORT_ID == 0) begin
          local_req    = d2_cfg_local_r;
          target_ok    = !d2_cfg_local_r && !d2_cfg_ur_r && d2_space_ok_r[d2_cfg_port_r];
          o_route.port = d2_cfg_port_r;
        end
      end
      RK_TO_RC: begin
        target_ok    = (PORT_ID != 0) && d2_up_ok_r && (!d2_err_msg_r || d2_err_ok_r);
        silent       = d2_err_msg_r && !(d2_up_ok_r && d2_err_ok_r);
        o_route.port = '0;
      end
      RK_SILENT: begin
        silent = 1'b1;
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    if (local_req) begin
      o_route.outcome = RT_LOCAL;
    end else if (silent) begin
      o_route.outcome = RT_QUIET;
    end else if (target_ok) begin
      o_route.outcome = RT_FWD;
    end else begin
      o_route.outcome = RT_UNSUP;
    end
  end

  assign o_route_valid  = d2_valid_r;
  assign o_route_member = d2_member_r;
  assign o_route_slot   = d2_slot_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_route_not_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_route_valid && (o_route.outcome == RT_FWD) |-> !d2_own_r[o_route.port]);
  a_to_rc_upstream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_route_valid && (d2_kind_r == RK_TO_RC) |-> o_route.port == '0);
  a_route_port_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_route_valid && (o_route.outcome == RT_FWD) |-> d2_space_ok_r[o_route.port]
                                                    || (o_route.port == '0));
  if (PORT_ID != 0) begin : g_no_local
    a_no_local :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_route_valid |-> o_route.outcome != RT_LOCAL);
  end
  a_convert_forwards :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_parse && o_convert |-> !cfg_local && !cfg_ur);
  a_own_no_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) d2_valid_r |-> (hit & d2_own_r) == '0);
  if (MEMBERS == 1) begin : g_one_member
    a_member_fixed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_parse |-> !i_member);
  end
`endif

endmodule
