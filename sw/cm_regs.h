/* ============================================================================
 * cm_regs.h : Comrie-PSD register offsets, fields and windows
 * ============================================================================ */

#ifndef CM_REGS_H
#define CM_REGS_H

/* Offsets are byte addresses on the APB port. A field is read with
 * (value & NAME_MASK) >> NAME_SHIFT. */

/* ============================================================================
 * Global registers
 * ============================================================================ */
#define CM_ID                      0x0000u
#define CM_VERSION                 0x0004u
#define CM_CTRL                    0x0008u
#define CM_STATUS                  0x000Cu
#define CM_LATENCY                 0x0010u
#define CM_LATENCY_MIN             0x0014u
#define CM_MODEL                   0x0018u
#define CM_BASE_SCORE              0x001Cu
#define CM_SYNC_LO                 0x0020u
#define CM_SYNC_HI                 0x0024u
#define CM_TS_LO                   0x0028u
#define CM_TS_HI                   0x002Cu
#define CM_IRQ_STATUS              0x0030u
#define CM_IRQ_ENABLE              0x0034u
#define CM_ENGINE_BUSY             0x0038u
#define CM_ENGINE_CYCLES           0x003Cu
#define CM_WAIT_MAX                0x0040u
#define CM_LATE_COUNT              0x0044u
#define CM_FAB_DROP_EVENT          0x0048u
#define CM_FAB_DROP_WAVE           0x004Cu
#define CM_FAB_DROP_HIST           0x0050u
#define CM_HIST_CTRL               0x0054u
#define CM_HIST_SCORE              0x0058u
#define CM_HIST_ENERGY             0x005Cu
#define CM_HIST_DROPS              0x0060u
#define CM_TREE_MAX                0x0064u
#define CM_BANK_SEL                0x0068u
#define CM_SWAP_CTRL               0x006Cu
#define CM_SWAP_LO                 0x0070u
#define CM_SWAP_HI                 0x0074u
#define CM_BANK_STATUS             0x0078u
#define CM_CLASSES                 0x007Cu
#define CM_BASE_SCORE_1            0x0080u
#define CM_BASE_SCORE_2            0x0084u
#define CM_BASE_SCORE_3            0x0088u

#define CM_ID_VALUE                0x43505344u
#define CM_VERSION_VALUE           0x00060000u

#define CM_CTRL_RUN_SHIFT          0
#define CM_CTRL_RUN_MASK           0x00000001u

#define CM_STATUS_IDLE_SHIFT          0
#define CM_STATUS_IDLE_MASK           0x00000001u
#define CM_STATUS_RUN_SHIFT           1
#define CM_STATUS_RUN_MASK            0x00000002u
#define CM_STATUS_CALC_BUSY_SHIFT     2
#define CM_STATUS_CALC_BUSY_MASK      0x00000004u
#define CM_STATUS_EVENT_STOPPED_SHIFT 4
#define CM_STATUS_EVENT_STOPPED_MASK  0x00000010u
#define CM_STATUS_WAVE_STOPPED_SHIFT  5
#define CM_STATUS_WAVE_STOPPED_MASK   0x00000020u
#define CM_STATUS_HIST_CLEARING_SHIFT 6
#define CM_STATUS_HIST_CLEARING_MASK  0x00000040u

#define CM_LATENCY_L_SHIFT         0
#define CM_LATENCY_L_MASK          0x00000FFFu
#define CM_LATENCY_RESET           1024u
#define CM_LATENCY_MIN_SHIFT       0
#define CM_LATENCY_MIN_MASK        0x00001FFFu

/* MODEL, CLASSES, the base scores and CH_SCORE_THRESHOLD reach the bank
 * named by BANK_SEL */
#define CM_MODEL_T_SHIFT           0
#define CM_MODEL_T_MASK            0x0000007Fu
#define CM_MODEL_T_MAX             64u

#define CM_CLASSES_N_SHIFT         0
#define CM_CLASSES_N_MASK          0x00000007u
#define CM_CLASSES_N_MAX           4u
#define CM_CLASSES_RESET           0x00002101u

