// rc_core_model: run-control side of one core, on its rc_if, driving the core's retirement
// through its retire_bfm (the two share the core clock).
//
// API (tb_dts makes one per core, env.rc[c], running from time 0 with the core running):
//   Knobs (core cycles, 0 allowed; a delay is drawn uniformly in [min, max] per handshake):
//     halt_dly_min/max    request seen to halted (the core retires meanwhile)
//     resume_dly_min/max  request seen to running (no retirement meanwhile)
//     step_dly_min/max    the step's one instruction to halted again
//     stall               while 1 no answer progresses (an open handshake stays open)
//     step_wait_max       cycles a step may wait for an instruction to retire (then fails)
//   Actions:
//     halt_self()         the core halts on its own (a breakpoint): halted after a halt delay
//     set_state(h)        the core is halted (h = 1) or running (h = 0) from the next edge,
//                         with no handshake (a core out of its own reset); cancels any
//                         answer in progress
//   State and waits:
//     is_halted(), is_running(), state (RC_RUNNING, RC_HALTING, RC_HALTED, RC_RESUMING,
//     RC_STEPPING); wait_halted(), wait_running() (return at once when already so)
//   Counters and log:
//     n_halts, n_self_halts, n_resumes, n_steps (completed answers), n_step_slots (events
//     retired by steps); hs_q[$]: one rc_hs_t per answer (kind, times of request seen,
//     acknowledge, request released; cycles of the core clock at the same points);
//     t_halted / t_running: time of the last halted / running edge.
// Timing: the model samples the block's outputs at the falling edge of the core clock (the
// value the core takes at the next rising edge) and drives halted and running with
// nonblocking assignments right after the rising edge. A delay d means the acknowledge is
// high from the (d + 1)th rising edge after the request was first sampled. While halted the
// retire_bfm is held (hold = 1): it drives no slot from the edge at which halted rises until
// the edge at which running rises. A step sets hold_pass = 1 at that edge: the retire_bfm
// drives exactly one event in slot 0, and the core reports halted again step delay cycles
// after that slot's cycle. Halt, self halt and step complete once started (a request the
// block withdraws, in its reset, does not cancel an answer in progress).
// Checks: no retirement slot in a cycle with halted high; running and halted never both
// high (the pins are driven so); a step that finds no event within step_wait_max fails.
class rc_core_model #(
  int RW = 2  // retirement slots per cycle
);
  typedef enum int {
    RC_RUNNING,   // running, no answer in progress
    RC_HALTING,   // running, halted after the drawn delay
    RC_HALTED,    // halted, retirement held
    RC_RESUMING,  // halted, running after the drawn delay
    RC_STEPPING   // running for one event, then halted
  } rc_state_e;

  typedef enum int {
    HS_HALT,       // halt request answered
    HS_SELF_HALT,  // halt on the core's own (no request)
    HS_RESUME,     // resume request answered
    HS_STEP        // resume request with step answered (halted again after one event)
  } hs_kind_e;

  typedef struct {
    hs_kind_e kind;
    realtime  t_req;    // falling edge at which the request was first seen
    realtime  t_ack;    // rising edge at which the acknowledge rose
    realtime  t_rel;    // falling edge at which the request was first seen released
    longint   cyc_req;  // core cycle numbers at the same points
    longint   cyc_ack;
    longint   cyc_rel;
  } rc_hs_t;

  virtual rc_if    vif;
  retire_bfm #(RW) rt;
  int              core;
  string           name;

  // Knobs
  int unsigned halt_dly_min = 0;
  int unsigned halt_dly_max = 4;
  int unsigned resume_dly_min = 0;
  int unsigned resume_dly_max = 4;
  int unsigned step_dly_min = 0;
  int unsigned step_dly_max = 3;
  int unsigned step_wait_max = 2000;
  bit          stall = 0;

  // State
  rc_state_e   state = RC_RUNNING;
  int unsigned n_halts;
  int unsigned n_self_halts;
  int unsigned n_resumes;
  int unsigned n_steps;
  int unsigned n_step_slots;
  rc_hs_t      hs_q[$];
  realtime     t_halted;
  realtime     t_running;
  longint      cyc;  // rising edges of the core clock seen

  protected bit [31:0]   rng_state;
  protected int unsigned cnt;          // cycles left of the drawn delay
  protected bit          self_pend;    // halt_self() called, not yet taken
  protected bit          force_pend;   // set_state() called
  protected bit          force_halt;
  protected int unsigned step_wait;    // cycles the step has waited for its event
  protected bit          is_step;      // the resume being answered carries step
  protected bit          step_slot;    // the step's event was driven
  protected int          ack_hs;       // index in hs_q of the answer acknowledged next edge
  protected bit          nxt_halted;
  protected bit          nxt_running;
  protected int          open_hs;      // index in hs_q of the answer waiting for its release
  protected realtime     t_pos;        // time of the last rising edge

  function new(int core, virtual rc_if vif, retire_bfm#(RW) rt, int unsigned seed = 1);
    this.core = core;
    this.vif  = vif;
    this.rt   = rt;
    this.name = $sformatf("rc_core_model[%0d]", core);
    rng_state = (seed == 0) ? 32'h2545_f491 : seed;
    open_hs   = -1;
    ack_hs    = -1;
    nxt_halted  = 1'b0;
    nxt_running = 1'b1;
  endfunction

  // Drives the pins at once (time 0, before any edge): the core is running.
  function void init();
    vif.halted  = 1'b0;
    vif.running = 1'b1;
  endfunction

  protected function int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  protected function int unsigned draw(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + (rand32() % (hi - lo + 1));
  endfunction

  protected function void fail(string why);
    $display("TEST FAILED: %s: %s (time %0t)", name, why, $time);
    $fatal(1);
  endfunction

  function bit is_halted();
    return state == RC_HALTED || state == RC_RESUMING;
  endfunction

  function bit is_running();
    return !is_halted();
  endfunction

  function void halt_self();
    self_pend = 1'b1;
  endfunction

  function void set_state(bit h);
    force_pend = 1'b1;
    force_halt = h;
  endfunction

  task wait_halted();
    wait (state == RC_HALTED || state == RC_RESUMING);
  endtask

  task wait_running();
    wait (state == RC_RUNNING || state == RC_HALTING);
  endtask

  protected function void log_req(hs_kind_e kind);
    rc_hs_t h;
    h.kind    = kind;
    h.t_req   = $realtime;
    h.t_ack   = 0;
    h.t_rel   = 0;
    h.cyc_req = cyc;
    h.cyc_ack = -1;
    h.cyc_rel = -1;
    hs_q.push_back(h);
  endfunction

  // The acknowledge of the newest answer rises at the next edge.
  protected function void log_ack_next();
    ack_hs = hs_q.size() - 1;
    hs_q[ack_hs].cyc_ack = cyc + 1;
    if (hs_q[ack_hs].kind != HS_SELF_HALT) open_hs = ack_hs;
  endfunction

  // Decision at a falling edge for the next rising edge.
  protected function void decide(bit halt_req, bit resume_req, bit step);
    if (force_pend) begin
      force_pend = 1'b0;
      self_pend  = 1'b0;
      state      = force_halt ? RC_HALTED : RC_RUNNING;
      rt.hold    = force_halt;
      rt.hold_pass = 0;
      nxt_halted  = force_halt;
      nxt_running = !force_halt;
      return;
    end
    // A new request is taken in RUNNING (halt) or HALTED (resume) only.
    if (state == RC_RUNNING && (halt_req || self_pend)) begin
      log_req(halt_req ? HS_HALT : HS_SELF_HALT);
      self_pend = 1'b0;
      cnt   = draw(halt_dly_min, halt_dly_max);
      state = RC_HALTING;
    end else if (state == RC_HALTED && resume_req) begin
      log_req(step ? HS_STEP : HS_RESUME);
      cnt     = draw(resume_dly_min, resume_dly_max);
      state   = RC_RESUMING;
      is_step = step;
    end
    if (stall) return;
    case (state)
      RC_HALTING: begin
        if (cnt != 0) cnt--;
        else begin
          // The retire_bfm drives no slot from the next edge, where halted rises.
          rt.hold     = 1'b1;
          rt.hold_pass = 0;
          nxt_halted  = 1'b1;
          nxt_running = 1'b0;
          state       = RC_HALTED;
          log_ack_next();
          if (hs_q[ack_hs].kind == HS_SELF_HALT) n_self_halts++;
          else n_halts++;
        end
      end
      RC_RESUMING: begin
        if (cnt != 0) cnt--;
        else begin
          nxt_halted  = 1'b0;
          nxt_running = 1'b1;
          log_ack_next();
          if (is_step) begin
            // One event in slot 0 at the next edge, then halted again.
            rt.hold_pass = 1;
            step_slot = 1'b0;
            step_wait = 0;
            state     = RC_STEPPING;
          end else begin
            rt.hold   = 1'b0;
            state     = RC_RUNNING;
            n_resumes++;
          end
        end
      end
      RC_STEPPING: begin
        if (!step_slot) begin
          if (rt.hold_pass == 0) begin
            step_slot = 1'b1;
            n_step_slots++;
            cnt = draw(step_dly_min, step_dly_max);
          end else if (++step_wait > step_wait_max) begin
            fail($sformatf("step: no instruction retired within %0d cycles", step_wait_max));
          end
        end
        if (step_slot) begin
          if (cnt != 0) cnt--;
          else begin
            nxt_halted  = 1'b1;
            nxt_running = 1'b0;
            step_slot   = 1'b0;
            state       = RC_HALTED;
            n_steps++;
          end
        end
      end
      default: ;
    endcase
  endfunction

  // The release of the open answer's request.
  protected function void note_release(bit halt_req, bit resume_req);
    bit req;
    if (open_hs < 0) return;
    if (hs_q[open_hs].cyc_ack > cyc) return;
    req = (hs_q[open_hs].kind == HS_HALT) ? halt_req : resume_req;
    if (!req) begin
      hs_q[open_hs].t_rel   = $realtime;
      hs_q[open_hs].cyc_rel = cyc;
      open_hs = -1;
    end
  endfunction

  // The core: forever, sample at the falling edge, drive at the rising edge.
  task run();
    forever begin
      bit h;
      bit r;
      bit s;
      @(negedge vif.clk);
      h = (vif.halt_req === 1'b1);
      r = (vif.resume_req === 1'b1);
      s = (vif.step === 1'b1);
      if (vif.halted === 1'b1 && vif.retiring === 1'b1)
        fail("a retirement slot is valid while the core reports halted");
      note_release(h, r);
      decide(h, r, s);
      @(posedge vif.clk);
      t_pos = $realtime;
      cyc++;
      if (nxt_halted && vif.halted !== 1'b1) t_halted = t_pos;
      if (nxt_running && vif.running !== 1'b1) t_running = t_pos;
      if (ack_hs >= 0) begin
        hs_q[ack_hs].t_ack = t_pos;
        ack_hs = -1;
      end
      vif.halted  <= nxt_halted;
      vif.running <= nxt_running;
    end
  endtask
endclass
