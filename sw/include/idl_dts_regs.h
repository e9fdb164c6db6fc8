/*
 * idl_dts_regs.h: register map and trace stream constants of the Idyll-DTS debug and trace
 * subsystem, for software that sees the block through its APB4 register space.
 *
 * Register names, offsets and fields follow doc/registers.rst; stream constants follow
 * doc/stream.rst and use the names of the RTL package rtl/pkg/idl_pkg.sv with an IDL_
 * prefix. Offsets are byte offsets inside a 4 KiB frame; a register's address in the
 * block is IDL_REG_ADDR(frame, offset). Field masks are in place (already shifted):
 * IDL_GET(IDL_SINK_CTRL_MODE, v) extracts a field, IDL_PREP(IDL_SINK_CTRL_MODE, x) places one.
 *
 * Hand-written, C99, no dependencies.
 */
#ifndef IDL_DTS_REGS_H
#define IDL_DTS_REGS_H

/* ------------------------------------------------------------------------------------------
 * Field helpers
 * ---------------------------------------------------------------------------------------- */
#define IDL_GET(field, v)   ((((v) + 0u) & field##_MASK) >> field##_SHIFT)
#define IDL_PREP(field, x)  ((((x) + 0u) << field##_SHIFT) & field##_MASK)

/* ------------------------------------------------------------------------------------------
 * Register space: 32 frames of 4 KiB, PADDR[16:12] selects the frame
 * ---------------------------------------------------------------------------------------- */
#define IDL_REG_SPACE_BYTES   0x20000u   /* PADDR[16:0] */
#define IDL_FRAME_BYTES       0x1000u    /* one frame */
#define IDL_FRAME_SHIFT       12u
#define IDL_NUM_FRAMES        32u

#define IDL_FRAME_BASE(f)     ((unsigned long)(f) << IDL_FRAME_SHIFT)
#define IDL_REG_ADDR(f, ofs)  (IDL_FRAME_BASE(f) + (unsigned long)(ofs))

/* Frame index of each unit (idl_pkg FRAME_*) */
#define IDL_FRAME_ID          0u    /* ID, configuration discovery, interrupts (system) */
#define IDL_FRAME_TS          1u    /* timestamp generator (trace) */
#define IDL_FRAME_FUNNEL      2u    /* funnel (trace) */
#define IDL_FRAME_SINK        3u    /* on-chip sink (trace) */
#define IDL_FRAME_MSINK       4u    /* memory sink (system) */
#define IDL_FRAME_TRIG        5u    /* trigger unit (system) */
#define IDL_FRAME_CTM         6u    /* cross-trigger matrix and run control (system) */
#define IDL_FRAME_PWR         7u    /* power and clock controller (system) */
#define IDL_FRAME_SYSSRC      8u    /* system message source (system) */
#define IDL_FRAME_DAP         9u    /* debug access port status (system) */
#define IDL_FRAME_TPORT       10u   /* trace port and replicator filters (trace) */
#define IDL_FRAME_AUTH        11u   /* debug authentication (system), doc/auth.rst */
#define IDL_FRAME_ITE0        16u   /* instruction trace encoder of core i: 16 + i */
#define IDL_FRAME_BTE0        20u   /* bus trace encoder of tap j: 20 + j */
#define IDL_FRAME_PMU0        24u   /* performance monitor of tap j: 24 + j */

#define IDL_FRAME_ITE(i)      (IDL_FRAME_ITE0 + (unsigned)(i))
#define IDL_FRAME_BTE(j)      (IDL_FRAME_BTE0 + (unsigned)(j))
#define IDL_FRAME_PMU(j)      (IDL_FRAME_PMU0 + (unsigned)(j))

#define IDL_FRAME_ID_BASE     IDL_FRAME_BASE(IDL_FRAME_ID)       /* 0x00000 */
#define IDL_FRAME_TS_BASE     IDL_FRAME_BASE(IDL_FRAME_TS)       /* 0x01000 */
#define IDL_FRAME_FUNNEL_BASE IDL_FRAME_BASE(IDL_FRAME_FUNNEL)   /* 0x02000 */
#define IDL_FRAME_SINK_BASE   IDL_FRAME_BASE(IDL_FRAME_SINK)     /* 0x03000 */
#define IDL_FRAME_MSINK_BASE  IDL_FRAME_BASE(IDL_FRAME_MSINK)    /* 0x04000 */
#define IDL_FRAME_TRIG_BASE   IDL_FRAME_BASE(IDL_FRAME_TRIG)     /* 0x05000 */
#define IDL_FRAME_CTM_BASE    IDL_FRAME_BASE(IDL_FRAME_CTM)      /* 0x06000 */
#define IDL_FRAME_PWR_BASE    IDL_FRAME_BASE(IDL_FRAME_PWR)      /* 0x07000 */
#define IDL_FRAME_SYSSRC_BASE IDL_FRAME_BASE(IDL_FRAME_SYSSRC)   /* 0x08000 */
#define IDL_FRAME_DAP_BASE    IDL_FRAME_BASE(IDL_FRAME_DAP)      /* 0x09000 */
#define IDL_FRAME_TPORT_BASE  IDL_FRAME_BASE(IDL_FRAME_TPORT)    /* 0x0A000 */
#define IDL_FRAME_ITE_BASE(i) IDL_FRAME_BASE(IDL_FRAME_ITE(i))   /* 0x10000 + 0x1000 i */
#define IDL_FRAME_BTE_BASE(j) IDL_FRAME_BASE(IDL_FRAME_BTE(j))   /* 0x14000 + 0x1000 j */
#define IDL_FRAME_PMU_BASE(j) IDL_FRAME_BASE(IDL_FRAME_PMU(j))   /* 0x18000 + 0x1000 j */

/* Limits of the register map (fixed in every configuration) */
#define IDL_MAX_CORES         4u
#define IDL_MAX_TAPS          4u
#define IDL_MAX_SOURCES       9u    /* funnel inputs: NUM_CORES + NUM_TAPS + 1 */

/* ------------------------------------------------------------------------------------------
 * Frame 0: ID and discovery (system domain)
 * ---------------------------------------------------------------------------------------- */
#define IDL_ID                0x000u   /* RO */
#define IDL_ID_VALUE          0x49445453u   /* "IDTS" (idl_pkg ID_VALUE) */

#define IDL_VERSION           0x004u   /* RO */
#define IDL_VERSION_MINOR_SHIFT   0u
#define IDL_VERSION_MINOR_MASK    0x0000FFFFu
#define IDL_VERSION_MAJOR_SHIFT   16u
#define IDL_VERSION_MAJOR_MASK    0xFFFF0000u
#define IDL_VERSION_VALUE     0x00010000u   /* 1.0 (idl_pkg VERSION_VALUE) */

#define IDL_CFG0              0x008u   /* RO */
#define IDL_CFG0_NUM_CORES_SHIFT        0u
#define IDL_CFG0_NUM_CORES_MASK         0x0000000Fu
#define IDL_CFG0_RETIRE_WIDTH_SHIFT     4u
#define IDL_CFG0_RETIRE_WIDTH_MASK      0x000000F0u
#define IDL_CFG0_NUM_TAPS_SHIFT         8u
#define IDL_CFG0_NUM_TAPS_MASK          0x00000F00u
#define IDL_CFG0_NUM_SOURCES_SHIFT      12u
#define IDL_CFG0_NUM_SOURCES_MASK       0x0000F000u
#define IDL_CFG0_MAX_OUTSTANDING_SHIFT  16u
#define IDL_CFG0_MAX_OUTSTANDING_MASK   0x00FF0000u
#define IDL_CFG0_DICT_ENTRIES_SHIFT     24u
#define IDL_CFG0_DICT_ENTRIES_MASK      0xFF000000u

#define IDL_CFG1              0x00Cu   /* RO */
#define IDL_CFG1_FUNNEL_BYTES_SHIFT     0u      /* FUNNEL_W in bytes */
#define IDL_CFG1_FUNNEL_BYTES_MASK      0x000000FFu
#define IDL_CFG1_HIST_BINS_SHIFT        8u
#define IDL_CFG1_HIST_BINS_MASK         0x0000FF00u
#define IDL_CFG1_LOG2_SINK_BYTES_SHIFT  16u     /* log2(SINK_BYTES) */
#define IDL_CFG1_LOG2_SINK_BYTES_MASK   0x001F0000u

#define IDL_CFG2              0x010u   /* RO */
#define IDL_CFG2_NUM_CMP_SHIFT          0u      /* comparators (8) */
#define IDL_CFG2_NUM_CMP_MASK           0x0000000Fu
#define IDL_CFG2_NUM_CNT_SHIFT          4u      /* counters (4) */
#define IDL_CFG2_NUM_CNT_MASK           0x000000F0u
#define IDL_CFG2_NUM_SEQ_SHIFT          8u      /* sequencer states (4) */
#define IDL_CFG2_NUM_SEQ_MASK           0x00000F00u
#define IDL_CFG2_NUM_CTI_CH_SHIFT       12u     /* cross-trigger channels (4) */
#define IDL_CFG2_NUM_CTI_CH_MASK        0x0000F000u
#define IDL_CFG2_NUM_WIN_SHIFT          16u     /* address windows per tap (3) */
#define IDL_CFG2_NUM_WIN_MASK           0x000F0000u

#define IDL_SINK_BYTES        0x014u   /* RO: on-chip sink size in bytes */

#define IDL_IRQ_STATUS        0x020u   /* W1C */
#define IDL_IRQ_STATUS_TRIGGER_SHIFT    0u
#define IDL_IRQ_STATUS_TRIGGER_MASK     0x00000001u
#define IDL_IRQ_STATUS_SINK_THR_SHIFT   1u
#define IDL_IRQ_STATUS_SINK_THR_MASK    0x00000002u
#define IDL_IRQ_STATUS_ERROR_SHIFT      2u
#define IDL_IRQ_STATUS_ERROR_MASK       0x00000004u

#define IDL_IRQ_ENABLE        0x024u   /* RW: same bit positions as IDL_IRQ_STATUS */
#define IDL_IRQ_ENABLE_TRIGGER_SHIFT    0u
#define IDL_IRQ_ENABLE_TRIGGER_MASK     0x00000001u
#define IDL_IRQ_ENABLE_SINK_THR_SHIFT   1u
#define IDL_IRQ_ENABLE_SINK_THR_MASK    0x00000002u
#define IDL_IRQ_ENABLE_ERROR_SHIFT      2u
#define IDL_IRQ_ENABLE_ERROR_MASK       0x00000004u

#define IDL_ERR_STATUS        0x028u   /* W1C; any bit set sets IRQ_STATUS[2] */
#define IDL_ERR_STATUS_BRIDGE_TIMEOUT_SHIFT  0u
#define IDL_ERR_STATUS_BRIDGE_TIMEOUT_MASK   0x00000001u
#define IDL_ERR_STATUS_MSINK_BUS_SHIFT       1u
#define IDL_ERR_STATUS_MSINK_BUS_MASK        0x00000002u
#define IDL_ERR_STATUS_TAP_PROTOCOL_SHIFT    2u      /* orphan or early write response */
#define IDL_ERR_STATUS_TAP_PROTOCOL_MASK     0x00000004u
#define IDL_ERR_STATUS_DAP_SHIFT             3u      /* debug access failed or refused */
#define IDL_ERR_STATUS_DAP_MASK              0x00000008u
#define IDL_ERR_STATUS_MSINK_PROTOCOL_SHIFT  4u      /* stray or wrong-ID write response */
#define IDL_ERR_STATUS_MSINK_PROTOCOL_MASK   0x00000010u
#define IDL_ERR_STATUS_TS_LOCK_SHIFT         5u      /* timestamp link lock lost */
#define IDL_ERR_STATUS_TS_LOCK_MASK          0x00000020u