/* Decision class code (CM_CLASS_*) of model class k, never saturated */
#define CM_CLASSES_MAP_SHIFT(k)    (8u + 2u * (unsigned)(k))
#define CM_CLASSES_MAP_MASK(k)     (0x3u << CM_CLASSES_MAP_SHIFT(k))
#define CM_CLASSES_MAP(value, k)   (((value) >> CM_CLASSES_MAP_SHIFT(k)) & 0x3u)

/* BASE_SCORE holds model class 0, BASE_SCORE_1 to BASE_SCORE_3 the others */
#define CM_BASE_SCORE_SHIFT        0
#define CM_BASE_SCORE_MASK         0x0000FFFFu
#define CM_BASE_SCORE_REG(k) \
  ((k) == 0 ? CM_BASE_SCORE : CM_BASE_SCORE_1 + 4u * ((unsigned)(k) - 1u))

#define CM_SYNC_HI_SHIFT           0
#define CM_SYNC_HI_MASK            0x0000FFFFu
#define CM_TS_HI_SHIFT             0
#define CM_TS_HI_MASK              0x0000FFFFu

#define CM_WAIT_MAX_SHIFT          0
#define CM_WAIT_MAX_MASK           0x0000FFFFu

#define CM_HIST_CTRL_CLEAR_SHIFT   0
#define CM_HIST_CTRL_CLEAR_MASK    0x00000001u
#define CM_HIST_CTRL_BANK_SHIFT    4
#define CM_HIST_CTRL_BANK_MASK     0x00000010u

#define CM_HIST_SCORE_OFFSET_SHIFT  0
#define CM_HIST_SCORE_OFFSET_MASK   0x00FFFFFFu
#define CM_HIST_SCORE_SHIFT_SHIFT   24
#define CM_HIST_SCORE_SHIFT_MASK    0x1F000000u
#define CM_HIST_ENERGY_OFFSET_SHIFT 0
#define CM_HIST_ENERGY_OFFSET_MASK  0x001FFFFFu
#define CM_HIST_ENERGY_SHIFT_SHIFT  24
#define CM_HIST_ENERGY_SHIFT_MASK   0x1F000000u

/* ============================================================================
 * Model banks
 * ============================================================================ */
#define CM_BANK_COUNT              2u

#define CM_TREE_MAX_SHIFT          0
#define CM_TREE_MAX_MASK           0x0000007Fu
#define CM_TREE_MAX_RESET          1u

#define CM_BANK_SEL_SEL_SHIFT      0
#define CM_BANK_SEL_SEL_MASK       0x00000001u

#define CM_SWAP_CTRL_ARM_SHIFT     0
#define CM_SWAP_CTRL_ARM_MASK      0x00000001u
#define CM_SWAP_HI_SHIFT           0
#define CM_SWAP_HI_MASK            0x0000FFFFu

/* Swap time S must lie within 2^47 cycles ahead of the timestamp */
#define CM_SWAP_WINDOW             (1ull << 47)

#define CM_BANK_STATUS_ACTIVE_SHIFT  0
#define CM_BANK_STATUS_ACTIVE_MASK   0x00000001u
#define CM_BANK_STATUS_STATE0_SHIFT  4
#define CM_BANK_STATUS_STATE0_MASK   0x00000030u
#define CM_BANK_STATUS_STATE1_SHIFT  6
#define CM_BANK_STATUS_STATE1_MASK   0x000000C0u
#define CM_BANK_STATUS_RESET         0x00000010u

/* State of a bank in BANK_STATUS */
#define CM_BANK_STATUS_STATE_SHIFT(bank) (4u + 2u * (unsigned)(bank))
#define CM_BANK_STATUS_STATE(value, bank) \
  (((value) >> CM_BANK_STATUS_STATE_SHIFT(bank)) & 0x3u)

#define CM_BANK_STANDBY            0u
#define CM_BANK_ACTIVE             1u
#define CM_BANK_DRAINING           2u

/* ============================================================================
 * Multiplicity analyzer
 * ============================================================================ */
#define CM_MSR_CTRL                0x0200u
#define CM_MSR_STATUS              0x0204u
#define CM_MSR_SELECT              0x0208u
#define CM_MSR_GATE                0x020Cu
#define CM_MSR_DELAY               0x0210u
#define CM_MSR_COUNT_LO            0x0214u
#define CM_MSR_COUNT_HI            0x0218u

