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

endpackage
