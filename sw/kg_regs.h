/* Kirkcaldy-GNSS baseband: register map and DMA record layouts (doc/registers.rst) */
#ifndef KG_REGS_H
#define KG_REGS_H

#include <stdint.h>

/* Byte offsets from the block's base address. Every register is 32 bits wide
 * and must be accessed as an aligned word. */

/* Global */
#define KG_ID                     0x0000u
#define KG_VERSION                0x0004u
#define KG_CONTROL                0x0008u
#define KG_STATUS                 0x000Cu
#define KG_IRQ_ENABLE             0x0010u
#define KG_IRQ_PENDING            0x0014u
#define KG_TIME_LO                0x0018u
#define KG_TIME_HI                0x001Cu
#define KG_PPS_LO                 0x0020u
#define KG_PPS_HI                 0x0024u
#define KG_PPS_PHASE              0x0028u
#define KG_CHAN_ACTIVE_LO         0x0030u
#define KG_CHAN_ACTIVE_HI         0x0034u
#define KG_STATUS_EXT             0x0040u
#define KG_IRQ_ENABLE_EXT         0x0044u
#define KG_IRQ_PENDING_EXT        0x0048u

#define KG_ID_VALUE               0x4B474E53u
#define KG_VERSION_MAJOR(v)       (((v) >> 24) & 0xFFu)
#define KG_VERSION_MINOR(v)       (((v) >> 16) & 0xFFu)
#define KG_VERSION_ENGINES(v)     (((v) >> 8) & 0xFFu)
#define KG_VERSION_CHANNELS(v)    ((v) & 0xFFu)

#define KG_CONTROL_IRQ_EN         (1u << 0)

/* STATUS, IRQ_ENABLE and IRQ_PENDING bits, one per event */
#define KG_ST_FE_E1_BLANK         (1u << 0)
#define KG_ST_FE_E1_ADC_SAT       (1u << 1)
#define KG_ST_FE_E1_EXTRA         (1u << 2)
#define KG_ST_FE_E1_MISSING       (1u << 3)
#define KG_ST_FE_E5A_BLANK        (1u << 4)
#define KG_ST_FE_E5A_ADC_SAT      (1u << 5)
#define KG_ST_FE_E5A_EXTRA        (1u << 6)
#define KG_ST_FE_E5A_MISSING      (1u << 7)
#define KG_ST_CORR_SAT            (1u << 8)
#define KG_ST_CORR_OVERRUN        (1u << 9)
#define KG_ST_CORR_STALE_DROP     (1u << 10)
#define KG_ST_CORR_LATE_CMD       (1u << 11)
#define KG_ST_TRK_HANDOVER_REJECT (1u << 12)
#define KG_ST_TRK_SYNC            (1u << 13)
#define KG_ST_TRK_REACQ           (1u << 14)
#define KG_ST_TRK_LOCK_LOST       (1u << 15)
#define KG_ST_TRK_SLIP            (1u << 16)
#define KG_ST_TRK_STALE_DROP      (1u << 17)
#define KG_ST_ACQ_LOAD_DROPPED    (1u << 18)
#define KG_ST_ACQ_QUEUE_FULL      (1u << 19)
#define KG_ST_ACQ_JOB_DONE        (1u << 20)
#define KG_ST_MEAS_RECORD_DROP    (1u << 21)
#define KG_ST_MEAS_SNAP_OVERFLOW  (1u << 22)
#define KG_ST_MEAS_PPS            (1u << 23)
#define KG_ST_MEAS_EPOCH          (1u << 24)
#define KG_ST_MEAS_RING           (1u << 25)
#define KG_ST_PROMPT_RING         (1u << 26)
#define KG_ST_MEAS_RING_HALT      (1u << 27)
#define KG_ST_PROMPT_RING_HALT    (1u << 28)
#define KG_ST_MEAS_RING_DROP      (1u << 29)
#define KG_ST_PROMPT_RING_DROP    (1u << 30)
#define KG_ST_HANDOVER_DONE       (1u << 31)

