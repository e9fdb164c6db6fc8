// idl_axi_evt_if: transaction events of one AXI tap, from the outstanding tracker
// (idl_axi_tracker) to the bus trace encoder and the performance monitor (system domain).
// Every field is valid in the cycle its valid bit is high; there is no ready: consumers take
// every event in the cycle it is offered. All events of one tap leave the tracker with the
// same fixed latency from the tap handshake that caused them (doc/axi_tracker.rst), so
// their order across the four event kinds is the order of the handshakes. In one cycle up to
// one event of each kind can be valid; a start and the completion of the same transaction
// are never in the same cycle.
//   rd_start / wr_start: an AR or AW handshake. tracked is low when the direction's table
//     was full: the transaction is counted as untracked and will have no done event.
//   rd_done / wr_done: the last R beat or the B handshake of a tracked transaction, with the
//     transaction's address payload as its start recorded it, the bytes transferred (read:
//     bytes of the active byte lanes of each beat; write: strobe bits set in each beat), the
//     response (the first non-OKAY beat response of a read, else OKAY or EXOKAY as given;
//     the B response of a write), and the latency in system cycles from the address
//     handshake to the last R beat or to the B handshake (saturating).
//   rd_orphan / wr_orphan: an R beat or a B response whose ID matches no tracked entry of
//     its direction (protocol error); it produces no done event.
//   rd_occ / wr_occ: outstanding tracked transactions per direction after this cycle's
//     events, as a level.
//   rd_burst_open / wr_burst_open: after this cycle's events, some read burst has delivered
//     at least one R beat but not its last, or some W beat has been seen without the WLAST
//     that ends its burst (a data burst is partly delivered; the bus encoder's mode change
//     waits for both low).
// Latency: every event and level is TRK_LAT (idl_pkg) cycles after the handshake is visible
//   at the output of the tap capture register that feeds the tracker.
interface idl_axi_evt_if;
  import idl_pkg::*;

  // read direction
  logic                   rd_start_valid;    // AR handshake
  axi_txn_t               rd_start_txn;      // AR payload
  logic                   rd_start_tracked;  // an entry was allocated
  logic                   rd_done_valid;     // last R beat of a tracked read
  axi_txn_t               rd_done_txn;       // payload recorded at its start
  logic [TXN_BYTES_W-1:0] rd_done_bytes;     // bytes read
  logic [AXI_RESP_W-1:0]  rd_done_resp;      // burst response
  logic [TXN_LAT_W-1:0]   rd_done_lat;       // AR handshake to last R beat, cycles
  logic                   rd_orphan;         // R beat with no matching entry
  logic [TXN_OCC_W-1:0]   rd_occ;            // outstanding reads
  logic                   rd_burst_open;     // a read burst is partly delivered
  // write direction
  logic                   wr_start_valid;    // AW handshake
  axi_txn_t               wr_start_txn;      // AW payload
  logic                   wr_start_tracked;  // an entry was allocated
  logic                   wr_done_valid;     // B handshake of a tracked write
  axi_txn_t               wr_done_txn;       // payload recorded at its start
  logic [TXN_BYTES_W-1:0] wr_done_bytes;     // strobe bits set over the burst
  logic [AXI_RESP_W-1:0]  wr_done_resp;      // B response
  logic [TXN_LAT_W-1:0]   wr_done_lat;       // AW handshake to B handshake, cycles
  logic                   wr_orphan;         // B response with no matching entry
  logic [TXN_OCC_W-1:0]   wr_occ;            // outstanding writes
  logic                   wr_burst_open;     // a write data burst is partly delivered

  modport tracker(
    output rd_start_valid,
    output rd_start_txn,
    output rd_start_tracked,
    output rd_done_valid,
    output rd_done_txn,
    output rd_done_bytes,
    output rd_done_resp,
    output rd_done_lat,
    output rd_orphan,
    output rd_occ,
    output rd_burst_open,
    output wr_start_valid,
    output wr_start_txn,
    output wr_start_tracked,
    output wr_done_valid,
    output wr_done_txn,
    output wr_done_bytes,
    output wr_done_resp,
    output wr_done_lat,
    output wr_orphan,
    output wr_occ,
    output wr_burst_open
  );
  modport sink(
    input rd_start_valid,
    input rd_start_txn,
    input rd_start_tracked,
    input rd_done_valid,
    input rd_done_txn,
    input rd_done_bytes,
    input rd_done_resp,
    input rd_done_lat,
    input rd_orphan,
    input rd_occ,
    input rd_burst_open,
    input wr_start_valid,
    input wr_start_txn,
    input wr_start_tracked,
    input wr_done_valid,
    input wr_done_txn,
    input wr_done_bytes,
    input wr_done_resp,
    input wr_done_lat,
    input wr_orphan,
    input wr_occ,
    input wr_burst_open
  );
endinterface
