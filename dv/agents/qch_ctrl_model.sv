// qch_ctrl_model: the SoC side of one Q-Channel (the controller in the low-power interface's
// terms), driving a qch_if on the controller's free-running clock.
// Interface states, from {QREQn, QACCEPTn, QDENY}: Q_RUN 110, Q_REQUEST 010, Q_STOPPED 000,
// Q_EXIT 100, Q_DENIED 011, Q_CONTINUE 111 (QACCEPTn low with QDENY high is illegal).
// A handshake: in Q_RUN drop QREQn (Q_REQUEST) and hold it until the device accepts
// (QACCEPTn low: Q_STOPPED) or denies (QDENY high: Q_DENIED). After an accept the model may
// stop the domain's input clock (clk_en low, as an SoC clock controller may); it leaves
// Q_STOPPED when the device raises QACTIVE (exit_on_active) or after a residency it picks
// itself, restarting the clock clk_lead cycles before it raises QREQn (Q_EXIT), then waits
// for QACCEPTn high (Q_RUN). After a deny it raises QREQn (Q_CONTINUE) and waits for QDENY
// low (Q_RUN). Every wait has a cycle limit that ends the test with TEST FAILED (a device
// that never answers is a hang). A reset (rst_n low) aborts the handshake: the controller is
// reset with the device, QREQn high and the clock running (reset_drops_req), or it keeps
// QREQn as it is across the reset (reset_drops_req = 0: a controller in an always-on domain).
// Outputs are driven with nonblocking assignments right after a rising clk edge; inputs are
// read right after the edge (the values held during the cycle that ended).
// Random timing from the model's own xorshift generator (fixed seed), not randomize().
class qch_ctrl_model;
  typedef enum int {
    Q_RUN,
    Q_REQUEST,
    Q_STOPPED,
    Q_EXIT,
    Q_DENIED,
    Q_CONTINUE,
    Q_ILLEGAL
  } qstate_e;

  typedef enum int {
    QRES_ACCEPT,  // the device accepted
    QRES_DENY,    // the device denied
    QRES_RESET    // a reset ended the handshake
  } qres_e;

  virtual qch_if vif;
  string         name;

  // Knobs (cycles of the controller clock)
  int unsigned gap_min = 16;            // Q_RUN cycles before a request (random loop)
  int unsigned gap_max = 400;
  int unsigned stay_min = 8;            // Q_STOPPED cycles before the SoC exits by itself;
  int unsigned stay_max = 300;          //   stay_max 0: only QACTIVE ends Q_STOPPED
  bit          exit_on_active = 1;      // leave Q_STOPPED when QACTIVE is high
  int unsigned active_min = 1;          // cycles from QACTIVE seen to QREQn rising
  int unsigned active_max = 8;
  int unsigned deny_min = 1;            // Q_DENIED cycles before QREQn rises
  int unsigned deny_max = 16;
  int unsigned stop_clk_pct = 0;        // chance (0..100) of stopping the clock after accept
  int unsigned clk_lead = 4;            // accept to clock stop, clock restart to QREQn rise
  bit          req_when_active = 1;     // a request may start while QACTIVE is high
  bit          reset_drops_req = 1;     // reset returns QREQn high (see header)
  int unsigned resp_timeout = 40000;    // Q_REQUEST cycles before TEST FAILED
  int unsigned exit_timeout = 4000;     // Q_EXIT or Q_CONTINUE cycles before TEST FAILED
  int unsigned stopped_timeout = 400000;  // Q_STOPPED cycles waiting for QACTIVE alone
  bit          verbose = 0;             // print every transition the model makes

  // Statistics
  int unsigned n_req = 0;          // requests made
  int unsigned n_accept = 0;       // accepted
  int unsigned n_deny = 0;         // denied
  int unsigned n_wake = 0;         // Q_STOPPED left because QACTIVE was high
  int unsigned n_self_exit = 0;    // Q_STOPPED left after the model's own residency
  int unsigned n_clk_stop = 0;     // accepts after which the clock was stopped
  int unsigned n_reset = 0;        // handshakes ended by a reset
  int unsigned resp_cycles[$]; // cycles from QREQn low to the accept or deny, per request
  qres_e       res_log[$];     // result of every request, in order
  time         t_req;          // time QREQn was driven low, last request
  time         t_resp;         // time the accept or deny was seen, last request
  time         t_exit;         // time QREQn was driven high, last exit
  time         t_run;          // time Q_RUN was seen again, last exit
  bit          busy = 0;           // a handshake is in progress
  bit          stop_req = 0;       // ends run_random after the handshake in progress
  bit          rnd_running = 0;    // run_random is active

  protected bit [31:0] rng_state;

  function new(virtual qch_if vif_i, string name_i, int unsigned seed = 1);
    vif       = vif_i;
    name      = name_i;
    rng_state = (seed == 0) ? 32'h2468_ace1 : seed;
  endfunction

  // xorshift32: deterministic and fast, independent of the simulator's seed.
  protected function int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function int unsigned rand_range(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + (rand32() % (hi - lo + 1));
  endfunction

  protected function void fail(string why);
    $display("TEST FAILED: qch %s: %s (time %0t, state %s)", name, why, $time, state_name());
    $fatal(1);
  endfunction

  protected function void note(string what);
    if (verbose) $display("%0t qch %s: %s", $time, name, what);
  endfunction

  // Drive Q_RUN with the clock running (call at time 0); from then on every reset restarts
  // the clock and (reset_drops_req) raises QREQn, also while no task of the model runs.
  function void init();
    vif.qreq_n <= 1'b1;
    vif.clk_en <= 1'b1;
    fork
      watch_reset();
    join_none
  endfunction

  protected task watch_reset();
    forever begin
      @(negedge vif.rst_n);
      vif.clk_en <= 1'b1;
      if (reset_drops_req) vif.qreq_n <= 1'b1;
    end
  endtask

  // The interface state on the pins now.
  function qstate_e state();
    logic [2:0] s;
    s = {vif.qreq_n, vif.qaccept_n, vif.qdeny};
    case (s)
      3'b110:  return Q_RUN;
      3'b010:  return Q_REQUEST;
      3'b000:  return Q_STOPPED;
      3'b100:  return Q_EXIT;
      3'b011:  return Q_DENIED;
      3'b111:  return Q_CONTINUE;
      default: return Q_ILLEGAL;
    endcase
  endfunction

  function string state_name();
    qstate_e s;
    s = state();
    return s.name();
  endfunction

  protected function bit in_reset();
    return vif.rst_n !== 1'b1;
  endfunction

  // A reset ended the handshake: the controller resets with the device (or keeps QREQn).
  protected task abort_reset(output qres_e res);
    res = QRES_RESET;
    n_reset++;
    res_log.push_back(res);
    if (reset_drops_req) vif.qreq_n <= 1'b1;
    vif.clk_en <= 1'b1;
    note("reset during the handshake");
    wait (vif.rst_n === 1'b1);
    @(posedge vif.clk);
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
  endtask

  // Q_RUN -> Q_REQUEST -> Q_STOPPED (accept) or Q_DENIED (deny).
  task request(output qres_e res);
    int unsigned n;
    @(posedge vif.clk);
    if (in_reset()) begin
      abort_reset(res);
      return;
    end
    if (state() != Q_RUN) fail("request outside Q_RUN");
    busy = 1;
    vif.qreq_n <= 1'b0;
    n_req++;
    t_req = $time;
    note("QREQn low");
    n = 0;
    forever begin
      @(posedge vif.clk);
      n++;
      if (in_reset()) begin
        abort_reset(res);
        busy = 0;
        return;
      end
      if (vif.qaccept_n === 1'b0 && vif.qdeny === 1'b1) fail("QACCEPTn low and QDENY high");
      if (vif.qaccept_n === 1'b0) begin
        res = QRES_ACCEPT;
        n_accept++;
        break;
      end
      if (vif.qdeny === 1'b1) begin
        res = QRES_DENY;
        n_deny++;
        break;
      end
      if (vif.qaccept_n !== 1'b1 || vif.qdeny !== 1'b0)
        fail($sformatf("QACCEPTn %b QDENY %b in Q_REQUEST", vif.qaccept_n, vif.qdeny));
      if (n >= resp_timeout) fail($sformatf("no accept or deny within %0d cycles", n));
    end
    t_resp = $time;
    resp_cycles.push_back(n);
    res_log.push_back(res);
    note($sformatf("%s after %0d cycles", res.name(), n));
  endtask

  // Q_STOPPED: stops the domain's input clock (after clk_lead cycles).
  task stop_clock();
    if (state() != Q_STOPPED) fail("clock stop outside Q_STOPPED");
    wait_cycles(clk_lead);
    if (state() != Q_STOPPED) return;
    vif.clk_en <= 1'b0;
    n_clk_stop++;
    note("clock stopped");
  endtask

  // Restarts the domain's input clock (no wait when it runs).
  task start_clock();
    if (vif.clk_en === 1'b1) return;
    vif.clk_en <= 1'b1;
    note("clock restarted");
    wait_cycles(clk_lead);
  endtask

  // Q_STOPPED: waits up to max cycles for QACTIVE high; seen tells whether it came.
  task wait_active(int unsigned max, output bit seen);
    seen = 0;
    for (int unsigned n = 0; n < max; n++) begin
      @(posedge vif.clk);
      if (in_reset()) return;
      if (vif.qactive === 1'b1) begin
        seen = 1;
        return;
      end
    end
  endtask

  // Q_STOPPED -> Q_EXIT -> Q_RUN, or Q_DENIED -> Q_CONTINUE -> Q_RUN.
  task exit(output qres_e res);
    int unsigned n;
    qstate_e s;
    bit from_stopped;
    s = state();
    if (s != Q_STOPPED && s != Q_DENIED) fail("exit outside Q_STOPPED and Q_DENIED");
    from_stopped = (s == Q_STOPPED);
    if (from_stopped) begin
      start_clock();
      res = QRES_ACCEPT;
    end else begin
      res = QRES_DENY;
    end
    @(posedge vif.clk);
    if (in_reset()) begin
      abort_reset(res);
      busy = 0;
      return;
    end
    vif.qreq_n <= 1'b1;
    t_exit = $time;
    note("QREQn high");
    n = 0;
    forever begin
      @(posedge vif.clk);
      n++;
      if (in_reset()) begin
        abort_reset(res);
        busy = 0;
        return;
      end
      if (from_stopped && vif.qaccept_n === 1'b1) break;
      if (!from_stopped && vif.qdeny === 1'b0) break;
      if (n >= exit_timeout)
        fail($sformatf("no return to Q_RUN within %0d cycles of QREQn high", n));
    end
    t_run = $time;
    busy = 0;
    note("Q_RUN");
  endtask

  // One whole handshake with the knobs' policy.
  task handshake(output qres_e res);
    qres_e r2;
    request(res);
    if (res == QRES_RESET) return;
    if (res == QRES_ACCEPT) begin
      bit seen;
      int unsigned stay;
      if (stop_clk_pct != 0 && rand_range(1, 100) <= stop_clk_pct) stop_clock();
      if (stay_max == 0) begin
        wait_active(stopped_timeout, seen);
        if (in_reset()) begin
          abort_reset(res);
          busy = 0;
          return;
        end
        if (!seen) fail($sformatf("no QACTIVE within %0d cycles in Q_STOPPED", stopped_timeout));
      end else begin
        stay = rand_range(stay_min, stay_max);
        if (exit_on_active) wait_active(stay, seen);
        else begin
          wait_cycles(stay);
          seen = 0;
        end
        if (in_reset()) begin
          abort_reset(res);
          busy = 0;
          return;
        end
      end
      if (seen) begin
        n_wake++;
        wait_cycles(rand_range(active_min, active_max));
      end else begin
        n_self_exit++;
      end
    end else begin
      wait_cycles(rand_range(deny_min, deny_max));
    end
    exit(r2);
    if (r2 == QRES_RESET) res = QRES_RESET;
  endtask

  // Random handshakes until stop_req is set (the one in progress completes).
  task run_random();
    qres_e res;
    rnd_running = 1;
    while (!stop_req) begin
      int unsigned gap;
      gap = rand_range(gap_min, gap_max);
      for (int unsigned n = 0; n < gap && !stop_req; n++) @(posedge vif.clk);
      if (stop_req) break;
      if (!req_when_active) begin
        while (vif.qactive === 1'b1 && !stop_req) @(posedge vif.clk);
        if (stop_req) break;
      end
      if (in_reset()) begin
        wait (vif.rst_n === 1'b1);
        continue;
      end
      handshake(res);
    end
    rnd_running = 0;
  endtask

  // Starts run_random in the background.
  function void start_random();
    stop_req = 0;
    fork
      run_random();
    join_none
  endfunction

  // Ends run_random; returns in Q_RUN once the handshake in progress has completed.
  task stop_random();
    stop_req = 1;
    while (rnd_running) @(posedge vif.clk);
  endtask

  function string summary();
    string s;
    s = $sformatf("qch %s: %0d requests, %0d accepted, %0d denied,", name, n_req, n_accept, n_deny);
    return {
      s, $sformatf(" %0d woken by QACTIVE, %0d clock stops, %0d reset", n_wake, n_clk_stop, n_reset)
    };
  endfunction
endclass