/* Unit parameter words */
#define KG_FE_PARAM_E1(n)         (0x0100u + 4u * (n)) /* n = 0..7 */
#define KG_FE_PARAM_E5A(n)        (0x0120u + 4u * (n)) /* n = 0..7 */
#define KG_TRK_PARAM(n)           (0x0140u + 4u * (n)) /* n = 0..15 */
#define KG_ACQ_PARAM(n)           (0x0180u + 4u * (n)) /* n = 0..7 */
#define KG_MEAS_PARAM(n)          (0x01A0u + 4u * (n)) /* n = 0..3 */

/* Tracking parameter words 3, 4 and 6 (a field left at zero takes its default) */
#define KG_TRK_P3_PULLIN_LIMIT(x)   (((uint32_t)(x) & 0xFFu) << 8)  /* 100 ms units */
#define KG_TRK_P4_STEPUP_WINDOWS(x) (((uint32_t)(x) & 0xFFu) << 16)
#define KG_TRK_P6_DWELL(ms)         (((uint32_t)(ms) - 1u) & 0x3u)
#define KG_TRK_P6_ROUNDS(r)         ((((uint32_t)(r) - 1u) & 0xFu) << 2)
#define KG_TRK_P6_M(m)              (((uint32_t)(m) & 0xFu) << 6)
#define KG_TRK_P6_N(n)              (((uint32_t)(n) & 0xFu) << 10)
#define KG_TRK_P6_THRESHOLD(x)      (((uint32_t)(x) & 0xFFFFu) << 14) /* 8.8 */

/* Acquisition parameter words 0, 2 and 3 (word 1 is the nominal code rate) */
#define KG_ACQ_P0_SHIFT(k, sh)      (((uint32_t)(sh) & 0x3Fu) << (8u * ((uint32_t)(k) & 0x3u))) /* dwell k + 1 ms */
#define KG_ACQ_P2_BATCHES(n)        ((uint32_t)(n) & 0xFFFFu) /* 0: whole code */
#define KG_ACQ_P2_TOLERANCE(n)      (((uint32_t)(n) & 0xFu) << 16)
#define KG_ACQ_P3_SAMPLE_DELAY(d)   ((uint32_t)(d) & 0xFFu)

#define KG_MEAS_P0_GRID_EN        (1u << 0)
#define KG_MEAS_P0_PPS_ALIGN      (1u << 1)
#define KG_MEAS_P1_OFFSET_MASK    0x00FFFFFFu
#define KG_MEAS_P2_HOLD_MASK      0x0000001Fu

/* Event counters, same order as STATUS bits 0..24; a write clears one */
#define KG_EVENT_COUNT(bit)       (0x0200u + 4u * (bit))

/* STATUS_EXT, IRQ_ENABLE_EXT and IRQ_PENDING_EXT bits, and their counters */
#define KG_STX_FE_E1_BLANK_PULSE  (1u << 0)
#define KG_STX_FE_E1_NOTCH        (1u << 1)
#define KG_STX_FE_E5A_BLANK_PULSE (1u << 2)
#define KG_STX_FE_E5A_NOTCH       (1u << 3)
#define KG_STX_COH_STALE          (1u << 4)
#define KG_STX_COH_SET_MIX        (1u << 5)
#define KG_EXT_COUNT(bit)         (0x0280u + 4u * (bit))

