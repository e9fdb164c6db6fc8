// idl_pkg: shared widths, encodings and record types of the Idyll-DTS debug and trace
// subsystem. Every name here is defined in doc/stream.rst (encodings) and
// doc/architecture.rst (widths); this file is the single RTL copy of those tables.
// Configuration-dependent widths (FUNNEL_W, DICT_ENTRIES, ...) are module parameters of
// idl_dts, not package constants; the helpers below derive field widths from them.
package idl_pkg;

  // The constant tables below are kept column-aligned for reading; the formatter would
  // collapse the alignment.
  // verilog_format: off

  // ---------------------------------------------------------------------------------------
  // Fixed widths (identical in every configuration)
  // ---------------------------------------------------------------------------------------
  localparam int unsigned PC_W         = 64;  // retirement address width (RV64)
  localparam int unsigned TS_W         = 48;  // timestamp width
  localparam int unsigned TS_BYTES     = 6;   // TS_W / 8
  localparam int unsigned TS_GROUP_W   = 8;   // idl_ts_sync: bits per group of its first stage
  localparam int unsigned TS_SYNC_EDGES = 4;  // idl_ts_sync: 2 flops and 2 conversion stages
  localparam int unsigned TS_JUMP_HOLD = 16;  // idl_ts_sync: hold after a jump-flag change
  // Edges a reopened receiver needs for a fresh count, also after a flag change while closed.
  localparam int unsigned TS_OPEN_EDGES = TS_SYNC_EDGES + TS_JUMP_HOLD;
  localparam int unsigned CAUSE_W      = 8;   // trap cause carried on a trap slot
  localparam int unsigned PRIV_W       = 2;   // privilege level (RISC-V U/S/M encoding)
  localparam int unsigned AXI_DATA_W   = 64;  // tap and memory-sink data width
  localparam int unsigned AXI_ADDR_W   = 40;  // tap and memory-sink address width
  localparam int unsigned AXI_ID_W     = 8;   // tap and memory-sink ID width
  localparam int unsigned AXI_STRB_W   = AXI_DATA_W / 8;
  localparam int unsigned AXI_LEN_W    = 8;   // AxLEN (AXI4: 1 to 256 beats)
  localparam int unsigned AXI_SIZE_W   = 3;   // AxSIZE
  localparam int unsigned AXI_BURST_W  = 2;   // AxBURST
  localparam int unsigned AXI_CACHE_W  = 4;   // AxCACHE
  localparam int unsigned AXI_PROT_W   = 3;   // AxPROT
  localparam int unsigned AXI_QOS_W    = 4;   // AxQOS
  localparam int unsigned AXI_RESP_W   = 2;   // BRESP, RRESP
  localparam int unsigned REG_DATA_W   = 32;  // APB and internal register bus data width
  localparam int unsigned REG_STRB_W   = REG_DATA_W / 8;
  localparam int unsigned APB_ADDR_W   = 17;  // 32 frames of 4 KiB
  localparam int unsigned FRAME_OFS_W  = 12;  // offset inside one 4 KiB frame
  localparam int unsigned FRAME_IDX_W  = APB_ADDR_W - FRAME_OFS_W;
  localparam int unsigned REG_TMO_W    = 16;  // BRIDGE_TIMEOUT: bridged-access time-out
  localparam int unsigned PKTZ_FREE_W  = 8;   // free-word count a packetizer is given
  localparam int unsigned NUM_CMP      = 8;   // trigger comparators
  localparam int unsigned NUM_CNT      = 4;   // trigger counters
  localparam int unsigned NUM_SEQ      = 4;   // sequencer states
  localparam int unsigned NUM_CTI_CH   = 4;   // cross-trigger channels
  localparam int unsigned NUM_WIN      = 3;   // address windows per tap
  localparam int unsigned MAX_CORES    = 4;   // instruction source IDs reserved
  localparam int unsigned MAX_TAPS     = 4;   // bus source IDs reserved
  localparam int unsigned AUTH_KEY_W   = 128; // device key of the debug unlock (SipHash)
  localparam int unsigned AUTH_NONCE_W = 64;  // challenge nonce, random-number port width

  // Addresses are sliced in four equal slices for the address compressor.
  localparam int unsigned NUM_SLICES   = 4;
  localparam int unsigned SLICE_W      = PC_W / NUM_SLICES;   // 16 bits
  localparam int unsigned SLICE_BYTES  = SLICE_W / 8;         // 2 bytes
  localparam int unsigned NSLICE_W     = 3;                   // 0..4 slices emitted

  // Messages and packets
  localparam int unsigned MSG_BYTES     = 32;  // largest message payload
  localparam int unsigned MSG_LEN_W     = 6;   // 0..MSG_BYTES
  localparam int unsigned PKT_HDR_BYTES = 2;   // header byte 0 and length byte
  localparam int unsigned MAX_PKT_BYTES = PKT_HDR_BYTES + TS_BYTES + MSG_BYTES;  // 40

  // ---------------------------------------------------------------------------------------
  // Retirement ingress: instruction type of one slot (doc/stream.rst, "Retirement ingress")
  // ---------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ITYPE_SEQ       = 3'd0,  // sequential instruction, no control transfer
    ITYPE_BR_NT     = 3'd1,  // conditional branch, not taken (filtered like ITYPE_SEQ)
    ITYPE_BR_T      = 3'd2,  // conditional branch, taken
    ITYPE_JUMP      = 3'd3,  // direct jump (jal)
    ITYPE_JUMP_IND  = 3'd4,  // indirect jump (jalr, including returns)
    ITYPE_XRET      = 3'd5,  // trap return (mret, sret)
    ITYPE_EXC       = 3'd6,  // trap slot: synchronous exception (pc = epc, not retired)
    ITYPE_INT       = 3'd7   // trap slot: interrupt (pc = epc, not retired)
  } itype_e;

  typedef enum logic [PRIV_W-1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_R = 2'd2,  // reserved encoding, traced as given
    PRIV_M = 2'd3
  } priv_e;

  // ---------------------------------------------------------------------------------------
  // Packet types: high nibble of packet header byte 0 (doc/stream.rst, "Packet header").
  // Nibbles 0x0 and 0xF are never packet types, so a header byte never equals a funnel
  // ID, padding or sync-frame byte.
  // ---------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    PKT_SYNC     = 4'h1,  // any source: full timestamp and restart point
    PKT_INST     = 4'h2,  // instruction source: instruction trace records
    PKT_OVERFLOW = 4'h3,  // any encoder: records were dropped
    PKT_BUS      = 4'h4,  // bus source: bus trace records
    PKT_MODE     = 4'h5,  // bus source: resolution mode marker
    PKT_TRIGGER  = 4'h6,  // system source: trigger fired
    PKT_SEQ      = 4'h7,  // system source: sequencer state change
    PKT_RUNCTL   = 4'h8,  // system source: run-control event
    PKT_SWSTIM   = 4'h9,  // system source: software stimulus
    PKT_PROHIBITED = 4'hA  // any source: tracing prohibited (non-invasive debug disabled)
  } pkt_type_e;

  // Packet header byte 0 = {type[3:0], 1'b0, ts_bytes[2:0]}; byte 1 = payload length.
  localparam int unsigned PKT_TSN_W = 3;

  // ---------------------------------------------------------------------------------------
  // Funnel stream bytes at a chunk boundary (doc/stream.rst, "Funnel stream")
  // ---------------------------------------------------------------------------------------
  localparam logic [7:0] FUN_PAD        = 8'h00;  // padding byte
  localparam logic [7:0] FUN_ID_BASE    = 8'hF0;  // source ID byte = FUN_ID_BASE + source
  localparam logic [7:0] FUN_SYNC_BYTE  = 8'hFF;  // alignment sync frame byte
  localparam int unsigned SYNC_FRAME_BYTES = 8;   // sync frame length, word aligned
  // Source numbers (stable across configurations): core i -> i, tap j -> 4 + j, system -> 8.
  localparam int unsigned SRC_CORE_BASE = 0;
  localparam int unsigned SRC_TAP_BASE  = 4;
  localparam int unsigned SRC_SYS       = 8;
  localparam int unsigned SRC_NUM_W     = 4;

  // ---------------------------------------------------------------------------------------
  // Instruction trace record bytes inside a PKT_INST payload (doc/stream.rst)
  // ---------------------------------------------------------------------------------------
  localparam logic [1:0] IREC_HIT_PFX    = 2'b00;     // 00ii_iiii: dictionary hit, index i
  localparam logic [1:0] IREC_REPEAT_PFX = 2'b01;     // 010c_cccc or 011c_cccc + byte: repeat
  localparam logic [1:0] IREC_MISS_PFX   = 2'b10;     // 10bb_bttt: sliced branch, target
  localparam logic [2:0] IREC_TRAP_PFX   = 3'b110;    // 110i_0eee, cause, 0000_0hhh
  localparam logic [5:0] IREC_PRIV_PFX   = 6'b111000; // 1110_00pp: privilege change
  localparam int unsigned IREC_REPEAT_SHORT_MAX = 32;    // 1..32 in one byte
  localparam int unsigned IREC_REPEAT_LONG_MAX  = 8192;  // 1..8192 in two bytes
  localparam int unsigned IREC_MAX_BYTES = 3 + 2 * NUM_SLICES * SLICE_BYTES;  // 19 (trap)
  // Filtering and data-address trace records (reserved codes of the release 1 stream).
  localparam logic [5:0] IREC_OFF_PFX    = 6'b111001; // 1110_01rr: trace off, reason rr
  localparam logic [4:0] IREC_DATA_PFX   = 5'b11101;  // 1110_1xxx: data-address record
  typedef enum logic [1:0] {
    OFF_RANGE = 2'd0,  // instruction address ranges
    OFF_STOP  = 2'd1,  // stop address point retired
    OFF_PRIV  = 2'd2,  // privilege mask
    OFF_SEQ   = 2'd3   // trigger sequencer state
  } trace_off_e;

  // SYNC payload of an instruction source: byte 0 = {5'b0, kind, priv[1:0]}, bytes 1..8 pc.
  typedef enum logic {
    SYNC_START = 1'b0,  // pc is the next instruction to retire
    SYNC_END   = 1'b1   // pc is the last instruction retired
  } sync_kind_e;
  localparam int unsigned ISYNC_BYTES = 1 + PC_W / 8;  // 9
  localparam int unsigned OVF_BYTES   = 2;             // dropped-record count, saturating

  // ---------------------------------------------------------------------------------------
  // Bus encoder resolution modes (doc/stream.rst, bus source)
  // ---------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    BMODE_OFF = 3'd0,  // encoder disabled
    BMODE_FC  = 3'd1,  // full signal, cycle timing
    BMODE_FT  = 3'd2,  // full signal, transaction timing
    BMODE_BC  = 3'd3,  // bus state, cycle timing
    BMODE_BT  = 3'd4,  // bus state, transaction timing
    BMODE_MT  = 3'd5   // master operation, transaction timing
  } bmode_e;

  // ---------------------------------------------------------------------------------------
  // AXI4 encodings and the transaction record of the outstanding tracker (doc/axi_tracker.rst)
  // ---------------------------------------------------------------------------------------
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR  = 2'b01;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_WRAP  = 2'b10;
  localparam logic [AXI_RESP_W-1:0]  AXI_RESP_OKAY   = 2'b00;
  localparam logic [AXI_RESP_W-1:0]  AXI_RESP_EXOKAY = 2'b01;
  localparam logic [AXI_RESP_W-1:0]  AXI_RESP_SLVERR = 2'b10;
  localparam logic [AXI_RESP_W-1:0]  AXI_RESP_DECERR = 2'b11;

  localparam int unsigned TXN_BYTES_W = 12;  // bytes of one burst: 256 beats x 8 bytes = 2048
  localparam int unsigned TXN_LAT_W   = 16;  // latency in system cycles, saturating
  localparam int unsigned TXN_OCC_W   = 5;   // outstanding count per direction, 0..16
  localparam int unsigned TRK_LAT     = 3;   // tracker: capture-register output to events
  localparam int unsigned SETTLE_W    = 16;  // tracker settle window after an enable, cycles
  // AWID of the memory sink: its AXI master issues it, the power controller counts only the
  // responses that carry it
  localparam logic [AXI_ID_W-1:0] MSINK_AXI_ID = '0;

  // Address-channel payload of one AXI4 transaction (AW or AR).
  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [AXI_ADDR_W-1:0]  addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    logic                   lock;
    logic [AXI_CACHE_W-1:0] cache;
    logic [AXI_PROT_W-1:0]  prot;
    logic [AXI_QOS_W-1:0]   qos;
  } axi_txn_t;

  // ---------------------------------------------------------------------------------------
  // Q-Channel interface states (device side), as in the low-power interface specification
  // ---------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    QST_RUN     = 2'd0,  // QREQn high, QACCEPTn high
    QST_REQUEST = 2'd1,  // QREQn low, decision pending
    QST_STOPPED = 2'd2,  // QREQn low, QACCEPTn low: quiesced
    QST_DENIED  = 2'd3   // QREQn low, QDENY high
  } qstate_e;

  // ---------------------------------------------------------------------------------------
  // Register space: frame index of each unit (doc/registers.rst)
  // ---------------------------------------------------------------------------------------
  localparam int unsigned FRAME_ID      = 0;   // ID, discovery, interrupts
  localparam int unsigned FRAME_TS      = 1;   // timestamp generator (trace domain)
  localparam int unsigned FRAME_FUNNEL  = 2;   // funnel (trace domain)
  localparam int unsigned FRAME_SINK    = 3;   // on-chip sink (trace domain)
  localparam int unsigned FRAME_MSINK   = 4;   // memory sink
  localparam int unsigned FRAME_TRIG    = 5;   // trigger unit
  localparam int unsigned FRAME_CTM     = 6;   // cross-trigger matrix and run control
  localparam int unsigned FRAME_PWR     = 7;   // power and clock controller
  localparam int unsigned FRAME_SYSSRC  = 8;   // system message source
  localparam int unsigned FRAME_DAP     = 9;   // debug access port status
  localparam int unsigned FRAME_TPORT   = 10;  // parallel trace port
  localparam int unsigned FRAME_AUTH    = 11;  // authenticated debug unlock
  localparam int unsigned FRAME_ITE0    = 16;  // instruction encoder of core i: 16 + i
  localparam int unsigned FRAME_BTE0    = 20;  // bus encoder of tap j: 20 + j
  localparam int unsigned FRAME_PMU0    = 24;  // performance monitor of tap j: 24 + j

  // Frames of the system domain reach their units directly (no bridge): the register top
  // carries them as one array, indexed as below.
  localparam int unsigned SYSF_MSINK     = 0;   // frame 4
  localparam int unsigned SYSF_TRIG      = 1;   // frame 5
  localparam int unsigned SYSF_CTM       = 2;   // frame 6
  localparam int unsigned SYSF_PWR       = 3;   // frame 7
  localparam int unsigned SYSF_SYSSRC    = 4;   // frame 8
  localparam int unsigned SYSF_DAP       = 5;   // frame 9
  localparam int unsigned SYSF_BTE0      = 6;   // frame 20 + j: index 6 + j
  localparam int unsigned SYSF_PMU0      = 10;  // frame 24 + j: index 10 + j
  localparam int unsigned SYSF_AUTH      = 14;  // frame 11
  localparam int unsigned NUM_SYS_FRAMES = 15;

  localparam logic [31:0] ID_VALUE      = 32'h4944_5453;  // "IDTS"
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;  // 1.0

  // verilog_format: on

  // ---------------------------------------------------------------------------------------
  // Helper functions (constant or combinational; no division on signals)
  // ---------------------------------------------------------------------------------------
  // Frame number of system-frame index k (SYSF_*).
  function automatic int unsigned sys_frame(input int unsigned k);
    if (k == SYSF_AUTH) return FRAME_AUTH;
    if (k < SYSF_BTE0) return FRAME_MSINK + k;
    if (k < SYSF_PMU0) return FRAME_BTE0 + (k - SYSF_BTE0);
    return FRAME_PMU0 + (k - SYSF_PMU0);
  endfunction

  // Funnel ID byte for funnel input k of a configuration with num_cores and num_taps.
  function automatic logic [7:0] src_id_byte(input int unsigned k, input int unsigned num_cores,
                                             input int unsigned num_taps);
    logic [7:0] src;
    if (k < num_cores) src = 8'(SRC_CORE_BASE + k);
    else if (k < num_cores + num_taps) src = 8'(SRC_TAP_BASE + (k - num_cores));
    else src = 8'(SRC_SYS);
    return FUN_ID_BASE + src;
  endfunction

endpackage