#define IDL_BRIDGE_TIMEOUT    0x02Cu   /* RW */
#define IDL_BRIDGE_TIMEOUT_CYCLES_SHIFT 0u      /* system cycles (reset 1024, minimum 16) */
#define IDL_BRIDGE_TIMEOUT_CYCLES_MASK  0x0000FFFFu

/* ------------------------------------------------------------------------------------------
 * Frame 1: timestamp generator (trace domain)
 * ---------------------------------------------------------------------------------------- */
#define IDL_TS_CTRL           0x000u   /* RW */
#define IDL_TS_CTRL_EN_SHIFT            0u      /* count trace-clock cycles (reset 1) */
#define IDL_TS_CTRL_EN_MASK             0x00000001u
#define IDL_TS_CTRL_LOAD_SHIFT          1u      /* write 1 loads TS_LOAD (reads 0) */
#define IDL_TS_CTRL_LOAD_MASK           0x00000002u

#define IDL_TS_VALUE_LO       0x004u   /* RO: value [31:0]; the read captures [47:32] */
#define IDL_TS_VALUE_HI       0x008u   /* RO: [15:0] value [47:32] captured by VALUE_LO read */
#define IDL_TS_VALUE_HI_VALUE_SHIFT     0u
#define IDL_TS_VALUE_HI_VALUE_MASK      0x0000FFFFu
#define IDL_TS_LOAD_LO        0x00Cu   /* RW: load value [31:0] */
#define IDL_TS_LOAD_HI        0x010u   /* RW: [15:0] load value [47:32] */
#define IDL_TS_LOAD_HI_VALUE_SHIFT      0u
#define IDL_TS_LOAD_HI_VALUE_MASK       0x0000FFFFu

/* Cross-die timestamp link (TS_LINK = 1; with TS_LINK = 0 these offsets answer err) */
#define IDL_TSL_CTRL          0x020u   /* RW */
#define IDL_TSL_CTRL_MODE_SHIFT         0u      /* 0 off, 1 leader, 2 follower, 3 off */
#define IDL_TSL_CTRL_MODE_MASK          0x00000003u
#define IDL_TSL_MODE_OFF                0u
#define IDL_TSL_MODE_LEADER             1u
#define IDL_TSL_MODE_FOLLOWER           2u
#define IDL_TSL_PERIOD        0x024u   /* RW: frame period, trace cycles (reset 8192, min 1024) */
#define IDL_TSL_PERIOD_CYCLES_SHIFT     0u
#define IDL_TSL_PERIOD_CYCLES_MASK      0x00FFFFFFu
#define IDL_TSL_LATENCY       0x028u   /* RW: follower wire delay, trace cycles (reset 0) */
#define IDL_TSL_LATENCY_CYCLES_SHIFT    0u
#define IDL_TSL_LATENCY_CYCLES_MASK     0x0000FFFFu
#define IDL_TSL_LOCK          0x02Cu   /* RW */
#define IDL_TSL_LOCK_TOL_SHIFT          0u      /* lock tolerance (reset 2) */
#define IDL_TSL_LOCK_TOL_MASK           0x000000FFu
#define IDL_TSL_LOCK_LOSS_TOL_SHIFT     8u      /* loss tolerance (reset 8) */
#define IDL_TSL_LOCK_LOSS_TOL_MASK      0x0000FF00u
#define IDL_TSL_LOCK_LOST_MAX_SHIFT     16u     /* missing frames that lose the lock (reset 2) */
#define IDL_TSL_LOCK_LOST_MAX_MASK      0x000F0000u
#define IDL_TSL_STATUS        0x030u   /* RO, LOSS W1C */
#define IDL_TSL_STATUS_STATE_SHIFT      0u      /* 0 off, 1 search, 2 acquire, 3 locked */
#define IDL_TSL_STATUS_STATE_MASK       0x00000003u
#define IDL_TSL_STATUS_LOCKED_SHIFT     4u
#define IDL_TSL_STATUS_LOCKED_MASK      0x00000010u
#define IDL_TSL_STATUS_LOSS_SHIFT       8u      /* W1C: lock was lost */
#define IDL_TSL_STATUS_LOSS_MASK        0x00000100u
#define IDL_TSL_STATUS_REASON_SHIFT     10u     /* 0 none, 1 missing, 2 offset, 3 wake */
#define IDL_TSL_STATUS_REASON_MASK      0x00000C00u
#define IDL_TSL_OFFSET        0x034u   /* RO: last good frame's offset, signed, clamped */
#define IDL_TSL_CRC_ERR       0x038u   /* RO, a write clears: [15:0] bad frames, saturating */
#define IDL_TSL_CRC_ERR_COUNT_MASK      0x0000FFFFu
#define IDL_TSL_LOST          0x03Cu   /* RO, a write clears: [15:0] missing frames */
#define IDL_TSL_LOST_COUNT_MASK         0x0000FFFFu
#define IDL_TSL_GOOD          0x040u   /* RO: good frames since the last MODE change */

/* ------------------------------------------------------------------------------------------
 * Frame 2: funnel (trace domain)
 * ---------------------------------------------------------------------------------------- */
#define IDL_FUN_CTRL          0x000u   /* RW */
#define IDL_FUN_CTRL_EN_SHIFT           0u      /* reset 0; enabling starts with a sync frame */
#define IDL_FUN_CTRL_EN_MASK            0x00000001u

#define IDL_FUN_SRC_EN        0x004u   /* RW: [NUM_SOURCES-1:0] per funnel input (reset 1s) */
#define IDL_FUN_SRC_EN_EN_SHIFT         0u
#define IDL_FUN_SRC_EN_EN_MASK          0x000001FFu

#define IDL_FUN_SYNC_PERIOD   0x008u   /* RW */
#define IDL_FUN_SYNC_PERIOD_BYTES_SHIFT 0u      /* bytes between sync frames (reset 1024) */
#define IDL_FUN_SYNC_PERIOD_BYTES_MASK  0x0000FFFFu
#define IDL_FUN_SYNC_PERIOD_MIN         64u     /* smaller values act as 64 */

#define IDL_FUN_FLUSH         0x00Cu   /* RW */
#define IDL_FUN_FLUSH_SRC_SHIFT         0u      /* write: flush inputs; read: in progress */
#define IDL_FUN_FLUSH_SRC_MASK          0x000001FFu
#define IDL_FUN_FLUSH_SYNC_SHIFT        31u     /* write: with SYNC */
#define IDL_FUN_FLUSH_SYNC_MASK         0x80000000u

#define IDL_FUN_STATUS        0x010u   /* RO */
#define IDL_FUN_STATUS_EMPTY_SHIFT      0u      /* no word held, no FIFO word pending */
#define IDL_FUN_STATUS_EMPTY_MASK       0x00000001u

#define IDL_FUN_WEIGHT0       0x020u   /* RW: weight of input k at [8k+7:8k], k = 0..3 */
#define IDL_FUN_WEIGHT1       0x024u   /* RW: inputs 4..7 */
#define IDL_FUN_WEIGHT2       0x028u   /* RW: [7:0] input 8 */
#define IDL_FUN_WEIGHT_PER_REG          4u
#define IDL_FUN_WEIGHT_BITS             8u
#define IDL_FUN_WEIGHT_FIELD_MASK       0xFFu
#define IDL_FUN_WEIGHT_RESET            4u      /* words per round */
#define IDL_FUN_WEIGHT_REG(k)   (IDL_FUN_WEIGHT0 + 4u * ((unsigned)(k) / IDL_FUN_WEIGHT_PER_REG))
#define IDL_FUN_WEIGHT_SHIFT(k) (IDL_FUN_WEIGHT_BITS * ((unsigned)(k) % IDL_FUN_WEIGHT_PER_REG))

#define IDL_FUN_GROUP_WEIGHT  0x030u   /* RW */
#define IDL_FUN_GROUP_WEIGHT_INST_SHIFT 0u      /* instruction group (reset 8) */
#define IDL_FUN_GROUP_WEIGHT_INST_MASK  0x000000FFu
#define IDL_FUN_GROUP_WEIGHT_BUS_SHIFT  8u      /* bus group (reset 4) */
#define IDL_FUN_GROUP_WEIGHT_BUS_MASK   0x0000FF00u
#define IDL_FUN_GROUP_WEIGHT_SYS_SHIFT  16u     /* system group (reset 1) */
#define IDL_FUN_GROUP_WEIGHT_SYS_MASK   0x00FF0000u

/* Funnel input k: core k for k < NUM_CORES, then the taps, then the system source */
#define IDL_FUN_INPUT_CORE(i)                   ((unsigned)(i))
#define IDL_FUN_INPUT_TAP(num_cores, j)         ((unsigned)(num_cores) + (unsigned)(j))
#define IDL_FUN_INPUT_SYS(num_cores, num_taps)  ((unsigned)(num_cores) + (unsigned)(num_taps))

/* ------------------------------------------------------------------------------------------
 * Frame 3: on-chip sink (trace domain). Pointers count FUNNEL_W-bit words;
 * DEPTH = SINK_BYTES / (FUNNEL_W / 8).
 * ---------------------------------------------------------------------------------------- */
#define IDL_SINK_CTRL         0x000u   /* RW */
#define IDL_SINK_CTRL_EN_SHIFT          0u      /* capture */
#define IDL_SINK_CTRL_EN_MASK           0x00000001u
#define IDL_SINK_CTRL_MODE_SHIFT        1u
#define IDL_SINK_CTRL_MODE_MASK         0x00000006u
#define IDL_SINK_CTRL_STOP_SHIFT        3u      /* write 1: flush with SYNC, then stop */
#define IDL_SINK_CTRL_STOP_MASK         0x00000008u

/* SINK_CTRL.MODE values */
#define IDL_SINK_MODE_CIRCULAR          0u      /* circular until stopped */
#define IDL_SINK_MODE_POST_TRIGGER      1u      /* stop POST_COUNT words past the trigger */
#define IDL_SINK_MODE_START_ON_TRIGGER  2u      /* start on trigger, then as mode 1 */

#define IDL_SINK_STATUS       0x004u   /* RO */
#define IDL_SINK_STATUS_CAPTURING_SHIFT 0u
#define IDL_SINK_STATUS_CAPTURING_MASK  0x00000001u
#define IDL_SINK_STATUS_WRAPPED_SHIFT   1u
#define IDL_SINK_STATUS_WRAPPED_MASK    0x00000002u
#define IDL_SINK_STATUS_TRIGGERED_SHIFT 2u
#define IDL_SINK_STATUS_TRIGGERED_MASK  0x00000004u
#define IDL_SINK_STATUS_STOPPED_SHIFT   3u
#define IDL_SINK_STATUS_STOPPED_MASK    0x00000008u
#define IDL_SINK_STATUS_THRESHOLD_SHIFT 4u      /* fill at or above threshold */
#define IDL_SINK_STATUS_THRESHOLD_MASK  0x00000010u
#define IDL_SINK_STATUS_TRIG_WRAP_SHIFT 5u      /* trigger came on the wrap cycle */
#define IDL_SINK_STATUS_TRIG_WRAP_MASK  0x00000020u

#define IDL_SINK_WPTR         0x008u   /* RW: [log2(DEPTH)-1:0]; writable while EN is 0 */
#define IDL_SINK_TRIG_PTR     0x00Cu   /* RO */
#define IDL_SINK_TRIG_PTR_PTR_SHIFT     0u      /* first word written after the trigger */
#define IDL_SINK_TRIG_PTR_PTR_MASK      0x7FFFFFFFu
#define IDL_SINK_TRIG_PTR_WRAPPED_SHIFT 31u     /* wrapped flag after that cycle's write */
#define IDL_SINK_TRIG_PTR_WRAPPED_MASK  0x80000000u
#define IDL_SINK_POST_COUNT   0x010u   /* RW: words to capture after the trigger */
#define IDL_SINK_RPTR         0x014u   /* RW: [log2(DEPTH)-1:0]; a write restarts at low half */
#define IDL_SINK_RDATA        0x018u   /* RO: word at RPTR, low 32 bits first */
#define IDL_SINK_THRESHOLD    0x01Cu   /* RW: fill level in words */
#define IDL_SINK_FILL         0x020u   /* RO: words written since EN rose, saturating */
#define IDL_SINK_TRIGGER      0x024u   /* WO: write 1 for a software trigger */
#define IDL_SINK_TRIGGER_SW_SHIFT       0u
#define IDL_SINK_TRIGGER_SW_MASK        0x00000001u
#define IDL_SINK_DEPTH        0x028u   /* RO: DEPTH */