/* DMA rings: 0 measurements, 1 prompts */
#define KG_RING_MEAS              0u
#define KG_RING_PROMPT            1u
#define KG_RING_BASE_OF(r)        (0x0400u + 0x40u * (r))
#define KG_RING_CTRL(r)           (KG_RING_BASE_OF(r) + 0x00u)
#define KG_RING_BASE(r)           (KG_RING_BASE_OF(r) + 0x04u)
#define KG_RING_SIZE(r)           (KG_RING_BASE_OF(r) + 0x08u)
#define KG_RING_HEAD_ADDR(r)      (KG_RING_BASE_OF(r) + 0x0Cu)
#define KG_RING_TAIL(r)           (KG_RING_BASE_OF(r) + 0x10u)
#define KG_RING_HEAD(r)           (KG_RING_BASE_OF(r) + 0x14u)
#define KG_RING_STATUS(r)         (KG_RING_BASE_OF(r) + 0x18u)
#define KG_RING_SEQ(r)            (KG_RING_BASE_OF(r) + 0x1Cu)
#define KG_RING_DROP_FULL(r)      (KG_RING_BASE_OF(r) + 0x20u)
#define KG_RING_DROP_FIFO(r)      (KG_RING_BASE_OF(r) + 0x24u)
#define KG_RING_COAL_COUNT(r)     (KG_RING_BASE_OF(r) + 0x28u)
#define KG_RING_COAL_TIME(r)      (KG_RING_BASE_OF(r) + 0x2Cu)

#define KG_RING_CTRL_ENABLE       (1u << 0)
#define KG_RING_STATUS_HALTED     (1u << 0)
#define KG_RING_STATUS_RUNNING    (1u << 1)
#define KG_RING_STATUS_RESP(s)    (((s) >> 2) & 0x3u)
#define KG_RING_STATUS_BUSY       (1u << 4)

/* Channel configuration: shadow at 0x1000, active copy and state at 0x2000 */
#define KG_CHAN_SHADOW(c, w)      (0x1000u + 0x40u * (c) + 4u * (w)) /* w = 0..7 */
#define KG_CHAN_COMMIT(c)         (0x1000u + 0x40u * (c) + 0x3Cu)
#define KG_CHAN_ACTIVE(c, w)      (0x2000u + 0x40u * (c) + 4u * (w)) /* w = 0..7 */
#define KG_CHAN_STATE(c)          (0x2000u + 0x40u * (c) + 0x20u)
#define KG_CHAN_CN0_SLIPS(c)      (0x2000u + 0x40u * (c) + 0x24u)

/* Channel state word and C/N0 word */
#define KG_CHAN_STATE_MASK        0x7u /* kg_chan_state_e */
#define KG_CHAN_STATE_SYNCED      (1u << 3)
#define KG_CHAN_STATE_PHASE_LOCK  (1u << 4)
#define KG_CHAN_STATE_COAST_SEEN  (1u << 5)
#define KG_CHAN_STATE_SAT_SEEN    (1u << 6)
#define KG_CHAN_STATE_TI_MASK     (0x7u << 8)
#define KG_CHAN_STATE_TI_STEP(s)  (((s) >> 8) & 0x7u)
#define KG_CHAN_STATE_ACTIVE      (1u << 15)
#define KG_CHAN_STATE_GEN_MASK    (0xFFu << 16)
#define KG_CHAN_STATE_GEN(s)      (((s) >> 16) & 0xFFu)
#define KG_CHAN_CN0(s)            ((s) & 0xFFFFu) /* 2^-8 dB-Hz */
#define KG_CHAN_SLIPS(s)          (((s) >> 16) & 0xFFFFu)

/* Channel states, in state word bits 2:0 and the record's state field */
#define KG_CHAN_IDLE              0u
#define KG_CHAN_PULL_IN           1u
#define KG_CHAN_SEC_SYNC          2u
#define KG_CHAN_TRACK             3u
#define KG_CHAN_COAST             4u
#define KG_CHAN_REACQ             5u

