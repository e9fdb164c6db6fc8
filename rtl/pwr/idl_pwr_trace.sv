// idl_pwr_trace: trace always-on part of the power and clock controller (doc/pwr.rst): the
//   Q-Channel machines of every core and of the subsystem, their flush bookkeeping, the
//   isolation, gate and stop requests, the trace root gate, event counters, busy hints and
//   wake references, the debugger's power-up acknowledge. One clock: trace_clk_i.
// Function: one idl_pwr_qch per channel (states pwr_qstate_e); a core accepts once its flush
//   with SYNC completed, the hub granted and its core domain returned the isolation; the
//   subsystem stops once every flush completed and every unit is idle but the sources of
//   inputs the funnel cannot drain (an input written behind its marker is flushed again to pad
//   the funnel's word), and accepts once the system domain and running cores returned the stop.
// Latency: accept at the edge that takes the funnel's flush done (with the grant and the
//   isolation returned); every request output is a register that changes at the edge of the
//   state change; inputs from other domains count 2 to 3 trace edges in their synchronizers.
// Handshakes: Q-Channel device side (QACCEPTn, QDENY registers); flush_req_o one-cycle pulses
//   answered by flush_done_i pulses; iso_core_o, iso_sys_o and gate_off_o are levels that each
//   core domain returns (core_iso_core_i, core_iso_sys_i, core_gate_off_i); sys_stop_o is
//   returned by the system domain as sys_ack_i.
// Crossings: each input from another domain enters an idl_sync_2ff here (*_s inside);
//   timeout_i is quasi-static (written while every channel is in Q_RUN).
// Ordering: after a deny the isolation ends once a SYNC flush pulse sent after the start has
//   crossed into the core domain (src_flush_busy_i fell); QDENY falls once the core returns it.
module idl_pwr_trace
  import idl_pkg::*;
  import idl_pwr_pkg::*;
