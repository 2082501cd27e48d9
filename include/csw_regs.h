// =============================================================================
// csw_regs.h : configuration registers of the five bridges
// =============================================================================

#ifndef CSW_REGS_H
#define CSW_REGS_H

// =============================================================================
// Bridges on the internal bus
// =============================================================================
// Bridge 0 is device 0, function 0 on the bus it captures from Type 0 writes.
// Bridge k (port k, 1 to 4) is device k-1, function 0 on the internal bus,
// which is the secondary bus of bridge 0.
#define CSW_NUM_BRIDGES                 5u
#define CSW_UP_DEV                      0u
#define CSW_UP_FUNC                     0u
#define CSW_DN1_DEV                     0u
#define CSW_DN2_DEV                     1u
#define CSW_DN3_DEV                     2u
#define CSW_DN4_DEV                     3u
#define CSW_DN_FUNC                     0u
#define CSW_DN_DEV(port)                ((port) - 1u)
#define CSW_CFG_SPACE_SIZE              0x1000u

// Identity, build defaults
#define CSW_VENDOR_ID_RESET             0x0000u
#define CSW_UP_DEVICE_ID_RESET          0x0001u
#define CSW_DN_DEVICE_ID_RESET          0x0002u

// Maximum link speed encodings
#define CSW_SPEED_16GT                  0x4u
#define CSW_SPEED_32GT                  0x5u
#define CSW_UP_MAX_SPEED                CSW_SPEED_32GT
#define CSW_DN_MAX_SPEED                CSW_SPEED_16GT
#define CSW_MAX_WIDTH                   4u

// =============================================================================
// Type 1 header
// =============================================================================

// Vendor ID, Device ID
#define CSW_ID                          0x000u
#define CSW_ID_VENDOR_MASK              0x0000FFFFu
#define CSW_ID_VENDOR_SHIFT             0u
#define CSW_ID_DEVICE_MASK              0xFFFF0000u
#define CSW_ID_DEVICE_SHIFT             16u

// Command, Status
#define CSW_CMD                         0x004u
#define CSW_CMD_IO_EN                   0x00000001u
#define CSW_CMD_MEM_EN                  0x00000002u
#define CSW_CMD_BUS_MASTER              0x00000004u
#define CSW_CMD_PARITY_RESP             0x00000040u
#define CSW_CMD_SERR_EN                 0x00000100u
#define CSW_CMD_INTX_DISABLE            0x00000400u
#define CSW_STATUS_INTX                 0x00080000u
#define CSW_STATUS_CAP_LIST             0x00100000u
#define CSW_STATUS_MASTER_PARITY        0x01000000u
#define CSW_STATUS_SIGNALED_SERR        0x40000000u
#define CSW_STATUS_DETECTED_PARITY      0x80000000u
// Interrupt Disable, Interrupt Status and Interrupt Line exist only on the
// downstream bridges of a build with hot-plug and INTx (Interrupt Pin 01h)
#define CSW_CMD_RW_MASK                 0x00000147u
#define CSW_CMD_INT_RW_MASK             0x00000547u
#define CSW_CMD_W1C_MASK                0xC1000000u
#define CSW_CMD_RESET                   0x00100000u

// Revision ID, Class Code
#define CSW_CLASS                       0x008u
#define CSW_CLASS_REVISION_MASK         0x000000FFu
#define CSW_CLASS_REVISION_SHIFT        0u
#define CSW_CLASS_CODE_MASK             0xFFFFFF00u
#define CSW_CLASS_CODE_SHIFT            8u
#define CSW_CLASS_RESET                 0x06040000u

// Cache Line Size, Latency Timer, Header Type, BIST
#define CSW_HDR                         0x00Cu
#define CSW_HDR_CACHE_LINE_MASK         0x000000FFu
#define CSW_HDR_CACHE_LINE_SHIFT        0u
#define CSW_HDR_TYPE_MASK               0x00FF0000u
#define CSW_HDR_TYPE_SHIFT              16u
#define CSW_HDR_RW_MASK                 0x000000FFu
#define CSW_HDR_RESET                   0x00010000u

// Base address registers, not implemented
#define CSW_BAR0                        0x010u
#define CSW_BAR1                        0x014u

