// =============================================================================
// csw_pkg.sv : switch-wide constants, encodings and types
// =============================================================================

package csw_pkg;

  // ---------------------------------------------------------------------------
  // Ports and streams
  // ---------------------------------------------------------------------------
  localparam int NUM_PORTS = 5;
  localparam int PORT_W = 3;
  localparam int UP_DW = 8;  // dwords per upstream beat
  localparam int DN_DW = 4;  // dwords per downstream beat
  localparam int UP_BITS = UP_DW * 32;
  localparam int DN_BITS = DN_DW * 32;

  // ---------------------------------------------------------------------------
  // Store
  // ---------------------------------------------------------------------------
  localparam int CELL_DW = 8;
  localparam int CELL_BITS = CELL_DW * 32;
  localparam int NUM_CELLS = 1024;
  localparam int NUM_BANKS = 4;
  localparam int CELL_W = 10;  // cell id width, fixed for every size
  localparam int CELL_CNT_W = 5;  // cells of one TLP, 1 to 17
  localparam int MAX_CELLS = 17;
  localparam int PREALLOC = 3;  // cells held ahead by each writer
  localparam int RD_LAT = 1;  // read grant to read data valid

  // Store reader operations
  typedef enum logic [1:0] {
    RD_READ      = 2'd0,
    RD_READ_FREE = 2'd1,
    RD_FREE      = 2'd2
  } rd_op_e;

  // Sources: ingress ports 0 to NUM_PORTS-1, then the local writer
  localparam int NUM_SRC = NUM_PORTS + 1;
  localparam int SRC_W = 3;
  localparam logic [SRC_W-1:0] SRC_LOCAL = SRC_W'(NUM_PORTS);
  localparam logic [SRC_W-1:0] SRC_REPL  = SRC_W'(NUM_PORTS + 1);   // return of a broadcast copy, in cells

  // ---------------------------------------------------------------------------
  // Flow control
  // ---------------------------------------------------------------------------
  localparam int NUM_CLS = 3;
  localparam int HCRED_W = 8;  // header credit field
  localparam int DCRED_W = 12;  // data credit field
  localparam int TLP_DCRED_W = 6;  // data credits of one TLP, 0 to 32
  localparam int LEN_DCRED_W = 9;  // data credits a Length field claims, 0 to 256
  localparam int TLP_DW_W = 8;  // stored dwords of one TLP, 3 to 133
  localparam int STAMP_W = 11;

  typedef enum logic [1:0] {
    CLS_P   = 2'd0,
    CLS_NP  = 2'd1,
    CLS_CPL = 2'd2
  } fc_cls_e;

  // Cells backing a window of H header and D data credits. The ingress keeps
  // no cell of a TLP above Max_Payload_Size, so no TLP holds more than
  // MAX_CELLS, which is the tighter bound for windows of 32 data credits per
  // header.
  function automatic int window_cells(input int hdr, input int data);
    int by_credit;
    by_credit = hdr + (data + ((hdr < data) ? hdr : data)) / 2;
    return (by_credit < MAX_CELLS * hdr) ? by_credit : MAX_CELLS * hdr;
  endfunction

  // ---------------------------------------------------------------------------
  // TLP header encodings
  // ---------------------------------------------------------------------------
  localparam logic [2:0] FMT_3DW = 3'b000;
  localparam logic [2:0] FMT_4DW = 3'b001;
  localparam logic [2:0] FMT_3DW_DATA = 3'b010;
  localparam logic [2:0] FMT_4DW_DATA = 3'b011;
  localparam logic [2:0] FMT_PREFIX = 3'b100;

  localparam logic [4:0] TYPE_MEM = 5'b00000;
  localparam logic [4:0] TYPE_MEM_LK = 5'b00001;
  localparam logic [4:0] TYPE_IO = 5'b00010;
  localparam logic [4:0] TYPE_CFG0 = 5'b00100;
  localparam logic [4:0] TYPE_CFG1 = 5'b00101;
  localparam logic [4:0] TYPE_CPL = 5'b01010;
  localparam logic [4:0] TYPE_CPL_LK = 5'b01011;
  localparam logic [4:0] TYPE_FETCHADD = 5'b01100;
  localparam logic [4:0] TYPE_SWAP = 5'b01101;
  localparam logic [4:0] TYPE_CAS = 5'b01110;
  localparam logic [1:0] TYPE_MSG_HI = 2'b10;  // type[4:3] of messages, type[2:0] = routing

  localparam logic [2:0] MSG_RT_RC = 3'b000;
  localparam logic [2:0] MSG_RT_ADDR = 3'b001;
  localparam logic [2:0] MSG_RT_ID = 3'b010;
  localparam logic [2:0] MSG_RT_BCAST = 3'b011;
  localparam logic [2:0] MSG_RT_LOCAL = 3'b100;
  localparam logic [2:0] MSG_RT_GATH = 3'b101;

  localparam logic [2:0] CPL_SC = 3'b000;
  localparam logic [2:0] CPL_UR = 3'b001;
  localparam logic [2:0] CPL_CRS = 3'b010;
  localparam logic [2:0] CPL_CA = 3'b100;

  localparam int TAG_W = 10;  // {T9, T8, byte 6}

  // ---------------------------------------------------------------------------
  // Store cell link entry
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CELL_W-1:0] next0;     // next cell of the chain
    logic [CELL_W-1:0] next1;     // the cell after next0
    logic              last;
    logic [3:0]        dw_count;  // valid dwords in this cell, 1 to 8
  } link_t;

  localparam int LINK_BITS = $bits(link_t);

  // ---------------------------------------------------------------------------
  // Queue descriptor
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CELL_W-1:0]      cell0;      // head cell
    logic [CELL_W-1:0]      cell1;      // second cell, unused for one-cell TLPs
    logic [TLP_DW_W-1:0]    dwords;     // stored dwords, header and digest included
    logic [TLP_DCRED_W-1:0] tx_data;    // data credits needed at egress
    logic                   ro;         // relaxed ordering, completions only
    logic [SRC_W-1:0]       stamp_src;  // source for the posted-stamp compare
    logic [STAMP_W-1:0]     stamp;      // written by csw_queue
    logic [SRC_W-1:0]       ret_src;    // credit return on departure
    logic [1:0]             ret_cls;
    logic [TLP_DCRED_W-1:0] ret_data;   // data credits, or cells for SRC_LOCAL
  } desc_t;

  localparam int DESC_BITS = $bits(desc_t);

  // ---------------------------------------------------------------------------
  // Bridge configuration seen by routing
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic        io_en;        // Command.I/O Space Enable
    logic        mem_en;       // Command.Memory Space Enable
    logic        bus_master;   // Command.Bus Master Enable
    logic        serr_en;      // Command.SERR# Enable
    logic        parity_resp;  // Command.Parity Error Response
    logic [7:0]  pri_bus;
    logic [7:0]  sec_bus;
    logic [7:0]  sub_bus;
    logic [19:0] io_base;      // address bits 31:12
    logic [19:0] io_limit;
    logic [11:0] mem_base;     // address bits 31:20
    logic [11:0] mem_limit;
    logic [43:0] pref_base;    // address bits 63:20
    logic [43:0] pref_limit;
    logic [2:0]  mps;          // Max_Payload_Size encoding
    logic        d3hot;        // power state D3hot
    logic        bc_serr_en;   // Bridge Control.SERR# Enable
  } bridge_cfg_t;

  localparam int BRIDGE_CFG_BITS = $bits(bridge_cfg_t);

  // ---------------------------------------------------------------------------
  // Configuration request, ingress 0 to csw_cfg
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CELL_W-1:0]      head_cell;  // request head cell, reused for the completion
    logic                   type1;      // 0: upstream bridge, 1: internal bus
    logic [7:0]             bus;
    logic [4:0]             dev;
    logic [2:0]             func;
    logic [9:0]             reg_num;    // dword index, extended register included
    logic [3:0]             first_be;
    logic                   write;
    logic [31:0]            wdata;      // byte order as on the wire
    logic [15:0]            req_id;
    logic [TAG_W-1:0]       tag;
    logic [2:0]             tc;
    logic [2:0]             attr;       // {ido, ro, ns}
    logic [TLP_DCRED_W-1:0] req_data;   // data credits of the request
  } cfg_req_t;

  // ---------------------------------------------------------------------------
  // Completion to be written in place by the local writer
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CELL_W-1:0]      head_cell;
    logic [PORT_W-1:0]      port;        // egress port
    logic [15:0]            cpl_id;
    logic [2:0]             status;
    logic                   with_data;   // one dword of data
    logic [31:0]            data;        // byte order as on the wire
    logic [11:0]            byte_count;
    logic [6:0]             lower_addr;
    logic [15:0]            req_id;
    logic [TAG_W-1:0]       tag;
    logic [2:0]             tc;
    logic [2:0]             attr;
    logic [SRC_W-1:0]       ret_src;
    logic [1:0]             ret_cls;
    logic [TLP_DCRED_W-1:0] ret_data;
  } cpl_gen_t;

  // ---------------------------------------------------------------------------
  // Ingress events, one-cycle pulses to csw_err
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic malformed;     // dropped, credits returned
    logic overflow;      // received beyond credits, dropped
    logic ur_np;         // non-posted request answered with UR
    logic ur_posted;     // unroutable posted request dropped
    logic cpl_drop;      // unroutable completion dropped
    logic poisoned;      // poisoned request forwarded
    logic poisoned_cpl;  // poisoned completion forwarded
    logic sys_err_rx;    // ERR_NONFATAL or ERR_FATAL received
  } ing_evt_t;

  // ---------------------------------------------------------------------------
  // Error controls of one bridge, csw_cfg to csw_err
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [15:0] bdf;              // the bridge's own ID
    logic        serr_en;          // Command.SERR# Enable
    logic        parity_resp;      // Command.Parity Error Response
    logic        bc_serr_en;       // Bridge Control.SERR# Enable
    logic        bc_parity_resp;   // Bridge Control.Parity Error Response Enable
    logic        cor_rep_en;       // Device Control reporting enables
    logic        nonfatal_rep_en;
    logic        fatal_rep_en;
    logic        ur_rep_en;
    logic        link_disable;     // Link Control.Link Disable, ports 1 to 4
  } bridge_err_cfg_t;

  // Status bits to set, one-cycle pulses, csw_err to csw_cfg
  typedef struct packed {
    logic [15:0] status;      // Status register bits
    logic [15:0] sec_status;  // Secondary Status register bits
    logic [3:0]  dev_status;  // Device Status {ur, fatal, nonfatal, cor}
  } bridge_err_set_t;

  // Drop and UR counters of one bridge, saturating
  localparam int ERR_CNT_W = 16;

  typedef struct packed {
    logic [ERR_CNT_W-1:0] malformed;    // malformed and overflow TLPs dropped
    logic [ERR_CNT_W-1:0] unsupported;  // unsupported requests and unroutable completions
    logic [ERR_CNT_W-1:0] flush_drop;   // posted and completions dropped at link-down
    logic [ERR_CNT_W-1:0] flush_ur;     // UR completions made at link-down
  } err_cnt_t;

  // ---------------------------------------------------------------------------
  // Messages generated by the switch, written into a new cell
  // ---------------------------------------------------------------------------
  localparam logic [7:0] MSG_ERR_COR = 8'h30;
  localparam logic [7:0] MSG_ERR_NONFATAL = 8'h31;
  localparam logic [7:0] MSG_ERR_FATAL = 8'h33;

  typedef struct packed {
    logic [PORT_W-1:0] port;       // egress port
    logic [2:0]        routing;    // Type[2:0]
    logic [7:0]        code;
    logic [15:0]       req_id;
    logic              with_data;  // MsgD with one dword
    logic [31:0]       data;       // byte order as on the wire
  } msg_gen_t;

  // ---------------------------------------------------------------------------
  // Port services
  // ---------------------------------------------------------------------------
  localparam logic [7:0] MSG_ASSERT_INTA = 8'h20;
  localparam logic [7:0] MSG_DEASSERT_INTA = 8'h24;
  localparam logic [7:0] MSG_PME_TO_ACK = 8'h1B;
  localparam logic [7:0] MSG_SET_SLOT_PWR = 8'h50;
  localparam logic [7:0] SLOT_POWER_VALUE = 8'h19;  // 25 W
  localparam logic [1:0] SLOT_POWER_SCALE = 2'b00;
  localparam int REPL_CELLS = 51;  // replication reserve
  localparam int PREALLOC_UP = 2 * (NUM_PORTS - 1) + 1;  // port 0 lookahead for copies

  // Local message received, ingress to csw_svc, a one-cycle pulse at the decision
  typedef enum logic [2:0] {
    SVC_NONE       = 3'd0,
    SVC_ASSERT     = 3'd1,  // Assert_INTx, ports 1 to 4
    SVC_DEASSERT   = 3'd2,  // Deassert_INTx, ports 1 to 4
    SVC_PME_ACK    = 3'd3,  // PME_TO_Ack, ports 1 to 4
    SVC_TURN_OFF   = 3'd4,  // PME_Turn_Off broadcast, port 0
    SVC_SLOT_POWER = 3'd5   // Set_Slot_Power_Limit, port 0
  } svc_kind_e;

  typedef struct packed {
    svc_kind_e            kind;
    logic [1:0]           intx;    // INTA to INTD
    logic [9:0]           power;   // {scale, value}
    logic [NUM_PORTS-1:1] copies;  // ports given a PME_Turn_Off copy
  } svc_evt_t;

  // Slot register write, csw_cfg to csw_svc, in the cycle the write is accepted
  typedef struct packed {
    logic [NUM_PORTS-1:1] ctl_wr;  // 68h of downstream bridge k
    logic [NUM_PORTS-1:1] cap_wr;  // 64h of downstream bridge k
    logic [3:0]           be;
    logic [31:0]          data;    // register bit order
  } slot_wr_t;

  // ---------------------------------------------------------------------------
  // Non-posted request dropped at egress, answered with UR by csw_err
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CELL_W-1:0]      head_cell;  // kept, the completion is written into it
    logic [SRC_W-1:0]       ret_src;
    logic [1:0]             ret_cls;
    logic [TLP_DCRED_W-1:0] ret_data;
    logic [15:0]            req_id;
    logic [TAG_W-1:0]       tag;
    logic [2:0]             tc;
    logic [2:0]             attr;       // {ido, ro, ns}
  } ur_req_t;

endpackage
