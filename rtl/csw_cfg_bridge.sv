// =============================================================================
// csw_cfg_bridge.sv : configuration space of one virtual bridge
// =============================================================================

module csw_cfg_bridge
  import csw_pkg::*;
  import csw_cfg_pkg::*;
#(
  parameter int          PORT_INDEX = 0,
  parameter bit          HOTPLUG_EN = 1'b1,
  parameter bit          INTX_EN    = 1'b1,
  parameter logic [15:0] VENDOR_ID  = 16'h0000,
  parameter logic [15:0] DEVICE_ID  = 16'h0000
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_sticky_rst_n,

  // Register access
  input  logic                      i_wr_en,
  input  logic      [NUM_SLOTS-1:0] i_wr_sel,
  input  logic      [          3:0] i_wr_be,
  input  logic      [         31:0] i_wr_data,
  input  cfg_slot_e                 i_rd_slot,
  output logic      [         31:0] o_rd_data,

  // Link and error state
  input logic            i_link_up,
  input bridge_err_set_t i_err_set,
  input err_cnt_t        i_err_cnt,

  output bridge_cfg_t     o_cfg,
  output bridge_err_cfg_t o_err_cfg,
  output logic            o_sec_bus_reset,

  // Port services
  input  logic       i_int_pending,
  input  logic [9:0] i_captured_power,
  output logic       o_int_disable
);

  // ===========================================================================
  // Port identity
  // ===========================================================================
  localparam bit UPSTREAM = (PORT_INDEX == 0);
  localparam bit HAS_SLOT = !UPSTREAM && HOTPLUG_EN;
  localparam bit HAS_INT = HAS_SLOT && INTX_EN;
  localparam logic [3:0] MAX_SPEED = UPSTREAM ? 4'b0101 : 4'b0100;
  localparam logic [5:0] MAX_WIDTH = 6'd4;
  localparam logic [3:0] PORT_TYPE = UPSTREAM ? 4'b0101 : 4'b0110;
  localparam logic [6:0] SPEEDS = UPSTREAM ? 7'b0011111 : 7'b0001111;

  // Own interrupt
  localparam logic [7:0] INT_PIN = HAS_INT ? 8'h01 : 8'h00;
  localparam logic [31:0] INT_CMD = HAS_INT ? 32'h0000_0400 : 32'h0;
  localparam logic [31:0] INT_LINE = HAS_INT ? 32'h0000_00FF : 32'h0;

  // Button, power controller, MRL sensor, both indicators, hot-plug capable
  localparam logic [6:0] SLOT_FEATURES = 7'b101_1111;
  localparam logic [31:0] SLOT_CAP = {
    13'(PORT_INDEX), 2'b00, SLOT_POWER_SCALE, SLOT_POWER_VALUE, SLOT_FEATURES
  };

  // ===========================================================================
  // Register map
  // ===========================================================================
  // Writable bits
  function automatic logic [31:0] rw_mask(input cfg_slot_e slot);
    case (slot)
      SLOT_CMD:       return 32'h0000_0147 | INT_CMD;
      SLOT_HDR:       return 32'h0000_00FF;  // Cache Line Size
      SLOT_BUS:       return 32'h00FF_FFFF;
      SLOT_IO:        return 32'h0000_F0F0;
      SLOT_MEM:       return 32'hFFF0_FFF0;
      SLOT_PREF:      return 32'hFFF0_FFF0;
      SLOT_PREF_BASE: return 32'hFFFF_FFFF;
      SLOT_PREF_LIM:  return 32'hFFFF_FFFF;
      SLOT_IO_UPPER:  return 32'hFFFF_FFFF;
      SLOT_INTR:      return 32'h0043_0000 | INT_LINE;
      SLOT_DEV_CTL:   return 32'h0000_79FF;
      SLOT_LINK_CTL:  return UPSTREAM ? 32'h0000_00C0 : 32'h0000_00D0;
      SLOT_LINK_CTL2: return 32'h0000_003F;
      default:        return 32'h0000_0000;
    endcase
  endfunction

  // Error bits of Status, Secondary Status and Device Status
  function automatic logic [31:0] w1c_mask(input cfg_slot_e slot);
    case (slot)
      SLOT_CMD:     return 32'hC100_0000;
      SLOT_IO:      return 32'hC100_0000;
      SLOT_DEV_CTL: return 32'h000F_0000;
      default:      return 32'h0000_0000;
    endcase
  endfunction

  // Relaxed Ordering, No Snoop, 512-byte read requests; top link speed
  function automatic logic [31:0] reset_value(input cfg_slot_e slot);
    case (slot)
      SLOT_DEV_CTL:   return 32'h0000_2810;
      SLOT_LINK_CTL2: return {28'h0, MAX_SPEED};
      default:        return 32'h0000_0000;
    endcase
  endfunction

  function automatic logic [31:0] ro_value(input cfg_slot_e slot);
    case (slot)
      SLOT_ID: return {DEVICE_ID, VENDOR_ID};
      SLOT_CMD: return 32'h0010_0000;  // Capabilities List
      SLOT_CLASS: return 32'h0604_0000;
      SLOT_HDR: return 32'h0001_0000;
      SLOT_IO: return 32'h0000_0101;  // 32-bit I/O decode
      SLOT_PREF: return 32'h0001_0001;  // 64-bit prefetchable decode
      SLOT_CAP_PTR: return 32'h0000_0040;
      SLOT_INTR: return {16'h0000, INT_PIN, 8'h00};
      SLOT_PM_CAP: return 32'h0003_5001;  // version 3, next 50h
      SLOT_PMCSR: return 32'h0000_0008;  // No_Soft_Reset
      SLOT_EXP_CAP: return {7'h00, HAS_SLOT, PORT_TYPE, 4'h2, 8'h00, 8'h10};
      SLOT_DEV_CAP: return 32'h0000_8022;  // 512 bytes, extended tags, role-based reporting
      SLOT_LINK_CAP: return {8'(PORT_INDEX), 3'b000, !UPSTREAM, 8'h00, 2'b00, MAX_WIDTH, MAX_SPEED};
      SLOT_SLOT_CAP: return HAS_SLOT ? SLOT_CAP : 32'h0;
      SLOT_LINK_CAP2: return {24'h0, SPEEDS, 1'b0};
      SLOT_VSEC_HDR: return 32'h0001_000B;
      SLOT_VSEC_ID: return 32'h0180_0001;
      default: return 32'h0000_0000;
    endcase
  endfunction

  // ===========================================================================
  // Stored registers
  // ===========================================================================
  logic [31:0] stored[NUM_SLOTS];

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_reg
    localparam cfg_slot_e SLOT = cfg_slot_e'(i);
    localparam logic [31:0] RW = rw_mask(SLOT);
    localparam logic [31:0] W1C = w1c_mask(SLOT);
    localparam logic [31:0] RESET = reset_value(SLOT) & (RW | W1C);
    localparam bit STICKY = (SLOT == SLOT_LINK_CTL2);

    if (((RW | W1C) != '0) && !slot_writable(SLOT)) begin : g_bad_slot
      $error("slot %0d holds writable bits but gets no write select", i);
    end

    if ((RW | W1C) == '0) begin : g_none
      assign stored[i] = '0;
    end else begin : g_store
      logic        hit;
      logic        rst_n;
      logic [31:0] set;
      logic [31:0] reg_r;

      assign hit   = i_wr_en && i_wr_sel[i];
      assign rst_n = STICKY ? i_sticky_rst_n : i_rst_n;

      if (SLOT == SLOT_CMD) begin : g_status
        assign set = {i_err_set.status, 16'h0000} & W1C;
      end else if (SLOT == SLOT_IO) begin : g_sec_status
        assign set = {i_err_set.sec_status, 16'h0000} & W1C;
      end else if (SLOT == SLOT_DEV_CTL) begin : g_dev_status
        assign set = {12'h000, i_err_set.dev_status, 16'h0000} & W1C;
      end else begin : g_no_status
        assign set = '0;
      end

      // An error event wins over a clearing write in the same cycle
      always_ff @(posedge i_clk) begin
        if (!rst_n) begin
          reg_r <= RESET;
        end else begin
          for (int n = 0; n < 32; n++) begin
            if (W1C[n]) begin
              if (set[n]) begin
                reg_r[n] <= 1'b1;
              end else if (hit && i_wr_be[n/8] && i_wr_data[n]) begin
                reg_r[n] <= 1'b0;
              end
            end else if (RW[n] && hit && i_wr_be[n/8]) begin
              reg_r[n] <= i_wr_data[n];
            end
          end
        end
      end

      assign stored[i] = reg_r & (RW | W1C);
    end
  end

  // ===========================================================================
  // Power state
  // ===========================================================================
  // D1 and D2 are not supported, so a write of 01b or 10b is dropped
  logic d3hot_r;
  logic pm_write;

  assign pm_write = i_wr_en && i_wr_sel[SLOT_PMCSR] && i_wr_be[0] && (i_wr_data[1] == i_wr_data[0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d3hot_r <= 1'b0;
    end else if (pm_write) begin
      d3hot_r <= i_wr_data[1];
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  logic [31:0] link_status;
  logic [31:0] value       [NUM_SLOTS];

  always_comb begin
    link_status        = '0;
    link_status[19:16] = i_link_up ? MAX_SPEED : 4'h0;
    link_status[25:20] = i_link_up ? MAX_WIDTH : 6'h0;
    link_status[29]    = i_link_up && !UPSTREAM;
  end

  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      value[i] = stored[i] | ro_value(cfg_slot_e'(i));
    end
    value[SLOT_PMCSR][1:0]     = {2{d3hot_r}};
    value[SLOT_CMD][19]        = HAS_INT && i_int_pending;
    value[SLOT_DEV_CAP][27:18] = UPSTREAM ? i_captured_power : 10'h0;
    value[SLOT_LINK_CTL]       = value[SLOT_LINK_CTL] | link_status;
    value[SLOT_CNT_MALF]       = 32'(i_err_cnt.malformed);
    value[SLOT_CNT_UR]         = 32'(i_err_cnt.unsupported);
    value[SLOT_CNT_DROP]       = UPSTREAM ? 32'h0 : 32'(i_err_cnt.flush_drop);
    value[SLOT_CNT_FLUSH]      = UPSTREAM ? 32'h0 : 32'(i_err_cnt.flush_ur);
  end

  assign o_rd_data = value[i_rd_slot];

  // ===========================================================================
  // Routing fields and error controls
  // ===========================================================================
  always_comb begin
    o_cfg             = '0;
    o_cfg.io_en       = stored[SLOT_CMD][0];
    o_cfg.mem_en      = stored[SLOT_CMD][1];
    o_cfg.bus_master  = stored[SLOT_CMD][2];
    o_cfg.parity_resp = stored[SLOT_CMD][6];
    o_cfg.serr_en     = stored[SLOT_CMD][8];
    o_cfg.pri_bus     = stored[SLOT_BUS][7:0];
    o_cfg.sec_bus     = stored[SLOT_BUS][15:8];
    o_cfg.sub_bus     = stored[SLOT_BUS][23:16];
    o_cfg.io_base     = {stored[SLOT_IO_UPPER][15:0], stored[SLOT_IO][7:4]};
    o_cfg.io_limit    = {stored[SLOT_IO_UPPER][31:16], stored[SLOT_IO][15:12]};
    o_cfg.mem_base    = stored[SLOT_MEM][15:4];
    o_cfg.mem_limit   = stored[SLOT_MEM][31:20];
    o_cfg.pref_base   = {stored[SLOT_PREF_BASE], stored[SLOT_PREF][15:4]};
    o_cfg.pref_limit  = {stored[SLOT_PREF_LIM], stored[SLOT_PREF][31:20]};
    o_cfg.mps         = stored[SLOT_DEV_CTL][7:5];
    o_cfg.d3hot       = d3hot_r;
    o_cfg.bc_serr_en  = stored[SLOT_INTR][17];
  end

  // The bus number is filled in by csw_cfg
  always_comb begin
    o_err_cfg                 = '0;
    o_err_cfg.serr_en         = stored[SLOT_CMD][8];
    o_err_cfg.parity_resp     = stored[SLOT_CMD][6];
    o_err_cfg.bc_serr_en      = stored[SLOT_INTR][17];
    o_err_cfg.bc_parity_resp  = stored[SLOT_INTR][16];
    o_err_cfg.cor_rep_en      = stored[SLOT_DEV_CTL][0];
    o_err_cfg.nonfatal_rep_en = stored[SLOT_DEV_CTL][1];
    o_err_cfg.fatal_rep_en    = stored[SLOT_DEV_CTL][2];
    o_err_cfg.ur_rep_en       = stored[SLOT_DEV_CTL][3];
    o_err_cfg.link_disable    = stored[SLOT_LINK_CTL][4];
  end

  assign o_sec_bus_reset = stored[SLOT_INTR][22];
  assign o_int_disable   = HAS_INT && stored[SLOT_CMD][10];

  // Each bridge uses its own part of the port services inputs
  logic unused_svc;
  assign unused_svc = ^{i_int_pending, i_captured_power};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_ro_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    value[SLOT_ID] == {DEVICE_ID, VENDOR_ID});
  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> !$isunknown(
      {i_wr_sel, i_wr_be}
  ));
  a_write_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> $onehot0(i_wr_sel));
  a_power_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    value[SLOT_PMCSR][1] == value[SLOT_PMCSR][0]);
  a_link_status_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_link_up |-> value[SLOT_LINK_CTL][31:16] == 16'h0);
  if (UPSTREAM) begin : g_up_checks
    a_no_link_disable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_err_cfg.link_disable);
  end
  if (!HAS_INT) begin : g_no_int_checks
    a_no_int_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_int_disable && (value[SLOT_INTR][15:0] == 16'h0) && !value[SLOT_CMD][19]);
  end
`endif

endmodule
