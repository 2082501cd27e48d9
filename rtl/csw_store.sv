// =============================================================================
// csw_store.sv : shared cell store, paired bank slots, free lists, discard
// =============================================================================

module csw_store
  import csw_pkg::*;
#(
  parameter  int PORTS = NUM_PORTS,
  parameter  int CELLS = NUM_CELLS,
  parameter  int BANKS = NUM_BANKS,
  localparam int NW    = PORTS + 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Cell writers: ingress ports, then the local writer
  output logic  [         NW-1:0][ PREALLOC-1:0][CELL_W-1:0] o_pre_cell,
  output logic  [         NW-1:0]                            o_pre_valid,
  output logic  [PREALLOC_UP-1:0][   CELL_W-1:0]             o_pre_up_cell,
  output logic                                               o_pre_up_valid,
  input  logic  [         NW-1:0]                            i_wr_req,
  input  logic  [         NW-1:0][   CELL_W-1:0]             i_wr_cell,
  input  logic  [         NW-1:0][CELL_BITS-1:0]             i_wr_data,
  input  link_t [         NW-1:0]                            i_wr_link,
  input  logic  [         NW-1:0]                            i_wr_pop,
  output logic  [         NW-1:0]                            o_wr_gnt,

  // Cell readers: egress ports
  input  logic   [PORTS-1:0]                i_rd_req,
  input  rd_op_e [PORTS-1:0]                i_rd_op,
  input  logic   [PORTS-1:0][   CELL_W-1:0] i_rd_cell,
  output logic   [PORTS-1:0]                o_rd_gnt,
  output logic   [PORTS-1:0]                o_rd_valid,
  output logic   [PORTS-1:0][CELL_BITS-1:0] o_rd_data,
  output link_t  [PORTS-1:0]                o_rd_link,

  // Head frees of the egress ports
  input  logic [PORTS-1:0]             i_head_free,
  input  logic [PORTS-1:0][CELL_W-1:0] i_head_cell,
  output logic [PORTS-1:0]             o_head_gnt,

  // Chain discard: ingress ports, then csw_err
  input  logic [NW-1:0]                 i_disc_valid,
  input  logic [NW-1:0][    CELL_W-1:0] i_disc_cell0,
  input  logic [NW-1:0][    CELL_W-1:0] i_disc_cell1,
  input  logic [NW-1:0][CELL_CNT_W-1:0] i_disc_cells,
  output logic [NW-1:0]                 o_disc_ready,

  output logic [CELL_W:0] o_free_count
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  // Ports 1 and 2 share one writer slot and one reader slot of every bank,
  // ports 3 and 4 another. Port 0 and the local writer have a slot each.
  // The last reader slot serves the discard engine and the head frees of
  // every egress port, so a head free never takes a cycle from a chain read.
  localparam int ROWS = CELLS / BANKS;
  localparam int ROW_W = $clog2(ROWS);
  localparam int BANK_W = $clog2(BANKS);
  localparam int PAIRS = PORTS / 2;
  localparam int SLOTS = PAIRS + 2;
  localparam int LAST = SLOTS - 1;

  // Port of member m of slot s, or -1
  function automatic int slot_port(input int slot, input int member);
    if (slot == 0) begin
      return (member == 0) ? 0 : -1;
    end
    if (slot == LAST) begin
      return -1;
    end
    return (2 * slot - 1 + member < PORTS) ? 2 * slot - 1 + member : -1;
  endfunction

  function automatic int port_slot(input int port);
    return (port == 0) ? 0 : 1 + (port - 1) / 2;
  endfunction

  function automatic int port_member(input int port);
    return (port == 0) ? 0 : (port - 1) % 2;
  endfunction

  function automatic int writer_slot(input int writer);
    return (writer == NW - 1) ? LAST : port_slot(writer);
  endfunction

  // Egress 0 goes ahead of the pair writers on a bank that owes neither
  // group, never ahead of ingress 0 or the local writer. Both groups' owed
  // flags keep the alternation under contention, so no wait bound grows.
  localparam logic [SLOTS-1:0] PAIR_WRITERS = {1'b0, {(SLOTS - 2) {1'b1}}, 1'b0};

  // ===========================================================================
  // Slot requests
  // ===========================================================================
  // A pair skip depends on which banks the writers take, so it settles late.
  // Every bank arbitrates its readers once for each guess of the pair skips,
  // from request vectors formed per guess, and the real skips pick the
  // grants last.
  localparam int SKIPS = (PORTS - 1) / 2;
  localparam int SKIP_W = (SKIPS > 0) ? SKIPS : 1;
  localparam int GUESSES = 1 << SKIPS;

  logic                                     disc_rd_req;
  rd_op_e                                   disc_rd_op;
  logic   [         CELL_W-1:0]             disc_rd_cell;
  logic                                     disc_rd_gnt;
  logic                                     last_any;
  logic   [            PORTS:0]             last_gnt;
  logic   [$clog2(PORTS+1)-1:0]             last_sel;
  logic   [            PORTS:0][CELL_W-1:0] last_cell;

  assign last_cell = {i_head_cell, disc_rd_cell};

  logic   [SLOTS-1:0]                wr_req;
  logic   [SLOTS-1:0]                wr_sel;
  logic   [SLOTS-1:0][   CELL_W-1:0] wr_cell;
  logic   [SLOTS-1:0][    ROW_W-1:0] wr_row;
  logic   [SLOTS-1:0][CELL_BITS-1:0] wr_data;
  link_t  [SLOTS-1:0]                wr_link;
  logic   [SLOTS-1:0]                wr_gnt;

  logic   [SLOTS-1:0]                rd_req;
  logic   [SLOTS-1:0]                rd_sel;
  logic   [SLOTS-1:0][   CELL_W-1:0] rd_cell;
  logic   [SLOTS-1:0][    ROW_W-1:0] rd_row;
  rd_op_e [SLOTS-1:0]                rd_op;
  logic   [SLOTS-1:0]                rd_access;
  logic   [SLOTS-1:0]                rd_free;
  logic   [SLOTS-1:0]                rd_gnt;
  logic   [SLOTS-1:0]                rd_skip;
  logic   [SLOTS-1:0][   BANK_W-1:0] owe_bank;

  // Bank of every request, and writers picked in their slot
  logic   [   NW-1:0]                wr_pick;
  logic   [   NW-1:0][    BANKS-1:0] wr_bank;
  logic   [PORTS-1:0][    BANKS-1:0] rd_bank;
  logic   [BANKS-1:0]                last_bank;

  always_comb begin
    last_bank = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int w = 0; w < NW; w++) begin
        wr_bank[w][b] = i_wr_req[w] && (i_wr_cell[w][BANK_W-1:0] == BANK_W'(b));
      end
      for (int r = 0; r < PORTS; r++) begin
        rd_bank[r][b] = i_rd_req[r] && (i_rd_cell[r][BANK_W-1:0] == BANK_W'(b));
      end
      for (int k = 0; k <= PORTS; k++) begin
        last_bank[b] = last_bank[b] || (last_gnt[k] && (last_cell[k][BANK_W-1:0] == BANK_W'(b)));
      end
    end
  end

  // Banks of every slot, and of every reader slot for each guess
  logic [  SLOTS-1:0][BANKS-1:0]            slot_wr_bank;
  logic [GUESSES-1:0][SLOTS-1:0][BANKS-1:0] slot_rd_bank;
  logic [GUESSES-1:0][SLOTS-1:0]            guess_sel;
  logic [ SKIP_W-1:0]                       pair_skip;
  logic [GUESSES-1:0]                       guess;

  // Banks a writer takes this cycle, known before any reader pick
  logic [  BANKS-1:0][SLOTS-1:0]            bank_wr_req;
  logic [  BANKS-1:0]                       bank_owed;
  logic [  BANKS-1:0]                       bank_wr_owed;
  logic [  BANKS-1:0]                       bank_first;
  logic [  BANKS-1:0]                       bank_rd_owe;

  // Pair members take turns, picked before the bank arbiters so the grant
  // stays in the request cycle. The turn passes only when the slot is granted.
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    localparam int M0 = slot_port(s, 0);
    localparam int M1 = slot_port(s, 1);
    localparam int WM0 = (s == LAST) ? NW - 1 : M0;

    // Writer slot
    if (M1 >= 0) begin : g_wr_pair
      logic turn_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          turn_r <= 1'b0;
        end else if (wr_gnt[s]) begin
          turn_r <= !wr_sel[s];
        end
      end

      assign wr_sel[s] = i_wr_req[M1] && (!i_wr_req[M0] || turn_r);
      assign wr_req[s] = i_wr_req[M0] || i_wr_req[M1];
      assign wr_cell[s] = wr_sel[s] ? i_wr_cell[M1] : i_wr_cell[M0];
      assign wr_data[s] = wr_sel[s] ? i_wr_data[M1] : i_wr_data[M0];
      assign wr_link[s] = wr_sel[s] ? i_wr_link[M1] : i_wr_link[M0];
      assign wr_pick[M0] = i_wr_req[M0] && !(i_wr_req[M1] && turn_r);
      assign wr_pick[M1] = i_wr_req[M1] && !(i_wr_req[M0] && !turn_r);
      assign slot_wr_bank[s] = (wr_bank[M0] & {BANKS{wr_pick[M0]}})
                             | (wr_bank[M1] & {BANKS{wr_pick[M1]}});
    end else begin : g_wr_one
      assign wr_sel[s]       = 1'b0;
      assign wr_req[s]       = i_wr_req[WM0];
      assign wr_cell[s]      = i_wr_cell[WM0];
      assign wr_data[s]      = i_wr_data[WM0];
      assign wr_link[s]      = i_wr_link[WM0];
      assign wr_pick[WM0]    = i_wr_req[WM0];
      assign slot_wr_bank[s] = wr_bank[WM0];
    end

    // Reader slot
    if (s == LAST) begin : g_rd_disc
      assign rd_sel[s]   = 1'b0;
      assign rd_skip[s]  = 1'b0;
      assign owe_bank[s] = '0;
      assign rd_req[s]   = last_any;
      assign rd_cell[s]  = last_cell[last_sel];
      assign rd_op[s]    = (last_sel == '0) ? disc_rd_op : RD_FREE;

      for (genvar g = 0; g < GUESSES; g++) begin : g_guess
        assign guess_sel[g][s]    = 1'b0;
        assign slot_rd_bank[g][s] = last_bank;
      end
    end else if (M1 >= 0) begin : g_rd_pair
      logic              turn_r;
      logic [       1:0] busy;
      logic [BANK_W-1:0] member_bank;
      logic              writers_win;
      logic              pairs_win;
      logic              skip;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          turn_r <= 1'b0;
        end else if (rd_gnt[s]) begin
          turn_r <= !rd_sel[s];
        end
      end

      // Pass over the preferred member when a writer holds its bank and the
      // other member's bank is free. The cycle was lost to that member anyway,
      // and its bank owes it the next cycle, so its wait does not grow.
      // A member's bank is busy when a picked writer asks for it and the
      // writers win it, compared writer by writer to keep the path short.
      always_comb begin
        for (int m = 0; m < 2; m++) begin
          member_bank = (m == 0) ? i_rd_cell[M0][BANK_W-1:0] : i_rd_cell[M1][BANK_W-1:0];
          writers_win = bank_wr_owed[member_bank] || !bank_owed[member_bank];
          pairs_win   = bank_wr_owed[member_bank] || (!bank_owed[member_bank]
                     && !(i_rd_req[0] && i_rd_cell[0][BANK_W-1:0] == member_bank));
          busy[m] = 1'b0;
          for (int w = 0; w < NW; w++) begin
            busy[m] = busy[m] || (wr_pick[w] && i_wr_cell[w][BANK_W-1:0] == member_bank
                               && (PAIR_WRITERS[writer_slot(w)] ? pairs_win : writers_win));
          end
        end
      end

      assign skip        = i_rd_req[M0] && i_rd_req[M1]
                        && (turn_r ? (busy[1] && !busy[0]) : (busy[0] && !busy[1]));
      assign rd_skip[s] = skip;
      assign owe_bank[s] = turn_r ? i_rd_cell[M1][BANK_W-1:0] : i_rd_cell[M0][BANK_W-1:0];

      assign rd_sel[s] = i_rd_req[M1] && (!i_rd_req[M0] || (turn_r != skip));
      assign rd_req[s] = i_rd_req[M0] || i_rd_req[M1];
      assign rd_cell[s] = rd_sel[s] ? i_rd_cell[M1] : i_rd_cell[M0];
      assign rd_op[s] = rd_sel[s] ? i_rd_op[M1] : i_rd_op[M0];

      // Pick of each guess, the real pick when the guess holds
      for (genvar g = 0; g < GUESSES; g++) begin : g_guess
        localparam logic GUESS_SKIP = 1'((g >> (s - 1)) & 1);

        assign guess_sel[g][s] = i_rd_req[M1] && (!i_rd_req[M0] || (turn_r != GUESS_SKIP));
        assign slot_rd_bank[g][s] = (rd_bank[M0] & {BANKS{!(i_rd_req[M1] && (turn_r != GUESS_SKIP))}})
                                  | (rd_bank[M1] & {BANKS{!(i_rd_req[M0] && (turn_r == GUESS_SKIP))}});
      end
    end else begin : g_rd_one
      assign rd_sel[s]   = 1'b0;
      assign rd_skip[s]  = 1'b0;
      assign owe_bank[s] = '0;
      assign rd_req[s]   = i_rd_req[M0];
      assign rd_cell[s]  = i_rd_cell[M0];
      assign rd_op[s]    = i_rd_op[M0];

      for (genvar g = 0; g < GUESSES; g++) begin : g_guess
        assign guess_sel[g][s]    = 1'b0;
        assign slot_rd_bank[g][s] = rd_bank[M0];
      end
    end

    assign wr_row[s]    = wr_cell[s][BANK_W+:ROW_W];
    assign rd_row[s]    = rd_cell[s][BANK_W+:ROW_W];
    assign rd_access[s] = (rd_op[s] != RD_FREE);
    assign rd_free[s]   = (rd_op[s] != RD_READ);
  end

  // Real guess, from the skips of the pair slots
  if (SKIPS > 0) begin : g_skips
    assign pair_skip = rd_skip[SKIPS:1];
  end else begin : g_no_skips
    assign pair_skip = 1'b0;
  end

  always_comb begin
    for (int g = 0; g < GUESSES; g++) begin
      guess[g] = (32'(pair_skip) == g);
    end
  end

  // Slot grants of each guess, and member grants of the real one
  logic [  BANKS-1:0][GUESSES-1:0][SLOTS-1:0] bank_wr_guess;
  logic [  BANKS-1:0][GUESSES-1:0][SLOTS-1:0] bank_rd_guess;
  logic [GUESSES-1:0][  SLOTS-1:0]            wr_gnt_guess;
  logic [GUESSES-1:0][  SLOTS-1:0]            rd_gnt_guess;

  always_comb begin
    wr_gnt_guess = '0;
    rd_gnt_guess = '0;
    for (int b = 0; b < BANKS; b++) begin
      wr_gnt_guess = wr_gnt_guess | bank_wr_guess[b];
      rd_gnt_guess = rd_gnt_guess | bank_rd_guess[b];
    end
  end

  always_comb begin
    o_wr_gnt   = '0;
    o_rd_gnt   = '0;
    o_head_gnt = '0;
    for (int g = 0; g < GUESSES; g++) begin
      for (int w = 0; w < NW; w++) begin
        if (w == NW - 1) begin
          o_wr_gnt[w] = o_wr_gnt[w] || (guess[g] && wr_gnt_guess[g][LAST]);
        end else begin
          o_wr_gnt[w] = o_wr_gnt[w] || (guess[g] && wr_gnt_guess[g][port_slot(w)] &&
                                        (wr_sel[port_slot(w)] == 1'(port_member(w))));
        end
      end
      for (int r = 0; r < PORTS; r++) begin
        o_rd_gnt[r] = o_rd_gnt[r] || (guess[g] && rd_gnt_guess[g][port_slot(r)] &&
                                      (guess_sel[g][port_slot(r)] == 1'(port_member(r))));
        o_head_gnt[r] = o_head_gnt[r] || (guess[g] && rd_gnt_guess[g][LAST] && last_gnt[r+1]);
      end
    end
  end

  // Discard engine and head frees take turns on the last slot, round robin
  // from the mask upward, and the turn passes only when the slot is granted.
  logic [PORTS:0] last_req;
  logic [PORTS:0] last_mask_r;
  logic [PORTS:0] last_upper;
  logic [PORTS:0] last_below;

  assign last_req   = {i_head_free, disc_rd_req};
  assign last_upper = last_req & last_mask_r;
  assign last_any   = last_req != '0;

  always_comb begin
    last_sel = '0;
    for (int k = 0; k <= PORTS; k++) begin
      last_below = ((PORTS + 1)'(1) << k) - (PORTS + 1)'(1);
      last_gnt[k] = (last_upper != '0) ? last_upper[k] && (last_upper & last_below) == '0
                                       : last_req[k] && (last_req & last_below) == '0;
      last_sel = last_sel | (last_gnt[k] ? $bits(last_sel)'(k) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_mask_r <= '1;
    end else if (rd_gnt[LAST]) begin
      for (int k = 0; k <= PORTS; k++) begin
        last_mask_r[k] <= (last_gnt & (((PORTS + 1)'(1) << k) - (PORTS + 1)'(1))) != '0;
      end
    end
  end

  assign disc_rd_gnt = rd_gnt[LAST] && last_gnt[0];

  // ===========================================================================
  // Banks
  // ===========================================================================
  logic  [BANKS-1:0][    SLOTS-1:0] bank_wr_gnt;
  logic  [BANKS-1:0][    SLOTS-1:0] bank_rd_req;
  logic  [BANKS-1:0][    SLOTS-1:0] bank_rd_gnt;
  logic  [BANKS-1:0][CELL_BITS-1:0] bank_data;
  link_t [BANKS-1:0]                bank_link;
  logic  [BANKS-1:0]                bank_free_valid;
  logic  [BANKS-1:0][    ROW_W-1:0] bank_free_row;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < SLOTS; s++) begin
        bank_wr_req[b][s] = slot_wr_bank[s][b];
      end
      bank_first[b] = rd_bank[0][b]
                   && (bank_wr_req[b] & PAIR_WRITERS) != '0
                   && (bank_wr_req[b] & ~PAIR_WRITERS) == '0
                   && !bank_owed[b] && !bank_wr_owed[b];
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_rd_owe[b] = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        bank_rd_owe[b] = bank_rd_owe[b] || (rd_skip[s] && (owe_bank[s] == BANK_W'(b)));
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < SLOTS; s++) begin
        bank_rd_req[b][s] = 1'b0;
        for (int g = 0; g < GUESSES; g++) begin
          bank_rd_req[b][s] = bank_rd_req[b][s] || (guess[g] && slot_rd_bank[g][s][b]);
        end
      end
    end
  end

  always_comb begin
    wr_gnt = '0;
    rd_gnt = '0;
    for (int b = 0; b < BANKS; b++) begin
      wr_gnt = wr_gnt | bank_wr_gnt[b];
      rd_gnt = rd_gnt | bank_rd_gnt[b];
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [GUESSES-1:0][SLOTS-1:0] rd_req_guess;

    always_comb begin
      for (int g = 0; g < GUESSES; g++) begin
        for (int s = 0; s < SLOTS; s++) begin
          rd_req_guess[g][s] = slot_rd_bank[g][s][b];
        end
      end
    end

    csw_store_bank #(
      .SLOTS  (SLOTS),
      .ROWS   (ROWS),
      .GUESSES(GUESSES)
    ) u_bank (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_req      (bank_wr_req[b]),
      .i_wr_row      (wr_row),
      .i_wr_data     (wr_data),
      .i_wr_link     (wr_link),
      .o_wr_gnt      (bank_wr_gnt[b]),
      .o_wr_guess_gnt(bank_wr_guess[b]),
      .i_rd_req      (bank_rd_req[b]),
      .i_rd_guess_req(rd_req_guess),
      .i_rd_row      (rd_row),
      .i_rd_access   (rd_access),
      .i_rd_free     (rd_free),
      .i_rd_owe      (bank_rd_owe[b]),
      .i_rd_first    (bank_first[b]),
      .o_rd_gnt      (bank_rd_gnt[b]),
      .o_rd_guess_gnt(bank_rd_guess[b]),
      .o_reader_owed (bank_owed[b]),
      .o_writer_owed (bank_wr_owed[b]),
      .o_rd_data     (bank_data[b]),
      .o_rd_link     (bank_link[b]),
      .o_free_valid  (bank_free_valid[b]),
      .o_free_row    (bank_free_row[b])
    );
  end

  // ===========================================================================
  // Read return
  // ===========================================================================
  // The macro output goes through the bank multiplexer straight into the
  // reader's own storage, so the select is the bank of last cycle's grant.
  // Both members of a pair see the same data and link, and the valid only
  // rises for the member that was granted.
  logic  [SLOTS-1:0]                ret_valid_r;
  logic  [SLOTS-1:0]                ret_sel_r;
  logic  [SLOTS-1:0][   BANK_W-1:0] ret_bank_r;
  link_t [SLOTS-1:0]                ret_link;
  logic  [ LAST-1:0][CELL_BITS-1:0] ret_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= '0;
    end else begin
      ret_valid_r <= rd_gnt & rd_access;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      ret_sel_r[s]  <= rd_sel[s];
      ret_bank_r[s] <= rd_cell[s][BANK_W-1:0];
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      ret_link[s] = bank_link[ret_bank_r[s]];
    end
    for (int s = 0; s < LAST; s++) begin
      ret_data[s] = bank_data[ret_bank_r[s]];
    end
  end

  always_comb begin
    for (int r = 0; r < PORTS; r++) begin
      o_rd_valid[r] = ret_valid_r[port_slot(r)] && (ret_sel_r[port_slot(r)] == 1'(port_member(r)));
      o_rd_data[r]  = ret_data[port_slot(r)];
      o_rd_link[r]  = ret_link[port_slot(r)];
    end
  end

  // ===========================================================================
  // Chain discard
  // ===========================================================================
  csw_store_discard #(
    .SOURCES(NW)
  ) u_discard (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_disc_valid(i_disc_valid),
    .i_disc_cell0(i_disc_cell0),
    .i_disc_cell1(i_disc_cell1),
    .i_disc_cells(i_disc_cells),
    .o_disc_ready(o_disc_ready),
    .o_rd_req    (disc_rd_req),
    .o_rd_op     (disc_rd_op),
    .o_rd_cell   (disc_rd_cell),
    .i_rd_gnt    (disc_rd_gnt),
    .i_rd_valid  (ret_valid_r[LAST]),
    .i_rd_link   (ret_link[LAST])
  );

  // ===========================================================================
  // Free lists and preallocation
  // ===========================================================================
  // Writer 0 keeps the lookahead of broadcast copies where the store can
  // back it, and none in the small builds.
  localparam int UP_DEPTH = (CELLS >= 4 * (PORTS * PREALLOC + PREALLOC_UP)) ? PREALLOC_UP : PREALLOC;

  logic [UP_DEPTH-1:0][CELL_W-1:0] up_cell;
  logic                            up_valid;

  csw_store_free #(
    .WRITERS (NW),
    .CELLS   (CELLS),
    .BANKS   (BANKS),
    .UP_DEPTH(UP_DEPTH)
  ) u_free (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .o_pre_cell  (o_pre_cell),
    .o_pre_valid (o_pre_valid),
    .o_up_cell   (up_cell),
    .o_up_valid  (up_valid),
    .i_pop_req   (i_wr_req & i_wr_pop),
    .i_pop       (o_wr_gnt & i_wr_pop),
    .i_free_valid(bank_free_valid),
    .i_free_row  (bank_free_row),
    .o_free_count(o_free_count)
  );

  if (UP_DEPTH == PREALLOC_UP) begin : g_up
    assign o_pre_up_cell  = up_cell;
    assign o_pre_up_valid = up_valid;
  end else begin : g_no_up
    logic unused_up;
    assign unused_up      = ^{up_cell, up_valid};
    assign o_pre_up_cell  = '0;
    assign o_pre_up_valid = 1'b0;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  localparam int ID_W = $clog2(CELLS);

  // Shadow of cells held by chains, of cells written since allocation, and of
  // cells freed by a read whose data is still on its way out
  logic [ CELLS-1:0]            owned_sh;
  logic [ CELLS-1:0]            written_sh;
  logic [ CELLS-1:0]            freed_now;
  logic [RD_LAT-1:0][CELLS-1:0] freed_recent_sh;
  logic [ SLOTS-1:0]            id_range_bad;
  logic [ SLOTS-1:0]            read_unwritten;
  logic [ SLOTS-1:0]            free_unowned;
  logic [    NW-1:0]            write_unowned;
  logic [    NW-1:0]            pop_owned;
  logic [    NW-1:0]            reuse_in_flight;
  logic [ BANKS-1:0]            bank_free_bad;
  logic [ SLOTS-1:0][BANKS-1:0] slot_bank_gnt;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int b = 0; b < BANKS; b++) begin
        slot_bank_gnt[s][b] = bank_wr_gnt[b][s];
      end
    end
  end

  always_comb begin
    freed_now = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (rd_gnt[s] && rd_free[s]) begin
        freed_now[rd_cell[s][ID_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_sh        <= '0;
      written_sh      <= '0;
      freed_recent_sh <= '0;
    end else begin
      owned_sh   <= owned_sh & ~freed_now;
      written_sh <= written_sh & ~freed_now;
      for (int w = 0; w < NW; w++) begin
        if (o_wr_gnt[w]) begin
          written_sh[i_wr_cell[w][ID_W-1:0]] <= 1'b1;
          if (i_wr_pop[w]) begin
            owned_sh[i_wr_cell[w][ID_W-1:0]] <= 1'b1;
          end
        end
      end
      for (int k = RD_LAT - 1; k > 0; k--) begin
        freed_recent_sh[k] <= freed_recent_sh[k-1];
      end
      freed_recent_sh[0] <= freed_now;
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      id_range_bad[s]   = (wr_req[s] && 32'(wr_cell[s]) >= CELLS)
                       || (rd_req[s] && 32'(rd_cell[s]) >= CELLS);
      read_unwritten[s] = rd_gnt[s] && rd_access[s] && !written_sh[rd_cell[s][ID_W-1:0]];
      free_unowned[s] = rd_gnt[s] && rd_free[s] && !owned_sh[rd_cell[s][ID_W-1:0]];
    end
    for (int w = 0; w < NW; w++) begin
      write_unowned[w]   = o_wr_gnt[w] && !i_wr_pop[w] && !owned_sh[i_wr_cell[w][ID_W-1:0]];
      pop_owned[w]       = o_wr_gnt[w] && i_wr_pop[w] && owned_sh[i_wr_cell[w][ID_W-1:0]];
      reuse_in_flight[w] = 1'b0;
      for (int k = 0; k < RD_LAT; k++) begin
        reuse_in_flight[w] = reuse_in_flight[w]
                        || (o_wr_gnt[w] && freed_recent_sh[k][i_wr_cell[w][ID_W-1:0]]);
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      bank_free_bad[b] = bank_free_valid[b] != |(bank_rd_gnt[b] & rd_free);
    end
  end

  // Ownership, one expression each
  a_id_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) id_range_bad == '0);
  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_unwritten == '0);
  a_rewrite_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_unowned == '0);
  a_pop_unowned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_owned == '0);
  a_free_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_unowned == '0);
  a_conserve_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'($countones(
      owned_sh
  )) + 32'(o_free_count) == CELLS);

  // The allocator keeps its own shadow of owned cells, and every owned cell
  // has been written
  a_shadow_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    owned_sh == u_free.owned_sh && written_sh == owned_sh);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wr_gnt & ~i_wr_req) == '0 && (o_rd_gnt & ~i_rd_req) == '0 && (o_head_gnt & ~i_head_free) == '0);
  a_last_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      {o_head_gnt, disc_rd_gnt}
  ) <= 1);
  a_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_free_bad == '0);

  // The port grants of the real guess agree with the banks' real grants
  logic [   NW-1:0] wr_gnt_real;
  logic [PORTS-1:0] rd_gnt_real;
  logic [PORTS-1:0] head_gnt_real;

  always_comb begin
    for (int w = 0; w < NW; w++) begin
      wr_gnt_real[w] = wr_gnt[writer_slot(w)] &&
          (w == NW - 1 || wr_sel[writer_slot(w)] == 1'(port_member(w)));
    end
    for (int r = 0; r < PORTS; r++) begin
      rd_gnt_real[r]   = rd_gnt[port_slot(r)] && (rd_sel[port_slot(r)] == 1'(port_member(r)));
      head_gnt_real[r] = rd_gnt[LAST] && last_gnt[r+1];
    end
  end

  a_guess_real :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_gnt == wr_gnt_real && o_rd_gnt == rd_gnt_real && o_head_gnt == head_gnt_real);

  // A cell freed at its read grant is written again only after its data has
  // been registered, so the allocation pipeline must stay longer than RD_LAT.
  a_reuse_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reuse_in_flight == '0);

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_check
    a_slot_write_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(slot_bank_gnt[s]) <= 1);
  end

  for (genvar w = 0; w < NW; w++) begin : g_writer_check
    a_pop_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_wr_req[w] && i_wr_pop[w]) || (o_pre_valid[w] && i_wr_cell[w] == o_pre_cell[w][0]));
  end

  for (genvar r = 0; r < PORTS; r++) begin : g_reader_check
    a_rd_op_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_rd_req[r] || i_rd_op[r] inside {RD_READ, RD_READ_FREE, RD_FREE});
  end

  // Sequences run in simulation only, because Yosys proves one-expression
  // properties alone. The formal harness assumes the holds as input rules.
`ifndef FORMAL
  for (genvar w = 0; w < NW; w++) begin : g_writer_hold
    a_write_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_req[w] && !o_wr_gnt[w] |=> i_wr_req[w]
        && $stable(
        i_wr_cell[w]
    ) && $stable(
        i_wr_pop[w]
    ));
  end

  for (genvar r = 0; r < PORTS; r++) begin : g_reader_seq
    a_read_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_gnt[r] && i_rd_op[r] != RD_FREE |-> ##RD_LAT o_rd_valid[r]);
    a_read_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid[r] |-> $past(
        o_rd_gnt[r] && i_rd_op[r] != RD_FREE, RD_LAT
    ));
    a_head_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_free[r] && !o_head_gnt[r] |=> i_head_free[r] && $stable(
        i_head_cell[r]
    ));
  end
`endif
`endif

endmodule
