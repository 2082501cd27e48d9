// =============================================================================
// csw_cfg_bridge.sv : Type 1 header of one virtual bridge
// =============================================================================

module csw_cfg_bridge
  import csw_pkg::*;
#(
  parameter logic [15:0] VENDOR_ID = 16'h0000,
  parameter logic [15:0] DEVICE_ID = 16'h0000,
  parameter logic [7:0]  INT_PIN   = 8'h00
) (
  input  logic          i_clk,
  input  logic          i_rst_n,

  // Register access
  input  logic          i_wr_en,
  input  logic [3:0]    i_wr_reg,
  input  logic [3:0]    i_wr_be,
  input  logic [31:0]   i_wr_data,
  input  logic [3:0]    i_rd_reg,
  output logic [31:0]   o_rd_data,

  // Error status set by containment
  input  logic [15:0]   i_status_set,
  input  logic [15:0]   i_sec_status_set,

  output bridge_cfg_t   o_cfg,
  output logic          o_sec_bus_reset
);

  // ===========================================================================
  // Register map
  // ===========================================================================
  localparam int NUM_REGS = 16;

  localparam int REG_ID        = 0;
  localparam int REG_CMD       = 1;
  localparam int REG_CLASS     = 2;
  localparam int REG_HDR       = 3;
  localparam int REG_BUS       = 6;
  localparam int REG_IO        = 7;
  localparam int REG_MEM       = 8;
  localparam int REG_PREF      = 9;
  localparam int REG_PREF_BASE = 10;
  localparam int REG_PREF_LIM  = 11;
  localparam int REG_IO_UPPER  = 12;
  localparam int REG_INTR      = 15;

  // Writable bits
  function automatic logic [31:0] rw_mask(input int idx);
    case (idx)
      REG_CMD:       return 32'h0000_0547;     // I/O, memory, master, parity, SERR#, INTx disable
      REG_HDR:       return 32'h0000_00FF;     // Cache Line Size
      REG_BUS:       return 32'h00FF_FFFF;
      REG_IO:        return 32'h0000_F0F0;
      REG_MEM:       return 32'hFFF0_FFF0;
      REG_PREF:      return 32'hFFF0_FFF0;
      REG_PREF_BASE: return 32'hFFFF_FFFF;
      REG_PREF_LIM:  return 32'hFFFF_FFFF;
      REG_IO_UPPER:  return 32'hFFFF_FFFF;
      REG_INTR:      return 32'h0043_00FF;     // Interrupt Line, parity, SERR#, bus reset
      default:       return 32'h0000_0000;
    endcase
  endfunction

  // Write-one-to-clear error bits of Status and Secondary Status
  function automatic logic [31:0] w1c_mask(input int idx);
    case (idx)
      REG_CMD: return 32'hF900_0000;
      REG_IO:  return 32'hF900_0000;
      default: return 32'h0000_0000;
    endcase
  endfunction

  // Read-only values: IDs, class 060400h, header type 01h, 32-bit I/O and
  // 64-bit prefetchable decode, Interrupt Pin
  function automatic logic [31:0] ro_value(input int idx);
    case (idx)
      REG_ID:    return {DEVICE_ID, VENDOR_ID};
      REG_CLASS: return 32'h0604_0000;
      REG_HDR:   return 32'h0001_0000;
      REG_IO:    return 32'h0000_0101;
      REG_PREF:  return 32'h0001_0001;
      REG_INTR:  return {16'h0000, INT_PIN, 8'h00};
      default:   return 32'h0000_0000;
    endcase
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic [31:0] be_mask;
  logic [31:0] value [NUM_REGS];

  assign be_mask = {{8{i_wr_be[3]}}, {8{i_wr_be[2]}}, {8{i_wr_be[1]}}, {8{i_wr_be[0]}}};

  for (genvar i = 0; i < NUM_REGS; i++) begin : g_reg
    localparam logic [31:0] RW  = rw_mask(i);
    localparam logic [31:0] W1C = w1c_mask(i);

    if ((RW | W1C) == '0) begin : g_const
      assign value[i] = ro_value(i);
    end else begin : g_store
      logic        hit;
      logic [31:0] set;
      logic [31:0] reg_r;

      assign hit = i_wr_en && (i_wr_reg == 4'(i));

      if (i == REG_CMD) begin : g_status
        assign set = {i_status_set, 16'h0000} & W1C;
      end else if (i == REG_IO) begin : g_sec_status
        assign set = {i_sec_status_set, 16'h0000} & W1C;
      end else begin : g_no_status
        assign set = '0;
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          reg_r <= '0;
        end else if (hit) begin
          reg_r <= (((reg_r & ~(be_mask & RW)) | (i_wr_data & be_mask & RW))
                   & ~(i_wr_data & be_mask & W1C)) | set;
        end else begin
          reg_r <= reg_r | set;
        end
      end

      assign value[i] = (reg_r & (RW | W1C)) | ro_value(i);
    end
  end

  assign o_rd_data = value[i_rd_reg];

  // ===========================================================================
  // Routing fields
  // ===========================================================================
  always_comb begin
    o_cfg             = '0;
    o_cfg.io_en       = value[REG_CMD][0];
    o_cfg.mem_en      = value[REG_CMD][1];
    o_cfg.bus_master  = value[REG_CMD][2];
    o_cfg.parity_resp = value[REG_CMD][6];
    o_cfg.serr_en     = value[REG_CMD][8];
    o_cfg.pri_bus     = value[REG_BUS][7:0];
    o_cfg.sec_bus     = value[REG_BUS][15:8];
    o_cfg.sub_bus     = value[REG_BUS][23:16];
    o_cfg.io_base     = {value[REG_IO_UPPER][15:0], value[REG_IO][7:4]};
    o_cfg.io_limit    = {value[REG_IO_UPPER][31:16], value[REG_IO][15:12]};
    o_cfg.mem_base    = value[REG_MEM][15:4];
    o_cfg.mem_limit   = value[REG_MEM][31:20];
    o_cfg.pref_base   = {value[REG_PREF_BASE], value[REG_PREF][15:4]};
    o_cfg.pref_limit  = {value[REG_PREF_LIM], value[REG_PREF][31:20]};
    // 512 bytes until the PCI Express capability holds Max_Payload_Size
    o_cfg.mps         = 3'b010;
    o_cfg.d3hot       = 1'b0;
    o_cfg.bc_serr_en  = value[REG_INTR][17];
  end

  assign o_sec_bus_reset = value[REG_INTR][22];

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_ro_id : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    value[REG_ID] == {DEVICE_ID, VENDOR_ID});
  a_write_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_en |-> !$isunknown({i_wr_reg, i_wr_be}));
`endif

endmodule
