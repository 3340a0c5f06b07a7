#ifndef FC_DIG_REGS_H
#define FC_DIG_REGS_H

/* global registers */
#define FC_DIG_ID                          0x000u
#define FC_DIG_ID_VALUE                    0x46440100u
#define FC_DIG_ID_BLOCK_SHIFT              16
#define FC_DIG_ID_BLOCK_MASK               0xffff0000u
#define FC_DIG_ID_MAJOR_SHIFT              8
#define FC_DIG_ID_MAJOR_MASK               0x0000ff00u
#define FC_DIG_ID_MINOR_SHIFT              0
#define FC_DIG_ID_MINOR_MASK               0x000000ffu

#define FC_DIG_BUILD                       0x004u
#define FC_DIG_BUILD_CHANNELS_SHIFT        0
#define FC_DIG_BUILD_CHANNELS_MASK         0x000000ffu

#define FC_DIG_CONTROL                     0x008u
#define FC_DIG_CONTROL_ENABLE_SHIFT        0
#define FC_DIG_CONTROL_ENABLE_MASK         0x00000001u
#define FC_DIG_CONTROL_CASCADE_SHIFT       1
#define FC_DIG_CONTROL_CASCADE_MASK        0x00000002u

#define FC_DIG_STATUS                      0x00cu
#define FC_DIG_STATUS_LOAD_ARMED_SHIFT     0
#define FC_DIG_STATUS_LOAD_ARMED_MASK      0x00000001u

#define FC_DIG_TIME_LOAD_LO                0x010u
#define FC_DIG_TIME_LOAD_LO_MASK           0xffffff00u
#define FC_DIG_TIME_LOAD_HI                0x014u
#define FC_DIG_TIME_LOAD_HI_MASK           0x0000ffffu

#define FC_DIG_TIME_ARM                    0x018u
#define FC_DIG_TIME_ARM_ARM                0x00000001u
#define FC_DIG_TIME_ARM_CLEAR              0x00000000u

#define FC_DIG_TIME_OFFSET                 0x01cu

#define FC_DIG_TIME_NOW_LO                 0x020u
#define FC_DIG_TIME_NOW_HI                 0x024u
#define FC_DIG_TIME_NOW_HI_MASK            0x0000ffffu

#define FC_DIG_CASCADE_SKEW                0x028u
#define FC_DIG_CASCADE_SKEW_MASK           0x000fffffu
#define FC_DIG_CASCADE_SKEW_RESET          128000u

#define FC_DIG_HEARTBEAT                   0x02cu
#define FC_DIG_HEARTBEAT_INTERVAL_MASK     0x0000000fu
#define FC_DIG_HEARTBEAT_RESET             12u
#define FC_DIG_HEARTBEAT_MIN               2u
#define FC_DIG_HEARTBEAT_MAX               12u

#define FC_DIG_CFD                         0x040u
#define FC_DIG_CFD_DELAY_SHIFT             0
#define FC_DIG_CFD_DELAY_MASK              0x0000000fu
#define FC_DIG_CFD_FRACTION_SHIFT          4
#define FC_DIG_CFD_FRACTION_MASK           0x000000f0u
#define FC_DIG_CFD_PILEUP_DELAY_SHIFT      8
#define FC_DIG_CFD_PILEUP_DELAY_MASK       0x00000300u
#define FC_DIG_CFD_ARM_SHIFT               16
#define FC_DIG_CFD_ARM_MASK                0x0fff0000u
#define FC_DIG_CFD_RESET                   0x00000182u

#define FC_DIG_PULSE                       0x044u
#define FC_DIG_PULSE_GATE_SHIFT            0
#define FC_DIG_PULSE_GATE_MASK             0x0000003fu
#define FC_DIG_PULSE_PRE_SHIFT             8
#define FC_DIG_PULSE_PRE_MASK              0x00000700u
#define FC_DIG_PULSE_INSPECT_SHIFT         16
#define FC_DIG_PULSE_INSPECT_MASK          0x007f0000u
#define FC_DIG_PULSE_RESET                 0x00400220u

#define FC_DIG_HYSTERESIS                  0x048u
#define FC_DIG_HYSTERESIS_MASK             0x00000fffu
#define FC_DIG_HYSTERESIS_REARM_HOLD_SHIFT 16
#define FC_DIG_HYSTERESIS_REARM_HOLD_MASK  0x00030000u
#define FC_DIG_HYSTERESIS_RESET            16u

#define FC_DIG_PILEUP                      0x04cu
#define FC_DIG_PILEUP_THRESHOLD_SHIFT      0
#define FC_DIG_PILEUP_THRESHOLD_MASK       0x00000fffu
#define FC_DIG_PILEUP_REJECT_SHIFT         16
#define FC_DIG_PILEUP_REJECT_MASK          0x00010000u
#define FC_DIG_PILEUP_RESET                64u

#define FC_DIG_ENERGY                      0x050u
#define FC_DIG_ENERGY_SHIFT_SHIFT          0
#define FC_DIG_ENERGY_SHIFT_MASK           0x0000000fu
#define FC_DIG_ENERGY_BASELINE_SHIFT_SHIFT 8
#define FC_DIG_ENERGY_BASELINE_SHIFT_MASK  0x00000700u
#define FC_DIG_ENERGY_RESET                4u

