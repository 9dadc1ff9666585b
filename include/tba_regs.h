#ifndef TBA_REGS_H
#define TBA_REGS_H

/* Register map of the Touba-LPHY downlink block, both builds: byte offsets
 * on the AXI4-Lite port and field positions. Every register is 32 bits wide.
 * The DMA build (tba_top) has the descriptor ring registers at 0x100 to
 * 0x13F, the fronthaul build (tba_fh_top) the fronthaul page at 0x100 to
 * 0x17F. ID bits [7:0] tell the two apart. */

#define TBA_BLOCK_ID                  0x54424131u
#define TBA_BLOCK_ID_FH               0x54424146u
#define TBA_ID_INGRESS_MASK           0x000000FFu
#define TBA_ID_INGRESS_DMA            0x31u
#define TBA_ID_INGRESS_FH             0x46u
#define TBA_BLOCK_VERSION             0x00010001u

/* GLOBAL REGISTERS */
#define TBA_REG_ID                    0x000u
#define TBA_REG_VERSION               0x004u
#define TBA_REG_CTRL                  0x008u
#define TBA_REG_STATUS                0x00Cu
#define TBA_REG_IRQ_STATUS            0x010u
#define TBA_REG_IRQ_ENABLE            0x014u
#define TBA_REG_ADVANCE               0x018u
#define TBA_REG_DESC_LEAD             0x01Cu
#define TBA_REG_SFN_INIT              0x020u
#define TBA_REG_TIME                  0x024u
#define TBA_REG_FRAME_STATUS          0x028u

/* SHADOWED REGISTERS, applied at the frame boundary after a commit */
#define TBA_REG_TDD_PATTERN           0x040u
#define TBA_REG_DWPTS_NORM            0x044u
#define TBA_REG_DWPTS_EXT             0x048u
#define TBA_REG_CFR_CTRL              0x04Cu
#define TBA_REG_CFR_THRESH0           0x050u
#define TBA_REG_CFR_THRESH1           0x054u
#define TBA_REG_CFR_PULSE_LEN         0x058u
#define TBA_REG_METER_CTRL            0x05Cu
#define TBA_REG_ANT_DELAY             0x060u
#define TBA_REG_CLIP_LEVEL            0x064u

/* Per carrier c (0 or 1) */
#define TBA_REG_CAR_BASE              0x080u
#define TBA_REG_CAR_STRIDE            0x040u
#define TBA_CAR_CTRL                  0x000u
#define TBA_CAR_CP_MASK               0x004u
#define TBA_CAR_FFT_SHIFT             0x008u
#define TBA_CAR_WIN_LEN               0x00Cu
#define TBA_CAR_NCO_FREQ              0x010u
#define TBA_CAR_GAIN0                 0x014u
#define TBA_REG_CAR(c, off)           (TBA_REG_CAR_BASE + (c) * TBA_REG_CAR_STRIDE + (off))
#define TBA_REG_CAR_GAIN(c, a)        TBA_REG_CAR((c), TBA_CAR_GAIN0 + 4u * (a))

/* Window table of carrier c, tap i (0 to 63), and pulse table, tap i (0 to 63) */
#define TBA_REG_WIN_BASE              0x400u
#define TBA_REG_WIN_STRIDE            0x100u
#define TBA_REG_WIN(c, i)             (TBA_REG_WIN_BASE + (c) * TBA_REG_WIN_STRIDE + 4u * (i))
#define TBA_REG_PULSE_BASE            0x600u
#define TBA_REG_PULSE(i)              (TBA_REG_PULSE_BASE + 4u * (i))
#define TBA_WIN_TAPS                  64u
#define TBA_PULSE_TAPS                64u

/* DESCRIPTOR RINGS, immediate (DMA build) */
#define TBA_REG_RING_BASE             0x100u
#define TBA_REG_RING_STRIDE           0x020u
#define TBA_RING_BASE_LO              0x000u
#define TBA_RING_BASE_HI              0x004u
#define TBA_RING_SIZE                 0x008u
#define TBA_RING_HEAD                 0x00Cu
#define TBA_RING_TAIL                 0x010u
#define TBA_RING_CTRL                 0x014u
#define TBA_RING_STATUS               0x018u
#define TBA_REG_RING(c, off)          (TBA_REG_RING_BASE + (c) * TBA_REG_RING_STRIDE + (off))

