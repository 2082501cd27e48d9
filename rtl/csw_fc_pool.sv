// =============================================================================
// csw_fc_pool.sv : window growth from the partner's stalls
// =============================================================================

module csw_fc_pool
  import csw_pkg::*;
#(
  parameter  int                   PORTS     = NUM_PORTS,
  localparam int                   GROW_N    = 2 * (PORTS - 1),   // posted and completion of ports 1 up
  localparam int                   GROW_W    = $clog2(GROW_N),
  parameter  logic [HCRED_W-1:0]   INIT_HDR  = HCRED_W'(1),
  parameter  logic [DCRED_W-1:0]   INIT_DATA = DCRED_W'(32),
  parameter  int                   CAP       = 160,
  parameter  int                   POOL      = 203,
  parameter  int                   PERIOD    = 288,
  localparam int                   STEP_W    = 4
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic [GROW_N-1:0]                i_link_up,
  input  logic [GROW_N-1:0]                i_restart,

  // Limits, acknowledges and received counts of the growable classes
  input  logic [GROW_N-1:0][HCRED_W-1:0]   i_cl_hdr,
  input  logic [GROW_N-1:0]                i_upd_ack,
  input  logic [GROW_N-1:0][HCRED_W-1:0]   i_cr_hdr,

  // Growth request, taken by the limit arbiter
  output logic                             o_grow_valid,
  output logic [GROW_W-1:0]                o_grow_class,
  output logic [STEP_W-1:0]                o_grow_steps,
  input  logic                             i_grow_take,
  input  logic [GROW_N-1:0]                i_grow_done,

  output logic [GROW_N-1:0][STEP_W-1:0]    o_steps
);

  // ===========================================================================
  // Steps
  // ===========================================================================
  // A step is one header and 32 data credits. Every growable class starts
  // from the same floor, and the pool is counted in whole steps at the most
  // cells one step can reserve.
  localparam int PHASE_W  = $clog2(PERIOD);
  localparam int STRIDE_W = 4;                                  // 16 cycles between classes
  localparam int SNAP_W   = 6;

  function automatic int resv(input int hdr, input int data);
    return hdr + (data + ((hdr < data) ? hdr : data)) / 2;
  endfunction

  function automatic int resv_at(input int steps);
    return resv(int'(INIT_HDR) + steps, int'(INIT_DATA) + 32 * steps);
  endfunction

  function automatic int max_steps();
    int steps;
    steps = 0;
    while (steps < (1 << STEP_W) - 1 && resv_at(steps + 1) <= CAP) begin
      steps++;
    end
    return steps;
  endfunction

  function automatic int step_cells();
    int most;
    most = 0;
    for (int n = 0; n < max_steps(); n++) begin
      if (resv_at(n + 1) - resv_at(n) > most) begin
        most = resv_at(n + 1) - resv_at(n);
      end
    end
    return most;
  endfunction

  localparam int STEPS      = max_steps();
  localparam int STEP_CELLS = step_cells();
  localparam int POOL_STEPS = POOL / STEP_CELLS;
  localparam int ROOM_W     = $clog2(POOL_STEPS + 1);

  // ===========================================================================
  // Evaluation schedule
  // ===========================================================================
  // Class k is judged once per period, at phase 16k. The period covers the
  // link loop, so the partner has had time to spend the limit of the snapshot.
  logic [PHASE_W-1:0] phase_r;
  logic               judge;
  logic [GROW_W-1:0]  judge_class;
  logic               pass_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (phase_r == PHASE_W'(PERIOD - 1))) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
    end
  end

  assign judge_class = GROW_W'(phase_r >> STRIDE_W);
  assign judge       = (phase_r[STRIDE_W-1:0] == '0) && ((phase_r >> STRIDE_W) < PHASE_W'(GROW_N));
  assign pass_end    = judge && (judge_class == GROW_W'(GROW_N - 1));

  // ===========================================================================
  // Snapshot of the acknowledged limit
  // ===========================================================================
  // After each judgement (or after the growth it granted has reached the
  // limit) the next acknowledged limit is taken, which the partner will hear.
  logic [GROW_N-1:0][SNAP_W-1:0]  snap_r;
  logic [GROW_N-1:0]              armed_r;
  logic [GROW_N-1:0][STEP_W-1:0]  steps_r;
  logic                           grow;
  logic [STEP_W-1:0]              grow_steps;
  logic [STEP_W-1:0]              steps_after;

  for (genvar k = 0; k < GROW_N; k++) begin : g_snap
    logic judged;

    assign judged = judge && (judge_class == GROW_W'(k)) && !armed_r[k];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_link_up[k] || i_restart[k]) begin
        snap_r[k]  <= SNAP_W'(INIT_HDR);
        armed_r[k] <= 1'b0;
      end else if (armed_r[k]) begin
        if (i_upd_ack[k]) begin
          snap_r[k]  <= SNAP_W'(i_cl_hdr[k]);
          armed_r[k] <= 1'b0;
        end
      end else if ((judged && !grow) || i_grow_done[k]) begin
        armed_r[k] <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_restart[k]) begin
        steps_r[k] <= '0;
      end else if (judged && grow) begin
        steps_r[k] <= steps_after;
      end
    end
  end

  assign o_steps = steps_r;

  // ===========================================================================
  // Judgement
  // ===========================================================================
  // The partner has spent everything of the snapshot when its received count
  // has reached it. Header credits suffice, because a floor of 32 data credits
  // per header never runs out of data before headers. A stalled class doubles
  // its header window, within its cap and the pool.
  logic [SNAP_W-1:0]  spent_past;
  logic [STEP_W-1:0]  steps_now;
  logic               stalled;
  logic               req_busy;
  logic [ROOM_W-1:0]  room_r;
  logic [ROOM_W-1:0]  used_r;
  logic [STEP_W-1:0]  to_cap;
  logic [STEP_W-1:0]  double;
  logic [STEP_W-1:0]  room_steps;

  assign spent_past = SNAP_W'(i_cr_hdr[judge_class]) - snap_r[judge_class];
  assign steps_now  = steps_r[judge_class];
  assign stalled    = i_link_up[judge_class] && !armed_r[judge_class]
                   && !spent_past[SNAP_W-1];
  assign to_cap     = STEP_W'(STEPS) - steps_now;
  assign double     = steps_now + STEP_W'(INIT_HDR);
  assign room_steps = STEP_W'(room_r);

  always_comb begin
    grow_steps = double;
    if (to_cap < grow_steps) begin
      grow_steps = to_cap;
    end
    if (room_steps < grow_steps) begin
      grow_steps = room_steps;
    end
  end

  assign steps_after = steps_now + grow_steps;
  assign grow        = judge && stalled && !req_busy && (grow_steps != '0);

  // ===========================================================================
  // Pool in use
  // ===========================================================================
  // Every pass over the classes sums their steps, and room_r is reloaded at
  // the end of the pass. Between passes a restart only frees steps, so
  // room_r stays on the safe side.
  logic [ROOM_W-1:0] cost;
  logic [ROOM_W-1:0] used_nxt;

  assign cost     = grow ? ROOM_W'(grow_steps) : '0;
  assign used_nxt = ((judge_class == '0) ? '0 : used_r) + ROOM_W'(steps_now) + cost;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
      room_r <= ROOM_W'(POOL_STEPS);
    end else if (judge) begin
      used_r <= used_nxt;
      room_r <= pass_end ? ROOM_W'(POOL_STEPS) - used_nxt : room_r - cost;
    end
  end

  // ===========================================================================
  // Growth request
  // ===========================================================================
  logic              grow_valid_r;
  logic [GROW_W-1:0] grow_class_r;
  logic [STEP_W-1:0] grow_steps_r;

  assign req_busy = grow_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grow_valid_r <= 1'b0;
    end else if (grow) begin
      grow_valid_r <= 1'b1;
    end else if (i_grow_take) begin
      grow_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (grow) begin
      grow_class_r <= judge_class;
      grow_steps_r <= grow_steps;
    end
  end

  // A request decided before a link-down is still added, because its steps
  // are already counted. The restart waits for it.
  assign o_grow_valid = grow_valid_r;
  assign o_grow_class = grow_class_r;
  assign o_grow_steps = grow_steps_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  int excess_now;
  int steps_sum;

  always_comb begin
    excess_now = 0;
    steps_sum  = 0;
    for (int k = 0; k < GROW_N; k++) begin
      excess_now += resv_at(int'(steps_r[k])) - resv_at(0);
      steps_sum  += int'(steps_r[k]);
    end
  end

  a_pool_budget : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    excess_now <= POOL);
  a_room_safe : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    steps_sum + int'(room_r) <= POOL_STEPS);
  a_take_offered : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grow_take |-> grow_valid_r);
  a_grow_one_request : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grow |-> !grow_valid_r);
  a_restart_no_request : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grow_valid_r |-> !i_restart[grow_class_r]);

  for (genvar k = 0; k < GROW_N; k++) begin : g_cap
    a_within_cap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resv_at(int'(steps_r[k])) <= CAP);
  end
`endif

endmodule