// Bus numbers
#define CSW_BUS                         0x018u
#define CSW_BUS_PRIMARY_MASK            0x000000FFu
#define CSW_BUS_PRIMARY_SHIFT           0u
#define CSW_BUS_SECONDARY_MASK          0x0000FF00u
#define CSW_BUS_SECONDARY_SHIFT         8u
#define CSW_BUS_SUBORDINATE_MASK        0x00FF0000u
#define CSW_BUS_SUBORDINATE_SHIFT       16u
#define CSW_BUS_RW_MASK                 0x00FFFFFFu
#define CSW_BUS_RESET                   0x00000000u

// I/O Base, I/O Limit, Secondary Status
#define CSW_IO                          0x01Cu
#define CSW_IO_BASE_CAP_MASK            0x0000000Fu
#define CSW_IO_BASE_MASK                0x000000F0u
#define CSW_IO_BASE_SHIFT               4u
#define CSW_IO_LIMIT_CAP_MASK           0x00000F00u
#define CSW_IO_LIMIT_MASK               0x0000F000u
#define CSW_IO_LIMIT_SHIFT              12u
#define CSW_SEC_STATUS_MASTER_PARITY    0x01000000u
#define CSW_SEC_STATUS_RECEIVED_SERR    0x40000000u
#define CSW_SEC_STATUS_DETECTED_PARITY  0x80000000u
#define CSW_IO_RW_MASK                  0x0000F0F0u
#define CSW_IO_W1C_MASK                 0xC1000000u
#define CSW_IO_RESET                    0x00000101u

// Memory Base, Memory Limit, address bits 31:20
#define CSW_MEM                         0x020u
#define CSW_MEM_BASE_MASK               0x0000FFF0u
#define CSW_MEM_BASE_SHIFT              4u
#define CSW_MEM_LIMIT_MASK              0xFFF00000u
#define CSW_MEM_LIMIT_SHIFT             20u
#define CSW_MEM_RW_MASK                 0xFFF0FFF0u
#define CSW_MEM_RESET                   0x00000000u

// Prefetchable Base, Prefetchable Limit, address bits 31:20
#define CSW_PREF                        0x024u
#define CSW_PREF_BASE_CAP_MASK          0x0000000Fu
#define CSW_PREF_BASE_MASK              0x0000FFF0u
#define CSW_PREF_BASE_SHIFT             4u
#define CSW_PREF_LIMIT_CAP_MASK         0x000F0000u
#define CSW_PREF_LIMIT_MASK             0xFFF00000u
#define CSW_PREF_LIMIT_SHIFT            20u
#define CSW_PREF_RW_MASK                0xFFF0FFF0u
#define CSW_PREF_RESET                  0x00010001u

// Prefetchable upper 32 bits, address bits 63:32
#define CSW_PREF_BASE_UPPER             0x028u
#define CSW_PREF_LIMIT_UPPER            0x02Cu
#define CSW_PREF_UPPER_RW_MASK          0xFFFFFFFFu
#define CSW_PREF_UPPER_RESET            0x00000000u

// I/O upper 16 bits, address bits 31:16
#define CSW_IO_UPPER                    0x030u
#define CSW_IO_UPPER_BASE_MASK          0x0000FFFFu
#define CSW_IO_UPPER_BASE_SHIFT         0u
#define CSW_IO_UPPER_LIMIT_MASK         0xFFFF0000u
#define CSW_IO_UPPER_LIMIT_SHIFT        16u
#define CSW_IO_UPPER_RW_MASK            0xFFFFFFFFu
#define CSW_IO_UPPER_RESET              0x00000000u

// Capabilities Pointer
#define CSW_CAP_PTR                     0x034u
#define CSW_CAP_PTR_MASK                0x000000FFu
#define CSW_CAP_PTR_RESET               0x00000040u

// Expansion ROM base, not implemented
#define CSW_ROM                         0x038u

// Interrupt Line, Interrupt Pin, Bridge Control
#define CSW_INTR                        0x03Cu
#define CSW_INTR_LINE_MASK              0x000000FFu
#define CSW_INTR_LINE_SHIFT             0u
#define CSW_INTR_PIN_MASK               0x0000FF00u
#define CSW_INTR_PIN_SHIFT              8u
#define CSW_BC_PARITY_RESP              0x00010000u
#define CSW_BC_SERR_EN                  0x00020000u
#define CSW_BC_SEC_BUS_RESET            0x00400000u
#define CSW_INTR_RW_MASK                0x00430000u
#define CSW_INTR_INT_RW_MASK            0x004300FFu
#define CSW_INTR_RESET_INTX             0x00000100u
#define CSW_INTR_RESET_NO_INTX          0x00000000u

