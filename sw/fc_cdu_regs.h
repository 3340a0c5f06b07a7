#ifndef FC_CDU_REGS_H
#define FC_CDU_REGS_H

/* global registers */
#define FC_CDU_ID                          0x000u
#define FC_CDU_ID_VALUE                    0x46430101u
#define FC_CDU_ID_BLOCK_SHIFT              16
#define FC_CDU_ID_BLOCK_MASK               0xffff0000u
#define FC_CDU_ID_MAJOR_SHIFT              8
#define FC_CDU_ID_MAJOR_MASK               0x0000ff00u
#define FC_CDU_ID_MINOR_SHIFT              0
#define FC_CDU_ID_MINOR_MASK               0x000000ffu

#define FC_CDU_BUILD                       0x004u
#define FC_CDU_BUILD_NUM_LINKS_SHIFT       0
#define FC_CDU_BUILD_NUM_LINKS_MASK        0x000000ffu
#define FC_CDU_BUILD_HIST_EN_SHIFT         8
#define FC_CDU_BUILD_HIST_EN_MASK          0x00000100u
#define FC_CDU_BUILD_DELAYED_EN_SHIFT      9
#define FC_CDU_BUILD_DELAYED_EN_MASK       0x00000200u

#define FC_CDU_LINK_ENABLE                 0x008u
#define FC_CDU_LINK_ENABLE_LINK(n)         (1u << (n))

#define FC_CDU_SKEW                        0x00cu
#define FC_CDU_SKEW_VALUE_SHIFT            0
#define FC_CDU_SKEW_VALUE_MASK             0x000fffffu
#define FC_CDU_SKEW_RESET                  128000u

#define FC_CDU_FLUSH                       0x010u
#define FC_CDU_FLUSH_CYCLES_SHIFT          0
#define FC_CDU_FLUSH_CYCLES_MASK           0x0000ffffu
#define FC_CDU_FLUSH_RESET                 64u

#define FC_CDU_HIST_AGE                    0x014u
#define FC_CDU_HIST_AGE_CYCLES_SHIFT       0
#define FC_CDU_HIST_AGE_CYCLES_MASK        0x0000ffffu
#define FC_CDU_HIST_AGE_RESET              43u

#define FC_CDU_STATUS                      0x018u
#define FC_CDU_STATUS_ACTIVE_EPOCH_SHIFT   0
#define FC_CDU_STATUS_ACTIVE_EPOCH_MASK    0x00000001u
#define FC_CDU_STATUS_ACTIVE_TABLE_SHIFT   1
#define FC_CDU_STATUS_ACTIVE_TABLE_MASK    0x00000002u
#define FC_CDU_STATUS_ARMED_SHIFT          2
#define FC_CDU_STATUS_ARMED_MASK           0x00000004u
#define FC_CDU_STATUS_BUSY_SHIFT           3
#define FC_CDU_STATUS_BUSY_MASK            0x00000008u
#define FC_CDU_STATUS_LATE_SHIFT           4
#define FC_CDU_STATUS_LATE_MASK            0x00000010u

#define FC_CDU_SWITCH_TIME_LO              0x020u
#define FC_CDU_SWITCH_TIME_HI              0x024u
#define FC_CDU_SWITCH_TIME_HI_MASK         0x0000ffffu

#define FC_CDU_SWITCH_NUMBER               0x028u
#define FC_CDU_SWITCH_NUMBER_SHIFT         0
#define FC_CDU_SWITCH_NUMBER_MASK          0x00000fffu

#define FC_CDU_SWITCH_ARM                  0x02cu
#define FC_CDU_SWITCH_ARM_TABLE_SWAP_SHIFT 0
#define FC_CDU_SWITCH_ARM_TABLE_SWAP_MASK  0x00000001u
#define FC_CDU_SWITCH_ARM_NEW_FRAME_SHIFT  1
#define FC_CDU_SWITCH_ARM_NEW_FRAME_MASK   0x00000002u
#define FC_CDU_SWITCH_ARM_GATE_SHIFT       2
#define FC_CDU_SWITCH_ARM_GATE_MASK        0x00000004u

#define FC_CDU_CUT_TIME_LO                 0x030u
#define FC_CDU_CUT_TIME_HI                 0x034u
#define FC_CDU_CUT_TIME_HI_MASK            0x0000ffffu

