// =============================================================================
// csw_ingress_wbuf.sv : ingress cell buffer and store write port
// =============================================================================

module csw_ingress_wbuf
  import csw_pkg::*;
  import csw_ingress_pkg::*;
#(
  parameter int BEAT_DW = UP_DW,
  parameter bit COPY_EN = 1'b0    // broadcast copies, port 0
) (
  input logic i_clk,
  input logic i_rst_n,

  // Beat fill, in the transfer cycle
  input  logic                  i_fill,
  input  logic                  i_fill_half,
  input  logic [BEAT_DW*32-1:0] i_fill_data,
  output logic [BEAT_DW*32-1:0] o_newest,
  input  logic                  i_next_half,
  output logic                  o_space_nxt,
  output logic                  o_room,

  // Type 1 to Type 0 conversion, in the parse cycle
  input logic i_convert,

  // Resolve, one cycle after the cell's last beat
  input logic              i_resolve,
  input logic              i_resolve_skip,
  input logic              i_resolve_first,
  input logic [SLOT_W-1:0] i_resolve_slot,
  input logic              i_resolve_last,
  input logic              i_resolve_tail,
  input logic [       3:0] i_resolve_dw_count,
  input logic              i_resolve_copy,

  // Broadcast copies of each cell, 1 to 4
  input  logic [2:0] i_copies,
  output logic       o_copy_first,

  // Head rewrite
  input  logic                i_rw_req,
  input  logic  [ CELL_W-1:0] i_rw_cell,
  input  logic  [RW_BITS-1:0] i_rw_data,
  input  link_t               i_rw_link,
  output logic                o_rw_gnt,

  // Appended cell granted
  output logic              o_app_gnt,
  output logic [SLOT_W-1:0] o_app_slot,
  output logic              o_app_first,

  // Store write port
  input  logic  [   PREALLOC-1:0][CELL_W-1:0] i_pre_cell,
  input  logic                                i_pre_valid,
  input  logic  [PREALLOC_UP-1:0][CELL_W-1:0] i_pre_up_cell,
  input  logic                                i_pre_up_valid,
  output logic                                o_wr_req,
  output logic  [     CELL_W-1:0]             o_wr_cell,
  output logic  [  CELL_BITS-1:0]             o_wr_data,
  output link_t                               o_wr_link,
  output logic                                o_wr_pop,
  input  logic                                i_wr_gnt
);

  localparam int BEAT_BITS = BEAT_DW * 32;
  localparam int HALVES = CELL_DW / BEAT_DW;
  localparam int LEAD_DEPTH = (HALVES == 1) ? LEAD_UP : LEAD_DN;
  localparam int LEAD_W = $clog2(LEAD_DEPTH);

  typedef enum logic [1:0] {
    OWN_NONE    = 2'd0,
    OWN_APPEND  = 2'd1,
    OWN_REWRITE = 2'd2
  } owner_e;

  // ===========================================================================
  // Lead lane: first beat of every cell, with the cell's state
  // ===========================================================================
  // Entries shift on every push, so entry 0 is the newest and the oldest is
  // at the count less one. The beat in the parse stage always belongs to the
  // newest cell, so a resolve or a conversion targets entry 0, or entry 1
  // when a push moves it in the same cycle. On port 0 a cell is resolved as
  // it is pushed and the target is the new entry 0.
  logic   [ BEAT_BITS-1:0] lead_r       [LEAD_DEPTH];
  logic                    last_r       [LEAD_DEPTH];
  logic   [           3:0] dw_count_r   [LEAD_DEPTH];
  logic                    first_r      [LEAD_DEPTH];
  logic   [    SLOT_W-1:0] slot_r       [LEAD_DEPTH];
  logic   [LEAD_DEPTH-1:0] resolved_r;
  logic   [LEAD_DEPTH-1:0] skip_r;
  logic   [LEAD_DEPTH-1:0] tail_r;

  logic   [      WB_W-1:0] lead_count_r;
  logic   [    LEAD_W-1:0] lead_head;
  logic   [    LEAD_W-1:0] target;
  owner_e                  owner_r;

  logic                    lead_push;
  logic                    head_valid;
  logic                    head_ready;
  logic                    skip_pop;
  logic                    append_req;
  logic                    head_copy;
  logic                    last_copy;
  logic                    cell_ready;
  logic   [    CELL_W-1:0] next0;
  logic   [    CELL_W-1:0] next1;
  logic                    app_write;
  logic                    sel_rewrite;
  logic                    sel_append;
  logic                    pop;
  logic   [ CELL_BITS-1:0] cell_data;

  assign lead_push = i_fill && !i_fill_half;
  assign lead_head = LEAD_W'(lead_count_r - 1'b1);
  assign target    = LEAD_W'((HALVES > 1) && lead_push);
  assign o_newest  = lead_r[0];

  // ===========================================================================
  // Tail lane, second beat of a cell on 128-bit ports
  // ===========================================================================
  logic tail_space_nxt;

  if (HALVES > 1) begin : g_tail
    logic [BEAT_BITS-1:0] half_r         [TAIL_DEPTH];
    logic                 half_head_r;
    logic                 half_tail_r;
    logic [          1:0] half_count_r;
    logic                 half_push;
    logic                 half_pop;
    logic [          1:0] half_count_nxt;

    assign half_push      = i_fill && i_fill_half;
    assign half_pop       = pop && tail_r[lead_head];
    assign half_count_nxt = half_count_r + 2'(half_push) - 2'(half_pop);
    assign tail_space_nxt = (half_count_nxt < 2'(TAIL_DEPTH));
    assign cell_data      = {half_r[half_head_r], lead_r[lead_head]};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        half_head_r  <= 1'b0;
        half_tail_r  <= 1'b0;
        half_count_r <= '0;
      end else begin
        half_head_r  <= half_head_r ^ half_pop;
        half_tail_r  <= half_tail_r ^ half_push;
        half_count_r <= half_count_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (half_push) begin
        half_r[half_tail_r] <= i_fill_data;
      end
    end

`ifndef SYNTHESIS
    a_half_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      half_count_r == 2'(TAIL_DEPTH) |-> !half_push || half_pop);
    a_half_present :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) half_pop |-> half_count_r != '0);
`endif
  end else begin : g_no_tail
    logic unused_tail;
    assign unused_tail    = ^tail_r;
    assign tail_space_nxt = 1'b0;
    assign cell_data      = CELL_BITS'(lead_r[lead_head]);
  end

  // ===========================================================================
  // Broadcast copies
  // ===========================================================================
  // A broadcast cell is written once per copy, popping one preallocated cell
  // each time, so copy c of K takes the pops c, c+K, c+2K and each cell links
  // to the lookahead entries K and 2K ahead.
  if (COPY_EN) begin : g_copy
    logic [LEAD_DEPTH-1:0] copy_entry_r;
    logic [           2:0] copy_r;
    logic                  unused_up;

    // Entry 0 is the preallocated cell itself, 5 and 7 are never a link
    assign unused_up    = ^{i_pre_up_cell[0], i_pre_up_cell[5], i_pre_up_cell[7]};

    assign head_copy    = copy_entry_r[lead_head];
    assign last_copy    = (copy_r == i_copies - 3'd1);
    assign cell_ready   = head_copy ? i_pre_up_valid : i_pre_valid;
    assign o_copy_first = app_write && head_copy && first_r[lead_head] && (copy_r == '0);

    always_comb begin
      case (i_copies)
        3'd2: begin
          next0 = i_pre_up_cell[2];
          next1 = i_pre_up_cell[4];
        end
        3'd3: begin
          next0 = i_pre_up_cell[3];
          next1 = i_pre_up_cell[6];
        end
        3'd4: begin
          next0 = i_pre_up_cell[4];
          next1 = i_pre_up_cell[8];
        end
        default: begin
          next0 = i_pre_up_cell[1];
          next1 = i_pre_up_cell[2];
        end
      endcase
      if (!head_copy) begin
        next0 = i_pre_cell[1];
        next1 = i_pre_cell[2];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        copy_entry_r <= '0;
        copy_r       <= '0;
      end else begin
        if (lead_push) begin
          copy_entry_r <= {copy_entry_r[LEAD_DEPTH-2:0], 1'b0};
        end
        if (i_resolve) begin
          copy_entry_r[target] <= i_resolve_copy;
        end
        if (app_write && head_copy) begin
          copy_r <= last_copy ? '0 : copy_r + 3'd1;
        end
      end
    end

`ifndef SYNTHESIS
    a_copies_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_ready && !skip_r[lead_head] && head_copy |-> (i_copies != '0) && (i_copies <= 3'(NUM_PORTS - 1)));
    a_copy_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) copy_r < i_copies || copy_r == '0);
`endif
  end else begin : g_no_copy
    logic unused_copy;
    assign unused_copy  = ^{i_resolve_copy, i_copies, i_pre_up_cell, i_pre_up_valid};
    assign head_copy    = 1'b0;
    assign last_copy    = 1'b1;
    assign cell_ready   = i_pre_valid;
    assign next0        = i_pre_cell[1];
    assign next1        = i_pre_cell[2];
    assign o_copy_first = 1'b0;
  end

  // ===========================================================================
  // Write port owner
  // ===========================================================================
  // A request stays with its owner until granted, so the store sees it stable.
  assign head_valid = (lead_count_r != '0);
  assign head_ready = head_valid && resolved_r[lead_head];
  assign skip_pop = head_ready && skip_r[lead_head];
  assign append_req = head_ready && !skip_r[lead_head] && cell_ready;

  assign sel_rewrite = (owner_r == OWN_REWRITE) || ((owner_r == OWN_NONE) && i_rw_req);
  assign sel_append = (owner_r == OWN_APPEND) || ((owner_r == OWN_NONE) && !i_rw_req && append_req);

  // The macro has no write mask, so a rewrite writes the whole cell. The rest
  // of the first beat after a UR completion's three dwords is written as zero,
  // because the buffer's oldest entry may change while the rewrite waits for
  // its grant, and a held request keeps its first beat. A second half is
  // never read past a three-dword completion.
  assign o_wr_req = sel_rewrite ? i_rw_req : (sel_append && append_req);
  assign o_wr_pop = !sel_rewrite;
  assign o_wr_cell = sel_rewrite ? i_rw_cell : i_pre_cell[0];

  if (HALVES > 1) begin : g_rw_beat
    assign o_wr_data = {
      cell_data[CELL_BITS-1:BEAT_BITS],
      sel_rewrite ? BEAT_BITS'(i_rw_data) : cell_data[BEAT_BITS-1:0]
    };
  end else begin : g_rw_cell
    assign o_wr_data = sel_rewrite ? CELL_BITS'(i_rw_data) : cell_data;
  end

  always_comb begin
    if (sel_rewrite) begin
      o_wr_link = i_rw_link;
    end else begin
      o_wr_link.next0    = next0;
      o_wr_link.next1    = next1;
      o_wr_link.last     = last_r[lead_head];
      o_wr_link.dw_count = dw_count_r[lead_head];
    end
  end

  assign o_rw_gnt    = sel_rewrite && i_wr_gnt;
  // An entry leaves with its last copy
  assign app_write   = sel_append && i_wr_gnt;
  assign o_app_gnt   = app_write && (!head_copy || last_copy);
  assign o_app_slot  = slot_r[lead_head];
  assign o_app_first = first_r[lead_head];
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
  logic [WB_W-1:0] lead_count_nxt;
  logic            lead_space_nxt;

  assign lead_count_nxt = lead_count_r + WB_W'(lead_push) - WB_W'(pop);
  assign lead_space_nxt = (lead_count_nxt != WB_W'(LEAD_DEPTH));
  assign o_space_nxt    = i_next_half ? tail_space_nxt : lead_space_nxt;
  assign o_room         = (lead_count_r != WB_W'(LEAD_DEPTH));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_count_r <= '0;
      resolved_r   <= '0;
      skip_r       <= '0;
      tail_r       <= '0;
    end else begin
      if (lead_push) begin
        resolved_r <= {resolved_r[LEAD_DEPTH-2:0], 1'b0};
        skip_r     <= {skip_r[LEAD_DEPTH-2:0], 1'b0};
        tail_r     <= {tail_r[LEAD_DEPTH-2:0], 1'b0};
      end
      if (i_resolve) begin
        resolved_r[target] <= 1'b1;
        skip_r[target]     <= i_resolve_skip;
        tail_r[target]     <= i_resolve_tail;
      end
      lead_count_r <= lead_count_nxt;
    end
  end

  // Entry contents need no reset, they are read only once resolved
  always_ff @(posedge i_clk) begin
    if (lead_push) begin
      lead_r[0] <= i_fill_data;
      for (int k = 1; k < LEAD_DEPTH; k++) begin
        lead_r[k]     <= lead_r[k-1];
        first_r[k]    <= first_r[k-1];
        slot_r[k]     <= slot_r[k-1];
        last_r[k]     <= last_r[k-1];
        dw_count_r[k] <= dw_count_r[k-1];
      end
    end
    if (i_convert) begin
      lead_r[target][0] <= 1'b0;
    end
    if (i_resolve) begin
      first_r[target]    <= i_resolve_first;
      slot_r[target]     <= i_resolve_slot;
      last_r[target]     <= i_resolve_last;
      dw_count_r[target] <= i_resolve_dw_count;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lead_count_r == WB_W'(LEAD_DEPTH) |-> !lead_push || pop);
  if (HALVES > 1) begin : g_resolve_newest
    a_resolve_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resolve || i_convert |-> (lead_count_r != '0) && !resolved_r[0]);
  end else begin : g_resolve_pushed
    a_resolve_pushed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resolve || i_convert |-> lead_push);
  end
  a_push_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lead_push |-> lead_count_r != WB_W'(LEAD_DEPTH));
  // The second half of a cell without one is not written through and may change
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req && !i_wr_gnt |=> o_wr_req && $stable(
      o_wr_cell
  ) && $stable(
      o_wr_data[BEAT_BITS-1:0]
  ) && $stable(
      o_wr_link
  ) && $stable(
      o_wr_pop
  ));
  if (HALVES > 1) begin : g_half_held
    a_req_held_half :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req && !i_wr_gnt && (o_wr_link.dw_count > 4'(BEAT_DW))
      |=> $stable(
        o_wr_data[CELL_BITS-1:CELL_BITS-BEAT_BITS]
    ));
  end
  a_pop_needs_pre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_req && o_wr_pop |-> i_pre_valid);
  a_rewrite_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rw_req && !o_rw_gnt |=> i_rw_req);
  if (HALVES == 1) begin : g_full_cells
    a_no_half :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_fill && i_fill_half) && !(i_resolve && i_resolve_tail));
  end
`endif

endmodule
