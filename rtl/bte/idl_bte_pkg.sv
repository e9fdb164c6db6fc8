// idl_bte_pkg: record layouts and stage records of the bus trace encoder (doc/stream.rst,
// Bus records and Bus messages; doc/bte.rst, Pipeline). Names follow those pages.
package idl_bte_pkg;
  import idl_pkg::*;

  // verilog_format: off
  // Channels in stream order; also the bit positions of BTE_CHAN_EN.
  localparam int unsigned NUM_CH = 5;
  localparam int unsigned CH_AW  = 0;
  localparam int unsigned CH_W   = 1;
  localparam int unsigned CH_B   = 2;
  localparam int unsigned CH_AR  = 3;
  localparam int unsigned CH_R   = 4;

  // Channel codes: {VALID, READY} at the full signal level, {VALID, XFER} at the bus state
  // level (IDLE 00, WAIT 10, XFER 11).
  localparam int unsigned CODE_W = 2;

  // Record header prefixes
  localparam logic [1:0] BREC_TIME_SHORT = 2'b00;  // 00vv_vvvv
  localparam logic [1:0] BREC_TIME_LONG  = 2'b01;  // 01vv_vvvv + 3 bytes
  localparam logic [1:0] BREC_CYC        = 2'b10;  // 10xx_xxxx + 1 byte
  localparam logic [1:0] BREC_XMARK      = 2'b11;  // 110w_wpqe, after the cycle's items
  localparam int unsigned TIME_W         = 30;     // TIME count, saturating
  localparam int unsigned TIME_SHORT_MAX = 63;

  // Marks, bits of CYC byte 1
  localparam int unsigned MK_WR_UNTR = 0;
  localparam int unsigned MK_RD_UNTR = 1;
  localparam int unsigned MK_WR_ORPH = 2;
  localparam int unsigned MK_RD_ORPH = 3;
  localparam int unsigned NUM_MK     = 4;

  // Further marks, bits of the XMARK record (written only when one is set)
  localparam int unsigned XM_WR_EARLY = 0;  // the cycle's B came before its last data beat
  localparam int unsigned XM_WR_PRE   = 1;  // the cycle's B is a pre-enable response
  localparam int unsigned XM_RD_PRE   = 2;  // the cycle's R beat is a pre-enable response
  localparam int unsigned XM_WW       = 3;  // [4:3] data ahead of the cycle's AW (filter only)
  localparam int unsigned NUM_XM      = 5;

  // Data-ahead field ww of an AW handshake (doc/filter.rst, Write data before its address)
  localparam logic [1:0] WW_NONE = 2'b00;  // no beat of its burst before it
  localparam logic [1:0] WW_PART = 2'b01;  // the first beats of its burst came before it
  localparam logic [1:0] WW_ALL  = 2'b10;  // its whole burst came before it
  localparam logic [1:0] WW_LOST = 2'b11;  // the write-data order was lost

  // Address and AxPROT filter (doc/filter.rst, Bus encoder)
  localparam int unsigned FILT_RANGES = 2;    // address ranges
  localparam int unsigned WORD_DEPTH  = 256;  // pass bits of AWs waiting for their data
  localparam int unsigned WORD_PTR_W  = 8;
  localparam int unsigned WAHEAD_W    = 8;    // bursts ended with no AW waiting, saturating

  // Control tuple of an address item: 40 bits on a miss, 33 of them used
  localparam int unsigned CTL_W      = 33;
  localparam int unsigned CTL_BYTES  = 5;
  localparam int unsigned IDX_W      = 4;   // dictionary index field of an address item

  // Differential coder fields
  localparam int unsigned ADDR_BYTES = AXI_ADDR_W / 8;   // 5
  localparam int unsigned DATA_BYTES = AXI_DATA_W / 8;   // 8
  localparam int unsigned NA_W       = 3;                // 0..5 address magnitude bytes
  localparam int unsigned ND_W       = 4;                // 0..8 data magnitude bytes

  // Record slot sizes (bytes)
  localparam int unsigned TIME_MAXB  = 4;
  localparam int unsigned CYC_B      = 2;
  localparam int unsigned ADDR_MAXB  = 2 + CTL_BYTES + ADDR_BYTES;  // 12
  localparam int unsigned W_MAXB     = 2 + DATA_BYTES;              // 10
  localparam int unsigned B_B        = 2;
  localparam int unsigned R_MAXB     = 2 + DATA_BYTES;              // 10
  localparam int unsigned RC_B       = 2;
  localparam int unsigned XMARK_B    = 1;
  // Groups: A = TIME, CYC, AW, W, B; B = AR, R, RC, XMARK (at most 25 bytes)
  localparam int unsigned GRP_MAXB   = TIME_MAXB + CYC_B + ADDR_MAXB + W_MAXB + B_B;  // 30
  localparam int unsigned GLEN_W     = 5;                // 0..30
  localparam int unsigned NREC_W     = 4;                // records of one tap cycle, 0..9
  localparam int unsigned BUF_DEPTH  = 8;                // entry buffer
  localparam int unsigned BUF_CNT_W  = 4;                // 0..8
  localparam int unsigned ENT_MAX    = 3;                // entries per tap cycle
  localparam int unsigned CFG16_W    = 16;
  localparam int unsigned STAT_CNT_W = 32;
  // verilog_format: on

  // One tap cycle as the capture register shows it
  typedef struct packed {
    logic                  fresh;  // captured while the capture was enabled
    logic [NUM_CH-1:0]     valid;
    logic [NUM_CH-1:0]     ready;
    axi_txn_t              aw;
    axi_txn_t              ar;
    logic [AXI_DATA_W-1:0] wdata;
    logic [AXI_STRB_W-1:0] wstrb;
    logic                  wlast;
    logic [AXI_ID_W-1:0]   bid;
    logic [AXI_RESP_W-1:0] bresp;
    logic [AXI_ID_W-1:0]   rid;
    logic [AXI_DATA_W-1:0] rdata;
    logic [AXI_RESP_W-1:0] rresp;
    logic                  rlast;
  } tap_cyc_t;

  // Control of one tap cycle (messages ahead of its records)
  typedef struct packed {
    logic                  ovf;        // PKT_OVERFLOW (restart after an overflow)
    logic                  sync;       // PKT_SYNC; restart of the coders
    logic [2:0]            sync_mode;  // mode byte of the SYNC
    logic                  sync_f;     // SYNC flag f: the address filter is in effect
    logic                  mmark;      // PKT_MODE
    logic                  forced;     // forced flag of PKT_MODE
    logic [2:0]            mmode;      // new mode of PKT_MODE
    logic                  flush;      // a flush ends ahead of the records
    logic                  flush_if;   // ... requested on the flush interface
    logic                  flush_reg;  // ... requested by BTE_FLUSH
  } bte_ctrl_t;

  // Items of a recorded tap cycle: aw, w, b, ar, r, rc
  localparam int unsigned IT_AW = 0;
  localparam int unsigned IT_W = 1;
  localparam int unsigned IT_B = 2;
  localparam int unsigned IT_AR = 3;
  localparam int unsigned IT_R = 4;
  localparam int unsigned IT_RC = 5;
  localparam int unsigned NUM_IT = 6;

  // A decoded tap cycle (E0 to C1, carried through C2)
  typedef struct packed {
    logic                         rec;      // the cycle is recorded
    logic                         lvl_m;    // master operation level (CYC layout)
    logic [NUM_CH-1:0][CODE_W-1:0] codes;   // channel codes (F or B level)
    logic [NUM_IT-1:0]            items;    // items present
    logic [NUM_MK-1:0]            marks;
    logic [NUM_XM-1:0]            xmarks;   // XMARK bits (no XMARK record when 0)
    logic [TIME_W-1:0]            time_v;   // unrecorded cycles before (0: no TIME)
    logic                         dcap;     // data capture: data in W and R items
    logic [CTL_W-1:0]             aw_ctl;
    logic [CTL_W-1:0]             ar_ctl;
    logic [AXI_ADDR_W-1:0]        awaddr;
    logic [AXI_ADDR_W-1:0]        araddr;
    logic [AXI_DATA_W-1:0]        wdata;
    logic [AXI_STRB_W-1:0]        wstrb;
    logic                         wlast;
    logic [AXI_ID_W-1:0]          bid;
    logic [AXI_RESP_W-1:0]        bresp;
    logic [AXI_ID_W-1:0]          rid;
    logic [AXI_DATA_W-1:0]        rdata;
    logic [AXI_RESP_W-1:0]        rresp;
    logic                         rlast;
    logic [AXI_RESP_W-1:0]        rc_resp;  // read completion response
    bte_ctrl_t                    ctrl;
    logic [TS_W-1:0]              ts;
  } bte_cyc_t;

  // Difference of one field after size-of: sign, magnitude bytes, count
  typedef struct packed {
    logic                  sign;
    logic [ND_W-1:0]       n;
    logic [AXI_DATA_W-1:0] mag;
  } bte_diff_t;

  // Dictionary result of one address item
  typedef struct packed {
    logic             hit;
    logic [IDX_W-1:0] idx;
  } bte_dres_t;

  // A group of record bytes (buffer entry payload); byte 0 in bytes[7:0]
  typedef struct packed {
    logic [GLEN_W-1:0]       len;
    logic [GRP_MAXB*8-1:0]   bytes;
  } bte_grp_t;

  // Entry of the buffer: a control entry or a group
  typedef struct packed {
    logic                    is_ctrl;
    bte_ctrl_t               ctrl;
    logic [OVF_BYTES*8-1:0]  ovf_cnt;
    bte_grp_t                grp;
    logic [TS_W-1:0]         ts;
  } bte_entry_t;

  // Control tuple of an address payload (doc/stream.rst, Control tuple)
  /* verilator lint_off UNUSEDSIGNAL */  // the address goes to the differential coder
  function automatic logic [CTL_W-1:0] ctl_tuple(input axi_txn_t t);
    return {t.qos, t.prot, t.cache, t.lock, t.burst, t.size, t.len, t.id};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
