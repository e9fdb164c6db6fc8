// idl_core_trace: the trace path of one core, from its retirement ingress to the funnel.
// Function: core domain: idl_ts_sync receives the Gray timestamp, idl_ite encodes the
//   retirement slots into messages, and idl_src_link packetizes them and carries the words
//   {data, nbytes, eop, marker} into the trace domain, with the funnel's flush request and
//   SYNC flag crossing the other way.
// Latency: ITE pipeline as in its unit; packetizer, FIFO and flush crossings as in
//   idl_src_link; idle_o (a register) 1 cycle after the units' idles.
// Handshakes: fifo_valid_o / fifo_ready_i is the FIFO read side (valid/ready, trace clock).
module idl_core_trace
  import idl_pkg::*;
#(
  parameter int unsigned  RETIRE_WIDTH = 2,                  // retirement slots per cycle
  parameter int unsigned  DICT_ENTRIES = 16,                 // address dictionary entries
  parameter int unsigned  W            = 64,                 // funnel word width (FUNNEL_W)
  localparam int unsigned NB_W         = $clog2(W / 8) + 1,  // byte count width of a word
  localparam int unsigned ITYPE_W      = $bits(itype_e)      // instruction type width
) (
  // core domain
  input  logic                                  clk_i,          // core clock
  input  logic                                  rst_ni,         // core synchronous reset
  input  logic                                  scan_en_i,      // DFT: clock gates open
  input  logic                                  cg_force_i,     // power policy: gate open
  // retirement ingress (core domain)
  input  logic [RETIRE_WIDTH-1:0]               rt_valid_i,     // slot valid
  input  logic [RETIRE_WIDTH-1:0][PC_W-1:0]     rt_pc_i,        // pc or epc
  input  logic [RETIRE_WIDTH-1:0][ITYPE_W-1:0]  rt_itype_i,     // instruction type
  input  logic [RETIRE_WIDTH-1:0][PRIV_W-1:0]   rt_priv_i,      // privilege level
  input  logic [RETIRE_WIDTH-1:0][CAUSE_W-1:0]  rt_cause_i,     // trap cause
  input  logic [idl_ite_pkg::SEQ_STATE_W-1:0]   seq_i,          // sequencer state, core side
  // register frame of the encoder (core domain, from its register bridge)
  idl_reg_if.dev                                regs,           // AW = FRAME_OFS_W
  // SoC non-invasive debug enable (asynchronous, doc/auth.rst)
  input  logic                                  niden_i,        // auth_niden_i
  // status (core domain)
  output logic                                  idle_o,         // encoder and packetizer idle
  // trace domain
  input  logic                                  trace_clk_i,    // trace clock
  input  logic                                  trace_rst_ni,   // trace synchronous reset
  input  logic [TS_W-1:0]                       ts_gray_i,      // Gray timestamp register
  input  logic                                  ts_jump_i,      // jump flag register
  input  logic                                  flush_req_i,    // pulse: flush this source
  input  logic                                  flush_sync_i,   // with SYNC (with the pulse)
  output logic                                  flush_sync_busy_o,  // SYNC flush in flight
  output logic                                  fifo_valid_o,   // word for the funnel
  input  logic                                  fifo_ready_i,   // funnel takes it
  output logic [W-1:0]                          fifo_data_o,    // word bytes
  output logic [NB_W-1:0]                       fifo_nbytes_o,  // valid bytes
  output logic                                  fifo_eop_o,     // last word of a packet
  output logic                                  fifo_marker_o   // flush marker
);

  idl_retire_if #(.RETIRE_WIDTH(RETIRE_WIDTH)) retire ();
  idl_msg_if enc_msg ();  // encoder to the non-invasive debug gate
  idl_msg_if msg ();  // gate to the source link
  idl_flush_if flush ();

  logic [TS_W-1:0] ts;         // timestamp in the core domain
  logic            ite_idle;
  logic            pktz_idle;   // packetizer of the source link idle
  logic            trace_allow; // the gate allows tracing
  logic            trace_dis;   // pulse: tracing stopped by the gate
  logic            prohib_idle; // the gate owes no PKT_PROHIBITED
  logic            niden_s;     // the enable, synchronized (no other user in this wrapper)
  logic            unused_niden;

  assign unused_niden = niden_s;

  // ---- retirement ingress --------------------------------------------------------------
  always_comb begin
    for (int unsigned s = 0; s < RETIRE_WIDTH; s++) begin
      retire.valid[s] = rt_valid_i[s];
      retire.pc[s]    = rt_pc_i[s];
      retire.itype[s] = itype_e'(rt_itype_i[s]);
      retire.priv[s]  = priv_e'(rt_priv_i[s]);
      retire.cause[s] = rt_cause_i[s];
    end
  end

  // ---- timestamp -----------------------------------------------------------------------
  idl_ts_sync u_ts_sync (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .ts_gray_i(ts_gray_i),
    .ts_jump_i(ts_jump_i),
    .ts_o     (ts)
  );

  // ---- encoder and source link ---------------------------------------------------------
  idl_ite #(
    .RETIRE_WIDTH(RETIRE_WIDTH),
    .DICT_ENTRIES(DICT_ENTRIES)
  ) u_ite (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .scan_en_i (scan_en_i),
    .cg_force_i(cg_force_i),
    .retire    (retire),
    .ts_i      (ts),
    .seq_i     (seq_i),
    .msg       (enc_msg),
    .flush     (flush),
    .regs      (regs),
    .trace_allow_i(trace_allow),
    .trace_dis_i  (trace_dis),
    .idle_o    (ite_idle)
  );

  // ---- non-invasive debug gate (doc/auth.rst) --------------------------------------------
  idl_prohib u_prohib (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .niden_i   (niden_i),
    .ts_i      (ts),
    .allow_o   (trace_allow),
    .dis_o     (trace_dis),
    .src_idle_i(ite_idle),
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
      idle_q <= ite_idle && pktz_idle && prohib_idle;
    end
  end

  assign idle_o = idle_q;

endmodule