/* Commands act when written 1, one at a time, and MSR_CTRL reads 0 */
#define CM_MSR_CTRL_START_SHIFT    0
#define CM_MSR_CTRL_START_MASK     0x00000001u
#define CM_MSR_CTRL_STOP_SHIFT     1
#define CM_MSR_CTRL_STOP_MASK      0x00000002u
#define CM_MSR_CTRL_CLEAR_SHIFT    2
#define CM_MSR_CTRL_CLEAR_MASK     0x00000004u

#define CM_MSR_STATUS_BUSY_SHIFT      0
#define CM_MSR_STATUS_BUSY_MASK       0x00000001u
#define CM_MSR_STATUS_CLEARING_SHIFT  1
#define CM_MSR_STATUS_CLEARING_MASK   0x00000002u
#define CM_MSR_STATUS_FILLING_SHIFT   2
#define CM_MSR_STATUS_FILLING_MASK    0x00000004u
#define CM_MSR_STATUS_COUNTING_SHIFT  3
#define CM_MSR_STATUS_COUNTING_MASK   0x00000008u
#define CM_MSR_STATUS_DRAINING_SHIFT  4
#define CM_MSR_STATUS_DRAINING_MASK   0x00000010u
#define CM_MSR_STATUS_DONE_SHIFT      8
#define CM_MSR_STATUS_DONE_MASK       0x00000100u
#define CM_MSR_STATUS_SATURATED_SHIFT 9
#define CM_MSR_STATUS_SATURATED_MASK  0x00000200u

/* Channel c is bit c of CHANNELS, decision class code d bit d of CLASSES */
#define CM_MSR_SELECT_CHANNELS_SHIFT  0
#define CM_MSR_SELECT_CHANNELS_MASK   0x0000FFFFu
#define CM_MSR_SELECT_CLASSES_SHIFT   16
#define CM_MSR_SELECT_CLASSES_MASK    0x000F0000u

#define CM_MSR_GATE_P_SHIFT        0
#define CM_MSR_GATE_P_MASK         0x000003FFu
#define CM_MSR_GATE_G_SHIFT        16
#define CM_MSR_GATE_G_MASK         0x0FFF0000u
#define CM_MSR_GATE_P_MAX          1023u
#define CM_MSR_GATE_G_MIN          1u
#define CM_MSR_GATE_G_MAX          4095u

/* D runs from P + G to the maximum */
#define CM_MSR_DELAY_D_SHIFT       0
#define CM_MSR_DELAY_D_MASK        0x00001FFFu
#define CM_MSR_DELAY_D_MAX         8191u

#define CM_MSR_COUNT_HI_SHIFT      0
#define CM_MSR_COUNT_HI_MASK       0x0000FFFFu

/* Reset values */
#define CM_MSR_STATUS_RESET        0x00000003u
#define CM_MSR_SELECT_RESET        0x0002FFFFu
#define CM_MSR_GATE_RESET          0x00400008u
#define CM_MSR_DELAY_RESET         0x00000800u

/* Edges from a run's end edge to IDLE, and edges spent CLEARING after a
 * clear */
#define CM_MSR_DRAIN_EDGES         48u
#define CM_MSR_CLEAR_EDGES         80u

/* Analyzer window. A low-word read captures all 48 bits of its result, and
 * a high-word read returns bits 47:32 of the last capture. */
#define CM_MSR_WINDOW              0x0800u
#define CM_MSR_RESULT_STRIDE       8u
#define CM_MSR_RESULT_LO(r)        (CM_MSR_WINDOW + CM_MSR_RESULT_STRIDE * (unsigned)(r))
#define CM_MSR_RESULT_HI(r)        (CM_MSR_RESULT_LO(r) + 4u)
#define CM_MSR_RESULT_HI_MASK      0x0000FFFFu
#define CM_MSR_RESULT_MAX          0xFFFFFFFFFFFFull