/* ------------------------------------------------------------------------------------------
 * Frame 10: trace port and replicator filters (trace domain), doc/tport.rst. TP_CTRL[11:2],
 * TP_SYNC_PERIOD, TP_POST_COUNT and TP_PAT_COUNT change only on a write that finds EN 0 and
 * TP_STATUS.TP_ON 0 (the same write may set EN).
 * ---------------------------------------------------------------------------------------- */
#define IDL_TP_CTRL           0x000u   /* RW */
#define IDL_TP_CTRL_EN_SHIFT            0u
#define IDL_TP_CTRL_EN_MASK             0x00000001u
#define IDL_TP_CTRL_STOP_SHIFT          1u      /* write 1 with EN: stop with flush */
#define IDL_TP_CTRL_STOP_MASK           0x00000002u
#define IDL_TP_CTRL_CTL_SHIFT           2u      /* 0 continuous, 1 control-pin framing */
#define IDL_TP_CTRL_CTL_MASK            0x00000004u
#define IDL_TP_CTRL_TRIG_STOP_SHIFT     3u      /* stop TP_POST_COUNT bytes after trigger */
#define IDL_TP_CTRL_TRIG_STOP_MASK      0x00000008u
#define IDL_TP_CTRL_WIDTH_SHIFT         4u      /* log2 of the active data pins */
#define IDL_TP_CTRL_WIDTH_MASK          0x00000070u
#define IDL_TP_CTRL_PAT_EN_SHIFT        8u      /* pattern generator */
#define IDL_TP_CTRL_PAT_EN_MASK         0x00000100u
#define IDL_TP_CTRL_PAT_SEL_SHIFT       9u
#define IDL_TP_CTRL_PAT_SEL_MASK        0x00000600u
#define IDL_TP_CTRL_PAT_CONT_SHIFT      11u     /* 1 continuous, 0 TP_PAT_COUNT cycles */
#define IDL_TP_CTRL_PAT_CONT_MASK       0x00000800u

/* TP_CTRL.PAT_SEL values */
#define IDL_TP_PAT_WALK1                0u
#define IDL_TP_PAT_WALK0                1u
#define IDL_TP_PAT_AA55                 2u
#define IDL_TP_PAT_FF00                 3u

#define IDL_TP_STATUS         0x004u   /* RO */
#define IDL_TP_STATUS_ACTIVE_SHIFT      0u
#define IDL_TP_STATUS_ACTIVE_MASK       0x00000001u
#define IDL_TP_STATUS_STOPPED_SHIFT     1u
#define IDL_TP_STATUS_STOPPED_MASK      0x00000002u
#define IDL_TP_STATUS_TRIGGERED_SHIFT   2u
#define IDL_TP_STATUS_TRIGGERED_MASK    0x00000004u
#define IDL_TP_STATUS_STOP_FLUSH_SHIFT  3u
#define IDL_TP_STATUS_STOP_FLUSH_MASK   0x00000008u
#define IDL_TP_STATUS_STOP_TRIG_SHIFT   4u
#define IDL_TP_STATUS_STOP_TRIG_MASK    0x00000010u
#define IDL_TP_STATUS_PAT_DONE_SHIFT    5u
#define IDL_TP_STATUS_PAT_DONE_MASK     0x00000020u
#define IDL_TP_STATUS_DRAINED_SHIFT     6u
#define IDL_TP_STATUS_DRAINED_MASK      0x00000040u
#define IDL_TP_STATUS_TP_ON_SHIFT       7u      /* the port domain sees EN */
#define IDL_TP_STATUS_TP_ON_MASK        0x00000080u
#define IDL_TP_STATUS_STOP_PEND_SHIFT   8u
#define IDL_TP_STATUS_STOP_PEND_MASK    0x00000100u

#define IDL_TP_BYTES          0x008u   /* RO: data bytes sent since EN rose */
#define IDL_TP_SYNC_PERIOD    0x00Cu   /* RW: [19:0] bytes between syncs, at least 64 */
#define IDL_TP_SYNC_PERIOD_RESET        8192u
#define IDL_TP_POST_COUNT     0x010u   /* RW: bytes after the trigger marker */
#define IDL_TP_PAT_COUNT      0x014u   /* RW: cycles of a counted pattern */
#define IDL_TP_TRIGGER        0x018u   /* WO: write 1 for a software trigger */
#define IDL_TP_TRIGGER_SW_SHIFT         0u
#define IDL_TP_TRIGGER_SW_MASK          0x00000001u
#define IDL_TP_CONFIG         0x01Cu   /* RO */
#define IDL_TP_CONFIG_MAX_W_SHIFT       0u      /* TP_MAX_W */
#define IDL_TP_CONFIG_MAX_W_MASK        0x0000001Fu
#define IDL_TP_CONFIG_FUNNEL_W_SHIFT    8u
#define IDL_TP_CONFIG_FUNNEL_W_MASK     0x0000FF00u
#define IDL_TP_CONFIG_FIFO_DEPTH_SHIFT  16u
#define IDL_TP_CONFIG_FIFO_DEPTH_MASK   0x00FF0000u
#define IDL_TP_CONFIG_PAT_WORDS_SHIFT   24u     /* words of one continuous-framing pattern */
#define IDL_TP_CONFIG_PAT_WORDS_MASK    0xFF000000u
#define IDL_REPL_FILTER_SRAM  0x020u   /* RW: [8:0] sources passed to the on-chip sink */
#define IDL_REPL_FILTER_MEM   0x024u   /* RW: [8:0] sources passed to the memory sink */
#define IDL_REPL_FILTER_TPORT 0x028u   /* RW: [8:0] sources passed to the trace port */
#define IDL_REPL_FILTER_ALL   0x1FFu   /* reset value: every source */

/* Continuous-framing patterns: 47 bytes of 0xFF, then the terminator */
#define IDL_TP_PAT_BYTES      48u
#define IDL_TP_TERM_SYNC      0x02u    /* alignment sync, data follows */
#define IDL_TP_TERM_IDLE      0x04u    /* data stops, fill words follow */
#define IDL_TP_TERM_TRIG      0x08u    /* trigger marker, data follows */

/* ------------------------------------------------------------------------------------------
 * Frame 4: memory sink (system domain). Offsets not listed (also 0x018) answer PSLVERR.
 * ---------------------------------------------------------------------------------------- */
#define IDL_MSINK_CTRL        0x000u   /* RW */
#define IDL_MSINK_CTRL_EN_SHIFT         0u      /* capture; a 0 to 1 write starts */
#define IDL_MSINK_CTRL_EN_MASK          0x00000001u
#define IDL_MSINK_CTRL_MODE_SHIFT       1u
#define IDL_MSINK_CTRL_MODE_MASK        0x00000006u
#define IDL_MSINK_CTRL_STOP_SHIFT       3u      /* write 1 with EN 1: flush with SYNC, stop */
#define IDL_MSINK_CTRL_STOP_MASK        0x00000008u

/* MSINK_CTRL.MODE values (3 is reserved and acts as 0) */
#define IDL_MSINK_MODE_CIRCULAR         0u
#define IDL_MSINK_MODE_POST_TRIGGER     1u      /* stop MSINK_POST_COUNT words past trigger */
#define IDL_MSINK_MODE_STOP_ON_FULL     2u

#define IDL_MSINK_STATUS      0x004u   /* RO */
#define IDL_MSINK_STATUS_CAPTURING_SHIFT    0u
#define IDL_MSINK_STATUS_CAPTURING_MASK     0x00000001u
#define IDL_MSINK_STATUS_WRAPPED_SHIFT      1u
#define IDL_MSINK_STATUS_WRAPPED_MASK       0x00000002u
#define IDL_MSINK_STATUS_TRIGGERED_SHIFT    2u
#define IDL_MSINK_STATUS_TRIGGERED_MASK     0x00000004u
#define IDL_MSINK_STATUS_STOPPED_SHIFT      3u
#define IDL_MSINK_STATUS_STOPPED_MASK       0x00000008u
#define IDL_MSINK_STATUS_THRESHOLD_SHIFT    4u
#define IDL_MSINK_STATUS_THRESHOLD_MASK     0x00000010u
#define IDL_MSINK_STATUS_TRIG_WRAP_SHIFT    5u
#define IDL_MSINK_STATUS_TRIG_WRAP_MASK     0x00000020u
#define IDL_MSINK_STATUS_BUSY_SHIFT         6u      /* data or a burst or a marker in flight */
#define IDL_MSINK_STATUS_BUSY_MASK          0x00000040u
#define IDL_MSINK_STATUS_STOP_PENDING_SHIFT 7u
#define IDL_MSINK_STATUS_STOP_PENDING_MASK  0x00000080u
#define IDL_MSINK_STATUS_BUS_ERROR_SHIFT    8u      /* MSINK_ERR[0] */
#define IDL_MSINK_STATUS_BUS_ERROR_MASK     0x00000100u
#define IDL_MSINK_STATUS_START_CODE_SHIFT   9u      /* result of the last start */
#define IDL_MSINK_STATUS_START_CODE_MASK    0x00000E00u
#define IDL_MSINK_STATUS_PROT_ERROR_SHIFT   12u     /* MSINK_ERR[3] */
#define IDL_MSINK_STATUS_PROT_ERROR_MASK    0x00001000u

/* MSINK_STATUS.START_CODE values */
#define IDL_MSINK_START_OK              0u
#define IDL_MSINK_START_BAD_BASE        1u      /* base not a multiple of 128 */
#define IDL_MSINK_START_BAD_SIZE        2u      /* size not a power of two, 4096 to 2^31 */
#define IDL_MSINK_START_BAD_END         3u      /* ring past the 40-bit address space */
#define IDL_MSINK_START_BUS_ERROR       4u      /* bus or protocol error not cleared */
#define IDL_MSINK_START_BUSY            5u

