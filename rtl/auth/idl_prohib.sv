// idl_prohib: non-invasive debug gate of one trace source, on its message link between the
//   encoder and the packetizer, in the source's domain (doc/auth.rst, Non-invasive debug
//   disabled; doc/stream.rst, Prohibited intervals).
// Function: synchronizes auth_niden_i (idl_sync_2ff, reset value enabled). PASS: messages
//   pass unchanged and allow_o (a register) follows the enable. When the enable falls,
//   allow_o falls (the encoder acts as disabled by its register) and the gate waits, still
//   passing messages, until the encoder has written what its disable writes (src_idle_i
//   high, no message offered); it then offers one PKT_PROHIBITED message stamped with the
//   later (modulo 2^TS_W) of the first cycle not traced and the last message passed, and
//   holds: a message flagged flush passes as a flush marker only (no packet), any other is
//   taken and discarded. From the cycle after the enable reads high in the hold, messages
//   pass again and allow_o is high.
// Latency: allow_o falls 1 cycle after the synchronized enable (3 to 4 edges after the pin),
//   with dis_o high in that cycle; PKT_PROHIBITED is offered from the second cycle with
//   allow_o low, in the first with the encoder idle. PASS adds a 2-to-1 select on the link.
// Handshakes: in (from the encoder) and out (to the packetizer) are idl_msg_if valid/ready;
//   the gate's own message is held until accepted. src_idle_i must read low from the first
//   cycle with allow_o low until the encoder's disable messages have all been offered.
module idl_prohib
  import idl_pkg::*;
  import idl_auth_pkg::*;
(
  // clock and reset (source domain)
  input  logic            clk_i,       // source clock
  input  logic            rst_ni,      // source synchronous reset
  // SoC input and timestamp
  input  logic            niden_i,     // auth_niden_i, asynchronous
  input  logic [TS_W-1:0] ts_i,        // source-domain timestamp
  // encoder
  output logic            allow_o,     // encoder may trace (AND with its enable register)
  output logic            dis_o,       // pulse: first cycle with allow_o low
  input  logic            src_idle_i,  // encoder holds nothing and has nothing to offer
  idl_msg_if.pktz         in,          // messages of the encoder
  // packetizer
  idl_msg_if.src          out,         // messages to the packetizer
  // status
  output logic            niden_o,     // the enable, synchronized (for the domain's monitors)
  output logic            idle_o       // no PKT_PROHIBITED owed
);

  typedef enum logic [1:0] {
    PH_PASS = 2'd0,  // messages pass, allow_o follows the enable
    PH_WAIT = 2'd1,  // enable fell: messages pass, waiting for the encoder to finish
    PH_SEND = 2'd2,  // PKT_PROHIBITED offered
    PH_HOLD = 2'd3   // prohibited: flush markers only
  } ph_state_e;

  logic            niden_s;   // synchronized enable
  ph_state_e       state_q;
  ph_state_e       state_d;
  logic            allow_q;
  logic            dis_q;

  idl_sync_2ff #(
    .W        (1),
    .RESET_VAL(1'b1)
  ) u_sync_niden (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (niden_i),
    .q_o   (niden_s)
  );

  // ---- state ---------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      PH_PASS: if (!niden_s) state_d = PH_WAIT;
      PH_WAIT: if (src_idle_i && !in.valid) state_d = PH_SEND;
      PH_SEND: if (out.ready) state_d = PH_HOLD;
      PH_HOLD: if (niden_s) state_d = PH_PASS;
      default: state_d = PH_PASS;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= PH_PASS;
      allow_q <= 1'b1;
      dis_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      allow_q <= (state_d == PH_PASS) && niden_s;
      dis_q   <= allow_q && !((state_d == PH_PASS) && niden_s);
    end
  end

  // The packet's timestamp. The first cycle not traced is the one with dis_q high, but the
  // encoder's disable messages may be stamped later (a bus encoder closes an open overflow at
  // its restart cycle, after the fall), and the packet must not be stamped below a message
  // before it. While waiting, pkt_ts_q takes the later of the fall's timestamp (ts_i in the
  // dis_q cycle, then itself) and last_ts_q. A message passed in cycle N is in last_ts_q from
  // N+1; the packet is offered no earlier than the cycle after one with no message offered,
  // so pkt_ts_q has seen every message before it. Later is decided modulo 2^TS_W by the sign
  // of the difference, so the counter's wrap is a step forward.
  logic            out_fire;  // a message leaves on the link
  logic            last_vld_q;  // a message left since reset
  logic [TS_W-1:0] last_ts_q;  // timestamp of the last message that left
  logic [TS_W-1:0] base_ts;  // the fall's timestamp, or the later one found so far
  logic [TS_W-1:0] ts_diff;  // base_ts - last_ts_q, modulo 2^TS_W
  logic [TS_W-1:0] pkt_ts_q;  // PKT_PROHIBITED's timestamp

  assign out_fire = out.valid && out.ready;
  assign base_ts  = dis_q ? ts_i : pkt_ts_q;
  assign ts_diff  = base_ts - last_ts_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_vld_q <= 1'b0;
    end else if (out_fire) begin
      last_vld_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_fire) begin
      last_ts_q <= out.ts;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == PH_WAIT) begin
      pkt_ts_q <= (last_vld_q && ts_diff[TS_W-1]) ? last_ts_q : base_ts;
    end
  end

  // ---- link ----------------------------------------------------------------------------
  logic hold;  // prohibited: only flush markers leave
  logic send;  // the gate's own message

  assign hold = state_q == PH_HOLD;
  assign send = state_q == PH_SEND;

  always_comb begin
    out.valid   = in.valid && !hold;
    out.mtype   = in.mtype;
    out.nbytes  = in.nbytes;
    out.payload = in.payload;
    out.ts      = in.ts;
    out.flush   = in.flush;
    in.ready    = out.ready;
    if (send) begin
      out.valid        = 1'b1;
      out.mtype        = PKT_PROHIBITED;
      out.nbytes       = MSG_LEN_W'(1);
      out.payload      = '0;
      out.payload[7:0] = PROHIB_NIDEN;
      out.ts           = pkt_ts_q;
      out.flush        = 1'b0;
      in.ready         = 1'b0;
    end else if (hold) begin
      // A flush still completes: its message becomes a marker without a packet.
      out.valid  = in.valid && in.flush;
      out.nbytes = '0;
      in.ready   = in.flush ? out.ready : 1'b1;
    end
  end

  assign niden_o = niden_s;
  assign allow_o = allow_q;
  assign dis_o   = dis_q;
  assign idle_o  = (state_q == PH_PASS) || hold;

endmodule