#define CM_MSR_BINS                64u
#define CM_MSR_RESULT_RA(bin)      (0u + (unsigned)(bin))
#define CM_MSR_RESULT_A(bin)       (64u + (unsigned)(bin))
#define CM_MSR_RESULT_TRIGGERS     128u
#define CM_MSR_RESULT_RA_SUM       129u
#define CM_MSR_RESULT_A_SUM        130u
#define CM_MSR_RESULT_EDGES        131u
#define CM_MSR_RESULT_START_TS     132u
#define CM_MSR_RESULTS             133u

/* ============================================================================
 * Time of flight
 * ============================================================================ */
#define CM_TOF_CTRL                0x0300u
#define CM_TOF_STATUS              0x0304u
#define CM_TOF_SLOT_BASE           0x0320u
#define CM_TOF_WINDOW_BASE         0x0324u
#define CM_TOF_SLOT_STRIDE         0x0008u
#define CM_TOF_SLOTS               8u

#define CM_TOF_SLOT(slot)          (CM_TOF_SLOT_BASE + CM_TOF_SLOT_STRIDE * (unsigned)(slot))
#define CM_TOF_WINDOW(slot)        (CM_TOF_WINDOW_BASE + CM_TOF_SLOT_STRIDE * (unsigned)(slot))

/* CLEAR acts when written 1 and reads 0. It is refused together with ENABLE. */
#define CM_TOF_CTRL_ENABLE_SHIFT   0
#define CM_TOF_CTRL_ENABLE_MASK    0x00000001u
#define CM_TOF_CTRL_CLEAR_SHIFT    1
#define CM_TOF_CTRL_CLEAR_MASK     0x00000002u

#define CM_TOF_STATUS_BUSY_SHIFT      0
#define CM_TOF_STATUS_BUSY_MASK       0x00000001u
#define CM_TOF_STATUS_CLEARING_SHIFT  1
#define CM_TOF_STATUS_CLEARING_MASK   0x00000002u
#define CM_TOF_STATUS_PAIRING_SHIFT   2
#define CM_TOF_STATUS_PAIRING_MASK    0x00000004u
#define CM_TOF_STATUS_DRAINING_SHIFT  3
#define CM_TOF_STATUS_DRAINING_MASK   0x00000008u
#define CM_TOF_STATUS_SATURATED_SHIFT 8
#define CM_TOF_STATUS_SATURATED_MASK  0x00000100u

/* START and STOP are channels and must differ. Decision class code d is bit
 * d of START_CLASSES and STOP_CLASSES. */
#define CM_TOF_SLOT_START_SHIFT          0
#define CM_TOF_SLOT_START_MASK           0x0000000Fu
#define CM_TOF_SLOT_STOP_SHIFT           4
#define CM_TOF_SLOT_STOP_MASK            0x000000F0u
#define CM_TOF_SLOT_START_CLASSES_SHIFT  8
#define CM_TOF_SLOT_START_CLASSES_MASK   0x00000F00u
#define CM_TOF_SLOT_STOP_CLASSES_SHIFT   12
#define CM_TOF_SLOT_STOP_CLASSES_MASK    0x0000F000u
#define CM_TOF_SLOT_ENABLE_SHIFT         16
#define CM_TOF_SLOT_ENABLE_MASK          0x00010000u

/* T0 is signed, in units of 1/8 cycle. Bin i of a slot counts the pairs with
 * T0 + i 2^W <= T < T0 + (i + 1) 2^W, and both window ends lie within the
 * reach: T0 >= -CM_TOF_REACH and T0 + 128 x 2^W <= CM_TOF_REACH. */
#define CM_TOF_WINDOW_T0_SHIFT     0
#define CM_TOF_WINDOW_T0_MASK      0x0000FFFFu
#define CM_TOF_WINDOW_W_SHIFT      16
#define CM_TOF_WINDOW_W_MASK       0x00070000u
#define CM_TOF_WINDOW_W_MAX        7u
#define CM_TOF_REACH               16384

/* Reset values */
#define CM_TOF_STATUS_RESET        0x00000003u
#define CM_TOF_SLOT_RESET(slot)    (0x00002110u + 0x22u * (unsigned)(slot))
#define CM_TOF_WINDOW_RESET        0x00000000u

/* Edges spent DRAINING after pairing is turned off, and CLEARING after a
 * clear */
