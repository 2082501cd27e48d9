// =============================================================================
// csw_ram_sp.sv : single-port RAM wrapper, macro or behavioural model
// =============================================================================

module csw_ram_sp #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 256
) (
  input  logic                     i_clk,
  input  logic                     i_ce,
  input  logic                     i_we,
  input  logic [$clog2(DEPTH)-1:0] i_addr,
  input  logic [        WIDTH-1:0] i_wdata,
  output logic [        WIDTH-1:0] o_rdata   // valid the cycle after a read
);

`ifdef CSW_ASAP7_MACROS
  // ---------------------------------------------------------------------------
  // ASAP7 fakeram macros
  // ---------------------------------------------------------------------------
  if (DEPTH == 256 && WIDTH == 256) begin : g_m256x256
    fakeram7_256x256 u_macro (
      .clk    (i_clk),
      .ce_in  (i_ce),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (i_wdata),
      .rd_out (o_rdata)
    );
  end else if (DEPTH <= 256 && WIDTH <= 64) begin : g_m256x32
    // Narrow words take one or two 32-bit macros, upper bits padded. A
    // shallower RAM uses the low words of the macro.
    localparam int NUM_MACROS = (WIDTH + 31) / 32;
    logic [NUM_MACROS*32-1:0] wdata_pad;
    logic [NUM_MACROS*32-1:0] rdata_pad;
    logic [              7:0] addr_pad;

    assign wdata_pad = (NUM_MACROS * 32)'(i_wdata);
    assign addr_pad  = 8'(i_addr);
    assign o_rdata   = rdata_pad[WIDTH-1:0];

    for (genvar m = 0; m < NUM_MACROS; m++) begin : g_macro
      fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(addr_pad),
        .wd_in  (wdata_pad[m*32+:32]),
        .rd_out (rdata_pad[m*32+:32])
      );
    end
  end else begin : g_no_macro
    $error("csw_ram_sp: no macro for this shape");
  end
`else
  // ---------------------------------------------------------------------------
  // Behavioural model
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] mem_r   [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Read data is left undefined after a write or an idle cycle, as on the macro
  always_ff @(posedge i_clk) begin
    if (i_ce) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
        rdata_r       <= 'x;
      end else begin
        rdata_r <= mem_r[i_addr];
      end
    end else begin
      rdata_r <= 'x;
    end
  end

  assign o_rdata = rdata_r;
`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_known_access :
  assert property (@(posedge i_clk) i_ce |-> !$isunknown({i_we, i_addr}));
  a_known_write :
  assert property (@(posedge i_clk) i_ce && i_we |-> !$isunknown(i_wdata));
`endif

endmodule