#define IDL_MSINK_WPTR        0x008u   /* RO: [30:0] ring offset after the last OKAY burst */
#define IDL_MSINK_TRIG_PTR    0x00Cu   /* RO */
#define IDL_MSINK_TRIG_PTR_PTR_SHIFT        0u      /* accept pointer after the trigger */
#define IDL_MSINK_TRIG_PTR_PTR_MASK         0x7FFFFFFFu
#define IDL_MSINK_TRIG_PTR_WRAPPED_SHIFT    31u
#define IDL_MSINK_TRIG_PTR_WRAPPED_MASK     0x80000000u
#define IDL_MSINK_POST_COUNT  0x010u   /* RW: FUNNEL_W words to store after the trigger */
#define IDL_MSINK_RPTR        0x014u   /* RW: [30:3] software read offset; [2:0] read 0 */
#define IDL_MSINK_THRESHOLD   0x01Cu   /* RW: fill in bytes (reset 0xFFFFFFFF, never) */
#define IDL_MSINK_FILL        0x020u   /* RO: fill in bytes */
#define IDL_MSINK_TRIGGER     0x024u   /* WO: write 1 for a software trigger */
#define IDL_MSINK_TRIGGER_SW_SHIFT          0u
#define IDL_MSINK_TRIGGER_SW_MASK           0x00000001u
#define IDL_MSINK_BASE_LO     0x028u   /* RW: ring base [31:0], multiple of 128; EN 0 only */
#define IDL_MSINK_BASE_HI     0x02Cu   /* RW: [7:0] ring base [39:32]; EN 0 only */
#define IDL_MSINK_SIZE        0x030u   /* RW: ring bytes, power of two 4096..2^31; EN 0 only */
#define IDL_MSINK_AXI         0x034u   /* RW: reset 0x023; used from the next burst */
#define IDL_MSINK_AXI_AWCACHE_SHIFT         0u
#define IDL_MSINK_AXI_AWCACHE_MASK          0x0000000Fu
#define IDL_MSINK_AXI_AWPROT_SHIFT          4u
#define IDL_MSINK_AXI_AWPROT_MASK           0x00000070u
#define IDL_MSINK_AXI_AWQOS_SHIFT           8u
#define IDL_MSINK_AXI_AWQOS_MASK            0x00000F00u
#define IDL_MSINK_ERR         0x038u   /* RO/W1C */
#define IDL_MSINK_ERR_BUS_SHIFT             0u      /* W1C; writing 1 also clears BRESP */
#define IDL_MSINK_ERR_BUS_MASK              0x00000001u
#define IDL_MSINK_ERR_BRESP_SHIFT           1u      /* BRESP of the first failing burst */
#define IDL_MSINK_ERR_BRESP_MASK            0x00000006u
#define IDL_MSINK_ERR_PROT_SHIFT            3u      /* W1C; writing 1 also clears [15:4] */
#define IDL_MSINK_ERR_PROT_MASK             0x00000008u
#define IDL_MSINK_ERR_PROT_CAUSE_SHIFT      4u      /* 1: BID not AWID; 0: none outstanding */
#define IDL_MSINK_ERR_PROT_CAUSE_MASK       0x00000010u
#define IDL_MSINK_ERR_PROT_BRESP_SHIFT      5u      /* BRESP of the logged response */
#define IDL_MSINK_ERR_PROT_BRESP_MASK       0x00000060u
#define IDL_MSINK_ERR_PROT_BID_SHIFT        8u      /* BID of the logged response */
#define IDL_MSINK_ERR_PROT_BID_MASK         0x0000FF00u
#define IDL_MSINK_ERR_ADDR_LO 0x03Cu   /* RO: AWADDR[31:0] of the first failing burst */
#define IDL_MSINK_ERR_ADDR_HI 0x040u   /* RO: [7:0] AWADDR[39:32] of the first failing burst */

/* ------------------------------------------------------------------------------------------
 * Frame 5: trigger unit (system domain). Counter c at 0x040 + 0x10 c, comparator k at
 * 0x100 + 0x20 k.
 * ---------------------------------------------------------------------------------------- */
#define IDL_TRIG_NUM_CMP      8u
#define IDL_TRIG_NUM_CNT      4u
#define IDL_TRIG_NUM_SEQ      4u

#define IDL_TRIG_CTRL         0x000u   /* RW */
#define IDL_TRIG_CTRL_EN_SHIFT          0u      /* counters and sequencer may be armed */
#define IDL_TRIG_CTRL_EN_MASK           0x00000001u
#define IDL_TRIG_CTRL_ARM_SHIFT         1u      /* write 1 arms (reads 0) */
#define IDL_TRIG_CTRL_ARM_MASK          0x00000002u
#define IDL_TRIG_CTRL_EVT_EN_SHIFT      2u      /* trigger on event EVT */
#define IDL_TRIG_CTRL_EVT_EN_MASK       0x00000004u
#define IDL_TRIG_CTRL_SEQ_EN_SHIFT      3u      /* trigger on entering state FINAL */
#define IDL_TRIG_CTRL_SEQ_EN_MASK       0x00000008u
#define IDL_TRIG_CTRL_FINAL_SHIFT       4u      /* reset 3 */
#define IDL_TRIG_CTRL_FINAL_MASK        0x00000030u
#define IDL_TRIG_CTRL_EVT_SHIFT         8u
#define IDL_TRIG_CTRL_EVT_MASK          0x00001F00u

#define IDL_TRIG_STATUS       0x004u   /* RO */
#define IDL_TRIG_STATUS_ARMED_SHIFT     0u
#define IDL_TRIG_STATUS_ARMED_MASK      0x00000001u
#define IDL_TRIG_STATUS_TRIGGERED_SHIFT 1u
#define IDL_TRIG_STATUS_TRIGGERED_MASK  0x00000002u
#define IDL_TRIG_STATUS_STATE_SHIFT     2u      /* sequencer state */
#define IDL_TRIG_STATUS_STATE_MASK      0x0000000Cu
#define IDL_TRIG_STATUS_BY_SEQ_SHIFT    4u      /* last trigger fired on the final state */
#define IDL_TRIG_STATUS_BY_SEQ_MASK     0x00000010u
#define IDL_TRIG_STATUS_BY_EVT_SHIFT    5u      /* last trigger fired on EVT */
#define IDL_TRIG_STATUS_BY_EVT_MASK     0x00000020u

#define IDL_TRIG_COUNT        0x008u   /* RO: triggers fired since reset, saturating */

#define IDL_SEQ_TRANS(s)      (0x010u + 4u * (unsigned)(s))   /* RW, s = 0..3 */
#define IDL_SEQ_TRANS_EVT0_SHIFT        0u
#define IDL_SEQ_TRANS_EVT0_MASK         0x0000001Fu
#define IDL_SEQ_TRANS_NEXT0_SHIFT       5u
#define IDL_SEQ_TRANS_NEXT0_MASK        0x00000060u
#define IDL_SEQ_TRANS_EN0_SHIFT         7u
#define IDL_SEQ_TRANS_EN0_MASK          0x00000080u
#define IDL_SEQ_TRANS_EVT1_SHIFT        8u
#define IDL_SEQ_TRANS_EVT1_MASK         0x00001F00u
#define IDL_SEQ_TRANS_NEXT1_SHIFT       13u
#define IDL_SEQ_TRANS_NEXT1_MASK        0x00006000u
#define IDL_SEQ_TRANS_EN1_SHIFT         15u
#define IDL_SEQ_TRANS_EN1_MASK          0x00008000u

#define IDL_CNT_CTRL(c)       (0x040u + 0x10u * (unsigned)(c))   /* RW, c = 0..3 */
#define IDL_CNT_CTRL_EVT_SHIFT          0u
#define IDL_CNT_CTRL_EVT_MASK           0x0000001Fu
#define IDL_CNT_CTRL_EN_SHIFT           8u
#define IDL_CNT_CTRL_EN_MASK            0x00000100u
#define IDL_CNT_CTRL_RELOAD_SHIFT       9u      /* reload at terminal count, else stop */
#define IDL_CNT_CTRL_RELOAD_MASK        0x00000200u
#define IDL_CNT_RELOAD(c)     (0x044u + 0x10u * (unsigned)(c))   /* RW */
#define IDL_CNT_VALUE(c)      (0x048u + 0x10u * (unsigned)(c))   /* RO */

#define IDL_CMP_CTRL(k)       (0x100u + 0x20u * (unsigned)(k))   /* RW, k = 0..7 */
#define IDL_CMP_CTRL_EN_SHIFT           0u      /* setting EN from 0 clears CMP_HITS */
#define IDL_CMP_CTRL_EN_MASK            0x00000001u
#define IDL_CMP_CTRL_MODE_SHIFT         1u
#define IDL_CMP_CTRL_MODE_MASK          0x0000000Eu
#define IDL_CMP_CTRL_SRC_SHIFT          4u
#define IDL_CMP_CTRL_SRC_MASK           0x00000070u
#define IDL_CMP_CTRL_IDX_SHIFT          8u      /* core or tap index */
#define IDL_CMP_CTRL_IDX_MASK           0x00000300u
#define IDL_CMP_A_LO(k)       (0x104u + 0x20u * (unsigned)(k))   /* RW; PSLVERR while locked */
#define IDL_CMP_A_HI(k)       (0x108u + 0x20u * (unsigned)(k))   /* RW */
#define IDL_CMP_B_LO(k)       (0x10Cu + 0x20u * (unsigned)(k))   /* RW */
#define IDL_CMP_B_HI(k)       (0x110u + 0x20u * (unsigned)(k))   /* RW */
#define IDL_CMP_STATUS(k)     (0x114u + 0x20u * (unsigned)(k))   /* RO */
#define IDL_CMP_STATUS_ACTIVE_SHIFT     0u      /* a slice runs or drains */
#define IDL_CMP_STATUS_ACTIVE_MASK      0x00000001u
#define IDL_CMP_STATUS_LOCKED_SHIFT     1u      /* EN or ACTIVE */
#define IDL_CMP_STATUS_LOCKED_MASK      0x00000002u
#define IDL_CMP_HITS(k)       (0x118u + 0x20u * (unsigned)(k))   /* RO: hits since EN rose */

/* CMP_CTRL.SRC values (5 to 7 reserved: never match) */
#define IDL_CSRC_PC           0u       /* core IDX: retired pc of a non-trap slot */
#define IDL_CSRC_AR           1u       /* tap IDX: read address */
#define IDL_CSRC_AW           2u       /* tap IDX: write address */
#define IDL_CSRC_R            3u       /* tap IDX: read data */
#define IDL_CSRC_W            4u       /* tap IDX: write data */

/* CMP_CTRL.MODE values, unsigned compares of x */
#define IDL_CMODE_MASK        0u       /* (x & B) == (A & B) */
#define IDL_CMODE_IN          1u       /* A <= x <= B */
#define IDL_CMODE_OUT         2u       /* x < A || x > B */
#define IDL_CMODE_GT          3u       /* x > A */
#define IDL_CMODE_LT          4u       /* x < A */

/* Event numbers of the counters, the sequencer and TRIG_CTRL.EVT */
#define IDL_EVT_CMP(k)        (0u + (unsigned)(k))    /* comparator k hit */
#define IDL_EVT_TC(c)         (8u + (unsigned)(c))    /* counter c terminal count */
#define IDL_EVT_EXT(ch)       (12u + (unsigned)(ch))  /* cross-trigger channel ch */
#define IDL_EVT_MON(j, w)     (16u + 4u * (unsigned)(j) + (unsigned)(w))   /* monitor event */

/* ------------------------------------------------------------------------------------------
 * Frame 6: cross-trigger matrix and run control (system domain). Channel ch = 0..3; the
 * per-core registers of core i sit at 0x100 + 0x10 i.
 * ---------------------------------------------------------------------------------------- */
#define IDL_CTM_NUM_CH        4u

#define IDL_CTM_GATE          0x000u   /* RW: [3:0] channel ch lets events through */
#define IDL_CTM_SWPULSE       0x004u   /* WO: [3:0] write 1: one event on channel ch */
#define IDL_CTM_CH_STATUS     0x008u   /* W1C: [3:0] channel ch had an event (after its gate) */
#define IDL_CTM_INT_STATUS    0x00Cu   /* W1C: [3:0] channel ch raised the interrupt */
#define IDL_CTM_CH_MASK(ch)   (1u << (unsigned)(ch))

#define IDL_CTM_IN_CH(ch)     (0x010u + 4u * (unsigned)(ch))   /* RW: bit e maps input e */
#define IDL_CTM_OUT_CH(ch)    (0x020u + 4u * (unsigned)(ch))   /* RW */
#define IDL_CTM_OUT_CH_HALT_SHIFT       0u      /* [3:0] halt core i */
#define IDL_CTM_OUT_CH_HALT_MASK        0x0000000Fu
#define IDL_CTM_OUT_CH_RESUME_SHIFT     4u      /* [7:4] resume core i */
#define IDL_CTM_OUT_CH_RESUME_MASK      0x000000F0u
#define IDL_CTM_OUT_CH_TRIG_SHIFT       8u      /* trigger unit ext_trig_i[ch] */
#define IDL_CTM_OUT_CH_TRIG_MASK        0x00000100u
#define IDL_CTM_OUT_CH_IRQ_SHIFT        9u      /* interrupt (IRQ_STATUS[0]) */
#define IDL_CTM_OUT_CH_IRQ_MASK         0x00000200u

