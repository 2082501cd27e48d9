// =============================================================================
// csw_store_formal.sv : cell conservation proof harness for csw_store
// =============================================================================

// The RAM wrapper's X checks are sequences that Yosys cannot read, so the
// wrapper is compiled here as for synthesis.
`define SYNTHESIS
`include "csw_ram_sp.sv"
`undef SYNTHESIS

module csw_store_formal
  import csw_pkg::*;
#(
  parameter  int PORTS  = 2,
  parameter  int CELLS  = 4,
  parameter  int BANKS  = 2,
  localparam int NW     = PORTS + 1,
  localparam int PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Writers
  input logic  [NW-1:0]                i_wr_req,
  input logic  [NW-1:0]                i_wr_pop,
  input logic  [NW-1:0][   CELL_W-1:0] i_wr_cell,
  input logic  [NW-1:0][CELL_BITS-1:0] i_wr_data,
  input link_t [NW-1:0]                i_wr_link,

  // Hand-over of each writer's chain
  input logic [NW-1:0]             i_hand,
  input logic [NW-1:0][       1:0] i_hand_op,
  input logic [NW-1:0][PORT_W-1:0] i_hand_port,

  // Readers and head frees
  input logic   [PORTS-1:0]             i_rd_req,
  input rd_op_e [PORTS-1:0]             i_rd_op,
  input logic   [PORTS-1:0][CELL_W-1:0] i_rd_cell,
  input logic   [PORTS-1:0]             i_head_free,
  input logic   [PORTS-1:0][CELL_W-1:0] i_head_cell
);

  localparam int ID_W = $clog2(CELLS);

  // Hand-over operations
  localparam logic [1:0] HAND_QUEUE = 2'd0;  // whole chain to an egress queue
  localparam logic [1:0] HAND_DISCARD = 2'd1;  // whole chain dropped
  localparam logic [1:0] HAND_SPLIT = 2'd2;  // head queued, rest dropped

  // ===========================================================================
  // Store under proof
  // ===========================================================================
  logic  [         NW-1:0][  PREALLOC-1:0][CELL_W-1:0] pre_cell;
  logic  [         NW-1:0]                             pre_valid;
  logic  [PREALLOC_UP-1:0][    CELL_W-1:0]             pre_up_cell;
  logic                                                pre_up_valid;
  logic  [         NW-1:0]                             wr_gnt;
  logic  [      PORTS-1:0]                             rd_gnt;
  logic  [      PORTS-1:0]                             rd_valid;
  logic  [      PORTS-1:0][ CELL_BITS-1:0]             rd_data;
  link_t [      PORTS-1:0]                             rd_link;
  logic  [      PORTS-1:0]                             head_gnt;
  logic  [         NW-1:0]                             disc_valid_r;
  logic  [         NW-1:0][    CELL_W-1:0]             disc_cell0_r;
  logic  [         NW-1:0][    CELL_W-1:0]             disc_cell1_r;
  logic  [         NW-1:0][CELL_CNT_W-1:0]             disc_cells_r;
  logic  [         NW-1:0]                             disc_ready;
  logic  [       CELL_W:0]                             free_count;

  csw_store #(
    .PORTS(PORTS),
    .CELLS(CELLS),
    .BANKS(BANKS)
  ) u_store (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .o_pre_cell    (pre_cell),
    .o_pre_valid   (pre_valid),
    .o_pre_up_cell (pre_up_cell),
    .o_pre_up_valid(pre_up_valid),
    .i_wr_req      (i_wr_req),
    .i_wr_cell     (i_wr_cell),
    .i_wr_data     (i_wr_data),
    .i_wr_link     (i_wr_link),
    .i_wr_pop      (i_wr_pop),
    .o_wr_gnt      (wr_gnt),
    .i_rd_req      (i_rd_req),
    .i_rd_op       (i_rd_op),
    .i_rd_cell     (i_rd_cell),
    .o_rd_gnt      (rd_gnt),
    .o_rd_valid    (rd_valid),
    .o_rd_data     (rd_data),
    .o_rd_link     (rd_link),
    .i_head_free   (i_head_free),
    .i_head_cell   (i_head_cell),
    .o_head_gnt    (head_gnt),
    .i_disc_valid  (disc_valid_r),
    .i_disc_cell0  (disc_cell0_r),
    .i_disc_cell1  (disc_cell1_r),
    .i_disc_cells  (disc_cells_r),
    .o_disc_ready  (disc_ready),
    .o_free_count  (free_count)
  );

  // ===========================================================================
  // Chains outside the store
  // ===========================================================================
  // Each written cell belongs to exactly one set: the open chain of its
  // writer, an egress queue, a discard request not yet taken, or the discard
  // engine (gone_r). next_r keeps each cell's successor from its link.
  logic  [   NW-1:0][     CELLS-1:0] build_r;
  logic  [   NW-1:0][CELL_CNT_W-1:0] build_len_r;
  logic  [   NW-1:0][    CELL_W-1:0] build_head_r;
  logic  [   NW-1:0][    CELL_W-1:0] build_second_r;
  logic  [PORTS-1:0][     CELLS-1:0] queued_r;
  logic  [   NW-1:0][     CELLS-1:0] dropped_r;
  logic  [CELLS-1:0]                 gone_r;
  logic  [CELLS-1:0][    CELL_W-1:0] next_r;

  // Requests held from the cycle before
  logic  [   NW-1:0]                 wr_wait_r;
  logic  [   NW-1:0][    CELL_W-1:0] wr_cell_r;
  logic  [   NW-1:0]                 wr_pop_r;
  link_t [   NW-1:0]                 wr_link_r;
  logic  [PORTS-1:0]                 head_wait_r;
  logic  [PORTS-1:0][    CELL_W-1:0] head_cell_r;

  // Discard engine frees, seen on the last reader slot
  logic                              engine_free;
  logic  [ ID_W-1:0]                 engine_cell;

  assign engine_free = u_store.disc_rd_gnt;
  assign engine_cell = u_store.disc_rd_cell[ID_W-1:0];

  function automatic logic [ID_W-1:0] id(input logic [CELL_W-1:0] full);
    return full[ID_W-1:0];
  endfunction

  logic [   NW-1:0][     CELLS-1:0] build_nxt;
  logic [   NW-1:0][CELL_CNT_W-1:0] build_len_nxt;
  logic [   NW-1:0][    CELL_W-1:0] build_head_nxt;
  logic [   NW-1:0][    CELL_W-1:0] build_second_nxt;
  logic [PORTS-1:0][     CELLS-1:0] queued_nxt;
  logic [   NW-1:0][     CELLS-1:0] dropped_nxt;
  logic [CELLS-1:0]                 gone_nxt;
  logic [   NW-1:0]                 disc_valid_nxt;
  logic [   NW-1:0][    CELL_W-1:0] disc_cell0_nxt;
  logic [   NW-1:0][    CELL_W-1:0] disc_cell1_nxt;
  logic [   NW-1:0][CELL_CNT_W-1:0] disc_cells_nxt;

  always_comb begin
    build_nxt        = build_r;
    build_len_nxt    = build_len_r;
    build_head_nxt   = build_head_r;
    build_second_nxt = build_second_r;
    queued_nxt       = queued_r;
    dropped_nxt      = dropped_r;
    gone_nxt         = gone_r;
    disc_valid_nxt   = disc_valid_r;
    disc_cell0_nxt   = disc_cell0_r;
    disc_cell1_nxt   = disc_cell1_r;
    disc_cells_nxt   = disc_cells_r;

    for (int w = 0; w < NW; w++) begin
      // Appends
      if (wr_gnt[w] && i_wr_pop[w]) begin
        build_nxt[w][id(i_wr_cell[w])] = 1'b1;
        build_len_nxt[w]               = build_len_r[w] + 1'b1;
        if (build_len_r[w] == '0) begin
          build_head_nxt[w] = i_wr_cell[w];
        end
        if (build_len_r[w] == CELL_CNT_W'(1)) begin
          build_second_nxt[w] = i_wr_cell[w];
        end
      end

      // Discard requests taken
      if (disc_ready[w]) begin
        gone_nxt          = gone_nxt | dropped_r[w];
        dropped_nxt[w]    = '0;
        disc_valid_nxt[w] = 1'b0;
      end

      // Hand-over
      if (i_hand[w]) begin
        build_nxt[w]     = '0;
        build_len_nxt[w] = '0;
        case (i_hand_op[w])
          HAND_QUEUE: begin
            queued_nxt[i_hand_port[w]] = queued_nxt[i_hand_port[w]] | build_r[w];
          end
          HAND_DISCARD: begin
            dropped_nxt[w]    = build_r[w];
            disc_valid_nxt[w] = 1'b1;
            disc_cell0_nxt[w] = build_head_r[w];
            disc_cell1_nxt[w] = build_second_r[w];
            disc_cells_nxt[w] = build_len_r[w];
          end
          default: begin
            queued_nxt[i_hand_port[w]][id(build_head_r[w])] = 1'b1;
            dropped_nxt[w] = build_r[w] & ~(CELLS'(1) << id(build_head_r[w]));
            disc_valid_nxt[w] = 1'b1;
            disc_cell0_nxt[w] = build_second_r[w];
            disc_cell1_nxt[w] = next_r[id(build_second_r[w])];
            disc_cells_nxt[w] = build_len_r[w] - 1'b1;
          end
        endcase
      end
    end

    // Frees
    for (int r = 0; r < PORTS; r++) begin
      if (rd_gnt[r] && i_rd_op[r] != RD_READ) begin
        queued_nxt[r][id(i_rd_cell[r])] = 1'b0;
      end
      if (head_gnt[r]) begin
        queued_nxt[r][id(i_head_cell[r])] = 1'b0;
      end
    end
    if (engine_free) begin
      gone_nxt[engine_cell] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      build_r      <= '0;
      build_len_r  <= '0;
      queued_r     <= '0;
      dropped_r    <= '0;
      gone_r       <= '0;
      disc_valid_r <= '0;
      wr_wait_r    <= '0;
      head_wait_r  <= '0;
    end else begin
      build_r      <= build_nxt;
      build_len_r  <= build_len_nxt;
      queued_r     <= queued_nxt;
      dropped_r    <= dropped_nxt;
      gone_r       <= gone_nxt;
      disc_valid_r <= disc_valid_nxt;
      wr_wait_r    <= i_wr_req & ~wr_gnt;
      head_wait_r  <= i_head_free & ~head_gnt;
    end
  end

  always_ff @(posedge i_clk) begin
    build_head_r   <= build_head_nxt;
    build_second_r <= build_second_nxt;
    disc_cell0_r   <= disc_cell0_nxt;
    disc_cell1_r   <= disc_cell1_nxt;
    disc_cells_r   <= disc_cells_nxt;
  end

  // Sets and successors of the accepted requests
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < NW; w++) begin
      wr_cell_r[w] <= i_wr_cell[w];
      wr_pop_r[w]  <= i_wr_pop[w];
      wr_link_r[w] <= i_wr_link[w];
      if (wr_gnt[w] && i_wr_pop[w]) begin
        next_r[id(i_wr_cell[w])] <= i_wr_link[w].next0;
      end
    end
    for (int r = 0; r < PORTS; r++) begin
      head_cell_r[r] <= i_head_cell[r];
    end
  end

  // ===========================================================================
  // Input rules
  // ===========================================================================
  // The rules of the design specification, section 2.1 (writers, readers
  // and head frees) and section 2.5 (chain discard), and the reset rule of
  // the interface specification, section 5.1.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (!i_rst_n) begin
      assume (i_wr_req == '0 && i_rd_req == '0 && i_head_free == '0 && i_hand == '0);
    end

    for (int w = 0; w < NW; w++) begin
      // An append writes the first preallocated cell and links the next two
      if (i_wr_req[w] && i_wr_pop[w]) begin
        assume (pre_valid[w] && i_wr_cell[w] == pre_cell[w][0]);
        assume (i_wr_link[w].next0 == pre_cell[w][1] && i_wr_link[w].next1 == pre_cell[w][2]);
        assume (32'(build_len_r[w]) < MAX_CELLS);
      end

      // A rewrite goes to the head of the writer's own open chain
      if (i_wr_req[w] && !i_wr_pop[w]) begin
        assume (build_len_r[w] != '0 && i_wr_cell[w] == build_head_r[w]);
      end

      // A request is held unchanged until granted
      if (wr_wait_r[w]) begin
        assume (i_wr_req[w] && i_wr_cell[w] == wr_cell_r[w] && i_wr_pop[w] == wr_pop_r[w]);
        assume (i_wr_link[w] == wr_link_r[w]);
      end

      // A chain is handed over whole, after its last write, and a dropped
      // chain waits for its discard request to be free
      if (i_hand[w]) begin
        assume (build_len_r[w] != '0 && !i_wr_req[w]);
        assume (i_hand_op[w] == HAND_QUEUE || i_hand_op[w] == HAND_DISCARD
                || i_hand_op[w] == HAND_SPLIT);
        assume (i_hand_op[w] == HAND_DISCARD || 32'(i_hand_port[w]) < PORTS);
        assume (i_hand_op[w] == HAND_QUEUE || !disc_valid_r[w]);
        assume (i_hand_op[w] != HAND_SPLIT || build_len_r[w] >= CELL_CNT_W'(2));
      end
    end

    for (int r = 0; r < PORTS; r++) begin
      // A reader names only cells queued to it, one free per cell
      if (i_rd_req[r]) begin
        assume (32'(i_rd_cell[r]) < CELLS && queued_r[r][id(i_rd_cell[r])]);
        assume (i_rd_op[r] == RD_READ || i_rd_op[r] == RD_READ_FREE || i_rd_op[r] == RD_FREE);
        assume (!i_head_free[r] || i_head_cell[r] != i_rd_cell[r]);
      end

      // A head free names a cell queued to it and is held until granted
      if (i_head_free[r]) begin
        assume (32'(i_head_cell[r]) < CELLS && queued_r[r][id(i_head_cell[r])]);
      end
      if (head_wait_r[r]) begin
        assume (i_head_free[r] && i_head_cell[r] == head_cell_r[r]);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // Chain-level conservation: the store's owned cells are exactly the cells
  // of the chains outside it, each in one chain, and the discard engine
  // frees exactly the cells it was given.
  logic [     CELLS-1:0]      chained;
  logic [     CELLS-1:0]      chain_twice;
  logic [     CELLS-1:0][2:0] places;
  logic                       named_bad;
  logic                       build_bad;
  logic                       drop_bad;
  logic [CELL_CNT_W+1:0]      engine_left;

  always_comb begin
    for (int c = 0; c < CELLS; c++) begin
      places[c] = 3'(gone_r[c]);
      for (int w = 0; w < NW; w++) begin
        places[c] = places[c] + 3'(build_r[w][c]) + 3'(dropped_r[w][c]);
      end
      for (int r = 0; r < PORTS; r++) begin
        places[c] = places[c] + 3'(queued_r[r][c]);
      end
      chained[c]     = places[c] != '0;
      chain_twice[c] = places[c] > 3'd1;
    end

    // Cells named by the discard engine
    engine_left = (CELL_CNT_W + 2)'(u_store.u_discard.count_r)
                + (CELL_CNT_W + 2)'(u_store.u_discard.walk_valid_r)
                + (CELL_CNT_W + 2)'(u_store.u_discard.left_r);
    named_bad = u_store.u_discard.walk_valid_r && !gone_r[id(u_store.u_discard.walk_cell_r)];
    for (int k = 0; k < 2; k++) begin
      if (32'(u_store.u_discard.count_r) > k) begin
        named_bad = named_bad || !gone_r[id(u_store.u_discard.queue_r[k])];
        named_bad = named_bad || (u_store.u_discard.walk_valid_r
                 && u_store.u_discard.walk_cell_r == u_store.u_discard.queue_r[k]);
        named_bad = named_bad || 32'(u_store.u_discard.queue_r[k]) >= CELLS;
      end
    end
    named_bad = named_bad || (u_store.u_discard.count_r == 2'd2
             && u_store.u_discard.queue_r[0] == u_store.u_discard.queue_r[1]);
    named_bad = named_bad || (u_store.u_discard.walk_valid_r
             && 32'(u_store.u_discard.walk_cell_r) >= CELLS);

    // Open chains and discard requests match their counts and named cells
    build_bad = 1'b0;
    drop_bad = 1'b0;
    for (int w = 0; w < NW; w++) begin
      build_bad = build_bad || 32'($countones(build_r[w])) != 32'(build_len_r[w]);
      if (build_len_r[w] != '0) begin
        build_bad = build_bad || 32'(build_head_r[w]) >= CELLS || !build_r[w][id(build_head_r[w])];
      end
      if (build_len_r[w] >= CELL_CNT_W'(2)) begin
        build_bad = build_bad || 32'(build_second_r[w]) >= CELLS ||
            !build_r[w][id(build_second_r[w])] || build_second_r[w] == build_head_r[w];
      end
      if (disc_valid_r[w]) begin
        drop_bad = drop_bad || 32'($countones(dropped_r[w])) != 32'(disc_cells_r[w]);
        drop_bad = drop_bad || disc_cells_r[w] == '0 || 32'(disc_cell0_r[w]) >= CELLS;
        drop_bad = drop_bad || !dropped_r[w][id(disc_cell0_r[w])];
        if (disc_cells_r[w] >= CELL_CNT_W'(2)) begin
          drop_bad = drop_bad || 32'(disc_cell1_r[w]) >= CELLS ||
              !dropped_r[w][id(disc_cell1_r[w])] || disc_cell1_r[w] == disc_cell0_r[w];
        end
      end else begin
        drop_bad = drop_bad || dropped_r[w] != '0;
      end
    end
  end

  f_chain_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chain_twice == '0);
  f_owned_chained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_store.owned_sh == chained);
  f_engine_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(engine_left) == 32'($countones(
      gone_r
  )));
  f_engine_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !named_bad);
  f_engine_frees_gone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !engine_free || gone_r[engine_cell]);

  // Helper invariants for induction
  f_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !build_bad);
  f_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !drop_bad);

  // Reach of the environment. At four cells only writer 0 fills its three
  // cells, because the allocator serves the lowest short writer alone.
  logic             split_taken;
  logic             reuse;
  logic [CELLS-1:0] freed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_r <= '0;
    end else begin
      freed_r <= freed_r | u_store.freed_now;
    end
  end

  always_comb begin
    split_taken = 1'b0;
    reuse       = 1'b0;
    for (int w = 0; w < NW; w++) begin
      split_taken = split_taken || (i_hand[w] && i_hand_op[w] == HAND_SPLIT);
      reuse       = reuse || (wr_gnt[w] && i_wr_pop[w] && freed_r[id(i_wr_cell[w])]);
    end
  end

  c_split :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) split_taken);
  c_head_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) head_gnt != '0);
  c_read_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_gnt[PORTS-1] && i_rd_op[PORTS-1] == RD_READ_FREE);
  c_engine_two :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) engine_left == 2);
  c_reuse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) reuse);

  c_engine_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) engine_free);

  for (genvar c = 0; c < CELLS; c++) begin : g_cover_cell
    c_chained :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) chained[c]);
  end

  if (CELLS >= 8) begin : g_cover_writer
    for (genvar w = 0; w < NW - 1; w++) begin : g_writer
      c_chain :
      cover property (@(posedge i_clk) disable iff (!i_rst_n) build_len_r[w] >= CELL_CNT_W'(2));
    end
    c_engine_walk :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) u_store.u_discard.wait_r);
  end

endmodule