#define FC_DIG_SHAPE                       0x054u
#define FC_DIG_SHAPE_RATIO_SHIFT           0
#define FC_DIG_SHAPE_RATIO_MASK            0x000001ffu
#define FC_DIG_SHAPE_MARGIN_SHIFT          16
#define FC_DIG_SHAPE_MARGIN_MASK           0xffff0000u
#define FC_DIG_SHAPE_RESET                 0u

#define FC_DIG_SNAPSHOT                    0x060u
#define FC_DIG_SNAPSHOT_START              0x00000001u
#define FC_DIG_SNAPSHOT_BUSY               0x00000001u

#define FC_DIG_IRQ_STATUS                  0x070u
#define FC_DIG_IRQ_ENABLE                  0x074u
#define FC_DIG_IRQ_RAW                     0x078u

/* interrupt bits of IRQ_STATUS, IRQ_ENABLE and IRQ_RAW */
#define FC_DIG_IRQ_LOAD_REFUSED            (1u << 0)
#define FC_DIG_IRQ_LOAD_APPLIED            (1u << 1)
#define FC_DIG_IRQ_QUEUE_LOSS              (1u << 2)
#define FC_DIG_IRQ_CASCADE_DROP            (1u << 3)

/* global counter snapshots */
#define FC_DIG_COUNT(i)                    (0x080u + 4u * (i))

enum fc_dig_counter {
    FC_DIG_CNT_CASCADE_SINGLES = 0,
    FC_DIG_CNT_CASCADE_HEARTBEATS = 1,
    FC_DIG_CNT_CASCADE_RESERVED = 2,
    FC_DIG_CNT_DROP_RESERVED = 3,
    FC_DIG_CNT_DROP_NO_REFERENCE = 4,
    FC_DIG_CNT_DROP_BACKWARD = 5,
    FC_DIG_CNT_DROP_LATE = 6,
    FC_DIG_CNT_HEARTBEATS_SENT = 7,
    FC_DIG_CNT_SORT_DROP = 8,
    FC_DIG_NUM_COUNTERS = 9
};

/* channel registers */
#define FC_DIG_CHANNEL_BASE(n)             (0x400u + 16u * (n))
#define FC_DIG_THRESHOLD(n)                (FC_DIG_CHANNEL_BASE(n) + 0x0u)
#define FC_DIG_THRESHOLD_MASK              0x00000fffu
#define FC_DIG_THRESHOLD_RESET             64u
#define FC_DIG_BASELINE(n)                 (FC_DIG_CHANNEL_BASE(n) + 0x4u)
#define FC_DIG_BASELINE_MASK               0x00000fffu
#define FC_DIG_BASELINE_NOW(n)             (FC_DIG_CHANNEL_BASE(n) + 0x8u)
#define FC_DIG_BASELINE_NOW_MASK           0x00000fffu
#define FC_DIG_CHANNEL(n)                  (FC_DIG_CHANNEL_BASE(n) + 0xcu)
#define FC_DIG_CHANNEL_ENABLE_SHIFT        0
#define FC_DIG_CHANNEL_ENABLE_MASK         0x00000001u
#define FC_DIG_CHANNEL_CRYSTAL_SHIFT       16
#define FC_DIG_CHANNEL_CRYSTAL_MASK        0x03ff0000u

/* fine-time table, signed 10-bit entries */
#define FC_DIG_FINE(f)                     (0x800u + 4u * (f))
#define FC_DIG_FINE_MASK                   0x000003ffu
#define FC_DIG_FINE_ENTRIES                256u

/* channel counter snapshots */
#define FC_DIG_CHAN_COUNT(n, j)            (0x1000u + 32u * (n) + 4u * (j))

enum fc_dig_chan_counter {
    FC_DIG_CHAN_CNT_TRIGGERS = 0,
    FC_DIG_CHAN_CNT_SENT = 1,
    FC_DIG_CHAN_CNT_FLAGGED = 2,
    FC_DIG_CHAN_CNT_PILEUP_LOSS = 3,
    FC_DIG_CHAN_CNT_QUEUE_LOSS = 4,
    FC_DIG_CHAN_CNT_NO_CROSSING = 5,
    FC_DIG_CHAN_CNT_SATURATED = 6,
    FC_DIG_NUM_CHAN_COUNTERS = 7
};

/* link and cascade beats */
#define FC_DIG_BEAT_KIND_SHIFT             62
#define FC_DIG_BEAT_KIND_MASK              0xc000000000000000ull
#define FC_DIG_BEAT_KIND_SINGLE            0u
#define FC_DIG_BEAT_KIND_HEARTBEAT         1u
#define FC_DIG_BEAT_PILEUP_SHIFT           61
#define FC_DIG_BEAT_PILEUP_MASK            0x2000000000000000ull
#define FC_DIG_BEAT_ENERGY_SHIFT           48
#define FC_DIG_BEAT_ENERGY_MASK            0x0fff000000000000ull
#define FC_DIG_BEAT_LOCAL_SHIFT            37
#define FC_DIG_BEAT_LOCAL_MASK             0x0000ffe000000000ull
#define FC_DIG_BEAT_TIME_LOW_MASK          0x0000001fffffffffull
#define FC_DIG_BEAT_TIME_MASK              0x0000ffffffffffffull

#define FC_DIG_LSB_PER_CYCLE               256u

#endif
