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
  output logic                                   o_tx_eop,

  // Link-down flush
  input  logic                                   i_flush,
  output logic                                   o_idle,
  output logic                                   o_drop_valid,
  output logic [1:0]                             o_drop_cls,
  output logic                                   o_ur_valid,
  input  logic                                   i_ur_ready,
  output ur_req_t                                o_ur
);

  // ===========================================================================
  // Sizes and weights
  // ===========================================================================
  localparam bit WIDE       = (BEAT_DW == CELL_DW);
  localparam int BEAT_BITS  = BEAT_DW * 32;

  // Reads are paced by registered counts only, so a cell is held from its
  // grant until its first beat enters the output register, RD_LAT cycles at
  // the stream rate. Upstream then needs RD_LAT + 1 skid cells for one cell
  // per cycle. Downstream, RD_LAT cells and the upper-half register cover
  // the read loop with a grant wait.
  localparam int SKID_CELLS = WIDE ? RD_LAT + 1 : RD_LAT;
  localparam int SKID_PTR_W = $clog2(SKID_CELLS);
  localparam int SKID_CNT_W = $clog2(SKID_CELLS + 1);
  localparam int TLP_SLOTS  = WIDE ? 4 : 3;
  localparam int TLP_CNT_W  = $clog2(TLP_SLOTS + 1);
  localparam int TLP_PTR_W  = $clog2(TLP_SLOTS);
  localparam int DWC_W      = 4;

  // Port 0 is never flushed, because its link-down resets the core
  localparam bit FLUSH_EN   = !WIDE;

  if ((NUM_CLS != 3) || (CELL_DW != 8) || (DWC_W != 4)) begin : g_bad_class
    $error("csw_egress: class order and enables assume three classes, eight dwords");
  end

  if ((PORT_ID == 0) != WIDE) begin : g_bad_width
    $error("csw_egress: port 0 takes full cells per beat, ports 1 to 4 half cells");
  end

  localparam logic [1:0] WEIGHT_P   = 2'd2;
  localparam logic [1:0] WEIGHT_NP  = 2'd1;
  localparam logic [1:0] WEIGHT_CPL = 2'd2;

  if ((WEIGHT_P == 2'd0) || (WEIGHT_NP == 2'd0) || (WEIGHT_CPL == 2'd0) ||
      (WEIGHT_P > 2'd2) || (WEIGHT_NP > 2'd2) || (WEIGHT_CPL > 2'd2)) begin : g_bad_weight
    $error("csw_egress: class weights must be one or two");
  end

  localparam logic [DWC_W-1:0] FULL_CELL = DWC_W'(CELL_DW);

  function automatic logic [1:0] class_weight(input logic [1:0] cls);
    case (cls)
      CLS_P:   return WEIGHT_P;
      CLS_NP:  return WEIGHT_NP;
      default: return WEIGHT_CPL;
    endcase
  endfunction

  // Class order P, NP, CPL, then P again
  function automatic logic [1:0] class_after(input logic [1:0] cls);
    return {cls[0], !(cls[1] || cls[0])};
  endfunction

  // Available credits at least those needed. The highest differing bit
  // decides, written as a ripple of multiplexers because the adder form of
  // the compare is three times larger.
  function automatic logic credits_cover(input logic [TLP_DCRED_W-1:0] avail,
                                         input logic [TLP_DCRED_W-1:0] need);
    logic enough;
    enough = 1'b1;
    for (int b = 0; b < TLP_DCRED_W; b++) begin
      enough = (avail[b] ^ need[b]) ? avail[b] : enough;
    end
    return enough;
  endfunction

  // Enables for the first n dwords, n from 1 to 8
  function automatic logic [CELL_DW-1:0] dword_mask(input logic [DWC_W-1:0] n);
    logic [CELL_DW-1:0] mask;
    mask[0] = 1'b1;
    mask[1] = n[3] || n[2] || n[1];
    mask[2] = n[3] || n[2] || (n[1] && n[0]);
    mask[3] = n[3] || n[2];
    mask[4] = n[3] || (n[2] && (n[1] || n[0]));
    mask[5] = n[3] || (n[2] && n[1]);
    mask[6] = n[3] || (n[2] && n[1] && n[0]);
    mask[7] = n[3];
    return mask;
  endfunction

  // ===========================================================================
  // Link state
  // ===========================================================================
  // The launch decision sees link-up one cycle late, which keeps the input
  // off the dequeue path into the queue. A TLP launched in the cycle the link
  // falls is dropped with the others, and its consumption is not reported.
  // A flush counts as the link falling, because Link Disable starts it while
  // link-up is still high.
  logic flush;
  logic live_r;

  assign flush = FLUSH_EN && i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= i_link_up && !flush;
    end
  end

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
  logic               rr_again_r;
  logic [1:0]         rr_ptr_nxt;
  logic               rr_again_nxt;

  logic               pend_valid_r;
  logic               tlp_room;

  // A TLP needs at most 32 data credits, so only the low bits are compared
  always_comb begin
    for (int c = 0; c < NUM_CLS; c++) begin
      hdr_ok[c]    = i_tx_hdr_inf[c] || (i_tx_hdr_avail[c] != '0);
      data_ok[c]   = i_tx_data_inf[c] ||
                     (i_tx_data_avail[c][DCRED_W-1:TLP_DCRED_W] != '0) ||
                     credits_cover(i_tx_data_avail[c][TLP_DCRED_W-1:0], i_head_desc[c].tx_data);
      cls_ready[c] = i_head_valid[c] && i_head_eligible[c] && (flush || (hdr_ok[c] && data_ok[c]));
    end
  end

  // Launch room is all registered, so the read grant never reaches o_deq.
  // A flush launches without credits or link, and every such TLP is dropped.
  assign launch_room = (live_r || flush) && !pend_valid_r && tlp_room;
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

  assign launch_desc = (launch_cls == CLS_P)  ? i_head_desc[CLS_P]
                     : (launch_cls == CLS_NP) ? i_head_desc[CLS_NP]
                                              : i_head_desc[CLS_CPL];

  // Weighted turn, a class keeps the turn until it has used its weight.
  // Weights are one or two, so one flop tells whether the turn is half used.
  always_comb begin
    logic turn_done;
    turn_done    = ((launch_cls == rr_ptr_r) && rr_again_r) ||
                   (class_weight(launch_cls) == 2'd1);
    rr_ptr_nxt   = rr_ptr_r;
    rr_again_nxt = rr_again_r;
    if (launch) begin
      rr_ptr_nxt   = turn_done ? class_after(launch_cls) : launch_cls;
      rr_again_nxt = !turn_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_ptr_r   <= CLS_P;
      rr_again_r <= 1'b0;
    end else begin
      rr_ptr_r   <= rr_ptr_nxt;
      rr_again_r <= rr_again_nxt;
    end
  end

  // Launch outputs
  always_comb begin
    o_deq = '0;
    o_deq[launch_cls] = launch;
  end

  assign o_tx_cons_valid = launch && i_link_up && !flush;
  assign o_tx_cons_cls   = launch_cls;
  assign o_tx_cons_data  = launch_desc.tx_data;

  // ===========================================================================
  // Pending slot and chain reader
  // ===========================================================================
  logic [CELL_CNT_W-1:0]       launch_cells;

  logic [CELL_W-1:0]           pend_cell0_r;
  logic [CELL_W-1:0]           pend_cell1_r;
  logic [CELL_CNT_W-1:0]       pend_cells_r;

  logic [CELL_CNT_W-1:0]       rd_left_r;
  logic                        rd_first_r;
  logic [1:0][CELL_W-1:0]      addr_q_r;
  logic [1:0]                  addr_cnt_r;

  logic [RD_LAT-1:0]              tag_valid_r;
  logic [RD_LAT-1:0]              tag_want_r;

  logic                        reader_free;
  logic                        load_pend;
  logic                        load_launch;
  logic                        load;
  logic [CELL_W-1:0]           load_cell0;
  logic [CELL_W-1:0]           load_cell1;
  logic [CELL_CNT_W-1:0]       load_cells;

  logic                        link_next;
  logic [SKID_CNT_W-1:0]       slot_count_r;
  logic [SKID_CNT_W-1:0]       held;
  logic                        rd_room;
  logic                        rd_want;
  logic                        rd_take;
  logic                        head_free_req;
  logic [CELL_W-1:0]           head_free_cell;
  logic                        addr_pop;
  logic                        addr_push;
  logic                        addr_load0;
  logic                        addr_load1;

  // Whole cells plus one for a partial last cell
  assign launch_cells = CELL_CNT_W'(launch_desc.dwords[TLP_DW_W-1:3]) +
                        CELL_CNT_W'(launch_desc.dwords[2:0] != '0);

  // Reader loading, from the pending slot first
  assign reader_free = (rd_left_r == '0) || ((rd_left_r == CELL_CNT_W'(1)) && rd_take);
  assign load_pend   = reader_free && pend_valid_r;
  assign load_launch = reader_free && !pend_valid_r && launch;
  assign load        = load_pend || load_launch;

  assign load_cell0   = pend_valid_r ? pend_cell0_r   : launch_desc.cell0;
  assign load_cell1   = pend_valid_r ? pend_cell1_r   : launch_desc.cell1;
  assign load_cells   = pend_valid_r ? pend_cells_r   : launch_cells;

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
    end
  end

  // Cells granted and not yet in the output register, all from flops, so the
  // TX ready never reaches the read request.
  always_comb begin
    held = slot_count_r;
    for (int s = 0; s < RD_LAT; s++) begin
      held = held + SKID_CNT_W'(tag_valid_r[s]);
    end
  end

  // Read request, from the address queue or straight from a returning link.
  // The bypass keeps one read per cycle along a chain, because cell k+2 is
  // named by the link of cell k, which arrives RD_LAT cycles after its grant.
  assign link_next = tag_valid_r[RD_LAT-1] && tag_want_r[RD_LAT-1];
  assign rd_room   = (held < SKID_CNT_W'(SKID_CELLS));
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

  // Address queue, entry 0 is requested first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_cnt_r <= '0;
    end else if (load) begin
      addr_cnt_r <= (load_cells == CELL_CNT_W'(1)) ? 2'd1 : 2'd2;
    end else begin
      addr_cnt_r <= addr_cnt_r - 2'(addr_pop) + 2'(addr_push);
    end
  end

  assign addr_load0 = load || (addr_pop && ((addr_cnt_r == 2'd2) || addr_push)) ||
                      (addr_push && (addr_cnt_r == '0));
  assign addr_load1 = load || (addr_push && ((addr_cnt_r - 2'(addr_pop)) == 2'd1));

  always_ff @(posedge i_clk) begin
    if (addr_load0) begin
      addr_q_r[0] <= load ? load_cell0
                   : ((addr_cnt_r == 2'd2) ? addr_q_r[1] : i_rd_link.next1);
    end
    if (addr_load1) begin
      addr_q_r[1] <= load ? load_cell1 : i_rd_link.next1;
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
      rd_first_r <= 1'b1;
    end else if (rd_take) begin
      rd_first_r <= 1'b0;
    end
  end

  // Tags of reads in flight. The last flag and dword count of a cell come
  // with its link entry.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[RD_LAT-2:0], rd_take};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = RD_LAT - 1; s > 0; s--) begin
      tag_want_r[s]  <= tag_want_r[s-1];
    end
    tag_want_r[0]  <= rd_take && ((rd_left_r[CELL_CNT_W-1:2] != '0) || (&rd_left_r[1:0]));
  end

  // ===========================================================================
  // Skid cells and output register
  // ===========================================================================
  // A returning cell goes straight to the output register when nothing is
  // ahead of it and the register moves, and into a skid cell otherwise. The
  // output register moves on TX ready alone, which is the only place the
  // ready input reaches.
  logic                                  cap_valid;
  logic [CELL_BITS-1:0]                  slot_data_r [SKID_CELLS];
  logic                                  slot_last_r [SKID_CELLS];
  logic [DWC_W-1:0]                      slot_dwc_r [SKID_CELLS];
  logic [SKID_PTR_W-1:0]                 slot_wr_r;
  logic [SKID_PTR_W-1:0]                 slot_rd_r;
  logic                                  slot_push;
  logic                                  slot_pop;

  logic                                  from_slot;
  logic                                  upper_wait;
  logic                                  head_avail;
  logic                                  sop_next_r;
  logic                                  head_last;
  logic [DWC_W-1:0]                      head_dwc;
  logic [CELL_BITS-1:0]                  head_data;

  logic                                  cell_done;
  logic [BEAT_BITS-1:0]                  beat_data;
  logic [BEAT_DW-1:0]                    beat_dwen;
  logic                                  beat_sop;
  logic                                  beat_eop;

  logic                                  out_valid_r;
  logic                                  out_sop_r;
  logic                                  out_eop_r;
  logic [BEAT_BITS-1:0]                  out_data_r;
  logic [BEAT_DW-1:0]                    out_dwen_r;
  logic                                  keep_r;
  logic                                  tx_open;
  logic                                  out_block;
  logic                                  advance;
  logic                                  beat_load;
  logic                                  beat_take;
  logic                                  tlp_end;

  function automatic logic [SKID_PTR_W-1:0] slot_after(input logic [SKID_PTR_W-1:0] ptr);
    return (ptr == SKID_PTR_W'(SKID_CELLS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign cap_valid  = tag_valid_r[RD_LAT-1];
  assign from_slot  = (slot_count_r != '0);
  assign head_avail = upper_wait || from_slot || cap_valid;
  assign head_last  = from_slot ? slot_last_r[slot_rd_r]  : i_rd_link.last;
  assign head_dwc   = from_slot ? slot_dwc_r[slot_rd_r]   : i_rd_link.dw_count;
  assign head_data  = slot_data_r[slot_rd_r];

  // Beats of a cut TLP are thrown away while keep_r is low
  assign advance   = !out_valid_r || (!out_block && (i_tx_ready || !keep_r));
  assign beat_load = advance && head_avail;
  assign beat_take = out_valid_r && !out_block && (i_tx_ready || !keep_r);
  assign tlp_end   = beat_take && out_eop_r;
  assign slot_pop  = advance && from_slot && cell_done;
  assign slot_push = cap_valid && !(advance && !from_slot && cell_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_wr_r    <= '0;
      slot_rd_r    <= '0;
      slot_count_r <= '0;
    end else begin
      if (slot_push) begin
        slot_wr_r <= slot_after(slot_wr_r);
      end
      if (slot_pop) begin
        slot_rd_r <= slot_after(slot_rd_r);
      end
      slot_count_r <= slot_count_r + SKID_CNT_W'(slot_push) - SKID_CNT_W'(slot_pop);
    end
  end

  for (genvar k = 0; k < SKID_CELLS; k++) begin : g_slot
    always_ff @(posedge i_clk) begin
      if (slot_push && (slot_wr_r == SKID_PTR_W'(k))) begin
        slot_data_r[k]  <= i_rd_data;
        slot_last_r[k]  <= i_rd_link.last;
        slot_dwc_r[k]   <= i_rd_link.dw_count;
      end
    end
  end

  if (WIDE) begin : g_wide
    assign cell_done  = 1'b1;
    assign upper_wait = 1'b0;
    assign beat_data  = from_slot ? head_data : i_rd_data;
    assign beat_dwen  = dword_mask(head_dwc);
    assign beat_sop   = sop_next_r;
    assign beat_eop   = head_last;
  end else begin : g_narrow
    localparam int HALF_BITS = CELL_BITS / 2;
    localparam int HALF_DW   = CELL_DW / 2;

    logic                 upper_r;
    logic [HALF_BITS-1:0] upper_data_r;
    logic                 upper_last_r;
    logic [BEAT_DW-1:0]   upper_dwen_r;
    logic                 short_cell;
    logic [CELL_DW-1:0]   cell_mask;
    logic [HALF_BITS-1:0] head_lower;
    logic [HALF_BITS-1:0] head_upper;

    // The upper half moves to its own register when the lower half is sent,
    // which frees the skid cell one beat earlier. A last cell of at most four
    // dwords goes out in one beat.
    assign head_lower = from_slot ? head_data[HALF_BITS-1:0] : i_rd_data[HALF_BITS-1:0];
    assign head_upper = from_slot ? head_data[CELL_BITS-1:HALF_BITS] : i_rd_data[CELL_BITS-1:HALF_BITS];
    assign cell_mask  = dword_mask(head_dwc);
    assign short_cell = !cell_mask[HALF_DW];
    assign cell_done  = !upper_r;
    assign upper_wait = upper_r;
    assign beat_eop   = upper_r ? upper_last_r : (head_last && short_cell);
    assign beat_dwen  = upper_r ? upper_dwen_r : cell_mask[BEAT_DW-1:0];
    assign beat_sop   = sop_next_r;
    assign beat_data  = upper_r ? upper_data_r : head_lower;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        upper_r <= 1'b0;
      end else if (beat_load) begin
        upper_r <= !upper_r && !short_cell;
      end
    end

    always_ff @(posedge i_clk) begin
      if (beat_load && !upper_r) begin
        upper_data_r <= head_upper;
        upper_last_r <= head_last;
        upper_dwen_r <= cell_mask[CELL_DW-1:BEAT_DW];
      end
    end

`ifndef SYNTHESIS
    a_upper_behind_lower : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upper_r |-> out_valid_r && !out_eop_r);
`endif
  end

  // Beats leave in TLP order, dropped ones included, so a start follows an end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sop_next_r <= 1'b1;
    end else if (beat_load) begin
      sop_next_r <= beat_eop;
    end
  end

  // Output register, data loaded only with a beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_sop_r   <= 1'b0;
      out_eop_r   <= 1'b0;
    end else if (advance) begin
      out_valid_r <= head_avail;
      out_sop_r   <= beat_sop;
      out_eop_r   <= beat_eop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_load) begin
      out_data_r <= beat_data;
      out_dwen_r <= beat_dwen;
    end
  end

  // ===========================================================================
  // TLP slots, link-down drop and head free
  // ===========================================================================
  // A TLP holds its slot from launch until its head cell is freed or handed
  // over. Slots end and leave in launch order, so the end pointer names the
  // TLP whose beats are in the output register, and the read pointer the
  // next head to serve.
  logic [CELL_W-1:0]      tlp_cell_r     [TLP_SLOTS];
  logic [SRC_W-1:0]       tlp_ret_src_r  [TLP_SLOTS];
  logic [1:0]             tlp_ret_cls_r  [TLP_SLOTS];
  logic [TLP_DCRED_W-1:0] tlp_ret_data_r [TLP_SLOTS];
  logic [TLP_PTR_W-1:0]   tlp_wr_r;
  logic [TLP_PTR_W-1:0]   tlp_out_r;
  logic [TLP_PTR_W-1:0]   tlp_rd_r;
  logic [TLP_CNT_W-1:0]   tlp_count_r;
  logic [TLP_CNT_W-1:0]   ended_r;
  logic [TLP_CNT_W-1:0]   drop_cnt_r;
  logic [TLP_CNT_W-1:0]   drop_cnt_nxt;
  logic                   head_ended;
  logic                   head_ur;
  logic                   head_take;
  logic                   ur_take;
  logic                   head_pop;

  logic                   ret_valid_r;
  logic [SRC_W-1:0]       ret_src_r;
  logic [1:0]             ret_cls_r;
  logic [TLP_DCRED_W-1:0] ret_data_r;

  function automatic logic [TLP_PTR_W-1:0] tlp_after(input logic [TLP_PTR_W-1:0] ptr);
    return (ptr == TLP_PTR_W'(TLP_SLOTS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign tlp_room = (tlp_count_r != TLP_CNT_W'(TLP_SLOTS));
  assign head_pop = head_take || ur_take;

  // Pointers and counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tlp_wr_r    <= '0;
      tlp_out_r   <= '0;
      tlp_rd_r    <= '0;
      tlp_count_r <= '0;
      ended_r     <= '0;
    end else begin
      if (launch) begin
        tlp_wr_r <= tlp_after(tlp_wr_r);
      end
      if (tlp_end) begin
        tlp_out_r <= tlp_after(tlp_out_r);
      end
      if (head_pop) begin
        tlp_rd_r <= tlp_after(tlp_rd_r);
      end
      tlp_count_r <= tlp_count_r + TLP_CNT_W'(launch) - TLP_CNT_W'(head_pop);
      ended_r     <= ended_r + TLP_CNT_W'(tlp_end) - TLP_CNT_W'(head_pop);
    end
  end

  // Entries are read only between launch and pop, so they need no reset
  always_ff @(posedge i_clk) begin
    if (launch) begin
      tlp_cell_r[tlp_wr_r]     <= launch_desc.cell0;
      tlp_ret_src_r[tlp_wr_r]  <= launch_desc.ret_src;
      tlp_ret_cls_r[tlp_wr_r]  <= launch_desc.ret_cls;
      tlp_ret_data_r[tlp_wr_r] <= launch_desc.ret_data;
    end
  end

  // Every TLP launched before the link was seen down is dropped whole,
  // because its credits were taken from the old partner and part of it may
  // already have gone out. Its beats are drained with tx_valid low.
  always_comb begin
    drop_cnt_nxt = drop_cnt_r;
    if (!live_r) begin
      drop_cnt_nxt = tlp_count_r - ended_r - TLP_CNT_W'(tlp_end);
    end else if (tlp_end && (drop_cnt_r != '0)) begin
      drop_cnt_nxt = drop_cnt_r - TLP_CNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_cnt_r <= '0;
      keep_r     <= 1'b0;
    end else begin
      drop_cnt_r <= drop_cnt_nxt;
      keep_r     <= i_link_up && !flush && (drop_cnt_nxt == '0);
    end
  end

  // A return still presented holds the next head free back. Only the flop is
  // looked at, so the return ready never reaches the read request, and one
  // read fits between two head frees in any case.
  assign head_ended     = (ended_r != '0);
  assign head_free_cell = tlp_cell_r[tlp_rd_r];
  assign head_free_req  = head_ended && !head_ur && !ret_valid_r;
  assign head_take      = head_free_req && i_rd_gnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= head_take || (ret_valid_r && !i_ret_ready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_take) begin
      ret_src_r  <= tlp_ret_src_r[tlp_rd_r];
      ret_cls_r  <= tlp_ret_cls_r[tlp_rd_r];
      ret_data_r <= tlp_ret_data_r[tlp_rd_r];
    end
  end

  assign o_ret_valid = ret_valid_r;
  assign o_ret_src   = ret_src_r;
  assign o_ret_cls   = ret_cls_r;
  assign o_ret_data  = ret_data_r;

  // Nothing launched is left, and the last return has been taken. A drop
  // pulse is never pending alone, because it rises with the return.
  assign o_idle = (tlp_count_r == '0) && !ret_valid_r;

  // ===========================================================================
  // Link-down flush
  // ===========================================================================
  if (FLUSH_EN) begin : g_flush
    logic [1:0]        tlp_cls_r  [TLP_SLOTS];
    logic              tlp_drop_r [TLP_SLOTS];
    logic              end_drop;
    logic              out_np;
    logic [1:0]        head_cls;
    logic              head_drop;
    logic              drop_valid_r;
    logic              drop_cpl_r;
    logic              hdr_load;
    logic              ur_hold_set;
    logic              ur_hold_r;
    // verilator lint_off UNUSEDSIGNAL
    // Only the TC, attribute, requester and tag bits are taken
    logic [7:0][7:0]   first_bytes;
    // verilator lint_on UNUSEDSIGNAL
    logic [15:0]       hdr_req_id_r;
    logic [7:0]        hdr_tag_r;
    logic [2:0]        hdr_tc_r;
    logic [2:0]        hdr_attr_r;

    // A TLP is sent only when its end beat leaves on an open stream
    assign end_drop = !tx_open;

    always_ff @(posedge i_clk) begin
      if (launch) begin
        tlp_cls_r[tlp_wr_r] <= launch_cls;
      end
      if (tlp_end) begin
        tlp_drop_r[tlp_out_r] <= end_drop;
      end
    end

    // Dropped request at the head, handed over with its head cell
    assign head_cls  = tlp_cls_r[tlp_rd_r];
    assign head_drop = tlp_drop_r[tlp_rd_r];
    assign head_ur   = head_ended && head_drop && (head_cls == CLS_NP);
    assign ur_take   = head_ur && i_ur_ready;

    // Posted and completion drops, counted once freed
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        drop_valid_r <= 1'b0;
      end else begin
        drop_valid_r <= head_take && head_drop;
      end
    end

    always_ff @(posedge i_clk) begin
      if (head_take) begin
        drop_cpl_r <= (head_cls == CLS_CPL);
      end
    end

    assign o_drop_valid = drop_valid_r;
    assign o_drop_cls   = drop_cpl_r ? CLS_CPL : CLS_P;

    // Request header fields, taken from every request's first beat because
    // the link can fall after that beat has gone out. One request at a time
    // is held for its handover, so the first beat of the next one waits.
    assign out_np      = (tlp_cls_r[tlp_out_r] == CLS_NP);
    assign out_block   = ur_hold_r && out_valid_r && out_sop_r && out_np;
    assign hdr_load    = beat_take && out_sop_r && out_np;
    assign ur_hold_set = tlp_end && out_np && end_drop;
    assign first_bytes = out_data_r[63:0];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ur_hold_r <= 1'b0;
      end else if (ur_hold_set) begin
        ur_hold_r <= 1'b1;
      end else if (ur_take) begin
        ur_hold_r <= 1'b0;
      end
    end

    // Header bytes in wire order, byte k at bits 8k+7 to 8k
    always_ff @(posedge i_clk) begin
      if (hdr_load) begin
        hdr_tc_r     <= first_bytes[1][6:4];
        hdr_attr_r   <= {first_bytes[1][2], first_bytes[2][5:4]};
        hdr_req_id_r <= {first_bytes[4], first_bytes[5]};
        hdr_tag_r    <= first_bytes[6];
      end
    end

    assign o_ur_valid     = head_ur;
    assign o_ur.head_cell = head_free_cell;
    assign o_ur.ret_src   = tlp_ret_src_r[tlp_rd_r];
    assign o_ur.ret_cls   = tlp_ret_cls_r[tlp_rd_r];
    assign o_ur.ret_data  = tlp_ret_data_r[tlp_rd_r];
    assign o_ur.req_id    = hdr_req_id_r;
    assign o_ur.tag       = hdr_tag_r;
    assign o_ur.tc        = hdr_tc_r;
    assign o_ur.attr      = hdr_attr_r;

`ifndef SYNTHESIS
    a_ur_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ur_valid && !i_ur_ready |=> o_ur_valid && $stable(o_ur));
    a_ur_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ur_valid |-> ur_hold_r);
    a_hold_one : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ur_hold_set |-> !ur_hold_r);
    a_drop_class : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drop_valid |-> (o_drop_cls == CLS_P) || (o_drop_cls == CLS_CPL));
    a_drop_with_return : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drop_valid |-> o_ret_valid);
    a_flush_silent : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush |-> !o_tx_valid);
`endif
  end else begin : g_no_flush
    assign head_ur      = 1'b0;
    assign ur_take      = 1'b0;
    assign out_block    = 1'b0;
    assign o_drop_valid = 1'b0;
    assign o_drop_cls   = CLS_P;
    assign o_ur_valid   = 1'b0;
    assign o_ur         = '0;

    // verilator lint_off UNUSEDSIGNAL
    logic unused_flush;
    assign unused_flush = ^{i_flush, i_ur_ready, tlp_out_r};
    // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
    a_no_flush : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_flush);
`endif
  end

  // ===========================================================================
  // TX stream
  // ===========================================================================
  // The link-up and flush inputs gate valid directly, because the drop state
  // only follows them a cycle later.
  assign tx_open    = keep_r && i_link_up && !flush;
  assign o_tx_valid = out_valid_r && tx_open && !out_block;
  assign o_tx_data  = out_data_r;
  assign o_tx_dwen  = out_dwen_r;
  assign o_tx_sop   = out_sop_r;
  assign o_tx_eop   = out_eop_r;

  // verilator lint_off UNUSEDSIGNAL
  // Ordering fields are used by the queue, and the read valid is only
  // checked by assertions
  logic unused_inputs;
  assign unused_inputs = ^{i_head_desc, launch_desc, i_rd_link.next0, i_rd_valid};
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [NUM_CLS-1:0] chk_hdr_ok;
  logic [NUM_CLS-1:0] chk_data_ok;
  logic               in_tlp_r;
  logic [CELL_W-1:0]  heads_q[$];
  logic [DWC_W-1:0]   chk_dw_last_r;
  logic [RD_LAT-1:0]  chk_last_r;
  logic [DWC_W-1:0]   chk_dwc_r [RD_LAT];
  logic [DWC_W-1:0]   chk_launch_dw_last;
  logic [DWC_W-1:0]   chk_pend_dw_last_r;

  // Last flag and dword count expected from the descriptor
  always_ff @(posedge i_clk) begin
    if (load) begin
      chk_dw_last_r <= pend_valid_r ? chk_pend_dw_last_r : chk_launch_dw_last;
    end
    for (int s = RD_LAT - 1; s > 0; s--) begin
      chk_last_r[s] <= chk_last_r[s-1];
      chk_dwc_r[s]  <= chk_dwc_r[s-1];
    end
    chk_last_r[0] <= (rd_left_r == CELL_CNT_W'(1));
    chk_dwc_r[0]  <= (rd_left_r == CELL_CNT_W'(1)) ? chk_dw_last_r : FULL_CELL;
  end

  assign chk_launch_dw_last = (launch_desc.dwords[2:0] == '0) ? FULL_CELL
                                                              : DWC_W'(launch_desc.dwords[2:0]);

  always_ff @(posedge i_clk) begin
    if (launch && !load_launch) begin
      chk_pend_dw_last_r <= chk_launch_dw_last;
    end
  end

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
    o_tx_cons_valid == ((o_deq != '0) && i_link_up && !flush));
  a_launch_credits : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_deq != '0) && !flush |-> chk_hdr_ok[o_tx_cons_cls] && chk_data_ok[o_tx_cons_cls]);
  a_launch_link_up : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_cons_valid |-> i_link_up);
  a_deq_link_seen_up : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_deq != '0) |-> $past(i_link_up) || flush);
  a_desc_dwords : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    launch |-> (launch_desc.dwords != '0) && (launch_cells <= CELL_CNT_W'(MAX_CELLS)));
  a_launch_slot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    launch |-> tlp_room);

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
  a_link_last : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cap_valid |-> (i_rd_link.last == chk_last_r[RD_LAT-1]));
  a_link_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cap_valid |-> (i_rd_link.dw_count == chk_dwc_r[RD_LAT-1]));

  // Skid cells never overflow, and granted cells stay within them
  a_held_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(slot_count_r) + 32'($countones(tag_valid_r)) <= SKID_CELLS);
  a_slot_push_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_push |-> (slot_count_r < SKID_CNT_W'(SKID_CELLS)) || slot_pop);
  a_slot_pop_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_pop |-> from_slot);
  a_out_no_loss : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cap_valid && !advance |-> slot_push);

  // TX stream rules
  a_tx_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_valid && !i_tx_ready |=> !i_link_up || flush ||
      (o_tx_valid && $stable(o_tx_data) && $stable(o_tx_dwen) &&
       $stable(o_tx_sop) && $stable(o_tx_eop)));
  a_tx_link_down : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_link_up |-> !o_tx_valid);
  a_tx_dwen : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_valid |-> (o_tx_dwen[0] && ((o_tx_dwen & (o_tx_dwen + 1'b1)) == '0) &&
                    (o_tx_eop || (&o_tx_dwen))));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up || flush) begin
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
      if (ur_take) begin
        a_head_kept_once : assert (heads_q.size() != 0 && heads_q[0] == o_ur.head_cell);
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

  // Read operations, TLP slots and the credit return
  a_ended_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ended_r <= tlp_count_r);
  a_drop_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(drop_cnt_r) + 32'(ended_r) <= 32'(tlp_count_r));
  a_one_pop : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(head_take && ur_take));
  a_idle_empty : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_idle |-> !pend_valid_r && (rd_left_r == '0) && (tag_valid_r == '0) &&
               (slot_count_r == '0) && !out_valid_r && (ended_r == '0));
  a_ret_after_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ret_valid == $past(head_take || (o_ret_valid && !i_ret_ready)));
  a_ret_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ret_valid && !i_ret_ready |=> o_ret_valid && $stable({o_ret_src, o_ret_cls, o_ret_data}));
  a_head_read_op : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req && !head_free_req |-> (o_rd_op == RD_READ) == rd_first_r);
  a_head_free_first : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_free_req |-> o_rd_req && o_rd_op == RD_FREE);
  a_head_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_free_req && !i_rd_gnt |=> head_free_req && $stable(head_free_cell));
`endif

endmodule
