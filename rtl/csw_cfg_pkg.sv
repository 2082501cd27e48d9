// =============================================================================
// csw_cfg_pkg.sv : configuration register slots and offset decode
// =============================================================================

package csw_cfg_pkg;

  // ---------------------------------------------------------------------------
  // Register slots
  // ---------------------------------------------------------------------------
  // Every dword that reads other than zero has a slot. The request decode
  // turns the 10-bit dword index into a slot once for all five bridges.
  localparam int CFG_SLOT_W = 5;
  localparam int NUM_SLOTS  = 1 << CFG_SLOT_W;

  typedef enum logic [CFG_SLOT_W-1:0] {
    SLOT_NONE       = 5'd0,
    SLOT_ID         = 5'd1,
    SLOT_CMD        = 5'd2,
    SLOT_CLASS      = 5'd3,
    SLOT_HDR        = 5'd4,
    SLOT_BUS        = 5'd5,
    SLOT_IO         = 5'd6,
    SLOT_MEM        = 5'd7,
    SLOT_PREF       = 5'd8,
    SLOT_PREF_BASE  = 5'd9,
    SLOT_PREF_LIM   = 5'd10,
    SLOT_IO_UPPER   = 5'd11,
    SLOT_CAP_PTR    = 5'd12,
    SLOT_INTR       = 5'd13,
    SLOT_PM_CAP     = 5'd14,
    SLOT_PMCSR      = 5'd15,
    SLOT_EXP_CAP    = 5'd16,
    SLOT_DEV_CAP    = 5'd17,
    SLOT_DEV_CTL    = 5'd18,
    SLOT_LINK_CAP   = 5'd19,
    SLOT_LINK_CTL   = 5'd20,
    SLOT_SLOT_CAP   = 5'd21,
    SLOT_LINK_CAP2  = 5'd22,
    SLOT_LINK_CTL2  = 5'd23,
    SLOT_VSEC_HDR   = 5'd24,
    SLOT_VSEC_ID    = 5'd25,
    SLOT_CNT_MALF   = 5'd28,
    SLOT_CNT_UR     = 5'd29,
    SLOT_CNT_DROP   = 5'd30,
    SLOT_CNT_FLUSH  = 5'd31
  } cfg_slot_e;

  // ---------------------------------------------------------------------------
  // Offset decode
  // ---------------------------------------------------------------------------
  function automatic cfg_slot_e cfg_slot(input logic [9:0] reg_num);
    case ({reg_num, 2'b00})
      12'h000: return SLOT_ID;
      12'h004: return SLOT_CMD;
      12'h008: return SLOT_CLASS;
      12'h00C: return SLOT_HDR;
      12'h018: return SLOT_BUS;
      12'h01C: return SLOT_IO;
      12'h020: return SLOT_MEM;
      12'h024: return SLOT_PREF;
      12'h028: return SLOT_PREF_BASE;
      12'h02C: return SLOT_PREF_LIM;
      12'h030: return SLOT_IO_UPPER;
      12'h034: return SLOT_CAP_PTR;
      12'h03C: return SLOT_INTR;
      12'h040: return SLOT_PM_CAP;
      12'h044: return SLOT_PMCSR;
      12'h050: return SLOT_EXP_CAP;
      12'h054: return SLOT_DEV_CAP;
      12'h058: return SLOT_DEV_CTL;
      12'h05C: return SLOT_LINK_CAP;
      12'h060: return SLOT_LINK_CTL;
      12'h064: return SLOT_SLOT_CAP;
      12'h07C: return SLOT_LINK_CAP2;
      12'h080: return SLOT_LINK_CTL2;
      12'h100: return SLOT_VSEC_HDR;
      12'h104: return SLOT_VSEC_ID;
      12'h108: return SLOT_CNT_MALF;
      12'h10C: return SLOT_CNT_UR;
      12'h110: return SLOT_CNT_DROP;
      12'h114: return SLOT_CNT_FLUSH;
      default: return SLOT_NONE;
    endcase
  endfunction

endpackage
