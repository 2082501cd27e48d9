// =============================================================================
// fakeram_stubs.v : black-box ports of the ASAP7 fakeram macros
// =============================================================================

(* blackbox *) module fakeram7_256x256 (input clk, input ce_in, input we_in, input [7:0] addr_in, input [255:0] wd_in, output [255:0] rd_out); endmodule
(* blackbox *) module fakeram7_256x32 (input clk, input ce_in, input we_in, input [7:0] addr_in, input [31:0] wd_in, output [31:0] rd_out); endmodule