/* Event inputs of CTM_IN_CH (bit numbers; 9-11 and 20-31 reserved) */
#define IDL_CTM_EVT_CMP(k)    (0u + (unsigned)(k))    /* comparator k direct hit */
#define IDL_CTM_EVT_TRIG      8u                      /* trigger unit output */
#define IDL_CTM_EVT_HALT(i)   (12u + (unsigned)(i))   /* core i halted */
#define IDL_CTM_EVT_MON(j)    (16u + (unsigned)(j))   /* monitor j counter overflow */

#define IDL_RC_CTRL(i)        (0x100u + 0x10u * (unsigned)(i))   /* RW */
#define IDL_RC_CTRL_HGRP_SHIFT          0u      /* halt group */
#define IDL_RC_CTRL_HGRP_MASK           0x00000003u
#define IDL_RC_CTRL_HGRP_EN_SHIFT       2u
#define IDL_RC_CTRL_HGRP_EN_MASK        0x00000004u
#define IDL_RC_CTRL_RGRP_SHIFT          4u      /* resume group */
#define IDL_RC_CTRL_RGRP_MASK           0x00000030u
#define IDL_RC_CTRL_RGRP_EN_SHIFT       6u
#define IDL_RC_CTRL_RGRP_EN_MASK        0x00000040u

#define IDL_RC_CMD(i)         (0x104u + 0x10u * (unsigned)(i))   /* WO: one bit per write */
#define IDL_RC_CMD_HALT_MASK            0x00000001u
#define IDL_RC_CMD_RESUME_MASK          0x00000002u
#define IDL_RC_CMD_STEP_MASK            0x00000004u

#define IDL_RC_STATUS(i)      (0x108u + 0x10u * (unsigned)(i))   /* RO */
#define IDL_RC_STATUS_HALTED_MASK       0x00000001u
#define IDL_RC_STATUS_RUNNING_MASK      0x00000002u
#define IDL_RC_STATUS_HALT_OPEN_MASK    0x00000004u
#define IDL_RC_STATUS_RESUME_OPEN_MASK  0x00000008u
#define IDL_RC_STATUS_STEP_OPEN_MASK    0x00000010u
#define IDL_RC_STATUS_BUSY_MASK         0x00000020u
#define IDL_RC_STATUS_STEP_RET_SHIFT    6u      /* instructions retired by the last step */
#define IDL_RC_STATUS_STEP_RET_MASK     0x000000C0u
#define IDL_RC_STATUS_Q_GRANT_MASK      0x00000100u
#define IDL_RC_STATUS_Q_DENY_MASK       0x00000200u
#define IDL_RC_STATUS_Q_ACTIVE_MASK     0x00000400u
#define IDL_RC_STATUS_WAKE_MASK         0x00000800u

#define IDL_RC_EVENT(i)       (0x10Cu + 0x10u * (unsigned)(i))   /* W1C */
#define IDL_RC_EVENT_HALTED_MASK        0x00000001u
#define IDL_RC_EVENT_STEP_DONE_MASK     0x00000002u
#define IDL_RC_EVENT_RESUMED_MASK       0x00000004u

/* ------------------------------------------------------------------------------------------
 * Frame 7: power and clock controller (system domain)
 * ---------------------------------------------------------------------------------------- */
#define IDL_PWR_CTRL          0x000u   /* RW (reset 0x7) */
#define IDL_PWR_CTRL_CORE_Q_EN_MASK     0x00000001u   /* core channels served */
#define IDL_PWR_CTRL_SYS_Q_EN_MASK      0x00000002u   /* subsystem channel served */
#define IDL_PWR_CTRL_SRC_CG_EN_MASK     0x00000004u   /* per-source idle gating allowed */

#define IDL_PWR_WAKE_EN       0x004u   /* RW (reset 0xF) */
#define IDL_PWR_WAKE_EN_TAP_MASK        0x00000001u   /* TAP activity */
#define IDL_PWR_WAKE_EN_HALTED_MASK     0x00000002u   /* core halted change */
#define IDL_PWR_WAKE_EN_CORE_Q_MASK     0x00000004u   /* core Q-Channel change */
#define IDL_PWR_WAKE_EN_APB_MASK        0x00000008u   /* APB select */

#define IDL_PWR_TIMEOUT       0x008u   /* RW: [15:0] trace cycles (reset 1024; 0 none) */
#define IDL_PWR_SRC_IDLE      0x00Cu   /* RW: [15:0] idle cycles before a gate closes (16) */

#define IDL_PWR_STATUS        0x010u   /* RO */
#define IDL_PWR_STATUS_CORE_ACCEPT_SHIFT    0u      /* core i QACCEPTn low */
#define IDL_PWR_STATUS_CORE_ACCEPT_MASK     0x0000000Fu
#define IDL_PWR_STATUS_CORE_DENY_SHIFT      4u      /* core i QDENY */
#define IDL_PWR_STATUS_CORE_DENY_MASK       0x000000F0u
#define IDL_PWR_STATUS_SYS_ACCEPT_MASK      0x00000100u
#define IDL_PWR_STATUS_SYS_DENY_MASK        0x00000200u
#define IDL_PWR_STATUS_CORE_TMO_SHIFT       12u     /* core i last deny was a time-out */
#define IDL_PWR_STATUS_CORE_TMO_MASK        0x0000F000u
#define IDL_PWR_STATUS_SYS_TMO_MASK         0x00010000u
#define IDL_PWR_STATUS_SINK_GATED_MASK      0x00020000u
#define IDL_PWR_STATUS_MSINK_GATED_MASK     0x00040000u
#define IDL_PWR_STATUS_CORE_GATE_SHIFT      20u     /* core i root gate request */
#define IDL_PWR_STATUS_CORE_GATE_MASK       0x00F00000u

#define IDL_PWR_QREQ          0x014u   /* RO: synchronized QREQn (reset 0x10F) */
#define IDL_PWR_QREQ_CORE_SHIFT         0u
#define IDL_PWR_QREQ_CORE_MASK          0x0000000Fu
#define IDL_PWR_QREQ_SYS_MASK           0x00000100u

#define IDL_PWR_CORE_CNT(i)   (0x020u + 4u * (unsigned)(i))   /* RO, modulo 256 each */
#define IDL_PWR_SYS_CNT       0x030u                          /* RO, modulo 256 each */
#define IDL_PWR_CNT_ACCEPTS_SHIFT       0u
#define IDL_PWR_CNT_ACCEPTS_MASK        0x000000FFu
#define IDL_PWR_CNT_DENIES_SHIFT        8u
#define IDL_PWR_CNT_DENIES_MASK         0x0000FF00u

/* ------------------------------------------------------------------------------------------
 * Frame 8: system message source (system domain)
 * ---------------------------------------------------------------------------------------- */
#define IDL_SYS_CTRL          0x000u   /* RW */
#define IDL_SYS_CTRL_EN_SHIFT           0u      /* capture events; rising raises a SYNC */
#define IDL_SYS_CTRL_EN_MASK            0x00000001u
#define IDL_SYS_SYNC_PERIOD   0x004u   /* RW */
#define IDL_SYS_SYNC_PERIOD_CYCLES_SHIFT 0u     /* system cycles (reset 65536; 0 off) */
#define IDL_SYS_SYNC_PERIOD_CYCLES_MASK  0x00FFFFFFu
#define IDL_SYS_STATUS        0x008u   /* RO/W1C */
#define IDL_SYS_STATUS_ENABLED_SHIFT    0u
#define IDL_SYS_STATUS_ENABLED_MASK     0x00000001u
#define IDL_SYS_STATUS_OVF_SHIFT        1u      /* events were dropped (W1C) */
#define IDL_SYS_STATUS_OVF_MASK         0x00000002u
#define IDL_SYS_STATUS_EMPTY_SHIFT      2u      /* queue empty, nothing pending */
#define IDL_SYS_STATUS_EMPTY_MASK       0x00000004u
#define IDL_SYS_DROP_COUNT    0x00Cu   /* RO: events dropped since reset, saturating */
#define IDL_SYS_STIM1         0x010u   /* WO: PKT_SWSTIM with byte [7:0] */
#define IDL_SYS_STIM2         0x014u   /* WO: PKT_SWSTIM with bytes [15:0] */
#define IDL_SYS_STIM3         0x018u   /* WO: PKT_SWSTIM with bytes [23:0] */
#define IDL_SYS_STIM4         0x01Cu   /* WO: PKT_SWSTIM with bytes [31:0] */

/* ------------------------------------------------------------------------------------------
 * Frame 9: debug access port status (system domain)
 * ---------------------------------------------------------------------------------------- */
#define IDL_DAP_CTRL          0x000u   /* RW */
#define IDL_DAP_CTRL_EN_SHIFT           0u      /* debug accesses allowed (reset 1) */
#define IDL_DAP_CTRL_EN_MASK            0x00000001u
#define IDL_DAP_CTRL_LOCK_SHIFT         1u      /* write 1 sets; then DAP_CTRL is read-only */
#define IDL_DAP_CTRL_LOCK_MASK          0x00000002u
#define IDL_DAP_STATUS        0x004u   /* RO */
#define IDL_DAP_STATUS_PWRUPREQ_SHIFT   0u      /* debugger's power-up request */
#define IDL_DAP_STATUS_PWRUPREQ_MASK    0x00000001u
#define IDL_DAP_STATUS_ACCESS_SHIFT     1u      /* a debug access is open */
#define IDL_DAP_STATUS_ACCESS_MASK      0x00000002u
#define IDL_DAP_ERR           0x008u   /* W1C */
#define IDL_DAP_ERR_BUSERR_SHIFT        0u      /* an operation ended with PSLVERR */
#define IDL_DAP_ERR_BUSERR_MASK         0x00000001u
#define IDL_DAP_ERR_REFUSED_SHIFT       1u      /* an operation was refused (EN 0) */
#define IDL_DAP_ERR_REFUSED_MASK        0x00000002u
#define IDL_DAP_ERR_LOCKED_SHIFT        2u      /* refused by the authentication lock */
#define IDL_DAP_ERR_LOCKED_MASK         0x00000004u
#define IDL_DAP_ERR_ADDR      0x00Cu   /* RO */
#define IDL_DAP_ERR_ADDR_ADDR_SHIFT     0u      /* byte address of the last failed access */
#define IDL_DAP_ERR_ADDR_ADDR_MASK      0x0001FFFFu
#define IDL_DAP_ERR_ADDR_WRITE_SHIFT    31u
#define IDL_DAP_ERR_ADDR_WRITE_MASK     0x80000000u

/* ------------------------------------------------------------------------------------------
 * Frame 11: debug authentication (system domain, doc/auth.rst)
 * ---------------------------------------------------------------------------------------- */
