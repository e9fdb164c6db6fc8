// idl_tap_trace: the trace path of one AXI tap, from its pins to the funnel.
// Function: system domain: idl_axi_capture registers the tap, idl_axi_tracker matches its
//   handshakes into transactions (events also brought out on evt_o), idl_bte encodes the
//   tap cycles into messages, idl_pmu counts the transactions (frame 24 + j; its event
//   pulses go out to the trigger unit), idl_pktz turns the messages into words, and
//   idl_fifo_async carries the words {data, nbytes, eop, marker} into the trace domain. The
//   capture runs while the encoder or the monitor needs it. The funnel's flush request
//   (trace pulse) crosses through idl_sync_pulse and its SYNC flag (trace level) through
//   idl_sync_2ff. The timestamp is the system-domain copy shared by every system source.
// Latency: capture 1 cycle, tracker TRK_LAT, encoder and packetizer as in their units; FIFO
//   3 to 4 trace cycles from a word written to fifo_valid_o. Flush request: 3 to 4 system
//   cycles through the pulse synchronizer plus FLUSH_DELAY system cycles.
// Ordering hazard: the SYNC flag and the request pulse cross through separate synchronizers;
//   the flush interface needs the flag stable two cycles before the request, so the pulse is
//   delayed FLUSH_DELAY more system cycles (as in idl_core_trace). flush.done is not used:
//   completion returns to the funnel as the flush marker.
// Handshakes: fifo_valid_o / fifo_ready_i is the FIFO read side (valid/ready, trace clock).
//   The tap and the events have no ready.
module idl_tap_trace
  import idl_pkg::*;
