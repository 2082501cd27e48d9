// =============================================================================
// csw_egress_reader.sv : chain reader, skid cells and output register
// =============================================================================

module csw_egress_reader
  import csw_pkg::*;
#(
  parameter  int BEAT_DW    = UP_DW,
  parameter  int SKID_CELLS = 2,
  localparam int BEAT_BITS  = BEAT_DW * 32
) (
  input logic i_clk,
  input logic i_rst_n,

  // Launched TLP
  input  logic  i_launch,
  input  desc_t i_launch_desc,
  output logic  o_pend_valid,

  // Cell reads
  output logic                   o_rd_req,
  output rd_op_e                 o_rd_op,
  output logic   [   CELL_W-1:0] o_rd_cell,
  input  logic                   i_rd_gnt,
  input  logic                   i_rd_valid,
  input  logic   [CELL_BITS-1:0] i_rd_data,
  input  link_t                  i_rd_link,

  // Output register
  input  logic                 i_tx_ready,
  input  logic                 i_keep,
  input  logic                 i_out_block,
  output logic                 o_out_valid,
  output logic                 o_out_sop,
  output logic                 o_out_eop,
  output logic [BEAT_BITS-1:0] o_out_data,
  output logic [  BEAT_DW-1:0] o_out_dwen,
  output logic                 o_beat_take,
  output logic                 o_tlp_end,
  output logic                 o_empty
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam bit WIDE = (BEAT_DW == CELL_DW);
  localparam int SKID_PTR_W = (SKID_CELLS > 1) ? $clog2(SKID_CELLS) : 1;
  localparam int SKID_CNT_W = $clog2(SKID_CELLS + 1);
  localparam int DWC_W = 4;

  localparam logic [DWC_W-1:0] FULL_CELL = DWC_W'(CELL_DW);

  // The macro output is valid in the cycle after the grant only, and is
  // taken straight into the skid cells or the output register.
  if (RD_LAT != 1) begin : g_bad_latency
    $error(
        "csw_egress_reader: read data is taken from the macro output, one cycle after the grant"
    );
  end

  if ((CELL_DW != 8) || ((BEAT_DW != CELL_DW) && (2 * BEAT_DW != CELL_DW))) begin : g_bad_width
    $error("csw_egress_reader: a cell is one or two beats of eight dwords");
  end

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

  function automatic logic [SKID_PTR_W-1:0] slot_after(input logic [SKID_PTR_W-1:0] ptr);
    return (ptr == SKID_PTR_W'(SKID_CELLS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // ===========================================================================
  // Pending slot
  // ===========================================================================
  logic [CELL_CNT_W-1:0] launch_cells;
  logic                  pend_valid_r;
  logic [    CELL_W-1:0] pend_cell0_r;
  logic [    CELL_W-1:0] pend_cell1_r;
  logic [CELL_CNT_W-1:0] pend_cells_r;

  logic [CELL_CNT_W-1:0] rd_left_r;
  logic                  rd_first_r;
  logic                  rd_take;
  logic                  reader_free;
  logic                  load_pend;
  logic                  load_launch;
  logic                  load;
  logic [    CELL_W-1:0] load_cell0;
  logic [    CELL_W-1:0] load_cell1;
  logic [CELL_CNT_W-1:0] load_cells;

  // Whole cells plus one for a partial last cell
  assign launch_cells = CELL_CNT_W'(i_launch_desc.dwords[TLP_DW_W-1:3]) +
                        CELL_CNT_W'(i_launch_desc.dwords[2:0] != '0);

  // Reader loading, from the pending slot first
  assign reader_free = (rd_left_r == '0) || ((rd_left_r == CELL_CNT_W'(1)) && rd_take);
  assign load_pend = reader_free && pend_valid_r;
  assign load_launch = reader_free && !pend_valid_r && i_launch;
  assign load = load_pend || load_launch;

  assign load_cell0 = pend_valid_r ? pend_cell0_r : i_launch_desc.cell0;
  assign load_cell1 = pend_valid_r ? pend_cell1_r : i_launch_desc.cell1;
  assign load_cells = pend_valid_r ? pend_cells_r : launch_cells;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else if (load_pend) begin
      pend_valid_r <= 1'b0;
    end else if (i_launch && !load_launch) begin
      pend_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_launch && !load_launch) begin
      pend_cell0_r <= i_launch_desc.cell0;
      pend_cell1_r <= i_launch_desc.cell1;
      pend_cells_r <= launch_cells;
    end
  end

  assign o_pend_valid = pend_valid_r;

  // ===========================================================================
  // Chain reader
  // ===========================================================================
  // The link of cell k names cell k+2 and is on the macro output for one
  // cycle, so it is requested at once or kept in the next-cell queue.
  logic [           1:0][CELL_W-1:0] addr_q_r;
  logic [           1:0]             addr_cnt_r;
  logic                              ret_r;
  logic                              ret_want_r;
  logic [SKID_CNT_W-1:0]             slot_count_r;
  logic [SKID_CNT_W-1:0]             held;
  logic                              link_next;
  logic                              rd_room;
  logic                              rd_want;
  logic                              addr_pop;
  logic                              addr_push;
  logic                              addr_load0;
  logic                              addr_load1;

  // A cell counts from the cycle after its grant until its skid cell is
  // released, all from flops, so the TX ready never reaches the request.
  assign held      = slot_count_r + SKID_CNT_W'(ret_r);
  assign link_next = ret_r && ret_want_r;
  assign rd_room   = (held < SKID_CNT_W'(SKID_CELLS));
  assign rd_want   = rd_room && ((addr_cnt_r != '0) || link_next);
  assign rd_take   = rd_want && i_rd_gnt;

  assign o_rd_req  = rd_want;
  assign o_rd_op   = rd_first_r ? RD_READ : RD_READ_FREE;
  assign o_rd_cell = (addr_cnt_r != '0) ? addr_q_r[0] : i_rd_link.next1;

  assign addr_pop  = rd_take && (addr_cnt_r != '0);
  assign addr_push = link_next && !(rd_take && (addr_cnt_r == '0));

  // Next-cell queue, entry 0 is requested first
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
      addr_q_r[0] <= load ? load_cell0 : ((addr_cnt_r == 2'd2) ? addr_q_r[1] : i_rd_link.next1);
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
    if (!i_rst_n) begin
      rd_first_r <= 1'b0;
    end else if (load) begin
      rd_first_r <= 1'b1;
    end else if (rd_take) begin
      rd_first_r <= 1'b0;
    end
  end

  // Read on the macro output, and whether its link names a cell still to read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_r      <= 1'b0;
      ret_want_r <= 1'b0;
    end else begin
      ret_r      <= rd_take;
      ret_want_r <= rd_take && (rd_left_r >= CELL_CNT_W'(3));
    end
  end

  // ===========================================================================
  // Skid cells and output register
  // ===========================================================================
  // A returning cell goes straight to the output register when nothing is
  // ahead of it and the register moves, and into a skid cell otherwise. On
  // ports 1 to 4 the cell stays in its skid cell until its upper half has
  // gone to the output register. The output register moves on TX ready
  // alone, which is the only place the ready input reaches.
  logic [ CELL_BITS-1:0] slot_data_r [SKID_CELLS];
  logic                  slot_last_r [SKID_CELLS];
  logic [     DWC_W-1:0] slot_dwc_r  [SKID_CELLS];
  logic [SKID_PTR_W-1:0] slot_wr_r;
  logic [SKID_PTR_W-1:0] slot_rd_r;
  logic                  slot_push;
  logic                  slot_pop;

  logic                  from_slot;
  logic                  head_avail;
  logic                  head_last;
  logic [     DWC_W-1:0] head_dwc;
  logic [ CELL_BITS-1:0] head_data;
  logic [   CELL_DW-1:0] head_mask;
  logic                  sop_next_r;

  logic                  cell_done;
  logic [ BEAT_BITS-1:0] beat_data;
  logic [   BEAT_DW-1:0] beat_dwen;
  logic                  beat_eop;

  logic                  out_valid_r;
  logic                  out_sop_r;
  logic                  out_eop_r;
  logic [ BEAT_BITS-1:0] out_data_r;
  logic [   BEAT_DW-1:0] out_dwen_r;
  logic                  advance;
  logic                  beat_load;
  logic                  beat_take;

  assign from_slot  = (slot_count_r != '0);
  assign head_avail = from_slot || ret_r;
  assign head_last  = from_slot ? slot_last_r[slot_rd_r] : i_rd_link.last;
  assign head_dwc   = from_slot ? slot_dwc_r[slot_rd_r] : i_rd_link.dw_count;
  assign head_data  = from_slot ? slot_data_r[slot_rd_r] : i_rd_data;
  assign head_mask  = dword_mask(head_dwc);

  // Beats of a cut TLP are thrown away while the keep flag is low
  assign advance    = !out_valid_r || (!i_out_block && (i_tx_ready || !i_keep));
  assign beat_load  = advance && head_avail;
  assign beat_take  = out_valid_r && !i_out_block && (i_tx_ready || !i_keep);
  assign slot_pop   = beat_load && from_slot && cell_done;
  assign slot_push  = ret_r && !(beat_load && !from_slot && cell_done);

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

  for (genvar k = 0; k < SKID_CELLS; k++) begin : g_skid
    always_ff @(posedge i_clk) begin
      if (slot_push && (slot_wr_r == SKID_PTR_W'(k))) begin
        slot_data_r[k] <= i_rd_data;
        slot_last_r[k] <= i_rd_link.last;
        slot_dwc_r[k]  <= i_rd_link.dw_count;
      end
    end
  end

  // Width conversion
  if (WIDE) begin : g_wide
    assign cell_done = 1'b1;
    assign beat_data = head_data;
    assign beat_dwen = head_mask;
    assign beat_eop  = head_last;
  end else begin : g_narrow
    localparam int HALF_BITS = CELL_BITS / 2;

    // Set while the head skid cell has sent its lower half. A last cell of
    // at most four dwords goes out in one beat.
    logic upper_r;
    logic short_cell;

    assign short_cell = !head_mask[BEAT_DW];
    assign cell_done  = upper_r || short_cell;
    assign beat_eop   = head_last && cell_done;
    assign beat_dwen  = upper_r ? head_mask[CELL_DW-1:BEAT_DW] : head_mask[BEAT_DW-1:0];
    assign beat_data  = upper_r ? head_data[CELL_BITS-1:HALF_BITS] : head_data[HALF_BITS-1:0];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        upper_r <= 1'b0;
      end else if (beat_load) begin
        upper_r <= !cell_done;
      end
    end

`ifndef SYNTHESIS
    a_upper_in_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upper_r |-> from_slot && out_valid_r && !out_eop_r);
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

  // Output register, data loaded only with a beat. The end marker is gated
  // with the beat because an idle cycle's link data is an unread RAM word.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_sop_r   <= 1'b0;
      out_eop_r   <= 1'b0;
    end else if (advance) begin
      out_valid_r <= head_avail;
      out_sop_r   <= sop_next_r;
      out_eop_r   <= head_avail && beat_eop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_load) begin
      out_data_r <= beat_data;
      out_dwen_r <= beat_dwen;
    end
  end

  assign o_out_valid = out_valid_r;
  assign o_out_sop = out_sop_r;
  assign o_out_eop = out_eop_r;
  assign o_out_data = out_data_r;
  assign o_out_dwen = out_dwen_r;
  assign o_beat_take = beat_take;
  assign o_tlp_end = beat_take && out_eop_r;
  assign o_empty     = !pend_valid_r && (rd_left_r == '0) && !ret_r &&
                       (slot_count_r == '0) && !out_valid_r;

  // verilator lint_off UNUSEDSIGNAL
  // Ordering and credit fields are used by the launch and the TLP slots
  logic unused_desc;
  assign unused_desc = ^{i_launch_desc, i_rd_link.next0, i_rd_valid};
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [DWC_W-1:0] chk_dw_last_r;
  logic             chk_last_r;
  logic [DWC_W-1:0] chk_dwc_r;
  logic [DWC_W-1:0] chk_launch_dw_last;
  logic [DWC_W-1:0] chk_pend_dw_last_r;

  // Last flag and dword count expected from the descriptor
  assign chk_launch_dw_last = (i_launch_desc.dwords[2:0] == '0) ? FULL_CELL
                                                                : DWC_W'(i_launch_desc.dwords[2:0]);

  always_ff @(posedge i_clk) begin
    if (load) begin
      chk_dw_last_r <= pend_valid_r ? chk_pend_dw_last_r : chk_launch_dw_last;
    end
    if (i_launch && !load_launch) begin
      chk_pend_dw_last_r <= chk_launch_dw_last;
    end
    chk_last_r <= (rd_left_r == CELL_CNT_W'(1));
    chk_dwc_r  <= (rd_left_r == CELL_CNT_W'(1)) ? chk_dw_last_r : FULL_CELL;
  end

  a_rd_valid_ret :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid == ret_r);
  a_rd_within_tlp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_want |-> (rd_left_r != '0));
  a_addr_q_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) addr_cnt_r <= 2'd2);
  a_load_empty_q :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> !addr_push && (addr_cnt_r == 2'(addr_pop)));
  a_link_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ret_r |-> (i_rd_link.last == chk_last_r));
  a_link_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ret_r |-> (i_rd_link.dw_count == chk_dwc_r));
  a_desc_dwords :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_launch |-> (i_launch_desc.dwords != '0) && (launch_cells <= CELL_CNT_W'(MAX_CELLS)));
  a_launch_pend_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_launch |-> !pend_valid_r);

  // Returning data never finds the skid cells full, and granted cells stay
  // within them
  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_push |-> slot_count_r < SKID_CNT_W'(SKID_CELLS));
  a_held_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(slot_count_r) + 32'(ret_r) <= SKID_CELLS);
  a_slot_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_pop |-> from_slot);
  a_ret_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ret_r && !slot_push |-> beat_load && !from_slot && cell_done);
`endif

endmodule
