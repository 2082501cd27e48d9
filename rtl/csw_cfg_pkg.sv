// =============================================================================
// csw_cfg_pkg.sv : configuration register slots and offset decode
// =============================================================================

package csw_cfg_pkg;

  // ---------------------------------------------------------------------------
  // Register slots
  // ---------------------------------------------------------------------------
  // Every dword that reads other than zero has a slot. The request decode
  // turns the 10-bit dword index into a slot once for all five bridges. The
  // slot numbers group registers with the same live bits, which keeps the
  // read multiplexer of each bridge small.
  localparam int CFG_SLOT_W = 5;
  localparam int NUM_SLOTS = 1 << CFG_SLOT_W;

  typedef enum logic [CFG_SLOT_W-1:0] {
    SLOT_NONE      = 5'd0,
    SLOT_CAP_PTR   = 5'd1,
    SLOT_LINK_CTL  = 5'd2,
    SLOT_CLASS     = 5'd3,
    SLOT_EXP_CAP   = 5'd4,
    SLOT_ID        = 5'd5,
    SLOT_LINK_CAP  = 5'd6,
    SLOT_VSEC_ID   = 5'd7,
    SLOT_PREF_LIM  = 5'd8,
    SLOT_IO_UPPER  = 5'd9,
    SLOT_BUS       = 5'd10,
    SLOT_PREF_BASE = 5'd11,
    SLOT_MEM       = 5'd12,
    SLOT_CMD       = 5'd13,
    SLOT_PREF      = 5'd14,
    SLOT_IO        = 5'd15,
    SLOT_SLOT_CAP  = 5'd16,
    SLOT_SLOT_CTL  = 5'd17,
    SLOT_DEV_CAP   = 5'd19,
    SLOT_PMCSR     = 5'd20,
    SLOT_VSEC_HDR  = 5'd21,
    SLOT_LINK_CTL2 = 5'd22,
    SLOT_LINK_CAP2 = 5'd23,
    SLOT_INTR      = 5'd24,
    SLOT_HDR       = 5'd25,
    SLOT_DEV_CTL   = 5'd26,
    SLOT_PM_CAP    = 5'd27,
    SLOT_CNT_DROP  = 5'd28,
    SLOT_CNT_FLUSH = 5'd29,
    SLOT_CNT_MALF  = 5'd30,
    SLOT_CNT_UR    = 5'd31
  } cfg_slot_e;

  // Slots holding a writable or status bit
  function automatic bit slot_writable(input cfg_slot_e slot);
    case (slot)
      SLOT_CMD, SLOT_HDR, SLOT_BUS, SLOT_IO, SLOT_MEM, SLOT_PREF, SLOT_PREF_BASE,
      SLOT_PREF_LIM, SLOT_IO_UPPER, SLOT_INTR, SLOT_PMCSR, SLOT_DEV_CTL,
      SLOT_LINK_CTL, SLOT_LINK_CTL2:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Byte offsets
  // ---------------------------------------------------------------------------
  // Slots that no register uses return 000h and are never selected
  function automatic logic [11:0] slot_offset(input cfg_slot_e slot);
    case (slot)
      SLOT_ID:        return 12'h000;
      SLOT_CMD:       return 12'h004;
      SLOT_CLASS:     return 12'h008;
      SLOT_HDR:       return 12'h00C;
      SLOT_BUS:       return 12'h018;
      SLOT_IO:        return 12'h01C;
      SLOT_MEM:       return 12'h020;
      SLOT_PREF:      return 12'h024;
      SLOT_PREF_BASE: return 12'h028;
      SLOT_PREF_LIM:  return 12'h02C;
      SLOT_IO_UPPER:  return 12'h030;
      SLOT_CAP_PTR:   return 12'h034;
      SLOT_INTR:      return 12'h03C;
      SLOT_PM_CAP:    return 12'h040;
      SLOT_PMCSR:     return 12'h044;
      SLOT_EXP_CAP:   return 12'h050;
      SLOT_DEV_CAP:   return 12'h054;
      SLOT_DEV_CTL:   return 12'h058;
      SLOT_LINK_CAP:  return 12'h05C;
      SLOT_LINK_CTL:  return 12'h060;
      SLOT_SLOT_CAP:  return 12'h064;
      SLOT_SLOT_CTL:  return 12'h068;
      SLOT_LINK_CAP2: return 12'h07C;
      SLOT_LINK_CTL2: return 12'h080;
      SLOT_VSEC_HDR:  return 12'h100;
      SLOT_VSEC_ID:   return 12'h104;
      SLOT_CNT_MALF:  return 12'h108;
      SLOT_CNT_UR:    return 12'h10C;
      SLOT_CNT_DROP:  return 12'h110;
      SLOT_CNT_FLUSH: return 12'h114;
      default:        return 12'h000;
    endcase
  endfunction

  function automatic bit slot_used(input cfg_slot_e slot);
    return (slot == SLOT_ID) || (slot_offset(slot) != 12'h000);
  endfunction

  // Bits of Slot Control and Slot Status that exist
  localparam logic [31:0] SLOT_CTL_BITS = 32'h017F_37FF;

  // Slot registers held by the port services, absent without hot-plug
  function automatic bit slot_hotplug(input cfg_slot_e slot);
    return (slot == SLOT_SLOT_CAP) || (slot == SLOT_SLOT_CTL);
  endfunction

endpackage
