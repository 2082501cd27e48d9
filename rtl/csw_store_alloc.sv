// =============================================================================
// csw_store_alloc.sv : free map, cell allocation and writer preallocation
// =============================================================================

module csw_store_alloc
  import csw_pkg::*;
#(
  parameter int  WRITERS = 6,
  parameter int  CELLS   = 1024,
  parameter int  BANKS   = 4,
  localparam int COUNT_W = CELL_W + 1,
  localparam int ROW_W   = $clog2(CELLS / BANKS)
) (
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,

  output logic [WRITERS-1:0][PREALLOC-1:0][CELL_W-1:0] o_pre_cell,
  output logic [WRITERS-1:0]                           o_pre_valid,
  input  logic [WRITERS-1:0]                           i_pop_req,
  input  logic [WRITERS-1:0]                           i_pop,

  input  logic [BANKS-1:0]                             i_free_valid,
  input  logic [BANKS-1:0][ROW_W-1:0]                  i_free_row,

  output logic [COUNT_W-1:0]                           o_free_count
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int ROWS       = CELLS / BANKS;
  localparam int BANK_W     = $clog2(BANKS);
  localparam int GROUP_ROWS = (ROWS > 16) ? 16 : ROWS;
  localparam int GROUPS     = ROWS / GROUP_ROWS;
  localparam int GROUP_W    = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int SLOT_W     = $clog2(GROUP_ROWS);
  localparam int FILL_W     = $clog2(PREALLOC + 1);
  localparam int HELD       = WRITERS * PREALLOC;

  // Writers start with cells 0 to HELD-1 when the store is large enough, so
  // o_pre_valid is high in the first cycle after reset.
  localparam bit PRELOAD    = (2 * HELD <= CELLS);

  typedef logic [BANKS-1:0][ROWS-1:0] map_t;

  // Candidates start on the first row clear of the writers' cells
  localparam int CAND_RESET_ROW = PRELOAD ? (HELD + BANKS - 1) / BANKS : 0;

  function automatic map_t free_reset();
    map_t map;
    map = '1;
    if (PRELOAD) begin
      for (int c = 0; c < HELD; c++) begin
        map[c % BANKS][c / BANKS] = 1'b0;
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      map[b][CAND_RESET_ROW] = 1'b0;
    end
    return map;
  endfunction

  localparam map_t FREE_RESET = free_reset();

  function automatic logic [CELL_W-1:0] cell_id(input logic [BANK_W-1:0] bank,
                                               input logic [ROW_W-1:0]  row);
    return CELL_W'({row, bank});
  endfunction

  function automatic logic [SLOT_W-1:0] first_slot(input logic [GROUP_ROWS-1:0] bits);
    logic [SLOT_W-1:0] slot;
    slot = '0;
    for (int i = GROUP_ROWS - 1; i >= 0; i--) begin
      if (bits[i]) begin
        slot = SLOT_W'(i);
      end
    end
    return slot;
  endfunction

  function automatic logic [GROUP_W-1:0] first_group(input logic [GROUPS-1:0] bits);
    logic [GROUP_W-1:0] group;
    group = '0;
    for (int i = GROUPS - 1; i >= 0; i--) begin
      if (bits[i]) begin
        group = GROUP_W'(i);
      end
    end
    return group;
  endfunction

  // ===========================================================================
  // Free map
  // ===========================================================================
  map_t                                     free_r;
  map_t                                     free_nxt;
  logic [COUNT_W-1:0]                       free_count_r;
  logic [COUNT_W-1:0]                       free_count_nxt;

  // ===========================================================================
  // Find first free, two stages
  // ===========================================================================
  // Stage one summarises each group of rows from the current map. Stage two
  // picks a group from that one-cycle-old summary, so it masks the group of
  // the row allocated at the last edge, the only row that can have gone.
  logic [BANKS-1:0][GROUPS-1:0]             group_any_r;
  logic [BANKS-1:0][GROUPS-1:0][SLOT_W-1:0] group_slot_r;
  logic [BANKS-1:0]                         last_valid_r;
  logic [BANKS-1:0][GROUP_W-1:0]            last_group_r;

  logic [BANKS-1:0]                         found;
  logic [BANKS-1:0][GROUP_W-1:0]            pick_group;
  logic [BANKS-1:0][ROW_W-1:0]              pick_row;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [GROUPS-1:0] group_ok;
      group_ok = group_any_r[b];
      if (last_valid_r[b]) begin
        group_ok[last_group_r[b]] = 1'b0;
      end
      found[b]      = |group_ok;
      pick_group[b] = first_group(group_ok);
      pick_row[b]   = ROW_W'({pick_group[b], group_slot_r[b][pick_group[b]]});
    end
  end

  // ===========================================================================
  // Bank candidates
  // ===========================================================================
  logic [BANKS-1:0]                         cand_valid_r;
  logic [BANKS-1:0][ROW_W-1:0]              cand_row_r;
  logic [BANKS-1:0]                         taken;
  logic [BANKS-1:0]                         load;

  assign load = found & (~cand_valid_r | taken);

  // ===========================================================================
  // Writer preallocation
  // ===========================================================================
  logic [WRITERS-1:0][PREALLOC-1:0][CELL_W-1:0] slot_r;
  logic [WRITERS-1:0][PREALLOC-1:0][CELL_W-1:0] slot_nxt;
  logic [WRITERS-1:0][FILL_W-1:0]               fill_r;
  logic [WRITERS-1:0][FILL_W-1:0]               fill_nxt;
  logic [WRITERS-1:0][BANK_W-1:0]               pref_r;
  logic [WRITERS-1:0][BANK_W-1:0]               pref_nxt;

  logic [WRITERS-1:0]                           needy;
  logic [WRITERS-1:0]                           asking;
  logic [WRITERS-1:0]                           urgent;
  logic [WRITERS-1:0]                           room;
  logic [WRITERS-1:0]                           push;
  logic [WRITERS-1:0][CELL_W-1:0]               push_cell;
  logic [BANKS-1:0][WRITERS-1:0]                offer;
  logic [BANKS-1:0][WRITERS-1:0]                offer_req;
  logic [BANKS-1:0][WRITERS-1:0]                pick;

  assign o_pre_cell  = slot_r;

  // Writer demand
  always_comb begin
    for (int w = 0; w < WRITERS; w++) begin
      o_pre_valid[w] = (fill_r[w] == FILL_W'(PREALLOC));
      needy[w]       = !o_pre_valid[w] || i_pop_req[w];
      room[w]        = !o_pre_valid[w] || i_pop[w];
      urgent[w]      = (fill_r[w] < FILL_W'(2)) || (fill_r[w] == FILL_W'(2) && i_pop_req[w]);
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

  // Each writer asks only the bank it prefers, so banks choose independently.
  // Writers that will be short of cells go first.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int w = 0; w < WRITERS; w++) begin
        offer[b][w] = asking[w] && cand_valid_r[b] && (pref_r[w] == BANK_W'(b));
      end
      offer_req[b] = (|(offer[b] & urgent)) ? (offer[b] & urgent) : offer[b];
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_pick
    csw_rr_arb #(
      .N (WRITERS)
    ) u_writer_arb (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req     (offer_req[b]),
      .i_advance (taken[b]),
      .o_gnt     (pick[b])
    );
  end

  // A writer with a full set takes a cell only when its pop is granted
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      taken[b] = |(pick[b] & room);
    end
    for (int w = 0; w < WRITERS; w++) begin
      push[w]      = 1'b0;
      push_cell[w] = '0;
      for (int b = 0; b < BANKS; b++) begin
        push[w]      = push[w] | (pick[b][w] & room[w]);
        push_cell[w] = push_cell[w] | ({CELL_W{pick[b][w]}} & cell_id(BANK_W'(b), cand_row_r[b]));
      end
    end
  end

  // Shift out on pop, append on push
  always_comb begin
    for (int w = 0; w < WRITERS; w++) begin
      slot_nxt[w] = slot_r[w];
      fill_nxt[w] = fill_r[w];
      if (i_pop[w]) begin
        for (int k = 0; k < PREALLOC - 1; k++) begin
          slot_nxt[w][k] = slot_r[w][k+1];
        end
        fill_nxt[w] = fill_r[w] - 1'b1;
      end
      if (push[w]) begin
        for (int k = 0; k < PREALLOC; k++) begin
          if (fill_nxt[w] == FILL_W'(k)) begin
            slot_nxt[w][k] = push_cell[w];
          end
        end
        fill_nxt[w] = fill_nxt[w] + 1'b1;
      end
    end
  end

  // Move to the next bank after each cell, or past a bank with nothing to give
  always_comb begin
    for (int w = 0; w < WRITERS; w++) begin
      pref_nxt[w] = pref_r[w];
      if (push[w] || (needy[w] && !cand_valid_r[pref_r[w]])) begin
        pref_nxt[w] = pref_r[w] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Map and count update
  // ===========================================================================
  always_comb begin
    logic [COUNT_W-1:0] freed;
    logic [COUNT_W-1:0] popped;

    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        free_nxt[b][r] = (free_r[b][r] && !(load[b] && pick_row[b] == ROW_W'(r)))
                      || (i_free_valid[b] && i_free_row[b] == ROW_W'(r));
      end
    end

    freed  = '0;
    popped = '0;
    for (int b = 0; b < BANKS; b++) begin
      freed = freed + COUNT_W'(i_free_valid[b]);
    end
    for (int w = 0; w < WRITERS; w++) begin
      popped = popped + COUNT_W'(i_pop[w]);
    end
    free_count_nxt = free_count_r + freed - popped;
  end

  assign o_free_count = free_count_r;

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r       <= FREE_RESET;
      free_count_r <= COUNT_W'(CELLS);
      last_valid_r <= '0;
      cand_valid_r <= '1;
      for (int b = 0; b < BANKS; b++) begin
        cand_row_r[b] <= ROW_W'(CAND_RESET_ROW);
        for (int g = 0; g < GROUPS; g++) begin
          group_any_r[b][g]  <= |FREE_RESET[b][g*GROUP_ROWS+:GROUP_ROWS];
          group_slot_r[b][g] <= first_slot(FREE_RESET[b][g*GROUP_ROWS+:GROUP_ROWS]);
        end
      end
      for (int w = 0; w < WRITERS; w++) begin
        fill_r[w] <= PRELOAD ? FILL_W'(PREALLOC) : '0;
        pref_r[w] <= PRELOAD ? BANK_W'(w * PREALLOC + PREALLOC) : BANK_W'(w);
        for (int k = 0; k < PREALLOC; k++) begin
          slot_r[w][k] <= PRELOAD ? CELL_W'(w * PREALLOC + k) : '0;
        end
      end
    end else begin
      free_r       <= free_nxt;
      free_count_r <= free_count_nxt;
      last_valid_r <= load;
      cand_valid_r <= load | (cand_valid_r & ~taken);
      fill_r       <= fill_nxt;
      pref_r       <= pref_nxt;
      slot_r       <= slot_nxt;
      for (int b = 0; b < BANKS; b++) begin
        if (load[b]) begin
          cand_row_r[b] <= pick_row[b];
        end
        for (int g = 0; g < GROUPS; g++) begin
          group_any_r[b][g]  <= |free_r[b][g*GROUP_ROWS+:GROUP_ROWS];
          group_slot_r[b][g] <= first_slot(free_r[b][g*GROUP_ROWS+:GROUP_ROWS]);
        end
      end
    end
  end

  // Qualified by last_valid_r
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (load[b]) begin
        last_group_r[b] <= pick_group[b];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  localparam int ID_W         = $clog2(CELLS);
  localparam int REFILL_BOUND = 64;

  logic [CELLS-1:0]   map_flat;
  logic [CELLS-1:0]   held_map;
  logic               held_twice;
  logic [COUNT_W-1:0] held_count;
  logic [COUNT_W-1:0] cand_count;
  logic [BANKS-1:0]   free_bad;
  logic [WRITERS-1:0] refill_late;
  int                 short_cycles [WRITERS];

  always_comb begin
    for (int c = 0; c < CELLS; c++) begin
      map_flat[c] = free_r[c%BANKS][c/BANKS];
    end

    held_map   = '0;
    held_twice = 1'b0;
    held_count = '0;
    cand_count = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (cand_valid_r[b]) begin
        held_twice = held_twice | held_map[ID_W'(cell_id(BANK_W'(b), cand_row_r[b]))];
        held_map[ID_W'(cell_id(BANK_W'(b), cand_row_r[b]))] = 1'b1;
        held_count = held_count + 1'b1;
        cand_count = cand_count + 1'b1;
      end
    end
    for (int w = 0; w < WRITERS; w++) begin
      for (int k = 0; k < PREALLOC; k++) begin
        if (FILL_W'(k) < fill_r[w]) begin
          held_twice = held_twice | held_map[slot_r[w][k][ID_W-1:0]];
          held_map[slot_r[w][k][ID_W-1:0]] = 1'b1;
          held_count = held_count + 1'b1;
        end
      end
    end

    for (int b = 0; b < BANKS; b++) begin
      free_bad[b] = i_free_valid[b] && (free_r[b][i_free_row[b]]
                 || held_map[ID_W'(cell_id(BANK_W'(b), i_free_row[b]))]);
    end
  end

  // Refill watchdog, only while the map has cells to give
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WRITERS; w++) begin
      if (!i_rst_n || o_pre_valid[w] || map_flat == '0) begin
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

  // Exclusive ownership and conservation, one expression each
  a_held_not_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (held_map & map_flat) == '0);
  a_held_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !held_twice);
  a_count_map : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    COUNT_W'($countones(map_flat)) + held_count == free_count_r);
  a_count_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_count_r <= COUNT_W'(CELLS));
  a_free_owned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_bad == '0);
  a_refill : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    refill_late == '0);

  // With every writer's cells backed, a short writer always finds a cell
  if (CELLS >= 2 * HELD) begin : g_backed
    a_alloc_backed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(free_count_r >= COUNT_W'(HELD) && !(&o_pre_valid)) || (COUNT_W'($countones(map_flat)) + cand_count != '0));
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_check
    a_alloc_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load[b] |-> free_r[b][pick_row[b]]);
    a_taken_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      taken[b] |-> cand_valid_r[b]);
  end

  for (genvar w = 0; w < WRITERS; w++) begin : g_writer_check
    a_pop_filled : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop[w] |-> fill_r[w] != '0);
    a_pop_requested : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop[w] |-> i_pop_req[w]);
  end
`endif

endmodule
