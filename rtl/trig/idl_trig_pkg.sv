// idl_trig_pkg: encodings, event numbers and register map of the trigger unit (idl_trig),
// as defined in doc/trig.rst; the payload bytes it hands to the system message source are
// in doc/stream.rst (System records).
package idl_trig_pkg;
  import idl_pkg::*;

  // verilog_format: off

  // ---------------------------------------------------------------------------------------
  // Comparators
  // ---------------------------------------------------------------------------------------
  localparam int unsigned CMP_W      = 64;  // compared value width (pc, data; addresses 0-extended)
  localparam int unsigned HCNT_W     = 4;   // per-lane hit count crossing in Gray code
  localparam int unsigned HSUM_W     = 7;   // hits of one comparator in one system cycle
  localparam int unsigned CIDX_W     = 2;   // core or tap index of a comparator source
  localparam int unsigned CMP_TAIL   = 2;   // core cycles the active flag outlasts a hit

  typedef enum logic [2:0] {
    CMODE_MASK = 3'd0,  // (x & B) == (A & B)
    CMODE_IN   = 3'd1,  // A <= x <= B
    CMODE_OUT  = 3'd2,  // x < A || x > B
    CMODE_GT   = 3'd3,  // x > A
    CMODE_LT   = 3'd4   // x < A; 5 to 7 reserved: never match
  } cmp_mode_e;

  typedef enum logic [2:0] {
    CSRC_PC = 3'd0,  // retired pc of core IDX
    CSRC_AR = 3'd1,  // read-address handshake of tap IDX
    CSRC_AW = 3'd2,  // write-address handshake of tap IDX
    CSRC_R  = 3'd3,  // read-data handshake of tap IDX
    CSRC_W  = 3'd4   // write-data handshake of tap IDX; 5 to 7 reserved: nothing
  } cmp_src_e;

  // Tap channels a system slice can compare, as indices of a tap's input registers.
  localparam int unsigned NUM_TAP_CH = 4;
  localparam int unsigned TCH_AR     = 0;  // araddr
  localparam int unsigned TCH_AW     = 1;  // awaddr
  localparam int unsigned TCH_R      = 2;  // rdata
  localparam int unsigned TCH_W      = 3;  // wdata

  // The tap channel a source compares; NUM_TAP_CH for a source that is no tap channel.
  function automatic int unsigned tap_ch(cmp_src_e src);
    unique case (src)
      CSRC_AR: return TCH_AR;
      CSRC_AW: return TCH_AW;
      CSRC_R:  return TCH_R;
      CSRC_W:  return TCH_W;
      default: return NUM_TAP_CH;
    endcase
  endfunction

  // Width of a tap channel's compared field: an address or a data beat.
  function automatic int unsigned tap_ch_w(int unsigned ch);
    return (ch == TCH_AR || ch == TCH_AW) ? AXI_ADDR_W : AXI_DATA_W;
  endfunction

  // Quasi-static configuration of one comparator as the slices read it.
  typedef struct packed {
    cmp_mode_e          mode;
    logic [CMP_W-1:0]   a;
    logic [CMP_W-1:0]   b;
  } cmp_cfg_t;

  // ---------------------------------------------------------------------------------------
  // Events (5-bit event numbers)
  // ---------------------------------------------------------------------------------------
  localparam int unsigned EVT_W        = 5;
  localparam int unsigned NUM_EVT      = 32;
  localparam int unsigned EVT_CMP0     = 0;   // 0..7: comparator k hits
  localparam int unsigned EVT_TC0      = 8;   // 8..11: counter c terminal count
  localparam int unsigned EVT_EXT0     = 12;  // 12..15: cross-trigger channel ch
  localparam int unsigned EVT_MON0     = 16;  // 16..31: monitor event 4 j + w
  localparam int unsigned MON_PER_TAP  = 4;   // window 0, 1, 2 hit; latency above threshold
  localparam int unsigned NUM_MON      = MAX_TAPS * MON_PER_TAP;
  localparam int unsigned SEQ_W        = 2;   // sequencer state
  localparam int unsigned CNT_W        = 32;  // counter width
  localparam int unsigned TSTAT_W      = 32;  // saturating status counters
  localparam int unsigned TSTATE_W     = 4;   // {triggered, armed, state}: system SYNC byte

  // ---------------------------------------------------------------------------------------
  // Frame 5 register offsets and fields
  // ---------------------------------------------------------------------------------------
  localparam logic [FRAME_OFS_W-1:0] TOFS_CTRL       = 12'h000;
  localparam logic [FRAME_OFS_W-1:0] TOFS_STATUS     = 12'h004;
  localparam logic [FRAME_OFS_W-1:0] TOFS_COUNT      = 12'h008;
  localparam logic [FRAME_OFS_W-1:0] TOFS_SEQ0       = 12'h010;  // + 4 s
  localparam logic [FRAME_OFS_W-1:0] TOFS_CNT0       = 12'h040;  // + 0x10 c
  localparam logic [FRAME_OFS_W-1:0] TOFS_CMP0       = 12'h100;  // + 0x20 k
  // word index inside a counter block (offset[3:2]) and a comparator block (offset[4:2])
  localparam logic [1:0] CNTW_CTRL   = 2'd0;
  localparam logic [1:0] CNTW_RELOAD = 2'd1;
  localparam logic [1:0] CNTW_VALUE  = 2'd2;
  localparam logic [2:0] CMPW_CTRL   = 3'd0;
  localparam logic [2:0] CMPW_A_LO   = 3'd1;
  localparam logic [2:0] CMPW_A_HI   = 3'd2;
  localparam logic [2:0] CMPW_B_LO   = 3'd3;
  localparam logic [2:0] CMPW_B_HI   = 3'd4;
  localparam logic [2:0] CMPW_STATUS = 3'd5;
  localparam logic [2:0] CMPW_HITS   = 3'd6;

  // TRIG_CTRL
  localparam int unsigned TC_EN      = 0;
  localparam int unsigned TC_ARM     = 1;
  localparam int unsigned TC_EVT_EN  = 2;
  localparam int unsigned TC_SEQ_EN  = 3;
  localparam int unsigned TC_FINAL   = 4;   // [5:4]
  localparam int unsigned TC_EVT     = 8;   // [12:8]
  localparam logic [SEQ_W-1:0] RST_FINAL = 2'd3;
  // CNT_CTRL
  localparam int unsigned CC_EVT     = 0;   // [4:0]
  localparam int unsigned CC_EN      = 8;
  localparam int unsigned CC_RELOAD  = 9;
  // CMP_CTRL
  localparam int unsigned KC_EN      = 0;
  localparam int unsigned KC_MODE    = 1;   // [3:1]
  localparam int unsigned KC_SRC     = 4;   // [6:4]
  localparam int unsigned KC_IDX     = 8;   // [9:8]
  localparam int unsigned KC_CFG_LO  = 1;   // configuration bits [9:1]
  localparam int unsigned KC_CFG_HI  = 9;

  // One sequencer state's two transitions (SEQ_TRANS_s)
  typedef struct packed {
    logic             en1;
    logic [SEQ_W-1:0] next1;
    logic [EVT_W-1:0] evt1;
    logic             en0;
    logic [SEQ_W-1:0] next0;
    logic [EVT_W-1:0] evt0;
  } seq_trans_t;

  // Counter configuration (CNT_CTRL_c, CNT_RELOAD_c)
  typedef struct packed {
    logic             en;
    logic             reload_mode;
    logic [EVT_W-1:0] evt;
    logic [CNT_W-1:0] reload;
  } cnt_cfg_t;

  // Trigger configuration (TRIG_CTRL)
  typedef struct packed {
    logic             en;
    logic             evt_en;
    logic             seq_en;
    logic [SEQ_W-1:0] final_state;
    logic [EVT_W-1:0] evt;
  } trig_cfg_t;

  // verilog_format: on

endpackage
