// test_ctm_xtrig: every input class of the matrix to every output class (doc/ctm.rst, Event
// inputs, Channels and outputs), each with its channel's gate closed, then open. Inputs: a
// comparator hit (a core's retired pc, or a read address on tap 0 when the comparator's
// core must stay halted), the trigger (armed on that comparator's event), a core halting by
// itself (its core-halted input), tap 0's monitor counter overflow, a software pulse.
// Outputs: halt of a random set of cores, resume of a random set of halted cores, the
// trigger unit's cross-trigger input, the interrupt. Per combination: a random channel and
// comparator, every other channel unmapped, no groups, background retirement on every core;
// the outcome (cores halted and resumed, CTM_CH_STATUS, CTM_INT_STATUS, IRQ_STATUS[0],
// pulses into the trigger unit) predicted by the base's reference and checked after the
// block settles. A closed gate blocks the channel for every source, software pulses included.
// With one core, a core-halted input cannot resume another core: that combination is left
// out and reported. +SEVERAL routes the channel of the trigger-unit output to the interrupt
// as well (several output classes from one input) and ends with a round with no input.
class test_ctm_xtrig #(
  int RW = 2
) extends test_ctm_base #(RW);
  typedef enum int {
    IC_CMP,
    IC_TRIG,
    IC_HALT,
    IC_MON,
    IC_SW
  } in_class_e;

  typedef enum int {
    OC_HALT,
    OC_RESUME,
    OC_TRIG,
    OC_IRQ
  } out_class_e;

  int unsigned n_run;
  bit          several;  // +SEVERAL
  int unsigned n_skip;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // One trigger from comparator k's system slice (cmp_on_tap before).
  task trig_fire_tap(int k);
    twr(12'h000, 32'h0);
    twr(12'h000, 32'h1 | 32'h2 | 32'h4 | (32'(EVT_CMP0 + k) << 8));
    cmp_hit_tap(k);
  endtask

  task combo(in_class_e ic, out_class_e oc, bit open);
    int ch = $urandom_range(3);
    int k = $urandom_range(7);
    int sc = $urandom_range(env.num_cores - 1);
    bit use_tap;
    bit [3:0] targets = '0;
    bit [3:0] start = '0;
    bit [9:0] om = '0;
    stim_t s;
    exp_t e;
    string where;
    string src;
    where = $sformatf("%s to %s, channel %0d, gate %s", ic.name(), oc.name(), ch,
                      open ? "open" : "closed");
    // A comparator on a core's pc needs that core running.
    use_tap = (ic inside {IC_CMP, IC_TRIG}) && (oc == OC_RESUME || $urandom_range(3) == 0);
    case (oc)
      OC_HALT: begin
        targets = 4'($urandom_range(15, 1)) & cores();
        if (targets == 0) targets[sc] = 1'b1;
      end
      OC_RESUME: begin
        targets = 4'($urandom_range(15, 1)) & cores();
        if (ic == IC_HALT) targets[sc] = 1'b0;
        if (targets == 0) begin
          if (ic == IC_HALT && env.num_cores == 1) begin
            $display("%s: left out (one core)", where);
            n_skip++;
            return;
          end
          targets[(ic==IC_HALT)?(sc+1)%env.num_cores : sc] = 1'b1;
        end
      end
      default: ;
    endcase
    if (oc == OC_RESUME) start = targets;
    set_states(start, {where, ": start"});
    case (oc)
      OC_HALT: om = 10'(targets) << OUT_HALT0;
      OC_RESUME: om = 10'(targets) << OUT_RES0;
      OC_TRIG: om = 10'(1) << OUT_TRIG;
      default: om = 10'(1) << OUT_IRQ;
    endcase
    // +SEVERAL: the trigger-unit output with the interrupt on the same channel
    if (several && oc == OC_TRIG) om |= 10'(1) << OUT_IRQ;
    s = '{default: 0};
    case (ic)
      IC_CMP: s.evts = 32'(1) << (EVT_CMP0 + k);
      IC_TRIG: s.evts = (32'(1) << EVT_TRIG) | (32'(1) << (EVT_CMP0 + k));
      IC_HALT: s.self_halt = 4'(1 << sc);
      IC_MON: s.evts = 32'(1) << EVT_MON0;
      default: s.sw = 4'(1 << ch);
    endcase
    case (ic)
      IC_CMP: set_in(ch, 32'(1) << (EVT_CMP0 + k));
      IC_TRIG: set_in(ch, 32'(1) << EVT_TRIG);
      IC_HALT: set_in(ch, 32'(1) << (EVT_HALT0 + sc));
      IC_MON: set_in(ch, 32'(1) << EVT_MON0);
      default: set_in(ch, 32'h0);
    endcase
    set_out(ch, om);
    set_gate(open ? 4'hF : ~4'(1 << ch));
    if (ic inside {IC_CMP, IC_TRIG}) begin
      if (use_tap) cmp_on_tap(k);
      else cmp_on(k, sc);
      env.wait_sys(20);
    end
    e = predict(s);
    if (e.ambiguous) env.fail({where, ": timing-dependent outcome"});
    clear_status();
    mark();
    case (ic)
      IC_CMP: begin
        if (use_tap) cmp_hit_tap(k);
        else cmp_hit(k, sc);
      end
      IC_TRIG: begin
        if (use_tap) trig_fire_tap(k);
        else trig_fire(k, sc);
      end
      IC_HALT: env.rc[sc].halt_self();
      IC_MON: mon_ovf();
      default: sw_pulse(4'(1 << ch));
    endcase
    settle(where);
    if (ic inside {IC_CMP, IC_TRIG})
      src = use_tap ? " (tap comparator)" : $sformatf(" (comparator on core %0d)", sc);
    else if (ic == IC_HALT) src = $sformatf(" (core %0d)", sc);
    else src = "";
    $display("%s%s: halted %04b -> %04b, channels %01h", where, src, start, e.halted, e.fired);
    check_round(e, where, ic == IC_TRIG);
    if (ic inside {IC_CMP, IC_TRIG}) cmp_off(k);
    if (ic == IC_TRIG) twr(12'h000, 32'h0);
    n_run++;
  endtask

  virtual task body();
    for (int i = 0; i < env.num_cores; i++) begin
      env.rc[i].halt_dly_max = 5;
      env.rc[i].resume_dly_max = 5;
      env.rc[i].gap_max = 1;
    end
    several = $test$plusargs("SEVERAL");
    start_bg();
    clear_matrix();
    clear_status();
    for (int ic = 0; ic <= int'(IC_SW); ic++) begin
      for (int oc = 0; oc <= int'(OC_IRQ); oc++) begin
        combo(in_class_e'(ic), out_class_e'(oc), 0);
        combo(in_class_e'(ic), out_class_e'(oc), 1);
      end
    end
    if (several) begin
      // The input class "none": a round with no input, every channel open and routed to
      // the trigger unit and the interrupt; nothing may happen.
      stim_t s;
      exp_t e;
      clear_matrix();
      set_states(4'b0101 & cores(), "no input: start");
      for (int ch = 0; ch < 4; ch++) set_out(ch, (10'(1) << OUT_TRIG) | (10'(1) << OUT_IRQ));
      set_gate(4'hF);
      s = '{default: 0};
      e = predict(s);
      clear_status();
      mark();
      settle("no input");
      check_round(e, "no input");
    end
    $display("ctm_xtrig: %0d combinations run, %0d left out", n_run, n_skip);
  endtask
endclass
