// =============================================================================
// csw_ingress_bcast.sv : replication reserve and broadcast copies, port 0
// =============================================================================

module csw_ingress_bcast
  import csw_pkg::*;
  import csw_ingress_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Header in the beat stage
  input  logic                 i_rx_fire,
  input  logic [          7:0] i_rx_byte0,
  input  logic                 i_hold,
  input  logic [         31:0] i_beat,
  input  logic [NUM_PORTS-1:1] i_beat_up,
  output logic                 o_wait,
  output logic                 o_wait_nxt,

  // Parse
  input  logic       i_parse,
  input  logic       i_bcast,
  input  logic       i_consume,
  input  logic       i_bad,
  output logic       o_none,
  output logic       o_cur,
  output logic [2:0] o_copies,

  // Decision and copies leaving the output stage
  input  logic                   i_take,
  input  logic                   i_head_bcast,
  input  logic [  NUM_PORTS-1:1] i_head_up,
  input  logic [ CELL_CNT_W-1:0] i_head_cells,
  input  logic [   TLP_DW_W-1:0] i_head_dwords,
  input  logic                   i_is_copy,
  input  logic                   i_is_drop,
  input  logic                   i_advance,
  output logic [  NUM_PORTS-1:1] o_mask,
  output logic [  NUM_PORTS-1:1] o_rest,
  output logic                   o_repl,
  output logic [TLP_DCRED_W-1:0] o_repl_cells,
  output logic [     PORT_W-1:0] o_first_port,
  output logic [     PORT_W-1:0] o_next_port,
  output logic [     CELL_W-1:0] o_cell0,
  output logic [     CELL_W-1:0] o_cell1,

  // Lookahead cells at the first write, and reserve returns
  input logic                                    i_copy_first,
  input logic [PREALLOC_UP-1:0][     CELL_W-1:0] i_pre_up_cell,
  input logic [  NUM_PORTS-1:0]                  i_repl_ret_valid,
  input logic [  NUM_PORTS-1:0][TLP_DCRED_W-1:0] i_repl_ret_cells
);

  localparam int ROOM_W = $clog2(REPL_CELLS + 1);
  localparam int SUM_W = ROOM_W + 2;
  localparam int COPIES_N = NUM_PORTS - 1;

  logic [ NUM_PORTS-1:1]                  p1_copies;
  logic [           2:0]                  p1_count;
  logic [           9:0]                  p1_len;
  logic                                   p1_long;
  logic [           7:0]                  p1_dw_round;
  logic [CELL_CNT_W-1:0]                  p1_cells;
  logic [    ROOM_W-1:0]                  p1_need;
  logic                                   p1_fits;
  logic                                   p1_is_bcast;
  logic                                   ok_r;
  logic                                   need_valid_r;
  logic [    ROOM_W-1:0]                  need_r;
  logic                                   ok_nxt;
  logic [     SUM_W-1:0]                  room_base;
  logic                                   take_room;
  logic [    ROOM_W-1:0]                  back_r;
  logic                                   cur_r;
  logic [           2:0]                  copies_r;
  logic [    ROOM_W-1:0]                  room_r;
  logic [    ROOM_W-1:0]                  added_r;
  logic [ NUM_PORTS-1:0]                  ret_valid_r;
  logic [ NUM_PORTS-1:0][TLP_DCRED_W-1:0] ret_cells_r;
  logic [     SUM_W-1:0]                  ret_sum;
  logic [  COPIES_N-1:0][     CELL_W-1:0] cell0_r;
  logic [  COPIES_N-1:0][     CELL_W-1:0] cell1_r;
  logic [CELL_CNT_W-1:0]                  cells_r;
  logic                                   load;
  logic                                   take_copies;
  logic [ NUM_PORTS-1:1]                  mask;
  logic [ NUM_PORTS-1:1]                  rest_r;
  logic                                   repl_r;

  // Type, Length and TD of the header's first dword are read
  logic                                   unused_beat;
  assign unused_beat = ^{i_beat[22:18], i_beat[15:8]};

  function automatic logic bcast_type(input logic [7:0] byte0);
    return ((byte0[7:5] == FMT_4DW) || (byte0[7:5] == FMT_4DW_DATA))
           && (byte0[4:0] == {TYPE_MSG_HI, MSG_RT_BCAST});
  endfunction

  function automatic logic [PORT_W-1:0] lowest(input logic [NUM_PORTS-1:1] ports);
    logic [PORT_W-1:0] port;
    port = '0;
    for (int k = NUM_PORTS - 1; k >= 1; k--) begin
      if (ports[k]) begin
        port = PORT_W'(k);
      end
    end
    return port;
  endfunction

  function automatic logic [NUM_PORTS-1:1] drop_lowest(input logic [NUM_PORTS-1:1] ports);
    return ports & (ports - 1'b1);
  endfunction

  // Reserve cells for the header in the beat register. A Length beyond
  // 512 bytes is malformed and stores nothing, so it needs none.
  assign p1_is_bcast = bcast_type(i_beat[7:0]);
  assign p1_copies   = i_beat_up;
  assign p1_count    = 3'($countones(p1_copies));
  assign p1_len      = {i_beat[17:16], i_beat[31:24]};
  assign p1_long     = i_beat[6] && ((p1_len == '0) || (p1_len > 10'd128));
  assign p1_dw_round = (p1_len[7:0] & {8{i_beat[6]}}) + 8'(i_beat[23]) + 8'd11;
  assign p1_cells    = CELL_CNT_W'(p1_dw_round >> 3);

  always_comb begin
    case (p1_count)
      3'd2:    p1_need = ROOM_W'(p1_cells);
      3'd3:    p1_need = ROOM_W'({p1_cells, 1'b0});
      3'd4:    p1_need = ROOM_W'(p1_cells) + ROOM_W'({p1_cells, 1'b0});
      default: p1_need = '0;
    endcase
    if (p1_long) begin
      p1_need = '0;
    end
  end

  assign p1_fits      = need_valid_r && (need_r <= room_r);
  assign ok_nxt       = i_hold && p1_is_bcast && p1_fits;
  assign o_wait       = p1_is_bcast && !ok_r;
  assign o_wait_nxt   = (i_rx_fire ? bcast_type(i_rx_byte0) : p1_is_bcast) && !ok_nxt;
  assign o_none       = i_bcast && (p1_count == '0);
  assign o_cur        = i_parse ? i_bcast : cur_r;
  assign o_copies     = copies_r;
  assign mask         = i_head_up;
  assign o_cell0      = cell0_r[0];
  assign o_cell1      = cell1_r[0];
  assign o_repl_cells = TLP_DCRED_W'(cells_r);
  assign o_mask       = mask;
  assign o_rest       = rest_r;
  assign o_repl       = repl_r;
  assign o_first_port = lowest(mask);
  assign o_next_port  = lowest(rest_r);

  // Reserve: taken at the parse, given back by copies leaving or dropped.
  // Returns are added a cycle late, which only delays a waiting header.
  assign take_room    = i_parse && i_bcast && i_consume && !i_bad;
  assign take_copies  = i_take && i_head_bcast && (i_is_copy || (i_head_cells != '0));
  assign load         = take_copies || i_advance;

  always_comb begin
    ret_sum = '0;
    for (int e = 0; e < NUM_PORTS; e++) begin
      ret_sum = ret_sum + (ret_valid_r[e] ? SUM_W'(ret_cells_r[e]) : '0);
    end
    room_base = SUM_W'(room_r) + SUM_W'(back_r) + ret_sum;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ok_r         <= 1'b0;
      need_valid_r <= 1'b0;
      back_r       <= '0;
      cur_r        <= 1'b0;
      copies_r     <= '0;
      added_r      <= '0;
      room_r       <= ROOM_W'(REPL_CELLS);
      ret_valid_r  <= '0;
      rest_r       <= '0;
      repl_r       <= 1'b0;
    end else begin
      ok_r         <= ok_nxt;
      need_valid_r <= i_hold && p1_is_bcast;
      ret_valid_r  <= i_repl_ret_valid;
      back_r       <= (i_take && i_head_bcast && i_is_drop) ? added_r : '0;
      room_r       <= ROOM_W'(take_room ? room_base - SUM_W'(need_r) : room_base);
      if (i_parse) begin
        cur_r <= i_bcast;
      end
      if (i_parse && i_bcast) begin
        copies_r <= p1_count;
        added_r  <= take_room ? need_r : '0;
      end
      if (i_take) begin
        rest_r <= take_copies ? drop_lowest(mask) : '0;
        repl_r <= 1'b0;
      end else if (i_advance) begin
        rest_r <= drop_lowest(rest_r);
        repl_r <= 1'b1;
      end
    end
  end

  // Each copy's first two cells, named by the lookahead at the first write
  always_ff @(posedge i_clk) begin
    ret_cells_r <= i_repl_ret_cells;
    need_r      <= p1_need;
    if (i_take) begin
      cells_r <= i_head_cells;
    end
    if (i_copy_first) begin
      for (int c = 0; c < COPIES_N; c++) begin
        cell0_r[c] <= i_pre_up_cell[c];
        case (copies_r)
          3'd2:    cell1_r[c] <= i_pre_up_cell[c+2];
          3'd3:    cell1_r[c] <= i_pre_up_cell[c+3];
          3'd4:    cell1_r[c] <= i_pre_up_cell[c+4];
          default: cell1_r[c] <= i_pre_up_cell[c+1];
        endcase
      end
    end else if (load) begin
      for (int c = 0; c < COPIES_N - 1; c++) begin
        cell0_r[c] <= cell0_r[c+1];
        cell1_r[c] <= cell1_r[c+1];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_reserve_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(room_r) <= REPL_CELLS);
  a_reserve_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_room |-> need_valid_r && (need_r == p1_need) && (need_r <= room_r));
  a_reserve_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(room_base) <= REPL_CELLS);
  a_copy_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take && i_is_copy |-> i_head_cells == CELL_CNT_W'((i_head_dwords + TLP_DW_W'(CELL_DW - 1)) >> 3));
`endif

endmodule
