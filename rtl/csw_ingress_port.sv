// =============================================================================
// csw_ingress_port.sv : one port's intake, credits, slots and decision
// =============================================================================

module csw_ingress_port
  import csw_pkg::*;
  import csw_ingress_pkg::*;
#(
  parameter int PORT_ID = 0,
  parameter int BEAT_DW = UP_DW
) (
  input logic i_clk,
  input logic i_rst_n,

  // RX stream
  input  logic                  i_rx_valid,
  output logic                  o_rx_ready,
  input  logic [BEAT_DW*32-1:0] i_rx_data,
  input  logic [   BEAT_DW-1:0] i_rx_dwen,
  input  logic                  i_rx_sop,
  input  logic                  i_rx_eop,

  input logic [NUM_PORTS-1:0] i_port_up,

  // Shared decoder: the grant is decided a cycle ahead from the request,
  // which tells that a header will wait in the beat stage next cycle
  output logic                       o_dec_req_nxt,
  input  logic                       i_dec_gnt_nxt,
  input  logic                       i_dec_gnt,
  output logic                       o_parse,
  output logic      [    SLOT_W-1:0] o_parse_slot,
  output logic      [BEAT_DW*32-1:0] o_hdr,
  output logic      [   BEAT_DW-1:0] o_hdr_dwen,
  input  logic                       i_hdr_found,
  output logic      [           9:0] o_power,
  output logic      [ NUM_PORTS-1:0] o_snap_up,
  input  tlp_info_t                  i_info,
  input  cfg_info_t                  i_cfg_info,
  input  logic      [    NEED_W-1:0] i_need,
  input  logic      [     LEN_W-1:0] i_implied_dw,
  input  logic                       i_convert,
  input  logic                       i_route_valid,
  input  logic      [    SLOT_W-1:0] i_route_slot,
  input  route_t                     i_route,

  // Receive credits
  input  logic [    NUM_CLS-1:0][HCRED_W-1:0] i_cl_hdr,
  input  logic [    NUM_CLS-1:0][DCRED_W-1:0] i_cl_data,
  output logic [    NUM_CLS-1:0][HCRED_W-1:0] o_cr_hdr,
  output logic [    NUM_CLS-1:0][DCRED_W-1:0] o_cr_data,
  output logic                                o_ret_valid,
  output logic [            1:0]              o_ret_cls,
  output logic [LEN_DCRED_W-1:0]              o_ret_data,
  input  logic                                i_ret_ready,

  // Cell writer
  input  logic  [   PREALLOC-1:0][CELL_W-1:0] i_pre_cell,
  input  logic                                i_pre_valid,
  input  logic  [PREALLOC_UP-1:0][CELL_W-1:0] i_pre_up_cell,
  input  logic                                i_pre_up_valid,
  output logic                                o_wr_req,
  output logic  [     CELL_W-1:0]             o_wr_cell,
  output logic  [  CELL_BITS-1:0]             o_wr_data,
  output link_t                               o_wr_link,
  output logic                                o_wr_pop,
  input  logic                                i_wr_gnt,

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
  output svc_evt_t o_svc_evt,

  // Broadcast copies leaving, port 0 only
  input logic [NUM_PORTS-1:0]                  i_repl_ret_valid,
  input logic [NUM_PORTS-1:0][TLP_DCRED_W-1:0] i_repl_ret_cells,

  // Pipeline occupancy, for the link-down flush
  output logic                 o_busy,
  output logic [NUM_PORTS-1:0] o_route_up
);

  localparam int HALVES = CELL_DW / BEAT_DW;
  localparam bit STAGED = (HALVES == 1);  // cells leave the beat register whole
  localparam int CNT_MAX = 2 ** CELL_CNT_W - 1;
  localparam int DW_MAX = 2 ** LEN_W - 1;

  // ===========================================================================
  // Declarations
  // ===========================================================================
  logic                                       port_up;
  logic                                       rx_fire;
  logic                                       cell_end;

  // Beat stage
  logic                                       ready_r;
  logic                                       p1_valid_r;
  logic                                       p1_sop_r;
  logic                                       p1_eop_r;
  logic      [    BEAT_DW-1:0]                p1_dwen_r;
  logic                                       p1_cell_r;
  logic                                       p1_half_r;
  logic      [  NUM_PORTS-1:0]                p1_up_r;
  logic      [  NUM_PORTS-1:0]                snap_up;
  logic      [ BEAT_DW*32-1:0]                p1_data_r;
  logic      [ BEAT_DW*32-1:0]                hdr;
  logic                                       phase_r;
  logic                                       p1_stall;
  logic                                       p1_hold;
  logic                                       p1_cut_r;
  logic                                       p1_end;
  logic                                       cut;
  logic                                       p1_go;
  logic                                       parse;

  // TLP prefixes
  logic                                       rx_prefixed;
  logic                                       p1_pfx_r;
  logic                                       p1_late;
  logic                                       search_r;
  logic                                       late;

  // TLP being received
  logic                                       cur_open_r;
  logic      [     SLOT_W-1:0]                cur_slot_r;
  logic                                       cur_keep_r;
  logic      [ CELL_CNT_W-1:0]                cur_cells_r;
  logic      [ CELL_CNT_W-1:0]                cur_cell_lim_r;
  logic      [      LEN_W-1:0]                cur_dw_r;
  logic      [      LEN_W-1:0]                cur_implied_r;

  // Decode
  tlp_info_t                                  info;
  cfg_info_t                                  cfg_info;
  logic      [     NEED_W-1:0]                need;
  logic      [      LEN_W-1:0]                implied_dw;
  logic                                       convert;
  logic                                       route_valid;
  logic      [     SLOT_W-1:0]                route_slot;
  route_t                                     route;

  // Credits
  logic      [    NUM_CLS-1:0][  HCRED_W-1:0] cr_hdr_r;
  logic      [    NUM_CLS-1:0][  DCRED_W-1:0] cr_data_r;
  logic                                       credit_ok;
  logic                                       consume;
  logic                                       overflow;

  // Slots
  logic      [     SLOT_W-1:0]                alloc_ptr_r;
  logic      [     SLOT_W-1:0]                free_ptr_r;
  logic      [     SLOT_W-1:0]                slot_count_r;
  logic      [     SLOT_W-1:0]                slot_count_nxt;
  tlp_info_t                                  sl_info_r      [SLOTS];
  route_t                                     sl_route_r     [SLOTS];
  logic      [     CELL_W-1:0]                sl_cell0_r     [SLOTS];
  logic      [     CELL_W-1:0]                sl_cell1_r     [SLOTS];
  logic      [     CELL_W-1:0]                sl_cell2_r     [SLOTS];
  logic      [ CELL_CNT_W-1:0]                sl_cells_r     [SLOTS];
  logic      [       WB_W-1:0]                sl_pending_r   [SLOTS];
  logic      [      SLOTS-1:0]                sl_routed_r;
  logic      [      SLOTS-1:0]                sl_ended_r;
  logic      [      SLOTS-1:0]                sl_len_err_r;
  logic      [      SLOTS-1:0]                sl_abandon_r;
  logic      [      SLOTS-1:0]                sl_overflow_r;
  logic      [      SLOTS-1:0]                sl_charged_r;
  logic      [      SLOTS-1:0]                sl_barrier_r;
  logic      [      SLOTS-1:0][NUM_PORTS-1:0] sl_up_r;
  logic                                       barrier_r;
  logic                                       barrier_nxt;

  // Cell buffer
  logic      [ BEAT_DW*32-1:0]                newest;
  logic                                       space_nxt;
  logic                                       lead_room;
  logic                                       resolve;
  logic                                       drop_half;
  logic                                       keep_cell;
  logic                                       cell_first;
  logic      [     SLOT_W-1:0]                slot_now;
  logic      [            3:0]                resolve_dw;
  logic                                       app_gnt;
  logic      [     SLOT_W-1:0]                app_slot;
  logic                                       app_first;
  logic                                       rw_gnt;

  // Decision and broadcast copies
  logic                                       complete;
  logic                                       take;
  logic                                       is_copy;
  logic                                       is_drop;
  logic                                       advance;
  logic                                       rw_req;
  logic      [     CELL_W-1:0]                rw_cell;
  logic      [    RW_BITS-1:0]                ur_hdr;
  logic                                       out_valid;
  logic                                       more;
  logic                                       barrier_done;
  logic      [  NUM_PORTS-1:0]                out_up;
  logic                                       bc_wait;
  logic                                       bc_wait_nxt;
  logic                                       bc_none;
  logic                                       bc_cur;
  logic      [            2:0]                bc_copies;
  logic                                       bc_first;
  logic      [     CELL_W-1:0]                bc_cell0;
  logic      [     CELL_W-1:0]                bc_cell1;
  logic      [  NUM_PORTS-1:1]                bc_mask;
  logic      [  NUM_PORTS-1:1]                bc_rest;
  logic                                       bc_repl;
  logic      [TLP_DCRED_W-1:0]                bc_repl_cells;
  logic      [     PORT_W-1:0]                bc_first_port;
  logic      [     PORT_W-1:0]                bc_next_port;

  assign port_up = i_port_up[PORT_ID];

  function automatic logic [3:0] count_dwords(input logic [BEAT_DW-1:0] dwen);
    logic [3:0] count;
    count = '0;
    for (int i = 0; i < BEAT_DW; i++) begin
      count = count + 4'(dwen[i]);
    end
    return count;
  endfunction

  // ===========================================================================
  // Stream intake
  // ===========================================================================
  // Ready is registered from the next state, so the link layer sees a flop
  // gated only by reset and link-up. On port 0 a beat is a whole cell and
  // moves from the beat register into the cell buffer when it is resolved
  // (kept or skipped), in the cycle its TLP's header is checked. The beat
  // register waits while the buffer is full. On ports 1 to 4 a beat is
  // written into the cell buffer as it is transferred and resolved one cycle
  // later.
  logic p1_valid_nxt;
  logic p1_sop_nxt;
  logic p1_late_nxt;
  logic phase_nxt;
  logic stall_nxt;
  logic wait_nxt;

  assign o_rx_ready = ready_r && port_up && i_rst_n;
  assign rx_fire = i_rx_valid && o_rx_ready;
  assign cell_end = (HALVES == 1) || i_rx_eop || phase_r || rx_prefixed;
  assign p1_stall   = p1_valid_r
                      && ((p1_sop_r && (barrier_r || (slot_count_r == SLOT_W'(SLOTS)) || bc_wait))
                          || ((p1_sop_r || p1_late) && !i_dec_gnt));
  assign p1_hold = p1_stall || (STAGED && p1_valid_r && !lead_room);

  // A header that will wait for its own reasons does not ask for the decoder,
  // so a grant is never spent on it
  assign p1_valid_nxt = rx_fire || p1_hold;
  assign p1_sop_nxt = rx_fire ? i_rx_sop : p1_sop_r;
  assign p1_late_nxt = rx_fire ? (rx_prefixed && !i_rx_sop) : p1_late;
  assign phase_nxt = port_up && (rx_fire ? ((HALVES > 1) && !cell_end) : phase_r);
  assign wait_nxt = barrier_nxt || (slot_count_nxt == SLOT_W'(SLOTS)) || bc_wait_nxt;
  assign o_dec_req_nxt = p1_valid_nxt && (p1_sop_nxt ? !wait_nxt : p1_late_nxt);
  assign stall_nxt     = p1_valid_nxt
                         && ((p1_sop_nxt && (wait_nxt || !i_dec_gnt_nxt))
                             || (p1_late_nxt && !i_dec_gnt_nxt)
                             || (STAGED && !space_nxt));

  // Every beat of a TLP that starts with a prefix is a cell of its own and
  // asks for the decoder, which looks for the header behind the prefixes in
  // the newest lead entry. The TLP is malformed and stores nothing, so the
  // cells are all skipped.
  assign rx_prefixed = i_rx_sop ? (i_rx_data[7:5] == FMT_PREFIX) : p1_pfx_r;
  assign p1_late = p1_pfx_r && !p1_sop_r;

  // A beat held in the beat register while the link goes down stays cut,
  // even if it moves on after the link has come back, unless it ends its TLP.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r    <= 1'b1;
      phase_r    <= 1'b0;
      p1_valid_r <= 1'b0;
      p1_cut_r   <= 1'b0;
      p1_pfx_r   <= 1'b0;
    end else begin
      ready_r    <= !stall_nxt && (STAGED || space_nxt);
      phase_r    <= phase_nxt;
      p1_valid_r <= p1_valid_nxt;
      p1_cut_r   <= p1_hold && (p1_cut_r || (!port_up && !p1_eop_r));
      if (rx_fire) begin
        p1_pfx_r <= rx_prefixed;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rx_fire) begin
      p1_sop_r  <= i_rx_sop;
      p1_eop_r  <= i_rx_eop;
      p1_dwen_r <= i_rx_dwen;
      p1_cell_r <= cell_end;
      p1_half_r <= phase_r;
      p1_up_r   <= i_port_up;
    end
    if (STAGED && rx_fire) begin
      p1_data_r <= i_rx_data;
    end
  end

  // On ports 1 to 4 the header beat is the newest entry of the cell buffer
  // until it is parsed, because no beat is taken while the parse waits.
  if (STAGED) begin : g_hdr_beat
    logic unused_newest;
    assign hdr           = p1_data_r;
    assign unused_newest = ^newest;
  end else begin : g_hdr_lead
    logic unused_beat;
    assign hdr         = newest;
    assign unused_beat = ^p1_data_r;
  end

  assign p1_go  = p1_valid_r && !p1_hold;
  assign parse  = p1_go && p1_sop_r;

  // A TLP whose last beat was transferred while the link was up is received
  // whole and decided as usual, even when its header is parsed after the fall
  assign p1_end = p1_valid_r && p1_eop_r;
  assign cut    = p1_cut_r || (!port_up && !p1_end);

  // ===========================================================================
  // Header decode and routing
  // ===========================================================================
  // Link state of the other ports is sampled with the header beat, so a header
  // held before its parse keeps the state it was received under. The own
  // port's state is the current one, as the cut rules above use it.
  localparam logic [NUM_PORTS-1:0] OWN_PORT = NUM_PORTS'(1) << PORT_ID;

  assign snap_up = (p1_up_r & ~OWN_PORT) | (i_port_up & OWN_PORT);

  // Set_Slot_Power_Limit data is dword 4 of the header beat on port 0:
  // Scale from data byte 1 bits 1:0, Value from data byte 0
  logic [9:0] power;

  if ((PORT_ID == 0) && (BEAT_DW * 32 >= HDR_BITS + 32)) begin : g_power
    assign power = p1_data_r[HDR_BITS+:10];
  end else begin : g_no_power
    assign power = '0;
  end

  assign o_parse      = parse;
  assign o_parse_slot = alloc_ptr_r;
  assign o_hdr        = hdr;
  assign o_hdr_dwen   = p1_dwen_r;
  assign o_power      = power;
  assign o_snap_up    = snap_up;
  assign info         = i_info;
  assign cfg_info     = i_cfg_info;
  assign need         = i_need;
  assign implied_dw   = i_implied_dw;
  assign convert      = i_convert;
  assign route_valid  = i_route_valid;
  assign route_slot   = i_route_slot;
  assign route        = i_route;

  // ===========================================================================
  // Receive credits
  // ===========================================================================
  // The class is chosen before the subtraction, so one subtractor per field
  // serves the three classes.
  // A header credit is available exactly when the limit differs from the
  // count received, so no subtraction is needed for it.
  logic [HCRED_W-1:0] sel_cr_hdr;
  logic [DCRED_W-1:0] sel_cr_data;
  logic               hdr_avail;
  logic [DCRED_W-1:0] avail_data;
  logic [DCRED_W-1:0] data_sum;

  assign sel_cr_hdr  = cr_hdr_r[info.cls];
  assign sel_cr_data = cr_data_r[info.cls];
  assign hdr_avail   = (i_cl_hdr[info.cls] != sel_cr_hdr);
  assign avail_data  = i_cl_data[info.cls] - sel_cr_data;
  assign data_sum    = sel_cr_data + DCRED_W'(info.credits);
  assign credit_ok   = hdr_avail && (DCRED_W'(need) <= avail_data);
  assign consume     = (parse || late) && !cut && info.known && credit_ok;
  assign overflow    = (parse || late) && !cut && info.known && !credit_ok;

  // A header behind prefixes is charged in the beat where the decoder finds
  // it, which is the parse when it starts in the first beat
  assign late        = p1_go && p1_late && cur_open_r && search_r && i_hdr_found;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_r <= 1'b0;
    end else if (p1_go && (parse || cur_open_r)) begin
      search_r <= p1_pfx_r && (parse || search_r) && !i_hdr_found && !p1_eop_r;
    end
  end

  // The counts clear once the link is down and the pipeline is empty, so a
  // TLP parsed after the fall is still checked and counted against the old
  // link. csw_fc takes every change of bit 0 while the link is up or the
  // ingress busy as a receipt, and the clear happens in neither.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cr_hdr_r  <= '0;
      cr_data_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLS; c++) begin
        if (!port_up && !o_busy) begin
          cr_hdr_r[c]  <= '0;
          cr_data_r[c] <= '0;
        end else if (consume && (info.cls == 2'(c))) begin
          cr_hdr_r[c]  <= sel_cr_hdr + 1'b1;
          cr_data_r[c] <= data_sum;
        end
      end
    end
  end

  assign o_cr_hdr  = cr_hdr_r;
  assign o_cr_data = cr_data_r;

  // ===========================================================================
  // Beat resolve and TLP tracking
  // ===========================================================================
  logic                  tlp_live;
  logic                  keep_tlp;
  logic [CELL_CNT_W-1:0] cell_idx;
  logic [CELL_CNT_W-1:0] cell_lim;
  logic [CELL_CNT_W-1:0] implied_cells;
  logic [       LEN_W:0] dw_sum;
  logic [     LEN_W-1:0] dw_now;
  logic [     LEN_W-1:0] implied_now;
  logic [           3:0] p1_dw;
  logic                  end_now;
  logic                  len_err;
  logic                  open_after;
  logic                  abandon;

  assign p1_dw         = count_dwords(p1_dwen_r);
  assign resolve_dw    = p1_half_r ? 4'(BEAT_DW) + p1_dw : p1_dw;
  assign implied_cells = CELL_CNT_W'((implied_dw + LEN_W'(CELL_DW - 1)) >> 3);
  assign tlp_live      = parse || cur_open_r;
  assign slot_now      = parse ? alloc_ptr_r : cur_slot_r;
  assign keep_tlp      = parse ? (consume && !info.bad && !bc_none) : cur_keep_r;
  assign cell_idx      = parse ? '0 : cur_cells_r;
  assign cell_lim      = parse ? implied_cells : cur_cell_lim_r;
  assign keep_cell     = tlp_live && keep_tlp && (cell_idx < cell_lim);
  assign cell_first    = (cell_idx == '0);
  assign resolve       = p1_go && p1_cell_r;
  assign dw_sum        = (parse ? (LEN_W + 1)'(0) : {1'b0, cur_dw_r}) + (LEN_W + 1)'(p1_dw);
  assign dw_now        = dw_sum[LEN_W] ? LEN_W'(DW_MAX) : dw_sum[LEN_W-1:0];
  assign implied_now   = parse ? implied_dw : cur_implied_r;
  assign end_now       = p1_go && tlp_live && p1_eop_r;
  assign len_err       = (dw_now != implied_now);
  assign open_after    = p1_go ? (tlp_live && !p1_eop_r) : cur_open_r;
  assign abandon       = cut && (parse || open_after);

  // A first half waiting for its second when the link drops is never written
  assign drop_half     = !port_up && phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_open_r <= 1'b0;
    end else begin
      cur_open_r <= open_after && !abandon;
    end
  end

  // The TLP in progress is control state, so it is reset although every field
  // is loaded at its parse. A netlist started from X otherwise carries an
  // unknown count into the length check until the port's first TLP.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_slot_r     <= '0;
      cur_keep_r     <= 1'b0;
      cur_cell_lim_r <= '0;
      cur_implied_r  <= '0;
      cur_dw_r       <= '0;
      cur_cells_r    <= '0;
    end else begin
      if (parse) begin
        cur_slot_r     <= alloc_ptr_r;
        cur_keep_r     <= consume && !info.bad && !bc_none;
        cur_cell_lim_r <= implied_cells;
        cur_implied_r  <= implied_dw;
      end
      if (p1_go) begin
        cur_dw_r <= dw_now;
        if (resolve && (cell_idx != CELL_CNT_W'(CNT_MAX))) begin
          cur_cells_r <= cell_idx + 1'b1;
        end else begin
          cur_cells_r <= cell_idx;
        end
      end
    end
  end

  // ===========================================================================
  // Cell buffer and write port
  // ===========================================================================
  csw_ingress_wbuf #(
    .BEAT_DW(BEAT_DW),
    .COPY_EN(PORT_ID == 0)
  ) u_wbuf (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_fill            (STAGED ? p1_go : rx_fire),
    .i_fill_half       (phase_r),
    .i_fill_data       (STAGED ? p1_data_r : i_rx_data),
    .o_newest          (newest),
    .i_next_half       (phase_nxt),
    .o_space_nxt       (space_nxt),
    .o_room            (lead_room),
    .i_convert         (parse && convert),
    .i_resolve         (resolve || drop_half),
    .i_resolve_skip    (!resolve || !keep_cell),
    .i_resolve_first   (cell_first),
    .i_resolve_slot    (slot_now),
    .i_resolve_last    (p1_eop_r),
    .i_resolve_tail    (resolve && p1_half_r),
    .i_resolve_dw_count(resolve_dw),
    .i_resolve_copy    (bc_cur),
    .i_copies          (bc_copies),
    .o_copy_first      (bc_first),
    .i_rw_req          (rw_req),
    .i_rw_cell         (rw_cell),
    .i_rw_data         (ur_hdr),
    .i_rw_link         ('{next0: '0, next1: '0, last: 1'b1, dw_count: 4'(UR_DWORDS)}),
    .o_rw_gnt          (rw_gnt),
    .o_app_gnt         (app_gnt),
    .o_app_slot        (app_slot),
    .o_app_first       (app_first),
    .i_pre_cell        (i_pre_cell),
    .i_pre_valid       (i_pre_valid),
    .i_pre_up_cell     (i_pre_up_cell),
    .i_pre_up_valid    (i_pre_up_valid),
    .o_wr_req          (o_wr_req),
    .o_wr_cell         (o_wr_cell),
    .o_wr_data         (o_wr_data),
    .o_wr_link         (o_wr_link),
    .o_wr_pop          (o_wr_pop),
    .i_wr_gnt          (i_wr_gnt)
  );

  // ===========================================================================
  // Slot table
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r   <= '0;
      free_ptr_r    <= '0;
      slot_count_r  <= '0;
      barrier_r     <= 1'b0;
      sl_routed_r   <= '0;
      sl_ended_r    <= '0;
      sl_len_err_r  <= '0;
      sl_abandon_r  <= '0;
      sl_overflow_r <= '0;
      sl_charged_r  <= '0;
      sl_barrier_r  <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        sl_cells_r[s]   <= '0;
        sl_pending_r[s] <= '0;
      end
    end else begin
      if (parse) begin
        alloc_ptr_r <= (alloc_ptr_r == SLOT_W'(SLOTS - 1)) ? '0 : alloc_ptr_r + 1'b1;
      end
      if (take) begin
        free_ptr_r <= (free_ptr_r == SLOT_W'(SLOTS - 1)) ? '0 : free_ptr_r + 1'b1;
      end
      slot_count_r <= slot_count_nxt;
      barrier_r    <= barrier_nxt;

      for (int s = 0; s < SLOTS; s++) begin
        if (parse && (alloc_ptr_r == SLOT_W'(s))) begin
          sl_routed_r[s]   <= 1'b0;
          sl_overflow_r[s] <= overflow;
          sl_charged_r[s]  <= consume;
          sl_barrier_r[s]  <= cfg_info.request || info.bcast;
          sl_cells_r[s]    <= '0;
          sl_pending_r[s]  <= WB_W'(resolve && keep_cell);
          sl_ended_r[s]    <= end_now || abandon;
          sl_len_err_r[s]  <= end_now && len_err;
          sl_abandon_r[s]  <= abandon;
        end else begin
          sl_pending_r[s] <= sl_pending_r[s]
                             + WB_W'(resolve && keep_cell && (slot_now == SLOT_W'(s)))
                             - WB_W'(app_gnt && (app_slot == SLOT_W'(s)));
          if (app_gnt && (app_slot == SLOT_W'(s))) begin
            sl_cells_r[s] <= sl_cells_r[s] + 1'b1;
          end
          if ((end_now || abandon) && (slot_now == SLOT_W'(s))) begin
            sl_ended_r[s]   <= 1'b1;
            sl_len_err_r[s] <= end_now && len_err;
            sl_abandon_r[s] <= abandon;
          end
          if (route_valid && (route_slot == SLOT_W'(s))) begin
            sl_routed_r[s] <= 1'b1;
          end
          if (late && (cur_slot_r == SLOT_W'(s))) begin
            sl_overflow_r[s] <= overflow;
            sl_charged_r[s]  <= consume;
          end
        end
      end
    end
  end

  assign slot_count_nxt = slot_count_r + SLOT_W'(parse) - SLOT_W'(take);
  assign barrier_nxt = (parse && (cfg_info.request || info.bcast)) || (barrier_r && !barrier_done);

  // Slot contents need no reset, they are read only once the slot is complete
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (parse && (alloc_ptr_r == SLOT_W'(s))) begin
        sl_info_r[s] <= info;
      end else if (late && (cur_slot_r == SLOT_W'(s))) begin
        sl_info_r[s].cls     <= info.cls;
        sl_info_r[s].credits <= info.credits;
      end
      if (route_valid && (route_slot == SLOT_W'(s))) begin
        sl_route_r[s] <= route;
      end
      if (app_gnt && app_first && (app_slot == SLOT_W'(s))) begin
        sl_cell0_r[s] <= i_pre_cell[0];
        sl_cell1_r[s] <= i_pre_cell[1];
        sl_cell2_r[s] <= i_pre_cell[2];
      end
    end
  end

  // ===========================================================================
  // Decision and output stage
  // ===========================================================================
  assign complete = (slot_count_r != '0) && sl_ended_r[free_ptr_r]
                    && (sl_pending_r[free_ptr_r] == '0) && sl_routed_r[free_ptr_r];

  csw_ingress_decide #(
    .PORT_ID(PORT_ID)
  ) u_decide (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_parse        (parse),
    .i_cfg_info     (cfg_info),
    .i_complete     (complete),
    .i_head         (sl_info_r[free_ptr_r]),
    .i_head_route   (sl_route_r[free_ptr_r]),
    .i_head_cells   (sl_cells_r[free_ptr_r]),
    .i_head_up      (sl_up_r[free_ptr_r]),
    .i_head_abandon (sl_abandon_r[free_ptr_r]),
    .i_head_overflow(sl_overflow_r[free_ptr_r]),
    .i_head_len_err (sl_len_err_r[free_ptr_r]),
    .i_head_charged (sl_charged_r[free_ptr_r]),
    .i_head_barrier (sl_barrier_r[free_ptr_r]),
    .i_head_cell0   (sl_cell0_r[free_ptr_r]),
    .i_head_cell1   (sl_cell1_r[free_ptr_r]),
    .i_head_cell2   (sl_cell2_r[free_ptr_r]),
    .o_take         (take),
    .o_is_copy      (is_copy),
    .o_is_drop      (is_drop),
    .i_bc_mask      (bc_mask),
    .i_bc_rest      (bc_rest),
    .i_bc_repl      (bc_repl),
    .i_bc_repl_cells(bc_repl_cells),
    .i_bc_first_port(bc_first_port),
    .i_bc_next_port (bc_next_port),
    .i_bc_cell0     (bc_cell0),
    .i_bc_cell1     (bc_cell1),
    .o_advance      (advance),
    .o_rw_req       (rw_req),
    .o_rw_cell      (rw_cell),
    .o_rw_data      (ur_hdr),
    .i_rw_gnt       (rw_gnt),
    .o_valid        (out_valid),
    .o_more         (more),
    .o_barrier_done (barrier_done),
    .o_out_up       (out_up),
    .o_ret_valid    (o_ret_valid),
    .o_ret_cls      (o_ret_cls),
    .o_ret_data     (o_ret_data),
    .i_ret_ready    (i_ret_ready),
    .o_disc_valid   (o_disc_valid),
    .o_disc_cell0   (o_disc_cell0),
    .o_disc_cell1   (o_disc_cell1),
    .o_disc_cells   (o_disc_cells),
    .i_disc_ready   (i_disc_ready),
    .o_enq_valid    (o_enq_valid),
    .i_enq_ready    (i_enq_ready),
    .o_enq_port     (o_enq_port),
    .o_enq_cls      (o_enq_cls),
    .o_enq_desc     (o_enq_desc),
    .o_cfg_valid    (o_cfg_valid),
    .i_cfg_ready    (i_cfg_ready),
    .o_cfg_req      (o_cfg_req),
    .o_evt          (o_evt),
    .o_svc_evt      (o_svc_evt)
  );

  // ===========================================================================
  // Broadcast copies, port 0 only
  // ===========================================================================
  // A broadcast header waits in the beat register until the replication
  // reserve has room for its extra copies. Its cell count is registered in
  // the first cycle and compared in the second, so every broadcast header
  // waits at least two cycles and the adders stay off the ready path. Only
  // one broadcast is between parse and decision, because it holds the
  // barrier, so one set of registers serves it.
  if (PORT_ID == 0) begin : g_bcast
    csw_ingress_bcast u_bcast (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rx_fire       (rx_fire),
      .i_rx_byte0      (i_rx_data[7:0]),
      .i_hold          (p1_hold),
      .i_beat          (p1_data_r[31:0]),
      .i_beat_up       (p1_up_r[NUM_PORTS-1:1]),
      .o_wait          (bc_wait),
      .o_wait_nxt      (bc_wait_nxt),
      .i_parse         (parse),
      .i_bcast         (info.bcast),
      .i_consume       (consume),
      .i_bad           (info.bad),
      .o_none          (bc_none),
      .o_cur           (bc_cur),
      .o_copies        (bc_copies),
      .i_take          (take),
      .i_head_bcast    (sl_info_r[free_ptr_r].bcast),
      .i_head_up       (sl_up_r[free_ptr_r][NUM_PORTS-1:1]),
      .i_head_cells    (sl_cells_r[free_ptr_r]),
      .i_head_dwords   (sl_info_r[free_ptr_r].dwords),
      .i_is_copy       (is_copy),
      .i_is_drop       (is_drop),
      .i_advance       (advance),
      .o_mask          (bc_mask),
      .o_rest          (bc_rest),
      .o_repl          (bc_repl),
      .o_repl_cells    (bc_repl_cells),
      .o_first_port    (bc_first_port),
      .o_next_port     (bc_next_port),
      .o_cell0         (bc_cell0),
      .o_cell1         (bc_cell1),
      .i_copy_first    (bc_first),
      .i_pre_up_cell   (i_pre_up_cell),
      .i_repl_ret_valid(i_repl_ret_valid),
      .i_repl_ret_cells(i_repl_ret_cells)
    );
  end else begin : g_no_bcast
    logic unused_bcast;
    assign unused_bcast  = ^{i_pre_up_cell, i_pre_up_valid, i_repl_ret_valid, i_repl_ret_cells,
                             bc_first, is_drop, is_copy, advance};
    assign bc_wait = 1'b0;
    assign bc_wait_nxt = 1'b0;
    assign bc_none = 1'b0;
    assign bc_cur = 1'b0;
    assign bc_copies = '0;
    assign bc_mask = '0;
    assign bc_cell0 = '0;
    assign bc_cell1 = '0;
    assign bc_rest = '0;
    assign bc_repl = 1'b0;
    assign bc_repl_cells = '0;
    assign bc_first_port = '0;
    assign bc_next_port = '0;
  end


  // ===========================================================================
  // Pipeline occupancy
  // ===========================================================================
  // Each slot keeps the link-up vector its header was received under, until
  // the decision. The output stage then names the one port it still enqueues
  // to. A TLP received whole counts its own port as up, because it belongs to
  // the old link.
  logic [NUM_PORTS-1:0] slots_up;
  logic [NUM_PORTS-1:0] hold_up;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sl_up_r <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (parse && (alloc_ptr_r == SLOT_W'(s))) begin
          sl_up_r[s] <= (p1_up_r & ~OWN_PORT) | (NUM_PORTS'(!cut) << PORT_ID);
        end else if (take && (free_ptr_r == SLOT_W'(s))) begin
          sl_up_r[s] <= '0;
        end
      end
    end
  end

  always_comb begin
    slots_up = '0;
    for (int s = 0; s < SLOTS; s++) begin
      slots_up = slots_up | sl_up_r[s];
    end
  end

  // A header waiting in the beat register has sampled its link state already
  assign hold_up    = (p1_valid_r && p1_sop_r) ? (p1_up_r & ~OWN_PORT) : '0;
  assign o_route_up = slots_up | out_up | hold_up;
  assign o_busy     = p1_valid_r || cur_open_r || (slot_count_r != '0) || out_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Stream contract from the link layer
  a_rx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !port_up)
    i_rx_valid && !o_rx_ready |=> i_rx_valid && $stable(
      i_rx_data
  ) && $stable(
      i_rx_dwen
  ) && $stable(
      i_rx_sop
  ) && $stable(
      i_rx_eop
  ));
  a_rx_dwen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rx_valid |-> (i_rx_dwen != '0) && ((i_rx_dwen & (i_rx_dwen + 1'b1)) == '0)
                   && (i_rx_eop || (&i_rx_dwen)));
  logic expect_sop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !port_up) begin
      expect_sop_r <= 1'b1;
    end else if (rx_fire) begin
      expect_sop_r <= i_rx_eop;
    end
  end

  a_rx_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_fire |-> i_rx_sop == expect_sop_r);

  // Own handshakes
  a_rx_ready_down :
  assert property (@(posedge i_clk) !i_rst_n || !port_up |-> !o_rx_ready);
  a_rx_no_stall_fire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_fire |-> !p1_valid_r || p1_go);
  a_enq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_enq_valid && !i_enq_ready |=> o_enq_valid && $stable(
      o_enq_desc
  ) && $stable(
      o_enq_port
  ) && $stable(
      o_enq_cls
  ));
  a_cfg_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cfg_valid && !i_cfg_ready |=> o_cfg_valid && $stable(
      o_cfg_req
  ));
  a_ret_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ret_valid && !i_ret_ready |=> o_ret_valid && $stable(
      {o_ret_cls, o_ret_data}
  ));
  a_disc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_disc_valid && !i_disc_ready |=> o_disc_valid && $stable(
      o_disc_cell0
  ) && $stable(
      o_disc_cell1
  ) && $stable(
      o_disc_cells
  ));
  a_wr_not_after_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> sl_pending_r[free_ptr_r] == '0);
  a_cells_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> sl_cells_r[free_ptr_r] <= CELL_CNT_W'(MAX_CELLS));
  a_cells_implied :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    resolve && keep_cell |-> cell_idx < CELL_CNT_W'(MAX_CELLS));
  a_overflow_no_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && sl_overflow_r[free_ptr_r] |-> sl_cells_r[free_ptr_r] == '0);
  a_credit_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    consume |-> ((i_cl_hdr[info.cls] - sel_cr_hdr) >= 8'd1) && (DCRED_W'(info.credits) <= avail_data));
  // A later beat of a prefixed TLP is searched only while it holds the decoder
  a_late_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_go && p1_late |-> i_dec_gnt);
  a_no_alloc_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) parse |-> slot_count_r < SLOT_W'(SLOTS));
  a_evt_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_evt));
  a_one_resolve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(resolve && drop_half));
  a_route_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    route_valid |-> !sl_routed_r[route_slot]);
  a_route_up_enq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_enq_valid |-> o_route_up[o_enq_port]);
  a_busy_enq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_enq_valid || o_disc_valid || o_ret_valid || o_cfg_valid) |-> o_busy);
  // A header waiting for the decoder is still part of the pipeline
  a_waiting_header_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p1_valid_r && p1_sop_r |-> o_busy && ((o_route_up & hold_up) == hold_up));
  a_one_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    parse && info.bcast |-> !barrier_r && !(out_valid && more));
  if (PORT_ID != 0) begin : g_no_cfg_check
    a_no_barrier :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !barrier_r);
  end
`endif

endmodule
