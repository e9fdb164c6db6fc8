// idl_tap_trace: the trace path of one AXI tap, from its pins to the funnel.
// Function: system domain: idl_axi_capture registers the tap, idl_axi_tracker matches its
//   handshakes into transactions (events also brought out on evt_o), idl_bte encodes the
//   tap cycles into messages, idl_pmu counts the transactions (frame 24 + j; its event
//   pulses go out to the trigger unit), and idl_src_link packetizes the messages and carries
//   the words {data, nbytes, eop, marker} into the trace domain, with the funnel's flush
//   request and SYNC flag crossing the other way. The capture runs while the encoder or the
//   monitor needs it. The timestamp is the system-domain copy shared by every system source.
// Latency: capture 1 cycle, tracker TRK_LAT, encoder as in its unit; packetizer, FIFO and
//   flush crossings as in idl_src_link; idle_o (a register) 1 cycle after the units' idles.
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
  input  logic                  cg_force_i,     // power policy: encoder gate open
  // passive AXI4 tap (system domain)
  idl_axi_if.tap                tap,            // the tap's pins
  // register frame of the encoder (system domain)
  idl_reg_if.dev                regs,           // frame 20 + j, AW = FRAME_OFS_W
  idl_reg_if.dev                pmu_regs,       // frame 24 + j, AW = FRAME_OFS_W
  // timestamp (system domain)
  input  logic [TS_W-1:0]       ts_i,           // system-domain timestamp, binary
  // transaction events and status (system domain)
  idl_axi_evt_if.tracker        evt_o,          // copy of the tracker's events
  output logic                  err_tap_o,      // pulse: orphan or early write response
  output logic [NUM_WIN-1:0]    mon_win_hit_o,  // monitor pulse: address handshake in window
  output logic                  mon_lat_over_o, // monitor pulse: latency above its threshold
  output logic                  mon_cnt_ovf_o,  // monitor pulse: a counter overflowed
  input  logic                  niden_i,        // auth_niden_i (asynchronous, doc/auth.rst)
  output logic                  idle_o,         // encoder, packetizer and monitor idle
  // trace domain
  input  logic                  trace_clk_i,    // trace clock
  input  logic                  trace_rst_ni,   // trace synchronous reset
  input  logic                  flush_req_i,    // pulse: flush this source
  input  logic                  flush_sync_i,   // with SYNC, valid with the pulse
  output logic                  flush_sync_busy_o,  // SYNC flush in flight
  output logic                  fifo_valid_o,   // word for the funnel
  input  logic                  fifo_ready_i,   // funnel takes it
  output logic [W-1:0]          fifo_data_o,    // word bytes
  output logic [NB_W-1:0]       fifo_nbytes_o,  // valid bytes
  output logic                  fifo_eop_o,     // last word of a packet
  output logic                  fifo_marker_o   // flush marker
);

  idl_axi_if cap ();
  idl_axi_evt_if evt ();
  idl_msg_if enc_msg ();  // encoder to the non-invasive debug gate
  idl_msg_if msg ();  // gate to the source link
  idl_flush_if flush ();

  logic cap_req;    // the encoder needs the capture
  logic cap_en;     // capture enable
  logic cap_en_q;   // capture enable aligned with cap
  logic bte_idle;
  logic pmu_idle;   // monitor neither enabled nor running
  logic pktz_idle;  // packetizer of the source link idle
  logic [SETTLE_W-1:0] settle;    // BTE_SETTLE.CYCLES: tracker settle window
  logic                preen_en;  // BTE_SETTLE.PREEN: pre-enable classification
  logic trace_allow;  // the gate allows tracing
  logic trace_dis;    // pulse: tracing stopped by the gate (the encoder needs no flush)
  logic prohib_idle;  // the gate owes no PKT_PROHIBITED
  logic niden_s;      // non-invasive debug enable, synchronized (the monitor stops)
  logic unused_dis;

  assign unused_dis = trace_dis;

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
    .en_i      (cap_en_q),
    .preen_en_i(preen_en),
    .settle_i  (settle),
    .cap       (cap),
    .evt       (evt),
    .err_o     (err_tap_o)
  );

  // ---- performance monitor --------------------------------------------------------------
  idl_pmu #(
    .HIST_BINS(HIST_BINS)
  ) u_pmu (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .evt       (evt),
    .niden_i   (niden_s),
    .regs      (pmu_regs),
    .win_hit_o (mon_win_hit_o),
    .lat_over_o(mon_lat_over_o),
    .cnt_ovf_o (mon_cnt_ovf_o),
    .idle_o    (pmu_idle)
  );

  // ---- encoder and source link ---------------------------------------------------------
  idl_bte #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .DICT_ENTRIES   (DICT_ENTRIES)
  ) u_bte (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .scan_en_i (scan_en_i),
    .cg_force_i(cg_force_i),
    .cap       (cap),
    .cap_en_i  (cap_en_q),
    .cap_en_o  (cap_req),
    .settle_o  (settle),
    .preen_en_o(preen_en),
    .evt       (evt),
    .ts_i      (ts_i),
    .msg       (enc_msg),
    .flush     (flush),
    .regs      (regs),
    .trace_allow_i(trace_allow),
    .idle_o    (bte_idle)
  );

  // ---- non-invasive debug gate (doc/auth.rst) --------------------------------------------
  idl_prohib u_prohib (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .niden_i   (niden_i),
    .ts_i      (ts_i),
    .allow_o   (trace_allow),
    .dis_o     (trace_dis),
    .src_idle_i(bte_idle),
    .in        (enc_msg),
    .out       (msg),
    .niden_o   (niden_s),
    .idle_o    (prohib_idle)
  );

  idl_src_link #(
    .W(W)
  ) u_link (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .msg          (msg),
    .flush        (flush),
    .idle_o       (pktz_idle),
    .trace_clk_i  (trace_clk_i),
    .trace_rst_ni (trace_rst_ni),
    .flush_req_i  (flush_req_i),
    .flush_sync_i (flush_sync_i),
    .flush_sync_busy_o(flush_sync_busy_o),
    .fifo_valid_o (fifo_valid_o),
    .fifo_ready_i (fifo_ready_i),
    .fifo_data_o  (fifo_data_o),
    .fifo_nbytes_o(fifo_nbytes_o),
    .fifo_eop_o   (fifo_eop_o),
    .fifo_marker_o(fifo_marker_o)
  );

  // idle_o crosses into the power controller's synchronizer, so it leaves this domain from a
  // register: an AND of unit idles can glitch high when one input rises as another falls.
  // Reset value 1, as the units in reset. It follows them one cycle late, which the
  // subsystem's stop decision tolerates (doc/pwr.rst, Crossings).
  logic idle_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= bte_idle && pktz_idle && pmu_idle && prohib_idle;
    end
  end

  assign idle_o = idle_q;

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
  assign evt_o.rd_preen         = evt.rd_preen;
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
  assign evt_o.wr_done_early    = evt.wr_done_early;
  assign evt_o.wr_orphan        = evt.wr_orphan;
  assign evt_o.wr_preen         = evt.wr_preen;
  assign evt_o.wr_occ           = evt.wr_occ;
  assign evt_o.wr_burst_open    = evt.wr_burst_open;

endmodule