/* Configuration word 0 */
#define KG_CFG0_BAND_E5A          (1u << 0)
#define KG_CFG0_CODE_SLOT(x)      (((uint32_t)(x) & 0x1Fu) << 8)
#define KG_CFG0_LFSR_SET(x)       (((uint32_t)(x) & 0x7u) << 16)
#define KG_CFG0_PARTNER(x)        (((uint32_t)(x) & 0x3Fu) << 24)
/* Words 1 and 2: seeds A in bits 13:0, B in bits 29:16 */
#define KG_CFG_SEEDS(a, b)        (((uint32_t)(a) & 0x3FFFu) | (((uint32_t)(b) & 0x3FFFu) << 16))
/* Word 3: standard tap set VE, E, L, VL, signed sixty-fourths of a chip, negative toward early */
#define KG_CFG3_OFFSETS(ve, e, l, vl)                                                        \
  (((uint32_t)(ve) & 0xFFu) | (((uint32_t)(e) & 0xFFu) << 8) | (((uint32_t)(l) & 0xFFu) << 16) | \
   (((uint32_t)(vl) & 0xFFu) << 24))
/* Word 4 */
#define KG_CFG4_SEC_LEN_PILOT(x)  ((uint32_t)(x) & 0x7Fu)
#define KG_CFG4_SEC_LEN_DATA(x)   (((uint32_t)(x) & 0x7Fu) << 8)
#define KG_CFG4_BAND_OFFSET(x)    (((uint32_t)(x) & 0xFFFFu) << 16)
/* Word 5 */
#define KG_CFG5_TI_TARGET(x)      ((uint32_t)(x) & 0x7u)
#define KG_CFG5_COAST_LIMIT(x)    (((uint32_t)(x) & 0xFFu) << 8)
#define KG_CFG5_PLL_THIRD_ORDER   (1u << 16)
#define KG_CFG5_DLL_SECOND_ORDER  (1u << 17)
#define KG_CFG5_SYNC_MAX_ERRORS(x) (((uint32_t)(x) & 0x1Fu) << 24)
/* Word 6: multipath tap set E, NE, NL, L, signed sixty-fourths of a chip */
#define KG_CFG6_OFFSETS(e, ne, nl, l)                                                        \
  (((uint32_t)(e) & 0xFFu) | (((uint32_t)(ne) & 0xFFu) << 8) | (((uint32_t)(nl) & 0xFFu) << 16) | \
   (((uint32_t)(l) & 0xFFu) << 24))
/* Word 7 */
#define KG_CFG7_DLL_MODE(x)       ((uint32_t)(x) & 0x3u)
#define KG_CFG7_MP_ENTRY_WINDOWS(x) (((uint32_t)(x) & 0xFFu) << 8)
#define KG_CFG7_DLL_GAIN(x)       (((uint32_t)(x) & 0xFFFFu) << 16) /* 4.12 chips */
#define KG_DLL_STANDARD           0u
#define KG_DLL_NARROW             1u
#define KG_DLL_DOUBLE_DELTA       2u

/* Commands, handover and acquisition */
#define KG_CMD_CARR_CYCLES        0x3000u
#define KG_CMD_CARR_PHASE         0x3004u
#define KG_CMD_CARR_RATE          0x3008u
#define KG_CMD_CODE_FRAC          0x300Cu
#define KG_CMD_CODE_RATE          0x3010u
#define KG_CMD_CODE_POS           0x3014u /* chip 13:0, secondary index 22:16 */
#define KG_CMD_CODE_PERIOD        0x3018u
#define KG_CMD_APPLY_TICK         0x301Cu
#define KG_CMD_ISSUE              0x3020u
#define KG_CMD_LAST_TICK          0x3024u
#define KG_CMD_WORD(k)            (0x3000u + 4u * (k)) /* k = 0..6, CARR_CYCLES to CODE_PERIOD */
#define KG_CMD_ISSUE_CHAN(c)      ((uint32_t)(c) & 0x3Fu)
#define KG_CMD_ISSUE_STOP         (1u << 8)
#define KG_CMD_ISSUE_TIMED        (1u << 9)

#define KG_HO_REQ                 0x3040u
#define KG_HO_STATUS              0x3044u
#define KG_HO_REQ_VALUE(target, source) (((uint32_t)(target) & 0x3Fu) | (((uint32_t)(source) & 0x3Fu) << 8))
#define KG_HO_STATUS_DONE         (1u << 31)
#define KG_HO_STATUS_TARGET(s)    (((s) >> 8) & 0x3Fu)
#define KG_HO_STATUS_CODE(s)      ((s) & 0x3u) /* 0 done, 1 not synced, 2 bad band, 3 bad offset */

