#ifndef TBA_RX_REGS_H
#define TBA_RX_REGS_H

/* Register map of the Touba-LPHY receive block: byte offsets on the AXI4-Lite
 * port and field positions. Every register is 32 bits wide. */

#define TBA_RX_BLOCK_ID                   0x54425258u
#define TBA_RX_BLOCK_VERSION              0x00010001u

/* GLOBAL REGISTERS */
#define TBA_RX_REG_ID                     0x000u
#define TBA_RX_REG_VERSION                0x004u
#define TBA_RX_REG_CTRL                   0x008u
#define TBA_RX_REG_STATUS                 0x00Cu
#define TBA_RX_REG_IRQ_STATUS             0x010u
#define TBA_RX_REG_IRQ_ENABLE             0x014u
#define TBA_RX_REG_ADVANCE                0x018u
#define TBA_RX_REG_SFN_INIT               0x01Cu
#define TBA_RX_REG_FRAME_STATUS           0x020u
#define TBA_RX_REG_POOL_STATUS            0x024u

/* SHADOWED REGISTERS, applied at the uplink frame start after a commit */
#define TBA_RX_REG_TDD_PATTERN            0x040u
#define TBA_RX_REG_UPPTS                  0x044u
#define TBA_RX_REG_METER_CTRL             0x048u
#define TBA_RX_REG_CLIP_LEVEL             0x04Cu

/* Per carrier c (0 or 1), shadowed */
#define TBA_RX_REG_CAR_BASE               0x080u
#define TBA_RX_REG_CAR_STRIDE             0x040u
#define TBA_RX_CAR_CTRL                   0x000u
#define TBA_RX_CAR_CP_MASK                0x004u
#define TBA_RX_CAR_FFT_SHIFT              0x008u
#define TBA_RX_CAR_FFT_ADV                0x00Cu
#define TBA_RX_CAR_NCO_FREQ               0x010u
#define TBA_RX_CAR_GAIN0                  0x014u
#define TBA_RX_CAR_PRACH_CTRL             0x024u
#define TBA_RX_CAR_PRACH_NCO              0x028u
#define TBA_RX_CAR_PRACH_SHIFT            0x02Cu
#define TBA_RX_REG_CAR(c, off)            (TBA_RX_REG_CAR_BASE + (c) * TBA_RX_REG_CAR_STRIDE + (off))
#define TBA_RX_REG_CAR_GAIN(c, a)         TBA_RX_REG_CAR((c), TBA_RX_CAR_GAIN0 + 4u * (a))

/* SLOT RINGS r = 2 kind + c (0, 1 symbols, 2, 3 PRACH), immediate */
#define TBA_RX_REG_RING_BASE              0x100u
#define TBA_RX_REG_RING_STRIDE            0x040u
#define TBA_RX_RING_BASE_LO               0x000u
#define TBA_RX_RING_BASE_HI               0x004u
#define TBA_RX_RING_SLOTS                 0x008u
#define TBA_RX_RING_SLOT_STRIDE           0x00Cu
#define TBA_RX_RING_BLOCK_STRIDE          0x010u
#define TBA_RX_RING_PROD                  0x014u
#define TBA_RX_RING_CONS                  0x018u
#define TBA_RX_RING_CTRL                  0x01Cu
#define TBA_RX_RING_STATUS                0x020u
#define TBA_RX_RING_ERR_SLOT              0x024u
#define TBA_RX_RING_SEQ                   0x028u
#define TBA_RX_REG_RING(r, off)           (TBA_RX_REG_RING_BASE + (r) * TBA_RX_REG_RING_STRIDE + (off))
#define TBA_RX_N_RING                     4u

/* EVENT COUNTERS, one per event bit */
#define TBA_RX_REG_CNT_BASE               0x200u
#define TBA_RX_REG_CNT(e)                 (TBA_RX_REG_CNT_BASE + 4u * (e))

/* METERS of antenna a (0 to 3) */
#define TBA_RX_REG_METER_BASE             0x280u
#define TBA_RX_REG_METER_STRIDE           0x010u
#define TBA_RX_METER_POWER_LO             0x000u
#define TBA_RX_METER_POWER_HI             0x004u
#define TBA_RX_METER_PEAK                 0x008u
#define TBA_RX_METER_CLIP                 0x00Cu
#define TBA_RX_REG_METER(a, off)          (TBA_RX_REG_METER_BASE + (a) * TBA_RX_REG_METER_STRIDE + (off))

/* FIELDS: _SHIFT is the lowest bit, _MASK the field in place */
#define TBA_RX_CTRL_COMMIT_REQ_SHIFT      0u
#define TBA_RX_CTRL_COMMIT_REQ_MASK       0x00000001u
#define TBA_RX_CTRL_RELOCK_SHIFT          1u
#define TBA_RX_CTRL_RELOCK_MASK           0x00000002u

#define TBA_RX_STATUS_LOCKED_SHIFT        0u
#define TBA_RX_STATUS_LOCKED_MASK         0x00000001u
#define TBA_RX_STATUS_COMMIT_PEND_SHIFT   1u
#define TBA_RX_STATUS_COMMIT_PEND_MASK    0x00000002u
#define TBA_RX_STATUS_FLUSH_BUSY_SHIFT    2u
#define TBA_RX_STATUS_FLUSH_BUSY_MASK     0x00000004u

