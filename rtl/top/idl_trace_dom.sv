// idl_trace_dom: the trace-domain block of idl_dts (flat ports, a layout unit of its own).
// Function: the timestamp generator (frame 1), the funnel (frame 2) over every source's
//   FIFO read side, the replicator, the on-chip sink (frame 3), and the dual-clock FIFO of
//   the memory sink ({marker, word}, trace to system) with the crossings of the memory
//   sink's capture level (idl_sync_2ff) and stop pulse (idl_sync_pulse), and the parallel
//   trace port idl_tport (frame 10, the replicator's third output, pins in tp_clk). The
//   frames arrive flat from their bridges (trace side). The generator carries the cross-die
//   timestamp link (TS_LINK).
// Clocks: trace_gclk_i for everything but the on-chip sink (sink_gclk_i, its idle gate),
//   the FIFO's read side and the stop pulse's source side (sys_gclk_i) and the port's
//   domain (tp_rgclk_i and tp_gclk_i, its root and idle gates in idl_pwr); the input clocks
//   trace_clk_i and tp_clk_i (asynchronous to every clock) clock the reset synchronizers of
//   this wrapper, and trace_clk_i the register that finds the wake.
// Latency: as in the units; the memory-sink FIFO as in idl_fifo_async.
// Handshakes: treg_* are idl_reg_if devices (req held until the ack pulse), one per frame;
//   src_* valid/ready per funnel input; msink_* valid/ready on the system clock.
module idl_trace_dom
  import idl_pkg::*;
