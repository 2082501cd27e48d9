// =============================================================================
// csw_queue_ram.sv : descriptor RAM banks, next-head reads and tail writes
// =============================================================================

module csw_queue_ram
  import csw_pkg::*;
#(
  parameter  int PORTS  = NUM_PORTS,
  parameter  int CELLS  = NUM_CELLS,
  parameter  int BANKS  = NUM_BANKS,
  localparam int NL     = PORTS * NUM_CLS,
  localparam int LIST_W = $clog2(NL)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Enqueue behind a non-empty list
  input  logic                i_enq_valid,
  output logic                o_enq_open,
  input  logic                i_write,
  input  desc_t               i_write_desc,
  input  logic  [ CELL_W-1:0] i_write_cell,
  input  logic                i_stamp_valid,
  input  logic  [STAMP_W-1:0] i_stamp,

  // Next-head reads
  input  logic  [    NL-1:0]             i_pend,
  input  logic  [    NL-1:0][CELL_W-1:0] i_head_cell,
  output logic  [    NL-1:0]             o_grant,
  output logic                           o_read_valid,
  output logic  [LIST_W-1:0]             o_read_list,
  output desc_t                          o_read_desc
);

  // ===========================================================================
  // Sizes and helpers
  // ===========================================================================
  localparam int BANK_W = $clog2(BANKS);
  localparam int ROWS = CELLS / BANKS;
  localparam int ROW_W = $clog2(ROWS);
  localparam int LIST_PAD = 1 << LIST_W;

  if (BANKS < 2 || (1 << BANK_W) != BANKS || ROWS * BANKS != CELLS || ROWS < 2) begin : g_bad_size
    $error(
        "csw_queue_ram: BANKS must be a power of two from 2, dividing CELLS into 2 or more rows"
    );
  end

  // verilator lint_off UNUSEDSIGNAL
  // Each helper uses its own field of the cell id
  function automatic logic [BANK_W-1:0] bank_of(input logic [CELL_W-1:0] cell_id);
    return cell_id[BANK_W-1:0];
  endfunction

  function automatic logic [ROW_W-1:0] row_of(input logic [CELL_W-1:0] cell_id);
    return cell_id[BANK_W+:ROW_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Lowest set bit of a list vector as {found, index}, as a tree
  function automatic logic [LIST_W:0] first_set(input logic [NL-1:0] bits);
    logic [LIST_PAD-1:0]             found;
    logic [LIST_PAD-1:0][LIST_W-1:0] index;
    for (int l = 0; l < LIST_PAD; l++) begin
      found[l] = (l < NL) ? bits[(l<NL)?l : 0] : 1'b0;
      index[l] = '0;
    end
    for (int b = 0; b < LIST_W; b++) begin
      for (int l = 0; l < (LIST_PAD >> (b + 1)); l++) begin
        logic [LIST_W-1:0] upper;
        upper    = index[2*l+1];
        upper[b] = 1'b1;
        index[l] = found[2*l] ? index[2*l] : upper;
        found[l] = found[2*l] || found[2*l+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  // ===========================================================================
  // Pending tail write
  // ===========================================================================
  // An enqueue behind a non-empty list registers its descriptor and the old
  // tail cell, and the stamp stage adds the stamp in the cycle after
  logic               wr_valid_r;
  desc_t              wr_desc_r;
  logic  [CELL_W-1:0] wr_cell_r;
  logic               wr_blocked;
  logic               wr_go;
  desc_t              wr_data;

  always_comb begin
    wr_data       = wr_desc_r;
    wr_data.stamp = i_stamp_valid ? i_stamp : wr_desc_r.stamp;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      if (i_write) begin
        wr_valid_r <= 1'b1;
      end else if (wr_go) begin
        wr_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write) begin
      wr_desc_r <= i_write_desc;
      wr_cell_r <= i_write_cell;
    end else if (i_stamp_valid) begin
      wr_desc_r.stamp <= i_stamp;
    end
  end

  // ===========================================================================
  // Read and write hazards
  // ===========================================================================
  // A cell can be freed and reused while the read of its entry is still
  // pending, so a write waits for a pending read of its own entry and the
  // entry is never rewritten before it is read. A read of that entry
  // requested later waits for the write, because it names the written entry
  // once the tail has become a head and left. A read also gives way to a
  // write of its bank in the same cycle.
  logic [NL-1:0] blocker_r;
  logic [NL-1:0] blockers;
  logic [NL-1:0] same_cell;
  logic [NL-1:0] rd_req;

  assign blockers = i_stamp_valid ? i_pend : blocker_r;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      same_cell[l] = i_head_cell[l] == wr_cell_r;
    end
  end

  assign wr_blocked = (blockers & same_cell) != '0;
  assign wr_go      = wr_valid_r && !wr_blocked;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      rd_req[l] = i_pend[l] && !(wr_valid_r && same_cell[l] && !blockers[l]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocker_r <= '0;
    end else begin
      blocker_r <= blockers & ~o_grant;
    end
  end

  // ===========================================================================
  // Next-head reads
  // ===========================================================================
  // One read is issued per cycle from the registered read requests, by round
  // robin. The macro output is registered, and the head is loaded in the
  // cycle after.
  logic [LIST_W-1:0] rd_ptr_r;
  logic [LIST_W-1:0] rd_pick;
  logic              rd_issue;
  logic [CELL_W-1:0] rd_cell;
  logic              starve_r;
  logic              yield_r;
  logic              rd_give_way;

  logic [    NL-1:0] rd_after_ptr;
  logic [  LIST_W:0] rd_first_after;
  logic [  LIST_W:0] rd_first_any;

  // Round robin: the lowest request at or after the pointer, else the lowest
  always_comb begin
    for (int l = 0; l < NL; l++) begin
      rd_after_ptr[l] = rd_req[l] && LIST_W'(l) >= rd_ptr_r;
    end
  end

  assign rd_first_after = first_set(rd_after_ptr);
  assign rd_first_any = first_set(rd_req);
  assign rd_pick = rd_first_after[LIST_W] ? rd_first_after[LIST_W-1:0] : rd_first_any[LIST_W-1:0];
  assign rd_cell = i_head_cell[rd_pick];
  assign rd_give_way = wr_go && bank_of(rd_cell) == bank_of(wr_cell_r);
  assign rd_issue = rd_first_any[LIST_W] && !starve_r && !rd_give_way;

  always_comb begin
    o_grant          = '0;
    o_grant[rd_pick] = rd_issue;
  end

  // Read in flight: the macro output is valid in this cycle
  logic                              rd_valid_r;
  logic  [LIST_W-1:0]                rd_list_r;
  logic  [BANK_W-1:0]                rd_bank_r;
  logic  [ BANKS-1:0][DESC_BITS-1:0] bank_rdata;

  // Read applied: registered descriptor
  logic                              rdata_valid_r;
  logic  [LIST_W-1:0]                rdata_list_r;
  desc_t                             rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r      <= '0;
      rd_valid_r    <= 1'b0;
      rdata_valid_r <= 1'b0;
    end else begin
      if (rd_issue) begin
        rd_ptr_r <= (rd_pick == LIST_W'(NL - 1)) ? '0 : rd_pick + 1'b1;
      end
      rd_valid_r    <= rd_issue;
      rdata_valid_r <= rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_list_r    <= rd_pick;
    rd_bank_r    <= bank_of(rd_cell);
    rdata_list_r <= rd_list_r;
    rdata_r      <= desc_t'(bank_rdata[rd_bank_r]);
  end

  // ===========================================================================
  // Enqueue and read sharing
  // ===========================================================================
  // Reads skip a cycle after an enqueue waited for a read head, so enqueues
  // keep at least every second cycle, except behind a waiting write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starve_r <= 1'b0;
    end else begin
      starve_r <= i_enq_valid && rdata_valid_r && !(wr_valid_r && wr_blocked);
    end
  end

  // Enqueues skip a cycle after a read gave way to a write, so a stream of
  // writes to its bank cannot starve it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      yield_r <= 1'b0;
    end else begin
      yield_r <= rd_first_any[LIST_W] && !starve_r && rd_give_way;
    end
  end

  // Taking an enqueue depends on registered state only
  assign o_enq_open = !rdata_valid_r && !(wr_valid_r && wr_blocked) && !yield_r;

  // ===========================================================================
  // Descriptor RAM
  // ===========================================================================
  // The address selects the write, which is known early, so the read
  // choice reaches the macro pins without the read's own issue decision
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = rd_issue && bank_of(rd_cell) == BANK_W'(b);
    assign bank_write = wr_go && bank_of(wr_cell_r) == BANK_W'(b);

    csw_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(DESC_BITS)
    ) u_desc_ram (
      .i_clk  (i_clk),
      .i_ce   (bank_read || bank_write),
      .i_we   (bank_write),
      .i_addr (bank_write ? row_of(wr_cell_r) : row_of(rd_cell)),
      .i_wdata(wr_data),
      .o_rdata(bank_rdata[b])
    );

`ifndef SYNTHESIS
    a_bank_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bank_read && bank_write));
`endif
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_read_valid = rdata_valid_r;
  assign o_read_list  = rdata_list_r;
  assign o_read_desc  = rdata_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_write_stamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stamp_valid |-> wr_valid_r);
  a_write_while_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> !wr_valid_r || wr_go);
  // A read of a waiting write's entry is one of its blockers
  a_read_past_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_valid_r && rd_issue && rd_cell == wr_cell_r |-> (blockers & o_grant) != '0);
  a_blocker_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (blocker_r & ~i_pend) == '0);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_pend) == '0);
`endif

endmodule
