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
  input  logic [PORTS-1:0]                   i_rd_req,
  input  logic [PORTS-1:0][CELL_W-1:0]       i_rd_cell,
  output logic [PORTS-1:0]                   o_rd_gnt,
  output logic [PORTS-1:0]                   o_rd_valid,
  output logic [PORTS-1:0][CELL_BITS-1:0]    o_rd_data,
  output link_t [PORTS-1:0]                  o_rd_link,
  input  logic [PORTS-1:0][1:0]              i_free_valid,
  input  logic [PORTS-1:0][1:0][CELL_W-1:0]  i_free_cell,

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
  localparam int FREES   = 2 * PORTS + 2;

  // ===========================================================================
  // Requests
  // ===========================================================================
  logic                           disc_rd_req;
  logic [CELL_W-1:0]              disc_rd_cell;

  logic [REQS-1:0]                req;
  logic [REQS-1:0][CELL_W-1:0]    req_cell;
  logic [REQS-1:0][ROW_W-1:0]     req_row;
  logic [BANKS-1:0][REQS-1:0]     bank_req;
  logic [BANKS-1:0][REQS-1:0]     bank_gnt;
  logic [REQS-1:0]                gnt;

  assign req      = {disc_rd_req, i_rd_req, i_wr_req};
  assign req_cell = {disc_rd_cell, i_rd_cell, i_wr_cell};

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

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    csw_store_bank #(
      .REQS    (REQS),
      .WRITERS (NW),
      .ROWS    (ROWS)
    ) u_bank (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req     (bank_req[b]),
      .i_row     (req_row),
      .i_wr_data (i_wr_data),
      .i_wr_link (i_wr_link),
      .o_gnt     (bank_gnt[b]),
      .o_rd_data (bank_data[b]),
      .o_rd_link (bank_link[b])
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
      stage_valid_r <= gnt[NW+:READERS];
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
  logic [1:0]             disc_free_valid;
  logic [1:0][CELL_W-1:0] disc_free_cell;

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
    .o_rd_cell    (disc_rd_cell),
    .i_rd_gnt     (gnt[NW+DISC]),
    .i_rd_valid   (ret_valid_r[DISC]),
    .i_rd_link    (ret_link_r[DISC]),
    .o_free_valid (disc_free_valid),
    .o_free_cell  (disc_free_cell)
  );

  // ===========================================================================
  // Allocation and free map
  // ===========================================================================
  logic [FREES-1:0]             free_valid;
  logic [FREES-1:0][CELL_W-1:0] free_cell;

  assign free_valid = {i_free_valid, disc_free_valid};
  assign free_cell  = {i_free_cell, disc_free_cell};

  csw_store_alloc #(
    .WRITERS (NW),
    .CELLS   (CELLS),
    .BANKS   (BANKS),
    .FREES   (FREES)
  ) u_alloc (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_pre_cell   (o_pre_cell),
    .o_pre_valid  (o_pre_valid),
    .i_pop_req    (i_wr_req & i_wr_pop),
    .i_pop        (o_wr_gnt & i_wr_pop),
    .i_free_valid (free_valid),
    .i_free_cell  (free_cell),
    .o_free_count (o_free_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  localparam int ID_W = $clog2(CELLS);

  // Shadow of cells held by chains and of cells written since allocation
  logic [CELLS-1:0]   owned_sh;
  logic [CELLS-1:0]   written_sh;
  logic [REQS-1:0]    id_range_bad;
  logic [READERS-1:0] read_unwritten;
  logic [NW-1:0]      write_unowned;
  logic [NW-1:0]      pop_owned;
  logic [FREES-1:0]   free_unowned;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_sh   <= '0;
      written_sh <= '0;
    end else begin
      for (int w = 0; w < NW; w++) begin
        if (o_wr_gnt[w]) begin
          written_sh[i_wr_cell[w][ID_W-1:0]] <= 1'b1;
          if (i_wr_pop[w]) begin
            owned_sh[i_wr_cell[w][ID_W-1:0]] <= 1'b1;
          end
        end
      end
      for (int i = 0; i < FREES; i++) begin
        if (free_valid[i]) begin
          owned_sh[free_cell[i][ID_W-1:0]]   <= 1'b0;
          written_sh[free_cell[i][ID_W-1:0]] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < REQS; i++) begin
      id_range_bad[i] = req[i] && (32'(req_cell[i]) >= CELLS);
    end
    for (int r = 0; r < READERS; r++) begin
      read_unwritten[r] = gnt[NW+r] && !written_sh[req_cell[NW+r][ID_W-1:0]];
    end
    for (int w = 0; w < NW; w++) begin
      write_unowned[w] = o_wr_gnt[w] && !i_wr_pop[w] && !owned_sh[i_wr_cell[w][ID_W-1:0]];
      pop_owned[w]     = o_wr_gnt[w] && i_wr_pop[w] && owned_sh[i_wr_cell[w][ID_W-1:0]];
    end
    for (int i = 0; i < FREES; i++) begin
      free_unowned[i] = free_valid[i] && !owned_sh[free_cell[i][ID_W-1:0]];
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

  for (genvar w = 0; w < NW; w++) begin : g_writer_check
    a_pop_head : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_req[w] && i_wr_pop[w] |-> o_pre_valid[w] && i_wr_cell[w] == o_pre_cell[w][0]);
    a_write_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_req[w] && !o_wr_gnt[w] |=> i_wr_req[w]
        && $stable(i_wr_cell[w]) && $stable(i_wr_pop[w]));
  end

  for (genvar r = 0; r < PORTS; r++) begin : g_reader_check
    a_read_latency : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_gnt[r] |-> ##RD_LAT o_rd_valid[r]);
    a_read_return : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid[r] |-> $past(o_rd_gnt[r], RD_LAT));
  end
`endif

endmodule
