// =============================================================================
// csw_queue_formal.sv : ordering proof harness for csw_queue
// =============================================================================

module csw_queue_formal
  import csw_pkg::*;
#(
  parameter  int PORTS = 2,
  parameter  int CELLS = 4,
  parameter  int BANKS = 2,
  localparam int NE    = PORTS + 1
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic  [   NE-1:0]              i_enq_valid,
  input logic  [   NE-1:0][ PORT_W-1:0] i_enq_port,
  input logic  [   NE-1:0][        1:0] i_enq_cls,
  input desc_t [   NE-1:0]              i_enq_desc,
  input logic  [PORTS-1:0][NUM_CLS-1:0] i_deq
);

  // ===========================================================================
  // Sizes and helpers
  // ===========================================================================
  localparam int NL = PORTS * NUM_CLS;
  localparam int LIST_W = $clog2(NL);
  localparam int CELL_IW = $clog2(CELLS);
  localparam int POSTED = int'(CLS_P);

  function automatic logic [LIST_W-1:0] list_of(input int port, input int cls);
    return LIST_W'(port * NUM_CLS + cls);
  endfunction

  // ===========================================================================
  // Queue under proof
  // ===========================================================================
  logic  [   NE-1:0]              enq_ready;
  logic  [PORTS-1:0][NUM_CLS-1:0] head_valid;
  logic  [PORTS-1:0][NUM_CLS-1:0] head_eligible;
  desc_t [PORTS-1:0][NUM_CLS-1:0] head_desc;
  logic  [PORTS-1:0]              port_empty;

  csw_queue #(
    .PORTS(PORTS),
    .CELLS(CELLS),
    .BANKS(BANKS)
  ) u_queue (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_enq_valid    (i_enq_valid),
    .o_enq_ready    (enq_ready),
    .i_enq_port     (i_enq_port),
    .i_enq_cls      (i_enq_cls),
    .i_enq_desc     (i_enq_desc),
    .o_head_valid   (head_valid),
    .o_head_eligible(head_eligible),
    .o_head_desc    (head_desc),
    .i_deq          (i_deq),
    .o_port_empty   (port_empty)
  );

  // ===========================================================================
  // Reset and history
  // ===========================================================================
  logic                       started_r = 1'b0;
  logic                       run_r = 1'b0;
  logic  [NE-1:0]             hold_valid_r;
  logic  [NE-1:0][PORT_W-1:0] hold_port_r;
  logic  [NE-1:0][       1:0] hold_cls_r;
  desc_t [NE-1:0]             hold_desc_r;

  always_ff @(posedge i_clk) begin
    started_r    <= 1'b1;
    run_r        <= started_r && i_rst_n;
    hold_valid_r <= i_enq_valid & ~enq_ready;
    hold_port_r  <= i_enq_port;
    hold_cls_r   <= i_enq_cls;
    hold_desc_r  <= i_enq_desc;
  end

  // ===========================================================================
  // Cell ownership
  // ===========================================================================
  // A cell is listed from the edge its enqueue is taken to the edge its head
  // is dequeued. The two order matrices name, for each listed cell, the
  // cells that were listed ahead of it in its own list, and the posted cells
  // of its port and source that it must not pass.
  logic [CELLS-1:0]             listed_r;
  logic [CELLS-1:0][LIST_W-1:0] list_r;
  logic [CELLS-1:0][PORT_W-1:0] port_r;
  logic [CELLS-1:0][ SRC_W-1:0] src_r;
  logic [CELLS-1:0][ CELLS-1:0] fifo_before_r;
  logic [CELLS-1:0][ CELLS-1:0] posted_before_r;

  logic [CELLS-1:0]             deq_cells;
  logic [CELLS-1:0]             enq_cells;
  logic [   NE-1:0]             taken;

  always_comb begin
    deq_cells = '0;
    for (int e = 0; e < PORTS; e++) begin
      for (int c = 0; c < NUM_CLS; c++) begin
        if (i_deq[e][c]) begin
          deq_cells[CELL_IW'(head_desc[e][c].cell0)] = 1'b1;
        end
      end
    end
    taken     = i_enq_valid & enq_ready;
    enq_cells = '0;
    for (int i = 0; i < NE; i++) begin
      if (taken[i]) begin
        enq_cells[CELL_IW'(i_enq_desc[i].cell0)] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      listed_r        <= '0;
      fifo_before_r   <= '0;
      posted_before_r <= '0;
    end else begin
      for (int d = 0; d < CELLS; d++) begin
        if (deq_cells[d]) begin
          listed_r[d] <= 1'b0;
          for (int n = 0; n < CELLS; n++) begin
            fifo_before_r[n][d]   <= 1'b0;
            posted_before_r[n][d] <= 1'b0;
          end
        end
      end
      for (int i = 0; i < NE; i++) begin
        if (taken[i]) begin
          automatic int n = int'(CELL_IW'(i_enq_desc[i].cell0));
          automatic logic [LIST_W-1:0] own = list_of(int'(i_enq_port[i]), int'(i_enq_cls[i]));
          automatic logic [LIST_W-1:0] pst = list_of(int'(i_enq_port[i]), POSTED);
          automatic
          logic
          held = (i_enq_cls[i] != CLS_P) && !(i_enq_cls[i] == CLS_CPL && i_enq_desc[i].ro);
          listed_r[n] <= 1'b1;
          list_r[n]   <= own;
          port_r[n]   <= i_enq_port[i];
          src_r[n]    <= i_enq_desc[i].stamp_src;
          for (int d = 0; d < CELLS; d++) begin
            fifo_before_r[n][d] <= listed_r[d] && !deq_cells[d] && list_r[d] == own;
            posted_before_r[n][d] <= held && listed_r[d] && !deq_cells[d] && list_r[d] == pst &&
                                     src_r[d] == i_enq_desc[i].stamp_src;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================
  always_comb begin
    // Reset in the first cycle (interface specification, section 2.1)
    if (!started_r) begin
      assume (!i_rst_n);
    end

    for (int i = 0; i < NE; i++) begin
      if (i_rst_n && i_enq_valid[i]) begin
        // Targets as csw_queue checks them: an existing port and class, a
        // source that is a port or the local writer, and no posted TLP back
        // out of its ingress port (interface specification, section 7)
        assume (int'(i_enq_port[i]) < PORTS);
        assume (i_enq_cls[i] != 2'd3);
        assume (int'(i_enq_desc[i].stamp_src) < PORTS || i_enq_desc[i].stamp_src == SRC_LOCAL);
        assume (i_enq_cls[i] != CLS_P || i_enq_desc[i].stamp_src != SRC_W'(i_enq_port[i]));

        // A head cell belongs to one TLP from allocation to its free, which
        // follows its dequeue (design specification, section 2.6)
        assume (int'(i_enq_desc[i].cell0) < CELLS);
        assume (!listed_r[CELL_IW'(i_enq_desc[i].cell0)]);
        for (int j = 0; j < NE; j++) begin
          if (j != i && i_enq_valid[j]) begin
            assume (i_enq_desc[j].cell0 != i_enq_desc[i].cell0);
          end
        end

        // Fields the queue carries unread are held at zero
        assume (i_enq_desc[i].cell1 == '0);
        assume (i_enq_desc[i].dwords == '0);
        assume (i_enq_desc[i].tx_data == '0);
        assume (i_enq_desc[i].ret_src == '0);
        assume (i_enq_desc[i].ret_cls == '0);
        assume (i_enq_desc[i].ret_data == '0);
      end

      // An enqueuer holds a request until it is taken (valid/ready rules)
      if (i_rst_n && run_r && hold_valid_r[i]) begin
        assume (i_enq_valid[i]);
        assume (i_enq_port[i] == hold_port_r[i]);
        assume (i_enq_cls[i] == hold_cls_r[i]);
        assume (i_enq_desc[i] == hold_desc_r[i]);
      end
    end

    // The egress dequeues only eligible heads (design specification, section 6.1)
    if (i_rst_n) begin
      assume ((i_deq & ~head_eligible) == '0);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  for (genvar e = 0; e < PORTS; e++) begin : g_port
    for (genvar c = 0; c < NUM_CLS; c++) begin : g_list
      logic [CELL_IW-1:0] head;

      assign head = CELL_IW'(head_desc[e][c].cell0);

      always_ff @(posedge i_clk) begin
        if (i_rst_n && run_r) begin
          // Every head is a TLP listed on its own list
          if (head_valid[e][c]) begin
            p_head_listed : assert (listed_r[head] && list_r[head] == list_of(e, c));
          end

          // Each list leaves first in, first out
          if (i_deq[e][c]) begin
            p_list_order : assert (fifo_before_r[head] == '0);
          end
        end
      end

      // No request or completion leaves ahead of an earlier posted TLP of
      // its source, unless it is a completion with Relaxed Ordering
      if (c != POSTED) begin : g_held
        always_ff @(posedge i_clk) begin
          if (i_rst_n && run_r && i_deq[e][c]) begin
            p_posted_first : assert (posted_before_r[head] == '0);
          end
        end
      end
    end

    // Posted heads are never held by ordering, and an empty port lists
    // nothing
    logic listed_here;

    always_comb begin
      listed_here = 1'b0;
      for (int d = 0; d < CELLS; d++) begin
        listed_here |= listed_r[d] && port_r[d] == PORT_W'(e);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rst_n && run_r) begin
        p_posted_free : assert (head_eligible[e][POSTED] == head_valid[e][POSTED]);
        p_port_empty : assert (!(port_empty[e] && listed_here));
      end
    end
  end

endmodule