// =============================================================================
// PCI Power Management capability
// =============================================================================
#define CSW_PM_CAP                      0x040u
#define CSW_PM_CAP_ID_MASK              0x000000FFu
#define CSW_PM_CAP_NEXT_MASK            0x0000FF00u
#define CSW_PM_CAP_NEXT_SHIFT           8u
#define CSW_PM_CAP_PMC_MASK             0xFFFF0000u
#define CSW_PM_CAP_PMC_SHIFT            16u
#define CSW_PM_CAP_RESET                0x00035001u

#define CSW_PMCSR                       0x044u
#define CSW_PMCSR_STATE_MASK            0x00000003u
#define CSW_PMCSR_STATE_SHIFT           0u
#define CSW_PMCSR_STATE_D0              0x0u
#define CSW_PMCSR_STATE_D3HOT           0x3u
#define CSW_PMCSR_NO_SOFT_RESET         0x00000008u
#define CSW_PMCSR_RW_MASK               0x00000003u
#define CSW_PMCSR_RESET                 0x00000008u

// =============================================================================
// PCI Express capability
// =============================================================================
#define CSW_EXP_CAP                     0x050u
#define CSW_EXP_CAP_ID_MASK             0x000000FFu
#define CSW_EXP_CAP_NEXT_MASK           0x0000FF00u
#define CSW_EXP_CAP_NEXT_SHIFT          8u
#define CSW_EXP_CAP_VERSION_MASK        0x000F0000u
#define CSW_EXP_CAP_VERSION_SHIFT       16u
#define CSW_EXP_CAP_TYPE_MASK           0x00F00000u
#define CSW_EXP_CAP_TYPE_SHIFT          20u
#define CSW_EXP_CAP_TYPE_UPSTREAM       0x5u
#define CSW_EXP_CAP_TYPE_DOWNSTREAM     0x6u
#define CSW_EXP_CAP_SLOT                0x01000000u
#define CSW_EXP_CAP_UP_RESET            0x00520010u
#define CSW_EXP_CAP_DN_RESET            0x00620010u
#define CSW_EXP_CAP_DN_HOTPLUG_RESET    0x01620010u

// Device Capabilities
#define CSW_DEV_CAP                     0x054u
#define CSW_DEV_CAP_MPS_MASK            0x00000007u
#define CSW_DEV_CAP_MPS_SHIFT           0u
#define CSW_DEV_CAP_EXT_TAG             0x00000020u
#define CSW_DEV_CAP_ROLE_BASED_ERR      0x00008000u
#define CSW_DEV_CAP_PWR_VALUE_MASK      0x03FC0000u
#define CSW_DEV_CAP_PWR_VALUE_SHIFT     18u
#define CSW_DEV_CAP_PWR_SCALE_MASK      0x0C000000u
#define CSW_DEV_CAP_PWR_SCALE_SHIFT     26u
#define CSW_DEV_CAP_RESET               0x00008022u

// Device Control, Device Status
#define CSW_DEV_CTL                     0x058u
#define CSW_DEV_CTL_COR_REP_EN          0x00000001u
#define CSW_DEV_CTL_NONFATAL_REP_EN     0x00000002u
#define CSW_DEV_CTL_FATAL_REP_EN        0x00000004u
#define CSW_DEV_CTL_UR_REP_EN           0x00000008u
#define CSW_DEV_CTL_RELAXED_ORDER       0x00000010u
#define CSW_DEV_CTL_MPS_MASK            0x000000E0u
#define CSW_DEV_CTL_MPS_SHIFT           5u
#define CSW_DEV_CTL_EXT_TAG_EN          0x00000100u
#define CSW_DEV_CTL_NO_SNOOP            0x00000800u
#define CSW_DEV_CTL_MRRS_MASK           0x00007000u
#define CSW_DEV_CTL_MRRS_SHIFT          12u
#define CSW_DEV_STA_COR_DETECTED        0x00010000u
#define CSW_DEV_STA_NONFATAL_DETECTED   0x00020000u
#define CSW_DEV_STA_FATAL_DETECTED      0x00040000u
#define CSW_DEV_STA_UR_DETECTED         0x00080000u
#define CSW_DEV_CTL_RW_MASK             0x000079FFu
#define CSW_DEV_CTL_W1C_MASK            0x000F0000u
#define CSW_DEV_CTL_RESET               0x00002810u

