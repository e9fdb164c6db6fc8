// runctl_scoreboard: the system source's PKT_RUNCTL packets (doc/stream.rst, System records)
// against the reference model (idl_sys_model_pkg::sys_model, runctl). While on, it watches
// every core's run-control pins (rc_if, as the core model drives them) at the falling edge of
// the core clock, the value the block samples at the next rising edge: a rising edge of
// halted is a halted event, a rising edge of running a resumed event; each is given to the
// model with the testbench's count of the time base (tb_ctrl_if.trace_gcycles). An event
// whose crossing overlaps a subsystem stop (the time base counted fewer cycles than the time
// that passed) has its window widened (sys_model::stop_cycles).
// check() compares the decoded packets of source 8 with the model's PKT_RUNCTL predictions:
// the same number, per core the same events in the same order, each packet's timestamp in its
// window (the upper bound carried past the previous event of the same core by the crossing's
// busy time, sys_model::busy_cycles), timestamps never decreasing along the stream (so the
// order of events of different cores is checked wherever their windows do not overlap), no
// reserved event code or absent core, no OVERFLOW of the source (events would be missing).
class runctl_scoreboard;
  idl_sys_model_pkg::sys_model mdl;
  virtual tb_ctrl_if           ctl;
  virtual rc_if                vif[4];
  bit                          on;         // record pin events
  int unsigned                 num_cores;
  int unsigned                 n_checked;  // packets checked by all calls of check
  longint                      d_min = 1000;  // timestamp minus the count at the pin edge
  longint                      d_max = -1000;

  function new(idl_sys_model_pkg::sys_model mdl, virtual tb_ctrl_if ctl, int unsigned num_cores);
    this.mdl       = mdl;
    this.ctl       = ctl;
    this.num_cores = num_cores;
  endfunction

  // Core c's pins (tb_dts, through dts_env.connect_rc); starts its monitor.
  function void connect(int c, virtual rc_if v);
    vif[c] = v;
    fork
      mon(c);
    join_none
  endfunction

  protected task mon(int c);
    logic ph;
    logic pr;
    ph = 1'bx;
    pr = 1'bx;
    forever begin
      logic h;
      logic r;
      @(negedge vif[c].clk);
      h = vif[c].halted;
      r = vif[c].running;
      if (on && ctl.rst_n === 1'b1) begin
        if (h === 1'b1 && ph === 1'b0) note(c, idl_sys_model_pkg::RC_EV_HALTED);
        if (r === 1'b1 && pr === 1'b0) note(c, idl_sys_model_pkg::RC_EV_RESUMED);
      end
      ph = h;
      pr = r;
    end
  endtask

  protected function void note(int c, int unsigned ev);
    int idx;
    idx = mdl.exp_q.size();
    mdl.runctl(c, ev, ctl.trace_gcycles);
    if (mdl.exp_q.size() == idx) return;
    fork
      watch_stop(idx, c, ev, ctl.trace_gcycles);
    join_none
  endfunction

  // After the longest path of an event (16 trace periods), the time base must have counted
  // all but two of them; otherwise the subsystem was stopped in between.
  protected task watch_stop(int idx, int c, int unsigned ev, longint g0);
    #(16.0 * mdl.t_trace);
    if (idx >= mdl.exp_q.size()) return;
    if (mdl.exp_q[idx].ptype != idl_pkg::PKT_RUNCTL || mdl.exp_q[idx].core != c ||
        mdl.exp_q[idx].ev != ev)
      return;
    if (ctl.trace_gcycles - g0 < 14) mdl.exp_q[idx].ts_hi += mdl.stop_cycles();
  endtask

  // "" when the decoded packets of the system source (pkts, stream order) hold exactly the
  // model's PKT_RUNCTL predictions; otherwise the first difference.
  function string check(dts_pkt pkts[$]);
    dts_pkt got[4][$];
    int     expi[4][$];
    longint last_ts;
    bit     have_ts;
    have_ts = 0;
    foreach (pkts[i]) begin
      dts_pkt p = pkts[i];
      if (!p.valid_ts) continue;
      if (p.ptype == idl_pkg::PKT_OVERFLOW)
        return $sformatf("the system source overflowed (%s): events are missing", p.sprint());
      if (have_ts && p.ts < last_ts)
        return $sformatf(
          "system packet %s: timestamp below the previous one's %0d", p.sprint(), last_ts
        );
      last_ts = p.ts;
      have_ts = 1;
      if (p.ptype != idl_pkg::PKT_RUNCTL) continue;
      if (p.len != 1) return $sformatf("PKT_RUNCTL with %0d payload bytes: %s", p.len, p.sprint());
      if (p.payload[0][3:0] >= num_cores ||
          !(p.payload[0][7:4] inside {idl_sys_model_pkg::RC_EV_HALTED,
                                      idl_sys_model_pkg::RC_EV_RESUMED}))
        return $sformatf("PKT_RUNCTL with a reserved event or an absent core: %s", p.sprint());
      got[p.payload[0][3:0]].push_back(p);
    end
    foreach (mdl.exp_q[i])
    if (mdl.exp_q[i].ptype == idl_pkg::PKT_RUNCTL) expi[mdl.exp_q[i].core].push_back(i);
    for (int c = 0; c < int'(num_cores); c++) begin
      longint hi_prev;
      int unsigned n;
      n = (got[c].size() < expi[c].size()) ? got[c].size() : expi[c].size();
      hi_prev = 0;
      for (int unsigned k = 0; k < n; k++) begin
        idl_sys_model_pkg::sys_pkt_t e;
        longint hi;
        longint d;
        e = mdl.exp_q[expi[c][k]];
        if (got[c][k].payload[0] != e.payload[0])
          return $sformatf(
            "core %0d: run-control packet %0d is %s, expected event %0d",
            c,
            k,
            got[c][k].sprint(),
            e.ev
          );
        hi = e.ts_hi;
        if (k > 0 && hi_prev + mdl.busy_cycles() > hi) hi = hi_prev + mdl.busy_cycles();
        hi_prev = hi;
        d = longint'(got[c][k].ts) - e.tcyc;
        if (d < d_min) d_min = d;
        if (d > d_max) d_max = d;
        if (longint'(got[c][k].ts) < e.ts_lo || longint'(got[c][k].ts) > hi)
          return $sformatf(
            "core %0d: run-control packet %0d (%s) has timestamp %0d, expected %0d to %0d",
            c,
            k,
            got[c][k].sprint(),
            got[c][k].ts,
            e.ts_lo,
            hi
          );
        n_checked++;
      end
      if (got[c].size() != expi[c].size())
        return $sformatf(
          "core %0d: %0d run-control packets in the sink, %0d pin events expected them%s",
          c,
          got[c].size(),
          expi[c].size(),
          (got[c].size() > n) ? {"; first extra: ", got[c][n].sprint()} : $sformatf(
            "; first missing: event %0d", mdl.exp_q[expi[c][n]].ev
          )
        );
    end
    return "";
  endfunction
endclass
