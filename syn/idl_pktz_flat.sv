// idl_pktz_flat: flat-port synthesis top of idl_pktz for the per-unit timing run (make
//   synth-unit). The flow cannot take interface ports at the top, so this module carries
//   every interface signal of idl_pktz to a port of its own and holds no logic.
// Function: wiring only; idl_pktz's function, latency and handshakes apply unchanged.
// Latency: none added. Handshakes: msg_* and out_* are valid/ready; fifo_free_i is the
//   FIFO's registered free-word count.
module idl_pktz_flat
  import idl_pkg::*;
#(
  parameter  int unsigned W      = 64,                  // word width (FUNNEL_W)
  localparam int unsigned NB_W   = $clog2(W / 8) + 1,   // byte count width
  localparam int unsigned FREE_W = idl_pkg::PKTZ_FREE_W // width of fifo_free_i
) (
  // clock and reset (source domain)
  input  logic                   clk_i,          // core clock
  input  logic                   rst_ni,         // synchronous reset
  // messages from the encoder
  input  logic                   msg_valid_i,    // message offered
  output logic                   msg_ready_o,    // message taken
  input  logic [3:0]             msg_mtype_i,    // packet type
  input  logic [MSG_LEN_W-1:0]   msg_nbytes_i,   // payload length
  input  logic [MSG_BYTES*8-1:0] msg_payload_i,  // payload bytes
  input  logic [TS_W-1:0]        msg_ts_i,       // first-event timestamp
  input  logic                   msg_flush_i,    // last message of a flush
  // words into the dual-clock FIFO
  output logic                   out_valid_o,    // word offered
  input  logic                   out_ready_i,    // FIFO write ready
  output logic [W-1:0]           out_data_o,     // word bytes
  output logic [NB_W-1:0]        out_nbytes_o,   // valid bytes
  output logic                   out_eop_o,      // last word of a packet
  output logic                   out_marker_o,   // flush marker
  input  logic [FREE_W-1:0]      fifo_free_i,    // free FIFO words
  // status
  output logic                   idle_o          // no message or packet held
);

  idl_msg_if msg ();
  idl_word_if #(
    .W        (W),
    .NUM_LINKS(1)
  ) out ();

  assign msg.valid   = msg_valid_i;
  assign msg_ready_o = msg.ready;
  assign msg.mtype   = pkt_type_e'(msg_mtype_i);
  assign msg.nbytes  = msg_nbytes_i;
  assign msg.payload = msg_payload_i;
  assign msg.ts      = msg_ts_i;
  assign msg.flush   = msg_flush_i;

  assign out_valid_o  = out.valid;
  assign out.ready    = out_ready_i;
  assign out_data_o   = out.data;
  assign out_nbytes_o = out.nbytes;
  assign out_eop_o    = out.eop;
  assign out_marker_o = out.marker;

  idl_pktz #(
    .W(W)
  ) u_pktz (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .msg        (msg),
    .out        (out),
    .fifo_free_i(fifo_free_i),
    .idle_o     (idle_o)
  );

endmodule
