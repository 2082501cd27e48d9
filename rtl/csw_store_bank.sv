// =============================================================================
// csw_store_bank.sv : one store bank, slot arbiter and cell/link RAMs
// =============================================================================

module csw_store_bank
  import csw_pkg::*;
#(
  parameter  int WSLOTS = 4,
  parameter  int RSLOTS = 4,
  parameter  int ROWS   = 256,
  localparam int ROW_W  = $clog2(ROWS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Writer slots
  input  logic  [WSLOTS-1:0]                i_wr_req,
  input  logic  [WSLOTS-1:0][    ROW_W-1:0] i_wr_row,
  input  logic  [WSLOTS-1:0][CELL_BITS-1:0] i_wr_data,
  input  link_t [WSLOTS-1:0]                i_wr_link,
  output logic  [WSLOTS-1:0]                o_wr_gnt,

  // Reader slots
  input  logic [RSLOTS-1:0]            i_rd_req,
  input  logic [RSLOTS-1:0][ROW_W-1:0] i_rd_row,
  input  logic [RSLOTS-1:0]            i_rd_access,
  input  logic [RSLOTS-1:0]            i_rd_free,
  input  logic                         i_rd_owe,
  input  logic                         i_rd_first,
  output logic [RSLOTS-1:0]            o_rd_gnt,
  output logic                         o_reader_owed,
  output logic                         o_writer_owed,

  output logic  [CELL_BITS-1:0] o_rd_data,
  output link_t                 o_rd_link,

  output logic             o_free_valid,
  output logic [ROW_W-1:0] o_free_row
);

  localparam int WSEL_W = (WSLOTS > 1) ? $clog2(WSLOTS) : 1;
  localparam int RSEL_W = (RSLOTS > 1) ? $clog2(RSLOTS) : 1;

  // ===========================================================================
  // Arbitration
  // ===========================================================================
  // Writers go first, because an ingress holds only a few cells ahead of its
  // store write while every reader has a prefetch buffer. After one group wins
  // over the other the losers take the next cycle, to bound their wait.
  // A pair member passed over because a writer holds its bank (i_rd_owe) is
  // owed the bank in the same way, as if it had requested and lost.
  // Reader slot 0 goes ahead of the pair writers when the store raises
  // i_rd_first, because egress 0 reads at the upstream link rate with no
  // slack for lost cycles while the pair writers are paced by their credits.
  logic              writer_any;
  logic              reader_any;
  logic [WSEL_W-1:0] writer_sel;
  logic [RSEL_W-1:0] reader_sel;
  logic [RSLOTS-1:0] reader_req;
  logic              reader_owed_r;
  logic              writer_owed_r;
  logic              writer_due;
  logic              reader_turn;

  assign writer_due  = writer_any && writer_owed_r;
  assign reader_turn = reader_any && !writer_due && (reader_owed_r || i_rd_first || !writer_any);
  assign reader_req  = i_rd_first ? RSLOTS'(1) : i_rd_req;

  csw_store_arb #(
    .N(WSLOTS)
  ) u_writer_arb (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_req    (i_wr_req),
    .i_advance(!reader_turn),
    .o_valid  (writer_any),
    .o_sel    (writer_sel)
  );

  // A grant ahead of the writers moves the reader turn past slot 0
  csw_store_arb #(
    .N(RSLOTS)
  ) u_reader_arb (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_req    (reader_req),
    .i_advance(reader_turn),
    .o_valid  (reader_any),
    .o_sel    (reader_sel)
  );

  always_comb begin
    for (int s = 0; s < WSLOTS; s++) begin
      o_wr_gnt[s] = writer_any && !reader_turn && (writer_sel == WSEL_W'(s));
    end
    for (int s = 0; s < RSLOTS; s++) begin
      o_rd_gnt[s] = reader_turn && (reader_sel == RSEL_W'(s));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reader_owed_r <= 1'b0;
      writer_owed_r <= 1'b0;
    end else begin
      reader_owed_r <= (reader_any || i_rd_owe) && !reader_turn;
      writer_owed_r <= writer_any && reader_turn;
    end
  end

  assign o_reader_owed = reader_owed_r;
  assign o_writer_owed = writer_owed_r;

  // ===========================================================================
  // Access mux
  // ===========================================================================
  logic                  ram_ce;
  logic                  ram_we;
  logic  [    ROW_W-1:0] ram_addr;
  logic  [CELL_BITS-1:0] ram_wdata;
  link_t                 ram_wlink;

  // A free-only grant holds the bank for its cycle without a macro access
  assign ram_we       = writer_any && !reader_turn;
  assign ram_ce       = ram_we || (reader_turn && i_rd_access[reader_sel]);
  assign ram_addr     = reader_turn ? i_rd_row[reader_sel] : i_wr_row[writer_sel];
  assign ram_wdata    = i_wr_data[writer_sel];
  assign ram_wlink    = i_wr_link[writer_sel];

  // ===========================================================================
  // Bank-local free
  // ===========================================================================
  assign o_free_valid = reader_turn && i_rd_free[reader_sel];
  assign o_free_row   = i_rd_row[reader_sel];

  // ===========================================================================
  // Cell and link RAMs
  // ===========================================================================
  csw_ram_sp #(
    .DEPTH(ROWS),
    .WIDTH(CELL_BITS)
  ) u_cell_ram (
    .i_clk  (i_clk),
    .i_ce   (ram_ce),
    .i_we   (ram_we),
    .i_addr (ram_addr),
    .i_wdata(ram_wdata),
    .o_rdata(o_rd_data)
  );

  csw_ram_sp #(
    .DEPTH(ROWS),
    .WIDTH(LINK_BITS)
  ) u_link_ram (
    .i_clk  (i_clk),
    .i_ce   (ram_ce),
    .i_we   (ram_we),
    .i_addr (ram_addr),
    .i_wdata(ram_wlink),
    .o_rdata(o_rd_link)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones({o_wr_gnt, o_rd_gnt}) <= 1);
  a_no_idle_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(writer_any || reader_any) || ram_ce || o_free_valid);
  a_reader_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(reader_owed_r && reader_any) || (|o_rd_gnt));
  a_writer_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(writer_owed_r && writer_any) || (|o_wr_gnt));
  a_writer_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(writer_any && !reader_owed_r && !i_rd_first) || (|o_wr_gnt));
  a_first_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_rd_first || (i_rd_req[0] && o_rd_gnt[0]));
  a_first_not_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_rd_first || (!reader_owed_r && !writer_owed_r));
  a_owed_one_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(reader_owed_r && writer_owed_r));
  a_free_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_free_valid || !ram_we);
  a_owe_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rd_owe || (|o_wr_gnt));
`endif

endmodule
