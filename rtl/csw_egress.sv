// =============================================================================
// csw_egress.sv : class arbitration, credit check, cell reading and TX stream
// =============================================================================

module csw_egress
  import csw_pkg::*;
#(
  parameter int PORT_ID = 0,
  parameter int BEAT_DW = UP_DW
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // Own list heads
  input  logic [NUM_CLS-1:0]                     i_head_valid,
  input  logic [NUM_CLS-1:0]                     i_head_eligible,
  input  desc_t [NUM_CLS-1:0]                    i_head_desc,
  output logic [NUM_CLS-1:0]                     o_deq,

  // Partner credits
  input  logic [NUM_CLS-1:0]                     i_tx_hdr_inf,
  input  logic [NUM_CLS-1:0][HCRED_W-1:0]        i_tx_hdr_avail,
  input  logic [NUM_CLS-1:0]                     i_tx_data_inf,
  input  logic [NUM_CLS-1:0][DCRED_W-1:0]        i_tx_data_avail,
  output logic                                   o_tx_cons_valid,
  output logic [1:0]                             o_tx_cons_cls,
  output logic [TLP_DCRED_W-1:0]                 o_tx_cons_data,

  // Cell reader
  output logic                                   o_rd_req,
  output rd_op_e                                 o_rd_op,
  output logic [CELL_W-1:0]                      o_rd_cell,
  input  logic                                   i_rd_gnt,
  input  logic                                   i_rd_valid,
  input  logic [CELL_BITS-1:0]                   i_rd_data,
  input  link_t                                  i_rd_link,

  // Credit return to the source
  output logic                                   o_ret_valid,
  output logic [SRC_W-1:0]                       o_ret_src,
  output logic [1:0]                             o_ret_cls,
  output logic [TLP_DCRED_W-1:0]                 o_ret_data,
  input  logic                                   i_ret_ready,

  // TX stream
  input  logic                                   i_link_up,
  output logic                                   o_tx_valid,
  input  logic                                   i_tx_ready,
  output logic [BEAT_DW*32-1:0]                  o_tx_data,
  output logic [BEAT_DW-1:0]                     o_tx_dwen,
  output logic                                   o_tx_sop,
  output logic                                   o_tx_eop
);

  // ===========================================================================
  // Sizes and weights
  // ===========================================================================
  localparam bit WIDE       = (BEAT_DW == CELL_DW);

  // Upstream reads one cell per cycle with RD_LAT reads in flight and one cell
  // on the stream, so it needs one more slot than a half-rate downstream port.
  localparam int BUF_CELLS  = WIDE ? 4 : 3;
  localparam int BUF_CNT_W  = $clog2(BUF_CELLS + 1);
  localparam int TLP_SLOTS  = 4;
  localparam int TLP_CNT_W  = $clog2(TLP_SLOTS + 1);
  localparam int DWC_W      = 4;
  localparam int CELL_ENT_W = CELL_BITS + 2 + DWC_W;
  localparam int TLP_ENT_W  = CELL_W + SRC_W + 2 + TLP_DCRED_W;
  localparam int HEAD_SLOTS = 2;
  localparam int HEAD_CNT_W = $clog2(HEAD_SLOTS + 1);

  if ((PORT_ID == 0) != WIDE) begin : g_bad_width
    $error("csw_egress: port 0 takes full cells per beat, ports 1 to 4 half cells");
  end

  localparam logic [1:0] WEIGHT_P   = 2'd2;
  localparam logic [1:0] WEIGHT_NP  = 2'd1;
  localparam logic [1:0] WEIGHT_CPL = 2'd2;

  localparam logic [DWC_W-1:0] FULL_CELL = DWC_W'(CELL_DW);

  function automatic logic [1:0] class_weight(input logic [1:0] cls);
    case (cls)
      CLS_P:   return WEIGHT_P;
      CLS_NP:  return WEIGHT_NP;
      default: return WEIGHT_CPL;
    endcase
  endfunction

  function automatic logic [1:0] class_after(input logic [1:0] cls);
    return (cls == 2'(NUM_CLS - 1)) ? 2'd0 : cls + 2'd1;
  endfunction

  // Enables for the first n dwords
  function automatic logic [CELL_DW-1:0] dword_mask(input logic [DWC_W-1:0] n);
    logic [CELL_DW-1:0] mask;
    for (int d = 0; d < CELL_DW; d++) begin
      mask[d] = (DWC_W'(d) < n);
    end
    return mask;
  endfunction

  // ===========================================================================
  // Credit check and class arbitration
  // ===========================================================================
  logic [NUM_CLS-1:0] hdr_ok;
  logic [NUM_CLS-1:0] data_ok;
  logic [NUM_CLS-1:0] cls_ready;
  logic               launch_room;
  logic               launch;
  logic [1:0]         launch_cls;
  desc_t              launch_desc;

  logic [1:0]         rr_ptr_r;
  logic [1:0]         rr_used_r;
  logic [1:0]         rr_ptr_nxt;
  logic [1:0]         rr_used_nxt;

  logic               pend_valid_r;
  logic               tlp_room;
  logic               head_room;

  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      hdr_ok[c]    = i_tx_hdr_inf[c] || (i_tx_hdr_avail[c] != '0);
      data_ok[c]   = i_tx_data_inf[c] ||
                     (i_tx_data_avail[c] >= DCRED_W'(i_head_desc[c].tx_data));
      cls_ready[c] = i_head_valid[c] && i_head_eligible[c] && hdr_ok[c] && data_ok[c];
    end
  end

  // A launch waits for a free pending slot, TLP slot and head-free slot, all
  // registered, so the read grant never reaches o_deq in the same cycle.
  assign launch_room = i_link_up && !pend_valid_r && tlp_room && head_room;
  assign launch      = launch_room && (cls_ready != '0);

  // Rotating priority from the class holding the turn
  always_comb begin
    logic [1:0] cls;
    logic       found;
    launch_cls = rr_ptr_r;
    found      = 1'b0;
    cls        = rr_ptr_r;
    for (int k = 0; k < NUM_CLS; k++) begin
      if (!found && cls_ready[cls]) begin
        launch_cls = cls;
        found      = 1'b1;
      end
      cls = class_after(cls);
    end
  end

  assign launch_desc = i_head_desc[launch_cls];

  // Weighted turn, a class keeps the turn until it has used its weight
  always_comb begin
    logic [1:0] used;
    used        = ((launch_cls == rr_ptr_r) ? rr_used_r : 2'd0) + 2'd1;
    rr_ptr_nxt  = rr_ptr_r;
    rr_used_nxt = rr_used_r;
    if (launch) begin
      if (used >= class_weight(launch_cls)) begin
        rr_ptr_nxt  = class_after(launch_cls);
        rr_used_nxt = '0;
      end else begin
        rr_ptr_nxt  = launch_cls;
        rr_used_nxt = used;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_ptr_r  <= CLS_P;
      rr_used_r <= '0;
    end else begin
      rr_ptr_r  <= rr_ptr_nxt;
      rr_used_r <= rr_used_nxt;
    end
  end

  // Launch outputs
  always_comb begin
    o_deq = '0;
    o_deq[launch_cls] = launch;
  end

  assign o_tx_cons_valid = launch;
  assign o_tx_cons_cls   = launch_cls;
  assign o_tx_cons_data  = launch_desc.tx_data;

  // ===========================================================================
  // Launched TLPs, pending slot and chain reader
  // ===========================================================================
  logic [CELL_CNT_W-1:0]       launch_cells;
  logic [DWC_W-1:0]            launch_dw_last;

  logic [CELL_W-1:0]           pend_cell0_r;
  logic [CELL_W-1:0]           pend_cell1_r;
  logic [CELL_CNT_W-1:0]       pend_cells_r;
  logic [DWC_W-1:0]            pend_dw_last_r;

  logic [CELL_CNT_W-1:0]       rd_left_r;
  logic                        rd_first_r;
  logic [DWC_W-1:0]            rd_dw_last_r;
  logic [1:0][CELL_W-1:0]      addr_q_r;
  logic [1:0]                  addr_cnt_r;

  logic [RD_LAT-1:0]              tag_valid_r;
  logic [RD_LAT-1:0]              tag_first_r;
  logic [RD_LAT-1:0]              tag_last_r;
  logic [RD_LAT-1:0]              tag_want_r;
  logic [RD_LAT-1:0][DWC_W-1:0]   tag_dwc_r;

  logic                        reader_free;
  logic                        load_pend;
  logic                        load_launch;
  logic                        load;
  logic [CELL_W-1:0]           load_cell0;
  logic [CELL_W-1:0]           load_cell1;
  logic [CELL_CNT_W-1:0]       load_cells;
  logic [DWC_W-1:0]            load_dw_last;

  logic                        link_next;
  logic                        rd_room;
  logic                        rd_want;
  logic                        rd_take;
  logic                        head_free_req;
  logic [CELL_W-1:0]           head_free_cell;
  logic                        addr_pop;
  logic                        addr_push;
  logic [BUF_CNT_W-1:0]        buf_count;
  logic [BUF_CNT_W-1:0]        inflight;

  // Cells and length of the last cell
  assign launch_cells   = CELL_CNT_W'((9'(launch_desc.dwords) + 9'd7) >> 3);
  assign launch_dw_last = (launch_desc.dwords[2:0] == '0) ? FULL_CELL
                                                          : DWC_W'(launch_desc.dwords[2:0]);

  // Reader loading, from the pending slot first
  assign reader_free = (rd_left_r == '0) || ((rd_left_r == CELL_CNT_W'(1)) && rd_take);
  assign load_pend   = reader_free && pend_valid_r;
  assign load_launch = reader_free && !pend_valid_r && launch;
  assign load        = load_pend || load_launch;

  assign load_cell0   = pend_valid_r ? pend_cell0_r   : launch_desc.cell0;
  assign load_cell1   = pend_valid_r ? pend_cell1_r   : launch_desc.cell1;
  assign load_cells   = pend_valid_r ? pend_cells_r   : launch_cells;
  assign load_dw_last = pend_valid_r ? pend_dw_last_r : launch_dw_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else if (load_pend) begin
      pend_valid_r <= 1'b0;
    end else if (launch && !load_launch) begin
      pend_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (launch && !load_launch) begin
      pend_cell0_r   <= launch_desc.cell0;
      pend_cell1_r   <= launch_desc.cell1;
      pend_cells_r   <= launch_cells;
      pend_dw_last_r <= launch_dw_last;
    end
  end

  // Read request, from the address queue or straight from a returning link.
  // The bypass keeps one read per cycle along a chain, because cell k+2 is
  // named by the link of cell k, which arrives RD_LAT cycles after its grant.
  assign link_next = tag_valid_r[RD_LAT-1] && tag_want_r[RD_LAT-1];

  always_comb begin
    inflight = '0;
    for (int s = 0; s < RD_LAT; s++) begin
      inflight = inflight + BUF_CNT_W'(tag_valid_r[s]);
    end
  end

  assign rd_room   = (buf_count + inflight) < BUF_CNT_W'(BUF_CELLS);
  assign rd_want   = rd_room && ((addr_cnt_r != '0) || link_next);
  assign rd_take   = rd_want && !head_free_req && i_rd_gnt;

  // One request port, a waiting head free goes first
  always_comb begin
    o_rd_req  = head_free_req || rd_want;
    o_rd_op   = RD_READ_FREE;
    o_rd_cell = (addr_cnt_r != '0) ? addr_q_r[0] : i_rd_link.next1;
    if (head_free_req) begin
      o_rd_op   = RD_FREE;
      o_rd_cell = head_free_cell;
    end else if (rd_first_r) begin
      o_rd_op   = RD_READ;
    end
  end

  assign addr_pop  = rd_take && (addr_cnt_r != '0);
  assign addr_push = link_next && !(rd_take && (addr_cnt_r == '0));

  // Address queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_cnt_r <= '0;
    end else if (load) begin
      addr_cnt_r <= (load_cells == CELL_CNT_W'(1)) ? 2'd1 : 2'd2;
    end else begin
      addr_cnt_r <= addr_cnt_r - 2'(addr_pop) + 2'(addr_push);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      addr_q_r[0] <= load_cell0;
      addr_q_r[1] <= load_cell1;
    end else begin
      if (addr_pop) begin
        addr_q_r[0] <= addr_q_r[1];
      end
      if (addr_push) begin
        addr_q_r[addr_cnt_r - 2'(addr_pop)] <= i_rd_link.next1;
      end
    end
  end

  // Reader position
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_left_r <= '0;
    end else if (load) begin
      rd_left_r <= load_cells;
    end else if (rd_take) begin
      rd_left_r <= rd_left_r - CELL_CNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      rd_first_r   <= 1'b1;
      rd_dw_last_r <= load_dw_last;
    end else if (rd_take) begin
      rd_first_r   <= 1'b0;
    end
  end

  // Tags of reads in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[RD_LAT-2:0], rd_take};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = RD_LAT - 1; s > 0; s--) begin
      tag_first_r[s] <= tag_first_r[s-1];
      tag_last_r[s]  <= tag_last_r[s-1];
      tag_want_r[s]  <= tag_want_r[s-1];
      tag_dwc_r[s]   <= tag_dwc_r[s-1];
    end
    tag_first_r[0] <= rd_first_r;
    tag_last_r[0]  <= (rd_left_r == CELL_CNT_W'(1));
    tag_want_r[0]  <= rd_take && (rd_left_r >= CELL_CNT_W'(3));
    tag_dwc_r[0]   <= (rd_left_r == CELL_CNT_W'(1)) ? rd_dw_last_r : FULL_CELL;
  end

  // ===========================================================================
  // Prefetch buffer and TLP slots
  // ===========================================================================
  logic                      cap_valid;
  logic [CELL_ENT_W-1:0]     cap_entry;
  logic                      buf_valid;
  logic                      buf_pop;
  logic [CELL_ENT_W-1:0]     buf_entry;
  logic                      buf_ready_unused;
  logic [CELL_BITS-1:0]      head_data;
  logic                      head_first;
  logic                      head_last;
  logic [DWC_W-1:0]          head_dwc;

  logic [TLP_ENT_W-1:0]      tlp_push_entry;
  logic                      tlp_valid;
  logic                      tlp_pop;
  logic [TLP_ENT_W-1:0]      tlp_entry;
  logic [TLP_CNT_W-1:0]      tlp_count;

  assign cap_valid = tag_valid_r[RD_LAT-1];
  assign cap_entry = {i_rd_data,
                      tag_first_r[RD_LAT-1],
                      tag_last_r[RD_LAT-1],
                      tag_dwc_r[RD_LAT-1]};

  csw_fifo #(
    .WIDTH (CELL_ENT_W),
    .DEPTH (BUF_CELLS)
  ) u_cell_buf (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (cap_valid),
    .o_ready (buf_ready_unused),
    .i_data  (cap_entry),
    .o_valid (buf_valid),
    .i_ready (buf_pop),
    .o_data  (buf_entry),
    .o_count (buf_count)
  );

  assign {head_data, head_first, head_last, head_dwc} = buf_entry;

  assign tlp_push_entry = {launch_desc.cell0,
                           launch_desc.ret_src,
                           launch_desc.ret_cls,
                           launch_desc.ret_data};

  csw_fifo #(
    .WIDTH (TLP_ENT_W),
    .DEPTH (TLP_SLOTS)
  ) u_tlp_slots (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (launch),
    .o_ready (tlp_room),
    .i_data  (tlp_push_entry),
    .o_valid (tlp_valid),
    .i_ready (tlp_pop),
    .o_data  (tlp_entry),
    .o_count (tlp_count)
  );

  // ===========================================================================
  // TX stream
  // ===========================================================================
  logic                   drop_now;
  logic [TLP_CNT_W-1:0]   drop_cnt_r;
  logic                   beat_ready;
  logic                   beat_hold;
  logic                   beat_take;
  logic                   beat_eop;
  logic                   cell_done;
  logic                   head_full;

  // Every TLP launched before a link-down is discarded whole, because its
  // credits were taken from the old partner and part of it may already have
  // gone out. Beats are drained with tx_valid low.
  assign drop_now  = !i_link_up || (drop_cnt_r != '0);

  // TLPs already launched can end while the head-free slots are full, so an
  // end beat is held back until a slot drains. The slots fill only on this
  // port's own end beats, so a beat already presented is never withdrawn.
  assign beat_hold  = beat_eop && head_full;
  assign beat_ready = buf_valid && !beat_hold;
  assign beat_take  = beat_ready && (drop_now || i_tx_ready);
  assign buf_pop    = beat_take && cell_done;
  assign tlp_pop    = beat_take && beat_eop;

  assign o_tx_valid = beat_ready && !drop_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_cnt_r <= '0;
    end else if (!i_link_up) begin
      drop_cnt_r <= tlp_count - TLP_CNT_W'(tlp_pop);
    end else if (tlp_pop && (drop_cnt_r != '0)) begin
      drop_cnt_r <= drop_cnt_r - TLP_CNT_W'(1);
    end
  end

  if (WIDE) begin : g_wide
    assign cell_done = 1'b1;
    assign beat_eop  = head_last;
    assign o_tx_data = head_data;
    assign o_tx_dwen = dword_mask(head_dwc);
    assign o_tx_sop  = head_first;
    assign o_tx_eop  = head_last;
  end else begin : g_narrow
    localparam int HALF_BITS = CELL_BITS / 2;
    localparam logic [DWC_W-1:0] HALF_DW = DWC_W'(CELL_DW / 2);

    logic              upper_r;
    logic              short_cell;
    logic [DWC_W-1:0]  beat_dwc;
    logic [CELL_DW-1:0] beat_mask;

    // A last cell of at most four dwords goes out in one beat
    assign short_cell = (head_dwc <= HALF_DW);
    assign cell_done  = upper_r || short_cell;
    assign beat_eop   = head_last && cell_done;
    assign beat_dwc   = upper_r ? (head_dwc - HALF_DW)
                                : (short_cell ? head_dwc : HALF_DW);
    assign beat_mask  = dword_mask(beat_dwc);

    assign o_tx_data = upper_r ? head_data[CELL_BITS-1:HALF_BITS] : head_data[HALF_BITS-1:0];
    assign o_tx_dwen = beat_mask[BEAT_DW-1:0];
    assign o_tx_sop  = head_first && !upper_r;
    assign o_tx_eop  = beat_eop;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        upper_r <= 1'b0;
      end else if (beat_take) begin
        upper_r <= !cell_done;
      end
    end

    // verilator lint_off UNUSEDSIGNAL
    // Enables above the beat width are always clear on a narrow port
    logic [CELL_DW-BEAT_DW-1:0] mask_unused;
    assign mask_unused = beat_mask[CELL_DW-1:BEAT_DW];
    // verilator lint_on UNUSEDSIGNAL
  end

  // ===========================================================================
  // Head free and credit return
  // ===========================================================================
  // The head cell stays owned until the end beat is accepted. Its free then
  // waits here for a grant, and the credits go back only once it is granted.
  logic                   head_valid;
  logic [TLP_ENT_W-1:0]   head_entry;
  logic                   head_take;
  logic [HEAD_CNT_W-1:0]  head_count;
  logic [SRC_W-1:0]       head_ret_src;
  logic [1:0]             head_ret_cls;
  logic [TLP_DCRED_W-1:0] head_ret_data;

  logic                   ret_valid_r;
  logic [SRC_W-1:0]       ret_src_r;
  logic [1:0]             ret_cls_r;
  logic [TLP_DCRED_W-1:0] ret_data_r;

  csw_fifo #(
    .WIDTH (TLP_ENT_W),
    .DEPTH (HEAD_SLOTS)
  ) u_head_free (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (tlp_pop),
    .o_ready (head_room),
    .i_data  (tlp_entry),
    .o_valid (head_valid),
    .i_ready (head_take),
    .o_data  (head_entry),
    .o_count (head_count)
  );

  assign {head_free_cell, head_ret_src, head_ret_cls, head_ret_data} = head_entry;

  // A return not yet taken by csw_fc holds the next head free back
  assign head_free_req = head_valid && (!ret_valid_r || i_ret_ready);
  assign head_take     = head_free_req && i_rd_gnt;
  assign head_full     = !head_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= head_take || (ret_valid_r && !i_ret_ready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_take) begin
      ret_src_r  <= head_ret_src;
      ret_cls_r  <= head_ret_cls;
      ret_data_r <= head_ret_data;
    end
  end

  assign o_ret_valid = ret_valid_r;
  assign o_ret_src   = ret_src_r;
  assign o_ret_cls   = ret_cls_r;
  assign o_ret_data  = ret_data_r;

  // verilator lint_off UNUSEDSIGNAL
  // Ordering fields are used by the queue, and the link's own length fields
  // are only checked by assertions
  logic unused_inputs;
  assign unused_inputs = ^{i_head_desc, launch_desc, i_rd_link, i_rd_valid, buf_ready_unused,
                           tlp_valid, head_count};
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [NUM_CLS-1:0] chk_hdr_ok;
  logic [NUM_CLS-1:0] chk_data_ok;
  logic               in_tlp_r;
  logic [CELL_W-1:0]  heads_q[$];

  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      chk_hdr_ok[c]  = i_tx_hdr_inf[c] || (i_tx_hdr_avail[c] >= HCRED_W'(1));
      chk_data_ok[c] = i_tx_data_inf[c] ||
                       (32'(i_tx_data_avail[c]) >= 32'(i_head_desc[c].tx_data));
    end
  end

  // Launches and credits
  a_deq_valid_head : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_deq & ~i_head_valid) == '0);
  a_deq_eligible : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_deq & ~i_head_eligible) == '0);
  a_deq_onehot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(o_deq));
  a_cons_with_deq : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_cons_valid == (o_deq != '0));
  a_launch_credits : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_cons_valid |-> chk_hdr_ok[o_tx_cons_cls] && chk_data_ok[o_tx_cons_cls]);
  a_launch_link_up : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_cons_valid |-> i_link_up);
  a_desc_dwords : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    launch |-> (launch_desc.dwords != '0) && (launch_cells <= CELL_CNT_W'(MAX_CELLS)));

  // Chain reader
  a_rd_gnt_req : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_gnt |-> o_rd_req);
  a_rd_valid_tag : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid == tag_valid_r[RD_LAT-1]);
  a_rd_within_tlp : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_want |-> (rd_left_r != '0));
  a_addr_q_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    addr_cnt_r <= 2'd2);
  a_load_empty_q : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> !addr_push && (addr_cnt_r == 2'(addr_pop)));
  a_buf_no_overflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cap_valid |-> buf_ready_unused);
  a_link_last : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cap_valid |-> (i_rd_link.last == tag_last_r[RD_LAT-1]));
  a_link_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cap_valid |-> (i_rd_link.dw_count == tag_dwc_r[RD_LAT-1]));

  // TX stream rules
  a_tx_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_valid && !i_tx_ready |=> !i_link_up ||
      (o_tx_valid && $stable(o_tx_data) && $stable(o_tx_dwen) &&
       $stable(o_tx_sop) && $stable(o_tx_eop)));
  a_tx_link_down : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_link_up |-> !o_tx_valid);
  a_tx_dwen : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_valid |-> (o_tx_dwen[0] && ((o_tx_dwen & (o_tx_dwen + 1'b1)) == '0) &&
                    (o_tx_eop || (&o_tx_dwen))));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      in_tlp_r <= 1'b0;
    end else if (o_tx_valid && i_tx_ready) begin
      in_tlp_r <= !o_tx_eop;
    end
  end

  a_sop_pairing : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_valid && i_tx_ready |-> (o_tx_sop == !in_tlp_r));

  // Head cells freed once each, in launch order, never by a body read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      heads_q.delete();
    end else begin
      if (o_rd_req && i_rd_gnt && o_rd_op == RD_FREE) begin
        a_head_free_once : assert (heads_q.size() != 0 && heads_q[0] == o_rd_cell);
        if (heads_q.size() != 0) begin
          void'(heads_q.pop_front());
        end
      end
      if (o_rd_req && i_rd_gnt && o_rd_op == RD_READ_FREE) begin
        foreach (heads_q[i]) begin
          a_body_not_head : assert (heads_q[i] != o_rd_cell);
        end
      end
      if (launch) begin
        heads_q.push_back(launch_desc.cell0);
      end
    end
  end

  // Read operations and head-free slots
  a_ret_after_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ret_valid == $past(head_take || (o_ret_valid && !i_ret_ready)));
  a_ret_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ret_valid && !i_ret_ready |=> o_ret_valid && $stable({o_ret_src, o_ret_cls, o_ret_data}));
  a_head_read_op : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req && !head_free_req |-> (o_rd_op == RD_READ) == rd_first_r);
  a_head_free_first : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_free_req |-> o_rd_req && o_rd_op == RD_FREE);
  a_head_slot_push : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tlp_pop |-> head_room);
  a_head_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_free_req && !i_rd_gnt |=> head_free_req && $stable(head_free_cell));
`endif

endmodule