/* FRONTHAUL PAGE, immediate (fronthaul build) */
#define TBA_REG_FH_CTRL               0x100u
#define TBA_REG_FH_MAC_LO             0x104u
#define TBA_REG_FH_MAC_HI             0x108u
#define TBA_REG_FH_VLAN               0x10Cu
#define TBA_REG_FH_COMP               0x110u
#define TBA_REG_FH_EAXC_MASK          0x114u
#define TBA_REG_FH_STATUS             0x118u
#define TBA_REG_FH_EAXC_BASE          0x120u
#define TBA_REG_FH_EAXC(s)            (TBA_REG_FH_EAXC_BASE + 4u * (s))
#define TBA_REG_FH_CNT_BASE           0x140u
#define TBA_REG_FH_CNT(k)             (TBA_REG_FH_CNT_BASE + 4u * (k))

/* EVENT COUNTERS, one per event bit */
#define TBA_REG_CNT_BASE              0x180u
#define TBA_REG_CNT(e)                (TBA_REG_CNT_BASE + 4u * (e))

/* METERS of antenna a (0 to 3) */
#define TBA_REG_METER_BASE            0x200u
#define TBA_REG_METER_STRIDE          0x010u
#define TBA_METER_POWER_LO            0x000u
#define TBA_METER_POWER_HI            0x004u
#define TBA_METER_PEAK                0x008u
#define TBA_METER_CLIP                0x00Cu
#define TBA_REG_METER(a, off)         (TBA_REG_METER_BASE + (a) * TBA_REG_METER_STRIDE + (off))

/* FIELDS: _SHIFT is the lowest bit, _MASK the field in place */
#define TBA_CTRL_COMMIT_REQ_SHIFT     0u
#define TBA_CTRL_COMMIT_REQ_MASK      0x00000001u
#define TBA_CTRL_RELOCK_SHIFT         1u
#define TBA_CTRL_RELOCK_MASK          0x00000002u

#define TBA_STATUS_LOCKED_SHIFT       0u
#define TBA_STATUS_LOCKED_MASK        0x00000001u
#define TBA_STATUS_COMMIT_PEND_SHIFT  1u
#define TBA_STATUS_COMMIT_PEND_MASK   0x00000002u
#define TBA_STATUS_FLUSH_BUSY_SHIFT   2u
#define TBA_STATUS_FLUSH_BUSY_MASK    0x00000004u

/* Event bits: interrupt status bits 0 to 12 and counter index */
#define TBA_EVT_MISSING_DESC          0u
#define TBA_EVT_LATE_DESC             1u
#define TBA_EVT_INVALID_DESC          2u
#define TBA_EVT_GRID_LATE             3u
#define TBA_EVT_BUS_ERR               4u
#define TBA_EVT_LATE_SYM              5u
#define TBA_EVT_PULSE_ERR             6u
#define TBA_EVT_CFR_SKIP              7u
#define TBA_EVT_SAT_FFT               8u
#define TBA_EVT_SAT_DUC               9u
#define TBA_EVT_SAT_MIX               10u
#define TBA_EVT_SAT_CFR               11u
#define TBA_EVT_SAT_DAC               12u
#define TBA_N_EVT                     13u

#define TBA_IRQ_COMMIT                13u
#define TBA_IRQ_LOCKED                14u
#define TBA_IRQ_RING0_IDLE            15u
#define TBA_IRQ_RING1_IDLE            16u
#define TBA_IRQ_FH_MISSING            15u
#define TBA_IRQ_FH_OVERFLOW           16u
#define TBA_IRQ_MASK                  0x0001FFFFu

#define TBA_ADVANCE_MASK              0x007FFFFFu
#define TBA_ADVANCE_MAX               4849123u
#define TBA_DESC_LEAD_MASK            0x0001FFFFu
#define TBA_DESC_LEAD_DEFAULT         16384u
#define TBA_SFN_INIT_MASK             0x000003FFu
#define TBA_FRAME_STATUS_SFN_SHIFT    0u
#define TBA_FRAME_STATUS_SFN_MASK     0x000003FFu
#define TBA_FRAME_STATUS_SF_SHIFT     10u
#define TBA_FRAME_STATUS_SF_MASK      0x00003C00u

#define TBA_TDD_SHIFT(sf)             (2u * (sf))
#define TBA_TDD_MASK(sf)              (0x3u << TBA_TDD_SHIFT(sf))
#define TBA_TDD_DL                    0u
#define TBA_TDD_SPECIAL               1u
#define TBA_TDD_UL                    2u
#define TBA_DWPTS_MASK                0x00007FFFu
#define TBA_CFR_CTRL_BYPASS_SHIFT(k)  (k)
#define TBA_CFR_CTRL_BYPASS_MASK(k)   (0x1u << (k))
#define TBA_CFR_THRESH_MASK           0x0000FFFFu
#define TBA_CFR_PULSE_LEN_MASK        0x0000007Fu
#define TBA_METER_CTRL_LOG2_MASK      0x0000001Fu
#define TBA_ANT_DELAY_SHIFT(a)        (8u * (a))
#define TBA_ANT_DELAY_MASK(a)         (0x3Fu << TBA_ANT_DELAY_SHIFT(a))
#define TBA_CLIP_LEVEL_MASK           0x0000FFFFu

