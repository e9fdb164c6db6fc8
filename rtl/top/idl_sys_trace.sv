// idl_sys_trace: the trace path of the system message source, from its events to the funnel.
// Function: system domain: idl_sys_src turns trigger, run-control, stimulus and SYNC events
//   into messages, and idl_src_link packetizes them and carries the words {data, nbytes,
//   eop, marker} into the trace domain, with the funnel's flush request and SYNC flag
//   crossing the other way (the same link as every other source).
// Latency: source as in its unit; packetizer, FIFO and flush crossings as in idl_src_link;
//   idle_o (a register) 1 cycle after the units' idles.
// Handshakes: fifo_valid_o / fifo_ready_i is the FIFO read side (valid/ready, trace clock).
module idl_sys_trace
  import idl_pkg::*;
#(
  parameter int unsigned  NUM_CORES = 4,                  // cores with run-control events
  parameter int unsigned  W         = 64,                 // funnel word width (FUNNEL_W)
  localparam int unsigned NB_W      = $clog2(W / 8) + 1,  // byte count width of a word
  localparam int unsigned TST_W     = idl_sys_src_pkg::TST_W
) (
  // system domain
  input  logic                  sys_clk_i,      // system clock
  input  logic                  sys_rst_ni,     // system synchronous reset
  idl_reg_if.dev                regs,           // frame 8, AW = FRAME_OFS_W
  input  logic [TS_W-1:0]       ts_i,           // system-domain timestamp
  input  logic                  trig_i,         // pulse: trigger fired
  input  logic [7:0]            trig_cause_i,   // PKT_TRIGGER byte
  input  logic                  seq_chg_i,      // pulse: sequencer change or arm
  input  logic [7:0]            seq_byte_i,     // PKT_SEQ byte
  input  logic [TST_W-1:0]      trig_state_i,   // {triggered, armed, state}
  input  logic [NUM_CORES-1:0]  rc_halted_i,    // pulse: core i halted
  input  logic [NUM_CORES-1:0]  rc_resumed_i,   // pulse: core i resumed
  input  logic                  niden_i,        // auth_niden_i (asynchronous, doc/auth.rst)
  output logic                  idle_o,         // source and packetizer idle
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

  idl_msg_if enc_msg ();  // source to the non-invasive debug gate
  idl_msg_if msg ();  // gate to the source link
  idl_flush_if flush ();

  logic src_idle;
  logic pktz_idle;  // packetizer of the source link idle
  logic trace_allow;  // the gate allows tracing
  logic trace_dis;    // pulse: tracing stopped by the gate (the source needs no flush)
  logic prohib_idle;  // the gate owes no PKT_PROHIBITED
  logic niden_s;      // the enable, synchronized (not used by the system source)
  logic unused_dis;

  assign unused_dis = ^{trace_dis, niden_s};

  // ---- source and source link ----------------------------------------------------------
  idl_sys_src #(
    .NUM_CORES(NUM_CORES)
  ) u_sys_src (
    .clk_i       (sys_clk_i),
    .rst_ni      (sys_rst_ni),
    .regs        (regs),
    .trig_i      (trig_i),
    .trig_cause_i(trig_cause_i),
    .seq_chg_i   (seq_chg_i),
    .seq_byte_i  (seq_byte_i),
    .trig_state_i(trig_state_i),
    .rc_halted_i (rc_halted_i),
    .rc_resumed_i(rc_resumed_i),
    .ts_i        (ts_i),
    .msg         (enc_msg),
    .flush       (flush),
    .trace_allow_i(trace_allow),
    .idle_o      (src_idle)
  );

  // ---- non-invasive debug gate (doc/auth.rst) --------------------------------------------
  idl_prohib u_prohib (
    .clk_i     (sys_clk_i),
    .rst_ni    (sys_rst_ni),
    .niden_i   (niden_i),
    .ts_i      (ts_i),
    .allow_o   (trace_allow),
    .dis_o     (trace_dis),
    .src_idle_i(src_idle),
    .in        (enc_msg),
    .out       (msg),
    .niden_o   (niden_s),
    .idle_o    (prohib_idle)
  );

  idl_src_link #(
    .W(W)
  ) u_link (
    .clk_i        (sys_clk_i),
    .rst_ni       (sys_rst_ni),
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

  always_ff @(posedge sys_clk_i) begin
    if (!sys_rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= src_idle && pktz_idle && prohib_idle;
    end
  end

  assign idle_o = idle_q;

endmodule
