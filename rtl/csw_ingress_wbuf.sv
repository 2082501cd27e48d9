// =============================================================================
// csw_ingress_wbuf.sv : ingress cell buffer and store write port
// =============================================================================

module csw_ingress_wbuf
  import csw_pkg::*;
  import csw_ingress_pkg::*;
#(
  parameter int BEAT_DW = UP_DW
) (
  input  logic                           i_clk,
  input  logic                           i_rst_n,

  // Beat fill, in the transfer cycle
  input  logic                           i_fill,
  input  logic                           i_fill_half,
  input  logic [BEAT_DW*32-1:0]          i_fill_data,
  input  logic                           i_push,
  input  logic                           i_push_last,
  input  logic [3:0]                     i_push_dw_count,
  output logic [WB_W-1:0]                o_tail,
  output logic [WB_W-1:0]                o_count,

  // Resolve, one cycle later
  input  logic                           i_resolve,
  input  logic [WB_W-1:0]                i_resolve_entry,
  input  logic                           i_resolve_skip,
  input  logic                           i_resolve_first,
  input  logic [SLOT_W-1:0]              i_resolve_slot,
  input  logic                           i_resolve_convert,

  // Head rewrite
  input  logic                           i_rw_req,
  input  logic [CELL_W-1:0]              i_rw_cell,
  input  logic [CELL_BITS-1:0]           i_rw_data,
  input  link_t                          i_rw_link,
  output logic                           o_rw_gnt,

  // Appended cell granted
  output logic                           o_app_gnt,
  output logic [SLOT_W-1:0]              o_app_slot,
  output logic                           o_app_first,

  // Store write port
  input  logic [PREALLOC-1:0][CELL_W-1:0] i_pre_cell,
  input  logic                           i_pre_valid,
  output logic                           o_wr_req,
  output logic [CELL_W-1:0]              o_wr_cell,
  output logic [CELL_BITS-1:0]           o_wr_data,
  output link_t                          o_wr_link,
  output logic                           o_wr_pop,
  input  logic                           i_wr_gnt
);

  localparam int BEAT_BITS = BEAT_DW * 32;

  typedef enum logic [1:0] {
    OWN_NONE   = 2'd0,
    OWN_APPEND = 2'd1,
    OWN_REWRITE = 2'd2
  } owner_e;

  // ===========================================================================
  // Entries
  // ===========================================================================
  logic [CELL_BITS-1:0]  data_r     [WB_DEPTH];
  logic                  last_r     [WB_DEPTH];
  logic [3:0]            dw_count_r [WB_DEPTH];
  logic                  first_r    [WB_DEPTH];
  logic [SLOT_W-1:0]     slot_r     [WB_DEPTH];
  logic [WB_DEPTH-1:0]   resolved_r;
  logic [WB_DEPTH-1:0]   skip_r;

  logic [WB_W-1:0]       head_r;
  logic [WB_W-1:0]       tail_r;
  logic [WB_W-1:0]       count_r;
  owner_e                owner_r;

  function automatic logic [WB_W-1:0] next_entry(input logic [WB_W-1:0] entry);
    return (entry == WB_W'(WB_DEPTH - 1)) ? '0 : entry + 1'b1;
  endfunction

  assign o_tail  = tail_r;
  assign o_count = count_r;

  // ===========================================================================
  // Write port owner
  // ===========================================================================
  // A request stays with its owner until granted, so the store sees it stable.
  logic   head_valid;
  logic   head_ready;
  logic   skip_pop;
  logic   append_req;
  logic   sel_rewrite;
  logic   sel_append;
  logic   pop;

  assign head_valid  = (count_r != '0);
  assign head_ready  = head_valid && resolved_r[head_r];
  assign skip_pop    = head_ready && skip_r[head_r];
  assign append_req  = head_ready && !skip_r[head_r] && i_pre_valid;

  assign sel_rewrite = (owner_r == OWN_REWRITE) || ((owner_r == OWN_NONE) && i_rw_req);
  assign sel_append  = (owner_r == OWN_APPEND)
                       || ((owner_r == OWN_NONE) && !i_rw_req && append_req);

  assign o_wr_req    = sel_rewrite ? i_rw_req : (sel_append && append_req);
  assign o_wr_pop    = !sel_rewrite;
  assign o_wr_cell   = sel_rewrite ? i_rw_cell : i_pre_cell[0];
  assign o_wr_data   = sel_rewrite ? i_rw_data : data_r[head_r];

  always_comb begin
    if (sel_rewrite) begin
      o_wr_link = i_rw_link;
    end else begin
      o_wr_link.next0    = i_pre_cell[1];
      o_wr_link.next1    = i_pre_cell[2];
      o_wr_link.last     = last_r[head_r];
      o_wr_link.dw_count = dw_count_r[head_r];
    end
  end

  assign o_rw_gnt    = sel_rewrite && i_wr_gnt;
  assign o_app_gnt   = sel_append && i_wr_gnt;
  assign o_app_slot  = slot_r[head_r];
  assign o_app_first = first_r[head_r];
  assign pop         = skip_pop || o_app_gnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_r <= OWN_NONE;
    end else if (o_wr_req && !i_wr_gnt) begin
      owner_r <= sel_rewrite ? OWN_REWRITE : OWN_APPEND;
    end else begin
      owner_r <= OWN_NONE;
    end
  end

  // ===========================================================================
  // Pointers and entry state
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r     <= '0;
      tail_r     <= '0;
      count_r    <= '0;
      resolved_r <= '0;
      skip_r     <= '0;
    end else begin
      if (i_push) begin
        tail_r             <= next_entry(tail_r);
        resolved_r[tail_r] <= 1'b0;
      end
      if (pop) begin
        head_r <= next_entry(head_r);
      end
      if (i_resolve) begin
        resolved_r[i_resolve_entry] <= 1'b1;
        skip_r[i_resolve_entry]     <= i_resolve_skip;
      end
      count_r <= count_r + WB_W'(i_push) - WB_W'(pop);
    end
  end

  // Entry contents need no reset, they are read only once resolved
  always_ff @(posedge i_clk) begin
    if (i_fill) begin
      if (BEAT_BITS == CELL_BITS) begin
        data_r[tail_r] <= CELL_BITS'(i_fill_data);
      end else if (i_fill_half) begin
        data_r[tail_r][CELL_BITS-1-:BEAT_BITS] <= i_fill_data;
      end else begin
        data_r[tail_r][BEAT_BITS-1:0] <= i_fill_data;
      end
    end
    if (i_push) begin
      last_r[tail_r]     <= i_push_last;
      dw_count_r[tail_r] <= i_push_dw_count;
    end
    if (i_resolve) begin
      first_r[i_resolve_entry] <= i_resolve_first;
      slot_r[i_resolve_entry]  <= i_resolve_slot;
      if (i_resolve_convert) begin
        data_r[i_resolve_entry][0] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_no_overflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == WB_W'(WB_DEPTH)) |-> !i_push || pop);
  a_resolve_pending : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_resolve |-> !resolved_r[i_resolve_entry]);
  a_req_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req && !i_wr_gnt |=> o_wr_req && $stable(o_wr_cell) && $stable(o_wr_data)
                             && $stable(o_wr_link) && $stable(o_wr_pop));
  a_pop_needs_pre : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req && o_wr_pop |-> i_pre_valid);
  a_rewrite_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rw_req && !o_rw_gnt |=> i_rw_req);
`endif

endmodule
