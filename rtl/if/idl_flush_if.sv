// idl_flush_if: flush request into one source, in the source's clock domain.
// req is a one-cycle pulse (from a pulse synchronizer); sync is valid in the cycle of req
// (the source samples it only with req). The source closes its open message, emits a SYNC of
// kind end when sync is set, hands everything to its packetizer with the last message
// flagged flush, and pulses done once that message has been accepted.
interface idl_flush_if;
  logic req;   // flush request pulse
  logic sync;  // requester asks for a SYNC (kind end)
  logic done;  // pulse: the flush message was accepted by the packetizer

  modport requester(output req, output sync, input done);
  modport source(input req, input sync, output done);
  modport mon(input req, input sync, input done);
endinterface