// Max_Payload_Size and Max_Read_Request_Size encodings
#define CSW_SIZE_128                    0x0u
#define CSW_SIZE_256                    0x1u
#define CSW_SIZE_512                    0x2u

// Link Capabilities
#define CSW_LINK_CAP                    0x05Cu
#define CSW_LINK_CAP_SPEED_MASK         0x0000000Fu
#define CSW_LINK_CAP_SPEED_SHIFT        0u
#define CSW_LINK_CAP_WIDTH_MASK         0x000003F0u
#define CSW_LINK_CAP_WIDTH_SHIFT        4u
#define CSW_LINK_CAP_DLL_ACTIVE_REP     0x00100000u
#define CSW_LINK_CAP_PORT_MASK          0xFF000000u
#define CSW_LINK_CAP_PORT_SHIFT         24u
#define CSW_LINK_CAP_UP_RESET           0x00000045u
#define CSW_LINK_CAP_DN_RESET(port)     (((unsigned long)(port) << 24) | 0x00100044u)

// Link Control, Link Status
#define CSW_LINK_CTL                    0x060u
#define CSW_LINK_CTL_DISABLE            0x00000010u
#define CSW_LINK_CTL_RETRAIN            0x00000020u
#define CSW_LINK_CTL_COMMON_CLOCK       0x00000040u
#define CSW_LINK_CTL_EXT_SYNCH          0x00000080u
#define CSW_LINK_STA_SPEED_MASK         0x000F0000u
#define CSW_LINK_STA_SPEED_SHIFT        16u
#define CSW_LINK_STA_WIDTH_MASK         0x03F00000u
#define CSW_LINK_STA_WIDTH_SHIFT        20u
#define CSW_LINK_STA_DLL_ACTIVE         0x20000000u
#define CSW_LINK_CTL_UP_RW_MASK         0x000000C0u
#define CSW_LINK_CTL_DN_RW_MASK         0x000000D0u
#define CSW_LINK_CTL_RESET              0x00000000u

// Slot Capabilities, downstream bridges with hot-plug only
#define CSW_SLOT_CAP                    0x064u
#define CSW_SLOT_CAP_ATTN_BUTTON        0x00000001u
#define CSW_SLOT_CAP_POWER_CTL          0x00000002u
#define CSW_SLOT_CAP_MRL_SENSOR         0x00000004u
#define CSW_SLOT_CAP_ATTN_IND           0x00000008u
#define CSW_SLOT_CAP_POWER_IND          0x00000010u
#define CSW_SLOT_CAP_SURPRISE           0x00000020u
#define CSW_SLOT_CAP_HOTPLUG            0x00000040u
#define CSW_SLOT_CAP_PWR_VALUE_MASK     0x00007F80u
#define CSW_SLOT_CAP_PWR_VALUE_SHIFT    7u
#define CSW_SLOT_CAP_PWR_SCALE_MASK     0x00018000u
#define CSW_SLOT_CAP_PWR_SCALE_SHIFT    15u
#define CSW_SLOT_CAP_INTERLOCK          0x00020000u
#define CSW_SLOT_CAP_NO_CMD_COMPLETE    0x00040000u
#define CSW_SLOT_CAP_NUMBER_MASK        0xFFF80000u
#define CSW_SLOT_CAP_NUMBER_SHIFT       19u
#define CSW_SLOT_POWER_VALUE            0x19u
#define CSW_SLOT_POWER_SCALE            0x0u
#define CSW_SLOT_CAP_DN_RESET(port)     (((unsigned long)(port) << 19) | 0x00000CDFu)