#define FC_CDU_SWITCH_CANCEL               0x03cu

#define FC_CDU_RING_BASE_LO                0x040u
#define FC_CDU_RING_BASE_LO_MASK           0xffffffe0u
#define FC_CDU_RING_BASE_HI                0x044u
#define FC_CDU_RING_BASE_HI_MASK           0x000000ffu

#define FC_CDU_RING_SIZE                   0x048u
#define FC_CDU_RING_SIZE_MASK              0x7fffffe0u

#define FC_CDU_RING_WRITE                  0x04cu
#define FC_CDU_RING_WRITE_LAP_SHIFT        31
#define FC_CDU_RING_WRITE_LAP_MASK         0x80000000u
#define FC_CDU_RING_WRITE_OFFSET_SHIFT     0
#define FC_CDU_RING_WRITE_OFFSET_MASK      0x7fffffffu

#define FC_CDU_RING_READ                   0x050u
#define FC_CDU_RING_READ_LAP_SHIFT         31
#define FC_CDU_RING_READ_LAP_MASK          0x80000000u
#define FC_CDU_RING_READ_OFFSET_SHIFT      0
#define FC_CDU_RING_READ_OFFSET_MASK       0x7ffffff8u

#define FC_CDU_RING_LEVEL                  0x054u
#define FC_CDU_RING_LEVEL_MASK             0x7ffffff8u

#define FC_CDU_TABLE_ADDR                  0x060u
#define FC_CDU_TABLE_ADDR_INDEX_SHIFT      0
#define FC_CDU_TABLE_ADDR_INDEX_MASK       0x00007fffu
#define FC_CDU_TABLE_ADDR_ACTIVE_SHIFT     15
#define FC_CDU_TABLE_ADDR_ACTIVE_MASK      0x00008000u

#define FC_CDU_TABLE_DATA_LO               0x064u
#define FC_CDU_TABLE_DATA_HI               0x068u

#define FC_CDU_IRQ_STATUS                  0x080u
#define FC_CDU_IRQ_ENABLE                  0x084u
#define FC_CDU_IRQ_RAW                     0x088u

#define FC_CDU_ERROR_ADDR_LO               0x090u
#define FC_CDU_ERROR_ADDR_HI               0x094u
#define FC_CDU_ERROR_ADDR_HI_MASK          0x000000ffu
#define FC_CDU_ERROR_INFO                  0x098u
#define FC_CDU_ERROR_INFO_ID_SHIFT         0
#define FC_CDU_ERROR_INFO_ID_MASK          0x0000003fu
#define FC_CDU_ERROR_INFO_RESP_SHIFT       8
#define FC_CDU_ERROR_INFO_RESP_MASK        0x00000300u
#define FC_CDU_ERROR_INFO_READ_SHIFT       12
#define FC_CDU_ERROR_INFO_READ_MASK        0x00001000u

#define FC_CDU_SNAPSHOT                    0x0fcu

/* counter snapshots */
#define FC_CDU_COUNT(i)                    (0x100u + 4u * (i))
#define FC_CDU_LINK_SINGLES(n)             (0x200u + 4u * (n))
#define FC_CDU_LINK_LOSS(n)                (0x300u + 4u * (n))

enum fc_cdu_counter {
    FC_CDU_CNT_FORMAT = 0,
    FC_CDU_CNT_NO_REFERENCE = 1,
    FC_CDU_CNT_BAD_CRYSTAL = 2,
    FC_CDU_CNT_LATE = 3,
    FC_CDU_CNT_OUT_OF_ORDER = 4,
    FC_CDU_CNT_MERGED = 5,
    FC_CDU_CNT_ENERGY_WINDOW = 6,
    FC_CDU_CNT_DEAD = 7,
    FC_CDU_CNT_PILEUP = 8,
    FC_CDU_CNT_REORDER_DROP = 9,
    FC_CDU_CNT_PROMPT_OVER = 10,
    FC_CDU_CNT_DELAYED_OVER = 11,
    FC_CDU_CNT_HISTORY_LOST = 12,
    FC_CDU_CNT_FOV_REJECT = 13,
    FC_CDU_CNT_RADIAL_REJECT = 14,
    FC_CDU_CNT_RING_REJECT = 15,
    FC_CDU_CNT_PROMPTS = 16,
    FC_CDU_CNT_DELAYEDS = 17,
    FC_CDU_CNT_RECORDS = 18,
    FC_CDU_CNT_RECORDS_DROP = 19,
    FC_CDU_CNT_RECORDS_LOST = 20,
    FC_CDU_CNT_HIST_INCR = 21,
    FC_CDU_CNT_HIST_SAT = 22,
    FC_CDU_CNT_HIST_LOST = 23,
    FC_CDU_CNT_AXI_ERROR = 24,
    FC_CDU_CNT_LINK_DISABLED = 25,
    FC_CDU_NUM_COUNTERS = 26
};

