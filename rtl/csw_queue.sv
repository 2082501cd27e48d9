// =============================================================================
// csw_queue.sv : per-port posted, non-posted and completion ordering lists
// =============================================================================

module csw_queue
  import csw_pkg::*;
#(
  parameter  int PORTS = NUM_PORTS,
  parameter  int CELLS = NUM_CELLS,
  parameter  int BANKS = NUM_BANKS,
  localparam int NE    = PORTS + 1
) (
  input logic i_clk,
  input logic i_rst_n,

  // Enqueue: ingress ports, then the local writer
  input  logic  [NE-1:0]             i_enq_valid,
  output logic  [NE-1:0]             o_enq_ready,
  input  logic  [NE-1:0][PORT_W-1:0] i_enq_port,
  input  logic  [NE-1:0][       1:0] i_enq_cls,
  input  desc_t [NE-1:0]             i_enq_desc,

  // List heads per egress port and class
  output logic  [PORTS-1:0][NUM_CLS-1:0] o_head_valid,
  output logic  [PORTS-1:0][NUM_CLS-1:0] o_head_eligible,
  output desc_t [PORTS-1:0][NUM_CLS-1:0] o_head_desc,
  input  logic  [PORTS-1:0][NUM_CLS-1:0] i_deq,

  // Link-down flush
  output logic [PORTS-1:0] o_port_empty
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int NL = PORTS * NUM_CLS;
  localparam int LIST_W = $clog2(NL);
  localparam int POSTED = int'(CLS_P);

  function automatic logic [LIST_W-1:0] list_of(input logic [PORT_W-1:0] port,
                                                input logic [1:0] cls);
    return LIST_W'(port * NUM_CLS + cls);
  endfunction

  // ===========================================================================
  // List state
  // ===========================================================================
  logic  [NL-1:0]             head_valid_r;
  desc_t [NL-1:0]             head_desc_r;
  logic  [NL-1:0]             single_r;  // the head is the tail
  logic  [NL-1:0]             fetch_r;  // next head on its way from the RAM
  logic  [NL-1:0]             pend_r;  // next head read not yet issued
  logic  [NL-1:0][CELL_W-1:0] tail_r;

  logic  [NL-1:0]             deq;
  logic  [NL-1:0]             empty;
  logic  [NL-1:0]             fetch_start;

  assign deq = i_deq;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      empty[l]       = !head_valid_r[l] && !fetch_r[l];
      fetch_start[l] = deq[l] && !single_r[l];
    end
  end

  // ===========================================================================
  // Enqueue choice
  // ===========================================================================
  logic               enq_valid;
  logic  [PORT_W-1:0] enq_port;
  logic  [       1:0] enq_cls;
  desc_t              enq_desc;
  logic  [LIST_W-1:0] enq_list;
  logic               enq_load;
  logic               accept_ok;
  logic               take_enq;

  csw_queue_enq #(
    .NE(NE)
  ) u_enq (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_enq_valid(i_enq_valid),
    .o_enq_ready(o_enq_ready),
    .i_enq_port (i_enq_port),
    .i_enq_cls  (i_enq_cls),
    .i_enq_desc (i_enq_desc),
    .o_valid    (enq_valid),
    .o_port     (enq_port),
    .o_cls      (enq_cls),
    .o_desc     (enq_desc),
    .i_take     (take_enq)
  );

  // The list taken is decoded from each enqueuer's own port and class, so
  // the head loads do not wait for the chosen request's multiplexers
  logic [NL-1:0] hit_enq;

  always_comb begin
    hit_enq = '0;
    for (int l = 0; l < NL; l++) begin
      for (int i = 0; i < NE; i++) begin
        hit_enq[l] |= o_enq_ready[i] && i_enq_port[i] == PORT_W'(l / NUM_CLS) &&
                      i_enq_cls[i] == 2'(l % NUM_CLS);
      end
    end
  end

  assign enq_list = list_of(enq_port, enq_cls);

  // An enqueue to a list that is empty after this cycle's dequeue loads the
  // head flops, which a read applied in this cycle holds. Any other enqueue
  // writes the tail's RAM entry from the stamp stage.
  assign enq_load = (hit_enq & (empty | (single_r & deq))) != '0;
  assign take_enq = enq_valid && accept_ok;

  // ===========================================================================
  // Stamp stage
  // ===========================================================================
  logic  [     NL-1:0]              stage_hit;
  logic                             stage_enq;
  logic                             stage_write;
  logic  [  PORTS-1:0]              stage_port;
  logic  [STAMP_W-1:0]              stamp;
  logic  [     NL-1:0]              elig;

  logic                             use_rd;
  logic  [ LIST_W-1:0]              rdata_list;
  desc_t                            rdata;
  logic  [     NL-1:0]              load;
  logic  [     NL-1:0][  SRC_W-1:0] head_src;
  logic  [     NL-1:0][STAMP_W-1:0] head_stamp;
  logic  [     NL-1:0][ CELL_W-1:0] head_cell;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      head_src[l]   = head_desc_r[l].stamp_src;
      head_stamp[l] = head_desc_r[l].stamp;
      head_cell[l]  = head_desc_r[l].cell0;
    end
  end

  csw_queue_stamp #(
    .PORTS(PORTS)
  ) u_stamp (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_enq_take   (take_enq),
    .i_enq_load   (enq_load),
    .i_enq_list   (enq_list),
    .i_enq_port   (enq_port),
    .i_enq_cls    (enq_cls),
    .i_enq_src    (enq_desc.stamp_src),
    .i_enq_ro     (enq_desc.ro),
    .i_read_valid (use_rd),
    .i_read_list  (rdata_list),
    .i_read_src   (rdata.stamp_src),
    .i_read_ro    (rdata.ro),
    .i_read_stamp (rdata.stamp),
    .i_head_load  (load),
    .i_deq        (deq),
    .i_head_src   (head_src),
    .i_head_stamp (head_stamp),
    .o_stage_head (stage_hit),
    .o_stage_enq  (stage_enq),
    .o_stage_write(stage_write),
    .o_stage_port (stage_port),
    .o_stamp      (stamp),
    .o_elig       (elig)
  );

  // ===========================================================================
  // Descriptor RAM
  // ===========================================================================
  logic [NL-1:0] rd_grant;

  csw_queue_ram #(
    .PORTS(PORTS),
    .CELLS(CELLS),
    .BANKS(BANKS)
  ) u_ram (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_enq_valid  (enq_valid),
    .o_enq_open   (accept_ok),
    .i_write      (take_enq && !enq_load),
    .i_write_desc (enq_desc),
    .i_write_cell (tail_r[enq_list]),
    .i_stamp_valid(stage_write),
    .i_stamp      (stamp),
    .i_pend       (pend_r),
    .i_head_cell  (head_cell),
    .o_grant      (rd_grant),
    .o_read_valid (use_rd),
    .o_read_list  (rdata_list),
    .o_read_desc  (rdata)
  );

  // ===========================================================================
  // Heads and tails
  // ===========================================================================
  logic  [NL-1:0] hit_rd;
  desc_t          load_desc;
  logic           rdata_single;

  // An enqueue taken before the read applies has already moved the tail
  assign rdata_single = rdata.cell0 == tail_r[rdata_list];
  assign load_desc    = use_rd ? rdata : enq_desc;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      hit_rd[l] = use_rd && rdata_list == LIST_W'(l);

      // Bypass into the head flops when the list is empty after this dequeue
      load[l]   = hit_rd[l] || (hit_enq[l] && (empty[l] || (single_r[l] && deq[l])));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= '0;
      single_r     <= '0;
      fetch_r      <= '0;
      pend_r       <= '0;
    end else begin
      for (int l = 0; l < NL; l++) begin
        head_valid_r[l] <= load[l] || (head_valid_r[l] && !deq[l]);

        // An enqueue behind a head read in flight leaves two
        if (hit_enq[l]) begin
          single_r[l] <= empty[l] || (single_r[l] && deq[l]);
        end else if (hit_rd[l]) begin
          single_r[l] <= rdata_single;
        end

        fetch_r[l] <= (fetch_r[l] && !hit_rd[l]) || fetch_start[l];
        pend_r[l]  <= (pend_r[l] && !rd_grant[l]) || fetch_start[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NL; l++) begin
      if (load[l]) begin
        head_desc_r[l] <= load_desc;
      end else if (stage_hit[l] && stage_enq) begin
        head_desc_r[l].stamp <= stamp;
      end
      if (hit_enq[l]) begin
        tail_r[l] <= enq_desc.cell0;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    for (int e = 0; e < PORTS; e++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        o_head_valid[e][c]    = head_valid_r[e*NUM_CLS+c];
        o_head_eligible[e][c] = head_valid_r[e*NUM_CLS+c] && elig[e*NUM_CLS+c];
        o_head_desc[e][c]     = head_desc_r[e*NUM_CLS+c];
      end
    end
  end

  // ===========================================================================
  // Port occupancy
  // ===========================================================================
  // A list waiting for its next head from the RAM still holds it. An enqueue
  // is listed from the cycle after it is taken, and its enqueuer still holds
  // it in the cycle it is taken.
  always_comb begin
    for (int e = 0; e < PORTS; e++) begin
      o_port_empty[e] = (empty[e*NUM_CLS+:NUM_CLS] == '1) && !stage_port[e];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  localparam int NSRC = PORTS + 1;
  localparam int SRC_IW = $clog2(NSRC);

  function automatic logic [SRC_IW-1:0] src_index(input logic [SRC_W-1:0] stamp_src);
    if (PORTS == int'(SRC_LOCAL)) begin
      return SRC_IW'(stamp_src);
    end
    return (stamp_src == SRC_LOCAL) ? SRC_IW'(PORTS) : SRC_IW'(stamp_src);
  endfunction

  for (genvar i = 0; i < NE; i++) begin : g_enq_chk
    a_enq_target :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid[i] |-> (int'(i_enq_port[i]) < PORTS) && (i_enq_cls[i] != 2'd3) &&
        ((int'(i_enq_desc[i].stamp_src) < PORTS) || (i_enq_desc[i].stamp_src == SRC_LOCAL)));

    // Verible breaks a wrapped property inside its sampled-value calls
    // verilog_format: off
    a_enq_not_own : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid[i] && i_enq_cls[i] == CLS_P |->
        int'(i_enq_desc[i].stamp_src) != int'(i_enq_port[i]));
    a_enq_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid[i] && !o_enq_ready[i] |=>
        i_enq_valid[i] && $stable(i_enq_port[i]) && $stable(i_enq_cls[i]) &&
        $stable(i_enq_desc[i]));
    // verilog_format: on
  end

  for (genvar l = 0; l < NL; l++) begin : g_list_chk
    a_fetch_no_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_r[l] |-> !head_valid_r[l]);
    a_pend_fetch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_r[l] |-> fetch_r[l]);
    a_load_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load[l] |-> !(head_valid_r[l] && !deq[l]) && !pend_r[l]);
    a_single_is_tail :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r[l] |-> single_r[l] == (head_desc_r[l].cell0 == tail_r[l]));
  end

  // A posted head's stamp is the departed count of its source
  // verilog_format: off
  for (genvar e = 0; e < PORTS; e++) begin : g_port_chk
    a_posted_stamp : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r[e*NUM_CLS+POSTED] |->
        u_stamp.p_deq[e][src_index(head_src[e*NUM_CLS+POSTED])] ==
          (stage_hit[e*NUM_CLS+POSTED] && stage_enq ? stamp : head_stamp[e*NUM_CLS+POSTED]));
  end
  // verilog_format: on

  // Accepting depends on registered state, and a read head applied holds
  // the head load path and the stamp stage
  a_no_enq_with_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_enq |-> !use_rd);
  a_ready_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_enq_ready != '0 |-> accept_ok);
  a_hit_is_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hit_enq == (take_enq ? NL'(1) << enq_list : '0));
  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(load));
  a_enq_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_enq_ready & i_enq_valid) != '0) == take_enq);
  a_read_needs_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    use_rd |-> fetch_r[rdata_list] && !pend_r[rdata_list]);
  a_deq_valid_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (deq & ~head_valid_r) == '0);
  a_deq_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_deq & ~o_head_eligible) == '0);

  // Shadow lists hold every queued descriptor with its enqueuer, that
  // enqueuer's sequence number and its stamp before wrapping. A descriptor
  // joins unstamped when it is taken and gets its stamp in the stamp stage.
  // Each edge checks the state first, then updates.
  desc_t           shadow_q      [   NL] [   $];
  longint unsigned shadow_seq    [   NL] [   $];
  longint unsigned shadow_full   [   NL] [   $];
  int              shadow_source [   NL] [   $];
  longint unsigned shadow_order  [   NL] [   $];
  longint unsigned enq_seq;
  longint unsigned stage_seq;
  longint unsigned enq_total     [PORTS] [NSRC];
  longint unsigned accepted_count[   NE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_seq   <= 0;
      stage_seq <= 0;
      for (int l = 0; l < NL; l++) begin
        shadow_q[l].delete();
        shadow_seq[l].delete();
        shadow_full[l].delete();
        shadow_source[l].delete();
        shadow_order[l].delete();
      end
      for (int e = 0; e < PORTS; e++) begin
        for (int s = 0; s < NSRC; s++) begin
          enq_total[e][s] <= 0;
        end
      end
      for (int i = 0; i < NE; i++) begin
        accepted_count[i] <= 0;
      end
    end else begin

      // Order, nothing lost
      for (int l = 0; l < NL; l++) begin
        a_none_lost : assert ((shadow_q[l].size() == 0) == empty[l]);
        if (head_valid_r[l]) begin
          a_head_is_oldest : assert (shadow_q[l].size() != 0 && shadow_q[l][0] == head_desc_r[l]);
        end
        if (shadow_q[l].size() != 0) begin
          a_tail_is_newest : assert (tail_r[l] == shadow_q[l][shadow_q[l].size()-1].cell0);
        end
        if (hit_rd[l]) begin
          a_read_is_next : assert (shadow_q[l].size() != 0 && shadow_q[l][0] == rdata);
        end
        for (int k = 1; k < shadow_source[l].size(); k++) begin
          for (int j = 0; j < k; j++) begin
            if (shadow_source[l][j] == shadow_source[l][k]) begin
              a_enqueuer_order : assert (shadow_order[l][j] < shadow_order[l][k]);
            end
          end
        end
      end

      // An empty port lists nothing taken before this cycle
      for (int e = 0; e < PORTS; e++) begin
        if (o_port_empty[e]) begin
          for (int c = 0; c < NUM_CLS; c++) begin
            a_port_empty : assert (shadow_q[e*NUM_CLS+c].size() == 0);
          end
        end
      end

      // Posted counts match the posted TLPs listed, less one not yet counted
      for (int e = 0; e < PORTS; e++) begin
        automatic int outstanding = 0;
        automatic
        int
        uncounted = (stage_enq && int'(u_stamp.fix_list_r) == e * NUM_CLS + POSTED) ? 1 : 0;
        for (int s = 0; s < NSRC; s++) begin
          outstanding += int'(STAMP_W'(u_stamp.p_enq[e][s] - u_stamp.p_deq[e][s]));
        end
        a_posted_counts : assert (outstanding + uncounted == shadow_q[e*NUM_CLS+POSTED].size());
      end

      // Stamps never ahead of P_enq, and no eligible head passes an earlier
      // posted TLP of its source
      for (int e = 0; e < PORTS; e++) begin
        for (int c = 1; c < NUM_CLS; c++) begin
          automatic int                l = e * NUM_CLS + c;
          automatic logic [LIST_W-1:0] p = LIST_W'(e * NUM_CLS + POSTED);
          automatic logic              unstamped = stage_hit[l] && stage_enq;
          if (head_valid_r[l] && shadow_seq[l].size() != 0 && !unstamped) begin
            automatic logic [SRC_IW-1:0] s = src_index(head_desc_r[l].stamp_src);
            a_stamp_not_ahead : assert (shadow_full[l][0] <= enq_total[e][s]);
            a_stamp_is_full : assert (STAMP_W'(shadow_full[l][0]) == head_desc_r[l].stamp);
            if (o_head_eligible[e][c] && !(c == int'(CLS_CPL) && head_desc_r[l].ro)) begin
              for (int k = 0; k < shadow_q[p].size(); k++) begin
                automatic logic same_source = src_index(shadow_q[p][k].stamp_src) == s;
                a_no_posted_pass : assert (!same_source || shadow_seq[p][k] >= shadow_seq[l][0]);
              end
            end
          end
        end
      end

      // Dequeues leave in order
      for (int l = 0; l < NL; l++) begin
        if (deq[l]) begin
          a_fifo_order : assert (shadow_q[l].size() != 0 && shadow_q[l][0] == head_desc_r[l]);
          if (shadow_q[l].size() != 0) begin
            void'(shadow_q[l].pop_front());
            void'(shadow_seq[l].pop_front());
            void'(shadow_full[l].pop_front());
            void'(shadow_source[l].pop_front());
            void'(shadow_order[l].pop_front());
          end
        end
      end

      // The stamp stage stamps the descriptor taken in the cycle before
      if (stage_enq) begin
        for (int k = 0; k < shadow_q[u_stamp.fix_list_r].size(); k++) begin
          if (shadow_seq[u_stamp.fix_list_r][k] == stage_seq) begin
            a_stamp_is_count : assert (STAMP_W'(shadow_full[u_stamp.fix_list_r][k]) == stamp);
            // verilator lint_off BLKSEQ
            shadow_q[u_stamp.fix_list_r][k].stamp = stamp;
            // verilator lint_on BLKSEQ
          end
        end
      end

      // The RAM is written with the stamped descriptor
      if (u_ram.wr_go) begin
        for (int l = 0; l < NL; l++) begin
          for (int k = 0; k + 1 < shadow_q[l].size(); k++) begin
            if (shadow_q[l][k].cell0 == u_ram.wr_cell_r) begin
              a_write_is_next : assert (shadow_q[l][k+1] == u_ram.wr_data);
            end
          end
        end
      end

      // The accepted enqueue joins its list at the tail, unstamped
      for (int i = 0; i < NE; i++) begin
        if (i_enq_valid[i] && o_enq_ready[i]) begin
          automatic logic  [SRC_IW-1:0] s = src_index(i_enq_desc[i].stamp_src);
          automatic int                 e = int'(i_enq_port[i]);
          automatic desc_t              unstamped = i_enq_desc[i];
          unstamped.stamp = '0;
          a_enq_is_chosen :
          assert (unstamped == enq_desc && int'(enq_list) == e * NUM_CLS + int'(i_enq_cls[i]));
          shadow_q[enq_list].push_back(enq_desc);
          shadow_seq[enq_list].push_back(enq_seq);
          shadow_full[enq_list].push_back(enq_total[e][s]);
          shadow_source[enq_list].push_back(i);
          shadow_order[enq_list].push_back(accepted_count[i]);
          if (i_enq_cls[i] == CLS_P) begin
            enq_total[e][s] <= enq_total[e][s] + 1;
          end
          accepted_count[i] <= accepted_count[i] + 1;
          stage_seq         <= enq_seq;
        end
      end
      enq_seq <= enq_seq + 1;
    end
  end

  // ===========================================================================
  // Ordering properties, also proved by formal/queue_order.sby
  // ===========================================================================
  // The shadow lists stand for the proof's cell ownership and order matrices
  function automatic logic shadow_is_head(input int l);
    return shadow_q[l].size() != 0 && shadow_q[l][0] == head_desc_r[l];
  endfunction

  // A posted TLP of the head's source listed on its port and taken earlier
  function automatic logic posted_ahead(input int l);
    automatic logic [LIST_W-1:0] p = LIST_W'((l / NUM_CLS) * NUM_CLS + POSTED);
    logic                        ahead;
    ahead = 1'b0;
    if (shadow_q[l].size() != 0) begin
      for (int k = 0; k < shadow_q[p].size(); k++) begin
        ahead |= src_index(shadow_q[p][k].stamp_src) == src_index(shadow_q[l][0].stamp_src) &&
            shadow_seq[p][k] < shadow_seq[l][0];
      end
    end
    return ahead;
  endfunction

  function automatic logic port_listed(input int e);
    logic listed;
    listed = 1'b0;
    for (int c = 0; c < NUM_CLS; c++) begin
      listed |= shadow_q[e*NUM_CLS+c].size() != 0;
    end
    return listed;
  endfunction

  for (genvar l = 0; l < NL; l++) begin : g_order_chk
    a_head_listed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid_r[l] |-> shadow_is_head(l));
    a_list_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) deq[l] |-> shadow_is_head(l));

    // A completion with Relaxed Ordering may pass
    if (l % NUM_CLS == int'(CLS_NP)) begin : g_np
      a_posted_first :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) deq[l] |-> !posted_ahead(l));
    end else if (l % NUM_CLS == int'(CLS_CPL)) begin : g_cpl
      // verilog_format: off
      a_posted_first : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        deq[l] && !head_desc_r[l].ro |-> !posted_ahead(l));
      // verilog_format: on
    end
  end

  for (genvar e = 0; e < PORTS; e++) begin : g_free_chk
    a_posted_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_head_eligible[e][POSTED] == o_head_valid[e][POSTED]);
    a_port_empty_listed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_port_empty[e] |-> !port_listed(e));
  end
`endif

endmodule
