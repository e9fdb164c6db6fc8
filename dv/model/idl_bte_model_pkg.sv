// idl_bte_model_pkg: transaction-level reference model of the bus trace path, written from
// the specification (doc/stream.rst, "Bus records"; doc/bte.rst; doc/axi_tracker.rst).
// Classes, one per file:
//   bte_model    expected message stream of one bus trace encoder, from the tap's channel
//                activity cycle by cycle and the register settings
//   bte_decoder  rebuilds transactions (and, in cycle modes, channel activity) from the
//                messages of one bus source, as a software decoder would
// The types below are shared by both classes, by the AXI tap agent (its per-cycle log) and
// by the testbenches. File list: dv/model/model.f (rtl/pkg/idl_pkg.sv first).
package idl_bte_model_pkg;
  import idl_pkg::*;

  // What one tap shows in one system cycle: every channel's valid, ready and payload.
  typedef struct {
    longint                cycle;    // cycle number of the sampling edge
    bit                    awvalid;
    bit                    awready;
    axi_txn_t              aw;       // AW payload
    bit                    wvalid;
    bit                    wready;
    bit [AXI_DATA_W-1:0]   wdata;
    bit [AXI_STRB_W-1:0]   wstrb;
    bit                    wlast;
    bit                    bvalid;
    bit                    bready;
    bit [AXI_ID_W-1:0]     bid;
    bit [AXI_RESP_W-1:0]   bresp;
    bit                    arvalid;
    bit                    arready;
    axi_txn_t              ar;       // AR payload
    bit                    rvalid;
    bit                    rready;
    bit [AXI_ID_W-1:0]     rid;
    bit [AXI_DATA_W-1:0]   rdata;
    bit [AXI_RESP_W-1:0]   rresp;
    bit                    rlast;
  } bte_axi_cyc_t;

  // One message on the encoder-to-packetizer link (idl_msg_if), as a monitor takes it.
  typedef struct {
    bit [3:0]          mtype;
    int unsigned       nbytes;
    bit [7:0]          payload[MSG_BYTES];
    bit [TS_W-1:0]     ts;
    bit                flush;
  } bte_msg_t;

  // One decoded cycle with the filter in effect and a VALID high, for the coverage (bte_model.fq,
  // with fcov_en; the bench drains it).
  typedef struct {
    bit [4:0] v;         // VALID of AW, W, B, AR, R (bit 0 AW)
    bit [4:0] rm;        // removed by the filter
    bit [1:0] ww;        // data-ahead field of the AW handshake
    bit       aw_hs;
    bit [2:0] aw_hit;    // AW address: {in an exclude range, in include range 1, in range 0}
    bit [2:0] ar_hit;
    bit       aw_prot;   // the AxPROT condition holds
    bit       ar_prot;
    bit [2:0] mode;
    bit       lost;      // the write-data order is lost
  } bte_fcyc_t;

  // Channel numbers in record order.
  localparam int unsigned BCH_AW = 0;
  localparam int unsigned BCH_W = 1;
  localparam int unsigned BCH_B = 2;
  localparam int unsigned BCH_AR = 3;
  localparam int unsigned BCH_R = 4;
  localparam int unsigned BCH_NUM = 5;

  // Register-frame offsets of frame 20 + j (doc/bte.rst, Registers).
  localparam logic [FRAME_OFS_W-1:0] BTE_CTRL = 12'h000;
  localparam logic [FRAME_OFS_W-1:0] BTE_MODE_BOUND = 12'h004;
  localparam logic [FRAME_OFS_W-1:0] BTE_CHAN_EN = 12'h008;
  localparam logic [FRAME_OFS_W-1:0] BTE_ID_FILTER = 12'h00C;
  localparam logic [FRAME_OFS_W-1:0] BTE_CLKGATE = 12'h010;
  localparam logic [FRAME_OFS_W-1:0] BTE_IDLE_CLOSE = 12'h014;
  localparam logic [FRAME_OFS_W-1:0] BTE_FLUSH = 12'h018;
  localparam logic [FRAME_OFS_W-1:0] BTE_STATUS = 12'h01C;
  localparam logic [FRAME_OFS_W-1:0] BTE_REC_COUNT = 12'h020;
  localparam logic [FRAME_OFS_W-1:0] BTE_DROP_COUNT = 12'h024;
  localparam logic [FRAME_OFS_W-1:0] BTE_OVF_COUNT = 12'h028;
  localparam logic [FRAME_OFS_W-1:0] BTE_UNTRACKED_COUNT = 12'h02C;
  localparam logic [FRAME_OFS_W-1:0] BTE_ORPHAN_COUNT = 12'h030;
  localparam logic [FRAME_OFS_W-1:0] BTE_FORCED_COUNT = 12'h034;

  // Control tuple of an address item (doc/stream.rst, Record encodings), 40 bits.
  function automatic bit [39:0] bte_tuple(axi_txn_t t);
    return {7'd0, t.qos, t.prot, t.cache, t.lock, t.burst, t.size, t.len, t.id};
  endfunction

  // Magnitude bytes: position of the highest nonzero byte plus one.
  function automatic int unsigned bte_nbytes(bit [63:0] m);
    for (int i = 7; i >= 0; i--) if (m[8*i+:8] != 8'd0) return i + 1;
    return 0;
  endfunction

  `include "bte_item.sv"
  `include "bte_model.sv"
  `include "bte_dec_txn.sv"
  `include "bte_decoder.sv"

endpackage
