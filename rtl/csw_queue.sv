// =============================================================================
// csw_queue.sv : per-port posted, non-posted and completion ordering lists
// =============================================================================

module csw_queue
  import csw_pkg::*;
#(
  parameter int PORTS = NUM_PORTS,
  parameter int CELLS = NUM_CELLS,
  parameter int BANKS = NUM_BANKS,
  localparam int NE    = PORTS + 1
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // Enqueue: ingress ports, then the local writer
  input  logic [NE-1:0]                          i_enq_valid,
  output logic [NE-1:0]                          o_enq_ready,
  input  logic [NE-1:0][PORT_W-1:0]              i_enq_port,
  input  logic [NE-1:0][1:0]                     i_enq_cls,
  input  desc_t [NE-1:0]                         i_enq_desc,

  // List heads per egress port and class
  output logic [PORTS-1:0][NUM_CLS-1:0]      o_head_valid,
  output logic [PORTS-1:0][NUM_CLS-1:0]      o_head_eligible,
  output desc_t [PORTS-1:0][NUM_CLS-1:0]     o_head_desc,
  input  logic [PORTS-1:0][NUM_CLS-1:0]      i_deq
);

endmodule