#define CM_TOF_DRAIN_EDGES         16u
#define CM_TOF_CLEAR_EDGES         136u

/* Time-of-flight window, one 32-bit saturating word per bin, read only */
#define CM_TOF_BIN_WINDOW          0x1000u
#define CM_TOF_BIN_SLOT_STRIDE     0x0200u
#define CM_TOF_BINS                128u
#define CM_TOF_BIN_MAX             0xFFFFFFFFu
#define CM_TOF_BIN(slot, bin) \
  (CM_TOF_BIN_WINDOW + CM_TOF_BIN_SLOT_STRIDE * (unsigned)(slot) + 4u * (unsigned)(bin))

/* ============================================================================
 * Gain tracking
 * ============================================================================ */
#define CM_GAIN_CTRL               0x0180u
#define CM_GAIN_EDGE               0x0184u
#define CM_GAIN_HALF               0x0188u
#define CM_GAIN_WEIGHT             0x018Cu
#define CM_GAIN_THRESHOLD          0x0190u
#define CM_GAIN_STEP               0x0194u
#define CM_GAIN_LIMIT              0x0198u
#define CM_GAIN_LIVE_BASE          0x01C0u
#define CM_GAIN_LIVE_STRIDE        0x0004u

#define CM_GAIN_LIVE(channel)      (CM_GAIN_LIVE_BASE + CM_GAIN_LIVE_STRIDE * (unsigned)(channel))

/* Every register but GAIN_LIMIT and GAIN_LIVE is written only while
 * STATUS.IDLE is set. ENABLE and the GAIN_LIMIT flags hold one bit per
 * channel. */
#define CM_GAIN_CTRL_ENABLE_SHIFT     0
#define CM_GAIN_CTRL_ENABLE_MASK      0x0000FFFFu
#define CM_GAIN_LIMIT_FLAGS_SHIFT     0
#define CM_GAIN_LIMIT_FLAGS_MASK      0x0000FFFFu

/* E_c is signed, and both window ends E_c - H and E_c + H lie within the
 * signed 21-bit energy range */
#define CM_GAIN_EDGE_SHIFT            0
#define CM_GAIN_EDGE_MASK             0x001FFFFFu
#define CM_GAIN_HALF_SHIFT            0
#define CM_GAIN_HALF_MASK             0x001FFFFFu
#define CM_GAIN_ENERGY_MIN            (-1048576)
#define CM_GAIN_ENERGY_MAX            1048575

/* 1 <= a, b <= K <= CM_GAIN_THRESHOLD_MAX */
#define CM_GAIN_WEIGHT_LOW_SHIFT      0
#define CM_GAIN_WEIGHT_LOW_MASK       0x000000FFu
#define CM_GAIN_WEIGHT_HIGH_SHIFT     8
#define CM_GAIN_WEIGHT_HIGH_MASK      0x0000FF00u
#define CM_GAIN_THRESHOLD_SHIFT       0
#define CM_GAIN_THRESHOLD_MASK        0x0000FFFFu
#define CM_GAIN_THRESHOLD_MAX         32767u

/* S at least 1, M any value */
#define CM_GAIN_STEP_STEP_SHIFT       0
#define CM_GAIN_STEP_STEP_MASK        0x0000FFFFu
#define CM_GAIN_STEP_LIMIT_SHIFT      16
#define CM_GAIN_STEP_LIMIT_MASK       0xFFFF0000u

/* Live gain G and signed accumulator A of a channel */
#define CM_GAIN_LIVE_GAIN_SHIFT       0
#define CM_GAIN_LIVE_GAIN_MASK        0x0000FFFFu
#define CM_GAIN_LIVE_ACCUM_SHIFT      16
#define CM_GAIN_LIVE_ACCUM_MASK       0xFFFF0000u

/* Reset values */
#define CM_GAIN_CTRL_RESET         0x00000000u
#define CM_GAIN_EDGE_RESET         0x00001000u
#define CM_GAIN_HALF_RESET         0x00000400u
#define CM_GAIN_WEIGHT_RESET       0x00000101u
#define CM_GAIN_THRESHOLD_RESET    0x00000040u
#define CM_GAIN_STEP_RESET         0x00400001u
#define CM_GAIN_LIMIT_RESET        0x00000000u
#define CM_GAIN_LIVE_RESET         0x00000100u

