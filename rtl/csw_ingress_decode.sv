// =============================================================================
// csw_ingress_decode.sv : header parse, malformed checks and routing
// =============================================================================

module csw_ingress_decode
  import csw_pkg::*;
  import csw_ingress_pkg::*;
#(
  parameter int PORT_ID = 0
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,

  // Parse, first decode stage
  input  logic                        i_parse,
  input  logic [SLOT_W-1:0]           i_slot,
  input  logic [HDR_BITS-1:0]         i_hdr,
  input  bridge_cfg_t [NUM_PORTS-1:0] i_bridge_cfg,
  input  logic [NUM_PORTS-1:0]        i_port_up,

  output hdr_info_t                   o_info,
  output logic [NEED_W-1:0]           o_need,
  output logic [LEN_W-1:0]            o_implied_dw,
  output logic                        o_convert,

  // Route, third decode stage
  output logic                        o_route_valid,
  output logic [SLOT_W-1:0]           o_route_slot,
  output route_t                      o_route
);

  localparam int BRIDGES = NUM_PORTS;

  // ===========================================================================
  // Header fields
  // ===========================================================================
  logic [2:0]        fmt;
  logic [4:0]        tlp_type;
  logic [9:0]        len_field;
  logic [LEN_W-1:0]  len_dw;
  logic              hdr4;
  logic              has_data;
  logic              td;
  logic [3:0]        first_be;
  logic [3:0]        last_be;
  logic [2:0]        tc;
  logic [7:0]        msg_code;
  logic [BUS_W-1:0]  bus;
  logic [4:0]        dev;
  logic [63:2]       addr;

  assign fmt       = hdr_byte(i_hdr, 0)[7:5];
  assign tlp_type  = hdr_byte(i_hdr, 0)[4:0];
  assign tc        = hdr_byte(i_hdr, 1)[6:4];
  assign td        = hdr_byte(i_hdr, 2)[7];
  assign len_field = {hdr_byte(i_hdr, 2)[1:0], hdr_byte(i_hdr, 3)};
  assign len_dw    = (len_field == '0) ? LEN_W'(1024) : LEN_W'(len_field);
  assign hdr4      = fmt[0];
  assign has_data  = fmt[1];
  assign first_be  = hdr_byte(i_hdr, 7)[3:0];
  assign last_be   = hdr_byte(i_hdr, 7)[7:4];
  assign msg_code  = hdr_byte(i_hdr, 7);
  assign bus       = hdr_byte(i_hdr, 8);
  assign dev       = hdr_byte(i_hdr, 9)[7:3];
  assign addr      = hdr4 ? {hdr_dword(i_hdr, 2), hdr_dword(i_hdr, 3)[31:2]}
                          : {32'd0, hdr_dword(i_hdr, 2)[31:2]};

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
  logic fmt_ok;
  logic known;

  always_comb begin
    is_mem      = (tlp_type == TYPE_MEM) && (fmt[2] == 1'b0);
    is_mem_lock = (tlp_type == TYPE_MEM_LK) && !fmt[2] && !has_data;
    is_io       = (tlp_type == TYPE_IO) && !fmt[2] && !hdr4;
    is_cfg      = ((tlp_type == TYPE_CFG0) || (tlp_type == TYPE_CFG1)) && !fmt[2] && !hdr4;
    is_cpl      = ((tlp_type == TYPE_CPL) || (tlp_type == TYPE_CPL_LK)) && !fmt[2] && !hdr4;
    is_atomic   = ((tlp_type == TYPE_FETCHADD) || (tlp_type == TYPE_SWAP) || (tlp_type == TYPE_CAS))
                  && !fmt[2] && has_data;
    is_msg      = (tlp_type[4:3] == TYPE_MSG_HI) && !fmt[2] && hdr4
                  && (tlp_type[2:0] <= MSG_RT_GATH);
    fmt_ok      = is_mem || is_mem_lock || is_io || is_cfg || is_cpl || is_atomic || is_msg;
    known       = fmt_ok;
  end

  // ===========================================================================
  // Class, credits and size
  // ===========================================================================
  logic [1:0]        cls;
  logic [NEED_W-1:0] need;

  always_comb begin
    if (is_cpl) begin
      cls = CLS_CPL;
    end else if ((is_mem && has_data) || is_msg) begin
      cls = CLS_P;
    end else begin
      cls = CLS_NP;
    end
  end

  assign need         = has_data ? NEED_W'((len_dw + LEN_W'(3)) >> 2) : '0;
  assign o_need       = need;
  assign o_implied_dw = (hdr4 ? LEN_W'(4) : LEN_W'(3)) + (has_data ? len_dw : '0) + LEN_W'(td);

  // ===========================================================================
  // Malformed at the header
  // ===========================================================================
  logic [LEN_W-1:0] mps_dw;
  logic             bad_mps;
  logic             bad_4k;
  logic             bad_cfg_io;
  logic             bad_be;
  logic [LEN_W:0]   page_end;

  always_comb begin
    case (i_bridge_cfg[PORT_ID].mps)
      3'b000:  mps_dw = LEN_W'(32);
      3'b001:  mps_dw = LEN_W'(64);
      default: mps_dw = LEN_W'(128);
    endcase
  end

  assign page_end   = {2'b00, addr[11:2]} + {1'b0, len_dw};
  assign bad_mps    = has_data && (len_dw > mps_dw);
  assign bad_4k     = (is_mem || is_mem_lock || is_atomic) && (page_end > (LEN_W + 1)'(1024));
  assign bad_cfg_io = (is_cfg || is_io) && ((len_field != 10'd1) || (last_be != 4'd0) || (tc != 3'd0));
  assign bad_be     = (is_mem || is_mem_lock)
                      && (((len_dw == LEN_W'(1)) && (last_be != 4'd0))
                          || ((len_dw != LEN_W'(1)) && ((first_be == 4'd0) || (last_be == 4'd0))));

  // ===========================================================================
  // Configuration routing, port 0 only
  // ===========================================================================
  // Bus compares are also the ID routing compares of the second stage.
  logic [BRIDGES-1:0] bus_in;
  logic [BRIDGES-1:0] bus_at_sec;
  logic               cfg_local;
  logic               cfg_ur;
  logic [PORT_W-1:0]  cfg_port;

  always_comb begin
    for (int b = 0; b < BRIDGES; b++) begin
      bus_in[b]     = (bus >= i_bridge_cfg[b].sec_bus) && (bus <= i_bridge_cfg[b].sub_bus);
      bus_at_sec[b] = (bus == i_bridge_cfg[b].sec_bus);
    end
  end

  always_comb begin
    cfg_local = (tlp_type == TYPE_CFG0) || bus_at_sec[0];
    cfg_ur    = 1'b1;
    cfg_port  = '0;
    for (int b = BRIDGES - 1; b >= 1; b--) begin
      if (bus_in[b]) begin
        cfg_port = PORT_W'(b);
        cfg_ur   = bus_at_sec[b] && (dev != 5'd0);
      end
    end
  end

  // Clear Type bit 0 as the head cell is stored, so no rewrite is needed later
  assign o_convert = (PORT_ID == 0) && is_cfg && (tlp_type == TYPE_CFG1) && !cfg_local && !cfg_ur
                     && bus_at_sec[cfg_port];

  // ===========================================================================
  // Routing method
  // ===========================================================================
  route_kind_e kind;
  logic        svc_msg;

  assign svc_msg = (msg_code == MSG_PM_NAK) || (msg_code == MSG_PM_PME) || (msg_code == MSG_PME_OFF)
                   || (msg_code == MSG_PME_ACK) || (msg_code[7:3] == MSG_INTX_HI)
                   || (msg_code == MSG_SLOT_PWR);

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
      if (svc_msg) begin
        kind = RK_UR;
      end else begin
        case (tlp_type[2:0])
          MSG_RT_RC:    kind = RK_TO_RC;
          MSG_RT_ADDR:  kind = RK_MSG_ADR;
          MSG_RT_ID:    kind = RK_ID;
          MSG_RT_LOCAL: kind = (msg_code == MSG_VDM_TYPE1) ? RK_SILENT : RK_UR;
          default:      kind = RK_UR;
        endcase
      end
    end
  end

  // ===========================================================================
  // Window compares, first stage
  // ===========================================================================
  // The 64-bit prefetchable compare is split at bit 32 and finished in the second stage.
  win_cmp_t [BRIDGES-1:0] cmp;
  enables_t               enables;

  always_comb begin
    for (int b = 0; b < BRIDGES; b++) begin
      cmp[b].mem_hit          = (addr[63:32] == 32'd0)
                                && (addr[31:20] >= i_bridge_cfg[b].mem_base)
                                && (addr[31:20] <= i_bridge_cfg[b].mem_limit);
      cmp[b].io_hit           = (addr[31:12] >= i_bridge_cfg[b].io_base)
                                && (addr[31:12] <= i_bridge_cfg[b].io_limit);
      cmp[b].bus_hit          = bus_in[b];
      cmp[b].pref_hi_gt_base  = addr[63:32] > i_bridge_cfg[b].pref_base[43:12];
      cmp[b].pref_hi_eq_base  = addr[63:32] == i_bridge_cfg[b].pref_base[43:12];
      cmp[b].pref_lo_ge_base  = addr[31:20] >= i_bridge_cfg[b].pref_base[11:0];
      cmp[b].pref_hi_lt_limit = addr[63:32] < i_bridge_cfg[b].pref_limit[43:12];
      cmp[b].pref_hi_eq_limit = addr[63:32] == i_bridge_cfg[b].pref_limit[43:12];
      cmp[b].pref_lo_le_limit = addr[31:20] <= i_bridge_cfg[b].pref_limit[11:0];
      enables.io_en[b]        = i_bridge_cfg[b].io_en;
      enables.mem_en[b]       = i_bridge_cfg[b].mem_en;
      enables.bus_master[b]   = i_bridge_cfg[b].bus_master;
    end
    enables.port_up = i_port_up;
  end

  // ===========================================================================
  // Fields kept for the output
  // ===========================================================================
  always_comb begin
    o_info           = '0;
    o_info.known     = known;
    o_info.bad       = !known || bad_mps || bad_4k || bad_cfg_io || bad_be;
    o_info.cls       = cls;
    o_info.credits   = LEN_DCRED_W'(need);
    o_info.dwords    = TLP_DW_W'(o_implied_dw);
    o_info.ep        = hdr_byte(i_hdr, 2)[6];
    o_info.req_id    = {hdr_byte(i_hdr, 4), hdr_byte(i_hdr, 5)};
    o_info.tag       = hdr_byte(i_hdr, 6);
    o_info.tag9      = hdr_byte(i_hdr, 1)[7];
    o_info.tag8      = hdr_byte(i_hdr, 1)[3];
    o_info.tc        = tc;
    o_info.attr      = {hdr_byte(i_hdr, 1)[2], hdr_byte(i_hdr, 2)[5:4]};
    if (PORT_ID == 0) begin
      o_info.cpl_id    = {i_bridge_cfg[0].pri_bus, 8'd0};
      o_info.cfg_write = is_cfg && has_data;
      o_info.type1     = (tlp_type == TYPE_CFG1);
      o_info.bus       = bus;
      o_info.dev       = dev;
      o_info.func      = hdr_byte(i_hdr, 9)[2:0];
      o_info.reg_num   = {hdr_byte(i_hdr, 10)[3:0], hdr_byte(i_hdr, 11)[7:2]};
      o_info.first_be  = first_be;
      o_info.wdata     = i_hdr[96+:32];
    end else begin
      o_info.cpl_id    = {i_bridge_cfg[0].sec_bus, 5'(PORT_ID - 1), 3'd0};
    end
  end

  // ===========================================================================
  // Second stage: finish the window compares
  // ===========================================================================
  logic                   d2_valid_r;
  logic [SLOT_W-1:0]      d2_slot_r;
  route_kind_e            d2_kind_r;
  win_cmp_t [BRIDGES-1:0] d2_cmp_r;
  enables_t               d2_en_r;
  logic                   d2_cfg_local_r;
  logic                   d2_cfg_ur_r;
  logic [PORT_W-1:0]      d2_cfg_port_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d2_valid_r <= 1'b0;
    end else begin
      d2_valid_r <= i_parse;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_parse) begin
      d2_slot_r      <= i_slot;
      d2_kind_r      <= kind;
      d2_cmp_r       <= cmp;
      d2_en_r        <= enables;
      d2_cfg_local_r <= cfg_local;
      d2_cfg_ur_r    <= cfg_ur;
      d2_cfg_port_r  <= cfg_port;
    end
  end

  logic [BRIDGES-1:0] hit;

  always_comb begin
    for (int b = 0; b < BRIDGES; b++) begin
      case (d2_kind_r)
        RK_IO:   hit[b] = d2_cmp_r[b].io_hit;
        RK_ID:   hit[b] = d2_cmp_r[b].bus_hit;
        default: hit[b] = d2_cmp_r[b].mem_hit
                          || ((d2_cmp_r[b].pref_hi_gt_base
                               || (d2_cmp_r[b].pref_hi_eq_base && d2_cmp_r[b].pref_lo_ge_base))
                              && (d2_cmp_r[b].pref_hi_lt_limit
                                  || (d2_cmp_r[b].pref_hi_eq_limit && d2_cmp_r[b].pref_lo_le_limit)));
      endcase
    end
  end

  // Lowest downstream bridge claims
  logic              claim;
  logic [PORT_W-1:0] claim_port;

  always_comb begin
    claim      = 1'b0;
    claim_port = '0;
    for (int b = BRIDGES - 1; b >= 1; b--) begin
      if (hit[b]) begin
        claim      = 1'b1;
        claim_port = PORT_W'(b);
      end
    end
  end

  // ===========================================================================
  // Third stage: route
  // ===========================================================================
  logic              d3_valid_r;
  logic [SLOT_W-1:0] d3_slot_r;
  route_kind_e       d3_kind_r;
  logic              d3_claim_r;
  logic [PORT_W-1:0] d3_claim_port_r;
  logic              d3_hit0_r;
  enables_t          d3_en_r;
  logic              d3_cfg_local_r;
  logic              d3_cfg_ur_r;
  logic [PORT_W-1:0] d3_cfg_port_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d3_valid_r <= 1'b0;
    end else begin
      d3_valid_r <= d2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (d2_valid_r) begin
      d3_slot_r       <= d2_slot_r;
      d3_kind_r       <= d2_kind_r;
      d3_claim_r      <= claim;
      d3_claim_port_r <= claim_port;
      d3_hit0_r       <= hit[0];
      d3_en_r         <= d2_en_r;
      d3_cfg_local_r  <= d2_cfg_local_r;
      d3_cfg_ur_r     <= d2_cfg_ur_r;
      d3_cfg_port_r   <= d2_cfg_port_r;
    end
  end

  logic              target_ok;
  logic [PORT_W-1:0] target;
  logic              local_req;
  logic              silent;
  logic              fwd_en_up;
  logic              fwd_en_claim;
  logic              master_own;
  logic              master_up;

  always_comb begin
    if (d3_kind_r == RK_IO) begin
      fwd_en_up    = d3_en_r.io_en[0];
      fwd_en_claim = d3_en_r.io_en[d3_claim_port_r];
    end else if (d3_kind_r == RK_MSG_ADR) begin
      fwd_en_up    = 1'b1;
      fwd_en_claim = 1'b1;
    end else begin
      fwd_en_up    = d3_en_r.mem_en[0];
      fwd_en_claim = d3_en_r.mem_en[d3_claim_port_r];
    end
    master_own = (d3_kind_r == RK_MSG_ADR) || d3_en_r.bus_master[PORT_ID];
    master_up  = (d3_kind_r == RK_MSG_ADR) || d3_en_r.bus_master[0];
  end

  always_comb begin
    target_ok = 1'b0;
    target    = '0;
    local_req = 1'b0;
    silent    = 1'b0;
    case (d3_kind_r)
      RK_MEM, RK_IO, RK_MSG_ADR: begin
        if (PORT_ID == 0) begin
          target_ok = d3_claim_r && fwd_en_up && fwd_en_claim;
          target    = d3_claim_port_r;
        end else if (master_own) begin
          if (d3_claim_r) begin
            target_ok = fwd_en_claim;
            target    = d3_claim_port_r;
          end else begin
            target_ok = !d3_hit0_r && master_up;
            target    = '0;
          end
        end
      end
      RK_ID: begin
        target_ok = d3_claim_r || !d3_hit0_r;
        target    = d3_claim_r ? d3_claim_port_r : '0;
      end
      RK_CFG: begin
        if (PORT_ID == 0) begin
          local_req = d3_cfg_local_r;
          target_ok = !d3_cfg_local_r && !d3_cfg_ur_r;
          target    = d3_cfg_port_r;
        end
      end
      RK_TO_RC: begin
        target_ok = 1'b1;
        target    = '0;
      end
      RK_SILENT: begin
        silent = 1'b1;
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    o_route.port = target;
    if (local_req) begin
      o_route.outcome = RT_LOCAL;
    end else if (silent) begin
      o_route.outcome = RT_QUIET;
    end else if (target_ok && (target != PORT_W'(PORT_ID)) && d3_en_r.port_up[target]) begin
      o_route.outcome = RT_FWD;
    end else begin
      o_route.outcome = RT_UNSUP;
    end
  end

  assign o_route_valid = d3_valid_r;
  assign o_route_slot  = d3_slot_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_route_not_back : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_route_valid && (o_route.outcome == RT_FWD) |-> o_route.port != PORT_W'(PORT_ID));
  a_route_port_up : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_route_valid && (o_route.outcome == RT_FWD) |-> d3_en_r.port_up[o_route.port]);
  if (PORT_ID != 0) begin : g_no_local
    a_no_local : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_route_valid |-> o_route.outcome != RT_LOCAL);
  end
  a_convert_forwards : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_parse && o_convert |-> !cfg_local && !cfg_ur);
`endif

endmodule