/* interrupt bits of IRQ_STATUS, IRQ_ENABLE and IRQ_RAW */
#define FC_CDU_IRQ_SWITCH_DONE             (1u << 0)
#define FC_CDU_IRQ_FRAME_DONE              (1u << 1)
#define FC_CDU_IRQ_LATE_ARM                (1u << 2)
#define FC_CDU_IRQ_RING_LEVEL              (1u << 3)
#define FC_CDU_IRQ_RING_FULL               (1u << 4)
#define FC_CDU_IRQ_MARKER_LOST             (1u << 5)
#define FC_CDU_IRQ_AXI_ERROR               (1u << 6)
#define FC_CDU_IRQ_LINK_ERROR              (1u << 7)
#define FC_CDU_IRQ_ALL                     0x000000ffu

/* per-epoch bank windows, bank registers are offsets from a window */
#define FC_CDU_SHADOW_BANK                 0x1000u
#define FC_CDU_ACTIVE_BANK                 0x2000u

#define FC_CDU_BANK_WINDOW                 0x000u
#define FC_CDU_BANK_WINDOW_MASK            0x000003ffu
#define FC_CDU_BANK_WINDOW_RESET           256u

#define FC_CDU_BANK_DELAY                  0x004u
#define FC_CDU_BANK_DELAY_MASK             0x0001ffffu
#define FC_CDU_BANK_DELAY_RESET            6400u

#define FC_CDU_BANK_CONTROL                0x008u
#define FC_CDU_BANK_CONTROL_POLICY_SHIFT   0
#define FC_CDU_BANK_CONTROL_POLICY_MASK    0x00000003u
#define FC_CDU_BANK_CONTROL_PILEUP_SHIFT   4
#define FC_CDU_BANK_CONTROL_PILEUP_MASK    0x00000010u
#define FC_CDU_BANK_CONTROL_LIST_PROMPT_SHIFT  8
#define FC_CDU_BANK_CONTROL_LIST_PROMPT_MASK   0x00000100u
#define FC_CDU_BANK_CONTROL_LIST_DELAYED_SHIFT 9
#define FC_CDU_BANK_CONTROL_LIST_DELAYED_MASK  0x00000200u
#define FC_CDU_BANK_CONTROL_HIST_PROMPT_SHIFT  10
#define FC_CDU_BANK_CONTROL_HIST_PROMPT_MASK   0x00000400u
#define FC_CDU_BANK_CONTROL_HIST_DELAYED_SHIFT 11
#define FC_CDU_BANK_CONTROL_HIST_DELAYED_MASK  0x00000800u
#define FC_CDU_BANK_CONTROL_RESET          0x00000300u

#define FC_CDU_POLICY_TAKE_ALL             0u
#define FC_CDU_POLICY_KILL_ALL             1u
#define FC_CDU_POLICY_HIGHEST_ENERGY       2u

#define FC_CDU_BANK_RADIAL                 0x00cu
#define FC_CDU_BANK_RADIAL_MASK            0x000001ffu
#define FC_CDU_BANK_RADIAL_RESET           128u

#define FC_CDU_BANK_TOF_HALF               0x010u
#define FC_CDU_BANK_TOF_HALF_MASK          0x00000fffu

#define FC_CDU_BANK_TOF_RECIP              0x014u
#define FC_CDU_BANK_TOF_RECIP_MASK         0x0000ffffu

#define FC_CDU_BANK_TOF_BINS               0x018u
#define FC_CDU_BANK_TOF_BINS_MASK          0x0000003fu
#define FC_CDU_BANK_TOF_BINS_RESET         1u

#define FC_CDU_BANK_HIST_PROMPT_BASE_LO    0x020u
#define FC_CDU_BANK_HIST_PROMPT_BASE_HI    0x024u
#define FC_CDU_BANK_HIST_DELAYED_BASE_LO   0x028u
#define FC_CDU_BANK_HIST_DELAYED_BASE_HI   0x02cu
#define FC_CDU_BANK_HIST_BASE_HI_MASK      0x000000ffu