/* Event bits: interrupt status bits 0 to 10 and counter index */
#define TBA_RX_EVT_PULSE_ERR              0u
#define TBA_RX_EVT_CADENCE                1u
#define TBA_RX_EVT_SAT_DDC                2u
#define TBA_RX_EVT_SAT_PRACH              3u
#define TBA_RX_EVT_SAT_FFT                4u
#define TBA_RX_EVT_SAT_PACK               5u
#define TBA_RX_EVT_OVERRUN                6u
#define TBA_RX_EVT_RING_FULL              7u
#define TBA_RX_EVT_SLOT_SIZE              8u
#define TBA_RX_EVT_BUS_ERR                9u
#define TBA_RX_EVT_PRACH_SKIP             10u
#define TBA_RX_N_EVT                      11u

#define TBA_RX_IRQ_SF_DONE0               11u
#define TBA_RX_IRQ_SF_DONE1               12u
#define TBA_RX_IRQ_PRACH                  13u
#define TBA_RX_IRQ_COMMIT                 14u
#define TBA_RX_IRQ_LOCKED                 15u
#define TBA_RX_IRQ_MASK                   0x0000FFFFu

#define TBA_RX_ADVANCE_MASK               0x007FFFFFu
#define TBA_RX_ADVANCE_MAX                4907008u
#define TBA_RX_SFN_INIT_MASK              0x000003FFu
#define TBA_RX_FRAME_STATUS_SFN_SHIFT     0u
#define TBA_RX_FRAME_STATUS_SFN_MASK      0x000003FFu
#define TBA_RX_FRAME_STATUS_SF_SHIFT      10u
#define TBA_RX_FRAME_STATUS_SF_MASK       0x00003C00u
#define TBA_RX_POOL_STATUS_FREE_SHIFT     0u
#define TBA_RX_POOL_STATUS_FREE_MASK      0x000000FFu
#define TBA_RX_POOL_STATUS_MIN_SHIFT      16u
#define TBA_RX_POOL_STATUS_MIN_MASK       0x00FF0000u

#define TBA_RX_TDD_SHIFT(sf)              (2u * (sf))
#define TBA_RX_TDD_MASK(sf)               (0x3u << TBA_RX_TDD_SHIFT(sf))
#define TBA_RX_TDD_DL                     0u
#define TBA_RX_TDD_SPECIAL                1u
#define TBA_RX_TDD_UL                     2u
#define TBA_RX_TDD_FDD                    0x000AAAAAu
#define TBA_RX_UPPTS_MASK                 0x00000003u
#define TBA_RX_UPPTS_MAX                  2u
#define TBA_RX_METER_CTRL_LOG2_MASK       0x0000001Fu
#define TBA_RX_CLIP_LEVEL_MASK            0x0000FFFFu

#define TBA_RX_CAR_CTRL_EN_SHIFT          0u
#define TBA_RX_CAR_CTRL_EN_MASK           0x00000001u
#define TBA_RX_CAR_CTRL_N_RB_SHIFT        8u
#define TBA_RX_CAR_CTRL_N_RB_MASK         0x00007F00u
#define TBA_RX_CAR_CTRL_COMP_SHIFT        16u
#define TBA_RX_CAR_CTRL_COMP_MASK         0x00010000u
#define TBA_RX_CAR_N_RB_MIN               6u
#define TBA_RX_CAR_N_RB_MAX               100u
#define TBA_RX_CAR_CP_MASK_MASK           0x000003FFu
#define TBA_RX_CAR_FFT_SHIFT_MASK         0x000007FFu
#define TBA_RX_CAR_FFT_SHIFT_DEFAULT      0x00000352u
#define TBA_RX_CAR_FFT_ADV_MASK           0x0000007Fu
#define TBA_RX_CAR_GAIN_MASK              0x0000FFFFu
#define TBA_RX_CAR_GAIN_ONE               0x00008000u
#define TBA_RX_PRACH_CTRL_EN_SHIFT        0u
#define TBA_RX_PRACH_CTRL_EN_MASK         0x00000001u
#define TBA_RX_PRACH_CTRL_FORMAT_SHIFT    1u
#define TBA_RX_PRACH_CTRL_FORMAT_MASK     0x0000000Eu
#define TBA_RX_PRACH_CTRL_EVEN_SHIFT      4u
#define TBA_RX_PRACH_CTRL_EVEN_MASK       0x00000010u
#define TBA_RX_PRACH_CTRL_SF_SHIFT        16u
#define TBA_RX_PRACH_CTRL_SF_MASK         0x03FF0000u
#define TBA_RX_PRACH_SHIFT_MASK           0x000007FFu

#define TBA_RX_RING_BASE_LO_MASK          0xFFFFFFC0u
#define TBA_RX_RING_BASE_HI_MASK          0x000000FFu
#define TBA_RX_RING_SLOTS_MASK            0x000007FFu
#define TBA_RX_RING_SLOTS_MIN             2u
#define TBA_RX_RING_SLOTS_MAX             1024u
#define TBA_RX_RING_STRIDE_MASK           0x000FFFC0u
#define TBA_RX_RING_IDX_MASK              0x000003FFu
#define TBA_RX_RING_CTRL_RUN_SHIFT        0u
#define TBA_RX_RING_CTRL_RUN_MASK         0x00000001u
#define TBA_RX_RING_CTRL_CLEAR_SHIFT      1u
#define TBA_RX_RING_CTRL_CLEAR_MASK       0x00000002u
#define TBA_RX_RING_STATUS_STATE_MASK     0x00000003u
#define TBA_RX_RING_STATE_STOPPED         0u
#define TBA_RX_RING_STATE_RUNNING         1u
#define TBA_RX_RING_STATE_STOPPING        2u
#define TBA_RX_RING_STATE_ERROR           3u

#define TBA_RX_CNT_CLEAR                  0x00000001u
#define TBA_RX_METER_CLEAR                0x00000001u

#endif