#define IDL_AUTH_STATUS       0x000u   /* RO */
#define IDL_AUTH_STATUS_LEVEL_SHIFT       0u    /* access level of the debug-access path */
#define IDL_AUTH_STATUS_LEVEL_MASK        0x00000003u
#define IDL_AUTH_STATUS_REQUIRED_SHIFT    2u    /* auth_required_i, synchronized */
#define IDL_AUTH_STATUS_REQUIRED_MASK     0x00000004u
#define IDL_AUTH_STATUS_DBGEN_SHIFT       3u    /* auth_dbgen_i, synchronized */
#define IDL_AUTH_STATUS_DBGEN_MASK        0x00000008u
#define IDL_AUTH_STATUS_NIDEN_SHIFT       4u    /* auth_niden_i, synchronized */
#define IDL_AUTH_STATUS_NIDEN_MASK        0x00000010u
#define IDL_AUTH_STATUS_NONCE_VALID_SHIFT 5u    /* a challenge is open */
#define IDL_AUTH_STATUS_NONCE_VALID_MASK  0x00000020u
#define IDL_AUTH_STATUS_RNG_WAIT_SHIFT    6u    /* waiting for a fresh random value */
#define IDL_AUTH_STATUS_RNG_WAIT_MASK     0x00000040u
#define IDL_AUTH_STATUS_BUSY_SHIFT        7u    /* a response is being checked */
#define IDL_AUTH_STATUS_BUSY_MASK         0x00000080u
#define IDL_AUTH_STATUS_LOCKOUT_SHIFT     8u    /* lock-out delay running */
#define IDL_AUTH_STATUS_LOCKOUT_MASK      0x00000100u
#define IDL_AUTH_STATUS_RESULT_SHIFT      9u    /* IDL_AUTH_RESULT_* */
#define IDL_AUTH_STATUS_RESULT_MASK       0x00000600u
#define IDL_AUTH_STATUS_CMD_ERR_SHIFT     11u   /* the last command was refused */
#define IDL_AUTH_STATUS_CMD_ERR_MASK      0x00000800u
#define IDL_AUTH_STATUS_RNG_REPEAT_SHIFT  12u   /* the RNG repeated a value (sticky) */
#define IDL_AUTH_STATUS_RNG_REPEAT_MASK   0x00001000u
#define IDL_AUTH_CMD          0x004u   /* WO */
#define IDL_AUTH_CMD_CHALLENGE_SHIFT      0u
#define IDL_AUTH_CMD_CHALLENGE_MASK       0x00000001u
#define IDL_AUTH_CMD_SUBMIT_SHIFT         1u
#define IDL_AUTH_CMD_SUBMIT_MASK          0x00000002u
#define IDL_AUTH_CMD_RELOCK_SHIFT         2u
#define IDL_AUTH_CMD_RELOCK_MASK          0x00000004u
#define IDL_AUTH_CMD_LEVEL_SHIFT          4u    /* level requested by SUBMIT */
#define IDL_AUTH_CMD_LEVEL_MASK           0x00000030u
#define IDL_AUTH_NONCE_LO     0x008u   /* RO: nonce [31:0], 0 without a challenge */
#define IDL_AUTH_NONCE_HI     0x00Cu   /* RO: nonce [63:32] */
#define IDL_AUTH_RESP_LO      0x010u   /* WO: response [31:0] */
#define IDL_AUTH_RESP_HI      0x014u   /* WO: response [63:32] */
#define IDL_AUTH_FAILS        0x018u   /* RO */
#define IDL_AUTH_FAILS_CONSEC_SHIFT       0u    /* consecutive failures, saturating */
#define IDL_AUTH_FAILS_CONSEC_MASK        0x0000FFFFu
#define IDL_AUTH_FAILS_TOTAL_SHIFT        16u   /* failures since reset, saturating */
#define IDL_AUTH_FAILS_TOTAL_MASK         0xFFFF0000u
#define IDL_AUTH_DENIED       0x01Cu   /* RO: [15:0] debug accesses refused by the lock */
#define IDL_AUTH_LOCKOUT_LEFT 0x020u   /* RO: [30:0] lock-out units of 1024 cycles left */
#define IDL_AUTH_DEVID        0x024u   /* RO: device ID of the message (JTAG IDCODE) */
#define IDL_AUTH_MAX_FAIL     0x040u   /* RW, APB only: [7:0] failures before lock-out */
#define IDL_AUTH_LOCKOUT_BASE 0x044u   /* RW, APB only: [15:0] first delay, 1024-cycle units */
#define IDL_AUTH_POLICY_LOCK  0x048u   /* RW, APB only: [0] set-once lock of the policy */

#define IDL_AUTH_LEVEL_LOCKED  0u      /* frames 0 and 11 only */
#define IDL_AUTH_LEVEL_NONINV  1u      /* every frame but writes to frame 6 */
#define IDL_AUTH_LEVEL_INV     2u      /* every frame */
#define IDL_AUTH_RESULT_NONE   0u
#define IDL_AUTH_RESULT_OK     1u
#define IDL_AUTH_RESULT_FAIL   2u
#define IDL_AUTH_MSG_BYTES     13u     /* SipHash-2-4 message: nonce, device ID, level */

/* ------------------------------------------------------------------------------------------
 * Frame 16 + i: instruction trace encoder of core i (core i domain)
 * ---------------------------------------------------------------------------------------- */
#define IDL_ITE_CTRL          0x000u   /* RW */
#define IDL_ITE_CTRL_EN_SHIFT           0u      /* reset 0 */
#define IDL_ITE_CTRL_EN_MASK            0x00000001u

#define IDL_ITE_SYNC_PERIOD   0x004u   /* RW */
#define IDL_ITE_SYNC_PERIOD_EVENTS_SHIFT 0u     /* events between SYNCs (reset 1024; 0 off) */
#define IDL_ITE_SYNC_PERIOD_EVENTS_MASK  0x0000FFFFu

#define IDL_ITE_IDLE_CLOSE    0x008u   /* RW */
#define IDL_ITE_IDLE_CLOSE_CYCLES_SHIFT 0u      /* core cycles before a message closes (64) */
#define IDL_ITE_IDLE_CLOSE_CYCLES_MASK  0x0000FFFFu

#define IDL_ITE_FLUSH         0x00Cu   /* RW */
#define IDL_ITE_FLUSH_FLUSH_SHIFT       0u      /* write: flush; read: flush in progress */
#define IDL_ITE_FLUSH_FLUSH_MASK        0x00000001u
#define IDL_ITE_FLUSH_SYNC_SHIFT        1u      /* write: with SYNC */
#define IDL_ITE_FLUSH_SYNC_MASK         0x00000002u

#define IDL_ITE_STATUS        0x010u   /* RO/W1C */
#define IDL_ITE_STATUS_ENABLED_SHIFT    0u
#define IDL_ITE_STATUS_ENABLED_MASK     0x00000001u
#define IDL_ITE_STATUS_GATED_SHIFT      1u      /* clock gated (idle) */
#define IDL_ITE_STATUS_GATED_MASK       0x00000002u
#define IDL_ITE_STATUS_OVERFLOW_SHIFT   2u      /* overflow occurred (W1C) */
#define IDL_ITE_STATUS_OVERFLOW_MASK    0x00000004u

#define IDL_ITE_OVF_COUNT     0x014u   /* RO: OVERFLOW messages since reset (saturating) */
#define IDL_ITE_DROP_COUNT    0x018u   /* RO: events dropped since reset (saturating) */

#define IDL_ITE_CLKGATE       0x01Cu   /* RW */
#define IDL_ITE_CLKGATE_IDLE_SHIFT      0u      /* idle cycles before gating (reset 16) */
#define IDL_ITE_CLKGATE_IDLE_MASK       0x0000FFFFu
#define IDL_ITE_CLKGATE_EN_SHIFT        31u     /* gating enabled (reset 1) */
#define IDL_ITE_CLKGATE_EN_MASK         0x80000000u

/* Trace filter (doc/filter.rst). ITE_FILT_CTRL may change while tracing; the other RW
 * filter registers are quasi-static: a write while ITE_CTRL.EN is 1 answers PSLVERR. */
#define IDL_ITE_FILT_CTRL     0x020u   /* RW, live (reset 0x000000F7) */
#define IDL_ITE_FILT_CTRL_PRIV_SHIFT    0u      /* trace at U (bit 0), S (1), M (2) (0b111) */
#define IDL_ITE_FILT_CTRL_PRIV_MASK     0x00000007u
#define IDL_ITE_FILT_CTRL_PRIV_U_MASK   0x00000001u
#define IDL_ITE_FILT_CTRL_PRIV_S_MASK   0x00000002u
#define IDL_ITE_FILT_CTRL_PRIV_M_MASK   0x00000004u   /* also the reserved level 2 */
#define IDL_ITE_FILT_CTRL_SEQ_SHIFT     4u      /* trace in sequencer state s: bit 4 + s (0xF) */
#define IDL_ITE_FILT_CTRL_SEQ_MASK      0x000000F0u
#define IDL_ITE_FILT_CTRL_RANGE_EN_SHIFT   8u   /* bit 8 + r: range r enabled (0) */
#define IDL_ITE_FILT_CTRL_RANGE_EN_MASK    0x00000F00u
#define IDL_ITE_FILT_CTRL_RANGE_EXCL_SHIFT 12u  /* bit 12 + r: range r excludes (0) */
#define IDL_ITE_FILT_CTRL_RANGE_EXCL_MASK  0x0000F000u
#define IDL_ITE_FILT_CTRL_RESET         0x000000F7u

#define IDL_ITE_SS_CTRL       0x024u   /* RW, quasi-static */
#define IDL_ITE_SS_CTRL_START_EN_MASK   0x00000001u   /* start point enabled (0) */
#define IDL_ITE_SS_CTRL_STOP_EN_MASK    0x00000002u   /* stop point enabled (0) */

#define IDL_ITE_FILT_STATUS   0x028u   /* RO */
#define IDL_ITE_FILT_STATUS_ON_MASK     0x00000001u   /* tracing on after the last slot */
#define IDL_ITE_FILT_STATUS_SS_MASK     0x00000002u   /* start/stop state */
#define IDL_ITE_FILT_STATUS_SEQ_SHIFT   2u      /* sequencer state seen in the core domain */
#define IDL_ITE_FILT_STATUS_SEQ_MASK    0x0000000Cu
#define IDL_ITE_FILT_STATUS_REASON_SHIFT 4u     /* reason of the last TRACE_OFF */
#define IDL_ITE_FILT_STATUS_REASON_MASK  0x00000030u

#define IDL_ITE_OFF_COUNT     0x02Cu   /* RO: TRACE_OFF records written (saturating) */
#define IDL_ITE_START_L       0x030u   /* RW, quasi-static: start address [31:0] */
#define IDL_ITE_START_H       0x034u   /* RW, quasi-static: start address [63:32] */
#define IDL_ITE_STOP_L        0x038u   /* RW, quasi-static: stop address [31:0] */
#define IDL_ITE_STOP_H        0x03Cu   /* RW, quasi-static: stop address [63:32] */
#define IDL_ITE_NUM_RANGES    4u
#define IDL_ITE_RANGE_LO_L(r) (0x040u + 0x10u * (unsigned)(r))   /* RW, q-s: LO_r [31:0] */
#define IDL_ITE_RANGE_LO_H(r) (0x044u + 0x10u * (unsigned)(r))   /* RW, q-s: LO_r [63:32] */
#define IDL_ITE_RANGE_HI_L(r) (0x048u + 0x10u * (unsigned)(r))   /* RW, q-s: HI_r [31:0] */
#define IDL_ITE_RANGE_HI_H(r) (0x04Cu + 0x10u * (unsigned)(r))   /* RW, q-s: HI_r [63:32] */

/* ------------------------------------------------------------------------------------------
 * Frame 20 + j: bus trace encoder of tap j (system domain). Counters are 32 bits,
 * saturating, cleared by reset and by BTE_CTRL.CLEAR.
 * ---------------------------------------------------------------------------------------- */
#define IDL_BTE_CTRL          0x000u   /* RW; a reserved MODE (6, 7) answers PSLVERR */
#define IDL_BTE_CTRL_MODE_SHIFT         0u      /* requested mode, IDL_BMODE_* (reset OFF) */
#define IDL_BTE_CTRL_MODE_MASK          0x00000007u
#define IDL_BTE_CTRL_DCAP_SHIFT         8u      /* data capture */
#define IDL_BTE_CTRL_DCAP_MASK          0x00000100u
#define IDL_BTE_CTRL_CLEAR_SHIFT        31u     /* write 1: clear the counters (reads 0) */
#define IDL_BTE_CTRL_CLEAR_MASK         0x80000000u