/* ============================================================================
 * Interrupt causes (IRQ_STATUS and IRQ_ENABLE)
 * ============================================================================ */
#define CM_IRQ_CFG_ERROR           0
#define CM_IRQ_OVERRUN             1
#define CM_IRQ_UNDERRUN            2
#define CM_IRQ_LATE                3
#define CM_IRQ_EVENT_WATERMARK     4
#define CM_IRQ_EVENT_ERROR         5
#define CM_IRQ_EVENT_DROP          6
#define CM_IRQ_WAVE_WATERMARK      7
#define CM_IRQ_WAVE_ERROR          8
#define CM_IRQ_WAVE_DROP           9
#define CM_IRQ_FAB_DROP            10
#define CM_IRQ_HIST_DROP           11
#define CM_IRQ_LOSS                12
#define CM_IRQ_BANK_DRAINED        13
#define CM_IRQ_MSR_DONE            14
#define CM_IRQ_GAIN_LIMIT          15
#define CM_IRQ_COUNT               16
#define CM_IRQ_BIT(cause)          (1u << (cause))
#define CM_IRQ_ALL_MASK            0x0000FFFFu

/* ============================================================================
 * Ring registers
 * ============================================================================ */
#define CM_EVENT_RING              0x0100u
#define CM_WAVE_RING               0x0140u

#define CM_RING_CTRL               0x00u
#define CM_RING_STATUS             0x04u
#define CM_RING_BASE               0x08u
#define CM_RING_SIZE               0x0Cu
#define CM_RING_WPTR               0x10u
#define CM_RING_RPTR               0x14u
#define CM_RING_WMARK              0x18u
#define CM_RING_DROPS              0x1Cu

#define CM_RING_REG(ring, reg)     ((ring) + (reg))

#define CM_RING_CTRL_ENABLE_SHIFT      0
#define CM_RING_CTRL_ENABLE_MASK       0x00000001u
#define CM_RING_STATUS_ENABLED_SHIFT   0
#define CM_RING_STATUS_ENABLED_MASK    0x00000001u
#define CM_RING_STATUS_STOPPED_SHIFT   1
#define CM_RING_STATUS_STOPPED_MASK    0x00000002u
#define CM_RING_STATUS_DRAINING_SHIFT  2
#define CM_RING_STATUS_DRAINING_MASK   0x00000004u
#define CM_RING_STATUS_ERROR_SHIFT     4
#define CM_RING_STATUS_ERROR_MASK      0x00000030u
#define CM_RING_ADDR_SHIFT             3
#define CM_RING_ADDR_MASK              0xFFFFFFF8u
#define CM_RING_SIZE_MIN               64u

/* ============================================================================
 * Channel registers
 * ============================================================================ */
#define CM_CHANNEL_BASE            0x0400u
#define CM_CHANNEL_STRIDE          0x0040u
#define CM_CHANNEL_COUNT           16u

#define CM_CH_CTRL                 0x00u
#define CM_CH_SAT                  0x04u
#define CM_CH_TRIGGER              0x08u
#define CM_CH_PILEUP               0x0Cu
#define CM_CH_DEAD_TIME            0x10u
#define CM_CH_DEAD_TIME_EFF        0x14u
#define CM_CH_GATE0                0x18u
#define CM_CH_GATE1                0x1Cu
#define CM_CH_ENERGY               0x20u
#define CM_CH_ENERGY_OFFSET        0x24u
#define CM_CH_SCORE_THRESHOLD      0x28u
#define CM_CH_SINKS                0x2Cu
#define CM_CH_TRIGGERS             0x30u
#define CM_CH_LOSSES               0x34u
#define CM_CH_OVERRUNS             0x38u
#define CM_CH_UNDERRUNS            0x3Cu

#define CM_CH_REG(channel, reg) \
  (CM_CHANNEL_BASE + CM_CHANNEL_STRIDE * (unsigned)(channel) + (reg))