#(
  parameter int unsigned  NUM_CORES        = 4,                        // cores traced
  parameter int unsigned  NUM_TAPS         = 4,                        // AXI taps
  parameter int unsigned  W                = 64,                       // funnel word width
  parameter int unsigned  SINK_BYTES       = 32768,                    // on-chip sink bytes
  parameter int unsigned  TP_MAX_W         = 16,                       // trace port data pins
  parameter int unsigned  TS_LINK          = 1,                        // cross-die link
  localparam int unsigned NS               = NUM_CORES + NUM_TAPS + 1,  // funnel inputs
  localparam int unsigned NB_W             = $clog2(W / 8) + 1,        // byte count width
  localparam int unsigned NUM_TRACE_FRAMES = 4,                        // frames 1-3, 10
  localparam int unsigned TRF_TPORT        = 3                         // index of frame 10
) (
  // input clocks, asynchronous reset, DFT (for the reset synchronizers)
  input  logic                                       trace_clk_i,        // trace clock
  input  logic                                       tp_clk_i,           // TRACECLKIN
  input  logic                                       rst_ni,             // asynchronous reset
  input  logic                                       dft_test_mode_i,    // reset bypass
  output logic                                       trace_rst_no,       // trace reset
  output logic                                       tp_rst_no,          // port reset
  // root-gated clocks (idl_pwr) and the system domain's reset
  input  logic                                       trace_gclk_i,       // trace clock
  input  logic                                       sink_gclk_i,        // on-chip sink gate
  input  logic                                       sys_gclk_i,         // system clock
  input  logic                                       sys_rst_ni,         // system reset
  // parallel trace port (tp_clk domain, asynchronous to every other clock)
  input  logic                                       tp_rgclk_i,         // port clock, root gate
  input  logic                                       tp_gclk_i,          // port clock, idle gate
  output logic                                       tport_idle_o,       // to the idle gate
  output logic                                       tport_wake_o,       // to the idle gate
  output logic                                       tport_busy_o,       // drain wait (trace)
  output logic [TP_MAX_W-1:0]                        tp_data_rise_o,     // data, rising edge
  output logic [TP_MAX_W-1:0]                        tp_data_fall_o,     // data, falling edge
  output logic                                       tp_ctl_rise_o,      // control, rising
  output logic                                       tp_ctl_fall_o,      // control, falling
  output logic                                       tp_clk_en_o,        // pad clock enable
  // cross-die timestamp link (trace domain; the inputs are asynchronous)
  output logic                                       ts_link_strobe_o,   // leader strobe
  output logic                                       ts_link_data_o,     // leader data
  input  logic                                       ts_link_strobe_i,   // follower strobe
  input  logic                                       ts_link_data_i,     // follower data
  // register frames 1, 2, 3 and 10 (trace domain, device sides of their bridges; index f:
  // frame f + 1, index 3: frame 10)
  input  logic [NUM_TRACE_FRAMES-1:0]                treg_req_i,         // access request
  input  logic [NUM_TRACE_FRAMES-1:0]                treg_we_i,          // write
  input  logic [NUM_TRACE_FRAMES-1:0][FRAME_OFS_W-1:0] treg_addr_i,      // byte offset
  input  logic [NUM_TRACE_FRAMES-1:0][REG_DATA_W-1:0] treg_wdata_i,      // write data
  input  logic [NUM_TRACE_FRAMES-1:0][REG_STRB_W-1:0] treg_wstrb_i,      // write strobes
  output logic [NUM_TRACE_FRAMES-1:0]                treg_ack_o,         // completion pulse
  output logic [NUM_TRACE_FRAMES-1:0][REG_DATA_W-1:0] treg_rdata_o,      // read data
  output logic [NUM_TRACE_FRAMES-1:0]                treg_err_o,         // error
  // timestamp (trace domain)
  input  logic                                       ts_stop_i,          // hold the count
  output logic [TS_W-1:0]                            ts_gray_o,          // Gray register
  output logic                                       ts_jump_o,          // jump flag register
  output logic                                       ts_lock_loss_o,     // toggle: lock lost
  // funnel inputs (trace domain): cores, then taps, then the system source
  input  logic [NS-1:0]                              src_valid_i,        // word offered
  output logic [NS-1:0]                              src_ready_o,        // word taken
  input  logic [NS-1:0][W-1:0]                       src_data_i,         // word bytes
  input  logic [NS-1:0][NB_W-1:0]                    src_nbytes_i,       // valid bytes
  input  logic [NS-1:0]                              src_eop_i,          // last word of packet
  input  logic [NS-1:0]                              src_marker_i,       // flush marker
  output logic [NS-1:0]                              src_flush_req_o,    // pulse: flush k
  output logic [NS-1:0]                              src_flush_sync_o,   // with SYNC
  // power controller (trace domain)
  input  logic [NS-1:0]                              pwr_flush_req_i,    // flush k with SYNC
  output logic [NS-1:0]                              pwr_flush_done_o,   // that flush left
  output logic                                       funnel_empty_o,     // funnel empty
  output logic [NS-1:0]                              funnel_tail_o,      // k needs a flush
  output logic [NS-1:0]                              funnel_usable_o,    // k can be flushed
  input  logic [NUM_CORES-1:0]                       core_q_off_i,       // core i quiesced
  output logic                                       sink_idle_o,        // on-chip sink idle
  output logic                                       sink_wake_o,        // sink gate wake
  output logic                                       sink_thresh_o,      // fill at threshold
  input  logic                                       sink_trig_i,        // trigger, trace
  output logic                                       msink_fifo_empty_o, // FIFO write count 0
  // memory sink (system domain): FIFO read side, capture level, stop pulse
  output logic                                       msink_valid_o,      // word offered
  input  logic                                       msink_ready_i,      // word taken
  output logic [W-1:0]                               msink_data_o,       // word bytes
  output logic                                       msink_marker_o,     // flush marker
  input  logic                                       msink_capture_i,    // capture running
  input  logic                                       msink_flush_req_i   // pulse: stop
);

  localparam int unsigned MSINK_FIFO_DEPTH = 16;
  localparam int unsigned MSINK_FIFO_W = W + 1;  // {marker, data}

  idl_reg_if #(.AW(FRAME_OFS_W)) trace_regs[NUM_TRACE_FRAMES] ();  // frames 1, 2, 3, 10
  idl_word_if #(
    .W        (W),
    .NUM_LINKS(NS)
  ) fun_in ();
  idl_word_if #(
    .W        (W),
    .NUM_LINKS(1)
  ) fun_out ();
  // The replicator sits between the funnel and both sinks; the on-chip sink takes its
  // words from sram_in, the memory sink's FIFO from msink_tx.
  idl_word_if #(
    .W        (W),
    .NUM_LINKS(1)
  ) sram_in ();
  idl_word_if #(
    .W        (W),
    .NUM_LINKS(1)
  ) msink_tx ();
  idl_word_if #(
    .W        (W),
    .NUM_LINKS(1)
  ) tport_tx ();  // replicator to the trace port

  logic [TS_W-1:0]                   ts;                   // trace-domain count, no consumer
  logic                              sink_flush_req;
  logic                              sink_flush_done;
  logic                              sram_flush_req;       // on-chip sink stop, to the repl.
  logic                              sram_flush_done;
  logic                              msink_capture_trace;  // synchronized into the trace domain
  logic                              msink_flush_busy;
  logic                              msink_flush_trace;    // trace domain pulse
  logic [MSINK_FIFO_W-1:0]           msink_fifo_rdata;
  logic [$clog2(MSINK_FIFO_DEPTH):0] msink_fifo_wr_count;
  logic [$clog2(MSINK_FIFO_DEPTH):0] msink_fifo_rd_count;

  // ---- reset synchronizers -------------------------------------------------------------
  // One per clock of this wrapper (test-mode bypass), 2 cycles of its clock to leave.
  logic trace_rst_n;
  logic tp_rst_n;

  idl_rst_sync u_rst_sync_trace (
    .clk_i      (trace_clk_i),
    .rst_ni     (rst_ni),
    .test_mode_i(dft_test_mode_i),
    .rst_no     (trace_rst_n)
  );

  idl_rst_sync u_rst_sync_tp (
    .clk_i      (tp_clk_i),
    .rst_ni     (rst_ni),
    .test_mode_i(dft_test_mode_i),
    .rst_no     (tp_rst_n)
  );

  assign trace_rst_no = trace_rst_n;
  assign tp_rst_no    = tp_rst_n;

  // ---- register frames -----------------------------------------------------------------
  for (genvar f = 0; f < NUM_TRACE_FRAMES; f++) begin : g_frame
    assign trace_regs[f].req   = treg_req_i[f];
    assign trace_regs[f].we    = treg_we_i[f];
    assign trace_regs[f].addr  = treg_addr_i[f];
    assign trace_regs[f].wdata = treg_wdata_i[f];
    assign trace_regs[f].wstrb = treg_wstrb_i[f];
    assign treg_ack_o[f]       = trace_regs[f].ack;
    assign treg_rdata_o[f]     = trace_regs[f].rdata;
    assign treg_err_o[f]       = trace_regs[f].err;
  end

  // ---- timestamp -----------------------------------------------------------------------
  // Wake of the subsystem for the link: ts_stop_i rises at the stop decision edge and the
  // root gate closes at that edge, so no trace_gclk edge sees it high. A register of the free
  // trace clock keeps its previous value; in the first trace_clk cycle after the exit (or
  // deny) edge the stop is low and the register high, and the root gate, reopened at that
  // edge, passes the edge at which the generator samples the wake: one cycle, exactly once.
  logic ts_stop_q;  // ts_stop_i one trace_clk cycle later (free-running clock)
  logic ts_wake;

  always_ff @(posedge trace_clk_i) begin
    if (!trace_rst_n) begin
      ts_stop_q <= 1'b0;
    end else begin
      ts_stop_q <= ts_stop_i;
    end
  end

  assign ts_wake = ts_stop_q & ~ts_stop_i;

  idl_ts_gen #(
    .TS_LINK(TS_LINK)
  ) u_ts_gen (
    .clk_i        (trace_gclk_i),
    .rst_ni       (trace_rst_n),
    .regs         (trace_regs[FRAME_TS-1]),
    .stop_i       (ts_stop_i),
    .wake_i       (ts_wake),
    .ts_o         (ts),
    .ts_gray_o    (ts_gray_o),
    .ts_jump_o    (ts_jump_o),
    .link_strobe_o(ts_link_strobe_o),
    .link_data_o  (ts_link_data_o),
    .link_strobe_i(ts_link_strobe_i),
    .link_data_i  (ts_link_data_i),
    .lock_loss_o  (ts_lock_loss_o)
  );

  // ---- funnel --------------------------------------------------------------------------
  // Funnel input k: core k, then the taps, then the system source.
  assign fun_in.valid  = src_valid_i;
  assign src_ready_o   = fun_in.ready;
  assign fun_in.data   = src_data_i;
  assign fun_in.nbytes = src_nbytes_i;
  assign fun_in.eop    = src_eop_i;
  assign fun_in.marker = src_marker_i;

  // Every source is built.
  localparam logic [NS-1:0] FUNNEL_SRC_PRESENT = {NS{1'b1}};

  // The power controller's "funnel empty" also covers the replicator's stage behind it, so a
  // subsystem stop never finds a word or a flush completion between the funnel and the sinks.
  // It is the funnel's pwr_empty_o: words of a disabled input do not count (doc/funnel.rst).
  logic fun_empty;
  logic fun_pwr_empty;
  logic repl_empty;
  assign funnel_empty_o = fun_pwr_empty && repl_empty;

  idl_funnel #(
    .NUM_CORES  (NUM_CORES),
    .NUM_TAPS   (NUM_TAPS),
    .W          (W),
    .SRC_PRESENT(FUNNEL_SRC_PRESENT)
  ) u_funnel (
    .clk_i            (trace_gclk_i),
    .rst_ni           (trace_rst_n),
    .in               (fun_in),
    .out              (fun_out),
    .regs             (trace_regs[FRAME_FUNNEL-1]),
    .src_flush_req_o  (src_flush_req_o),
    .src_flush_sync_o (src_flush_sync_o),
    .sink_flush_req_i (sink_flush_req),
    .sink_flush_done_o(sink_flush_done),
    .pwr_flush_req_i  (pwr_flush_req_i),
    .pwr_flush_done_o (pwr_flush_done_o),
    .empty_o          (fun_empty),
    .pwr_empty_o      (fun_pwr_empty),
    .pwr_core_off_i   (core_q_off_i),
    .pwr_tail_o       (funnel_tail_o),
    .pwr_usable_o     (funnel_usable_o)
  );

  // ---- replicator and on-chip sink -----------------------------------------------------
  // idl_repl forks the funnel words, through each output's source filter, to the on-chip
  // sink, the FIFO of the memory sink and the trace port, and merges the three stop flushes.
  logic                                                                tport_en;
  logic                                                                tport_flush;
  logic [idl_tport_pkg::REPL_OUTS-1:0][idl_tport_pkg::NUM_SRC_IDS-1:0] repl_filter;

  idl_repl #(
    .W(W)
  ) u_repl (
    .clk_i            (trace_gclk_i),
    .rst_ni           (trace_rst_n),
    .in               (fun_out),
    .sram_out         (sram_in),
    .mem_out          (msink_tx),
    .tp_out           (tport_tx),
    .mem_en_i         (msink_capture_trace),
    .tp_en_i          (tport_en),
    .filter_i         (repl_filter),
    .empty_o          (repl_empty),
    .sram_flush_req_i (sram_flush_req),
    .sram_flush_done_o(sram_flush_done),
    .mem_flush_req_i  (msink_flush_trace),
    .tp_flush_req_i   (tport_flush),
    .fun_flush_req_o  (sink_flush_req),
    .fun_flush_done_i (sink_flush_done)
  );

  // ---- trace port ------------------------------------------------------------------------
  idl_tport #(
    .W       (W),
    .TP_MAX_W(TP_MAX_W)
  ) u_tport (
    .clk_i         (trace_gclk_i),
    .rst_ni        (trace_rst_n),
    .regs          (trace_regs[TRF_TPORT]),
    .in            (tport_tx),
    .trig_i        (sink_trig_i),
    .tp_en_o       (tport_en),
    .flush_req_o   (tport_flush),
    .filter_o      (repl_filter),
    .busy_o        (tport_busy_o),
    .tp_clk_i      (tp_rgclk_i),
    .tp_gclk_i     (tp_gclk_i),
    .tp_rst_ni     (tp_rst_n),
    .tp_idle_o     (tport_idle_o),
    .tp_wake_o     (tport_wake_o),
    .tp_data_rise_o(tp_data_rise_o),
    .tp_data_fall_o(tp_data_fall_o),
    .tp_ctl_rise_o (tp_ctl_rise_o),
    .tp_ctl_fall_o (tp_ctl_fall_o),
    .tp_clk_en_o   (tp_clk_en_o)
  );

  idl_sink_sram #(
    .W         (W),
    .SINK_BYTES(SINK_BYTES)
  ) u_sink_sram (
    .clk_i       (sink_gclk_i),
    .rst_ni      (trace_rst_n),
    .in          (sram_in),
    .trig_i      (sink_trig_i),
    .regs        (trace_regs[FRAME_SINK-1]),
    .flush_req_o (sram_flush_req),
    .flush_done_i(sram_flush_done),
    .thresh_o    (sink_thresh_o),
    .idle_o      (sink_idle_o)
  );

  // The on-chip sink's idle gate opens for a word, a frame access or a trigger arriving.
  assign sink_wake_o = sram_in.valid[0] || trace_regs[FRAME_SINK-1].req || sink_trig_i;

  // ---- memory sink's FIFO and crossings ------------------------------------------------
  // The FIFO carries {marker, word}; the memory sink's capture level and stop pulse cross
  // back through idl_sync_2ff and idl_sync_pulse.
  idl_fifo_async #(
    .W    (MSINK_FIFO_W),
    .DEPTH(MSINK_FIFO_DEPTH)
  ) u_msink_fifo (
    .wr_clk_i  (trace_gclk_i),
    .wr_rst_ni (trace_rst_n),
    .wr_valid_i(msink_tx.valid[0]),
    .wr_ready_o(msink_tx.ready[0]),
    .wr_data_i ({msink_tx.marker[0], msink_tx.data[0]}),
    .wr_count_o(msink_fifo_wr_count),
    .rd_clk_i  (sys_gclk_i),
    .rd_rst_ni (sys_rst_ni),
    .rd_valid_o(msink_valid_o),
    .rd_ready_i(msink_ready_i),
    .rd_data_o (msink_fifo_rdata),
    .rd_count_o(msink_fifo_rd_count)
  );

  assign msink_data_o       = msink_fifo_rdata[W-1:0];
  assign msink_marker_o     = msink_fifo_rdata[W];
  assign msink_fifo_empty_o = msink_fifo_wr_count == '0;

  idl_sync_2ff #(
    .W        (1),
    .RESET_VAL(1'b0)
  ) u_sync_msink_capture (
    .clk_i (trace_gclk_i),
    .rst_ni(trace_rst_n),
    .d_i   (msink_capture_i),
    .q_o   (msink_capture_trace)
  );

  // One stop is pending at a time and the next needs a new capture, so the pulse
  // synchronizer is never busy at a request (its busy output is checked by its binder).
  idl_sync_pulse u_sync_msink_flush (
    .src_clk_i  (sys_gclk_i),
    .src_rst_ni (sys_rst_ni),
    .src_pulse_i(msink_flush_req_i),
    .src_busy_o (msink_flush_busy),
    .dst_clk_i  (trace_gclk_i),
    .dst_rst_ni (trace_rst_n),
    .dst_pulse_o(msink_flush_trace)
  );


  // The binary count has no consumer (every domain takes the Gray code); the FIFO's counts
  // and the stop pulse's busy flag are not needed (see above).
  logic unused_trace;
  assign unused_trace = ^{ts, msink_flush_busy, msink_fifo_rd_count, fun_empty};

endmodule