#define FC_CDU_BANK_STRIDE_PLANE           0x030u
#define FC_CDU_BANK_STRIDE_VIEW            0x034u
#define FC_CDU_BANK_STRIDE_RADIAL          0x038u

#define FC_CDU_BANK_FOV(r)                 (0x100u + 4u * (r))
#define FC_CDU_BANK_FOV_ROWS               32u

#define FC_CDU_BANK_SPAN(k)                (0x200u + 4u * (k))
#define FC_CDU_BANK_SPAN_ENTRIES           127u
#define FC_CDU_BANK_SPAN_VALID_SHIFT       31
#define FC_CDU_BANK_SPAN_VALID_MASK        0x80000000u
#define FC_CDU_BANK_SPAN_SEGMENT_SHIFT     16
#define FC_CDU_BANK_SPAN_SEGMENT_MASK      0x001f0000u
#define FC_CDU_BANK_SPAN_PLANE_BASE_SHIFT  0
#define FC_CDU_BANK_SPAN_PLANE_BASE_MASK   0x00001fffu
#define FC_CDU_BANK_SPAN_RESET             0x80000000u

/* calibration entry, 64 bits through TABLE_DATA_HI:TABLE_DATA_LO */
#define FC_CDU_CAL_TIME_OFFSET_SHIFT       0
#define FC_CDU_CAL_TIME_OFFSET_MASK        0x00000000000001ffull
#define FC_CDU_CAL_GAIN_SHIFT              9
#define FC_CDU_CAL_GAIN_MASK               0x00000000007ffe00ull
#define FC_CDU_CAL_ENERGY_OFFSET_SHIFT     23
#define FC_CDU_CAL_ENERGY_OFFSET_MASK      0x00000001ff800000ull
#define FC_CDU_CAL_ENERGY_LOWER_SHIFT      33
#define FC_CDU_CAL_ENERGY_LOWER_MASK       0x00001ffe00000000ull
#define FC_CDU_CAL_ENERGY_UPPER_SHIFT      45
#define FC_CDU_CAL_ENERGY_UPPER_MASK       0x01ffe00000000000ull
#define FC_CDU_CAL_DEAD_SHIFT              57
#define FC_CDU_CAL_DEAD_MASK               0x0200000000000000ull

/* list-mode records */
#define FC_CDU_RECORD_KIND_SHIFT           62
#define FC_CDU_RECORD_KIND_MASK            0xc000000000000000ull
#define FC_CDU_RECORD_KIND_PROMPT          0u
#define FC_CDU_RECORD_KIND_DELAYED         1u
#define FC_CDU_RECORD_KIND_FRAME           2u
#define FC_CDU_RECORD_KIND_GATE            3u
#define FC_CDU_RECORD_LAP_SHIFT            61
#define FC_CDU_RECORD_LAP_MASK             0x2000000000000000ull

#define FC_CDU_EVENT_TOF_SHIFT             56
#define FC_CDU_EVENT_TOF_MASK              0x1f00000000000000ull
#define FC_CDU_EVENT_CRYSTAL_A_SHIFT       41
#define FC_CDU_EVENT_CRYSTAL_A_MASK        0x00fffe0000000000ull
#define FC_CDU_EVENT_CRYSTAL_B_SHIFT       26
#define FC_CDU_EVENT_CRYSTAL_B_MASK        0x000001fffc000000ull
#define FC_CDU_EVENT_TIME_NS_SHIFT         0
#define FC_CDU_EVENT_TIME_NS_MASK          0x0000000003ffffffull

#define FC_CDU_MARKER_LATE_SHIFT           60
#define FC_CDU_MARKER_LATE_MASK            0x1000000000000000ull
#define FC_CDU_MARKER_NUMBER_SHIFT         48
#define FC_CDU_MARKER_NUMBER_MASK          0x0fff000000000000ull
#define FC_CDU_MARKER_CUT_TIME_SHIFT       0
#define FC_CDU_MARKER_CUT_TIME_MASK        0x0000ffffffffffffull

#define FC_CDU_RECORD_BYTES                8u
#define FC_CDU_BEAT_BYTES                  32u

#endif
