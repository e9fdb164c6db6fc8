// idl_funnel: trace funnel (trace domain). NUM_SOURCES inputs from the sources' dual-clock
//   FIFOs (core k is input k, then the taps, then the system source), one W-bit stream out.
// Structure: idl_funnel_arb (two-level weighted round robin, grant held per packet, flush
//   priority; up to two FIFO words a cycle: a partial last word and the first word of the
//   next granted packet) -> idl_skid (cuts the ready path) -> idl_funnel_fmt (pack stage: ID
//   bytes, compaction, sync frames, flush padding; then the accumulator and the output
//   word). idl_funnel_flush runs the per-input flush handshakes; idl_funnel_regs is frame 2.
// Latency: 3 cycles from a word taken from a FIFO to the output register holding its bytes
//   (skid buffer, vector register, accumulator) when nothing waits. Throughput: one full
//   output word per cycle at full load.
// Handshakes: in (rx) and out (tx) valid/ready; out carries full words only (nbytes = W/8,
//   eop = 0, marker = 0). Flush: src_flush_req_o pulses once per flush, 1 cycle after the
//   request; the level src_flush_sync_o is valid with the pulse and stable until the flush
//   marker returns; pwr_flush_done_o pulses in the cycle the padded last word leaves,
//   sink_flush_done_o one cycle later. pwr_empty_o, pwr_tail_o (from registers, 1 cycle after
//   the take) and pwr_usable_o are the power controller's status, pwr_core_off_i its input
//   (doc/funnel.rst, Power-controller status).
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
  // flush from the on-chip sink (every usable input, with SYNC)
  input  logic                                       sink_flush_req_i,   // pulse
  output logic                                       sink_flush_done_o,  // pulse
  // flush from the power controller (per input, with SYNC)
  input  logic [NUM_CORES+NUM_TAPS:0]                pwr_flush_req_i,    // pulses
  output logic [NUM_CORES+NUM_TAPS:0]                pwr_flush_done_o,   // pulses
  // status
  output logic                                       empty_o,            // nothing held
  // power controller's status (trace domain)
  input  logic [NUM_CORES-1:0]                       pwr_core_off_i,     // core quiesced
  output logic                                       pwr_empty_o,        // nothing to take
  output logic [NUM_CORES+NUM_TAPS:0]                pwr_tail_o,         // input needs a flush
  output logic [NUM_CORES+NUM_TAPS:0]                pwr_usable_o        // a flush returns a marker
);

  localparam int unsigned NUM_SOURCES = NUM_CORES + NUM_TAPS + 1;
  localparam int unsigned SRC_W = $clog2(NUM_SOURCES);
  localparam int unsigned NB_W = $clog2(W / 8) + 1;
  localparam int unsigned SLOT_W = W + NB_W + SRC_W;  // data, nbytes, input number
  localparam int unsigned SKID_W = 2 * SLOT_W + 3;  // two slots, marker0, sop0, valid1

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
  logic [NUM_SOURCES-1:0]      marker_taken;   // an input's flush marker taken by the arbiter
  logic                        flush_hold;     // a power flush holds the intake
  logic [NUM_SOURCES-1:0]      core_off;       // pwr_core_off_i per input (cores only)
  logic                        empty;

  // Arbiter to skid buffer to formatter: word pairs
  logic                        arb_valid;
  logic                        arb_ready;
  logic [W-1:0]                arb_data0;
  logic [NB_W-1:0]             arb_nbytes0;
  logic                        arb_marker0;
  logic                        arb_sop0;
  logic [SRC_W-1:0]            arb_src0;
  logic                        arb_valid1;
  logic [W-1:0]                arb_data1;
  logic [NB_W-1:0]             arb_nbytes1;
  logic [SRC_W-1:0]            arb_src1;
  logic                        arb_locked;
  logic                        fmt_valid;
  logic                        fmt_ready;
  logic [SKID_W-1:0]           fmt_pair;
  logic [W-1:0]                fmt_data0;
  logic [NB_W-1:0]             fmt_nbytes0;
  logic                        fmt_marker0;
  logic                        fmt_sop0;
  logic [SRC_W-1:0]            fmt_src0;
  logic                        fmt_valid1;
  logic [W-1:0]                fmt_data1;
  logic [NB_W-1:0]             fmt_nbytes1;
  logic [SRC_W-1:0]            fmt_src1;
  logic                        fmt_empty;
  logic                        fmt_part;       // the formatter holds at most a partial word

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

  assign core_off = {{(NUM_TAPS + 1) {1'b0}}, pwr_core_off_i};

  idl_funnel_flush #(
    .NUM_SOURCES(NUM_SOURCES),
    .SRC_PRESENT(SRC_PRESENT)
  ) u_flush (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .en_i            (en),
    .src_en_i        (src_en),
    .off_i           (core_off),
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
    .marker_taken_i  (marker_taken),
    .busy_o          (flush_busy),
    .hold_o          (flush_hold)
  );

  assign marker_taken = in.valid & in.ready & in.marker;

  idl_funnel_arb #(
    .NUM_CORES(NUM_CORES),
    .NUM_TAPS (NUM_TAPS),
    .W        (W)
  ) u_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .en_i         (en),
    .src_en_i     (src_en),
    .weight_i     (weight),
    .gweight_i    (gweight),
    .flush_busy_i (flush_busy),
    .hold_i       (flush_hold),
    .in_valid_i   (in.valid),
    .in_ready_o   (in.ready),
    .in_data_i    (in.data),
    .in_nbytes_i  (in.nbytes),
    .in_eop_i     (in.eop),
    .in_marker_i  (in.marker),
    .out_valid_o  (arb_valid),
    .out_ready_i  (arb_ready),
    .out_data0_o  (arb_data0),
    .out_nbytes0_o(arb_nbytes0),
    .out_marker0_o(arb_marker0),
    .out_sop0_o   (arb_sop0),
    .out_src0_o   (arb_src0),
    .out_valid1_o (arb_valid1),
    .out_data1_o  (arb_data1),
    .out_nbytes1_o(arb_nbytes1),
    .out_src1_o   (arb_src1),
    .locked_o     (arb_locked)
  );

  idl_skid #(
    .W(SKID_W)
  ) u_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (arb_valid),
    .in_ready_o (arb_ready),
    .in_data_i  ({
      arb_data0, arb_nbytes0, arb_src0, arb_marker0, arb_sop0, arb_valid1, arb_data1,
      arb_nbytes1, arb_src1
    }),
    .out_valid_o(fmt_valid),
    .out_ready_i(fmt_ready),
    .out_data_o (fmt_pair)
  );

  assign {fmt_data0, fmt_nbytes0, fmt_src0, fmt_marker0, fmt_sop0, fmt_valid1, fmt_data1,
          fmt_nbytes1, fmt_src1} = fmt_pair;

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
    .in_data0_i   (fmt_data0),
    .in_nbytes0_i (fmt_nbytes0),
    .in_marker0_i (fmt_marker0),
    .in_sop0_i    (fmt_sop0),
    .in_src0_i    (fmt_src0),
    .in_valid1_i  (fmt_valid1),
    .in_data1_i   (fmt_data1),
    .in_nbytes1_i (fmt_nbytes1),
    .in_src1_i    (fmt_src1),
    .out_valid_o  (out.valid),
    .out_ready_i  (out.ready),
    .out_data_o   (out.data),
    .marker_done_o(marker_done),
    .empty_o      (fmt_empty),
    .part_o       (fmt_part)
  );

  assign out.nbytes = NB_W'(W / 8);
  assign out.eop    = 1'b0;
  assign out.marker = 1'b0;

  assign empty   = (in.valid == '0) & ~arb_locked & ~fmt_valid & fmt_empty;
  assign empty_o = empty;

  // ---- power controller's status -------------------------------------------------------------
  // grantable: the arbiter may start a packet of the input (enabled, or its flush in progress);
  // usable: a flush of the input returns a marker (enabled, present, and not a quiesced core,
  // whose gated source would never answer). tail_q: a word of the input that is not its
  // marker was taken after its last marker; last_data_q: the last word taken was not a marker
  // (a marker is taken alone, in slot 0). orphan: the last bytes are of an input not usable now.
  // The output is masked by the enables in force, so it is exact in the cycle of a change.
  logic [NUM_SOURCES-1:0] grantable;
  logic [NUM_SOURCES-1:0] usable;
  logic [NUM_SOURCES-1:0] data_taken;
  logic [NUM_SOURCES-1:0] tail_q;
  logic [NUM_SOURCES-1:0] tail_d;
  logic                   last_data_q;
  logic                   last_data_d;
  logic                   orphan;

  assign grantable   = ({NUM_SOURCES{en}} & src_en) | flush_busy;
  assign usable      = {NUM_SOURCES{en}} & src_en & SRC_PRESENT & ~core_off;
  assign data_taken  = in.valid & in.ready & ~in.marker;
  assign tail_d      = (tail_q & ~marker_taken) | data_taken;
  assign last_data_d = (data_taken != '0) | (last_data_q & (marker_taken == '0));
  assign orphan      = last_data_q & ((tail_q & usable) == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tail_q      <= '0;
      last_data_q <= 1'b0;
    end else begin
      tail_q      <= tail_d;
      last_data_q <= last_data_d;
    end
  end

  // A partial word that no flush can pad (no usable input) does not keep the funnel busy.
  assign pwr_empty_o = ((in.valid & grantable) == '0) & ~arb_locked & ~fmt_valid &
                       (fmt_empty | (fmt_part & (usable == '0)));
  assign pwr_tail_o  = usable & (tail_q | {NUM_SOURCES{orphan}});
  assign pwr_usable_o = usable;

endmodule