// Slot Control, Slot Status, downstream bridges with hot-plug only
#define CSW_SLOT_CTL                    0x068u
#define CSW_SLOT_CTL_ATTN_BUTTON_EN     0x00000001u
#define CSW_SLOT_CTL_POWER_FAULT_EN     0x00000002u
#define CSW_SLOT_CTL_MRL_CHANGED_EN     0x00000004u
#define CSW_SLOT_CTL_PRESENCE_EN        0x00000008u
#define CSW_SLOT_CTL_CMD_COMPLETE_EN    0x00000010u
#define CSW_SLOT_CTL_HOTPLUG_INT_EN     0x00000020u
#define CSW_SLOT_CTL_ATTN_IND_MASK      0x000000C0u
#define CSW_SLOT_CTL_ATTN_IND_SHIFT     6u
#define CSW_SLOT_CTL_POWER_IND_MASK     0x00000300u
#define CSW_SLOT_CTL_POWER_IND_SHIFT    8u
#define CSW_SLOT_CTL_POWER_OFF          0x00000400u
#define CSW_SLOT_CTL_DLL_CHANGED_EN     0x00001000u
#define CSW_SLOT_CTL_AUTO_PWR_DISABLE   0x00002000u
#define CSW_SLOT_STA_ATTN_BUTTON        0x00010000u
#define CSW_SLOT_STA_POWER_FAULT        0x00020000u
#define CSW_SLOT_STA_MRL_CHANGED        0x00040000u
#define CSW_SLOT_STA_PRESENCE_CHANGED   0x00080000u
#define CSW_SLOT_STA_CMD_COMPLETE       0x00100000u
#define CSW_SLOT_STA_MRL_OPEN           0x00200000u
#define CSW_SLOT_STA_PRESENCE           0x00400000u
#define CSW_SLOT_STA_DLL_CHANGED        0x01000000u
#define CSW_SLOT_CTL_RW_MASK            0x000037FFu
#define CSW_SLOT_STA_W1C_MASK           0x011F0000u
#define CSW_SLOT_CTL_RESET              0x000001C0u

// Indicator Control encodings
#define CSW_IND_ON                      0x1u
#define CSW_IND_BLINK                   0x2u
#define CSW_IND_OFF                     0x3u

// Root registers, second-generation device registers, all reading zero
#define CSW_ROOT_CTL                    0x06Cu
#define CSW_ROOT_STA                    0x070u
#define CSW_DEV_CAP2                    0x074u
#define CSW_DEV_CTL2                    0x078u

// Link Capabilities 2
#define CSW_LINK_CAP2                   0x07Cu
#define CSW_LINK_CAP2_SPEEDS_MASK       0x000000FEu
#define CSW_LINK_CAP2_SPEEDS_SHIFT      1u
#define CSW_LINK_CAP2_UP_RESET          0x0000003Eu
#define CSW_LINK_CAP2_DN_RESET          0x0000001Eu

// Link Control 2, sticky over the core reset
#define CSW_LINK_CTL2                   0x080u
#define CSW_LINK_CTL2_TARGET_MASK       0x0000000Fu
#define CSW_LINK_CTL2_TARGET_SHIFT      0u
#define CSW_LINK_CTL2_COMPLIANCE        0x00000010u
#define CSW_LINK_CTL2_HW_SPEED_DISABLE  0x00000020u
#define CSW_LINK_CTL2_RW_MASK           0x0000003Fu
#define CSW_LINK_CTL2_UP_RESET          0x00000005u
#define CSW_LINK_CTL2_DN_RESET          0x00000004u

// Slot Capabilities 2, Slot Control 2 and Status 2, reading zero
#define CSW_SLOT_CAP2                   0x084u
#define CSW_SLOT_CTL2                   0x088u

// =============================================================================
// Vendor-Specific Extended Capability
// =============================================================================
#define CSW_VSEC_HDR                    0x100u
#define CSW_VSEC_HDR_ID_MASK            0x0000FFFFu
#define CSW_VSEC_HDR_VERSION_MASK       0x000F0000u
#define CSW_VSEC_HDR_VERSION_SHIFT      16u
#define CSW_VSEC_HDR_NEXT_MASK          0xFFF00000u
#define CSW_VSEC_HDR_NEXT_SHIFT         20u
#define CSW_VSEC_HDR_RESET              0x0001000Bu

#define CSW_VSEC_ID                     0x104u
#define CSW_VSEC_ID_ID_MASK             0x0000FFFFu
#define CSW_VSEC_ID_REV_MASK            0x000F0000u
#define CSW_VSEC_ID_REV_SHIFT           16u
#define CSW_VSEC_ID_LENGTH_MASK         0xFFF00000u
#define CSW_VSEC_ID_LENGTH_SHIFT        20u
#define CSW_VSEC_ID_RESET               0x01800001u

// Error counters: read only, sticky, saturating at 0xFFFF. The upstream
// bridge's flush counters read zero.
#define CSW_CNT_MALFORMED               0x108u
#define CSW_CNT_UNSUPPORTED             0x10Cu
#define CSW_CNT_FLUSH_DROP              0x110u
#define CSW_CNT_FLUSH_UR                0x114u
#define CSW_CNT_MASK                    0x0000FFFFu
#define CSW_CNT_MAX                     0xFFFFu
#define CSW_CNT_RESET                   0x00000000u

#endif  // CSW_REGS_H