#define CM_CH_CTRL_ENABLE_SHIFT          0
#define CM_CH_CTRL_ENABLE_MASK           0x00000001u
#define CM_CH_CTRL_POLARITY_SHIFT        1
#define CM_CH_CTRL_POLARITY_MASK         0x00000002u
#define CM_CH_CTRL_BASELINE_SHIFT_SHIFT  4
#define CM_CH_CTRL_BASELINE_SHIFT_MASK   0x000000F0u
#define CM_CH_CTRL_DERIV_LAG_SHIFT       8
#define CM_CH_CTRL_DERIV_LAG_MASK        0x00000F00u

#define CM_CH_SAT_LOW_SHIFT              0
#define CM_CH_SAT_LOW_MASK               0x00003FFFu
#define CM_CH_SAT_HIGH_SHIFT             16
#define CM_CH_SAT_HIGH_MASK              0x3FFF0000u

#define CM_CH_TRIGGER_THR_SHIFT          0
#define CM_CH_TRIGGER_THR_MASK           0x00003FFFu
#define CM_CH_TRIGGER_REARM_SHIFT        16
#define CM_CH_TRIGGER_REARM_MASK         0x3FFF0000u

#define CM_CH_PILEUP_THR_SHIFT           0
#define CM_CH_PILEUP_THR_MASK            0x00003FFFu

#define CM_CH_DEAD_TIME_SHIFT            0
#define CM_CH_DEAD_TIME_MASK             0x00000FFFu
#define CM_CH_REARM_TIMEOUT_SHIFT        16
#define CM_CH_REARM_TIMEOUT_MASK         0x0FFF0000u
#define CM_CH_DEAD_TIME_EFF_SHIFT        0
#define CM_CH_DEAD_TIME_EFF_MASK         0x00000FFFu

#define CM_CH_GATE0_PRE_SHIFT            0
#define CM_CH_GATE0_PRE_MASK             0x0000001Fu
#define CM_CH_GATE0_SHORT_SHIFT          8
#define CM_CH_GATE0_SHORT_MASK           0x0000FF00u
#define CM_CH_GATE0_LONG_SHIFT           16
#define CM_CH_GATE0_LONG_MASK            0x00FF0000u
#define CM_CH_GATE0_PEAK_WINDOW_SHIFT    24
#define CM_CH_GATE0_PEAK_WINDOW_MASK     0x1F000000u

#define CM_CH_GATE1_TAIL1_SHIFT          0
#define CM_CH_GATE1_TAIL1_MASK           0x000000FFu
#define CM_CH_GATE1_TAIL2_SHIFT          8
#define CM_CH_GATE1_TAIL2_MASK           0x0000FF00u
#define CM_CH_GATE1_SUM_SHIFT_SHIFT      16
#define CM_CH_GATE1_SUM_SHIFT_MASK       0x00070000u
#define CM_CH_GATE1_CFD_FRACTION_SHIFT   24
#define CM_CH_GATE1_CFD_FRACTION_MASK    0xFF000000u

#define CM_CH_ENERGY_GAIN_SHIFT          0
#define CM_CH_ENERGY_GAIN_MASK           0x0000FFFFu
#define CM_CH_ENERGY_SHIFT_SHIFT         16
#define CM_CH_ENERGY_SHIFT_MASK          0x001F0000u

#define CM_CH_ENERGY_OFFSET_SHIFT        0
#define CM_CH_ENERGY_OFFSET_MASK         0x0000FFFFu
#define CM_CH_SCORE_THRESHOLD_SHIFT      0
#define CM_CH_SCORE_THRESHOLD_MASK       0x00FFFFFFu

/* Sink table bit for a class and a sink */
#define CM_CH_SINKS_MASK                 0x00000FFFu
#define CM_CH_SINKS_BIT(class_code, sink) (1u << (3u * (class_code) + (sink)))
#define CM_CH_CAPTURE_LEN_SHIFT          16
#define CM_CH_CAPTURE_LEN_MASK           0x00FF0000u

#define CM_CLASS_GAMMA             0u
#define CM_CLASS_NEUTRON           1u
#define CM_CLASS_PILEUP            2u
#define CM_CLASS_SATURATED         3u

#define CM_SINK_EVENT              0u
#define CM_SINK_WAVEFORM           1u
#define CM_SINK_HISTOGRAM          2u