#define TBA_CAR_CTRL_EN_SHIFT         0u
#define TBA_CAR_CTRL_EN_MASK          0x00000001u
#define TBA_CAR_CTRL_N_RB_SHIFT       8u
#define TBA_CAR_CTRL_N_RB_MASK        0x00007F00u
#define TBA_CAR_CP_MASK_MASK          0x000003FFu
#define TBA_CAR_FFT_SHIFT_MASK        0x000007FFu
#define TBA_CAR_FFT_SHIFT_DEFAULT     0x000002ADu
#define TBA_CAR_WIN_LEN_MASK          0x0000007Fu
#define TBA_CAR_GAIN_MASK             0x0000FFFFu
#define TBA_WIN_COEF_MASK             0x0000FFFFu

#define TBA_RING_BASE_LO_MASK         0xFFFFFFC0u
#define TBA_RING_BASE_HI_MASK         0x000000FFu
#define TBA_RING_SIZE_MASK            0x000007FFu
#define TBA_RING_IDX_MASK             0x000003FFu
#define TBA_RING_CTRL_EN_SHIFT        0u
#define TBA_RING_CTRL_EN_MASK         0x00000001u
#define TBA_RING_CTRL_ABORT_SHIFT     1u
#define TBA_RING_CTRL_ABORT_MASK      0x00000002u
#define TBA_RING_STATUS_STATE_MASK    0x00000003u
#define TBA_RING_STATE_IDLE           0u
#define TBA_RING_STATE_RUNNING        1u
#define TBA_RING_STATE_ABORTING       2u

#define TBA_FH_CTRL_EN_SHIFT          0u
#define TBA_FH_CTRL_EN_MASK           0x00000001u
#define TBA_FH_CTRL_MAC_CHECK_SHIFT   1u
#define TBA_FH_CTRL_MAC_CHECK_MASK    0x00000002u
#define TBA_FH_CTRL_VLAN_CHECK_SHIFT  2u
#define TBA_FH_CTRL_VLAN_CHECK_MASK   0x00000004u
#define TBA_FH_MAC_HI_MASK            0x0000FFFFu
#define TBA_FH_VLAN_MASK              0x00000FFFu
#define TBA_FH_COMP_METH_SHIFT        0u
#define TBA_FH_COMP_METH_MASK         0x0000000Fu
#define TBA_FH_COMP_WIDTH_SHIFT       4u
#define TBA_FH_COMP_WIDTH_MASK        0x000000F0u
#define TBA_FH_COMP_HDR_SHIFT         8u
#define TBA_FH_COMP_HDR_MASK          0x00000100u
#define TBA_FH_COMP_RESET             0x00000100u
#define TBA_FH_COMP_METH_NONE         0u
#define TBA_FH_COMP_METH_BFP          1u
#define TBA_FH_COMP_WIDTH_16          0u
#define TBA_FH_COMP_WIDTH_BFP         9u
#define TBA_FH_EAXC_MASK_RESET        0x0000FFFFu
#define TBA_FH_EAXC_ID_MASK           0x0000FFFFu
#define TBA_FH_EAXC_VALID_SHIFT       16u
#define TBA_FH_EAXC_VALID_MASK        0x00010000u
#define TBA_FH_STATUS_RUNNING_MASK    0x00000001u

/* Fronthaul counter index k */
#define TBA_FH_CNT_RECEIVED           0u
#define TBA_FH_CNT_ON_TIME            1u
#define TBA_FH_CNT_EARLY              2u
#define TBA_FH_CNT_LATE               3u
#define TBA_FH_CNT_NOT_TX             4u
#define TBA_FH_CNT_CORRUPT            5u
#define TBA_FH_CNT_FILTERED           6u
#define TBA_FH_CNT_UNKNOWN            7u
#define TBA_FH_CNT_UNSUPPORTED        8u
#define TBA_FH_CNT_FORMAT             9u
#define TBA_FH_CNT_SEQUENCE           10u
#define TBA_FH_CNT_DUPLICATE          11u
#define TBA_FH_CNT_MISSING            12u
#define TBA_FH_CNT_OVERFLOW           13u
#define TBA_FH_N_CNT                  14u

#define TBA_CNT_CLEAR                 0x00000001u
#define TBA_METER_CLEAR               0x00000001u

#endif
