// idl_pwr_qch: one device-side Q-Channel state machine with its time-out (doc/pwr.rst,
//   Q-Channel state machine); one per core domain and one for the subsystem, on the
//   always-on trace clock.
// Function: Q_RUN -> Q_REQUEST when the synchronized QREQn is low; the machine starts its
//   preparation (start_o) at that edge, or later in Q_REQUEST, once it is served, not held
//   and start_ok_i; it goes to
//   Q_STOPPED on accept_i, to Q_DENIED when not served, on deny_i or at the time-out; Q_STOPPED
//   -> Q_EXIT when QREQn is high again, Q_EXIT -> Q_RUN on exit_done_i; Q_DENIED -> Q_RUN when
//   QREQn is high and deny_done_i. Priority in Q_REQUEST: not served, deny, accept, time-out.
// Latency: every output register changes at the edge of the state change; start_o, accept_o,
//   deny_o and leave_o are combinational, high in the cycle that ends with that edge.
// Handshakes: qaccept_no and qdeny_o are registers (never both active); quiesce_o (started in
//   Q_REQUEST, or Q_STOPPED) and stopped_o (Q_STOPPED) are registers for crossings; their next
//   values (_d) build the caller's registers.
module idl_pwr_qch
  import idl_pwr_pkg::*;
(
  // clock and reset (trace always-on)
  input  logic             clk_i,          // trace_clk_i
  input  logic             rst_ni,         // synchronous reset, active low
  // channel
  input  logic             qreq_ni,        // QREQn, synchronized
  input  logic             serve_i,        // channel enabled (else deny)
  input  logic             hold_i,         // do not start yet
  input  logic             start_ok_i,     // further start condition (hub handshake idle)
  input  logic             deny_i,         // deny now (while in Q_REQUEST)
  input  logic             accept_i,       // accept condition (while started)
  input  logic             exit_done_i,    // exit condition (in Q_EXIT)
  input  logic             deny_done_i,    // QDENY may fall (in Q_DENIED)
  input  logic [TMO_W-1:0] timeout_i,      // PWR_TIMEOUT, quasi-static; 0: no time-out
  // state
  output pwr_qstate_e      state_o,        // state register
  output logic             started_o,      // preparation started (register, in Q_REQUEST)
  output logic             start_o,        // the preparation starts at the end of the cycle
  output logic             accept_o,       // accept at the end of the cycle
  output logic             deny_o,         // deny at the end of the cycle
  output logic             tmo_o,          // that deny is the time-out
  output logic             leave_o,        // deny, or exit starts, at the end of the cycle
  output logic             quiesce_o,      // register: started in Q_REQUEST, or Q_STOPPED
  output logic             quiesce_d_o,    // its next value
  output logic             stopped_o,      // register: Q_STOPPED
  output logic             stopped_d_o,    // its next value
  output logic             tmo_last_o,     // register: the last deny was a time-out
  // Q-Channel outputs
  output logic             qaccept_no,     // QACCEPTn, register
  output logic             qdeny_o         // QDENY, register
);

  pwr_qstate_e      state_q;
  pwr_qstate_e      state_d;
  logic             started_q;
  logic             started_d;
  logic [TMO_W-1:0] cnt_q;      // cycles since the start (1 after the start edge), saturating
  logic [TMO_W-1:0] cnt_d;
  logic             quiesce_q;
  logic             stopped_q;
  logic             qaccept_n_q;
  logic             qaccept_n_d;
  logic             qdeny_q;
  logic             qdeny_d;
  logic             tmo_last_q;
  logic             in_req;
  logic             req_new;    // Q_RUN and QREQn low: Q_REQUEST at this edge
  logic             no_serve;   // not served: deny at this edge
  logic             tmo_hit;    // the time-out count is reached
  logic             exit_go;    // Q_STOPPED and QREQn high

  // ---- decisions in Q_REQUEST ------------------------------------------------------------
  assign in_req   = (state_q == Q_REQUEST);
  assign req_new  = (state_q == Q_RUN) && !qreq_ni;
  assign no_serve = in_req && !started_q && !serve_i;
  assign tmo_hit  = started_q && (timeout_i != '0) && (cnt_q == timeout_i);
  assign accept_o = in_req && started_q && !no_serve && !deny_i && accept_i;
  assign deny_o   = in_req && (no_serve || deny_i || (started_q && !accept_i && tmo_hit));
  assign tmo_o    = in_req && !no_serve && !deny_i && started_q && !accept_i && tmo_hit;
  assign start_o  = ((in_req && !started_q) || req_new) && serve_i && !deny_i && !hold_i &&
                    start_ok_i;
  assign exit_go  = (state_q == Q_STOPPED) && qreq_ni;
  assign leave_o  = deny_o || exit_go;

  // ---- next state --------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      Q_RUN:     if (!qreq_ni) state_d = Q_REQUEST;
      Q_REQUEST: begin
        if (deny_o) begin
          state_d = Q_DENIED;
        end else if (accept_o) begin
          state_d = Q_STOPPED;
        end
      end
      Q_STOPPED: if (exit_go) state_d = Q_EXIT;
      Q_EXIT:    if (exit_done_i) state_d = Q_RUN;
      Q_DENIED:  if (qreq_ni && deny_done_i) state_d = Q_RUN;
      default:   state_d = Q_RUN;
    endcase
  end

  always_comb begin
    started_d = started_q;
    if (state_d != Q_REQUEST) begin
      started_d = 1'b0;
    end else if (start_o) begin
      started_d = 1'b1;
    end
  end

  always_comb begin
    cnt_d = cnt_q;
    if (start_o) begin
      cnt_d = TMO_W'(1);
    end else if (started_q && cnt_q != '1) begin
      cnt_d = cnt_q + 1'b1;
    end
  end

  assign quiesce_d_o = started_d || (state_d == Q_STOPPED);
  assign stopped_d_o = (state_d == Q_STOPPED);
  assign qaccept_n_d = !((state_d == Q_STOPPED) || (state_d == Q_EXIT));
  assign qdeny_d     = (state_d == Q_DENIED);

  // ---- registers ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= Q_RUN;
      started_q   <= 1'b0;
      quiesce_q   <= 1'b0;
      stopped_q   <= 1'b0;
      qaccept_n_q <= 1'b1;
      qdeny_q     <= 1'b0;
      tmo_last_q  <= 1'b0;
      cnt_q       <= '0;
    end else begin
      state_q     <= state_d;
      started_q   <= started_d;
      quiesce_q   <= quiesce_d_o;
      stopped_q   <= stopped_d_o;
      qaccept_n_q <= qaccept_n_d;
      qdeny_q     <= qdeny_d;
      cnt_q       <= cnt_d;
      if (deny_o) begin
        tmo_last_q <= tmo_o;
      end
    end
  end

  assign state_o    = state_q;
  assign started_o  = started_q;
  assign quiesce_o  = quiesce_q;
  assign stopped_o  = stopped_q;
  assign tmo_last_o = tmo_last_q;
  assign qaccept_no = qaccept_n_q;
  assign qdeny_o    = qdeny_q;

endmodule
