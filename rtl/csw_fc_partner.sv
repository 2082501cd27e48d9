// =============================================================================
// csw_fc_partner.sv : partner credit limits and consumption of one port
// =============================================================================

module csw_fc_partner
  import csw_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_link_up,
  input logic i_restart,

  // Partner InitFC and UpdateFC
  input logic               i_pfc_valid,
  input logic               i_pfc_init,
  input logic [        1:0] i_pfc_cls,
  input logic [HCRED_W-1:0] i_pfc_hdr,
  input logic [DCRED_W-1:0] i_pfc_data,

  // Launches at egress
  input logic                   i_cons_valid,
  input logic [            1:0] i_cons_cls,
  input logic [TLP_DCRED_W-1:0] i_cons_data,

  output logic [NUM_CLS-1:0]              o_hdr_inf,
  output logic [NUM_CLS-1:0][HCRED_W-1:0] o_hdr_avail,
  output logic [NUM_CLS-1:0]              o_data_inf,
  output logic [NUM_CLS-1:0][DCRED_W-1:0] o_data_avail
);

  // Available credits are kept in flops beside the consumed counts, so the
  // egress credit check starts from a register. The limit itself is implied.
  // Only one class launches and one class is updated per cycle, so the
  // counters share one consumption path and one limit path.
  logic [NUM_CLS-1:0]              hdr_inf_r;
  logic [NUM_CLS-1:0]              data_inf_r;
  logic [NUM_CLS-1:0][HCRED_W-1:0] hdr_used_r;
  logic [NUM_CLS-1:0][DCRED_W-1:0] data_used_r;
  logic [NUM_CLS-1:0][HCRED_W-1:0] hdr_avail_r;
  logic [NUM_CLS-1:0][DCRED_W-1:0] data_avail_r;
  logic                            link_up_r;
  logic                            link_drop;

  // InitFC arrives before DL_Up, so state is cleared on the falling edge of
  // link-up and on a restart, and kept while the link trains.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r <= 1'b0;
    end else begin
      link_up_r <= i_link_up;
    end
  end

  assign link_drop = (link_up_r && !i_link_up) || i_restart;

  // Class selects; a class field never holds 3
  function automatic logic [HCRED_W-1:0] pick_hdr(input logic [1:0] cls,
                                                  input logic [NUM_CLS-1:0][HCRED_W-1:0] value);
    return cls[1] ? value[2] : (cls[0] ? value[1] : value[0]);
  endfunction

  function automatic logic [DCRED_W-1:0] pick_data(input logic [1:0] cls,
                                                   input logic [NUM_CLS-1:0][DCRED_W-1:0] value);
    return cls[1] ? value[2] : (cls[0] ? value[1] : value[0]);
  endfunction

  // ===========================================================================
  // Consumption path
  // ===========================================================================
  // The launch arrives late in the cycle, so the limit difference of an
  // UpdateFC is formed from registers alone, and a launch of the same class in
  // the same cycle is taken off it through the consumption subtractor.
  logic               pfc_same;
  logic               pfc_hdr_after;
  logic               pfc_data_after;
  logic [HCRED_W-1:0] pfc_hdr_base;
  logic [DCRED_W-1:0] pfc_data_base;
  logic [HCRED_W-1:0] cons_hdr_used;
  logic [DCRED_W-1:0] cons_data_used;
  logic [HCRED_W-1:0] cons_hdr_avail;
  logic [DCRED_W-1:0] cons_data_avail;

  assign pfc_hdr_base = i_pfc_hdr - pick_hdr(i_pfc_cls, hdr_used_r);
  assign pfc_data_base = i_pfc_data - pick_data(i_pfc_cls, data_used_r);
  assign pfc_same = i_pfc_valid && (i_cons_cls == i_pfc_cls);
  assign pfc_hdr_after = pfc_same && (i_pfc_init || !hdr_inf_r[i_pfc_cls]);
  assign pfc_data_after = pfc_same && (i_pfc_init || !data_inf_r[i_pfc_cls]);

  assign cons_hdr_used = pick_hdr(i_cons_cls, hdr_used_r) + 1'b1;
  assign cons_data_used = pick_data(i_cons_cls, data_used_r) + DCRED_W'(i_cons_data);
  assign cons_hdr_avail = (pfc_hdr_after ? pfc_hdr_base : pick_hdr(i_cons_cls, hdr_avail_r)) - 1'b1;
  assign cons_data_avail = (pfc_data_after ? pfc_data_base : pick_data(
      i_cons_cls, data_avail_r
  )) - DCRED_W'(i_cons_data);

  // ===========================================================================
  // Counters per class
  // ===========================================================================
  for (genvar c = 0; c < NUM_CLS; c++) begin : g_cls
    logic pfc_hit;
    logic cons_hit;

    assign pfc_hit  = i_pfc_valid && (i_pfc_cls == 2'(c));
    assign cons_hit = i_cons_valid && (i_cons_cls == 2'(c));

    // Infinite flags
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || link_drop) begin
        hdr_inf_r[c]  <= 1'b0;
        data_inf_r[c] <= 1'b0;
      end else if (pfc_hit && i_pfc_init) begin
        hdr_inf_r[c]  <= (i_pfc_hdr == '0);
        data_inf_r[c] <= (i_pfc_data == '0);
      end
    end

    // Consumed
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || link_drop) begin
        hdr_used_r[c]  <= '0;
        data_used_r[c] <= '0;
      end else if (cons_hit) begin
        hdr_used_r[c]  <= cons_hdr_used;
        data_used_r[c] <= cons_data_used;
      end
    end

    // Available; an infinite counter ignores UpdateFC values
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || link_drop) begin
        hdr_avail_r[c] <= '0;
      end else if (cons_hit) begin
        hdr_avail_r[c] <= cons_hdr_avail;
      end else if (pfc_hit && (i_pfc_init || !hdr_inf_r[c])) begin
        hdr_avail_r[c] <= pfc_hdr_base;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || link_drop) begin
        data_avail_r[c] <= '0;
      end else if (cons_hit) begin
        data_avail_r[c] <= cons_data_avail;
      end else if (pfc_hit && (i_pfc_init || !data_inf_r[c])) begin
        data_avail_r[c] <= pfc_data_base;
      end
    end
  end

  assign o_hdr_inf    = hdr_inf_r;
  assign o_data_inf   = data_inf_r;
  assign o_hdr_avail  = hdr_avail_r;
  assign o_data_avail = data_avail_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_pfc_cls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pfc_valid |-> i_pfc_cls != 2'd3);
  a_cons_cls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cons_valid |-> i_cons_cls != 2'd3);
  a_cons_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cons_valid |-> i_link_up);
  a_no_hdr_overdraw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    i_cons_valid && !hdr_inf_r[i_cons_cls] |-> hdr_avail_r[i_cons_cls] != '0);
  a_no_data_overdraw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    i_cons_valid && !data_inf_r[i_cons_cls] |->
      data_avail_r[i_cons_cls] >= DCRED_W'(i_cons_data));
`endif

endmodule
