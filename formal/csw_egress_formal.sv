// =============================================================================
// csw_egress_formal.sv : posted progress proof harness for csw_egress
// =============================================================================

module csw_egress_formal
  import csw_pkg::*;
#(
  parameter int PORT_ID = 1,
  parameter int BEAT_DW = DN_DW
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic  [NUM_CLS-1:0] i_head_valid,
  input logic  [NUM_CLS-1:0] i_head_eligible,
  input desc_t [NUM_CLS-1:0] i_head_desc,

  input logic [NUM_CLS-1:0]              i_tx_hdr_inf,
  input logic [NUM_CLS-1:0][HCRED_W-1:0] i_tx_hdr_avail,
  input logic [NUM_CLS-1:0]              i_tx_data_inf,
  input logic [NUM_CLS-1:0][DCRED_W-1:0] i_tx_data_avail,

  input logic  i_rd_gnt,
  input link_t i_rd_link,
  input logic  i_head_gnt,
  input logic  i_ret_ready,
  input logic  i_link_up,
  input logic  i_tx_ready,
  input logic  i_flush,
  input logic  i_ur_ready
);

  // ===========================================================================
  // Egress under proof
  // ===========================================================================
  logic    [    NUM_CLS-1:0] deq;
  logic                      rd_req;
  logic                      rd_valid_r;
  logic                      head_free;
  logic                      ret_valid;
  logic                      tx_valid;
  logic                      ur_valid;

  // verilator lint_off UNUSEDSIGNAL
  logic                      tx_cons_valid;
  logic    [            1:0] tx_cons_cls;
  logic    [TLP_DCRED_W-1:0] tx_cons_data;
  rd_op_e                    rd_op;
  logic    [     CELL_W-1:0] rd_cell;
  logic    [     CELL_W-1:0] head_cell;
  logic    [      SRC_W-1:0] ret_src;
  logic    [            1:0] ret_cls;
  logic    [TLP_DCRED_W-1:0] ret_data;
  logic    [ BEAT_DW*32-1:0] tx_data;
  logic    [    BEAT_DW-1:0] tx_dwen;
  logic                      tx_sop;
  logic                      tx_eop;
  logic                      idle;
  logic                      drop_valid;
  logic    [            1:0] drop_cls;
  ur_req_t                   ur;
  // verilator lint_on UNUSEDSIGNAL

  csw_egress #(
    .PORT_ID(PORT_ID),
    .BEAT_DW(BEAT_DW)
  ) u_egress (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_head_valid   (i_head_valid),
    .i_head_eligible(i_head_eligible),
    .i_head_desc    (i_head_desc),
    .o_deq          (deq),
    .i_tx_hdr_inf   (i_tx_hdr_inf),
    .i_tx_hdr_avail (i_tx_hdr_avail),
    .i_tx_data_inf  (i_tx_data_inf),
    .i_tx_data_avail(i_tx_data_avail),
    .o_tx_cons_valid(tx_cons_valid),
    .o_tx_cons_cls  (tx_cons_cls),
    .o_tx_cons_data (tx_cons_data),
    .o_rd_req       (rd_req),
    .o_rd_op        (rd_op),
    .o_rd_cell      (rd_cell),
    .i_rd_gnt       (i_rd_gnt),
    .i_rd_valid     (rd_valid_r),
    .i_rd_data      ('0),
    .i_rd_link      (i_rd_link),
    .o_head_free    (head_free),
    .o_head_cell    (head_cell),
    .i_head_gnt     (i_head_gnt),
    .o_ret_valid    (ret_valid),
    .o_ret_src      (ret_src),
    .o_ret_cls      (ret_cls),
    .o_ret_data     (ret_data),
    .i_ret_ready    (i_ret_ready),
    .i_link_up      (i_link_up),
    .o_tx_valid     (tx_valid),
    .i_tx_ready     (i_tx_ready),
    .o_tx_data      (tx_data),
    .o_tx_dwen      (tx_dwen),
    .o_tx_sop       (tx_sop),
    .o_tx_eop       (tx_eop),
    .i_flush        (i_flush),
    .o_idle         (idle),
    .o_drop_valid   (drop_valid),
    .o_drop_cls     (drop_cls),
    .o_ur_valid     (ur_valid),
    .i_ur_ready     (i_ur_ready),
    .o_ur           (ur)
  );

  // ===========================================================================
  // Store reads
  // ===========================================================================
  // Read data returns in the cycle after the grant. The link entries are
  // left free, so the proof holds whatever chains the store returns.
  logic started_r = 1'b0;
  logic launch;

  assign launch = deq != '0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= rd_req && i_rd_gnt;
    end
  end

  // ===========================================================================
  // Posted wait
  // ===========================================================================
  // A posted head waits while it is valid with partner credits on a live
  // link and is not launched. The launches of other classes during one wait
  // are counted.
  logic       hdr_ok;
  logic       data_ok;
  logic       posted_ready;
  logic       waiting;
  logic       room;
  logic [1:0] others_r;

  assign hdr_ok = i_tx_hdr_inf[CLS_P] || i_tx_hdr_avail[CLS_P] != '0;
  assign data_ok      = i_tx_data_inf[CLS_P] ||
                        32'(i_tx_data_avail[CLS_P]) >= 32'(i_head_desc[CLS_P].tx_data);
  assign posted_ready = i_head_valid[CLS_P] && i_head_eligible[CLS_P] && hdr_ok && data_ok;
  assign waiting = i_rst_n && i_link_up && !i_flush && posted_ready && !deq[CLS_P];
  assign room = u_egress.live && !u_egress.pend_valid && u_egress.tlp_room;

  always_ff @(posedge i_clk) begin
    if (!waiting) begin
      others_r <= '0;
    end else if (launch && others_r != '1) begin
      others_r <= others_r + 2'd1;
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end

    // The store grants only what is requested
    assume (!i_rd_gnt || rd_req);
    assume (!i_head_gnt || head_free);

    // Port 0 is never flushed (design specification, section 6.5)
    if (PORT_ID == 0) begin
      assume (!i_flush);
    end

    // Heads hold TLPs of one to MAX_CELLS cells and at most 32 data credits
    for (int c = 0; c < NUM_CLS; c++) begin
      assume (i_head_desc[c].dwords != '0);
      assume (int'(i_head_desc[c].dwords) <= MAX_CELLS * CELL_DW);
      assume (int'(i_head_desc[c].tx_data) <= 32);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (started_r) begin
      // A waiting posted head launches in every cycle with launch room,
      // unless another class takes the cycle, which it can do three times
      if (waiting) begin
        p_room_launch : assert (!room || launch);
      end
      p_turns : assert (!(waiting && others_r == 2'd3 && room));
    end
  end

endmodule
