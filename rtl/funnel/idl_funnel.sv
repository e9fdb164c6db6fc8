// idl_funnel: trace funnel (trace domain). NUM_SOURCES inputs from the sources' dual-clock
//   FIFOs (core k is input k, then the taps, then the system source), one W-bit stream out.
// Structure: idl_funnel_arb (two-level weighted round robin, grant held per packet, flush
//   priority) -> idl_skid (cuts the ready path and separates the arbiter from the byte
//   shifter) -> idl_funnel_fmt (ID bytes, dense byte packing, sync frames, flush padding).
//   idl_funnel_flush runs the per-input flush handshakes; idl_funnel_regs is frame 2.
// Latency: 3 cycles from an input word taken to the output register holding its bytes
//   (arbiter to skid, skid to accumulator, accumulator word out) when the word completes
//   an output word. Throughput: one full output word per cycle at full load.
// Handshakes: in (rx) and out (tx) valid/ready; out carries full words only (nbytes =
//   W/8, eop = 0, marker = 0). Flush: src_flush_req_o pulses once per flush; the level
//   src_flush_sync_o is stable from before the pulse until the flush marker returns; done
//   pulses (sink_flush_done_o, pwr_flush_done_o) follow the padded last word leaving.
module idl_funnel #(
  parameter int unsigned NUM_CORES = 4,   // instruction sources
  parameter int unsigned NUM_TAPS  = 4,   // bus sources
  parameter int unsigned W         = 64,  // word width (FUNNEL_W)
  // Inputs whose source is built: a flush of an absent input completes at once.
  parameter logic [NUM_CORES+NUM_TAPS:0] SRC_PRESENT = '1
) (
  // clock and reset (trace domain)
  input  logic                                       clk_i,              // trace clock
  input  logic                                       rst_ni,             // sync reset
  // inputs from the FIFOs' read sides, NUM_LINKS = NUM_SOURCES
  idl_word_if.rx                                     in,
  // output stream to the sinks, NUM_LINKS = 1
  idl_word_if.tx                                     out,
  // register frame 2
  idl_reg_if.dev                                     regs,
  // flush towards the sources (synchronized by the top)
  output logic [NUM_CORES+NUM_TAPS:0]                src_flush_req_o,    // pulses
  output logic [NUM_CORES+NUM_TAPS:0]                src_flush_sync_o,   // levels
  // flush from the on-chip sink (every enabled input, with SYNC)
  input  logic                                       sink_flush_req_i,   // pulse
  output logic                                       sink_flush_done_o,  // pulse
  // flush from the power controller (per input, with SYNC)
  input  logic [NUM_CORES+NUM_TAPS:0]                pwr_flush_req_i,    // pulses
  output logic [NUM_CORES+NUM_TAPS:0]                pwr_flush_done_o,   // pulses
  // status
  output logic                                       empty_o             // nothing held
);

  localparam int unsigned NUM_SOURCES = NUM_CORES + NUM_TAPS + 1;
  localparam int unsigned SRC_W = $clog2(NUM_SOURCES);
  localparam int unsigned NB_W = $clog2(W / 8) + 1;
  localparam int unsigned SKID_W = W + NB_W + 1 + 1 + SRC_W;  // data, nbytes, marker,
                                                              // sop, src

  if (W != 32 && W != 64) begin : g_param_check_w
    $error("idl_funnel: W must be 32 or 64");
  end
  if (NUM_CORES < 1 || NUM_CORES > 4 || NUM_TAPS < 1 || NUM_TAPS > 4) begin : g_param_check_n
    $error("idl_funnel: NUM_CORES and NUM_TAPS must be 1 to 4");
  end

  // Configuration
  logic                        en;
  logic [NUM_SOURCES-1:0]      src_en;
  logic [15:0]                 sync_period;
  logic [NUM_SOURCES-1:0][7:0] weight;
  logic [2:0][7:0]             gweight;
  logic                        reg_flush_req;
  logic [NUM_SOURCES-1:0]      reg_flush_mask;
  logic                        reg_flush_sync;
  logic [NUM_SOURCES-1:0]      flush_busy;
  logic [NUM_SOURCES-1:0]      marker_done;
  logic                        empty;

  // Arbiter to skid buffer to formatter
  logic                        arb_valid;
  logic                        arb_ready;
  logic [W-1:0]                arb_data;
  logic [NB_W-1:0]             arb_nbytes;
  logic                        arb_marker;
  logic                        arb_sop;
  logic [SRC_W-1:0]            arb_src;
  logic                        arb_locked;
  logic                        fmt_valid;
  logic                        fmt_ready;
  logic [SKID_W-1:0]           fmt_word;
  logic [W-1:0]                fmt_data;
  logic [NB_W-1:0]             fmt_nbytes;
  logic                        fmt_marker;
  logic                        fmt_sop;
  logic [SRC_W-1:0]            fmt_src;
  logic                        fmt_empty;

  idl_funnel_regs #(
    .NUM_SOURCES(NUM_SOURCES)
  ) u_regs (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .regs         (regs),
    .en_o         (en),
    .src_en_o     (src_en),
    .sync_period_o(sync_period),
    .weight_o     (weight),
    .gweight_o    (gweight),
    .flush_req_o  (reg_flush_req),
    .flush_mask_o (reg_flush_mask),
    .flush_sync_o (reg_flush_sync),
    .flush_busy_i (flush_busy),
    .empty_i      (empty)
  );

  idl_funnel_flush #(
    .NUM_SOURCES(NUM_SOURCES),
    .SRC_PRESENT(SRC_PRESENT)
  ) u_flush (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .en_i            (en),
    .src_en_i        (src_en),
    .reg_req_i       (reg_flush_req),
    .reg_mask_i      (reg_flush_mask),
    .reg_sync_i      (reg_flush_sync),
    .sink_req_i      (sink_flush_req_i),
    .sink_done_o     (sink_flush_done_o),
    .pwr_req_i       (pwr_flush_req_i),
    .pwr_done_o      (pwr_flush_done_o),
    .src_flush_req_o (src_flush_req_o),
    .src_flush_sync_o(src_flush_sync_o),
    .marker_done_i   (marker_done),
    .busy_o          (flush_busy)
  );

  idl_funnel_arb #(
    .NUM_CORES(NUM_CORES),
    .NUM_TAPS (NUM_TAPS),
    .W        (W)
  ) u_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .en_i        (en),
    .src_en_i    (src_en),
    .weight_i    (weight),
    .gweight_i   (gweight),
    .flush_busy_i(flush_busy),
    .in_valid_i  (in.valid),
    .in_ready_o  (in.ready),
    .in_data_i   (in.data),
    .in_nbytes_i (in.nbytes),
    .in_eop_i    (in.eop),
    .in_marker_i (in.marker),
    .out_valid_o (arb_valid),
    .out_ready_i (arb_ready),
    .out_data_o  (arb_data),
    .out_nbytes_o(arb_nbytes),
    .out_marker_o(arb_marker),
    .out_sop_o   (arb_sop),
    .out_src_o   (arb_src),
    .locked_o    (arb_locked)
  );

  idl_skid #(
    .W(SKID_W)
  ) u_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (arb_valid),
    .in_ready_o (arb_ready),
    .in_data_i  ({arb_data, arb_nbytes, arb_marker, arb_sop, arb_src}),
    .out_valid_o(fmt_valid),
    .out_ready_i(fmt_ready),
    .out_data_o (fmt_word)
  );

  assign {fmt_data, fmt_nbytes, fmt_marker, fmt_sop, fmt_src} = fmt_word;

  idl_funnel_fmt #(
    .NUM_CORES(NUM_CORES),
    .NUM_TAPS (NUM_TAPS),
    .W        (W)
  ) u_fmt (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .en_i         (en),
    .sync_period_i(sync_period),
    .in_valid_i   (fmt_valid),
    .in_ready_o   (fmt_ready),
    .in_data_i    (fmt_data),
    .in_nbytes_i  (fmt_nbytes),
    .in_marker_i  (fmt_marker),
    .in_sop_i     (fmt_sop),
    .in_src_i     (fmt_src),
    .out_valid_o  (out.valid),
    .out_ready_i  (out.ready),
    .out_data_o   (out.data),
    .marker_done_o(marker_done),
    .empty_o      (fmt_empty)
  );

  assign out.nbytes = NB_W'(W / 8);
  assign out.eop    = 1'b0;
  assign out.marker = 1'b0;

  assign empty   = (in.valid == '0) & ~arb_locked & ~fmt_valid & fmt_empty;
  assign empty_o = empty;

endmodule