#define IDL_BTE_MODE_BOUND    0x004u   /* RW */
#define IDL_BTE_MODE_BOUND_CYCLES_SHIFT 0u      /* wait for a burst boundary (reset 1024) */
#define IDL_BTE_MODE_BOUND_CYCLES_MASK  0x0000FFFFu

#define IDL_BTE_CHAN_EN       0x008u   /* RW: channels traced (reset 0x1F) */
#define IDL_BTE_CHAN_EN_AW_MASK         0x00000001u
#define IDL_BTE_CHAN_EN_W_MASK          0x00000002u
#define IDL_BTE_CHAN_EN_B_MASK          0x00000004u
#define IDL_BTE_CHAN_EN_AR_MASK         0x00000008u
#define IDL_BTE_CHAN_EN_R_MASK          0x00000010u

#define IDL_BTE_ID_FILTER     0x00Cu   /* RW: pass when ((ID ^ VALUE) & MASK) == 0 */
#define IDL_BTE_ID_FILTER_VALUE_SHIFT   0u
#define IDL_BTE_ID_FILTER_VALUE_MASK    0x000000FFu
#define IDL_BTE_ID_FILTER_IDMASK_SHIFT  8u
#define IDL_BTE_ID_FILTER_IDMASK_MASK   0x0000FF00u
#define IDL_BTE_ID_FILTER_EN_SHIFT      31u
#define IDL_BTE_ID_FILTER_EN_MASK       0x80000000u

#define IDL_BTE_CLKGATE       0x010u   /* RW */
#define IDL_BTE_CLKGATE_IDLE_SHIFT      0u      /* quiet cycles before gating (reset 16) */
#define IDL_BTE_CLKGATE_IDLE_MASK       0x0000FFFFu
#define IDL_BTE_CLKGATE_EN_SHIFT        31u     /* gating enabled (reset 1) */
#define IDL_BTE_CLKGATE_EN_MASK         0x80000000u

#define IDL_BTE_IDLE_CLOSE    0x014u   /* RW */
#define IDL_BTE_IDLE_CLOSE_CYCLES_SHIFT 0u      /* cycles before a message closes (64) */
#define IDL_BTE_IDLE_CLOSE_CYCLES_MASK  0x0000FFFFu

#define IDL_BTE_FLUSH         0x018u   /* RW */
#define IDL_BTE_FLUSH_FLUSH_SHIFT       0u      /* write 1: flush; read: in progress */
#define IDL_BTE_FLUSH_FLUSH_MASK        0x00000001u
#define IDL_BTE_FLUSH_SYNC_SHIFT        1u      /* with SYNC */
#define IDL_BTE_FLUSH_SYNC_MASK         0x00000002u

#define IDL_BTE_STATUS        0x01Cu   /* RO, W1C */
#define IDL_BTE_STATUS_ENABLED_SHIFT    0u      /* current mode not OFF */
#define IDL_BTE_STATUS_ENABLED_MASK     0x00000001u
#define IDL_BTE_STATUS_GATED_SHIFT      1u      /* pipeline clock gated */
#define IDL_BTE_STATUS_GATED_MASK       0x00000002u
#define IDL_BTE_STATUS_PENDING_SHIFT    2u      /* mode change pending */
#define IDL_BTE_STATUS_PENDING_MASK     0x00000004u
#define IDL_BTE_STATUS_OVERFLOW_SHIFT   3u      /* W1C */
#define IDL_BTE_STATUS_OVERFLOW_MASK    0x00000008u
#define IDL_BTE_STATUS_PROTOCOL_SHIFT   4u      /* orphan or early write response (W1C) */
#define IDL_BTE_STATUS_PROTOCOL_MASK    0x00000010u
#define IDL_BTE_STATUS_MODE_SHIFT       8u      /* current mode */
#define IDL_BTE_STATUS_MODE_MASK        0x00000700u

#define IDL_BTE_REC_COUNT       0x020u   /* RO: records written into the buffer */
#define IDL_BTE_DROP_COUNT      0x024u   /* RO: records dropped */
#define IDL_BTE_OVF_COUNT       0x028u   /* RO: PKT_OVERFLOW messages written */
#define IDL_BTE_UNTRACKED_COUNT 0x02Cu   /* RO: AW and AR not tracked, while enabled */
#define IDL_BTE_ORPHAN_COUNT    0x030u   /* RO: orphan B and R beats, while enabled */
#define IDL_BTE_FORCED_COUNT    0x034u   /* RO: forced mode changes */
#define IDL_BTE_SETTLE          0x038u   /* RW (reset 0x00000100) */
#define IDL_BTE_SETTLE_CYCLES_SHIFT     0u      /* settle window after the enable, cycles */
#define IDL_BTE_SETTLE_CYCLES_MASK      0x0000FFFFu
#define IDL_BTE_SETTLE_PREEN_SHIFT      31u     /* classify pre-enable responses */
#define IDL_BTE_SETTLE_PREEN_MASK       0x80000000u
#define IDL_BTE_PREEN_COUNT     0x03Cu   /* RO: pre-enable B and R beats, while enabled */
#define IDL_BTE_EARLY_B_COUNT   0x040u   /* RO: write responses before the last data beat */

/* Address and AxPROT filter (doc/filter.rst): every RW register is quasi-static, a write
 * while BTE_STATUS.ENABLED is 1 or BTE_CTRL.MODE is not OFF answers PSLVERR. */
#define IDL_BTE_STATUS_WORDER_LOST_SHIFT 5u     /* write-data order lost (W1C) */
#define IDL_BTE_STATUS_WORDER_LOST_MASK  0x00000020u

#define IDL_BTE_NUM_RANGES      2u
#define IDL_BTE_FILT_CTRL       0x044u   /* RW, quasi-static (reset 0) */
#define IDL_BTE_FILT_CTRL_AW_MASK(r)    (0x01u << (8u * (unsigned)(r)))   /* range on AW */
#define IDL_BTE_FILT_CTRL_AR_MASK(r)    (0x02u << (8u * (unsigned)(r)))   /* range on AR */
#define IDL_BTE_FILT_CTRL_EXCL_MASK(r)  (0x04u << (8u * (unsigned)(r)))   /* exclude range */

#define IDL_BTE_PROT_FILT       0x048u   /* RW, quasi-static: pass if ((prot^VALUE)&CARE)==0 */
#define IDL_BTE_PROT_FILT_VALUE_SHIFT   0u
#define IDL_BTE_PROT_FILT_VALUE_MASK    0x00000007u
#define IDL_BTE_PROT_FILT_CARE_SHIFT    8u
#define IDL_BTE_PROT_FILT_CARE_MASK     0x00000700u
#define IDL_AXPROT_PRIV_MASK            0x1u    /* AxPROT[0] privileged */
#define IDL_AXPROT_NONSEC_MASK          0x2u    /* AxPROT[1] non-secure */
#define IDL_AXPROT_INSTR_MASK           0x4u    /* AxPROT[2] instruction */

#define IDL_BTE_FILT_COUNT      0x04Cu   /* RO: AW and AR removed by the filter, while enabled */
#define IDL_BTE_RANGE_LO_L(r)   (0x050u + 0x10u * (unsigned)(r))   /* RW, q-s: LO_r [31:0] */
#define IDL_BTE_RANGE_LO_H(r)   (0x054u + 0x10u * (unsigned)(r))   /* RW, q-s: [7:0] LO_r [39:32] */
#define IDL_BTE_RANGE_HI_L(r)   (0x058u + 0x10u * (unsigned)(r))   /* RW, q-s: HI_r [31:0] */
#define IDL_BTE_RANGE_HI_H(r)   (0x05Cu + 0x10u * (unsigned)(r))   /* RW, q-s: [7:0] HI_r [39:32] */
#define IDL_BTE_RANGE_H_MASK    0x000000FFu

/* Bus PKT_SYNC byte 0000_fooo: f, the address or AxPROT filter in effect */
#define IDL_BSYNC_FILT_MASK     0x08u
/* XMARK 110w_wpqe: ww, data ahead of the cycle's AW (only with the SYNC flag f) */
#define IDL_XMARK_WW_SHIFT      3u
#define IDL_XMARK_WW_MASK       0x18u
#define IDL_XMARK_WW_NONE       0u
#define IDL_XMARK_WW_PART       1u      /* first beats of its burst came before the AW */
#define IDL_XMARK_WW_WHOLE      2u      /* whole burst came before the AW */
#define IDL_XMARK_WW_LOST       3u      /* write-data order lost */

/* ------------------------------------------------------------------------------------------
 * Frame 24 + j: performance monitor of tap j (system domain). Window w = 0..2; histogram
 * bins k < HIST_BINS; bounds i < HIST_BINS - 1 (IDL_CFG1_HIST_BINS gives HIST_BINS).
 * ---------------------------------------------------------------------------------------- */
#define IDL_PMU_NUM_WIN       3u

#define IDL_PMU_CTRL          0x000u   /* RW */
#define IDL_PMU_CTRL_SAT_SHIFT          0u      /* counters saturate (1, reset) or wrap */
#define IDL_PMU_CTRL_SAT_MASK           0x00000001u
#define IDL_PMU_CTRL_WIN_EN_SHIFT       1u      /* window enables */
#define IDL_PMU_CTRL_WIN_EN_MASK        0x0000000Eu
#define IDL_PMU_CTRL_LAT_EV_EN_SHIFT    4u      /* latency events */
#define IDL_PMU_CTRL_LAT_EV_EN_MASK     0x00000010u
#define IDL_PMU_CTRL_EN_SHIFT           5u      /* monitor enabled */
#define IDL_PMU_CTRL_EN_MASK            0x00000020u

#define IDL_PMU_CMD           0x004u   /* WO: write 1 to a bit; reads 0 */
#define IDL_PMU_CMD_START_MASK          0x00000001u
#define IDL_PMU_CMD_STOP_MASK           0x00000002u
#define IDL_PMU_CMD_CLEAR_MASK          0x00000004u
#define IDL_PMU_CMD_SNAPSHOT_MASK       0x00000008u

#define IDL_PMU_STATUS        0x008u   /* RO */
#define IDL_PMU_STATUS_RUNNING_MASK     0x00000001u
#define IDL_PMU_STATUS_EN_MASK          0x00000002u
#define IDL_PMU_STATUS_OVF_MASK         0x00000004u   /* some overflow flag set */
#define IDL_PMU_STATUS_SNAPPED_MASK     0x00000008u   /* a snapshot since reset */

#define IDL_PMU_OVF           0x00Cu   /* RO: live overflow flags; cleared by CLEAR */
#define IDL_PMU_OVF_RD_COUNT_SHIFT      0u      /* per window */
#define IDL_PMU_OVF_RD_COUNT_MASK       0x00000007u
#define IDL_PMU_OVF_WR_COUNT_SHIFT      3u
#define IDL_PMU_OVF_WR_COUNT_MASK       0x00000038u
#define IDL_PMU_OVF_RD_BYTES_SHIFT      6u
#define IDL_PMU_OVF_RD_BYTES_MASK       0x000001C0u
#define IDL_PMU_OVF_WR_BYTES_SHIFT      9u
#define IDL_PMU_OVF_WR_BYTES_MASK       0x00000E00u
#define IDL_PMU_OVF_RD_HIST_MASK        0x00001000u
#define IDL_PMU_OVF_WR_HIST_MASK        0x00002000u
#define IDL_PMU_OVF_CYCLE_MASK          0x00004000u
#define IDL_PMU_OVF_RD_UNTRK_MASK       0x00008000u
#define IDL_PMU_OVF_WR_UNTRK_MASK       0x00010000u

#define IDL_PMU_RD_LAT_THRESH 0x010u   /* RW: [15:0] cycles (reset 0xFFFF) */
#define IDL_PMU_WR_LAT_THRESH 0x014u   /* RW: [15:0] cycles (reset 0xFFFF) */

