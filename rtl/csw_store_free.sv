// =============================================================================
// csw_store_free.sv : per-bank free lists and writer preallocation
// =============================================================================

module csw_store_free
  import csw_pkg::*;
#(
  parameter  int WRITERS  = 6,
  parameter  int CELLS    = 1024,
  parameter  int BANKS    = 4,
  parameter  int UP_DEPTH = PREALLOC,              // cells held by writer 0
  localparam int COUNT_W  = CELL_W + 1,
  localparam int ROW_W    = $clog2(CELLS / BANKS)
) (
  input logic i_clk,
  input logic i_rst_n,

  output logic [ WRITERS-1:0][PREALLOC-1:0][CELL_W-1:0] o_pre_cell,
  output logic [ WRITERS-1:0]                           o_pre_valid,
  output logic [UP_DEPTH-1:0][  CELL_W-1:0]             o_up_cell,
  output logic                                          o_up_valid,
  input  logic [ WRITERS-1:0]                           i_pop_req,
  input  logic [ WRITERS-1:0]                           i_pop,

  input logic [BANKS-1:0]            i_free_valid,
  input logic [BANKS-1:0][ROW_W-1:0] i_free_row,

  output logic [COUNT_W-1:0] o_free_count
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int ROWS = CELLS / BANKS;
  localparam int BANK_W = $clog2(BANKS);
  localparam int LANES = 2;  // rows per list word
  localparam int WORD_W = LANES * ROW_W;
  localparam int LIST_WORDS = (ROWS / LANES > 2) ? ROWS / LANES : 2;
  localparam int LIST_W = $clog2(LIST_WORDS);
  localparam int HELD = (WRITERS - 1) * PREALLOC + UP_DEPTH;
  localparam int DEPTH_MAX = (UP_DEPTH > PREALLOC) ? UP_DEPTH : PREALLOC;

  // Writers start with cells 0 to HELD-1 when the store is large enough, so
  // o_pre_valid is high in the first cycle after reset.
  localparam bit PRELOAD = (2 * HELD <= CELLS);

  // Rows of a bank taken by the preload, where its counter starts
  function automatic int fresh_start(input int bank);
    return PRELOAD ? (HELD - bank + BANKS - 1) / BANKS : 0;
  endfunction

  // Writer 0 holds a deeper lookahead for the copies of a broadcast
  function automatic int depth(input int writer);
    return (writer == 0) ? UP_DEPTH : PREALLOC;
  endfunction

  function automatic int first_held(input int writer);
    return (writer == 0) ? 0 : UP_DEPTH + (writer - 1) * PREALLOC;
  endfunction

  // ===========================================================================
  // Free lists
  // ===========================================================================
  // A freed row is registered, then goes to an empty lane of the out stage,
  // or to the in stage when the out stage is full. A second row completes a
  // word for the list RAM. An empty out stage is refilled from the in stage,
  // or from the RAM when nothing is staged. Until its counter wraps a bank
  // also hands out fresh rows, so the RAM is never initialised.
  logic [BANKS-1:0]                        head_valid;
  logic [BANKS-1:0][ ROW_W-1:0]            head_row;
  logic [BANKS-1:0]                        take;

  logic [BANKS-1:0]                        fr_valid_r;
  logic [BANKS-1:0][ ROW_W-1:0]            fr_row_r;
  logic [BANKS-1:0]                        in_valid_r;
  logic [BANKS-1:0][ ROW_W-1:0]            in_row_r;
  logic [BANKS-1:0][ LANES-1:0][ROW_W-1:0] out_row_r;
  logic [BANKS-1:0][ LANES-1:0]            out_mask_r;
  logic [BANKS-1:0][  LIST_W:0]            words_r;
  logic [BANKS-1:0]                        rd_pending_r;
  logic [BANKS-1:0][   ROW_W:0]            fresh_r;

  logic [BANKS-1:0]                        ram_write;
  logic [BANKS-1:0]                        ram_read;
  logic [BANKS-1:0][WORD_W-1:0]            ram_rdata;
  logic [BANKS-1:0][ LANES-1:0]            out_first;

  for (genvar b = 0; b < BANKS; b++) begin : g_list
    logic              out_empty;
    logic              out_full;
    logic              to_in;
    logic              fresh_left;
    logic [LIST_W-1:0] ram_addr;
    logic [ LANES-1:0] load_in;
    logic [ LANES-1:0] load_free;
    logic [ LANES-1:0] mask_kept;
    logic [ LANES-1:0] mask_taken;

    assign out_empty = (out_mask_r[b] == '0);
    assign out_full = (out_mask_r[b] == '1);
    assign fresh_left = !fresh_r[b][ROW_W];

    // Lowest out lane first, then the counter
    assign out_first[b] = {out_mask_r[b][1] && !out_mask_r[b][0], out_mask_r[b][0]};
    assign head_valid[b] = !out_empty || fresh_left;
    assign head_row[b]   = out_mask_r[b][0] ? out_row_r[b][0]
                         : out_mask_r[b][1] ? out_row_r[b][1] : fresh_r[b][ROW_W-1:0];

    // Staging moves and RAM traffic depend on registered state only. A read
    // is issued into an empty out stage, so the word it returns has room.
    assign to_in = rd_pending_r[b] || out_full;
    assign ram_write[b] = to_in && fr_valid_r[b] && in_valid_r[b];
    assign ram_read[b]  = out_empty && !rd_pending_r[b] && !fr_valid_r[b] && !in_valid_r[b]
                       && (words_r[b] != '0);
    assign ram_addr = ram_write[b] ? words_r[b][LIST_W-1:0] : LIST_W'(words_r[b] - 1'b1);

    always_comb begin
      for (int k = 0; k < LANES; k++) begin
        if (out_empty) begin
          load_in[k]   = (k == 0) && in_valid_r[b];
          load_free[k] = fr_valid_r[b] && ((k == 0) != in_valid_r[b]);
        end else begin
          load_in[k]   = !out_mask_r[b][k] && !fr_valid_r[b] && in_valid_r[b];
          load_free[k] = !out_mask_r[b][k] && fr_valid_r[b];
        end
        load_in[k]   = load_in[k] && !rd_pending_r[b];
        load_free[k] = load_free[k] && !rd_pending_r[b];
      end
    end

    // Both outcomes of an allocation, so the late take only selects
    assign mask_kept = rd_pending_r[b] ? '1 : out_mask_r[b] | load_in | load_free;
    assign mask_taken = rd_pending_r[b] ? '1 : (out_mask_r[b] & ~out_first[b]) | load_in | load_free;

    csw_ram_sp #(
      .DEPTH(LIST_WORDS),
      .WIDTH(WORD_W)
    ) u_list_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_write[b] || ram_read[b]),
      .i_we   (ram_write[b]),
      .i_addr (ram_addr),
      .i_wdata({fr_row_r[b], in_row_r[b]}),
      .o_rdata(ram_rdata[b])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fr_valid_r[b]   <= 1'b0;
        in_valid_r[b]   <= 1'b0;
        out_mask_r[b]   <= '0;
        words_r[b]      <= '0;
        rd_pending_r[b] <= 1'b0;
        fresh_r[b]      <= (ROW_W + 1)'(fresh_start(b));
      end else begin
        fr_valid_r[b]   <= i_free_valid[b];
        rd_pending_r[b] <= ram_read[b];

        if (to_in) begin
          if (fr_valid_r[b]) begin
            in_valid_r[b] <= !in_valid_r[b];
          end
        end else if (|load_in) begin
          in_valid_r[b] <= 1'b0;
        end

        out_mask_r[b] <= take[b] ? mask_taken : mask_kept;

        if (ram_write[b]) begin
          words_r[b] <= words_r[b] + 1'b1;
        end else if (ram_read[b]) begin
          words_r[b] <= words_r[b] - 1'b1;
        end

        if (take[b] && out_empty) begin
          fresh_r[b] <= fresh_r[b] + 1'b1;
        end
      end
    end

    // Row registers, qualified by their valid and mask fields
    always_ff @(posedge i_clk) begin
      fr_row_r[b] <= i_free_row[b];
      if (to_in && fr_valid_r[b] && !in_valid_r[b]) begin
        in_row_r[b] <= fr_row_r[b];
      end
      for (int k = 0; k < LANES; k++) begin
        if (rd_pending_r[b] || load_in[k] || load_free[k]) begin
          out_row_r[b][k] <= rd_pending_r[b] ? ram_rdata[b][k*ROW_W+:ROW_W]
                           : load_in[k]      ? in_row_r[b] : fr_row_r[b];
        end
      end
    end
  end

  // ===========================================================================
  // Writer preallocation
  // ===========================================================================
  logic [WRITERS-1:0][DEPTH_MAX-1:0][CELL_W-1:0] slot_r;
  logic [WRITERS-1:0][DEPTH_MAX-1:0][CELL_W-1:0] slot_nxt;
  logic [WRITERS-1:0][DEPTH_MAX-1:0]             held_r;
  logic [WRITERS-1:0][DEPTH_MAX-1:0]             held_nxt;
  logic [WRITERS-1:0][   BANK_W-1:0]             pref_r;
  logic [WRITERS-1:0][   BANK_W-1:0]             pref_nxt;

  logic [WRITERS-1:0]                            full;
  logic [WRITERS-1:0]                            needy;
  logic [WRITERS-1:0]                            asking;
  logic [WRITERS-1:0]                            picked;
  logic [WRITERS-1:0]                            push;
  logic [WRITERS-1:0][   CELL_W-1:0]             push_cell;
  logic [  BANKS-1:0][  WRITERS-1:0]             offer;
  logic [  BANKS-1:0][  WRITERS-1:0]             pick;

  always_comb begin
    for (int w = 0; w < WRITERS; w++) begin
      o_pre_cell[w] = slot_r[w][PREALLOC-1:0];
    end
  end

  assign o_up_cell  = slot_r[0][UP_DEPTH-1:0];
  assign o_up_valid = held_r[0][UP_DEPTH-1];

  // Writer demand
  always_comb begin
    for (int w = 0; w < WRITERS; w++) begin
      o_pre_valid[w] = held_r[w][PREALLOC-1];
      full[w]        = held_r[w][depth(w)-1];
      needy[w]       = !full[w] || i_pop_req[w];
    end
  end

  // A store too small to fill every writer serves the lowest needy writer
  // alone, so at least one writer reaches a full set instead of all stalling.
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int w = 0; w < WRITERS; w++) begin
      asking[w] = needy[w] && (PRELOAD || !seen);
      seen      = seen || needy[w];
    end
  end

  // Each writer asks only the bank it prefers. Priority rotates over the
  // writers every cycle, the same for every bank, so a waiting writer is
  // first within WRITERS cycles. The pick does not wait for this cycle's
  // write grants: a full writer takes its cell only if its pop is granted,
  // which keeps the grant out of the priority logic.
  logic [WRITERS-1:0] prio_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_r <= '1;
    end else begin
      prio_r <= (prio_r[WRITERS-2:0] == '0) ? '1 : prio_r << 1;
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [WRITERS-1:0] upper;
      logic [WRITERS-1:0] ranked;
      logic               seen;
      for (int w = 0; w < WRITERS; w++) begin
        offer[b][w] = asking[w] && head_valid[b] && (pref_r[w] == BANK_W'(b));
      end
      upper  = offer[b] & prio_r;
      ranked = (|upper) ? upper : offer[b];
      seen   = 1'b0;
      for (int w = 0; w < WRITERS; w++) begin
        pick[b][w] = ranked[w] && !seen;
        seen       = seen || ranked[w];
      end
    end
  end

  // A writer with a full set takes a cell only when its pop is granted. The
  // grant arrives late, so the pop is the last term of every update below.
  always_comb begin
    for (int w = 0; w < WRITERS; w++) begin
      picked[w] = 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        picked[w] = picked[w] | pick[b][w];
      end
      push[w]      = picked[w] && (!full[w] || i_pop[w]);
      push_cell[w] = CELL_W'({head_row[pref_r[w]], pref_r[w]});
    end
    for (int b = 0; b < BANKS; b++) begin
      take[b] = |(pick[b] & ~full) || |(pick[b] & i_pop);
    end
  end

  // Shift out on pop, append on push. held_r marks the filled slots from
  // slot 0 up. The state with and without the pop is built for each writer,
  // and the pop picks one. Slots past a writer's depth are masked empty, so
  // synthesis can drop their flops.
  always_comb begin
    for (int w = 0; w < WRITERS; w++) begin
      logic [DEPTH_MAX-1:0]             held_shift;
      logic [DEPTH_MAX-1:0]             insert_kept;
      logic [DEPTH_MAX-1:0]             insert_shifted;
      logic [DEPTH_MAX-1:0][CELL_W-1:0] slot_kept;
      logic [DEPTH_MAX-1:0][CELL_W-1:0] slot_shifted;
      held_shift = held_r[w] >> 1;
      for (int k = 0; k < DEPTH_MAX; k++) begin
        insert_kept[k] = (k < depth(w)) && picked[w] && !full[w] && !held_r[w][k] &&
            (k == 0 || held_r[w][(k>0)?k-1 : 0]);
        insert_shifted[k] = (k < depth(w)) && picked[w] && !held_shift[k] &&
            (k == 0 || held_shift[(k>0)?k-1 : 0]);
        slot_kept[k] = insert_kept[k] ? push_cell[w] : slot_r[w][k];
        slot_shifted[k] = (k < depth(w) - 1) ? slot_r[w][(k<DEPTH_MAX-1)?k+1 : k] : slot_r[w][k];
        if (insert_shifted[k]) begin
          slot_shifted[k] = push_cell[w];
        end
      end
      slot_nxt[w] = i_pop[w] ? slot_shifted : slot_kept;
      held_nxt[w] = (i_pop[w] ? (held_shift | insert_shifted) : (held_r[w] | insert_kept))
          & DEPTH_MAX'((1 << depth(w)) - 1);
    end
  end

  // Move to the next bank after each cell, or past a bank with nothing to give
  always_comb begin
    for (int w = 0; w < WRITERS; w++) begin
      pref_nxt[w] = pref_r[w];
      if (push[w] || (needy[w] && !head_valid[pref_r[w]])) begin
        pref_nxt[w] = pref_r[w] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Free count
  // ===========================================================================
  localparam int DELTA_W = $clog2(WRITERS + BANKS + 1) + 1;

  logic [COUNT_W-1:0] count_r;
  logic [WRITERS-1:0] pop_r;
  logic [DELTA_W-1:0] free_delta;

  // The pops and frees come from the grants late in the cycle, so they are
  // registered as they are and counted in the next cycle. count_r holds the
  // count before them, and the output adds them back from registers alone.
  assign free_delta   = DELTA_W'($countones(fr_valid_r)) - DELTA_W'($countones(pop_r));
  assign o_free_count = count_r + COUNT_W'(signed'(free_delta));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= COUNT_W'(CELLS);
      pop_r   <= '0;
    end else begin
      count_r <= o_free_count;
      pop_r   <= i_pop;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int w = 0; w < WRITERS; w++) begin
        held_r[w] <= PRELOAD ? DEPTH_MAX'((1 << depth(w)) - 1) : '0;
        pref_r[w] <= PRELOAD ? BANK_W'(first_held(w) + depth(w)) : BANK_W'(w);
        for (int k = 0; k < DEPTH_MAX; k++) begin
          slot_r[w][k] <= (PRELOAD && k < depth(w)) ? CELL_W'(first_held(w) + k) : '0;
        end
      end
    end else begin
      held_r <= held_nxt;
      pref_r <= pref_nxt;
      slot_r <= slot_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  localparam int ID_W = $clog2(CELLS);
  localparam int REFILL_BOUND = 64;

  // Shadow of every cell's state, and a copy of each list RAM
  logic [  CELLS-1:0] free_sh;
  logic [  CELLS-1:0] held_sh;
  logic [  CELLS-1:0] owned_sh;
  logic [ WORD_W-1:0] list_sh        [  BANKS] [LIST_WORDS];

  logic [        1:0] free_seen      [  CELLS];
  logic [        1:0] held_seen      [  CELLS];
  logic [  CELLS-1:0] conserve_bad;
  logic [  CELLS-1:0] shadow_bad;
  logic [WRITERS-1:0] push_not_free;
  logic [WRITERS-1:0] pop_not_held;
  logic [  BANKS-1:0] free_not_owned;
  logic [COUNT_W-1:0] list_rows;
  logic [WRITERS-1:0] refill_late;
  int                 short_cycles   [WRITERS];

  function automatic logic [ID_W-1:0] cell_id(input logic [BANK_W-1:0] bank,
                                              input logic [ROW_W-1:0] row);
    return ID_W'({row, bank});
  endfunction

  function automatic logic [1:0] bump(input logic [1:0] count);
    return (count == 2'd3) ? count : count + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_sh  <= '1;
      held_sh  <= '0;
      owned_sh <= '0;
      if (PRELOAD) begin
        for (int c = 0; c < HELD; c++) begin
          free_sh[c] <= 1'b0;
          held_sh[c] <= 1'b1;
        end
      end
    end else begin
      for (int w = 0; w < WRITERS; w++) begin
        if (i_pop[w]) begin
          held_sh[slot_r[w][0][ID_W-1:0]]  <= 1'b0;
          owned_sh[slot_r[w][0][ID_W-1:0]] <= 1'b1;
        end
        if (push[w]) begin
          free_sh[push_cell[w][ID_W-1:0]] <= 1'b0;
          held_sh[push_cell[w][ID_W-1:0]] <= 1'b1;
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        if (i_free_valid[b]) begin
          owned_sh[cell_id(BANK_W'(b), i_free_row[b])] <= 1'b0;
          free_sh[cell_id(BANK_W'(b), i_free_row[b])]  <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (ram_write[b]) begin
        list_sh[b][words_r[b][LIST_W-1:0]] <= {fr_row_r[b], in_row_r[b]};
      end
    end
  end

  // Where each free row and each held cell sits now
  always_comb begin
    for (int c = 0; c < CELLS; c++) begin
      free_seen[c] = '0;
      held_seen[c] = '0;
    end
    list_rows = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        if (32'(fresh_r[b]) <= r) begin
          free_seen[cell_id(BANK_W'(b), ROW_W'(r))] =
              bump(free_seen[cell_id(BANK_W'(b), ROW_W'(r))]);
          list_rows = list_rows + 1'b1;
        end
      end
      if (fr_valid_r[b]) begin
        free_seen[cell_id(BANK_W'(b), fr_row_r[b])] =
            bump(free_seen[cell_id(BANK_W'(b), fr_row_r[b])]);
        list_rows = list_rows + 1'b1;
      end
      if (in_valid_r[b]) begin
        free_seen[cell_id(BANK_W'(b), in_row_r[b])] =
            bump(free_seen[cell_id(BANK_W'(b), in_row_r[b])]);
        list_rows = list_rows + 1'b1;
      end
      for (int k = 0; k < LANES; k++) begin
        if (out_mask_r[b][k]) begin
          free_seen[cell_id(BANK_W'(b), out_row_r[b][k])] =
              bump(free_seen[cell_id(BANK_W'(b), out_row_r[b][k])]);
          list_rows = list_rows + 1'b1;
        end
      end
      for (int a = 0; a < LIST_WORDS; a++) begin
        if (a < 32'(words_r[b]) + 32'(rd_pending_r[b])) begin
          for (int k = 0; k < LANES; k++) begin
            free_seen[cell_id(BANK_W'(b), list_sh[b][a][k*ROW_W+:ROW_W])] =
                bump(free_seen[cell_id(BANK_W'(b), list_sh[b][a][k*ROW_W+:ROW_W])]);
            list_rows = list_rows + 1'b1;
          end
        end
      end
    end
    for (int w = 0; w < WRITERS; w++) begin
      for (int k = 0; k < DEPTH_MAX; k++) begin
        if (held_r[w][k]) begin
          held_seen[slot_r[w][k][ID_W-1:0]] = bump(held_seen[slot_r[w][k][ID_W-1:0]]);
        end
      end
    end
    for (int c = 0; c < CELLS; c++) begin
      conserve_bad[c] = (32'(free_seen[c]) + 32'(held_seen[c]) + 32'(owned_sh[c])) != 1;
      shadow_bad[c]   = (free_seen[c] != 2'(free_sh[c])) || (held_seen[c] != 2'(held_sh[c]));
    end
    for (int w = 0; w < WRITERS; w++) begin
      push_not_free[w] = push[w] && !free_sh[push_cell[w][ID_W-1:0]];
      pop_not_held[w]  = i_pop[w] && !held_sh[slot_r[w][0][ID_W-1:0]];
    end
    for (int b = 0; b < BANKS; b++) begin
      free_not_owned[b] = i_free_valid[b] && !owned_sh[cell_id(BANK_W'(b), i_free_row[b])];
    end
  end

  // Refill watchdog, only while the lists have rows to give
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WRITERS; w++) begin
      if (!i_rst_n || o_pre_valid[w] || list_rows == '0 || !(PRELOAD || w == 0)) begin
        short_cycles[w] <= 0;
      end else begin
        short_cycles[w] <= short_cycles[w] + 1;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < WRITERS; w++) begin
      refill_late[w] = short_cycles[w] > REFILL_BOUND;
    end
  end

  // Every cell is free, held or owned, in exactly one place
  a_conserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) conserve_bad == '0);
  a_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_bad == '0);
  a_push_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_not_free == '0);
  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_not_held == '0);
  a_free_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_not_owned == '0);
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_free_count == COUNT_W'(CELLS - $countones(
      owned_sh
  )));
  a_refill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refill_late == '0);

  // With every writer's cells backed, a short writer always finds a row
  if (PRELOAD) begin : g_backed
    a_alloc_backed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_free_count < COUNT_W'(HELD) || (&o_pre_valid) || list_rows != '0);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_check
    a_load_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !rd_pending_r[b] || out_mask_r[b] == '0);
    a_list_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(words_r[b]) <= LIST_WORDS && !(ram_write[b] && ram_read[b]));
    a_take_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !take[b] || head_valid[b]);
  end

  for (genvar w = 0; w < WRITERS; w++) begin : g_writer_check
    a_pop_filled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop[w] || held_r[w][0]);
    a_pop_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop[w] || i_pop_req[w]);
    a_held_packed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((held_r[w] & (held_r[w] + 1'b1)) == '0)
      && ((held_r[w] & ~DEPTH_MAX'((1 << depth(
        w
    )) - 1)) == '0));
  end
`endif

endmodule
