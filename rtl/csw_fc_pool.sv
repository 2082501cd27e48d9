// =============================================================================
// csw_fc_pool.sv : credit window growth from the shared pool
// =============================================================================

module csw_fc_pool
  import csw_pkg::*;
#(
  parameter  int                                PORTS     = NUM_PORTS,
  localparam int                                GROW_N    = 2 * PORTS,     // posted and completion of each port
  parameter  logic [GROW_N-1:0][HCRED_W-1:0]    INIT_HDR  = '0,
  parameter  logic [GROW_N-1:0][DCRED_W-1:0]    INIT_DATA = '0,
  parameter  int                                CAP_UP    = 300,
  parameter  int                                CAP_DN    = 160,
  parameter  int                                POOL      = 209
) (
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,
  input  logic [PORTS-1:0]                      i_link_up,
  input  logic [GROW_N-1:0]                     i_hungry,      // index 2p posted, 2p+1 completion
  output logic [GROW_N-1:0]                     o_grow,
  output logic [GROW_N-1:0][HCRED_W-1:0]        o_win_hdr,
  output logic [GROW_N-1:0][DCRED_W-1:0]        o_win_data
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int                 RESV_W    = 10;
  localparam int                 POOL_W    = RESV_W;
  localparam int                 SUM_W     = POOL_W + $clog2(GROW_N);
  localparam int                 MAX_STEPS = 15;
  localparam int                 STEP_W    = $clog2(MAX_STEPS + 1);

  typedef logic [MAX_STEPS:0][POOL_W-1:0] step_table_t;

  // Cells reserved by a window of hdr header and data data credits
  function automatic logic [RESV_W-1:0] resv(input logic [HCRED_W-1:0] hdr,
                                             input logic [DCRED_W-1:0] data);
    logic [DCRED_W-1:0] low;
    low = (DCRED_W'(hdr) < data) ? DCRED_W'(hdr) : data;
    return RESV_W'(hdr) + RESV_W'(({1'b0, data} + {1'b0, low}) >> 1);
  endfunction

  function automatic int resv_at(input int k, input int steps);
    return int'(resv(INIT_HDR[k] + HCRED_W'(steps), INIT_DATA[k] + DCRED_W'(32 * steps)));
  endfunction

  function automatic int cap_of(input int k);
    return (k < 2) ? CAP_UP : CAP_DN;
  endfunction

  // Steps a class can take within its cap
  function automatic int steps_of(input int k);
    int steps;
    steps = 0;
    while (steps < MAX_STEPS && resv_at(k, steps + 1) <= cap_of(k)) begin
      steps++;
    end
    return steps;
  endfunction

  // Pool cells taken by the next step from each step count
  function automatic step_table_t delta_table(input int k);
    step_table_t table_v;
    for (int n = 0; n <= MAX_STEPS; n++) begin
      table_v[n] = POOL_W'(resv_at(k, n + 1) - resv_at(k, n));
    end
    return table_v;
  endfunction

  // Pool cells held at each step count
  function automatic step_table_t excess_table(input int k);
    step_table_t table_v;
    for (int n = 0; n <= MAX_STEPS; n++) begin
      table_v[n] = POOL_W'(resv_at(k, n) - resv_at(k, 0));
    end
    return table_v;
  endfunction

  // ===========================================================================
  // Windows as step counts
  // ===========================================================================
  // A window only ever moves by whole steps from its initial value, so the
  // reservation is a constant table of the step count.
  logic [GROW_N-1:0][STEP_W-1:0] steps_r;
  logic [GROW_N-1:0][POOL_W-1:0] excess;
  logic [GROW_N-1:0][POOL_W-1:0] delta;
  logic [GROW_N-1:0]             below_cap;

  for (genvar k = 0; k < GROW_N; k++) begin : g_win
    localparam step_table_t EXCESS = excess_table(k);
    localparam step_table_t DELTA  = delta_table(k);
    localparam int          STEPS  = steps_of(k);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_link_up[k/2]) begin
        steps_r[k] <= '0;
      end else if (o_grow[k]) begin
        steps_r[k] <= steps_r[k] + 1'b1;
      end
    end

    assign excess[k]    = EXCESS[steps_r[k]];
    assign delta[k]     = DELTA[steps_r[k]];
    // A class whose first step would pass its cap never grows
    if (STEPS == 0) begin : g_no_room
      assign below_cap[k] = 1'b0;
    end else begin : g_room
      assign below_cap[k] = (steps_r[k] < STEP_W'(STEPS));
    end

    assign o_win_hdr[k]  = INIT_HDR[k] + HCRED_W'(steps_r[k]);
    assign o_win_data[k] = INIT_DATA[k] + (DCRED_W'(steps_r[k]) << 5);
  end

  // ===========================================================================
  // Pool in use
  // ===========================================================================
  logic [SUM_W-1:0] pool_used_r;
  logic [SUM_W-1:0] pool_used_nxt;

  always_comb begin
    pool_used_nxt = '0;
    for (int k = 0; k < GROW_N; k++) begin
      pool_used_nxt = pool_used_nxt + SUM_W'(excess[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pool_used_r <= '0;
    end else begin
      pool_used_r <= pool_used_nxt;
    end
  end

  // ===========================================================================
  // Growth decision
  // ===========================================================================
  // A growth reaches pool_used_r one cycle after the step count, so the cycle
  // after a growth takes no decision. A link-down only lowers the true sum,
  // so a stale pool_used_r is then on the safe side.
  logic              quiet_r;
  logic [GROW_N-1:0] eligible;
  logic [GROW_N-1:0] grant;

  always_comb begin
    for (int k = 0; k < GROW_N; k++) begin
      eligible[k] = i_hungry[k]
                 && i_link_up[k/2]
                 && !quiet_r
                 && below_cap[k]
                 && ((pool_used_r + SUM_W'(delta[k])) <= SUM_W'(POOL));
    end
  end

  csw_rr_arb #(
    .N (GROW_N)
  ) u_arb (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_req     (eligible),
    .i_advance (1'b1),
    .o_gnt     (grant)
  );

  assign o_grow = grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_r <= 1'b1;
    end else begin
      quiet_r <= |grant;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [SUM_W-1:0] excess_now;

  always_comb begin
    excess_now = '0;
    for (int k = 0; k < GROW_N; k++) begin
      excess_now = excess_now + SUM_W'(resv(o_win_hdr[k], o_win_data[k])
                                     - resv(INIT_HDR[k], INIT_DATA[k]));
    end
  end

  a_pool_budget : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    excess_now <= SUM_W'(POOL));
  a_pool_sum : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pool_used_r <= SUM_W'(POOL));
  a_grow_onehot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(o_grow));

  for (genvar k = 0; k < GROW_N; k++) begin : g_cap
    a_within_cap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resv(o_win_hdr[k], o_win_data[k]) <= RESV_W'(cap_of(k)));
    a_pool_tracks : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      SUM_W'(excess[k]) == SUM_W'(resv(o_win_hdr[k], o_win_data[k])
                                  - resv(INIT_HDR[k], INIT_DATA[k])));
  end
`endif

endmodule
