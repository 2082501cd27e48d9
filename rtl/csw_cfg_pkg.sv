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
  localparam int NUM_SLOTS  = 1 << CFG_SLOT_W;

  typedef enum logic [CFG_SLOT_W-1:0] {
    SLOT_NONE       = 5'd0,
    SLOT_CAP_PTR    = 5'd1,
    SLOT_LINK_CTL   = 5'd2,
    SLOT_CLASS      = 5'd3,
    SLOT_EXP_CAP    = 5'd4,
    SLOT_ID         = 5'd5,
    SLOT_LINK_CAP   = 5'd6,
    SLOT_VSEC_ID    = 5'd7,
    SLOT_PREF_LIM   = 5'd8,
    SLOT_IO_UPPER   = 5'd9,
    SLOT_BUS        = 5'd10,
    SLOT_PREF_BASE  = 5'd11,
    SLOT_MEM        = 5'd12,
    SLOT_CMD        = 5'd13,
    SLOT_PREF       = 5'd14,
    SLOT_IO         = 5'd15,
    SLOT_SLOT_CAP   = 5'd16,
    SLOT_DEV_CAP    = 5'd19,
    SLOT_PMCSR      = 5'd20,
    SLOT_VSEC_HDR   = 5'd21,
    SLOT_LINK_CTL2  = 5'd22,
    SLOT_LINK_CAP2  = 5'd23,
    SLOT_INTR       = 5'd24,
    SLOT_HDR        = 5'd25,
    SLOT_DEV_CTL    = 5'd26,
    SLOT_PM_CAP     = 5'd27,
    SLOT_CNT_DROP   = 5'd28,
    SLOT_CNT_FLUSH  = 5'd29,
    SLOT_CNT_MALF   = 5'd30,
    SLOT_CNT_UR     = 5'd31
  } cfg_slot_e;

  // Slots holding a writable or status bit
  function automatic bit slot_writable(input cfg_slot_e slot);
    case (slot)
      SLOT_CMD, SLOT_HDR, SLOT_BUS, SLOT_IO, SLOT_MEM, SLOT_PREF, SLOT_PREF_BASE,
      SLOT_PREF_LIM, SLOT_IO_UPPER, SLOT_INTR, SLOT_PMCSR, SLOT_DEV_CTL,
      SLOT_LINK_CTL, SLOT_LINK_CTL2: return 1'b1;
      default:                       return 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Offset decode
  // ---------------------------------------------------------------------------
  // Header and capabilities lie in dwords 00h to 3Fh, the VSEC in 40h to 47h
  function automatic cfg_slot_e cfg_slot(input logic [9:0] reg_num);
    if (reg_num[9:6] == 4'h0) begin
      case ({reg_num[5:0], 2'b00})
        8'h00:   return SLOT_ID;
        8'h04:   return SLOT_CMD;
        8'h08:   return SLOT_CLASS;
        8'h0C:   return SLOT_HDR;
        8'h18:   return SLOT_BUS;
        8'h1C:   return SLOT_IO;
        8'h20:   return SLOT_MEM;
        8'h24:   return SLOT_PREF;
        8'h28:   return SLOT_PREF_BASE;
        8'h2C:   return SLOT_PREF_LIM;
        8'h30:   return SLOT_IO_UPPER;
        8'h34:   return SLOT_CAP_PTR;
        8'h3C:   return SLOT_INTR;
        8'h40:   return SLOT_PM_CAP;
        8'h44:   return SLOT_PMCSR;
        8'h50:   return SLOT_EXP_CAP;
        8'h54:   return SLOT_DEV_CAP;
        8'h58:   return SLOT_DEV_CTL;
        8'h5C:   return SLOT_LINK_CAP;
        8'h60:   return SLOT_LINK_CTL;
        8'h64:   return SLOT_SLOT_CAP;
        8'h7C:   return SLOT_LINK_CAP2;
        8'h80:   return SLOT_LINK_CTL2;
        default: return SLOT_NONE;
      endcase
    end else if (reg_num[9:3] == 7'h08) begin
      case ({reg_num[2:0], 2'b00})
        5'h00:   return SLOT_VSEC_HDR;
        5'h04:   return SLOT_VSEC_ID;
        5'h08:   return SLOT_CNT_MALF;
        5'h0C:   return SLOT_CNT_UR;
        5'h10:   return SLOT_CNT_DROP;
        5'h14:   return SLOT_CNT_FLUSH;
        default: return SLOT_NONE;
      endcase
    end
    return SLOT_NONE;
  endfunction

endpackage
