// =============================================================================
// csw_fc_pool.sv : window growth from the partner's stalls
// =============================================================================

module csw_fc_pool
  import csw_pkg::*;
#(
  parameter int PORTS = NUM_PORTS,
  localparam int GROW_N = 2 * (PORTS - 1),  // posted and completion of ports 1 up
  localparam int GROW_W = $clog2(GROW_N),
  parameter logic [HCRED_W-1:0] INIT_HDR = HCRED_W'(1),
  parameter logic [DCRED_W-1:0] INIT_DATA = DCRED_W'(32),
  parameter int CAP = 160,
  parameter int POOL = 211,
  parameter int DEADLINE = 288,
  parameter int LOOP_MIN = 232,
  localparam int STEP_W = 4
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic [GROW_N-1:0] i_link_up,
  input logic [GROW_N-1:0] i_restart,

  // Limits, acknowledges, pending updates and received counts
  input logic [GROW_N-1:0][HCRED_W-1:0] i_cl_hdr,
  input logic [GROW_N-1:0]              i_upd_ack,
  input logic [GROW_N-1:0]              i_dirty,
  input logic [GROW_N-1:0][HCRED_W-1:0] i_cr_hdr,

  // Growth request, taken by the limit arbiter
  output logic              o_grow_valid,
  output logic [GROW_W-1:0] o_grow_class,
  output logic [STEP_W-1:0] o_grow_steps,
  input  logic              i_grow_take,
  input  logic [GROW_N-1:0] i_grow_done,

  // Steps taken back by withholding a return
  output logic [GROW_N-1:0] o_reclaim,
  input  logic [GROW_N-1:0] i_reclaim,

  output logic [GROW_N-1:0][STEP_W-1:0] o_steps
);

  // ===========================================================================
  // Steps
  // ===========================================================================
  // A step is one header and 32 data credits. Every growable class starts
  // from the same floor, and the pool is counted in whole steps at the most
  // cells one step can reserve.
  localparam int TICK = 8;  // deadline counted in ticks
  localparam int TICK_W = $clog2(TICK);
  localparam int LEFT_W = $clog2(DEADLINE / TICK + 1);
  localparam int SNAP_W = 6;
  localparam int COUNT_W = $clog2(GROW_N + 1);

  function automatic int resv_at(input int steps);
    return window_cells(int'(INIT_HDR) + steps, int'(INIT_DATA) + 32 * steps);
  endfunction

  function automatic int max_steps();
    int steps;
    steps = 0;
    while (steps < (1 << STEP_W) - 1 && resv_at(
        steps + 1
    ) <= CAP) begin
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

  localparam int STEPS = max_steps();
  localparam int STEP_CELLS = step_cells();
  localparam int POOL_STEPS = POOL / STEP_CELLS;
  localparam int ROOM_W = $clog2(GROW_N * ((1 << STEP_W) - 1) + 1);

  // Equal share of the pool among n stalled classes
  function automatic logic [GROW_N:0][STEP_W-1:0] share_table();
    logic [GROW_N:0][STEP_W-1:0] table_v;
    table_v[0] = STEP_W'(POOL_STEPS);
    for (int n = 1; n <= GROW_N; n++) begin
      table_v[n] = STEP_W'(POOL_STEPS / n);
    end
    return table_v;
  endfunction

  localparam logic [GROW_N:0][STEP_W-1:0] SHARE = share_table();

  // ===========================================================================
  // Snapshots
  // ===========================================================================
  // A snapshot is a limit the partner has been sent: the InitFC value at
  // link-up or the limit of the next acknowledged UpdateFC after a
  // judgement. The partner is stalled when its received count reaches the
  // snapshot within the deadline of 288 cycles, which covers the link loop.
  // A snapshot that outlives the deadline unspent shows a partner with
  // credits to spare. A later UpdateFC with a higher limit cuts the deadline
  // to 232 cycles after it, shorter than any link loop, so the partner cannot
  // reach the snapshot with credits it was sent after it. A partner that has
  // received everything of a limit that waits for no UpdateFC is stalled at
  // once, so a spent window with no return behind it never waits for the
  // periodic UpdateFC.
  logic [GROW_N-1:0][SNAP_W-1:0] snap_r;
  logic [GROW_N-1:0]             live_r;
  logic [GROW_N-1:0]             wait_r;
  logic [GROW_N-1:0]             stall_r;
  logic [GROW_N-1:0][LEFT_W-1:0] left_r;
  logic [TICK_W-1:0]             tick_r;
  logic                          tick;

  // A deadline ends up to one tick early, 281 to 288 and 225 to 232 cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_r <= '0;
    end else begin
      tick_r <= tick_r + 1'b1;
    end
  end

  assign tick = (tick_r == '1);

  logic [GROW_N-1:0][STEP_W-1:0] steps_r;
  logic [GROW_N-1:0]             link_up_r;
  logic [GROW_N-1:0]             spent;
  logic [GROW_N-1:0]             expire;
  logic [GROW_N-1:0]             take_snap;
  logic [GROW_N-1:0]             pick;
  logic                          judge;
  logic                          grow;
  logic [STEP_W-1:0]             grow_steps;
  logic [STEP_W-1:0]             steps_after;

  // The judgement sees the link state and the received counts one cycle
  // late, because the raw inputs arrive too late for its depth. A count only
  // rises toward the current limit, so an old count never shows a stall that
  // the new one does not. The grant itself still checks the raw link state,
  // so no step is taken in the cycle a link falls.
  logic [GROW_N-1:0][SNAP_W-1:0] cr_hdr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r <= '0;
      cr_hdr_r  <= '0;
    end else begin
      link_up_r <= i_link_up;
      for (int k = 0; k < GROW_N; k++) begin
        cr_hdr_r[k] <= SNAP_W'(i_cr_hdr[k]);
      end
    end
  end

  for (genvar k = 0; k < GROW_N; k++) begin : g_snap
    logic [SNAP_W-1:0] spent_past;
    logic              spent_snap;
    logic              spent_all;

    assign spent_past   = cr_hdr_r[k] - snap_r[k];
    assign spent_snap   = live_r[k] && !spent_past[SNAP_W-1];
    assign spent_all    = !i_dirty[k] && (cr_hdr_r[k] == SNAP_W'(i_cl_hdr[k]));
    assign spent[k]     = link_up_r[k] && !wait_r[k] && (spent_snap || spent_all);
    assign expire[k]    = live_r[k] && (left_r[k] == '0) && !spent[k];
    assign take_snap[k] = !live_r[k] && !wait_r[k] && !i_grow_done[k] && i_upd_ack[k];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_link_up[k] || i_restart[k]) begin
        snap_r[k]  <= SNAP_W'(INIT_HDR);
        live_r[k]  <= 1'b1;
        wait_r[k]  <= 1'b0;
        stall_r[k] <= 1'b0;
        left_r[k]  <= LEFT_W'(DEADLINE / TICK);
      end else begin
        if (judge && pick[k]) begin
          live_r[k]  <= 1'b0;
          stall_r[k] <= 1'b1;
        end else if (expire[k]) begin
          live_r[k]  <= 1'b0;
          stall_r[k] <= 1'b0;
        end else if (take_snap[k]) begin
          snap_r[k] <= SNAP_W'(i_cl_hdr[k]);
          live_r[k] <= 1'b1;
        end

        if (take_snap[k]) begin
          left_r[k] <= LEFT_W'(DEADLINE / TICK);
        end else if (live_r[k] && i_upd_ack[k] && i_dirty[k] && (left_r[k] > LEFT_W'(LOOP_MIN / TICK))) begin
          left_r[k] <= LEFT_W'(LOOP_MIN / TICK);
        end else if (live_r[k] && tick && (left_r[k] != '0)) begin
          left_r[k] <= left_r[k] - 1'b1;
        end

        if (grow && pick[k]) begin
          wait_r[k] <= 1'b1;
        end else if (i_grow_done[k]) begin
          wait_r[k] <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_restart[k]) begin
        steps_r[k] <= '0;
      end else if (grow && pick[k]) begin
        steps_r[k] <= steps_after;
      end else if (i_reclaim[k]) begin
        steps_r[k] <= steps_r[k] - 1'b1;
      end
    end
  end

  assign o_steps = steps_r;

  // ===========================================================================
  // Choice among stalled classes
  // ===========================================================================
  // Round robin from a thermometer pointer, one judgement at a time
  logic [GROW_N-1:0] prio_r;
  logic [GROW_N-1:0] spent_high;
  logic [GROW_N-1:0] spent_pick;
  logic [GROW_W-1:0] pick_class;
  logic              req_busy;

  assign spent_high = spent & prio_r;
  assign spent_pick = (spent_high != '0) ? spent_high : spent;
  assign pick       = spent_pick & ~(spent_pick - 1'b1);
  assign judge      = (spent != '0) && !req_busy;

  always_comb begin
    pick_class = '0;
    for (int k = 0; k < GROW_N; k++) begin
      if (pick[k]) begin
        pick_class = pick_class | GROW_W'(k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_r <= '1;
    end else if (judge) begin
      prio_r <= ~((pick << 1) - 1'b1);
    end
  end

  // ===========================================================================
  // Judgement
  // ===========================================================================
  // A stalled class doubles its header window, within its cap, the pool and
  // an equal share of the pool among the classes stalled lately. Past that
  // share it takes one step at a time, and only while no stalled class is
  // below it, so the pool is used up without one class taking another's part.
  logic [COUNT_W-1:0] stalled_count;
  logic [ STEP_W-1:0] share;
  logic [ GROW_N-1:0] below_share;
  logic               other_below;
  logic [ ROOM_W-1:0] steps_sum;
  logic [ ROOM_W-1:0] room;
  logic [ STEP_W-1:0] room_steps;
  logic [ STEP_W-1:0] steps_now;
  logic [ STEP_W-1:0] to_cap;
  logic [ STEP_W-1:0] to_share;
  logic [ STEP_W-1:0] double;

  always_comb begin
    stalled_count = '0;
    steps_sum     = '0;
    for (int k = 0; k < GROW_N; k++) begin
      stalled_count = stalled_count + COUNT_W'(stall_r[k] || spent[k]);
      steps_sum     = steps_sum + ROOM_W'(steps_r[k]);
    end
  end

  assign share = SHARE[stalled_count];

  for (genvar k = 0; k < GROW_N; k++) begin : g_below
    assign below_share[k] = (stall_r[k] || spent[k]) && (steps_r[k] < share);
  end

  assign other_below = (below_share & ~pick) != '0;
  assign room        = ROOM_W'(POOL_STEPS) - steps_sum;
  assign room_steps  = (room > ROOM_W'((1 << STEP_W) - 1)) ? '1 : STEP_W'(room);
  assign steps_now   = steps_r[pick_class];
  assign to_cap      = STEP_W'(STEPS) - steps_now;
  assign double      = steps_now + STEP_W'(INIT_HDR);
  assign to_share    = (steps_now < share) ? share - steps_now : STEP_W'(!other_below);

  always_comb begin
    grow_steps = double;
    if (to_cap < grow_steps) begin
      grow_steps = to_cap;
    end
    if (room_steps < grow_steps) begin
      grow_steps = room_steps;
    end
    if (to_share < grow_steps) begin
      grow_steps = to_share;
    end
  end

  assign steps_after = steps_now + grow_steps;
  assign grow        = judge && (grow_steps != '0) && ((pick & i_link_up) != '0);

  // ===========================================================================
  // Reclaim
  // ===========================================================================
  // With the pool empty and a stalled class below its share, a class above
  // the share gives back one step for each of its TLPs of 32 data credits
  // that leaves, because that return is withheld from its limit. Advertised
  // credits are never taken back, so a class whose credits are not spent
  // keeps its steps.
  logic pool_short;

  assign pool_short = (room == '0) && (below_share != '0);

  for (genvar k = 0; k < GROW_N; k++) begin : g_reclaim
    assign o_reclaim[k] = pool_short && (steps_r[k] > share);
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
      grow_class_r <= pick_class;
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

  always_comb begin
    excess_now = 0;
    for (int k = 0; k < GROW_N; k++) begin
      excess_now += resv_at(int'(steps_r[k])) - resv_at(0);
    end
  end

  a_pool_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) excess_now <= POOL);
  a_room_safe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(steps_sum) <= POOL_STEPS);
  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grow_take |-> grow_valid_r);
  a_grow_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grow |-> !grow_valid_r);
  a_restart_no_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grow_valid_r |-> !i_restart[grow_class_r]);
  a_pick_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) judge |-> $onehot(pick));
  a_reclaim_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      i_reclaim
  ) && ((i_reclaim & o_reclaim) == i_reclaim));

  for (genvar k = 0; k < GROW_N; k++) begin : g_cap
    a_within_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) resv_at(int'(steps_r[k])) <= CAP);
    // The difference of a live snapshot and the received count never wraps
    a_snap_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up[k] || !link_up_r[k])
      live_r[k] |-> ((cr_hdr_r[k] - snap_r[k]) < SNAP_W'(1 << (SNAP_W - 1)))
                 || ((snap_r[k] - cr_hdr_r[k]) <= SNAP_W'(STEPS + INIT_HDR)));
    a_wait_not_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r[k] |-> !live_r[k]);
    a_reclaim_not_grown :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reclaim[k] |-> !(grow && pick[k]) && (steps_r[k] != '0));
  end
`endif

endmodule
