// =============================================================================
// fakeram7_models.v : ASAP7 fakeram macros for gate-level simulation
// =============================================================================

`timescale 1ps / 1ps

// Read data follows the project's RAM wrapper: the word read is valid in the
// cycle after the read, and after a write or an idle cycle it is unknown. An
// unknown enable, write enable or address corrupts every word, so an unknown
// control path into a macro cannot go unseen.

// =============================================================================
// 256 words of 256 bits
// =============================================================================
module fakeram7_256x256 (
  output reg [255:0] rd_out,
  input      [  7:0] addr_in,
  input              we_in,
  input      [255:0] wd_in,
  input              clk,
  input              ce_in
);

  localparam WORDS = 256;

  reg     [255:0] mem [0:WORDS-1];
  integer         i;

  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= {256{1'bx}};
    end else if (ce_in !== 1'b1 || ^we_in === 1'bx || ^addr_in === 1'bx) begin
      for (i = 0; i < WORDS; i = i + 1) mem[i] <= {256{1'bx}};
      rd_out <= {256{1'bx}};
    end else if (we_in) begin
      mem[addr_in] <= wd_in;
      rd_out       <= {256{1'bx}};
    end else begin
      rd_out <= mem[addr_in];
    end
  end

endmodule

// =============================================================================
// 256 words of 32 bits
// =============================================================================
module fakeram7_256x32 (
  output reg [31:0] rd_out,
  input      [ 7:0] addr_in,
  input             we_in,
  input      [31:0] wd_in,
  input             clk,
  input             ce_in
);

  localparam WORDS = 256;

  reg     [31:0] mem [0:WORDS-1];
  integer        i;

  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= {32{1'bx}};
    end else if (ce_in !== 1'b1 || ^we_in === 1'bx || ^addr_in === 1'bx) begin
      for (i = 0; i < WORDS; i = i + 1) mem[i] <= {32{1'bx}};
      rd_out <= {32{1'bx}};
    end else if (we_in) begin
      mem[addr_in] <= wd_in;
      rd_out       <= {32{1'bx}};
    end else begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
