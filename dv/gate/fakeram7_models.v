// =============================================================================
// fakeram7_models.v : ASAP7 fakeram macros for gate-level simulation
// =============================================================================

`timescale 1ps / 1ps

// Read data follows the project's RAM wrapper: the word read is valid in the
// cycle after the read, and after a write or an idle cycle it is unknown. An
// unknown enable, write enable or address corrupts every word, so an unknown
// control path into a macro cannot go unseen.

// =============================================================================
// Behaviour shared by every shape
// =============================================================================
module fakeram7_model #(
  parameter WORDS  = 256,
  parameter BITS   = 32,
  parameter ADDR_W = 8
) (
  output reg [  BITS-1:0] rd_out,
  input      [ADDR_W-1:0] addr_in,
  input                   we_in,
  input      [  BITS-1:0] wd_in,
  input                   clk,
  input                   ce_in
);

  reg     [BITS-1:0] mem [0:WORDS-1];
  integer            i;

  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= {BITS{1'bx}};
    end else if (ce_in !== 1'b1 || ^we_in === 1'bx || ^addr_in === 1'bx) begin
      for (i = 0; i < WORDS; i = i + 1) mem[i] <= {BITS{1'bx}};
      rd_out <= {BITS{1'bx}};
    end else if (we_in) begin
      mem[addr_in] <= wd_in;
      rd_out       <= {BITS{1'bx}};
    end else begin
      rd_out <= mem[addr_in];
    end
  end

endmodule

// =============================================================================
// 256 words of 256 bits
// =============================================================================
module fakeram7_256x256 (
  output [255:0] rd_out,
  input  [  7:0] addr_in,
  input          we_in,
  input  [255:0] wd_in,
  input          clk,
  input          ce_in
);

  fakeram7_model #(
    .WORDS (256),
    .BITS  (256),
    .ADDR_W(8)
  ) u_model (
    .rd_out (rd_out),
    .addr_in(addr_in),
    .we_in  (we_in),
    .wd_in  (wd_in),
    .clk    (clk),
    .ce_in  (ce_in)
  );

endmodule

// =============================================================================
// 256 words of 32 bits
// =============================================================================
module fakeram7_256x32 (
  output [31:0] rd_out,
  input  [ 7:0] addr_in,
  input         we_in,
  input  [31:0] wd_in,
  input         clk,
  input         ce_in
);

  fakeram7_model #(
    .WORDS (256),
    .BITS  (32),
    .ADDR_W(8)
  ) u_model (
    .rd_out (rd_out),
    .addr_in(addr_in),
    .we_in  (we_in),
    .wd_in  (wd_in),
    .clk    (clk),
    .ce_in  (ce_in)
  );

endmodule
