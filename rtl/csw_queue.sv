// =============================================================================
// csw_queue.sv : per-port posted, non-posted and completion ordering lists
// =============================================================================

module csw_queue
  import csw_pkg::*;
#(
  parameter int PORTS = NUM_PORTS,
  parameter int CELLS = NUM_CELLS,
  parameter int BANKS = NUM_BANKS,
  localparam int NE    = PORTS + 1
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // Enqueue: ingress ports, then the local writer
  input  logic [NE-1:0]                          i_enq_valid,
  output logic [NE-1:0]                          o_enq_ready,
  input  logic [NE-1:0][PORT_W-1:0]              i_enq_port,
  input  logic [NE-1:0][1:0]                     i_enq_cls,
  input  desc_t [NE-1:0]                         i_enq_desc,

  // List heads per egress port and class
  output logic [PORTS-1:0][NUM_CLS-1:0]      o_head_valid,
  output logic [PORTS-1:0][NUM_CLS-1:0]      o_head_eligible,
  output desc_t [PORTS-1:0][NUM_CLS-1:0]     o_head_desc,
  input  logic [PORTS-1:0][NUM_CLS-1:0]      i_deq
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int NL         = PORTS * NUM_CLS;
  localparam int LIST_W     = $clog2(NL);
  localparam int BANK_W     = $clog2(BANKS);
  localparam int ROWS       = CELLS / BANKS;
  localparam int ROW_W      = $clog2(ROWS);
  localparam int NSRC       = NE;
  localparam int SRC_IW     = $clog2(NSRC);
  localparam int PORT_IW    = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int POSTED     = int'(CLS_P);

  if (BANKS < 2 || (1 << BANK_W) != BANKS || ROWS * BANKS != CELLS || ROWS < 2) begin : g_bad_size
    $error("csw_queue: BANKS must be a power of two from 2, dividing CELLS into 2 or more rows");
  end

  // verilator lint_off UNUSEDSIGNAL
  // Each helper uses its own field of the cell id
  function automatic logic [BANK_W-1:0] bank_of(input logic [CELL_W-1:0] cell_id);
    return cell_id[BANK_W-1:0];
  endfunction

  function automatic logic [ROW_W-1:0] row_of(input logic [CELL_W-1:0] cell_id);
    return cell_id[BANK_W+:ROW_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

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
  localparam int PORT_PAD = 1 << PORT_IW;
  localparam int SRC_PAD  = 1 << SRC_IW;
  localparam int LIST_PAD = 1 << LIST_W;

  function automatic logic [STAMP_W-1:0] count_of(
      input logic [PORTS-1:0][NSRC-1:0][STAMP_W-1:0] counts,
      input logic [PORT_IW-1:0]                      port,
      input logic [SRC_IW-1:0]                       src);
    logic [PORT_PAD-1:0][NSRC-1:0][STAMP_W-1:0] by_port;
    logic [SRC_PAD-1:0][STAMP_W-1:0]            by_src;
    for (int e = 0; e < PORT_PAD; e++) begin
      by_port[e] = counts[(e < PORTS) ? e : PORTS - 1];
    end
    for (int b = 0; b < PORT_IW; b++) begin
      for (int e = 0; e < (PORT_PAD >> (b + 1)); e++) begin
        by_port[e] = port[b] ? by_port[2*e+1] : by_port[2*e];
      end
    end
    for (int s = 0; s < SRC_PAD; s++) begin
      by_src[s] = by_port[0][(s < NSRC) ? s : NSRC - 1];
    end
    for (int b = 0; b < SRC_IW; b++) begin
      for (int s = 0; s < (SRC_PAD >> (b + 1)); s++) begin
        by_src[s] = src[b] ? by_src[2*s+1] : by_src[2*s];
      end
    end
    return by_src[0];
  endfunction

  // Count plus one with every carry as its own AND tree, because the
  // increment sits behind the enqueue choice and the count multiplexers
  function automatic logic [STAMP_W-1:0] increment(input logic [STAMP_W-1:0] count);
    logic [STAMP_W-1:0] next;
    for (int i = 0; i < STAMP_W; i++) begin
      next[i] = count[i] ^ (&(count | ~STAMP_W'((1 << i) - 1)));
    end
    return next;
  endfunction

  // Lowest set bit of a list vector as {found, index}, as a tree
  function automatic logic [LIST_W:0] first_set(input logic [NL-1:0] bits);
    logic [LIST_PAD-1:0]             found;
    logic [LIST_PAD-1:0][LIST_W-1:0] index;
    for (int l = 0; l < LIST_PAD; l++) begin
      found[l] = (l < NL) ? bits[(l < NL) ? l : 0] : 1'b0;
      index[l] = '0;
    end
    for (int b = 0; b < LIST_W; b++) begin
      for (int l = 0; l < (LIST_PAD >> (b + 1)); l++) begin
        logic [LIST_W-1:0] upper;
        upper    = index[2*l+1];
        upper[b] = 1'b1;
        index[l] = found[2*l] ? index[2*l] : upper;
        found[l] = found[2*l] || found[2*l+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  function automatic logic [LIST_W-1:0] list_of(input logic [PORT_W-1:0] port,
                                                input logic [1:0]        cls);
    return LIST_W'(port * NUM_CLS + cls);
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
  // List state
  // ===========================================================================
  logic [NL-1:0]                 head_valid_r;
  desc_t [NL-1:0]                head_desc_r;
  logic [NL-1:0]                 elig_r;
  logic [NL-1:0]                 single_r;         // the head is the tail
  logic [NL-1:0]                 fetch_r;          // next head on its way from the RAM
  logic [NL-1:0]                 pend_r;           // next head read not yet issued
  logic [NL-1:0][CELL_W-1:0]     tail_r;

  logic [PORTS-1:0][NSRC-1:0][STAMP_W-1:0] p_enq_r;
  logic [PORTS-1:0][NSRC-1:0][STAMP_W-1:0] p_deq_r;

  logic [NL-1:0]                 deq;
  logic [NL-1:0]                 empty;
  logic [NL-1:0]                 fetch_start;

  assign deq = i_deq;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      empty[l]       = !head_valid_r[l] && !fetch_r[l];
      fetch_start[l] = deq[l] && !single_r[l];
    end
  end

  // Posted head of each port
  logic [PORTS-1:0]                posted_deq;
  logic [PORTS-1:0][SRC_IW-1:0]    posted_src;
  logic [PORTS-1:0][STAMP_W-1:0]   posted_after;     // P_deq once the posted head has left

  always_comb begin
    for (int e = 0; e < PORTS; e++) begin
      posted_deq[e]   = deq[e*NUM_CLS+POSTED];
      posted_src[e]   = src_index(head_desc_r[e*NUM_CLS+POSTED].stamp_src);
      posted_after[e] = head_desc_r[e*NUM_CLS+POSTED].stamp + 1'b1;
    end
  end

  // ===========================================================================
  // Enqueue choice
  // ===========================================================================
  logic                          enq_valid;
  logic                          enq_first;
  logic [PORT_W-1:0]             enq_port_raw;
  logic [1:0]                    enq_cls;
  desc_t                         enq_desc;
  logic                          take_enq;

  csw_queue_enq #(
    .NE (NE)
  ) u_enq (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_enq_valid (i_enq_valid),
    .o_enq_ready (o_enq_ready),
    .i_enq_port  (i_enq_port),
    .i_enq_cls   (i_enq_cls),
    .i_enq_desc  (i_enq_desc),
    .o_valid     (enq_valid),
    .o_first     (enq_first),
    .o_port      (enq_port_raw),
    .o_cls       (enq_cls),
    .o_desc      (enq_desc),
    .i_take      (take_enq)
  );

  logic [LIST_W-1:0]             enq_list;
  logic [PORT_IW-1:0]            enq_port;
  logic [SRC_IW-1:0]             enq_src;

  assign enq_list = list_of(enq_port_raw, enq_cls);
  assign enq_port = PORT_IW'(enq_port_raw);
  assign enq_src  = src_index(enq_desc.stamp_src);

  // ===========================================================================
  // Next-head reads
  // ===========================================================================
  // One read is issued per cycle from the registered read requests, by round
  // robin. The posted counts of the read descriptor are selected as it leaves
  // the macro and registered with it, and it is applied in the cycle after.
  logic [LIST_W-1:0]             rd_ptr_r;
  logic [LIST_W-1:0]             rd_pick;
  logic                          rd_issue;
  logic [CELL_W-1:0]             rd_cell;
  logic [NL-1:0]                 rd_grant;
  logic                          starve_r;

  logic [NL-1:0]                 rd_after_ptr;
  logic [LIST_W:0]               rd_first_after;
  logic [LIST_W:0]               rd_first_any;

  // Round robin: the lowest request at or after the pointer, else the lowest
  always_comb begin
    for (int l = 0; l < NL; l++) begin
      rd_after_ptr[l] = pend_r[l] && LIST_W'(l) >= rd_ptr_r;
    end
  end

  assign rd_first_after = first_set(rd_after_ptr);
  assign rd_first_any   = first_set(pend_r);
  assign rd_pick        = rd_first_after[LIST_W] ? rd_first_after[LIST_W-1:0]
                                                 : rd_first_any[LIST_W-1:0];
  assign rd_cell        = head_desc_r[rd_pick].cell0;

  always_comb begin
    rd_grant = '0;
    rd_grant[rd_pick] = rd_issue;
  end

  // Read in flight: the macro output is valid in this cycle
  logic                          rd_valid_r;
  logic [LIST_W-1:0]             rd_list_r;
  logic [PORT_IW-1:0]            rd_port_r;
  logic [1:0]                    rd_cls_r;
  logic [BANK_W-1:0]             rd_bank_r;
  logic [BANKS-1:0][DESC_BITS-1:0] bank_rdata;
  desc_t                         rd_desc;
  logic [SRC_IW-1:0]             rd_src;

  assign rd_desc = desc_t'(bank_rdata[rd_bank_r]);
  assign rd_src  = src_index(rd_desc.stamp_src);

  // Read applied: registered descriptor and counts
  logic                          rdata_valid_r;
  logic [LIST_W-1:0]             rdata_list_r;
  logic [PORT_IW-1:0]            rdata_port_r;
  logic [1:0]                    rdata_cls_r;
  desc_t                         rdata_r;
  logic [STAMP_W-1:0]            rdata_enq_count_r;
  logic [STAMP_W-1:0]            rdata_deq_count_r;
  logic                          rdata_left_r;      // reached by a departure in flight
  logic                          rdata_single_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r      <= '0;
      rd_valid_r    <= 1'b0;
      rdata_valid_r <= 1'b0;
    end else begin
      if (rd_issue) begin
        rd_ptr_r <= (rd_pick == LIST_W'(NL - 1)) ? '0 : rd_pick + 1'b1;
      end
      rd_valid_r    <= rd_issue;
      rdata_valid_r <= rd_valid_r;
    end
  end

  // ===========================================================================
  // Posted counts of the enqueue or of the read in flight
  // ===========================================================================
  // A read in flight takes the count multiplexers and the tail lookup, so no
  // enqueue is taken in that cycle.
  logic [PORT_IW-1:0]            sel_port;
  logic [SRC_IW-1:0]             sel_src;
  logic [LIST_W-1:0]             sel_list;
  logic [STAMP_W-1:0]            sel_enq_count;
  logic [STAMP_W-1:0]            sel_deq_count;
  logic [STAMP_W-1:0]            sel_enq_next;
  logic [CELL_W-1:0]             sel_tail;

  assign sel_port      = rd_valid_r ? rd_port_r : enq_port;
  assign sel_src       = rd_valid_r ? rd_src : enq_src;
  assign sel_list      = rd_valid_r ? rd_list_r : enq_list;
  assign sel_enq_count = count_of(p_enq_r, sel_port, sel_src);
  assign sel_deq_count = count_of(p_deq_r, sel_port, sel_src);
  assign sel_enq_next  = increment(sel_enq_count);
  assign sel_tail      = tail_r[sel_list];

  // A posted TLP leaving in this cycle that brings P_deq to the given stamp
  function automatic logic leaves_at(input logic [PORTS-1:0]              deqs,
                                     input logic [PORTS-1:0][SRC_IW-1:0]  srcs,
                                     input logic [PORTS-1:0][STAMP_W-1:0] stamps,
                                     input logic [PORT_IW-1:0]            port,
                                     input logic [SRC_IW-1:0]             src,
                                     input logic [STAMP_W-1:0]            stamp);
    return deqs[port] && srcs[port] == src && stamps[port] == stamp;
  endfunction

  // Shared by the read in flight and the enqueue
  logic                          sel_leaves;

  assign sel_leaves = leaves_at(posted_deq, posted_src, posted_after, sel_port, sel_src,
                                rd_valid_r ? rd_desc.stamp : sel_enq_count);

  always_ff @(posedge i_clk) begin
    rd_list_r         <= rd_pick;
    rd_port_r         <= port_of(rd_pick);
    rd_cls_r          <= cls_of(rd_pick);
    rd_bank_r         <= bank_of(rd_cell);
    rdata_list_r      <= rd_list_r;
    rdata_port_r      <= rd_port_r;
    rdata_cls_r       <= rd_cls_r;
    rdata_r           <= rd_desc;
    rdata_enq_count_r <= sel_enq_count;
    rdata_deq_count_r <= sel_deq_count;
    rdata_left_r      <= sel_leaves;
    rdata_single_r    <= (rd_desc.cell0 == sel_tail);
  end

  // ===========================================================================
  // Enqueue
  // ===========================================================================
  // An enqueue to an empty list, or to a list whose only descriptor may leave
  // in this cycle, needs the head flops, which a read applied in this cycle
  // holds. Any other enqueue writes the tail's RAM entry.
  logic                          enq_empty;
  logic                          enq_single;
  logic                          enq_bypass;
  logic                          enq_blocked;
  logic                          ram_write;
  logic [STAMP_W-1:0]            enq_stamp;
  logic                          enq_elig;
  desc_t                         enq_out;

  assign enq_empty  = empty[enq_list];
  assign enq_single = head_valid_r[enq_list] && single_r[enq_list];
  assign enq_bypass = enq_empty || enq_single;

  // A write waits for the reads of its bank that were pending when it was
  // first chosen, so the entry of a read is never rewritten before it is
  // read, even after its cell has been freed and reused. A read requested
  // later cannot name the written entry, because its cell is freed after the
  // dequeue and can reach a tail only by an enqueue after this one.
  logic [NL-1:0]                 blocker_r;
  logic [NL-1:0]                 blockers;

  assign blockers = enq_first ? pend_r : blocker_r;

  logic [BANKS-1:0]              bank_blocked;

  always_comb begin
    bank_blocked = '0;
    for (int l = 0; l < NL; l++) begin
      bank_blocked[bank_of(head_desc_r[l].cell0)] |= blockers[l];
    end
  end

  assign enq_blocked = bank_blocked[bank_of(sel_tail)] && !enq_empty;

  always_ff @(posedge i_clk) begin
    blocker_r <= blockers & ~rd_grant;
  end

  assign take_enq  = enq_valid && !rd_valid_r && !(enq_bypass && rdata_valid_r) && !enq_blocked;
  assign ram_write = take_enq && !enq_empty;

  // Every descriptor takes P_enq as its stamp
  assign enq_stamp = sel_enq_count;
  assign enq_elig  = (enq_cls == CLS_P) || (enq_cls == CLS_CPL && enq_desc.ro) ||
                     sel_deq_count == sel_enq_count || sel_leaves;

  always_comb begin
    enq_out       = enq_desc;
    enq_out.stamp = enq_stamp;
  end

  // A read is skipped in the cycle after an enqueue waited for one, so
  // enqueues keep at least every second cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starve_r <= 1'b0;
    end else begin
      starve_r <= enq_valid && !enq_blocked && (rd_valid_r || (enq_bypass && rdata_valid_r));
    end
  end

  // A read gives way to a write of its bank
  assign rd_issue = rd_first_any[LIST_W] && !starve_r &&
                    !(ram_write && bank_of(rd_cell) == bank_of(sel_tail));

  // ===========================================================================
  // Read head
  // ===========================================================================
  // Reached once P_deq is no further behind the stamp than P_enq is
  logic                          use_rd;
  logic                          rd_elig;

  assign use_rd  = rdata_valid_r;
  assign rd_elig = (rdata_cls_r == CLS_P) || (rdata_cls_r == CLS_CPL && rdata_r.ro) ||
                   STAMP_W'(rdata_deq_count_r - rdata_r.stamp) <=
                     STAMP_W'(rdata_enq_count_r - rdata_r.stamp) ||
                   rdata_left_r ||
                   leaves_at(posted_deq, posted_src, posted_after, rdata_port_r,
                             src_index(rdata_r.stamp_src), rdata_r.stamp);

  // One descriptor loads heads in a cycle, from the read or the enqueue
  desc_t                         load_desc;
  logic                          load_elig;

  assign load_desc = use_rd ? rdata_r : enq_out;
  assign load_elig = use_rd ? rd_elig : enq_elig;

  // ===========================================================================
  // Descriptor RAM
  // ===========================================================================
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = rd_issue && bank_of(rd_cell) == BANK_W'(b);
    assign bank_write = ram_write && bank_of(sel_tail) == BANK_W'(b);

    csw_ram_sp #(
      .DEPTH (ROWS),
      .WIDTH (DESC_BITS)
    ) u_desc_ram (
      .i_clk   (i_clk),
      .i_ce    (bank_read || bank_write),
      .i_we    (bank_write),
      .i_addr  (bank_read ? row_of(rd_cell) : row_of(sel_tail)),
      .i_wdata (enq_out),
      .o_rdata (bank_rdata[b])
    );

`ifndef SYNTHESIS
    a_bank_one_access : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(bank_read && bank_write));
`endif
  end

  // ===========================================================================
  // Heads and tails
  // ===========================================================================
  logic [NL-1:0]                 hit_enq;
  logic [NL-1:0]                 hit_rd;
  logic [NL-1:0]                 load;
  logic [NL-1:0]                 reached_now;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      hit_enq[l] = take_enq && enq_list == LIST_W'(l);
      hit_rd[l]  = use_rd && rdata_list_r == LIST_W'(l);

      // Bypass into the head flops when the list is empty after this dequeue
      load[l] = hit_rd[l] || (hit_enq[l] && (empty[l] || (single_r[l] && deq[l])));
    end
  end

  // A waiting head is reached when the last posted TLP of its source ahead
  // of it leaves and P_deq becomes its stamp
  for (genvar l = 0; l < NL; l++) begin : g_reach
    localparam int E = l / NUM_CLS;

    assign reached_now[l] = posted_deq[E] &&
                            posted_src[E] == src_index(head_desc_r[l].stamp_src) &&
                            posted_after[E] == head_desc_r[l].stamp;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= '0;
      elig_r       <= '0;
      single_r     <= '0;
      fetch_r      <= '0;
      pend_r       <= '0;
    end else begin
      for (int l = 0; l < NL; l++) begin
        head_valid_r[l] <= load[l] || (head_valid_r[l] && !deq[l]);

        // A head once eligible stays so, because the modular compare could
        // flicker after 2^STAMP_W posted TLPs pass a request held for credits
        if (load[l]) begin
          elig_r[l] <= load_elig;
        end else if (reached_now[l]) begin
          elig_r[l] <= 1'b1;
        end

        // An enqueue behind a head read in the same cycle leaves two
        if (hit_enq[l]) begin
          single_r[l] <= empty[l] || (single_r[l] && deq[l]);
        end else if (hit_rd[l]) begin
          single_r[l] <= rdata_single_r;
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
      end
      if (hit_enq[l]) begin
        tail_r[l] <= enq_desc.cell0;
      end
    end
  end

  // ===========================================================================
  // Posted counts
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_enq_r <= '0;
      p_deq_r <= '0;
    end else begin
      for (int e = 0; e < PORTS; e++) begin
        for (int s = 0; s < NSRC; s++) begin
          if (take_enq && enq_cls == CLS_P && enq_port == PORT_IW'(e) && enq_src == SRC_IW'(s)) begin
            p_enq_r[e][s] <= sel_enq_next;
          end
          if (posted_deq[e] && posted_src[e] == SRC_IW'(s)) begin
            p_deq_r[e][s] <= posted_after[e];
          end
        end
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
        o_head_eligible[e][c] = head_valid_r[e*NUM_CLS+c] && (c == POSTED || elig_r[e*NUM_CLS+c]);
        o_head_desc[e][c]     = head_desc_r[e*NUM_CLS+c];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  for (genvar i = 0; i < NE; i++) begin : g_enq_chk
    a_enq_target : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid[i] |-> (int'(i_enq_port[i]) < PORTS) && (i_enq_cls[i] != 2'd3) &&
        ((int'(i_enq_desc[i].stamp_src) < PORTS) || (i_enq_desc[i].stamp_src == SRC_LOCAL)));
    a_enq_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid[i] && !o_enq_ready[i] |=>
        i_enq_valid[i] && $stable(i_enq_port[i]) && $stable(i_enq_cls[i]) &&
        $stable(i_enq_desc[i]));
  end

  for (genvar l = 0; l < NL; l++) begin : g_list_chk
    a_fetch_no_head : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_r[l] |-> !head_valid_r[l]);
    a_pend_fetch : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pend_r[l] |-> fetch_r[l]);
    a_load_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load[l] |-> !(head_valid_r[l] && !deq[l]) && !pend_r[l]);
    a_single_is_tail : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r[l] |-> single_r[l] == (head_desc_r[l].cell0 == tail_r[l]));
    a_enq_beside_read : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hit_enq[l] && hit_rd[l] |-> ram_write);
  end

  for (genvar e = 0; e < PORTS; e++) begin : g_port_chk
    // A posted head's stamp is the departed count of its source
    a_posted_stamp : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r[e*NUM_CLS+POSTED] |->
        p_deq_r[e][posted_src[e]] == head_desc_r[e*NUM_CLS+POSTED].stamp);
  end

  a_no_enq_in_read : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_enq |-> !rd_valid_r && !(use_rd && enq_bypass));
  a_one_load : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(load));
  a_write_not_pending : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_write |-> !enq_blocked);
  a_enq_taken : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_enq_ready & i_enq_valid) != '0) == take_enq);
  a_blocker_pending : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (blocker_r & ~pend_r) == '0);
  a_read_needs_data : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    use_rd |-> fetch_r[rdata_list_r] && !pend_r[rdata_list_r]);
  a_deq_valid_head : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (deq & ~head_valid_r) == '0);
  a_deq_eligible : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_deq & ~o_head_eligible) == '0);

  // Shadow lists hold every queued descriptor with its enqueuer, that
  // enqueuer's sequence number and its stamp before wrapping. Each edge
  // checks the state first, then updates.
  desc_t               shadow_q[NL][$];
  longint unsigned     shadow_seq[NL][$];
  longint unsigned     shadow_full[NL][$];
  int                  shadow_source[NL][$];
  longint unsigned     shadow_order[NL][$];
  longint unsigned     enq_seq;
  longint unsigned     enq_total[PORTS][NSRC];
  longint unsigned     accepted_count[NE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_seq <= 0;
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
          a_read_is_next : assert (shadow_q[l].size() != 0 && shadow_q[l][0] == rdata_r);
        end
        for (int k = 1; k < shadow_source[l].size(); k++) begin
          for (int j = 0; j < k; j++) begin
            if (shadow_source[l][j] == shadow_source[l][k]) begin
              a_enqueuer_order : assert (shadow_order[l][j] < shadow_order[l][k]);
            end
          end
        end
      end

      // Posted counts match the posted TLPs listed
      for (int e = 0; e < PORTS; e++) begin
        automatic int outstanding = 0;
        for (int s = 0; s < NSRC; s++) begin
          outstanding += int'(STAMP_W'(p_enq_r[e][s] - p_deq_r[e][s]));
        end
        a_posted_counts : assert (outstanding == shadow_q[e*NUM_CLS+POSTED].size());
      end

      // Stamps never ahead of P_enq, and no eligible head passes an earlier
      // posted TLP of its source
      for (int e = 0; e < PORTS; e++) begin
        for (int c = 1; c < NUM_CLS; c++) begin
          automatic int l = e * NUM_CLS + c;
          if (head_valid_r[l] && shadow_seq[l].size() != 0) begin
            automatic logic [SRC_IW-1:0] s = src_index(head_desc_r[l].stamp_src);
            a_stamp_not_ahead : assert (shadow_full[l][0] <= enq_total[e][s] &&
                                        STAMP_W'(shadow_full[l][0]) == head_desc_r[l].stamp);
            if (o_head_eligible[e][c] && !(c == int'(CLS_CPL) && head_desc_r[l].ro)) begin
              for (int k = 0; k < shadow_q[e*NUM_CLS+POSTED].size(); k++) begin
                a_no_posted_pass : assert (
                  src_index(shadow_q[e*NUM_CLS+POSTED][k].stamp_src) != s ||
                  shadow_seq[e*NUM_CLS+POSTED][k] >= shadow_seq[l][0]);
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

      // The accepted enqueue joins its list at the tail
      for (int i = 0; i < NE; i++) begin
        if (i_enq_valid[i] && o_enq_ready[i]) begin
          automatic logic [SRC_IW-1:0] s = src_index(i_enq_desc[i].stamp_src);
          automatic int                e = int'(i_enq_port[i]);
          automatic desc_t             unstamped = i_enq_desc[i];
          automatic desc_t             chosen    = enq_out;
          unstamped.stamp = '0;
          chosen.stamp    = '0;
          a_enq_is_chosen : assert (unstamped == chosen && int'(enq_list) ==
                                    e * NUM_CLS + int'(i_enq_cls[i]));
          shadow_q[enq_list].push_back(enq_out);
          shadow_seq[enq_list].push_back(enq_seq);
          shadow_full[enq_list].push_back(enq_total[e][s]);
          shadow_source[enq_list].push_back(i);
          shadow_order[enq_list].push_back(accepted_count[i]);
          if (i_enq_cls[i] == CLS_P) begin
            enq_total[e][s] <= enq_total[e][s] + 1;
          end
          accepted_count[i] <= accepted_count[i] + 1;
        end
      end
      enq_seq <= enq_seq + 1;
    end
  end
`endif

endmodule
