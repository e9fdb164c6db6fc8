// itrace_tap_if: what tb_dts observes of one core's trace path between units, for the timing
// that the reference model cannot predict: the synchronized timestamp at the instruction
// encoder's ts_i (the value each retirement slot is stamped with) and the encoder-to-
// packetizer message link (idl_msg_if), whose offer cycles show when each message was closed.
// tb_dts drives it from the unit ports inside idl_core_trace; dts_env samples it at the
// falling core-clock edge, with the retirement slots. Message contents are not taken from here
// for the comparison with the model: those come from the sink.
interface itrace_tap_if;
  import idl_pkg::*;

  logic [TS_W-1:0]        ts;          // timestamp at the encoder's ts_i
  logic                   msg_valid;   // message offered
  logic                   msg_ready;   // packetizer takes it
  logic [3:0]             msg_mtype;   // packet type
  logic [MSG_LEN_W-1:0]   msg_nbytes;  // payload length
  logic [MSG_BYTES*8-1:0] msg_payload; // payload bytes, byte 0 in [7:0]
  logic [TS_W-1:0]        msg_ts;      // timestamp of the message's first event
  logic                   msg_flush;   // last message of a flush
endinterface