/* Reset values */
#define CM_CH_CTRL_RESET           0x00000240u
#define CM_CH_SAT_RESET            0x3FFF0000u
#define CM_CH_TRIGGER_RESET        0x00320064u
#define CM_CH_PILEUP_RESET         0x00000064u
#define CM_CH_GATE0_RESET          0x08401008u
#define CM_CH_GATE1_RESET          0x80001810u
#define CM_CH_DEAD_TIME_RESET      0x04000000u
#define CM_CH_ENERGY_RESET         0x00080100u
#define CM_CH_SINKS_RESET          0x003F0249u

/* ============================================================================
 * Event records and waveform entries
 * ============================================================================ */
/* Word 0 of an event record and of a waveform entry header, 64 bits */
#define CM_W0_CHANNEL_SHIFT        0
#define CM_W0_CHANNEL_MASK         0x000000000000000Full
#define CM_W0_CLASS_SHIFT          4
#define CM_W0_CLASS_MASK           0x0000000000000030ull
#define CM_W0_BANK_SHIFT           6
#define CM_W0_BANK_MASK            0x0000000000000040ull
#define CM_W0_SEQ_SHIFT            8
#define CM_W0_SEQ_MASK             0x0000000000FFFF00ull
#define CM_W0_SCORE_SHIFT          24
#define CM_W0_SCORE_MASK           0x0000FFFFFF000000ull
#define CM_W0_MODEL_CLASS_SHIFT    61
#define CM_W0_MODEL_CLASS_MASK     0x6000000000000000ull

/* Stamp of an event record, sample count N of a waveform entry */
#define CM_EVENT_W0_STAMP_SHIFT    48
#define CM_EVENT_W0_STAMP_MASK     0x1FFF000000000000ull
#define CM_WAVE_W0_SAMPLES_SHIFT   48
#define CM_WAVE_W0_SAMPLES_MASK    0x01FF000000000000ull

/* ============================================================================
 * Histogram window
 * ============================================================================ */
#define CM_HIST_WINDOW             0x4000u
#define CM_HIST_BINS               64u
#define CM_HIST_BIN_MASK           0x00FFFFFFu
#define CM_HIST_BIN(score_bin, energy_bin) \
  (CM_HIST_WINDOW + 4u * (CM_HIST_BINS * (unsigned)(score_bin) + (unsigned)(energy_bin)))

/* ============================================================================
 * Model window
 * ============================================================================ */
#define CM_MODEL_WINDOW            0x8000u
#define CM_MODEL_TREE_STRIDE       0x0200u
#define CM_MODEL_LEAF_OFFSET       0x0100u
#define CM_MODEL_NODES             63u
#define CM_MODEL_LEAF_PAIRS        32u

#define CM_MODEL_NODE(tree, node) \
  (CM_MODEL_WINDOW + CM_MODEL_TREE_STRIDE * (unsigned)(tree) + 4u * (unsigned)(node))
#define CM_MODEL_LEAF(tree, pair)                                              \
  (CM_MODEL_WINDOW + CM_MODEL_TREE_STRIDE * (unsigned)(tree) + CM_MODEL_LEAF_OFFSET + \
   4u * (unsigned)(pair))

#define CM_NODE_RATIO_SHIFT        24
#define CM_NODE_RATIO_MASK         0x01000000u
#define CM_NODE_FEATURE_I_SHIFT    21
#define CM_NODE_FEATURE_I_MASK     0x00E00000u
#define CM_NODE_THRESHOLD_SHIFT    0
#define CM_NODE_THRESHOLD_MASK     0x001FFFFFu
#define CM_NODE_FEATURE_J_SHIFT    18
#define CM_NODE_FEATURE_J_MASK     0x001C0000u
#define CM_NODE_K_SHIFT            14
#define CM_NODE_K_MASK             0x0003C000u
#define CM_NODE_C_SHIFT            2
#define CM_NODE_C_MASK             0x00003FFCu

#define CM_LEAF0_SHIFT             0
#define CM_LEAF0_MASK              0x0000FFFFu
#define CM_LEAF1_SHIFT             16
#define CM_LEAF1_MASK              0xFFFF0000u

#endif /* CM_REGS_H */
