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
#define IDL_FRAME_CTM         6u    /* cross-trigger matrix and run control: not yet built */
#define IDL_FRAME_PWR         7u    /* power and clock controller: not yet built */
#define IDL_FRAME_SYSSRC      8u    /* system message source (system) */
#define IDL_FRAME_DAP         9u    /* debug access port status (system) */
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
#define IDL_ERR_STATUS_TAP_PROTOCOL_SHIFT    2u
#define IDL_ERR_STATUS_TAP_PROTOCOL_MASK     0x00000004u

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
 *   1110_01xx to 1111_1111 reserved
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

/* PKT_RUNCTL payload {event[3:0], core[3:0]} */
#define IDL_RUNCTL_EVENT_SHIFT 4u
#define IDL_RUNCTL_EVENT_MASK  0xF0u
#define IDL_RUNCTL_CORE_SHIFT  0u
#define IDL_RUNCTL_CORE_MASK   0x0Fu

#endif /* IDL_DTS_REGS_H */
