// =============================================================================
// csw_store_bank.sv : one store bank, arbiter and cell/link RAMs
// =============================================================================

module csw_store_bank
  import csw_pkg::*;
#(
  parameter int  REQS    = 12,
  parameter int  WRITERS = 6,
  parameter int  ROWS    = 256,
  localparam int ROW_W   = $clog2(ROWS)
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,

  input  logic [REQS-1:0]                   i_req,
  input  logic [REQS-1:0][ROW_W-1:0]        i_row,
  input  logic [REQS-1:0]                   i_access,
  input  logic [REQS-1:0]                   i_free,
  input  logic [WRITERS-1:0][CELL_BITS-1:0] i_wr_data,
  input  link_t [WRITERS-1:0]               i_wr_link,
  output logic [REQS-1:0]                   o_gnt,

  output logic [CELL_BITS-1:0]              o_rd_data,
  output link_t                             o_rd_link,

  output logic                              o_free_valid,
  output logic [ROW_W-1:0]                  o_free_row
);

  // ===========================================================================
  // Arbitration
  // ===========================================================================
  // Writers go first, because an ingress holds only a few cells ahead of its
  // store write while every reader has a prefetch buffer. After a writer wins
  // over a waiting reader the readers take the next cycle, to bound their wait.
  localparam int READERS = REQS - WRITERS;

  logic [WRITERS-1:0] writer_req;
  logic [READERS-1:0] reader_req;
  logic [WRITERS-1:0] writer_gnt;
  logic [READERS-1:0] reader_gnt;
  logic               reader_owed_r;
  logic               reader_turn;

  assign writer_req  = i_req[WRITERS-1:0];
  assign reader_req  = i_req[REQS-1:WRITERS];
  assign reader_turn = (|reader_req) && (reader_owed_r || !(|writer_req));

  csw_rr_arb #(
    .N (WRITERS)
  ) u_writer_arb (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_req     (writer_req),
    .i_advance (!reader_turn),
    .o_gnt     (writer_gnt)
  );

  csw_rr_arb #(
    .N (READERS)
  ) u_reader_arb (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_req     (reader_req),
    .i_advance (reader_turn),
    .o_gnt     (reader_gnt)
  );

  // Class select
  assign o_gnt = reader_turn ? {reader_gnt, WRITERS'(0)} : {READERS'(0), writer_gnt};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reader_owed_r <= 1'b0;
    end else begin
      reader_owed_r <= (|reader_req) && !reader_turn;
    end
  end

  // ===========================================================================
  // Access mux
  // ===========================================================================
  logic                 ram_ce;
  logic                 ram_we;
  logic [ROW_W-1:0]     ram_addr;
  logic [CELL_BITS-1:0] ram_wdata;
  link_t                ram_wlink;

  // A free-only grant holds the bank for its cycle without a macro access
  assign ram_ce = |(o_gnt & i_access);
  assign ram_we = |o_gnt[WRITERS-1:0];

  // One-hot AND-OR keeps the grant to macro pin path shallow
  always_comb begin
    ram_addr  = '0;
    ram_wdata = '0;
    ram_wlink = '0;
    for (int i = 0; i < REQS; i++) begin
      ram_addr = ram_addr | ({ROW_W{o_gnt[i]}} & i_row[i]);
    end
    for (int w = 0; w < WRITERS; w++) begin
      ram_wdata = ram_wdata | ({CELL_BITS{o_gnt[w]}} & i_wr_data[w]);
      ram_wlink = ram_wlink | ({LINK_BITS{o_gnt[w]}} & i_wr_link[w]);
    end
  end

  // ===========================================================================
  // Bank-local free
  // ===========================================================================
  assign o_free_valid = |(o_gnt & i_free);
  assign o_free_row   = ram_addr;

  // ===========================================================================
  // Cell and link RAMs
  // ===========================================================================
  csw_ram_sp #(
    .DEPTH (ROWS),
    .WIDTH (CELL_BITS)
  ) u_cell_ram (
    .i_clk   (i_clk),
    .i_ce    (ram_ce),
    .i_we    (ram_we),
    .i_addr  (ram_addr),
    .i_wdata (ram_wdata),
    .o_rdata (o_rd_data)
  );

  csw_ram_sp #(
    .DEPTH (ROWS),
    .WIDTH (LINK_BITS)
  ) u_link_ram (
    .i_clk   (i_clk),
    .i_ce    (ram_ce),
    .i_we    (ram_we),
    .i_addr  (ram_addr),
    .i_wdata (ram_wlink),
    .o_rdata (o_rd_link)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_access : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(o_gnt));
  a_no_idle_bank : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |i_req |-> ram_ce || o_free_valid);
  a_writer_access : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_req[WRITERS-1:0] & ~i_access[WRITERS-1:0]) == '0);
  a_writer_no_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_req[WRITERS-1:0] & i_free[WRITERS-1:0]) == '0);
  a_reader_bounded : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reader_owed_r && (|reader_req) |-> (|o_gnt[REQS-1:WRITERS]));
  a_writer_first : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|writer_req) && !reader_owed_r |-> (|o_gnt[WRITERS-1:0]));
`endif

endmodule
