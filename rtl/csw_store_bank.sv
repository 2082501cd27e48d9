// =============================================================================
// csw_store_bank.sv : one store bank, slot arbiter and cell/link RAMs
// =============================================================================

module csw_store_bank
  import csw_pkg::*;
#(
  parameter  int SLOTS   = 4,
  parameter  int ROWS    = 256,
  parameter  int GUESSES = 1,
  localparam int ROW_W   = $clog2(ROWS)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Writer slots
  input  logic  [  SLOTS-1:0]                i_wr_req,
  input  logic  [  SLOTS-1:0][    ROW_W-1:0] i_wr_row,
  input  logic  [  SLOTS-1:0][CELL_BITS-1:0] i_wr_data,
  input  link_t [  SLOTS-1:0]                i_wr_link,
  output logic  [  SLOTS-1:0]                o_wr_gnt,
  output logic  [GUESSES-1:0][    SLOTS-1:0] o_wr_guess_gnt,

  // Reader slots, and their requests for each guess of the pair skips
  input  logic [  SLOTS-1:0]            i_rd_req,
  input  logic [GUESSES-1:0][SLOTS-1:0] i_rd_guess_req,
  input  logic [  SLOTS-1:0][ROW_W-1:0] i_rd_row,
  input  logic [  SLOTS-1:0]            i_rd_access,
  input  logic [  SLOTS-1:0]            i_rd_free,
  input  logic                          i_rd_owe,
  input  logic                          i_rd_first,
  output logic [  SLOTS-1:0]            o_rd_gnt,
  output logic [GUESSES-1:0][SLOTS-1:0] o_rd_guess_gnt,
  output logic                          o_reader_owed,
  output logic                          o_writer_owed,

  output logic  [CELL_BITS-1:0] o_rd_data,
  output link_t                 o_rd_link,

  output logic             o_free_valid,
  output logic [ROW_W-1:0] o_free_row
);

  localparam int SEL_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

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
  //
  // The pair skips settle late, so the readers are also arbitrated once for
  // every guess of them, and the store picks the grants of the real guess.
  logic                          writer_any;
  logic [  SLOTS-1:0]            writer_mask_r;
  logic [  SEL_W-1:0]            writer_sel;
  logic [  SLOTS-1:0]            writer_gnt;
  logic [  SLOTS-1:0]            reader_mask_r;
  logic [  SLOTS-1:0]            reader_req;
  logic [  SLOTS-1:0]            reader_gnt;
  logic [GUESSES-1:0][SLOTS-1:0] guess_req;
  logic [GUESSES-1:0][SLOTS-1:0] guess_gnt;
  logic                          reader_any;
  logic                          reader_turn;
  logic [  SEL_W-1:0]            reader_sel;
  logic                          reader_owed_r;
  logic                          writer_owed_r;
  logic                          writer_due;
  logic                          reader_may;

  // One-hot round robin from the mask upward, then wrap to the lowest request.
  // The mask marks the slots at or above the priority position.
  function automatic logic [SLOTS-1:0] round_robin(input logic [SLOTS-1:0] request,
                                                   input logic [SLOTS-1:0] mask);
    logic [SLOTS-1:0] upper;
    logic [SLOTS-1:0] below;

    upper = request & mask;
    for (int i = 0; i < SLOTS; i++) begin
      below = (SLOTS'(1) << i) - SLOTS'(1);
      round_robin[i] = (upper != '0) ? upper[i] && (upper & below) == '0
                                     : request[i] && (request & below) == '0;
    end
  endfunction

  assign writer_any = i_wr_req != '0;
  assign writer_due = writer_any && writer_owed_r;
  assign reader_may = !writer_due && (reader_owed_r || i_rd_first || !writer_any);

  // Writer round robin
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      writer_mask_r <= '1;
    end else if (!reader_turn && writer_any) begin
      for (int i = 0; i < SLOTS; i++) begin
        writer_mask_r[i] <= (writer_gnt & ((SLOTS'(1) << i) - SLOTS'(1))) != '0;
      end
    end
  end

  assign writer_gnt = round_robin(i_wr_req, writer_mask_r);

  always_comb begin
    writer_sel = '0;
    for (int i = 0; i < SLOTS; i++) begin
      writer_sel = writer_sel | (writer_gnt[i] ? SEL_W'(i) : '0);
    end
  end

  // Real grant, for the bank's own state and access
  assign reader_req  = i_rd_first ? SLOTS'(1) : i_rd_req;
  assign reader_any  = reader_req != '0;
  assign reader_turn = reader_any && reader_may;
  assign reader_gnt  = round_robin(reader_req, reader_mask_r);
  assign o_rd_gnt    = reader_gnt & {SLOTS{reader_turn}};
  assign o_wr_gnt    = writer_gnt & {SLOTS{!reader_turn}};

  always_comb begin
    reader_sel = '0;
    for (int i = 0; i < SLOTS; i++) begin
      reader_sel = reader_sel | (reader_gnt[i] ? SEL_W'(i) : '0);
    end
  end

  // The same grant for every guess, for the grant outputs only
  always_comb begin
    for (int g = 0; g < GUESSES; g++) begin
      guess_req[g]      = i_rd_first ? SLOTS'(1) : i_rd_guess_req[g];
      guess_gnt[g]      = round_robin(guess_req[g], reader_mask_r);
      o_rd_guess_gnt[g] = guess_gnt[g] & {SLOTS{guess_req[g] != '0 && reader_may}};
      o_wr_guess_gnt[g] = writer_gnt & {SLOTS{!(guess_req[g] != '0 && reader_may)}};
    end
  end

  // A grant ahead of the writers moves the reader turn past slot 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reader_mask_r <= '1;
    end else if (reader_turn) begin
      for (int i = 0; i < SLOTS; i++) begin
        reader_mask_r[i] <= (reader_gnt & ((SLOTS'(1) << i) - SLOTS'(1))) != '0;
      end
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
  a_reader_mask_thermometer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (reader_mask_r & (reader_mask_r << 1)) == (reader_mask_r << 1) || reader_mask_r == '0);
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