#define KG_ACQ_JOB(n)             (0x3080u + 4u * (n)) /* n = 0..3 */
#define KG_ACQ_SUBMIT             0x3090u
#define KG_ACQ_STATUS             0x3094u
#define KG_ACQ_RESULT(n)          (0x30A0u + 4u * (n)) /* n = 0..5 */
#define KG_ACQ_POP                0x30B8u
#define KG_ACQ_STATUS_REFUSED     (1u << 0)
#define KG_ACQ_STATUS_RESULT      (1u << 1)
#define KG_ACQ_STATUS_COUNT(s)    (((s) >> 8) & 0xFu)
#define KG_ACQ_STATUS_DROPS(s)    (((s) >> 16) & 0xFFFFu)

/* ACQ_JOB0 and ACQ_JOB1 */
#define KG_ACQ_JOB0_ID(x)         ((uint32_t)(x) & 0xFFu)
#define KG_ACQ_JOB0_AIDED         (1u << 8)
#define KG_ACQ_JOB0_LOAD          (1u << 9)
#define KG_ACQ_JOB0_CHAN(x)       (((uint32_t)(x) & 0x3Fu) << 10)
#define KG_ACQ_JOB0_GEN(x)        (((uint32_t)(x) & 0xFFu) << 16)
#define KG_ACQ_JOB0_CODE_SLOT(x)  (((uint32_t)(x) & 0x1Fu) << 24)
#define KG_ACQ_JOB1_HALF_CHIP(x)  ((uint32_t)(x) & 0x3FFFu)
#define KG_ACQ_JOB1_DWELL(ms)     ((((uint32_t)(ms) - 1u) & 0x3u) << 16)
#define KG_ACQ_JOB1_ROUNDS(r)     ((((uint32_t)(r) - 1u) & 0xFu) << 20)
#define KG_ACQ_JOB1_M(m)          (((uint32_t)(m) & 0xFu) << 24)
#define KG_ACQ_JOB1_N(n)          (((uint32_t)(n) & 0xFu) << 28)
/* ACQ_RESULT0, 1 and 3 */
#define KG_ACQ_RES_DETECTED       (1u << 0)
#define KG_ACQ_RES_VERIFIED       (1u << 1)
#define KG_ACQ_RES_CHAN(s)        (((s) >> 8) & 0x3Fu)
#define KG_ACQ_RES_GEN(s)         (((s) >> 16) & 0xFFu)
#define KG_ACQ_RES_ID(s)          (((s) >> 24) & 0xFFu)
#define KG_ACQ_RES_HALF_CHIP(s)   ((s) & 0x3FFFu)
#define KG_ACQ_RES_PEAK(s)        ((s) & 0xFFFFFFu)

/* Windows onto unit tables and RAMs: byte offset 4 * word address */
#define KG_WIN_CODE               0x040000u
#define KG_WIN_LOOP_TABLE         0x080000u
#define KG_WIN_FE_E1              0x0C0000u
#define KG_WIN_FE_E5A             0x100000u
#define KG_WIN_ACQ_MAP            0x140000u
#define KG_WIN_WORD(win, a)       ((win) + 4u * (uint32_t)(a))

/* Code window: code RAM at word 0, secondary RAM and LFSR tap table */
#define KG_CODE_WIN_SEC           0x2000u
#define KG_CODE_WIN_LFSR          0x2100u

/* Loop table window: band 0 E1 or 1 E5a, T_I step, slot 0..8 */
#define KG_LOOP_WORD(band, ti, slot) \
  ((((uint32_t)(band) & 0x1u) << 7) | (((uint32_t)(ti) & 0x7u) << 4) | ((uint32_t)(slot) & 0xFu))
