// =============================================================================
// csw_store.sv : shared cell store, allocation, bank scheduling and discard
// =============================================================================

module csw_store
  import csw_pkg::*;
#(
  parameter int PORTS = NUM_PORTS,
  parameter int CELLS = NUM_CELLS,
  parameter int BANKS = NUM_BANKS,
  localparam int NW    = PORTS + 1
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // Cell writers: ingress ports, then the local writer
  output logic [NW-1:0][PREALLOC-1:0][CELL_W-1:0] o_pre_cell,
  output logic [NW-1:0]                          o_pre_valid,
  input  logic [NW-1:0]                          i_wr_req,
  input  logic [NW-1:0][CELL_W-1:0]              i_wr_cell,
  input  logic [NW-1:0][CELL_BITS-1:0]           i_wr_data,
  input  link_t [NW-1:0]                         i_wr_link,
  input  logic [NW-1:0]                          i_wr_pop,
  output logic [NW-1:0]                          o_wr_gnt,

  // Cell readers: egress ports
  input  logic [PORTS-1:0]                       i_rd_req,
  input  rd_op_e [PORTS-1:0]                     i_rd_op,
  input  logic [PORTS-1:0][CELL_W-1:0]           i_rd_cell,
  output logic [PORTS-1:0]                       o_rd_gnt,
  output logic [PORTS-1:0]                       o_rd_valid,
  output logic [PORTS-1:0][CELL_BITS-1:0]        o_rd_data,
  output link_t [PORTS-1:0]                      o_rd_link,

  // Chain discard: ingress ports, then csw_err
  input  logic [NW-1:0]                          i_disc_valid,
  input  logic [NW-1:0][CELL_W-1:0]              i_disc_cell0,
  input  logic [NW-1:0][CELL_W-1:0]              i_disc_cell1,
  input  logic [NW-1:0][CELL_CNT_W-1:0]          i_disc_cells,
  output logic [NW-1:0]                          o_disc_ready,

  output logic [CELL_W:0]                        o_free_count
);


  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int ROWS    = CELLS / BANKS;
  localparam int ROW_W   = $clog2(ROWS);
  localparam int BANK_W  = $clog2(BANKS);
  localparam int READERS = PORTS + 1;              // egress ports, then discard
  localparam int REQS    = NW + READERS;
  localparam int DISC    = PORTS;

  // ===========================================================================
  // Requests
  // ===========================================================================
  logic                           disc_rd_req;
  rd_op_e                         disc_rd_op;
  logic [CELL_W-1:0]              disc_rd_cell;
  rd_op_e [READERS-1:0]           rd_op;

  logic [REQS-1:0]                req;
  logic [REQS-1:0][CELL_W-1:0]    req_cell;
  logic [REQS-1:0][ROW_W-1:0]     req_row;
  logic [BANKS-1:0][REQS-1:0]     bank_req;
  logic [BANKS-1:0][REQS-1:0]     bank_gnt;
  logic [REQS-1:0]                gnt;
  logic [REQS-1:0]                req_access;
  logic [REQS-1:0]                req_free;

  assign req      = {disc_rd_req, i_rd_req, i_wr_req};
  assign req_cell = {disc_rd_cell, i_rd_cell, i_wr_cell};
  assign rd_op    = {disc_rd_op, i_rd_op};

  // Writers always reach the macro and never free
  always_comb begin
    req_access = '1;
    req_free   = '0;
    for (int r = 0; r < READERS; r++) begin
      req_access[NW+r] = (rd_op[r] != RD_FREE);
      req_free[NW+r]   = (rd_op[r] != RD_READ);
    end
  end

  always_comb begin
    for (int i = 0; i < REQS; i++) begin
      req_row[i] = req_cell[i][BANK_W+:ROW_W];
      for (int b = 0; b < BANKS; b++) begin
        bank_req[b][i] = req[i] && (req_cell[i][BANK_W-1:0] == BANK_W'(b));
      end
    end
  end

  always_comb begin
    gnt = '0;
    for (int b = 0; b < BANKS; b++) begin
      gnt = gnt | bank_gnt[b];
    end
  end

  assign o_wr_gnt = gnt[NW-1:0];
  assign o_rd_gnt = gnt[NW+:PORTS];

  // ===========================================================================
  // Banks
  // ===========================================================================
  logic [BANKS-1:0][CELL_BITS-1:0] bank_data;
  link_t [BANKS-1:0]               bank_link;
  logic [BANKS-1:0]                bank_free_valid;
  logic [BANKS-1:0][ROW_W-1:0]     bank_free_row;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    csw_store_bank #(
      .REQS    (REQS),
      .WRITERS (NW),
      .ROWS    (ROWS)
    ) u_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (bank_req[b]),
      .i_row        (req_row),
      .i_access     (req_access),
      .i_free       (req_free),
      .i_wr_data    (i_wr_data),
      .i_wr_link    (i_wr_link),
      .o_gnt        (bank_gnt[b]),
      .o_rd_data    (bank_data[b]),
      .o_rd_link    (bank_link[b]),
      .o_free_valid (bank_free_valid[b]),
      .o_free_row   (bank_free_row[b])
    );
  end

  // ===========================================================================
  // Read return
  // ===========================================================================
  logic [READERS-1:0]              stage_valid_r;
  logic [READERS-1:0][BANK_W-1:0]  stage_bank_r;
  logic [READERS-1:0]              ret_valid_r;
  link_t [READERS-1:0]             ret_link_r;
  logic [PORTS-1:0][CELL_BITS-1:0] ret_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
      ret_valid_r   <= '0;
    end else begin
      stage_valid_r <= gnt[NW+:READERS] & req_access[NW+:READERS];
      ret_valid_r   <= stage_valid_r;
    end
  end

  // Macro output is registered once, giving RD_LAT cycles from grant
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < READERS; r++) begin
      stage_bank_r[r] <= req_cell[NW+r][BANK_W-1:0];
      if (stage_valid_r[r]) begin
        ret_link_r[r] <= bank_link[stage_bank_r[r]];
      end
    end
    for (int r = 0; r < PORTS; r++) begin
      if (stage_valid_r[r]) begin
        ret_data_r[r] <= bank_data[stage_bank_r[r]];
      end
    end
  end

  assign o_rd_valid = ret_valid_r[PORTS-1:0];
  assign o_rd_link  = ret_link_r[PORTS-1:0];
  assign o_rd_data  = ret_data_r;

  // ===========================================================================
  // Chain discard
  // ===========================================================================
  csw_store_discard #(
    .SOURCES (NW)
  ) u_discard (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_disc_valid (i_disc_valid),
    .i_disc_cell0 (i_disc_cell0),
    .i_disc_cell1 (i_disc_cell1),
    .i_disc_cells (i_disc_cells),
    .o_disc_ready (o_disc_ready),
    .o_rd_req     (disc_rd_req),
    .o_rd_op      (disc_rd_op),
    .o_rd_cell    (disc_rd_cell),
    .i_rd_gnt     (gnt[NW+DISC]),
    .i_rd_valid   (ret_valid_r[DISC]),
    .i_rd_link    (ret_link_r[DISC])
  );

  // ===========================================================================
  // Allocation and free map
  // ===========================================================================
  csw_store_alloc #(
    .WRITERS (NW),
    .CELLS   (CELLS),
    .BANKS   (BANKS)
  ) u_alloc (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_pre_cell   (o_pre_cell),
    .o_pre_valid  (o_pre_valid),
    .i_pop_req    (i_wr_req & i_wr_pop),
    .i_pop        (o_wr_gnt & i_wr_pop),
    .i_free_valid (bank_free_valid),
    .i_free_row   (bank_free_row),
    .o_free_count (o_free_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  localparam int ID_W = $clog2(CELLS);

  // Shadow of cells held by chains, of cells written since allocation, and of
  // cells freed by a read whose data is still on its way out
  logic [CELLS-1:0]              owned_sh;
  logic [CELLS-1:0]              written_sh;
  logic [CELLS-1:0]              freed_now;
  logic [RD_LAT-1:0][CELLS-1:0]  freed_recent_sh;
  logic [REQS-1:0]               id_range_bad;
  logic [READERS-1:0]            read_unwritten;
  logic [READERS-1:0]            free_unowned;
  logic [NW-1:0]                 write_unowned;
  logic [NW-1:0]                 pop_owned;
  logic [NW-1:0]                 reuse_in_flight;
  logic [BANKS-1:0]              bank_free_bad;

  always_comb begin
    freed_now = '0;
    for (int r = 0; r < READERS; r++) begin
      if (gnt[NW+r] && req_free[NW+r]) begin
        freed_now[req_cell[NW+r][ID_W-1:0]] = 1'b1;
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
      freed_recent_sh <= {freed_recent_sh[RD_LAT-2:0], freed_now};
    end
  end

  always_comb begin
    for (int i = 0; i < REQS; i++) begin
      id_range_bad[i] = req[i] && (32'(req_cell[i]) >= CELLS);
    end
    for (int r = 0; r < READERS; r++) begin
      read_unwritten[r] = gnt[NW+r] && req_access[NW+r] && !written_sh[req_cell[NW+r][ID_W-1:0]];
      free_unowned[r]   = gnt[NW+r] && req_free[NW+r] && !owned_sh[req_cell[NW+r][ID_W-1:0]];
    end
    for (int w = 0; w < NW; w++) begin
      write_unowned[w] = o_wr_gnt[w] && !i_wr_pop[w] && !owned_sh[i_wr_cell[w][ID_W-1:0]];
      pop_owned[w]     = o_wr_gnt[w] && i_wr_pop[w] && owned_sh[i_wr_cell[w][ID_W-1:0]];
      reuse_in_flight[w] = 1'b0;
      for (int k = 0; k < RD_LAT; k++) begin
        reuse_in_flight[w] = reuse_in_flight[w]
                        || (o_wr_gnt[w] && freed_recent_sh[k][i_wr_cell[w][ID_W-1:0]]);
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      bank_free_bad[b] = bank_free_valid[b] != |(bank_gnt[b] & req_free);
    end
  end

  // Ownership and conservation, one expression each
  a_id_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    id_range_bad == '0);
  a_read_after_write : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_unwritten == '0);
  a_rewrite_owned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_unowned == '0);
  a_pop_unowned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop_owned == '0);
  a_free_owned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_unowned == '0);
  a_conserve : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'($countones(owned_sh)) + 32'(o_free_count) == CELLS);
  a_grant_requested : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (gnt & ~req) == '0);
  a_bank_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bank_free_bad == '0);

  // A cell freed at its read grant is written again only after its data has
  // been registered, so the allocation pipeline must stay longer than RD_LAT.
  a_reuse_after_read : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reuse_in_flight == '0);

  for (genvar w = 0; w < NW; w++) begin : g_writer_check
    a_pop_head : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_req[w] && i_wr_pop[w] |-> o_pre_valid[w] && i_wr_cell[w] == o_pre_cell[w][0]);
    a_write_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_req[w] && !o_wr_gnt[w] |=> i_wr_req[w]
        && $stable(i_wr_cell[w]) && $stable(i_wr_pop[w]));
  end

  for (genvar r = 0; r < PORTS; r++) begin : g_reader_check
    a_read_latency : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_gnt[r] && i_rd_op[r] != RD_FREE |-> ##RD_LAT o_rd_valid[r]);
    a_read_return : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid[r] |-> $past(o_rd_gnt[r] && i_rd_op[r] != RD_FREE, RD_LAT));
    a_rd_op_legal : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_req[r] |-> i_rd_op[r] inside {RD_READ, RD_READ_FREE, RD_FREE});
  end
`endif

endmodule