#(
  parameter int unsigned  MAX_OUTSTANDING = 16,                 // tracker entries per direction
  parameter int unsigned  DICT_ENTRIES    = 16,                 // bus control dictionary entries
  parameter int unsigned  W               = 64,                 // funnel word width (FUNNEL_W)
  parameter int unsigned  HIST_BINS       = 16,                 // monitor histogram bins
  localparam int unsigned NB_W            = $clog2(W / 8) + 1   // byte count width of a word
) (
  // system domain
  input  logic                  clk_i,          // system clock
  input  logic                  rst_ni,         // system synchronous reset
  input  logic                  scan_en_i,      // DFT: clock gates open
  // passive AXI4 tap (system domain)
  idl_axi_if.tap                tap,            // the tap's pins
  // register frame of the encoder (system domain)
  idl_reg_if.dev                regs,           // frame 20 + j, AW = FRAME_OFS_W
  idl_reg_if.dev                pmu_regs,       // frame 24 + j, AW = FRAME_OFS_W
  // timestamp (system domain)
  input  logic [TS_W-1:0]       ts_i,           // system-domain timestamp, binary
  // transaction events and status (system domain)
  idl_axi_evt_if.tracker        evt_o,          // copy of the tracker's events
  output logic                  err_tap_o,      // pulse: orphan response (protocol error)
  output logic [NUM_WIN-1:0]    mon_win_hit_o,  // monitor pulse: address handshake in window
  output logic                  mon_lat_over_o, // monitor pulse: latency above its threshold
  output logic                  mon_cnt_ovf_o,  // monitor pulse: a counter overflowed
  output logic                  idle_o,         // encoder, packetizer and monitor idle
  // trace domain
  input  logic                  trace_clk_i,    // trace clock
  input  logic                  trace_rst_ni,   // trace synchronous reset
  input  logic                  flush_req_i,    // pulse: flush this source
  input  logic                  flush_sync_i,   // level: flush with SYNC
  output logic                  fifo_valid_o,   // word for the funnel
  input  logic                  fifo_ready_i,   // funnel takes it
  output logic [W-1:0]          fifo_data_o,    // word bytes
  output logic [NB_W-1:0]       fifo_nbytes_o,  // valid bytes
  output logic                  fifo_eop_o,     // last word of a packet
  output logic                  fifo_marker_o   // flush marker
);

  // 40-byte packets plus a flush marker need 6 words of 64 bits or 11 of 32 bits; the
  // FIFO holds at least two such packets.
  localparam int unsigned FIFO_DEPTH = (W == 64) ? 16 : 32;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH) + 1;
  localparam int unsigned FIFO_W = W + NB_W + 2;  // {data, nbytes, eop, marker}
  localparam int unsigned FLUSH_DELAY = 2;  // extra system cycles on the request
  localparam int unsigned FREE_W = PKTZ_FREE_W;  // free-word count of the packetizer

  if (W != 32 && W != 64) begin : g_param_check_w
    $error("idl_tap_trace: W must be 32 or 64");
  end
  if (FIFO_CNT_W > FREE_W) begin : g_param_check_free
    $error("idl_tap_trace: the FIFO count does not fit the packetizer's free-word input");
  end

  idl_axi_if cap ();
  idl_axi_evt_if evt ();
  idl_msg_if msg ();
  idl_flush_if flush ();
  idl_word_if #(
    .W        (W),
    .NUM_LINKS(1)
  ) pkt_out ();

  logic                   cap_req;        // the encoder needs the capture
  logic                   cap_en;         // capture enable
  logic                   cap_en_q;       // capture enable aligned with cap
  logic                   bte_idle;
  logic                   pmu_idle;       // monitor neither enabled nor running
  logic                   pktz_idle;
  logic [FIFO_CNT_W-1:0]  fifo_wr_count;
  logic [FIFO_CNT_W-1:0]  fifo_rd_count;
  logic [FIFO_W-1:0]      fifo_wr_data;
  logic [FIFO_W-1:0]      fifo_rd_data;
  logic [FREE_W-1:0]      fifo_free;
  logic                   flush_pulse;    // request pulse after the pulse synchronizer
  logic [FLUSH_DELAY-1:0] flush_dly_q;    // request delay line (control, reset)
  logic                   flush_busy;     // pulse synchronizer still busy (trace domain)

  // ---- capture and tracker -------------------------------------------------------------
  // The capture runs while the encoder asks for it or the monitor is enabled or running
  // (software enables the monitor before starting it, so the capture settles first).
  assign cap_en = cap_req || !pmu_idle;

  idl_axi_capture u_capture (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (cap_en),
    .en_o  (cap_en_q),
    .tap   (tap),
    .cap   (cap)
  );

  idl_axi_tracker #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) u_tracker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .en_i  (cap_en_q),
    .cap   (cap),
    .evt   (evt),
    .err_o (err_tap_o)
  );

  // ---- performance monitor --------------------------------------------------------------
  idl_pmu #(
    .HIST_BINS(HIST_BINS)
  ) u_pmu (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .evt       (evt),
    .regs      (pmu_regs),
    .win_hit_o (mon_win_hit_o),
    .lat_over_o(mon_lat_over_o),
    .cnt_ovf_o (mon_cnt_ovf_o),
    .idle_o    (pmu_idle)
  );

  // ---- encoder and packetizer ----------------------------------------------------------
  idl_bte #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .DICT_ENTRIES   (DICT_ENTRIES)
  ) u_bte (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .scan_en_i(scan_en_i),
    .cap      (cap),
    .cap_en_i (cap_en_q),
    .cap_en_o (cap_req),
    .evt      (evt),
    .ts_i     (ts_i),
    .msg      (msg),
    .flush    (flush),
    .regs     (regs),
    .idle_o   (bte_idle)
  );

  idl_pktz #(
    .W(W)
  ) u_pktz (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .msg        (msg),
    .out        (pkt_out),
    .fifo_free_i(fifo_free),
    .idle_o     (pktz_idle)
  );

  assign idle_o = bte_idle && pktz_idle && pmu_idle;

  // ---- events out ----------------------------------------------------------------------
  assign evt_o.rd_start_valid   = evt.rd_start_valid;
  assign evt_o.rd_start_txn     = evt.rd_start_txn;
  assign evt_o.rd_start_tracked = evt.rd_start_tracked;
  assign evt_o.rd_done_valid    = evt.rd_done_valid;
  assign evt_o.rd_done_txn      = evt.rd_done_txn;
  assign evt_o.rd_done_bytes    = evt.rd_done_bytes;
  assign evt_o.rd_done_resp     = evt.rd_done_resp;
  assign evt_o.rd_done_lat      = evt.rd_done_lat;
  assign evt_o.rd_orphan        = evt.rd_orphan;
  assign evt_o.rd_occ           = evt.rd_occ;
  assign evt_o.rd_burst_open    = evt.rd_burst_open;
  assign evt_o.wr_start_valid   = evt.wr_start_valid;
  assign evt_o.wr_start_txn     = evt.wr_start_txn;
  assign evt_o.wr_start_tracked = evt.wr_start_tracked;
  assign evt_o.wr_done_valid    = evt.wr_done_valid;
  assign evt_o.wr_done_txn      = evt.wr_done_txn;
  assign evt_o.wr_done_bytes    = evt.wr_done_bytes;
  assign evt_o.wr_done_resp     = evt.wr_done_resp;
  assign evt_o.wr_done_lat      = evt.wr_done_lat;
  assign evt_o.wr_orphan        = evt.wr_orphan;
  assign evt_o.wr_occ           = evt.wr_occ;
  assign evt_o.wr_burst_open    = evt.wr_burst_open;

  // ---- dual-clock FIFO into the trace domain -------------------------------------------
  assign fifo_wr_data = {pkt_out.data[0], pkt_out.nbytes[0], pkt_out.eop[0], pkt_out.marker[0]};
  assign fifo_free    = FREE_W'(FIFO_DEPTH) - FREE_W'(fifo_wr_count);

  idl_fifo_async #(
    .W    (FIFO_W),
    .DEPTH(FIFO_DEPTH)
  ) u_fifo (
    .wr_clk_i  (clk_i),
    .wr_rst_ni (rst_ni),
    .wr_valid_i(pkt_out.valid[0]),
    .wr_ready_o(pkt_out.ready[0]),
    .wr_data_i (fifo_wr_data),
    .wr_count_o(fifo_wr_count),
    .rd_clk_i  (trace_clk_i),
    .rd_rst_ni (trace_rst_ni),
    .rd_valid_o(fifo_valid_o),
    .rd_ready_i(fifo_ready_i),
    .rd_data_o (fifo_rd_data),
    .rd_count_o(fifo_rd_count)
  );

  assign {fifo_data_o, fifo_nbytes_o, fifo_eop_o, fifo_marker_o} = fifo_rd_data;

  // ---- flush request from the funnel ---------------------------------------------------
  idl_sync_pulse u_flush_pulse (
    .src_clk_i  (trace_clk_i),
    .src_rst_ni (trace_rst_ni),
    .src_pulse_i(flush_req_i),
    .src_busy_o (flush_busy),
    .dst_clk_i  (clk_i),
    .dst_rst_ni (rst_ni),
    .dst_pulse_o(flush_pulse)
  );

  idl_sync_2ff #(
    .W        (1),
    .RESET_VAL(1'b0)
  ) u_flush_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (flush_sync_i),
    .q_o   (flush.sync)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_dly_q <= '0;
    end else begin
      flush_dly_q <= {flush_dly_q[FLUSH_DELAY-2:0], flush_pulse};
    end
  end

  assign flush.req = flush_dly_q[FLUSH_DELAY-1];

  // The funnel issues a source's next flush only after the previous marker has returned,
  // long after the synchronizer is free, so busy is not needed; the read-side count is not
  // used either (the funnel uses fifo_valid_o).
  logic unused_fifo_status;
  assign unused_fifo_status = ^{flush_busy, fifo_rd_count, flush.done};

endmodule
