// =============================================================================
// csw_store_discard.sv : chain discard engine, link walk and frees
// =============================================================================

module csw_store_discard
  import csw_pkg::*;
#(
  parameter int SOURCES = 6
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic [SOURCES-1:0]                 i_disc_valid,
  input  logic [SOURCES-1:0][    CELL_W-1:0] i_disc_cell0,
  input  logic [SOURCES-1:0][    CELL_W-1:0] i_disc_cell1,
  input  logic [SOURCES-1:0][CELL_CNT_W-1:0] i_disc_cells,
  output logic [SOURCES-1:0]                 o_disc_ready,

  output logic                o_rd_req,
  output rd_op_e              o_rd_op,
  output logic   [CELL_W-1:0] o_rd_cell,
  input  logic                i_rd_gnt,
  input  logic                i_rd_valid,
  // verilator lint_off UNUSEDSIGNAL
  // The walk takes cell ids only, the count bounds it
  input  link_t               i_rd_link
  // verilator lint_on UNUSEDSIGNAL
);

  // ===========================================================================
  // State
  // ===========================================================================
  localparam int QUEUE_DEPTH = 2;

  logic                               walk_valid_r;
  logic [     CELL_W-1:0]             walk_cell_r;
  logic                               wait_r;
  logic [ CELL_CNT_W-1:0]             left_r;
  logic [QUEUE_DEPTH-1:0][CELL_W-1:0] queue_r;
  logic [            1:0]             count_r;

  logic                               idle;

  assign idle = !walk_valid_r && !wait_r && (count_r == '0);

  // ===========================================================================
  // Source selection
  // ===========================================================================
  localparam int SEL_W = $clog2(SOURCES);
  logic                  source_any;
  logic [     SEL_W-1:0] source_sel;
  logic                  accept;
  logic [    CELL_W-1:0] take_cell0;
  logic [    CELL_W-1:0] take_cell1;
  logic [CELL_CNT_W-1:0] take_cells;

  csw_store_arb #(
    .N(SOURCES)
  ) u_source_arb (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_req    (i_disc_valid),
    .i_advance(idle),
    .o_valid  (source_any),
    .o_sel    (source_sel)
  );

  assign accept     = idle && source_any;
  assign take_cell0 = i_disc_cell0[source_sel];
  assign take_cell1 = i_disc_cell1[source_sel];
  assign take_cells = i_disc_cells[source_sel];

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      o_disc_ready[s] = accept && (source_sel == SEL_W'(s));
    end
  end

  // ===========================================================================
  // Link walk
  // ===========================================================================
  // left_r counts the cells not yet named. The walk reads the links of cells
  // 1, 3, 5 and so on with RD_READ_FREE, and queues cells 0, 2, 4 for RD_FREE.
  // The next walk read goes out in the cycle the link comes back.
  logic                  link_back;
  logic                  two_named;
  logic [CELL_CNT_W-1:0] left_now;
  logic                  walk_now;
  logic [    CELL_W-1:0] walk_cell;
  logic                  walk_go;
  logic                  walk_take;
  logic                  free_take;

  assign link_back = i_rd_valid;
  assign two_named = link_back && (left_r >= CELL_CNT_W'(2));
  assign left_now  = left_r - (two_named ? CELL_CNT_W'(2) : CELL_CNT_W'(link_back));
  assign walk_now  = walk_valid_r || two_named;
  assign walk_cell = walk_valid_r ? walk_cell_r : i_rd_link.next1;

  // A walk read waits while the queue could not take the cell its link names,
  // which bounds the queue at two.
  assign walk_go   = walk_now && (32'(count_r) + 32'(link_back) <= 1);

  // ===========================================================================
  // Requests
  // ===========================================================================
  assign o_rd_req  = walk_go || (count_r != '0);
  assign o_rd_cell = walk_go ? walk_cell : queue_r[0];
  assign walk_take = walk_go && i_rd_gnt;
  assign free_take = !walk_go && (count_r != '0) && i_rd_gnt;

  // The last named cell needs no link, so it is freed without a RAM access
  always_comb begin
    o_rd_op = RD_FREE;
    if (walk_go && (left_now != '0)) begin
      o_rd_op = RD_READ_FREE;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_valid_r <= 1'b0;
      wait_r       <= 1'b0;
      left_r       <= '0;
      count_r      <= '0;
    end else if (accept) begin
      walk_valid_r <= (take_cells >= CELL_CNT_W'(2));
      wait_r       <= 1'b0;
      left_r       <= (take_cells >= CELL_CNT_W'(2)) ? take_cells - CELL_CNT_W'(2) : '0;
      count_r      <= 2'd1;
    end else begin
      walk_valid_r <= walk_now && !walk_take;
      wait_r       <= walk_take ? (left_now != '0) : (wait_r && !link_back);
      left_r       <= left_now;
      count_r      <= count_r - 2'(free_take) + 2'(link_back);
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      walk_cell_r <= take_cell1;
      queue_r[0]  <= take_cell0;
    end else begin
      if (walk_now && !walk_take) begin
        walk_cell_r <= walk_cell;
      end
      if (free_take) begin
        queue_r[0] <= queue_r[1];
      end
      if (link_back) begin
        queue_r[count_r-2'(free_take)] <= i_rd_link.next0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_cells_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !accept || (take_cells != '0 && take_cells <= CELL_CNT_W'(MAX_CELLS)));
  a_return_awaited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rd_valid || wait_r);
  a_one_walk_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !walk_go || !wait_r || link_back);
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(count_r) - 32'(free_take) + 32'(link_back) <= QUEUE_DEPTH);
  a_link_register_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !link_back || !walk_valid_r);
  a_link_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !link_back || left_r != '0);
  a_walk_read_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_rd_req && !walk_go) || o_rd_op == RD_FREE);

  // Sequences run in simulation only, because Yosys proves one-expression
  // properties alone. The formal harness assumes the source hold.
`ifndef FORMAL
  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_req && i_rd_gnt && o_rd_op == RD_READ_FREE |-> ##RD_LAT i_rd_valid);
  for (genvar s = 0; s < SOURCES; s++) begin : g_source_check
    a_source_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_disc_valid[s] && !o_disc_ready[s] |=> i_disc_valid[s]
        && $stable(
        i_disc_cell0[s]
    ) && $stable(
        i_disc_cell1[s]
    ) && $stable(
        i_disc_cells[s]
    ));
  end
`endif
`endif

endmodule
