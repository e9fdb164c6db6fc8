// idl_msg_if: encoder-to-packetizer message link (valid/ready).
// One transfer is one message: a packet type, up to MSG_BYTES payload bytes (byte 0 in
// payload[7:0]) and the timestamp of its first event. Payload and fields are held stable
// while valid is high and ready is low; valid is not withdrawn before ready.
interface idl_msg_if;
  import idl_pkg::*;

  logic                     valid;    // message offered
  logic                     ready;    // packetizer takes it this cycle
  pkt_type_e                mtype;    // packet type of the message
  logic [MSG_LEN_W-1:0]     nbytes;   // payload length, 0..MSG_BYTES
  logic [MSG_BYTES*8-1:0]   payload;  // payload bytes, little-endian byte order
  logic [TS_W-1:0]          ts;       // timestamp of the message's first event
  logic                     flush;    // last message of a flush: emit a flush marker after

  modport src(
    output valid,
    input ready,
    output mtype,
    output nbytes,
    output payload,
    output ts,
    output flush
  );
  modport pktz(
    input valid,
    output ready,
    input mtype,
    input nbytes,
    input payload,
    input ts,
    input flush
  );
  modport mon(
    input valid,
    input ready,
    input mtype,
    input nbytes,
    input payload,
    input ts,
    input flush
  );
endinterface
