// =============================================================================
// csw_ingress_pkg.sv : ingress decode types and header field helpers
// =============================================================================

package csw_ingress_pkg;
  import csw_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int SLOTS = 3;  // TLPs between parse and decision
  localparam int SLOT_W = 2;
  localparam int LEAD_UP = 2;  // cells behind the beat register, port 0
  localparam int LEAD_DN = 3;  // first halves of cells, 128-bit ports
  localparam int TAIL_DEPTH = 2;  // second halves, 128-bit ports only
  localparam int WB_W = 2;
  localparam int LEN_W = 11;  // Length in dwords, 1 to 1024
  localparam int NEED_W = 9;  // data credits of one header, 0 to 256
  localparam int HDR_BITS = 128;
  localparam int BUS_W = 8;
  localparam int WIDE_W = 32;  // window compare, upper address bits
  localparam int NARROW_W = 12;  // window compare, address bits 31:20
  localparam int UR_DWORDS = 3;  // UR completion header
  localparam int RW_BITS = UR_DWORDS * 32;

  // ---------------------------------------------------------------------------
  // Message codes handled by the port services
  // ---------------------------------------------------------------------------
  localparam logic [7:0] MSG_PM_NAK = 8'h14;
  localparam logic [7:0] MSG_PM_PME = 8'h18;
  localparam logic [7:0] MSG_PME_OFF = 8'h19;
  localparam logic [4:0] MSG_INTX_HI = 5'b00100;  // 0x20 to 0x27
  localparam logic [7:0] MSG_VDM_TYPE1 = 8'h7F;

  // ---------------------------------------------------------------------------
  // Routing method chosen at the parse
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    RK_MEM     = 3'd0,  // memory windows with enables
    RK_IO      = 3'd1,  // I/O windows with enables
    RK_MSG_ADR = 3'd2,  // memory windows, no enables
    RK_ID      = 3'd3,  // bus number
    RK_CFG     = 3'd4,
    RK_TO_RC   = 3'd5,
    RK_UR      = 3'd6,  // unsupported, counted
    RK_SILENT  = 3'd7   // discarded, not counted
  } route_kind_e;

  // Operands of the window compare
  typedef enum logic [1:0] {
    OP_MEM = 2'd0,  // prefetchable and memory windows
    OP_IO  = 2'd1,  // I/O window
    OP_BUS = 2'd2   // secondary to subordinate bus
  } cmp_op_e;

  // ---------------------------------------------------------------------------
  // Outcome of routing
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RT_FWD   = 2'd0,
    RT_LOCAL = 2'd1,
    RT_UNSUP = 2'd2,
    RT_QUIET = 2'd3
  } route_out_e;

  typedef struct packed {
    route_out_e        outcome;
    logic [PORT_W-1:0] port;
  } route_t;

  // ---------------------------------------------------------------------------
  // Header fields kept per TLP until its decision
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   known;    // Fmt and Type valid, class known
    logic                   bad;      // malformed at the header
    logic [1:0]             cls;
    logic [LEN_DCRED_W-1:0] credits;  // data credits consumed and returned
    logic [TLP_DW_W-1:0]    dwords;   // stored dwords when well formed
    logic                   ep;
    logic                   sys_err;  // ERR_NONFATAL or ERR_FATAL, ports 1 to 4
    logic [15:0]            req_id;
    logic [7:0]             tag;
    logic                   tag9;
    logic                   tag8;
    logic [2:0]             tc;
    logic [2:0]             attr;     // {ido, ro, ns}
    logic [BUS_W-1:0]       cpl_bus;  // bus of the ingress bridge's completer ID
    logic                   bcast;    // broadcast from the root complex, port 0
  } tlp_info_t;

  // Configuration request fields, port 0 only
  typedef struct packed {
    logic             request;   // configuration request of either type
    logic             write;
    logic             type1;
    logic [BUS_W-1:0] bus;
    logic [4:0]       dev;
    logic [2:0]       func;
    logic [9:0]       reg_num;
    logic [3:0]       first_be;
    logic [31:0]      wdata;
  } cfg_info_t;

  // ---------------------------------------------------------------------------
  // Window compare results of one bridge, first stage
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic small_hit;         // memory, I/O or bus range hit
    logic pref_gt_base;      // upper bits above the base
    logic pref_eq_base;
    logic pref_lo_ge_base;
    logic pref_lt_limit;     // upper bits below the limit
    logic pref_eq_limit;
    logic pref_lo_le_limit;
  } win_cmp_t;

  // ---------------------------------------------------------------------------
  // Receive class and data credits of a header
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              known;  // Fmt and Type valid, class known
    logic [1:0]        cls;
    logic [NEED_W-1:0] need;   // data credits
  } hdr_credit_t;

  // From header byte 0 (Fmt and Type) and the Length field
  function automatic hdr_credit_t header_credits(input logic [7:0] byte0,
                                                 input logic [9:0] len_field);
    logic        [      2:0] fmt;
    logic        [      4:0] tlp_type;
    logic        [LEN_W-1:0] len_dw;
    logic                    hdr4;
    logic                    has_data;
    logic                    mem;
    logic                    cpl;
    logic                    message;
    hdr_credit_t             credit;

    fmt = byte0[7:5];
    tlp_type = byte0[4:0];
    len_dw = (len_field == '0) ? LEN_W'(1024) : LEN_W'(len_field);
    hdr4 = fmt[0];
    has_data = fmt[1];
    mem = (tlp_type == TYPE_MEM);
    cpl = ((tlp_type == TYPE_CPL) || (tlp_type == TYPE_CPL_LK)) && !hdr4;
    message = (tlp_type[4:3] == TYPE_MSG_HI) && hdr4 && (tlp_type[2:0] <= MSG_RT_GATH);

    credit.known = !fmt[2]
                   && (mem || cpl || message
                       || ((tlp_type == TYPE_MEM_LK) && !has_data)
                       || ((tlp_type == TYPE_IO) && !hdr4)
                       || (((tlp_type == TYPE_CFG0) || (tlp_type == TYPE_CFG1)) && !hdr4)
                       || (((tlp_type == TYPE_FETCHADD) || (tlp_type == TYPE_SWAP)
                            || (tlp_type == TYPE_CAS)) && has_data));
    if (cpl) begin
      credit.cls = CLS_CPL;
    end else if ((mem && has_data) || message) begin
      credit.cls = CLS_P;
    end else begin
      credit.cls = CLS_NP;
    end
    credit.need = has_data ? NEED_W'((len_dw + LEN_W'(3)) >> 2) : '0;
    return credit;
  endfunction

  // ---------------------------------------------------------------------------
  // Stream byte order helpers
  // ---------------------------------------------------------------------------
  function automatic logic [7:0] hdr_byte(input logic [HDR_BITS-1:0] hdr, input int k);
    return hdr[8*k+:8];
  endfunction

  // Dword k of the header as the base specification draws it
  function automatic logic [31:0] hdr_dword(input logic [HDR_BITS-1:0] hdr, input int k);
    return {hdr[32*k+:8], hdr[32*k+8+:8], hdr[32*k+16+:8], hdr[32*k+24+:8]};
  endfunction

endpackage
