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
  input  logic [PORTS-1:0][NUM_CLS-1:0]      i_deq,

  // Link-down flush
  output logic [PORTS-1:0]                   o_port_empty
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
  // increment sits behind the count multiplexers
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

  // ===========================================================================
  // Stamp stage registers
  // ===========================================================================
  // A taken enqueue, or a read head applied, is stamped and checked for
  // eligibility in the cycle after, from these registers.
  logic                          fix_valid_r;
  logic                          fix_enq_r;        // an enqueue, else a read head
  logic                          fix_load_r;       // its head was loaded
  logic [LIST_W-1:0]             fix_list_r;
  logic [PORT_IW-1:0]            fix_port_r;
  logic [1:0]                    fix_cls_r;
  logic [SRC_IW-1:0]             fix_src_r;
  logic                          fix_ro_r;
  logic [STAMP_W-1:0]            fix_stamp_r;      // stamp of a read head

  // RAM write of an enqueue behind a non-empty list
  logic                          wr_valid_r;
  desc_t                         wr_desc_r;
  logic [CELL_W-1:0]             wr_cell_r;
  logic                          wr_blocked;
  logic                          wr_go;

  logic [NL-1:0]                 fix_hit;
  logic                          wr_first;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      fix_hit[l] = fix_valid_r && fix_load_r && fix_list_r == LIST_W'(l);
    end
  end

  assign wr_first = fix_valid_r && fix_enq_r && !fix_load_r;

  // Posted counts of the stamp stage
  logic [STAMP_W-1:0]            sel_enq_count;
  logic [STAMP_W-1:0]            sel_deq_count;
  logic [STAMP_W-1:0]            sel_enq_next;
  logic [STAMP_W-1:0]            fix_stamp;

  assign sel_enq_count = count_of(p_enq_r, fix_port_r, fix_src_r);
  assign sel_deq_count = count_of(p_deq_r, fix_port_r, fix_src_r);
  assign sel_enq_next  = increment(sel_enq_count);
  assign fix_stamp     = fix_enq_r ? sel_enq_count : fix_stamp_r;

  // ===========================================================================
  // Posted departures
  // ===========================================================================
  // A posted head loaded by an enqueue in the cycle before has no stamp in
  // its flops yet, so its departure takes P_enq from the stamp stage, which
  // equals P_deq because its list was empty. Its departure reaches no
  // waiting head, because no posted TLP of any source was listed before it.
  logic [PORTS-1:0]                posted_deq;
  logic [PORTS-1:0]                posted_fix;
  logic [PORTS-1:0][SRC_IW-1:0]    posted_src;
  logic [PORTS-1:0][STAMP_W-1:0]   posted_next;      // stamp plus one from the flops
  logic [PORTS-1:0][STAMP_W-1:0]   posted_after;     // P_deq once the posted head has left
  logic [PORTS-1:0]                posted_reach;

  always_comb begin
    for (int e = 0; e < PORTS; e++) begin
      posted_deq[e]   = deq[e*NUM_CLS+POSTED];
      posted_fix[e]   = fix_enq_r && fix_hit[e*NUM_CLS+POSTED];
      posted_src[e]   = src_index(head_desc_r[e*NUM_CLS+POSTED].stamp_src);
      posted_next[e]  = increment(head_desc_r[e*NUM_CLS+POSTED].stamp);
      posted_after[e] = posted_fix[e] ? sel_enq_next : posted_next[e];
      posted_reach[e] = posted_deq[e] && !posted_fix[e];
    end
  end

  // A posted TLP leaving in this cycle that brings P_deq to the given stamp
  function automatic logic leaves_at(input logic [PORTS-1:0]              deqs,
                                     input logic [PORTS-1:0][SRC_IW-1:0]  srcs,
                                     input logic [PORTS-1:0][STAMP_W-1:0] stamps,
                                     input logic [PORT_IW-1:0]            port,
                                     input logic [SRC_IW-1:0]             src,
                                     input logic [STAMP_W-1:0]            stamp);
    return deqs[port] && srcs[port] == src && stamps[port] == stamp;
  endfunction

  // ===========================================================================
  // Enqueue choice
  // ===========================================================================
  logic                          enq_valid;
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
    .o_port      (enq_port_raw),
    .o_cls       (enq_cls),
    .o_desc      (enq_desc),
    .i_take      (take_enq)
  );

  logic [LIST_W-1:0]             enq_list;
  logic [PORT_IW-1:0]            enq_port;
  logic [SRC_IW-1:0]             enq_src;

  // The list taken is decoded from each enqueuer's own port and class, so
  // the head loads do not wait for the chosen request's multiplexers
  logic [NL-1:0]                 hit_enq;

  always_comb begin
    hit_enq = '0;
    for (int l = 0; l < NL; l++) begin
      for (int i = 0; i < NE; i++) begin
        hit_enq[l] |= o_enq_ready[i] && i_enq_port[i] == PORT_W'(l / NUM_CLS) &&
                      i_enq_cls[i] == 2'(l % NUM_CLS);
      end
    end
  end

  assign enq_list = list_of(enq_port_raw, enq_cls);
  assign enq_port = PORT_IW'(enq_port_raw);
  assign enq_src  = src_index(enq_desc.stamp_src);

  // ===========================================================================
  // Next-head reads
  // ===========================================================================
  // One read is issued per cycle from the registered read requests, by round
  // robin. The macro output is registered, and the head is loaded in the
  // cycle after.
  logic [NL-1:0]                 rd_req;
  logic [LIST_W-1:0]             rd_ptr_r;
  logic [LIST_W-1:0]             rd_pick;
  logic                          rd_issue;
  logic [CELL_W-1:0]             rd_cell;
  logic [NL-1:0]                 rd_grant;
  logic                          starve_r;
  logic                          rd_give_way;

  logic [NL-1:0]                 rd_after_ptr;
  logic [LIST_W:0]               rd_first_after;
  logic [LIST_W:0]               rd_first_any;

  // Round robin: the lowest request at or after the pointer, else the lowest
  always_comb begin
    for (int l = 0; l < NL; l++) begin
      rd_after_ptr[l] = rd_req[l] && LIST_W'(l) >= rd_ptr_r;
    end
  end

  assign rd_first_after = first_set(rd_after_ptr);
  assign rd_first_any   = first_set(rd_req);
  assign rd_pick        = rd_first_after[LIST_W] ? rd_first_after[LIST_W-1:0]
                                                 : rd_first_any[LIST_W-1:0];
  assign rd_cell        = head_desc_r[rd_pick].cell0;
  assign rd_give_way    = wr_go && bank_of(rd_cell) == bank_of(wr_cell_r);
  assign rd_issue       = rd_first_any[LIST_W] && !starve_r && !rd_give_way;

  always_comb begin
    rd_grant = '0;
    rd_grant[rd_pick] = rd_issue;
  end

  // Read in flight: the macro output is valid in this cycle
  logic                          rd_valid_r;
  logic [LIST_W-1:0]             rd_list_r;
  logic [BANK_W-1:0]             rd_bank_r;
  logic [BANKS-1:0][DESC_BITS-1:0] bank_rdata;

  // Read applied: registered descriptor
  logic                          rdata_valid_r;
  logic [LIST_W-1:0]             rdata_list_r;
  desc_t                         rdata_r;
  logic                          rdata_single;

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

  always_ff @(posedge i_clk) begin
    rd_list_r    <= rd_pick;
    rd_bank_r    <= bank_of(rd_cell);
    rdata_list_r <= rd_list_r;
    rdata_r      <= desc_t'(bank_rdata[rd_bank_r]);
  end

  // An enqueue taken before the read applies has already moved the tail
  assign rdata_single = rdata_r.cell0 == tail_r[rdata_list_r];

  // ===========================================================================
  // Enqueue
  // ===========================================================================
  // An enqueue to a list that is empty after this cycle's dequeue loads the
  // head flops, which a read applied in this cycle holds. Any other enqueue
  // writes the tail's RAM entry from the stamp stage.
  logic                          enq_load;
  logic                          accept_ok;
  logic                          yield_r;

  assign enq_load = (hit_enq & (empty | (single_r & deq))) != '0;

  // Taking an enqueue depends on registered state only
  assign accept_ok = !rdata_valid_r && !(wr_valid_r && wr_blocked) && !yield_r;
  assign take_enq  = enq_valid && accept_ok;

  // A cell can be freed and reused while the read of its entry is still
  // pending, so a write waits for a pending read of its own entry and the
  // entry is never rewritten before it is read. A read of that entry
  // requested later waits for the write, because it names the written entry
  // once the tail has become a head and left. A read also gives way to a
  // write of its bank in the same cycle.
  logic [NL-1:0]                 blocker_r;
  logic [NL-1:0]                 blockers;
  logic [NL-1:0]                 same_cell;

  assign blockers = wr_first ? pend_r : blocker_r;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      same_cell[l] = head_desc_r[l].cell0 == wr_cell_r;
    end
  end

  assign wr_blocked = (blockers & same_cell) != '0;
  assign wr_go      = wr_valid_r && !wr_blocked;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      rd_req[l] = pend_r[l] && !(wr_valid_r && same_cell[l] && !blockers[l]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocker_r <= '0;
    end else begin
      blocker_r <= blockers & ~rd_grant;
    end
  end

  // Reads skip a cycle after an enqueue waited for a read head, so enqueues
  // keep at least every second cycle, except behind a waiting write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starve_r <= 1'b0;
    end else begin
      starve_r <= enq_valid && rdata_valid_r && !(wr_valid_r && wr_blocked);
    end
  end

  // Enqueues skip a cycle after a read gave way to a write, so a stream of
  // writes to its bank cannot starve it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      yield_r <= 1'b0;
    end else begin
      yield_r <= rd_first_any[LIST_W] && !starve_r && rd_give_way;
    end
  end

  // ===========================================================================
  // Stamp stage
  // ===========================================================================
  // Every enqueue takes P_enq as its stamp. A head is reached once P_deq is
  // no further behind the stamp than P_enq is, which for an enqueue means
  // P_deq equals the stamp.
  logic                          fix_leaves;
  logic                          fix_elig;
  desc_t                         wr_data;

  assign fix_leaves = leaves_at(posted_reach, posted_src, posted_next, fix_port_r, fix_src_r,
                                fix_stamp);
  assign fix_elig   = (fix_cls_r == CLS_P) || (fix_cls_r == CLS_CPL && fix_ro_r) ||
                      STAMP_W'(sel_deq_count - fix_stamp) <= STAMP_W'(sel_enq_count - fix_stamp) ||
                      fix_leaves;

  always_comb begin
    wr_data       = wr_desc_r;
    wr_data.stamp = wr_first ? sel_enq_count : wr_desc_r.stamp;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fix_valid_r <= 1'b0;
      wr_valid_r  <= 1'b0;
    end else begin
      fix_valid_r <= take_enq || rdata_valid_r;
      if (take_enq && !enq_load) begin
        wr_valid_r <= 1'b1;
      end else if (wr_go) begin
        wr_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rdata_valid_r) begin
      fix_enq_r   <= 1'b0;
      fix_load_r  <= 1'b1;
      fix_list_r  <= rdata_list_r;
      fix_port_r  <= port_of(rdata_list_r);
      fix_cls_r   <= cls_of(rdata_list_r);
      fix_src_r   <= src_index(rdata_r.stamp_src);
      fix_ro_r    <= rdata_r.ro;
      fix_stamp_r <= rdata_r.stamp;
    end else begin
      fix_enq_r   <= 1'b1;
      fix_load_r  <= enq_load;
      fix_list_r  <= enq_list;
      fix_port_r  <= enq_port;
      fix_cls_r   <= enq_cls;
      fix_src_r   <= enq_src;
      fix_ro_r    <= enq_desc.ro;
      fix_stamp_r <= '0;
    end

    if (take_enq && !enq_load) begin
      wr_desc_r <= enq_desc;
      wr_cell_r <= tail_r[enq_list];
    end else if (wr_first) begin
      wr_desc_r.stamp <= sel_enq_count;
    end
  end

  // ===========================================================================
  // Descriptor RAM
  // ===========================================================================
  // The address selects the write, which is known early, so the read
  // choice reaches the macro pins without the read's own issue decision
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = rd_issue && bank_of(rd_cell) == BANK_W'(b);
    assign bank_write = wr_go && bank_of(wr_cell_r) == BANK_W'(b);

    csw_ram_sp #(
      .DEPTH (ROWS),
      .WIDTH (DESC_BITS)
    ) u_desc_ram (
      .i_clk   (i_clk),
      .i_ce    (bank_read || bank_write),
      .i_we    (bank_write),
      .i_addr  (bank_write ? row_of(wr_cell_r) : row_of(rd_cell)),
      .i_wdata (wr_data),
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
  logic                          use_rd;
  logic [NL-1:0]                 hit_rd;
  logic [NL-1:0]                 load;
  logic [NL-1:0]                 reached_now;
  desc_t                         load_desc;

  assign use_rd    = rdata_valid_r;
  assign load_desc = use_rd ? rdata_r : enq_desc;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      hit_rd[l]  = use_rd && rdata_list_r == LIST_W'(l);

      // Bypass into the head flops when the list is empty after this dequeue
      load[l] = hit_rd[l] || (hit_enq[l] && (empty[l] || (single_r[l] && deq[l])));
    end
  end

  // A waiting head is reached when the last posted TLP of its source ahead
  // of it leaves and P_deq becomes its stamp
  for (genvar l = 0; l < NL; l++) begin : g_reach
    localparam int E = l / NUM_CLS;

    if (l % NUM_CLS == POSTED) begin : g_posted
      assign reached_now[l] = 1'b0;
    end else begin : g_waiting
      assign reached_now[l] = posted_reach[E] &&
                              posted_src[E] == src_index(head_desc_r[l].stamp_src) &&
                              posted_next[E] == head_desc_r[l].stamp;
    end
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
          elig_r[l] <= 1'b0;
        end else if (fix_hit[l]) begin
          elig_r[l] <= fix_elig;
        end else if (reached_now[l]) begin
          elig_r[l] <= 1'b1;
        end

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
      end else if (fix_hit[l] && fix_enq_r) begin
        head_desc_r[l].stamp <= sel_enq_count;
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
          if (fix_valid_r && fix_enq_r && fix_cls_r == CLS_P &&
              fix_port_r == PORT_IW'(e) && fix_src_r == SRC_IW'(s)) begin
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
  // Port occupancy
  // ===========================================================================
  // A list waiting for its next head from the RAM still holds it. An enqueue
  // is listed from the cycle after it is taken, and its enqueuer still holds
  // it in the cycle it is taken.
  always_comb begin
    for (int e = 0; e < PORTS; e++) begin
      o_port_empty[e] = (empty[e*NUM_CLS +: NUM_CLS] == '1) &&
                        !(fix_valid_r && fix_enq_r && fix_port_r == PORT_IW'(e));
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
    // A head waiting for its stamp stage is never dequeued unless posted
    a_fix_before_deq : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fix_hit[l] && (l % NUM_CLS != POSTED) && !(fix_cls_r == CLS_CPL && fix_ro_r) |-> !deq[l]);
  end

  for (genvar e = 0; e < PORTS; e++) begin : g_port_chk

    // A posted head's stamp is the departed count of its source
    a_posted_stamp : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r[e*NUM_CLS+POSTED] |->
        p_deq_r[e][posted_src[e]] ==
          (posted_fix[e] ? sel_enq_count : head_desc_r[e*NUM_CLS+POSTED].stamp));
  end

  // Accepting depends on registered state, and a read head applied holds
  // the head load path and the stamp stage
  a_no_enq_with_read : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_enq |-> !use_rd);
  a_ready_registered : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_enq_ready != '0 |-> accept_ok);
  a_hit_is_list : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hit_enq == (take_enq ? NL'(1) << enq_list : '0));
  a_one_load : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(load));
  a_write_stamped : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_first |-> wr_valid_r);
  // A read of a waiting write's entry is one of its blockers
  a_read_past_write : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_valid_r && rd_issue && rd_cell == wr_cell_r |-> (blockers & rd_grant) != '0);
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
  // enqueuer's sequence number and its stamp before wrapping. A descriptor
  // joins unstamped when it is taken and gets its stamp in the stamp stage.
  // Each edge checks the state first, then updates.
  desc_t               shadow_q[NL][$];
  longint unsigned     shadow_seq[NL][$];
  longint unsigned     shadow_full[NL][$];
  int                  shadow_source[NL][$];
  longint unsigned     shadow_order[NL][$];
  longint unsigned     enq_seq;
  longint unsigned     fix_seq;
  longint unsigned     enq_total[PORTS][NSRC];
  longint unsigned     accepted_count[NE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_seq <= 0;
      fix_seq <= 0;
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
        automatic int uncounted   = (fix_valid_r && fix_enq_r && fix_cls_r == CLS_P &&
                                     int'(fix_port_r) == e) ? 1 : 0;
        for (int s = 0; s < NSRC; s++) begin
          outstanding += int'(STAMP_W'(p_enq_r[e][s] - p_deq_r[e][s]));
        end
        a_posted_counts : assert (outstanding + uncounted == shadow_q[e*NUM_CLS+POSTED].size());
      end

      // Stamps never ahead of P_enq, and no eligible head passes an earlier
      // posted TLP of its source
      for (int e = 0; e < PORTS; e++) begin
        for (int c = 1; c < NUM_CLS; c++) begin
          automatic int l = e * NUM_CLS + c;
          automatic logic unstamped = fix_hit[l] && fix_enq_r;
          if (head_valid_r[l] && shadow_seq[l].size() != 0 && !unstamped) begin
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

      // The stamp stage stamps the descriptor taken in the cycle before
      if (fix_valid_r && fix_enq_r) begin
        for (int k = 0; k < shadow_q[fix_list_r].size(); k++) begin
          if (shadow_seq[fix_list_r][k] == fix_seq) begin
            a_stamp_is_count : assert (STAMP_W'(shadow_full[fix_list_r][k]) == sel_enq_count);
            // verilator lint_off BLKSEQ
            shadow_q[fix_list_r][k].stamp = sel_enq_count;
            // verilator lint_on BLKSEQ
          end
        end
      end

      // The RAM is written with the stamped descriptor
      if (wr_go) begin
        for (int l = 0; l < NL; l++) begin
          for (int k = 0; k + 1 < shadow_q[l].size(); k++) begin
            if (shadow_q[l][k].cell0 == wr_cell_r) begin
              a_write_is_next : assert (shadow_q[l][k+1] == wr_data);
            end
          end
        end
      end

      // The accepted enqueue joins its list at the tail, unstamped
      for (int i = 0; i < NE; i++) begin
        if (i_enq_valid[i] && o_enq_ready[i]) begin
          automatic logic [SRC_IW-1:0] s = src_index(i_enq_desc[i].stamp_src);
          automatic int                e = int'(i_enq_port[i]);
          automatic desc_t             unstamped = i_enq_desc[i];
          unstamped.stamp = '0;
          a_enq_is_chosen : assert (unstamped == enq_desc && int'(enq_list) ==
                                    e * NUM_CLS + int'(i_enq_cls[i]));
          shadow_q[enq_list].push_back(enq_desc);
          shadow_seq[enq_list].push_back(enq_seq);
          shadow_full[enq_list].push_back(enq_total[e][s]);
          shadow_source[enq_list].push_back(i);
          shadow_order[enq_list].push_back(accepted_count[i]);
          if (i_enq_cls[i] == CLS_P) begin
            enq_total[e][s] <= enq_total[e][s] + 1;
          end
          accepted_count[i] <= accepted_count[i] + 1;
          fix_seq <= enq_seq;
        end
      end
      enq_seq <= enq_seq + 1;
    end
  end
`endif

endmodule
