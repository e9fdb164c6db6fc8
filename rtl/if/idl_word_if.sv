// idl_word_if: NUM_LINKS packetizer-to-funnel word links (valid/ready, one per source).
// A packet starts at byte 0 of a word; every word of a packet but the last is full; the
// last word carries eop and nbytes valid low-order bytes. A flush marker is a word with
// marker set, nbytes zero and eop set: it follows the last packet of a flush and carries
// no data. Fields are held stable while valid is high and ready is low.
interface idl_word_if #(
  parameter int unsigned W         = 64,  // word width in bits (FUNNEL_W)
  parameter int unsigned NUM_LINKS = 1    // links carried by this interface
);
  localparam int unsigned NB_W = $clog2(W / 8) + 1;  // 0..W/8

  logic [NUM_LINKS-1:0]           valid;   // word offered
  logic [NUM_LINKS-1:0]           ready;   // word taken this cycle
  logic [NUM_LINKS-1:0][W-1:0]    data;    // bytes, byte 0 in data[7:0]
  logic [NUM_LINKS-1:0][NB_W-1:0] nbytes;  // valid low-order bytes, 1..W/8 (0 on a marker)
  logic [NUM_LINKS-1:0]           eop;     // last word of a packet (or a marker)
  logic [NUM_LINKS-1:0]           marker;  // flush marker

  modport tx(output valid, input ready, output data, output nbytes, output eop, output marker);
  modport rx(input valid, output ready, input data, input nbytes, input eop, input marker);
  modport mon(input valid, input ready, input data, input nbytes, input eop, input marker);
endinterface
