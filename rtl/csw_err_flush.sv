// =============================================================================
// csw_err_flush.sv : link-down flush sequence and link enables
// =============================================================================

module csw_err_flush
  import csw_pkg::*;
#(
  parameter int PORTS = NUM_PORTS
) (
  input logic i_clk,
  input logic i_rst_n,

  input  logic [PORTS-1:0] i_link_up,
  input  logic [PORTS-1:0] i_link_live,
  input  logic [PORTS-1:0] i_link_disable,
  output logic [PORTS-1:0] o_link_enable,

  // Flush of each downstream port
  output logic [PORTS-1:0] o_flush,
  output logic [PORTS-1:1] o_ur_open,
  input  logic [PORTS-1:0] i_ur_busy,
  input  logic [PORTS-1:0] i_enq_busy,

  // End condition
  input  logic [PORTS-1:0]            i_egr_idle,
  input  logic [PORTS-1:0]            i_port_empty,
  input  logic [PORTS-1:0]            i_ing_busy,
  input  logic [PORTS-1:0][PORTS-1:0] i_ing_route_up,
  input  logic [PORTS-1:0]            i_rx_idle,
  output logic [PORTS-1:0]            o_fc_restart
);

  // ===========================================================================
  // Upstream port
  // ===========================================================================
  // A link-down of port 0 resets the core, so port 0 is never flushed.
  logic             up_enable_r;
  logic [PORTS-1:0] in_flush;
  logic [PORTS-1:0] seen_idle;
  logic [PORTS-1:0] routed_up;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_enable_r <= 1'b0;
    end else begin
      up_enable_r <= 1'b1;
    end
  end

  assign o_link_enable[0] = up_enable_r && i_rst_n;
  assign o_flush[0]       = 1'b0;
  assign o_fc_restart[0]  = 1'b0;

  logic unused_up;
  assign unused_up = i_link_up[0] ^ i_link_live[0] ^ i_link_disable[0] ^ i_ur_busy[0] ^ i_enq_busy[0]
                   ^ i_egr_idle[0] ^ i_port_empty[0] ^ i_ing_busy[0] ^ i_rx_idle[0]
                   ^ in_flush[0] ^ seen_idle[0] ^ routed_up[0];

  // ===========================================================================
  // Downstream ports
  // ===========================================================================
  typedef enum logic {
    S_UP    = 1'b0,
    S_FLUSH = 1'b1
  } state_e;

  for (genvar n = 1; n < PORTS; n++) begin : g_port
    state_e state_r;
    logic   live_r;
    logic   seen_idle_r;
    logic   enable_r;
    logic   restart_r;
    logic   fall;
    logic   idle_now;
    logic   done;

    // Routing snapshots of every ingress that still saw port n up
    always_comb begin
      routed_up[n] = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        routed_up[n] = routed_up[n] || i_ing_route_up[p][n];
      end
    end

    // Link Disable while the link is up flushes as a link-down does. A flush
    // starts only from the live link, so the late fall of a stale link_up
    // starts none, while the idle mark and the end still wait for the raw
    // link_up to fall.
    assign fall = live_r && (!i_link_live[n] || i_link_disable[n]);
    assign idle_now = !i_link_up[n] && !i_ing_busy[n];

    // The link must be down as well, because a disabled link may still be
    // up for a while and its ingress would keep receiving.
    assign done = (state_r == S_FLUSH) && !i_link_up[n] && seen_idle_r
                  && !routed_up[n] && i_port_empty[n] && i_egr_idle[n]
                  && !i_ur_busy[n] && !i_enq_busy[n] && i_rx_idle[n];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r     <= S_UP;
        live_r      <= 1'b0;
        seen_idle_r <= 1'b0;
        enable_r    <= 1'b0;
        restart_r   <= 1'b0;
      end else begin
        live_r    <= i_link_live[n];
        restart_r <= done;
        case (state_r)
          S_UP: begin
            if (fall) begin
              state_r     <= S_FLUSH;
              seen_idle_r <= 1'b0;
            end
          end
          default: begin
            if (done) begin
              state_r <= S_UP;
            end
            if (idle_now) begin
              seen_idle_r <= 1'b1;
            end
          end
        endcase

        // High in the cycle after the restart pulse at the earliest
        enable_r <= (state_r == S_UP) && !fall && !i_link_disable[n];
      end
    end

    assign in_flush[n]      = (state_r == S_FLUSH);
    assign seen_idle[n]     = seen_idle_r;
    assign o_link_enable[n] = enable_r && i_rst_n;
    assign o_flush[n]       = in_flush[n];
    assign o_ur_open[n]     = in_flush[n] && seen_idle_r;
    assign o_fc_restart[n]  = restart_r;
  end

  assign in_flush[0]  = 1'b0;
  assign seen_idle[0] = 1'b0;
  assign routed_up[0] = 1'b0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  for (genvar n = 1; n < PORTS; n++) begin : g_chk
    a_enable_low_in_flush :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush[n] |-> !o_link_enable[n]);
    a_restart_on_end :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fc_restart[n] |-> $past(
        o_flush[n] && !i_link_up[n] && !routed_up[n] && i_port_empty[n]
                                && i_egr_idle[n] && !i_ur_busy[n] && !i_enq_busy[n]
                                && i_rx_idle[n] && seen_idle[n]
    ));
    a_restart_leaves_flush :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fc_restart[n] |-> !o_flush[n] && !o_link_enable[n]);
    a_enable_disabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_link_disable[n]
    ) |-> !o_link_enable[n]);
    a_ur_after_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ur_open[n] |-> o_flush[n] && seen_idle[n]);
    a_flush_on_fall :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(i_link_live[n]) |=> o_flush[n]);
    a_flush_from_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !g_port[n].live_r && !o_flush[n] |=> !o_flush[n]);
  end
`endif

endmodule