#define IDL_PMU_WIN_BASE_LO(w)   (0x020u + 0x10u * (unsigned)(w))   /* RW: base [31:0] */
#define IDL_PMU_WIN_BASE_HI(w)   (0x024u + 0x10u * (unsigned)(w))   /* RW: [7:0] base [39:32] */
#define IDL_PMU_WIN_LIMIT_LO(w)  (0x028u + 0x10u * (unsigned)(w))   /* RW: limit, inclusive */
#define IDL_PMU_WIN_LIMIT_HI(w)  (0x02Cu + 0x10u * (unsigned)(w))   /* RW: [7:0] [39:32] */
#define IDL_PMU_RD_BOUND(i)      (0x080u + 4u * (unsigned)(i))      /* RW: reset 16 (i + 1) */
#define IDL_PMU_WR_BOUND(i)      (0x0C0u + 4u * (unsigned)(i))      /* RW: reset 16 (i + 1) */

/* Snapshot registers (RO; 0 before the first SNAPSHOT) */
#define IDL_PMU_SNAP_CYCLE_LO    0x100u
#define IDL_PMU_SNAP_CYCLE_HI    0x104u   /* [15:0] CYCLE [47:32] */
#define IDL_PMU_SNAP_PEAK        0x108u
#define IDL_PMU_SNAP_PEAK_RD_SHIFT      0u
#define IDL_PMU_SNAP_PEAK_RD_MASK       0x0000001Fu
#define IDL_PMU_SNAP_PEAK_WR_SHIFT      16u
#define IDL_PMU_SNAP_PEAK_WR_MASK       0x001F0000u
#define IDL_PMU_SNAP_OVF         0x10Cu   /* fields as IDL_PMU_OVF */
#define IDL_PMU_SNAP_RD_UNTRK    0x110u
#define IDL_PMU_SNAP_WR_UNTRK    0x114u
#define IDL_PMU_SNAP_RD_COUNT(w)    (0x120u + 0x18u * (unsigned)(w))
#define IDL_PMU_SNAP_WR_COUNT(w)    (0x124u + 0x18u * (unsigned)(w))
#define IDL_PMU_SNAP_RD_BYTES_LO(w) (0x128u + 0x18u * (unsigned)(w))
#define IDL_PMU_SNAP_RD_BYTES_HI(w) (0x12Cu + 0x18u * (unsigned)(w))   /* [15:0] [47:32] */
#define IDL_PMU_SNAP_WR_BYTES_LO(w) (0x130u + 0x18u * (unsigned)(w))
#define IDL_PMU_SNAP_WR_BYTES_HI(w) (0x134u + 0x18u * (unsigned)(w))   /* [15:0] [47:32] */
#define IDL_PMU_SNAP_RD_HIST(k)     (0x180u + 4u * (unsigned)(k))
#define IDL_PMU_SNAP_WR_HIST(k)     (0x1C0u + 4u * (unsigned)(k))

/* ==========================================================================================
 * Trace stream (doc/stream.rst); names as in idl_pkg with the IDL_ prefix
 * ======================================================================================== */

/* Fixed widths */
#define IDL_PC_W              64u
#define IDL_TS_W              48u
#define IDL_TS_BYTES          6u
#define IDL_NUM_SLICES        4u
#define IDL_SLICE_W           16u
#define IDL_SLICE_BYTES       2u
#define IDL_MSG_BYTES         32u      /* largest message payload */
#define IDL_PKT_HDR_BYTES     2u       /* header byte 0 and length byte */
#define IDL_MAX_PKT_BYTES     40u      /* PKT_HDR_BYTES + TS_BYTES + MSG_BYTES */

/* Retirement ingress instruction types (itype_e) */
#define IDL_ITYPE_SEQ         0u
#define IDL_ITYPE_BR_NT       1u
#define IDL_ITYPE_BR_T        2u
#define IDL_ITYPE_JUMP        3u
#define IDL_ITYPE_JUMP_IND    4u
#define IDL_ITYPE_XRET        5u
#define IDL_ITYPE_EXC         6u
#define IDL_ITYPE_INT         7u

/* Privilege levels (priv_e) */
#define IDL_PRIV_U            0u
#define IDL_PRIV_S            1u
#define IDL_PRIV_R            2u       /* reserved encoding, traced as given */
#define IDL_PRIV_M            3u

/* Packet types (pkt_type_e): high nibble of header byte 0; 0x0 and 0xF are never types */
#define IDL_PKT_SYNC          0x1u
#define IDL_PKT_INST          0x2u
#define IDL_PKT_OVERFLOW      0x3u
#define IDL_PKT_BUS           0x4u
#define IDL_PKT_MODE          0x5u
#define IDL_PKT_TRIGGER       0x6u
#define IDL_PKT_SEQ           0x7u
#define IDL_PKT_RUNCTL        0x8u
#define IDL_PKT_SWSTIM        0x9u
#define IDL_PKT_PROHIBITED    0xAu     /* tracing prohibited (doc/auth.rst) */

/* Packet header byte 0 = {type[3:0], 0, tsn[2:0]}; byte 1 = payload length (0..32) */
#define IDL_PKT_TYPE_SHIFT    4u
#define IDL_PKT_TYPE_MASK     0xF0u
#define IDL_PKT_TSN_SHIFT     0u
#define IDL_PKT_TSN_MASK      0x07u
#define IDL_PKT_TSN_W         3u

/* Funnel stream bytes at a chunk boundary */
#define IDL_FUN_PAD           0x00u    /* padding, skipped */
#define IDL_FUN_ID_BASE       0xF0u    /* source ID byte = FUN_ID_BASE + source */
#define IDL_FUN_SYNC_BYTE     0xFFu    /* alignment sync frame byte */
#define IDL_SYNC_FRAME_BYTES  8u       /* eight FUN_SYNC_BYTE, word aligned */

/* Source numbers, identical in every configuration */
#define IDL_SRC_CORE_BASE     0u       /* core i -> i */
#define IDL_SRC_TAP_BASE      4u       /* tap j -> 4 + j */
#define IDL_SRC_SYS           8u       /* system source */
#define IDL_SRC_NUM_W         4u
#define IDL_SRC_ID_CORE(i)    (IDL_FUN_ID_BASE + IDL_SRC_CORE_BASE + (unsigned)(i))
#define IDL_SRC_ID_TAP(j)     (IDL_FUN_ID_BASE + IDL_SRC_TAP_BASE + (unsigned)(j))
#define IDL_SRC_ID_SYS        (IDL_FUN_ID_BASE + IDL_SRC_SYS)

/*
 * Instruction records inside a PKT_INST payload. The *_PFX values are the prefixes as in
 * idl_pkg (IREC_*_PFX, right aligned); *_PFX_W is their width from bit 7 down.
 *   HIT     00ii_iiii                      dictionary index i
 *   REPEAT  010c_cccc                      previous HIT c+1 more times (1..32)
 *           011c_cccc cccc_cccc            c+1 more times (1..8192), c[12:8] in byte 0
 *   MISS    10bb_bttt, slices              nb = bbb branch, nt = ttt target slices
 *   TRAP    110i_0eee, cause, 0000_0hhh    i interrupt, ne = eee epc, nh = hhh handler
 *   PRIV    1110_00pp                      privilege pp from the next instruction on
 *   TRACE_OFF 1110_01rr                    tracing off by a filter, reason rr
 *   1110_1xxx data-address records; SEQ_REPEAT 1111_ppcc (pp < 3), 1111_11xx reserved
 */
#define IDL_IREC_HIT_PFX        0x0u
#define IDL_IREC_HIT_PFX_W      2u
#define IDL_IREC_REPEAT_PFX     0x1u
#define IDL_IREC_REPEAT_PFX_W   2u
#define IDL_IREC_MISS_PFX       0x2u
#define IDL_IREC_MISS_PFX_W     2u
#define IDL_IREC_TRAP_PFX       0x6u
#define IDL_IREC_TRAP_PFX_W     3u
#define IDL_IREC_PRIV_PFX       0x38u
#define IDL_IREC_PRIV_PFX_W     6u
#define IDL_IREC_OFF_PFX        0x39u
#define IDL_IREC_OFF_PFX_W      6u
#define IDL_IREC_HAS_PFX(b, rec) \
  ((((unsigned)(b) & 0xFFu) >> (8u - rec##_PFX_W)) == rec##_PFX)

#define IDL_IREC_HIT_INDEX_MASK       0x3Fu
#define IDL_IREC_REPEAT_LONG_MASK     0x20u   /* set: two-byte REPEAT */
#define IDL_IREC_REPEAT_COUNT_MASK    0x1Fu   /* c (short) or c[12:8] (long) */
#define IDL_IREC_REPEAT_SHORT_MAX     32u
#define IDL_IREC_REPEAT_LONG_MAX      8192u
#define IDL_IREC_MISS_NB_SHIFT        3u
#define IDL_IREC_MISS_NB_MASK         0x38u
#define IDL_IREC_MISS_NT_SHIFT        0u
#define IDL_IREC_MISS_NT_MASK         0x07u
#define IDL_IREC_TRAP_INT_MASK        0x10u   /* byte 0: interrupt */
#define IDL_IREC_TRAP_NE_SHIFT        0u      /* byte 0: epc slices */
#define IDL_IREC_TRAP_NE_MASK         0x07u
#define IDL_IREC_TRAP_NH_SHIFT        0u      /* byte 2: handler slices */
#define IDL_IREC_TRAP_NH_MASK         0x07u
#define IDL_IREC_PRIV_PRIV_SHIFT      0u
#define IDL_IREC_PRIV_PRIV_MASK       0x03u
#define IDL_IREC_OFF_REASON_MASK      0x03u   /* TRACE_OFF reason, IDL_OFF_* */
#define IDL_OFF_RANGE                 0u      /* instruction address ranges */
#define IDL_OFF_STOP                  1u      /* stop point retired */
#define IDL_OFF_PRIV                  2u      /* privilege mask */
#define IDL_OFF_SEQ                   3u      /* trigger sequencer state */
#define IDL_IREC_MAX_BYTES            19u     /* a TRAP with four slices each */

/* PKT_SYNC payload of an instruction source: byte 0 {00000, kind, priv[1:0]}, 1..8 pc */
#define IDL_SYNC_START        0u       /* pc is the next instruction to retire */
#define IDL_SYNC_END          1u       /* pc is the last instruction retired */
#define IDL_ISYNC_KIND_SHIFT  2u
#define IDL_ISYNC_KIND_MASK   0x04u
#define IDL_ISYNC_PRIV_SHIFT  0u
#define IDL_ISYNC_PRIV_MASK   0x03u
#define IDL_ISYNC_BYTES       9u
#define IDL_OVF_BYTES         2u       /* dropped-record count, saturating at 65535 */

/* PKT_MODE payload {forced, 0000, mode[2:0]} and bus resolution modes (bmode_e) */
#define IDL_MODE_FORCED_MASK  0x80u
#define IDL_MODE_MODE_MASK    0x07u
#define IDL_BMODE_OFF         0u
#define IDL_BMODE_FC          1u       /* full signal, cycle timing */
#define IDL_BMODE_FT          2u       /* full signal, transaction timing */
#define IDL_BMODE_BC          3u       /* bus state, cycle timing */
#define IDL_BMODE_BT          4u       /* bus state, transaction timing */
#define IDL_BMODE_MT          5u       /* master operation, transaction timing */

/* PKT_PROHIBITED payload: 1 byte, reason */
#define IDL_PROHIB_NIDEN      0x01u    /* non-invasive debug disabled */

/* PKT_RUNCTL payload {event[3:0], core[3:0]} */
#define IDL_RUNCTL_EVENT_SHIFT 4u
#define IDL_RUNCTL_EVENT_MASK  0xF0u
#define IDL_RUNCTL_CORE_SHIFT  0u
#define IDL_RUNCTL_CORE_MASK   0x0Fu

#endif /* IDL_DTS_REGS_H */
