// idl_axi_evt_if: transaction events of one AXI tap, from the outstanding tracker to the bus
// trace encoder and the performance monitor (system domain; doc/axi_tracker.rst).
// Handshakes: none; a field is valid in the cycle its valid bit is high and consumers take
//   every event in the cycle it is offered. Up to one event of each kind per cycle; a start
//   and the completion of one transaction are never in the same cycle.
// Latency: every event and level is TRK_LAT (idl_pkg) cycles after the handshake is visible
//   at the tap capture register's output, so events keep the order of the handshakes.
//   rd_start / wr_start: AR or AW handshake; tracked low: table full (untracked, no done).
//   rd_done / wr_done: last R beat or B handshake of a tracked transaction, with its address
//     payload, bytes (read: active byte lanes; write: strobe bits set), response (read: first
//     non-OKAY beat response, else OKAY or EXOKAY; write: BRESP) and latency in system cycles
//     from the address handshake (saturating); wr_done_early: the B came before the last
//     beat of its write data (protocol error).
//   rd_orphan / wr_orphan: R beat or B with no tracked entry of its ID (protocol error);
//   rd_preen / wr_preen: R beat or B of a transaction opened before the enable (no error).
//   rd_occ / wr_occ: outstanding tracked transactions after this cycle's events.
//   rd_burst_open / wr_burst_open: a read burst partly delivered, or a W beat seen without its
//     burst's WLAST (the bus encoder's mode change waits for both low).
//   For the bus encoder's address filter only (doc/filter.rst, Pipeline and tracker
//   additions): rd_start_idx / wr_start_idx, the entry a tracked start allocates (one-hot,
//   with *_start_valid and *_start_tracked); rd_own / wr_own, in every cycle with RVALID /
//   BVALID high, the tracked entry the beat or response belongs to (one-hot, zero for
//   untracked, orphan and pre-enable); wr_aw_wait, wr_w_ahead and wr_w_prog, the tracker's
//   write-data order before the cycle's handshakes. The performance monitor reads none.
interface idl_axi_evt_if;
  import idl_pkg::*;

  localparam int unsigned TRK_ENT_MAX = 16;  // MAX_OUTSTANDING at most (doc/axi_tracker.rst)
  localparam int unsigned TRK_CNT_W = 8;  // saturating counts of the write-data order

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
  logic                   rd_preen;          // R beat of a read opened before the enable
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
  logic                   wr_done_early;     // that B came before the last data beat
  logic                   wr_orphan;         // B response with no matching entry
  logic                   wr_preen;          // B of a write opened before the enable
  logic [TXN_OCC_W-1:0]   wr_occ;            // outstanding writes
  logic                   wr_burst_open;     // a write data burst is partly delivered
  // address filter support
  logic [TRK_ENT_MAX-1:0] rd_start_idx;      // entry of a tracked AR, one-hot
  logic [TRK_ENT_MAX-1:0] rd_own;            // entry of this cycle's R beat, one-hot or zero
  logic [TRK_ENT_MAX-1:0] wr_start_idx;      // entry of a tracked AW, one-hot
  logic [TRK_ENT_MAX-1:0] wr_own;            // entry of this cycle's B, one-hot or zero
  logic [TRK_CNT_W-1:0]   wr_aw_wait;        // AWs waiting for their data burst
  logic [TRK_CNT_W-1:0]   wr_w_ahead;        // data bursts ended ahead of their AW
  logic                   wr_w_prog;         // a burst in progress with no AW waiting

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
    output rd_preen,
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
    output wr_done_early,
    output wr_orphan,
    output wr_preen,
    output wr_occ,
    output wr_burst_open,
    output rd_start_idx,
    output rd_own,
    output wr_start_idx,
    output wr_own,
    output wr_aw_wait,
    output wr_w_ahead,
    output wr_w_prog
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
    input rd_preen,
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
    input wr_done_early,
    input wr_orphan,
    input wr_preen,
    input wr_occ,
    input wr_burst_open,
    input rd_start_idx,
    input rd_own,
    input wr_start_idx,
    input wr_own,
    input wr_aw_wait,
    input wr_w_ahead,
    input wr_w_prog
  );
endinterface
