// =============================================================================
// csw_store_discard.sv : chain discard engine, link walk and frees
// =============================================================================

module csw_store_discard
  import csw_pkg::*;
#(
  parameter int SOURCES = 6
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  input  logic [SOURCES-1:0]                  i_disc_valid,
  input  logic [SOURCES-1:0][CELL_W-1:0]      i_disc_cell0,
  input  logic [SOURCES-1:0][CELL_W-1:0]      i_disc_cell1,
  input  logic [SOURCES-1:0][CELL_CNT_W-1:0]  i_disc_cells,
  output logic [SOURCES-1:0]                  o_disc_ready,

  output logic                                o_rd_req,
  output logic [CELL_W-1:0]                   o_rd_cell,
  input  logic                                i_rd_gnt,
  input  logic                                i_rd_valid,
  // verilator lint_off UNUSEDSIGNAL
  // The walk takes cell ids only, the count bounds it
  input  link_t                               i_rd_link,
  // verilator lint_on UNUSEDSIGNAL

  output logic [1:0]                          o_free_valid,
  output logic [1:0][CELL_W-1:0]              o_free_cell
);

  // ===========================================================================
  // Source selection
  // ===========================================================================
  logic                  busy_r;
  logic [SOURCES-1:0]    source_gnt;
  logic                  accept;
  logic [CELL_W-1:0]     take_cell0;
  logic [CELL_W-1:0]     take_cell1;
  logic [CELL_CNT_W-1:0] take_cells;

  csw_rr_arb #(
    .N (SOURCES)
  ) u_source_arb (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_req     (i_disc_valid),
    .i_advance (!busy_r),
    .o_gnt     (source_gnt)
  );

  assign o_disc_ready = busy_r ? '0 : source_gnt;
  assign accept       = !busy_r && |i_disc_valid;

  always_comb begin
    take_cell0 = '0;
    take_cell1 = '0;
    take_cells = '0;
    for (int s = 0; s < SOURCES; s++) begin
      take_cell0 = take_cell0 | ({CELL_W{source_gnt[s]}} & i_disc_cell0[s]);
      take_cell1 = take_cell1 | ({CELL_W{source_gnt[s]}} & i_disc_cell1[s]);
      take_cells = take_cells | ({CELL_CNT_W{source_gnt[s]}} & i_disc_cells[s]);
    end
  end

  // ===========================================================================
  // Link walk
  // ===========================================================================
  // left_r counts the cells beyond walk_cell_r still to be found. Each link
  // read names two of them, so the walk reads cells 1, 3, 5 and so on, and the
  // next read is issued in the cycle the link comes back.
  logic                  wait_r;
  logic [CELL_W-1:0]     walk_cell_r;
  logic [CELL_CNT_W-1:0] left_r;
  logic                  walk_on;
  logic                  walk_done;

  assign walk_on   = i_rd_valid && left_r > CELL_CNT_W'(2);
  assign walk_done = i_rd_valid && left_r <= CELL_CNT_W'(2);
  assign o_rd_req  = busy_r && (!wait_r || walk_on);
  assign o_rd_cell = walk_on ? i_rd_link.next1 : walk_cell_r;

  // ===========================================================================
  // Frees
  // ===========================================================================
  // A read cell is freed only after its read has been granted, because a
  // reallocated cell could otherwise be rewritten under the walk.
  logic [1:0]              free_valid_r;
  logic [1:0][CELL_W-1:0]  free_cell_r;
  logic [1:0]              free_valid_nxt;
  logic [1:0][CELL_W-1:0]  free_cell_nxt;

  always_comb begin
    free_valid_nxt = '0;
    free_cell_nxt  = free_cell_r;
    if (accept) begin
      free_valid_nxt[0] = 1'b1;
      free_cell_nxt[0]  = take_cell0;
      free_valid_nxt[1] = (take_cells == CELL_CNT_W'(2));
      free_cell_nxt[1]  = take_cell1;
    end else if (i_rd_valid) begin
      free_valid_nxt[0] = 1'b1;
      free_cell_nxt[0]  = i_rd_link.next0;
      free_valid_nxt[1] = (left_r == CELL_CNT_W'(2)) || (walk_on && i_rd_gnt);
      free_cell_nxt[1]  = i_rd_link.next1;
    end else if (o_rd_req && i_rd_gnt) begin
      free_valid_nxt[0] = 1'b1;
      free_cell_nxt[0]  = walk_cell_r;
    end
  end

  assign o_free_valid = free_valid_r;
  assign o_free_cell  = free_cell_r;

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= 1'b0;
      wait_r       <= 1'b0;
      left_r       <= '0;
      free_valid_r <= '0;
    end else begin
      free_valid_r <= free_valid_nxt;
      if (accept) begin
        busy_r <= (take_cells > CELL_CNT_W'(2));
        wait_r <= 1'b0;
        left_r <= take_cells - CELL_CNT_W'(2);
      end else begin
        if (walk_done) begin
          busy_r <= 1'b0;
        end
        if (i_rd_valid) begin
          left_r <= left_r - CELL_CNT_W'(2);
        end
        wait_r <= (o_rd_req && i_rd_gnt) || (wait_r && !i_rd_valid);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    free_cell_r <= free_cell_nxt;
    if (accept) begin
      walk_cell_r <= take_cell1;
    end else if (walk_on) begin
      walk_cell_r <= i_rd_link.next1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_cells_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> take_cells != '0 && take_cells <= CELL_CNT_W'(MAX_CELLS));
  a_return_awaited : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> busy_r && wait_r);
  a_one_read : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req && i_rd_gnt |-> !wait_r || i_rd_valid);
  a_read_latency : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req && i_rd_gnt |=> !i_rd_valid ##1 i_rd_valid);
  a_frees_distinct : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &free_valid_r |-> free_cell_r[0] != free_cell_r[1]);
  for (genvar s = 0; s < SOURCES; s++) begin : g_source_check
    a_source_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_disc_valid[s] && !o_disc_ready[s] |=> i_disc_valid[s]
        && $stable(i_disc_cell0[s]) && $stable(i_disc_cell1[s]) && $stable(i_disc_cells[s]));
  end
`endif

endmodule