#(
  parameter int unsigned  NUM_CORES = 4,                         // cores, 1 to 4
  parameter int unsigned  NUM_TAPS  = 4,                         // AXI taps, 1 to 4
  localparam int unsigned NC        = NUM_CORES,
  localparam int unsigned NT        = NUM_TAPS,
  localparam int unsigned NCH       = NUM_CORES + 1,             // channels
  localparam int unsigned NS        = NUM_CORES + NUM_TAPS + 1   // funnel inputs
) (
  // clock and reset (trace always-on), DFT
  input  logic                        trace_clk_i,        // trace clock
  input  logic                        trace_rst_ni,       // trace domain reset
  input  logic                        scan_en_i,          // DFT: gate open
  output logic                        trace_gclk_o,       // trace root-gated clock
  // Q-Channel pins
  input  logic [NC-1:0]               core_qreq_ni,       // core requests (async)
  input  logic                        sys_qreq_ni,        // subsystem request (async)
  output logic [NC-1:0]               core_qaccept_no,    // core accepts
  output logic [NC-1:0]               core_qdeny_o,       // core denies
  output logic                        sys_qaccept_no,     // subsystem accept
  output logic                        sys_qdeny_o,        // subsystem deny
  // from the system domain (levels, async here)
  input  logic [NC-1:0]               q_grant_i,          // hub grant
  input  logic [NC-1:0]               q_deny_i,           // hub deny
  input  logic                        ctm_busy_i,         // a run-control handshake is open
  input  logic                        core_q_en_i,        // PWR_CTRL.CORE_Q_EN (frame 7)
  input  logic                        sys_q_en_i,         // PWR_CTRL.SYS_Q_EN (frame 7)
  input  logic                        sys_ack_i,          // system stop acknowledge
  input  logic                        sys_up_i,           // system domain out of reset
  input  logic [NT-1:0]               tap_idle_i,         // tap trace path idle
  input  logic                        sys_src_idle_i,     // system source idle
  input  logic                        dap_access_i,       // debug access on the bus
  // from TCK (levels, async here)
  input  logic                        dap_pwrup_i,        // power-up request
  input  logic                        jtag_active_i,      // debug-access operation pending
  // from each core domain (levels, async here)
  input  logic [NC-1:0]               core_idle_i,        // encoder and packetizer idle
  input  logic [NC-1:0]               core_iso_core_i,    // iso_core_o as applied
  input  logic [NC-1:0]               core_iso_sys_i,     // iso_sys_o as applied
  input  logic [NC-1:0]               core_gate_off_i,    // gate_off_o as applied
  input  logic [NC-1:0]               core_halted_i,      // halted, isolated
  // to the system domain and the core domains (registers)
  output logic                        sys_stop_o,         // subsystem stop decided
  output logic [NC-1:0]               core_quiesce_o,     // core channel quiescing
  output logic [NC-1:0]               core_stopped_o,     // core channel in Q_STOPPED
  output logic [NC-1:0]               iso_core_o,         // core i isolation request
  output logic                        iso_sys_o,          // every core isolated
  output logic [NC-1:0]               gate_off_o,         // core i root gate request
  // funnel flush and timestamp (trace domain)
  output logic [NS-1:0]               flush_req_o,        // pulse: flush input k with SYNC
  input  logic [NS-1:0]               flush_done_i,       // pulse: that flush left the funnel
  input  logic [NS-1:0]               src_flush_i,        // pulse: the funnel flushes k, SYNC
  input  logic [NS-1:0]               src_flush_busy_i,   // that pulse still crossing to k
  output logic                        ts_stop_o,          // idl_ts_gen stop_i
  // idle status of the trace-domain units
  input  logic                        funnel_empty_i,     // funnel empty
  input  logic [NS-1:0]               funnel_tail_i,      // input k needs a flush (register)
  input  logic [NS-1:0]               funnel_usable_i,    // a flush of input k returns a marker
  output logic [NC-1:0]               core_q_off_o,       // to the funnel: core i quiesced
  input  logic                        sink_idle_i,        // on-chip sink idle (gated)
  input  logic                        msink_fifo_empty_i, // memory-sink FIFO write count 0
  input  logic                        tport_busy_i,       // trace port not drained
  // debugger's power-up acknowledge
  output logic                        dap_pwrup_ack_o,    // register
  // configuration (frame 7, quasi-static)
  input  logic [TMO_W-1:0]            timeout_i,          // PWR_TIMEOUT
  // status (registers, to frame 7 through synchronizers)
  output logic [NCH-1:0]              qreq_s_o,           // QREQn as synchronized
  output logic [NCH-1:0]              tmo_last_o,         // last deny was a time-out
  output logic [NCH-1:0][EVCNT_W-1:0] acc_cnt_o,          // accepts, modulo 256
  output logic [NCH-1:0][EVCNT_W-1:0] deny_cnt_o,         // denies, modulo 256
  // busy hints and wake references (registers, to idl_pwr_wake)
  output logic                        sys_busy_o,         // subsystem busy hint
  output logic [NC-1:0]               core_busy_o,        // core busy hints
  output logic [NC-1:0]               halted_ref_o,       // halted as last seen awake
  output logic [NC-1:0]               qreq_ref_o          // core QREQn as last seen awake
);

  localparam int unsigned CH_SYS = NC;

  if (NC < 1 || NC > MAX_CORES) begin : g_check_cores
    $error("idl_pwr_trace: NUM_CORES must be 1 to 4");
  end
  if (NT < 1 || NT > MAX_TAPS) begin : g_check_taps
    $error("idl_pwr_trace: NUM_TAPS must be 1 to 4");
  end

  // ---- synchronizers into the trace domain -----------------------------------------------
  logic [NCH-1:0] qreq_s;         // QREQn synchronized: cores, then the subsystem
  logic [NC-1:0]  grant_s;
  logic [NC-1:0]  hub_deny_s;
  logic           ctm_busy_s;
  logic           core_q_en_s;
  logic           sys_q_en_s;
  logic           sys_ack_s;      // system root gate closed with APB and AXI idle
  logic           sys_up_s;       // system domain out of reset
  logic [NT-1:0]  tap_idle_s;
  logic           sys_src_idle_s;
  logic           dap_access_s;
  logic           pwrup_s;
  logic           jtag_active_s;
  logic [NC-1:0]  core_idle_s;
  logic [NC-1:0]  iso_core_ack;   // core domain applies iso_core
  logic [NC-1:0]  iso_sys_ack;    // core domain applies iso_sys
  logic [NC-1:0]  gate_ack;       // core domain closes its root gate
  logic [NC-1:0]  halted_s;

  idl_sync_2ff #(
    .W        (NCH),
    .RESET_VAL({NCH{1'b1}})
  ) u_sync_qreq (
    .clk_i (trace_clk_i),
    .rst_ni(trace_rst_ni),
    .d_i   ({sys_qreq_ni, core_qreq_ni}),
    .q_o   (qreq_s)
  );

  // Hub levels (system domain).
  idl_sync_2ff #(
    .W        (2 * NC + 1),
    .RESET_VAL('0)
  ) u_sync_hub (
    .clk_i (trace_clk_i),
    .rst_ni(trace_rst_ni),
    .d_i   ({ctm_busy_i, q_deny_i, q_grant_i}),
    .q_o   ({ctm_busy_s, hub_deny_s, grant_s})
  );

  // Channel enables (frame 7): reset values as the registers.
  idl_sync_2ff #(
    .W        (2),
    .RESET_VAL({CTRL_RESET[CTRL_SYS_Q_EN], CTRL_RESET[CTRL_CORE_Q_EN]})
  ) u_sync_en (
    .clk_i (trace_clk_i),
    .rst_ni(trace_rst_ni),
    .d_i   ({sys_q_en_i, core_q_en_i}),
    .q_o   ({sys_q_en_s, core_q_en_s})
  );

  // System always-on registers and the idles of the system-domain units.
  idl_sync_2ff #(
    .W        (NT + 4),
    .RESET_VAL('0)
  ) u_sync_sys (
    .clk_i (trace_clk_i),
    .rst_ni(trace_rst_ni),
    .d_i   ({sys_ack_i, sys_src_idle_i, tap_idle_i, dap_access_i, sys_up_i}),
    .q_o   ({sys_ack_s, sys_src_idle_s, tap_idle_s, dap_access_s, sys_up_s})
  );

  // TCK registers: debug-access activity and the power-up request.
  idl_sync_2ff #(
    .W        (2),
    .RESET_VAL(2'b00)
  ) u_sync_jtag (
    .clk_i (trace_clk_i),
    .rst_ni(trace_rst_ni),
    .d_i   ({dap_pwrup_i, jtag_active_i}),
    .q_o   ({pwrup_s, jtag_active_s})
  );

  // From each core domain: idle, the three requests as returned, halted (isolated).
  for (genvar i = 0; i < NC; i++) begin : g_sync_c2t
    idl_sync_2ff #(
      .W        (5),
      .RESET_VAL(5'b0)
    ) u_sync (
      .clk_i (trace_clk_i),
      .rst_ni(trace_rst_ni),
      .d_i   ({core_halted_i[i], core_gate_off_i[i], core_iso_sys_i[i], core_iso_core_i[i],
               core_idle_i[i]}),
      .q_o   ({halted_s[i], gate_ack[i], iso_sys_ack[i], iso_core_ack[i], core_idle_s[i]})
    );
  end

  // ---- channel state machines --------------------------------------------------------------
  pwr_qstate_e [NCH-1:0] ch_state;
  logic [NCH-1:0]        ch_started;
  logic [NCH-1:0]        ch_start;
  logic [NCH-1:0]        ch_accept;
  logic [NCH-1:0]        ch_deny;
  logic [NCH-1:0]        ch_tmo;
  logic [NCH-1:0]        ch_leave;
  logic [NCH-1:0]        ch_quiesce;     // iso_core (cores), iso_sys (subsystem)
  logic [NCH-1:0]        ch_quiesce_d;
  logic [NCH-1:0]        ch_stopped;
  logic [NCH-1:0]        ch_stopped_d;
  logic [NCH-1:0]        ch_tmo_last;
  logic [NCH-1:0]        ch_qaccept_n;
  logic [NCH-1:0]        ch_qdeny;
  logic [NCH-1:0]        ch_serve;
  logic [NCH-1:0]        ch_hold;
  logic [NCH-1:0]        ch_start_ok;
  logic [NCH-1:0]        ch_deny_in;
  logic [NCH-1:0]        ch_accept_in;
  logic [NCH-1:0]        ch_exit_done;
  logic [NCH-1:0]        ch_deny_done;   // isolation of a denied preparation removed

  for (genvar c = 0; c < NCH; c++) begin : g_ch
    idl_pwr_qch u_qch (
      .clk_i      (trace_clk_i),
      .rst_ni     (trace_rst_ni),
      .qreq_ni    (qreq_s[c]),
      .serve_i    (ch_serve[c]),
      .hold_i     (ch_hold[c]),
      .start_ok_i (ch_start_ok[c]),
      .deny_i     (ch_deny_in[c]),
      .accept_i   (ch_accept_in[c]),
      .exit_done_i(ch_exit_done[c]),
      .deny_done_i(ch_deny_done[c]),
      .timeout_i  (timeout_i),
      .state_o    (ch_state[c]),
      .started_o  (ch_started[c]),
      .start_o    (ch_start[c]),
      .accept_o   (ch_accept[c]),
      .deny_o     (ch_deny[c]),
      .tmo_o      (ch_tmo[c]),
      .leave_o    (ch_leave[c]),
      .quiesce_o  (ch_quiesce[c]),
      .quiesce_d_o(ch_quiesce_d[c]),
      .stopped_o  (ch_stopped[c]),
      .stopped_d_o(ch_stopped_d[c]),
      .tmo_last_o (ch_tmo_last[c]),
      .qaccept_no (ch_qaccept_n[c]),
      .qdeny_o    (ch_qdeny[c])
    );
  end

  // ---- flush bookkeeping per funnel input ----------------------------------------------------
  // A core (or the subsystem) wants input k flushed from its start cycle until it leaves
  // Q_REQUEST. A request is made once per preparation (a tap or the system source may be
  // flushed again, below), and only while no earlier flush of that input is pending (a flush
  // left behind by a denied request completes on its own first).
  // A completion counts only if the funnel pulsed the source with SYNC after the start, or came
  // in the cycle after the request (a disabled input completes at once, with nothing to
  // flush): the funnel lets a request join a flush with SYNC already in progress, whose entry
  // in the encoder can be older than the isolation. Such a flush is requested again.
  // From the start edge a flush entry behind the isolation is owed (owe_q); it is paid when a
  // SYNC pulse sent after the start has crossed into the source domain (its busy fell), which
  // is long before that flush completes. Only then may the isolation end after a deny.
  // The taps and the system source are not isolated: bytes they write behind their marker can
  // end in a partial word that keeps the funnel non-empty. The funnel reports each input whose
  // bytes were taken after its last marker (funnel_tail_i, doc/funnel.rst, Power-controller
  // status); with every source idle, every flush completed, none pending and the funnel not
  // empty, each such input of a tap, the system source or a core not quiesced is flushed again
  // (refl_q restarts its bookkeeping as the start does), as often as that holds: its marker
  // pads the word and clears its tail, and a write during that flush sets the tail again.
  // The funnel counts a quiesced core's input as not usable (core_q_off_o), so its tails and
  // its empty status name only inputs that a flush can reach; refl_ok keeps quiesced cores out
  // here as well.
  logic [NC-1:0] core_run;    // core channel not quiesced (QACCEPTn high)
  logic          sys_prep;    // subsystem started in Q_REQUEST, or starting
  logic [NS-1:0] flush_want;
  logic [NS-1:0] flush_need;  // input k must be flushed for the subsystem
  logic [NS-1:0] issued_q;    // request made for the current preparation
  logic [NS-1:0] pend_q;      // a request is in the funnel
  logic [NS-1:0] done_q;      // the current preparation's flush completed
  logic [NS-1:0] flushed;     // completed, or completing in this cycle
  logic [NS-1:0] flush_start; // a channel that wants input k starts in this cycle
  logic [NS-1:0] issued;      // issued_q of the current preparation
  logic [NS-1:0] pend_d;
  logic [NS-1:0] owe_q;       // a flush entry behind the isolation is still owed
  logic [NS-1:0] owe_set;     // a preparation that isolates input k starts in this cycle
  logic [NS-1:0] delivered;   // a SYNC pulse sent after the start reached the source domain
  logic [NS-1:0] owe_d;
  logic [NS-1:0] pulsed_q;    // the funnel pulsed the source with SYNC since the start
  logic [NS-1:0] req_last_q;  // the request was made in the previous cycle
  logic [NS-1:0] good_done;   // completion of a flush that the source received
  logic [NS-1:0] bus_in;      // inputs of the taps and the system source
  logic [NS-1:0] refl_ok;     // inputs that may be flushed again: bus inputs, running cores
  logic [NS-1:0] refl_need;   // refl_ok inputs that the funnel reports written behind a marker
  logic [NS-1:0] refl_q;      // input k is flushed again in this cycle
  logic [NS-1:0] restart;     // the bookkeeping of input k starts anew in this cycle
  logic          reflush;     // every source idle and flushed, the funnel not empty

  assign core_run = ch_qaccept_n[NC-1:0];
  assign sys_prep = ch_start[CH_SYS] || (ch_started[CH_SYS] && ch_state[CH_SYS] == Q_REQUEST);

  always_comb begin
    for (int unsigned k = 0; k < NS; k++) begin
      flush_need[k] = 1'b1;
      flush_want[k] = sys_prep;
    end
    for (int unsigned i = 0; i < NC; i++) begin
      flush_need[i] = core_run[i];
      flush_want[i] = (sys_prep && core_run[i]) || ch_start[i] ||
                      (ch_started[i] && ch_state[i] == Q_REQUEST);
    end
  end

  // A start clears what an earlier preparation of another channel left in the same cycle.
  always_comb begin
    for (int unsigned k = 0; k < NS; k++) begin
      flush_start[k] = ch_start[CH_SYS];
    end
    for (int unsigned i = 0; i < NC; i++) begin
      flush_start[i] = ch_start[CH_SYS] || ch_start[i];
    end
  end

  assign bus_in      = {{(NT + 1) {1'b1}}, {NC{1'b0}}};
  assign refl_ok     = bus_in | {{(NT + 1) {1'b0}}, core_run};
  assign refl_need   = funnel_tail_i & refl_ok;
  assign restart     = flush_start | refl_q;
  assign owe_set     = restart & flush_want;
  assign issued      = issued_q & ~restart;
  assign flush_req_o = ~pend_q & ((flush_want & ~issued) | owe_q);
  assign good_done   = flush_done_i & (pulsed_q | req_last_q);
  assign delivered   = pulsed_q & ~src_flush_busy_i;
  assign flushed     = (done_q & ~restart) | (good_done & issued);
  assign pend_d      = (pend_q & ~flush_done_i) | flush_req_o;
  assign owe_d       = (owe_q | owe_set) & ~(good_done | delivered);

  always_ff @(posedge trace_clk_i) begin
    if (!trace_rst_ni) begin
      issued_q   <= '0;
      pend_q     <= '0;
      done_q     <= '0;
      owe_q      <= '0;
      pulsed_q   <= '0;
      req_last_q <= '0;
      refl_q     <= '0;
    end else begin
      issued_q   <= flush_want & (issued | flush_req_o);
      pend_q     <= pend_d;
      done_q     <= flush_want & flushed;
      owe_q      <= owe_d;
      pulsed_q   <= ~flush_done_i & ~flush_req_o & ~owe_set &
                    (pulsed_q | (src_flush_i & pend_q));
      req_last_q <= flush_req_o;
      refl_q     <= refl_need & {NS{reflush}};
    end
  end

  // ---- subsystem conditions ------------------------------------------------------------------
  logic [NC-1:0] core_quiet;     // core idle, quiesced (its own flush was done), or behind an
                                 // input the funnel cannot drain
  logic [NT-1:0] tap_quiet;      // tap idle, or behind an input the funnel cannot drain
  logic          sys_src_quiet;  // likewise, the system source
  logic          src_idle_all;   // every source quiet
  logic          idle_all;       // every idle condition of the subsystem, flushes aside
  logic          sys_open;       // subsystem request started, in Q_REQUEST, no stop decided
  logic          sys_flushed;
  logic          sys_iso_done;   // every running core applies iso_sys
  logic          sys_gates_done; // every running core closed its root gate
  logic          sys_exit_clean; // every running core dropped iso_sys and its gate
  logic          sys_stop_q;     // stop decided: trace gate closed, system and cores asked
  logic          sys_stop_d;
  logic          sys_decide;

  // Nothing behind an input that is not usable can drain until it is enabled again, so its
  // source is not waited for: what its encoder and packetizer hold stays over the stop, as the
  // words in its FIFO do (doc/pwr.rst, Subsystem quiesce, Usable inputs).
  assign core_quiet     = core_idle_s | ~core_run | ~funnel_usable_i[NC-1:0];
  assign tap_quiet      = tap_idle_s | ~funnel_usable_i[NC+:NT];
  assign sys_src_quiet  = sys_src_idle_s || !funnel_usable_i[NS-1];
  assign src_idle_all   = (&core_quiet) && (&tap_quiet) && sys_src_quiet;
  assign idle_all       = src_idle_all && funnel_empty_i &&
                          sink_idle_i && msink_fifo_empty_i && !tport_busy_i && !ctm_busy_s &&
                          !dap_access_s && !jtag_active_s && !pwrup_s;
  assign sys_flushed    = &(flushed | ~flush_need);
  assign sys_iso_done   = &(iso_sys_ack | ~core_run);
  assign sys_gates_done = &(gate_ack | ~core_run);
  assign sys_exit_clean = &(~(iso_sys_ack | gate_ack) | ~core_run);

  // Flush again: taken into refl_q, so that funnel_empty_i and the synchronized idles reach
  // the funnel's request input through a register.
  assign sys_open = ch_started[CH_SYS] && (ch_state[CH_SYS] == Q_REQUEST) && !sys_stop_q &&
                    !ch_leave[CH_SYS];
  assign reflush  = sys_open && src_idle_all && (&(done_q | ~flush_need)) && (pend_q == '0) &&
                    (refl_q == '0) && !funnel_empty_i && (refl_need != '0);

  assign sys_decide = sys_open && idle_all && sys_flushed && sys_iso_done;
  assign sys_stop_d = ch_quiesce_d[CH_SYS] && (sys_stop_q || sys_decide);

  // ---- channel inputs ------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < NC; i++) begin
      ch_serve[i]     = core_q_en_s;
      ch_hold[i]      = ch_quiesce[CH_SYS] || (ch_state[CH_SYS] == Q_EXIT);
      ch_start_ok[i]  = !grant_s[i] && !hub_deny_s[i];
      ch_deny_in[i]   = ch_started[i] && hub_deny_s[i];
      ch_accept_in[i] = flushed[i] && grant_s[i] && iso_core_ack[i];
      ch_exit_done[i] = !iso_core_ack[i] && (sys_stop_q || !gate_ack[i]);
    end
    ch_serve[CH_SYS]     = sys_q_en_s;
    ch_hold[CH_SYS]      = 1'b0;
    for (int unsigned i = 0; i < NC; i++) begin
      if (ch_state[i] == Q_REQUEST || ch_state[i] == Q_EXIT ||
          (ch_state[i] == Q_RUN && !qreq_s[i])) begin
        ch_hold[CH_SYS] = 1'b1;
      end
    end
    ch_start_ok[CH_SYS]  = 1'b1;
    ch_deny_in[CH_SYS]   = pwrup_s;
    ch_accept_in[CH_SYS] = sys_stop_q && sys_ack_s && sys_gates_done;
    ch_exit_done[CH_SYS] = !sys_ack_s && sys_exit_clean;
  end

  // ---- isolation, gate and stop requests -----------------------------------------------------
  // Each request is a register of its own, so no decode glitch reaches a synchronizer.
  // The isolation of a preparation that ends with a deny stays until a flush with SYNC sent
  // after its start has crossed into the source domain (owe_d clear) and the core domain has
  // returned the isolation: the encoder must see no slot between the isolation and its flush
  // entry (doc/pwr.rst, Isolation). QDENY falls only once the core domain has returned the
  // removal, so every slot retired after QDENY falls is traced.
  logic [NC-1:0] gate_off_q;  // core i root gate request: core quiesced or subsystem stop
  logic [NC-1:0] iso_core_q;  // core i isolation request
  logic          iso_sys_q;   // isolation request of every core, for the subsystem

  always_ff @(posedge trace_clk_i) begin
    if (!trace_rst_ni) begin
      gate_off_q <= '0;
      sys_stop_q <= 1'b0;
      iso_core_q <= '0;
      iso_sys_q  <= 1'b0;
    end else begin
      gate_off_q <= ch_stopped_d[NC-1:0] | {NC{sys_stop_d}};
      sys_stop_q <= sys_stop_d;
      iso_core_q <= ch_quiesce_d[NC-1:0] | (iso_core_q & (owe_d[NC-1:0] | ~iso_core_ack));
      iso_sys_q  <= ch_quiesce_d[CH_SYS] ||
                    (iso_sys_q && (((owe_d[NC-1:0] & core_run) != '0) || !sys_iso_done));
    end
  end

  // Q_DENIED is left (QDENY falls) only with the isolation removed in every core it covers.
  always_comb begin
    for (int unsigned i = 0; i < NC; i++) begin
      ch_deny_done[i] = !iso_core_q[i] && !iso_core_ack[i];
    end
    ch_deny_done[CH_SYS] = !iso_sys_q && ((iso_sys_ack & core_run) == '0);
  end

  // ---- debugger's power-up acknowledge -------------------------------------------------------
  // High while the request is held and the subsystem is awake: channel out of Q_STOPPED and
  // Q_EXIT, no stop decided, the system gate's acknowledge returned low, the system domain out
  // of reset. The stop decision needs pwrup_s low, so once this rises nothing can stop until
  // pwrup_s falls; a deny in Q_REQUEST reopens the gates before it can rise.
  logic pwrup_ack_q;

  always_ff @(posedge trace_clk_i) begin
    if (!trace_rst_ni) begin
      pwrup_ack_q <= 1'b0;
    end else begin
      pwrup_ack_q <= pwrup_s && ch_qaccept_n[CH_SYS] && !sys_stop_q && !sys_ack_s && sys_up_s;
    end
  end

  // Trace root gate: closed from the stop decision to the exit.
  idl_pwr_rgate u_cg_trace (
    .clk_i    (trace_clk_i),
    .rst_ni   (trace_rst_ni),
    .scan_en_i(scan_en_i),
    .stop_i   (sys_stop_q),
    .clk_o    (trace_gclk_o)
  );

  // ---- busy hints and wake references ------------------------------------------------------
  logic          sys_busy_q;
  logic [NC-1:0] core_busy_q;
  logic [NC-1:0] halted_ref_q;  // halted as last seen while the subsystem was not stopped
  logic [NC-1:0] qreq_ref_q;    // core QREQn likewise
  logic          sys_asleep;    // subsystem in Q_STOPPED or Q_EXIT

  assign sys_asleep = !ch_qaccept_n[CH_SYS];

  always_ff @(posedge trace_clk_i) begin
    if (!trace_rst_ni) begin
      sys_busy_q   <= 1'b0;
      core_busy_q  <= '0;
      halted_ref_q <= '0;
      qreq_ref_q   <= '1;
    end else begin
      sys_busy_q  <= !idle_all && !sys_asleep;
      core_busy_q <= ~core_idle_s & core_run;
      if (ch_state[CH_SYS] != Q_STOPPED) begin
        halted_ref_q <= halted_s;
        qreq_ref_q   <= qreq_s[NC-1:0];
      end
    end
  end

  // ---- accept and deny counters (modulo 256) -----------------------------------------------
  logic [NCH-1:0][EVCNT_W-1:0] acc_cnt_q;
  logic [NCH-1:0][EVCNT_W-1:0] deny_cnt_q;

  always_ff @(posedge trace_clk_i) begin
    if (!trace_rst_ni) begin
      acc_cnt_q  <= '0;
      deny_cnt_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NCH; c++) begin
        if (ch_accept[c]) begin
          acc_cnt_q[c] <= acc_cnt_q[c] + 1'b1;
        end
        if (ch_deny[c]) begin
          deny_cnt_q[c] <= deny_cnt_q[c] + 1'b1;
        end
      end
    end
  end

  // ---- outputs -------------------------------------------------------------------------------
  assign core_qaccept_no = ch_qaccept_n[NC-1:0];
  assign core_q_off_o    = ~ch_qaccept_n[NC-1:0];
  assign core_qdeny_o    = ch_qdeny[NC-1:0];
  assign sys_qaccept_no  = ch_qaccept_n[CH_SYS];
  assign sys_qdeny_o     = ch_qdeny[CH_SYS];
  assign sys_stop_o      = sys_stop_q;
  assign core_quiesce_o  = ch_quiesce[NC-1:0];
  assign core_stopped_o  = ch_stopped[NC-1:0];
  assign iso_core_o      = iso_core_q;
  assign iso_sys_o       = iso_sys_q;
  assign gate_off_o      = gate_off_q;
  assign ts_stop_o       = sys_stop_q;
  assign dap_pwrup_ack_o = pwrup_ack_q;
  assign qreq_s_o        = qreq_s;
  assign tmo_last_o      = ch_tmo_last;
  assign acc_cnt_o       = acc_cnt_q;
  assign deny_cnt_o      = deny_cnt_q;
  assign sys_busy_o      = sys_busy_q;
  assign core_busy_o     = core_busy_q;
  assign halted_ref_o    = halted_ref_q;
  assign qreq_ref_o      = qreq_ref_q;

  // The time-out pulse is kept in tmo_last; the subsystem's Q_STOPPED flag has no consumer.
  logic unused;
  assign unused = ^{ch_tmo, ch_stopped[CH_SYS], ch_stopped_d[CH_SYS]};

endmodule