#define KG_LOOP_SLOTS_USED        9u

/* Acquisition map window: unit status and the last result, word addresses */
#define KG_ACQ_WIN_STATUS         0x1004u
#define KG_ACQ_WIN_DWELL_START    0x1005u
#define KG_ACQ_WIN_RESULT(n)      (0x1008u + (uint32_t)(n)) /* n = 0..4 */
#define KG_ACQ_WIN_QUEUE_COUNT(s) (((s) >> 24) & 0xFFu)
#define KG_ACQ_WIN_JOB_ID(s)      (((s) >> 16) & 0xFFu)
#define KG_ACQ_WIN_JOB_RUNNING    (1u << 8)
#define KG_ACQ_WIN_RES_ID(s)      ((s) & 0xFFu)
#define KG_ACQ_WIN_RES_DETECTED   (1u << 8)
#define KG_ACQ_WIN_RES_VERIFIED   (1u << 9)
#define KG_ACQ_WIN_RES_CHAN(s)    (((s) >> 16) & 0x3Fu)
#define KG_ACQ_WIN_RES_GEN(s)     (((s) >> 24) & 0xFFu)

/* Front-end parameter words: 0 control, 1 AGC, 2 and 3 blanking, 4 to 7 notches */
#define KG_FE_WORD_CONTROL        0u
#define KG_FE_WORD_AGC            1u
#define KG_FE_WORD_BLANK          2u
#define KG_FE_WORD_BLANK_HOLD     3u

/* Front-end AGC parameter word 1 */
#define KG_FE_AGC_WINDOW(w)       ((uint32_t)(w) & 0x1Fu)              /* 2^w ticks, 11..24 */
#define KG_FE_AGC_BLANK_LIMIT(n)  (((uint32_t)(n) & 0x7u) << 5)        /* 2^-(1+n) blanked */
#define KG_FE_AGC_TARGET(t)       (((uint32_t)(t) & 0xFFFu) << 8)      /* 2^-12 full scale */
#define KG_FE_AGC_TOLERANCE(t)    (((uint32_t)(t) & 0xFFu) << 24)      /* 2^-12 */
/* Front-end window words and the blanking parameter words 2 and 3 */
#define KG_FE_BLANK_SAMPLES       0x30u
#define KG_FE_BLANK_PULSES        0x31u
#define KG_FE_WIN_GAIN            0x20u
#define KG_FE_BLANK_ENABLE        (1u << 0)
#define KG_FE_BLANK_CLEAR         (1u << 1)
#define KG_FE_BLANK_WINDOW(w)     ((((uint32_t)(w) - 1u) & 0xFu) << 8)  /* w = 1..16 */
#define KG_FE_BLANK_MIN_COUNT(k)  (((uint32_t)(k) & 0x1Fu) << 16)
#define KG_FE_BLANK_PRE(p)        (((uint32_t)(p) & 0xFu) << 24)       /* p = 0..15 */
#define KG_FE_BLANK_HOLD(h)       ((uint32_t)(h) & 0xFFFFu)
/* Front-end notch filters: words 4 and 5 (first), 6 and 7 (second) */
#define KG_FE_NOTCH_CTRL(k)       (4u + 2u * (k))  /* k = 0, 1 */
#define KG_FE_NOTCH_START(k)      (5u + 2u * (k))  /* 2^-32 cycle per sample */
#define KG_FE_NOTCH_ENABLE        (1u << 0)
#define KG_FE_NOTCH_FREEZE        (1u << 1)
#define KG_FE_NOTCH_RADIUS(k)     (((uint32_t)(k) & 0xFu) << 4)   /* r = 1 - 2^-k */
#define KG_FE_NOTCH_STEP(s)       (((uint32_t)(s) & 0x1Fu) << 8)  /* gradient >> s */
#define KG_FE_NOTCH_WINDOW(w)     (((uint32_t)(w) & 0x1Fu) << 16) /* 2^w samples */
#define KG_FE_NOTCH_DEPTH(d)      (((uint32_t)(d) & 0xFu) << 24)  /* 2^d power ratio */
#define KG_FE_NOTCH_GAIN(g)       (((uint32_t)(g) & 0x7u) << 29)  /* output x 2^g */
/* Notch k in the front-end window, word addresses */
#define KG_FE_WIN_NOTCH_FREQ(k)   (0x40u + 0x10u * (k))
#define KG_FE_WIN_NOTCH_STATUS(k) (0x41u + 0x10u * (k))
#define KG_FE_WIN_NOTCH_PIN(k)    (0x42u + 0x10u * (k))
#define KG_FE_WIN_NOTCH_POUT(k)   (0x43u + 0x10u * (k))
#define KG_FE_NOTCH_CONVERGED     (1u << 0)
#define KG_FE_NOTCH_CONVERGE_COUNT(s) (((s) >> 8) & 0xFFu)
#define KG_FE_NOTCH_LOSS_COUNT(s) (((s) >> 16) & 0xFFu)

