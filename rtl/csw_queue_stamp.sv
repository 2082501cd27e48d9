// =============================================================================
// csw_queue_stamp.sv : posted counts, stamp stage and head eligibility
// =============================================================================

module csw_queue_stamp
  import csw_pkg::*;
#(
  parameter  int PORTS   = NUM_PORTS,
  localparam int NL      = PORTS * NUM_CLS,
  localparam int LIST_W  = $clog2(NL),
  localparam int PORT_IW = (PORTS > 1) ? $clog2(PORTS) : 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Enqueue taken
  input logic              i_enq_take,
  input logic              i_enq_load,
  input logic [LIST_W-1:0] i_enq_list,
  input logic [PORT_W-1:0] i_enq_port,
  input logic [       1:0] i_enq_cls,
  input logic [ SRC_W-1:0] i_enq_src,
  input logic              i_enq_ro,

  // Next head applied from the descriptor RAM
  input logic               i_read_valid,
  input logic [ LIST_W-1:0] i_read_list,
  input logic [  SRC_W-1:0] i_read_src,
  input logic               i_read_ro,
  input logic [STAMP_W-1:0] i_read_stamp,

  // List heads
  // verilator lint_off UNUSEDSIGNAL
  // Posted heads keep no eligibility flag, so their load bits are unused
  input logic [NL-1:0]              i_head_load,
  // verilator lint_on UNUSEDSIGNAL
  input logic [NL-1:0]              i_deq,
  input logic [NL-1:0][  SRC_W-1:0] i_head_src,
  input logic [NL-1:0][STAMP_W-1:0] i_head_stamp,

  // Stamp stage
  output logic [     NL-1:0] o_stage_head,
  output logic               o_stage_enq,
  output logic               o_stage_write,
  output logic [  PORTS-1:0] o_stage_port,
  output logic [STAMP_W-1:0] o_stamp,
  output logic [     NL-1:0] o_elig
);

  // ===========================================================================
  // Sizes and helpers
  // ===========================================================================
  localparam int NSRC = PORTS + 1;
  localparam int SRC_IW = $clog2(NSRC);
  localparam int POSTED = int'(CLS_P);
  localparam int PORT_PAD = 1 << PORT_IW;
  localparam int SRC_PAD = 1 << SRC_IW;

  // The local writer counts as the last source, which it already is at the
  // full size
  function automatic logic [SRC_IW-1:0] src_index(input logic [SRC_W-1:0] stamp_src);
    if (PORTS == int'(SRC_LOCAL)) begin
      return SRC_IW'(stamp_src);
    end
    return (stamp_src == SRC_LOCAL) ? SRC_IW'(PORTS) : SRC_IW'(stamp_src);
  endfunction

  // Posted count of one port and source, as balanced multiplexer trees.
  // Padding repeats the last entry, so those multiplexers fold away.
  function automatic logic [STAMP_W-1:0] count_of(
      input logic [PORTS-1:0][NSRC-1:0][STAMP_W-1:0] counts,  // every port and source
      input logic [PORT_IW-1:0] port,  // egress port
      input logic [SRC_IW-1:0] src);
    int                                            last_port;
    int                                            last_src;
    logic [PORT_PAD-1:0][   NSRC-1:0][STAMP_W-1:0] by_port;
    logic [ SRC_PAD-1:0][STAMP_W-1:0]              by_src;
    for (int e = 0; e < PORT_PAD; e++) begin
      last_port  = (e < PORTS) ? e : PORTS - 1;
      by_port[e] = counts[last_port];
    end
    for (int b = 0; b < PORT_IW; b++) begin
      for (int e = 0; e < (PORT_PAD >> (b + 1)); e++) begin
        by_port[e] = port[b] ? by_port[2*e+1] : by_port[2*e];
      end
    end
    for (int s = 0; s < SRC_PAD; s++) begin
      last_src  = (s < NSRC) ? s : NSRC - 1;
      by_src[s] = by_port[0][last_src];
    end
    for (int b = 0; b < SRC_IW; b++) begin
      for (int s = 0; s < (SRC_PAD >> (b + 1)); s++) begin
        by_src[s] = src[b] ? by_src[2*s+1] : by_src[2*s];
      end
    end
    return by_src[0];
  endfunction

  // Count plus one with every carry as its own AND tree, because the
  // increment sits behind the count multiplexers
  function automatic logic [STAMP_W-1:0] increment(input logic [STAMP_W-1:0] count);
    logic [STAMP_W-1:0] next;
    for (int i = 0; i < STAMP_W; i++) begin
      next[i] = count[i] ^ (&(count | ~STAMP_W'((1 << i) - 1)));
    end
    return next;
  endfunction

  // Port and class of a list number, as constant tables
  function automatic logic [PORT_IW-1:0] port_of(input logic [LIST_W-1:0] list);
    logic [PORT_IW-1:0] port;
    port = '0;
    for (int e = 0; e < PORTS; e++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        if (list == LIST_W'(e * NUM_CLS + c)) begin
          port = PORT_IW'(e);
        end
      end
    end
    return port;
  endfunction

  function automatic logic [1:0] cls_of(input logic [LIST_W-1:0] list);
    logic [1:0] cls;
    cls = '0;
    for (int e = 0; e < PORTS; e++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        if (list == LIST_W'(e * NUM_CLS + c)) begin
          cls = 2'(c);
        end
      end
    end
    return cls;
  endfunction


  // ===========================================================================
  // Stamp stage registers
  // ===========================================================================
  // A taken enqueue, or a read head applied, is stamped and checked for
  // eligibility in the cycle after, from these registers.
  logic                                      fix_valid_r;
  logic                                      fix_enq_r;  // an enqueue, else a read head
  logic                                      fix_load_r;  // its head was loaded
  logic [ LIST_W-1:0]                        fix_list_r;
  logic [PORT_IW-1:0]                        fix_port_r;
  logic [        1:0]                        fix_cls_r;
  logic [ SRC_IW-1:0]                        fix_src_r;
  logic                                      fix_ro_r;
  logic [STAMP_W-1:0]                        fix_stamp_r;  // stamp of a read head

  logic [  PORTS-1:0][NSRC-1:0][STAMP_W-1:0] p_enq;
  logic [  PORTS-1:0][NSRC-1:0][STAMP_W-1:0] p_deq;

  logic [     NL-1:0]                        fix_hit;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      fix_hit[l] = fix_valid_r && fix_load_r && fix_list_r == LIST_W'(l);
    end
  end

  // Posted counts of the stamp stage
  logic [STAMP_W-1:0] sel_enq_count;
  logic [STAMP_W-1:0] sel_deq_count;
  logic [STAMP_W-1:0] sel_enq_next;
  logic [STAMP_W-1:0] fix_stamp;

  assign sel_enq_count = count_of(p_enq, fix_port_r, fix_src_r);
  assign sel_deq_count = count_of(p_deq, fix_port_r, fix_src_r);
  assign sel_enq_next  = increment(sel_enq_count);
  assign fix_stamp     = fix_enq_r ? sel_enq_count : fix_stamp_r;

  // ===========================================================================
  // Posted departures
  // ===========================================================================
  // A posted head loaded by an enqueue in the cycle before has no stamp in
  // its flops yet, so its departure takes P_enq from the stamp stage, which
  // equals P_deq because its list was empty. Its departure reaches no
  // waiting head, because no posted TLP of any source was listed before it.
  logic [PORTS-1:0]              posted_deq;
  logic [PORTS-1:0]              posted_fix;
  logic [PORTS-1:0][ SRC_IW-1:0] posted_src;
  logic [PORTS-1:0][STAMP_W-1:0] posted_next;  // stamp plus one from the flops
  logic [PORTS-1:0][STAMP_W-1:0] posted_after;  // P_deq once the posted head has left
  logic [PORTS-1:0]              posted_reach;

  always_comb begin
    for (int e = 0; e < PORTS; e++) begin
      posted_deq[e]   = i_deq[e*NUM_CLS+POSTED];
      posted_fix[e]   = fix_enq_r && fix_hit[e*NUM_CLS+POSTED];
      posted_src[e]   = src_index(i_head_src[e*NUM_CLS+POSTED]);
      posted_next[e]  = increment(i_head_stamp[e*NUM_CLS+POSTED]);
      posted_after[e] = posted_fix[e] ? sel_enq_next : posted_next[e];
      posted_reach[e] = posted_deq[e] && !posted_fix[e];
    end
  end

  // ===========================================================================
  // Stamp stage
  // ===========================================================================
  // Every enqueue takes P_enq as its stamp. A head is reached once P_deq is
  // no further behind the stamp than P_enq is, which for an enqueue means
  // P_deq equals the stamp.
  logic fix_leaves;
  logic fix_elig;

  // A posted TLP of the stage's port and source leaving in this cycle that
  // brings P_deq to the stamp
  assign fix_leaves = posted_reach[fix_port_r] && posted_src[fix_port_r] == fix_src_r &&
                      posted_next[fix_port_r] == fix_stamp;
  assign fix_elig   = (fix_cls_r == CLS_P) || (fix_cls_r == CLS_CPL && fix_ro_r) ||
                      STAMP_W'(sel_deq_count - fix_stamp) <= STAMP_W'(sel_enq_count - fix_stamp) ||
                      fix_leaves;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fix_valid_r <= 1'b0;
    end else begin
      fix_valid_r <= i_enq_take || i_read_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_valid) begin
      fix_enq_r   <= 1'b0;
      fix_load_r  <= 1'b1;
      fix_list_r  <= i_read_list;
      fix_port_r  <= port_of(i_read_list);
      fix_cls_r   <= cls_of(i_read_list);
      fix_src_r   <= src_index(i_read_src);
      fix_ro_r    <= i_read_ro;
      fix_stamp_r <= i_read_stamp;
    end else begin
      fix_enq_r   <= 1'b1;
      fix_load_r  <= i_enq_load;
      fix_list_r  <= i_enq_list;
      fix_port_r  <= PORT_IW'(i_enq_port);
      fix_cls_r   <= i_enq_cls;
      fix_src_r   <= src_index(i_enq_src);
      fix_ro_r    <= i_enq_ro;
      fix_stamp_r <= '0;
    end
  end

  // ===========================================================================
  // Eligibility
  // ===========================================================================
  // A head once eligible stays so, because the modular compare could
  // flicker after 2^STAMP_W posted TLPs pass a request held for credits.
  // Posted heads are never held by ordering and keep no flag.
  for (genvar l = 0; l < NL; l++) begin : g_elig
    if (l % NUM_CLS == POSTED) begin : g_posted
      assign o_elig[l] = 1'b1;
    end else begin : g_waiting
      localparam int E = l / NUM_CLS;

      logic elig_r;
      logic same_source;
      logic reached_now;

      // Reached when the last posted TLP of its source ahead of it leaves
      // and P_deq becomes its stamp
      assign same_source = posted_src[E] == src_index(i_head_src[l]);
      assign reached_now = posted_reach[E] && same_source && posted_next[E] == i_head_stamp[l];

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          elig_r <= 1'b0;
        end else if (i_head_load[l]) begin
          elig_r <= 1'b0;
        end else if (fix_hit[l]) begin
          elig_r <= fix_elig;
        end else if (reached_now) begin
          elig_r <= 1'b1;
        end
      end

      assign o_elig[l] = elig_r;
    end
  end

  // ===========================================================================
  // Posted counts
  // ===========================================================================
  // No TLP goes back out of its ingress port, so the counts of a port for
  // its own source stay zero and keep no flops
  for (genvar e = 0; e < PORTS; e++) begin : g_count_port
    for (genvar s = 0; s < NSRC; s++) begin : g_count_src
      if (s == e) begin : g_own
        assign p_enq[e][s] = '0;
        assign p_deq[e][s] = '0;
      end else begin : g_count
        logic [STAMP_W-1:0] enq_r;
        logic [STAMP_W-1:0] deq_r;

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            enq_r <= '0;
            deq_r <= '0;
          end else begin
            if (fix_valid_r && fix_enq_r && fix_cls_r == CLS_P &&
                fix_port_r == PORT_IW'(e) && fix_src_r == SRC_IW'(s)) begin
              enq_r <= sel_enq_next;
            end
            if (posted_deq[e] && posted_src[e] == SRC_IW'(s)) begin
              deq_r <= posted_after[e];
            end
          end
        end

        assign p_enq[e][s] = enq_r;
        assign p_deq[e][s] = deq_r;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_stage_head  = fix_hit;
  assign o_stage_enq   = fix_valid_r && fix_enq_r;
  assign o_stage_write = fix_valid_r && fix_enq_r && !fix_load_r;
  assign o_stamp       = sel_enq_count;

  always_comb begin
    for (int e = 0; e < PORTS; e++) begin
      o_stage_port[e] = fix_valid_r && fix_enq_r && fix_port_r == PORT_IW'(e);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_stage_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_enq_take && i_read_valid));

  for (genvar l = 0; l < NL; l++) begin : g_list_chk
    // A head waiting for its stamp stage is never dequeued unless posted
    a_fix_before_deq :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fix_hit[l] && (l % NUM_CLS != POSTED) && !(fix_cls_r == CLS_CPL && fix_ro_r) |-> !i_deq[l]);
  end
`endif

endmodule
