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
  localparam int NE_W       = $clog2(NE);
  localparam int BANK_W     = $clog2(BANKS);
  localparam int ROWS       = CELLS / BANKS;
  localparam int ROW_W      = $clog2(ROWS);
  localparam int NSRC       = NE;
  localparam int SRC_IW     = $clog2(NSRC);
  localparam int PORT_IW    = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int POSTED     = int'(CLS_P);
  localparam int COMPLETION = int'(CLS_CPL);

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

  // The local writer counts as the last source
  function automatic logic [SRC_IW-1:0] src_index(input logic [SRC_W-1:0] stamp_src);
    return (stamp_src == SRC_LOCAL) ? SRC_IW'(PORTS) : SRC_IW'(stamp_src);
  endfunction

  // A stamp is reached once no posted TLP enqueued ahead of it is still listed.
  // Modulo 2^STAMP_W this holds when the stamp is at least as far behind P_enq
  // as P_deq is, which stays exact while fewer than 2^STAMP_W posted TLPs from
  // one source to one port are stored.
  function automatic logic reached(input logic [STAMP_W-1:0] p_enq,
                                   input logic [STAMP_W-1:0] p_deq,
                                   input logic [STAMP_W-1:0] stamp);
    logic [STAMP_W-1:0] behind;
    logic [STAMP_W-1:0] queued;
    behind = p_enq - stamp;
    queued = p_enq - p_deq;
    return behind >= queued;
  endfunction

  // ===========================================================================
  // List state
  // ===========================================================================
  logic [NL-1:0]                 head_valid_r;
  desc_t [NL-1:0]                head_desc_r;
  logic [NL-1:0]                 head_elig_r;
  logic [NL-1:0]                 loading_r;        // next head read last cycle
  logic [NL-1:0]                 rd_pend_r;        // next head read lost its bank
  logic [NL-1:0][CELL_W-1:0]     tail_r;

  logic [PORTS-1:0][NSRC-1:0][STAMP_W-1:0] p_enq_r;
  logic [PORTS-1:0][NSRC-1:0][STAMP_W-1:0] p_deq_r;

  logic [NL-1:0]                 deq;
  logic [NL-1:0]                 single;
  logic [NL-1:0]                 empty_after;
  logic [NL-1:0][BANK_W-1:0]     head_bank;

  assign deq = i_deq;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      single[l]      = (head_desc_r[l].cell0 == tail_r[l]);
      head_bank[l]   = bank_of(head_desc_r[l].cell0);
      empty_after[l] = (!head_valid_r[l] && !loading_r[l] && !rd_pend_r[l]) ||
                       (deq[l] && single[l]);
    end
  end

  // ===========================================================================
  // Dequeue reads, first on every bank
  // ===========================================================================
  // A dequeue reads its head's slot in the same cycle. Two ports can dequeue
  // into one bank together, so a read that loses is retried from rd_pend_r
  // and holds off every enqueue write to that bank until it is served, which
  // keeps the slot unchanged even if its cell has been freed meanwhile.
  logic [NL-1:0]                 rd_req;
  logic [BANKS-1:0][NL-1:0]      rd_bank_req;
  logic [BANKS-1:0][NL-1:0]      rd_bank_gnt;
  logic [NL-1:0]                 rd_won;
  logic [BANKS-1:0]              bank_read;
  logic [BANKS-1:0][ROW_W-1:0]   read_row;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      rd_req[l] = rd_pend_r[l] || (deq[l] && !single[l]);
    end
    for (int b = 0; b < BANKS; b++) begin
      for (int l = 0; l < NL; l++) begin
        rd_bank_req[b][l] = rd_req[l] && (head_bank[l] == BANK_W'(b));
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_read_arb
    csw_rr_arb #(
      .N (NL)
    ) u_read_arb (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_req     (rd_bank_req[b]),
      .i_advance (1'b1),
      .o_gnt     (rd_bank_gnt[b])
    );
  end

  always_comb begin
    rd_won = '0;
    for (int b = 0; b < BANKS; b++) begin
      bank_read[b] = (rd_bank_req[b] != '0);
      read_row[b]  = '0;
      rd_won       = rd_won | rd_bank_gnt[b];
      for (int l = 0; l < NL; l++) begin
        if (rd_bank_gnt[b][l]) begin
          read_row[b] = row_of(head_desc_r[l].cell0);
        end
      end
    end
  end

  // ===========================================================================
  // Enqueue arbitration
  // ===========================================================================
  logic [NE-1:0][LIST_W-1:0]     enq_list;
  logic [NE-1:0]                 enq_write;        // needs the tail's slot
  logic [NE-1:0][BANK_W-1:0]     enq_bank;
  logic [NE-1:0][ROW_W-1:0]      enq_row;
  desc_t [NE-1:0]                enq_stamped;
  logic [NE-1:0]                 enq_is_posted;
  logic [NE-1:0][SRC_IW-1:0]     enq_src;
  logic [NE-1:0][PORT_IW-1:0]    enq_port;
  logic [NE-1:0][NE_W-1:0]       rank;
  logic [NE-1:0]                 blocked;
  logic [NE-1:0]                 top;
  logic [NE-1:0]                 accept;
  logic [NE_W-1:0]               prio_r;

  always_comb begin
    for (int i = 0; i < NE; i++) begin
      enq_list[i]      = LIST_W'(i_enq_port[i] * NUM_CLS + i_enq_cls[i]);
      enq_is_posted[i] = (i_enq_cls[i] == CLS_P);
      enq_src[i]       = src_index(i_enq_desc[i].stamp_src);
      enq_port[i]      = PORT_IW'(i_enq_port[i]);
      rank[i]          = (NE_W'(i) >= prio_r) ? NE_W'(i) - prio_r
                                              : NE_W'(i + NE) - prio_r;

      // Target list state
      enq_write[i] = 1'b0;
      enq_bank[i]  = '0;
      enq_row[i]   = '0;
      for (int l = 0; l < NL; l++) begin
        if (enq_list[i] == LIST_W'(l)) begin
          enq_write[i] = !empty_after[l];
          enq_bank[i]  = bank_of(tail_r[l]);
          enq_row[i]   = row_of(tail_r[l]);
        end
      end

      // Stamp from P_enq at the start of the cycle
      enq_stamped[i]       = i_enq_desc[i];
      enq_stamped[i].stamp = '0;
      for (int e = 0; e < PORTS; e++) begin
        for (int src = 0; src < NSRC; src++) begin
          if (enq_port[i] == PORT_IW'(e) && enq_src[i] == SRC_IW'(src)) begin
            enq_stamped[i].stamp = p_enq_r[e][src];
          end
        end
      end
    end
  end

  // A higher-ranked request holds back every lower one on its list or on its
  // write bank, whether or not it is itself accepted
  always_comb begin
    for (int i = 0; i < NE; i++) begin
      blocked[i] = 1'b0;
      top[i]     = i_enq_valid[i];
      for (int j = 0; j < NE; j++) begin
        if (j != i && i_enq_valid[j] && rank[j] < rank[i]) begin
          top[i] = 1'b0;
          if (enq_list[j] == enq_list[i] ||
              (enq_write[j] && enq_write[i] && enq_bank[j] == enq_bank[i])) begin
            blocked[i] = 1'b1;
          end
        end
      end
      accept[i] = i_enq_valid[i] && !blocked[i] && !(enq_write[i] && bank_read[enq_bank[i]]);
    end
  end

  assign o_enq_ready = accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_r <= '0;
    end else begin
      for (int i = 0; i < NE; i++) begin
        if (top[i] && accept[i]) begin
          prio_r <= (i == NE - 1) ? '0 : NE_W'(i + 1);
        end
      end
    end
  end

  // ===========================================================================
  // Descriptor RAM
  // ===========================================================================
  logic [BANKS-1:0]              bank_write;
  logic [BANKS-1:0][ROW_W-1:0]   write_row;
  desc_t [BANKS-1:0]             write_desc;
  logic [BANKS-1:0][DESC_BITS-1:0] bank_rdata;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_write[b] = 1'b0;
      write_row[b]  = '0;
      write_desc[b] = '0;
      for (int i = 0; i < NE; i++) begin
        if (accept[i] && enq_write[i] && enq_bank[i] == BANK_W'(b)) begin
          bank_write[b] = 1'b1;
          write_row[b]  = enq_row[i];
          write_desc[b] = enq_stamped[i];
        end
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    csw_ram_sp #(
      .DEPTH (ROWS),
      .WIDTH (DESC_BITS)
    ) u_desc_ram (
      .i_clk   (i_clk),
      .i_ce    (bank_read[b] || bank_write[b]),
      .i_we    (bank_write[b]),
      .i_addr  (bank_read[b] ? read_row[b] : write_row[b]),
      .i_wdata (write_desc[b]),
      .o_rdata (bank_rdata[b])
    );
  end

  // ===========================================================================
  // Head, tail and read state per list
  // ===========================================================================
  logic [NL-1:0]                 enq_hit;
  desc_t [NL-1:0]                enq_desc;
  logic [NL-1:0]                 head_valid_nxt;
  desc_t [NL-1:0]                head_desc_nxt;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      enq_hit[l]  = 1'b0;
      enq_desc[l] = '0;
      for (int i = 0; i < NE; i++) begin
        if (accept[i] && enq_list[i] == LIST_W'(l)) begin
          enq_hit[l]  = 1'b1;
          enq_desc[l] = enq_stamped[i];
        end
      end
    end
  end

  // Bypass into the head flops when the list is empty after this dequeue
  always_comb begin
    for (int l = 0; l < NL; l++) begin
      head_valid_nxt[l] = head_valid_r[l] && !deq[l];
      head_desc_nxt[l]  = head_desc_r[l];
      if (enq_hit[l] && empty_after[l]) begin
        head_valid_nxt[l] = 1'b1;
        head_desc_nxt[l]  = enq_desc[l];
      end else if (loading_r[l]) begin
        head_valid_nxt[l] = 1'b1;
        for (int b = 0; b < BANKS; b++) begin
          if (head_bank[l] == BANK_W'(b)) begin
            head_desc_nxt[l] = desc_t'(bank_rdata[b]);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= '0;
      loading_r    <= '0;
      rd_pend_r    <= '0;
    end else begin
      head_valid_r <= head_valid_nxt;
      loading_r    <= rd_won;
      rd_pend_r    <= rd_req & ~rd_won;
    end
  end

  // The old head stays in the flops while its slot is read, as the read address
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NL; l++) begin
      head_desc_r[l] <= head_desc_nxt[l];
      if (enq_hit[l]) begin
        tail_r[l] <= enq_desc[l].cell0;
      end
    end
  end

  // ===========================================================================
  // Posted counts and eligibility
  // ===========================================================================
  logic [PORTS-1:0][NSRC-1:0][STAMP_W-1:0] p_enq_nxt;
  logic [PORTS-1:0][NSRC-1:0][STAMP_W-1:0] p_deq_nxt;
  logic [NL-1:0]                           head_elig_nxt;

  always_comb begin
    for (int e = 0; e < PORTS; e++) begin
      for (int src = 0; src < NSRC; src++) begin
        logic enq_inc;
        logic deq_inc;
        enq_inc = 1'b0;
        for (int i = 0; i < NE; i++) begin
          enq_inc |= accept[i] && enq_is_posted[i] && enq_port[i] == PORT_IW'(e) &&
                     enq_src[i] == SRC_IW'(src);
        end
        deq_inc = deq[e*NUM_CLS+POSTED] &&
                  src_index(head_desc_r[e*NUM_CLS+POSTED].stamp_src) == SRC_IW'(src);
        p_enq_nxt[e][src] = p_enq_r[e][src] + STAMP_W'(enq_inc);
        p_deq_nxt[e][src] = p_deq_r[e][src] + STAMP_W'(deq_inc);
      end
    end
  end

  // Eligibility of next cycle's heads. P_enq of this cycle suffices, because
  // no posted TLP enqueued in a cycle leaves its list in that cycle. A head
  // once eligible stays so, because the stamp compare can wrap while more than
  // 2^STAMP_W posted TLPs pass a request held back by its own credits.
  logic [NL-1:0] head_held;

  assign head_held = head_valid_r & ~deq;

  always_comb begin
    for (int e = 0; e < PORTS; e++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        automatic int l = e * NUM_CLS + c;
        logic [STAMP_W-1:0] enq_count;
        logic [STAMP_W-1:0] deq_count;
        enq_count = '0;
        deq_count = '0;
        for (int src = 0; src < NSRC; src++) begin
          if (src_index(head_desc_nxt[l].stamp_src) == SRC_IW'(src)) begin
            enq_count = p_enq_r[e][src];
            deq_count = p_deq_nxt[e][src];
          end
        end
        head_elig_nxt[l] = (c == POSTED) ||
                           (c == COMPLETION && head_desc_nxt[l].ro) ||
                           (head_elig_r[l] && head_held[l]) ||
                           reached(enq_count, deq_count, head_desc_nxt[l].stamp);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_enq_r     <= '0;
      p_deq_r     <= '0;
      head_elig_r <= '0;
    end else begin
      p_enq_r     <= p_enq_nxt;
      p_deq_r     <= p_deq_nxt;
      head_elig_r <= head_elig_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    for (int e = 0; e < PORTS; e++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        o_head_valid[e][c]    = head_valid_r[e*NUM_CLS+c];
        o_head_eligible[e][c] = head_valid_r[e*NUM_CLS+c] && head_elig_r[e*NUM_CLS+c];
        o_head_desc[e][c]     = head_desc_r[e*NUM_CLS+c];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  desc_t                 shadow_q[NL][$];
  logic [NL-1:0][NE-1:0] enq_onto;

  always_comb begin
    for (int l = 0; l < NL; l++) begin
      for (int i = 0; i < NE; i++) begin
        enq_onto[l][i] = accept[i] && enq_list[i] == LIST_W'(l);
      end
    end
  end

  for (genvar l = 0; l < NL; l++) begin : g_list_chk
    a_one_enq_per_list : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(enq_onto[l]));
    a_read_data_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(loading_r[l] && (head_valid_r[l] || rd_pend_r[l])));
  end

  for (genvar i = 0; i < NE; i++) begin : g_enq_chk
    a_enq_target : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid[i] |-> (int'(i_enq_port[i]) < PORTS) && (i_enq_cls[i] != 2'd3) &&
        ((int'(i_enq_desc[i].stamp_src) < PORTS) || (i_enq_desc[i].stamp_src == SRC_LOCAL)));
    a_enq_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enq_valid[i] && !o_enq_ready[i] |=>
        i_enq_valid[i] && $stable(i_enq_port[i]) && $stable(i_enq_cls[i]) &&
        $stable(i_enq_desc[i]));
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_chk
    a_bank_one_access : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(bank_read[b] && bank_write[b]));
  end

  a_deq_valid_head : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (deq & ~head_valid_r) == '0);
  a_deq_eligible : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (deq & ~head_elig_r) == '0);

  // Shadow lists hold every queued descriptor with its enqueue order and its
  // stamp before wrapping. Each edge checks the state first, then updates.
  longint unsigned     enq_seq;
  longint unsigned     enq_total[PORTS][NSRC];
  longint unsigned     shadow_seq[NL][$];
  longint unsigned     shadow_full[NL][$];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_seq <= 0;
      for (int l = 0; l < NL; l++) begin
        shadow_q[l].delete();
        shadow_seq[l].delete();
        shadow_full[l].delete();
      end
      for (int e = 0; e < PORTS; e++) begin
        for (int s = 0; s < NSRC; s++) begin
          enq_total[e][s] <= 0;
        end
      end
    end else begin

      // Order, nothing lost
      for (int l = 0; l < NL; l++) begin
        a_none_lost : assert ((shadow_q[l].size() == 0) ==
                              (!head_valid_r[l] && !loading_r[l] && !rd_pend_r[l]));
        if (head_valid_r[l]) begin
          a_head_is_oldest : assert (shadow_q[l].size() != 0 && shadow_q[l][0] == head_desc_r[l]);
        end
        if (shadow_q[l].size() != 0) begin
          a_tail_is_newest : assert (tail_r[l] == shadow_q[l][shadow_q[l].size()-1].cell0);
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
            if (head_elig_r[l] && !(c == COMPLETION && head_desc_r[l].ro)) begin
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
          end
        end
      end

      // Enqueues join at the tail
      for (int i = 0; i < NE; i++) begin
        if (accept[i]) begin
          shadow_q[enq_list[i]].push_back(enq_stamped[i]);
          shadow_seq[enq_list[i]].push_back(enq_seq);
          shadow_full[enq_list[i]].push_back(enq_total[enq_port[i]][enq_src[i]]);
        end
      end
      for (int i = 0; i < NE; i++) begin
        if (accept[i] && enq_is_posted[i]) begin
          enq_total[enq_port[i]][enq_src[i]] <= enq_total[enq_port[i]][enq_src[i]] + 1;
        end
      end
      enq_seq <= enq_seq + 1;
    end
  end
`endif

endmodule