/* DMA records, as they lie in little-endian host memory */

/* Measurement record, 64 bytes. kind 0 is the epoch header, kind 1 a channel */
typedef struct {
  uint8_t flags;
  uint8_t gen;
  uint8_t chan;
  uint8_t kind;
  uint32_t seq;
  uint64_t time_tick;
  uint64_t code_phase;
  uint64_t carr_phase;
  uint32_t code_rate;
  int32_t carr_rate;
  uint16_t epoch;
  uint8_t ti_step;
  uint8_t state;
  uint16_t slip_count;
  uint16_t cn0;
  uint64_t pps_stamp;
  uint32_t reserved0;
  uint16_t reserved1;
  uint8_t reserved2;
  uint8_t tap_set;
} kg_meas_rec_t;

#define KG_REC_KIND_HEADER        0u
#define KG_REC_KIND_CHANNEL       1u
#define KG_REC_KIND_PROMPT        2u

#define KG_MEAS_FLAG_VALID        (1u << 0)
#define KG_MEAS_FLAG_PHASE_LOCK   (1u << 1)
#define KG_MEAS_FLAG_SYNCED       (1u << 2)
#define KG_MEAS_FLAG_COAST        (1u << 3)
#define KG_MEAS_FLAG_SAT          (1u << 4)
#define KG_MEAS_FLAG_E5A          (1u << 5)
#define KG_MEAS_FLAG_SLIP_SUSPECT (1u << 6)
#define KG_MEAS_FLAG_UNRESOLVED   (1u << 7)
#define KG_MEAS_TAP_SET_MULTIPATH (1u << 0)
#define KG_HDR_FLAG_PPS_PHASE(f)  ((f) & 0x3u)
#define KG_HDR_FLAG_PPS_SEEN      (1u << 2)

#define KG_CODE_PHASE_PERIOD(p)   ((uint16_t)((p) >> 48))
#define KG_CODE_PHASE_SEC(p)      ((uint8_t)(((p) >> 40) & 0x7Fu))
#define KG_CODE_PHASE_CHIP(p)     ((uint16_t)(((p) >> 24) & 0x3FFFu))
#define KG_CODE_PHASE_FRAC(p)     ((uint32_t)((p) & 0xFFFFFFu)) /* 2^-24 chip */

/* Prompt record, 32 bytes */
typedef struct {
  uint8_t sec_chip;
  uint8_t gen;
  uint8_t chan;
  uint8_t kind;
  uint32_t seq;
  int32_t pilot_i;
  uint32_t tick;
  int32_t data_i;
  int32_t pilot_q;
  uint32_t reserved;
  int32_t data_q;
} kg_prompt_rec_t;

_Static_assert(sizeof(kg_meas_rec_t) == 64, "measurement record is 64 bytes");
_Static_assert(sizeof(kg_prompt_rec_t) == 32, "prompt record is 32 bytes");

#endif /* KG_REGS_H */
