// test_ctm_cov: cover points of the cross-trigger and run-control tests, sampled by
// test_ctm_base for every checked round and by test_ctm_step for every step (written to each
// run's coverage file, --coverage-user):
// * round: input class of the stimulus x output class of its outcome; gate closed or open;
//   number of cores halted and resumed; halt-group shape (groups of two or more cores, cores
//   in no group);
// * step: STEP_RET x a core that stops by itself or treats step as a hint.
class test_ctm_cov;
  typedef enum int {
    IN_CMD_HALT,
    IN_CMD_RESUME,
    IN_SWPULSE,
    IN_SELF_HALT,
    IN_CMP,
    IN_TRIG,
    IN_MON,
    IN_NONE
  } in_e;

  typedef enum int {
    OUT_NONE,
    OUT_HALT,
    OUT_RESUME,
    OUT_TRIG,
    OUT_IRQ,
    OUT_SEVERAL
  } out_e;

  in_e         in_cls;
  out_e        out_cls;
  bit          gate_closed;
  int unsigned n_halt;
  int unsigned n_res;
  int unsigned n_big_grp;
  int unsigned n_alone;
  int unsigned step_ret;
  bit          step_hint;

  covergroup cg_round;
    // Explicit bins: Verilator gives an enum coverpoint automatic bins over the int range.
    cp_in: coverpoint in_cls {
      bins c[] = {[IN_CMD_HALT : IN_NONE]};
    }
    cp_out: coverpoint out_cls {bins c[] = {[OUT_NONE : OUT_SEVERAL]};}
    cp_gate: coverpoint gate_closed;
    cp_halt: coverpoint n_halt {bins n[] = {[0 : 4]};}
    cp_res: coverpoint n_res {bins n[] = {[0 : 4]};}
    cp_grp: coverpoint n_big_grp {bins n[] = {[0 : 2]};}
    cp_alone: coverpoint n_alone {bins n[] = {[0 : 4]};}
    x_in_out: cross cp_in, cp_out;
    x_in_gate: cross cp_in, cp_gate;
  endgroup

  covergroup cg_step;
    cp_ret: coverpoint step_ret {bins n[] = {[0 : 3]};}
    cp_hint: coverpoint step_hint;
    x_ret_hint: cross cp_ret, cp_hint;
  endgroup

  function new();
    cg_round = new();
    cg_step  = new();
  endfunction

  function void sample_round(in_e i, bit [3:0] halted, bit [3:0] resumed, bit [3:0] ext,
                             bit [3:0] irq, bit closed, int unsigned big_grp, int unsigned alone);
    int unsigned kinds = 0;
    in_cls = i;
    out_cls = OUT_NONE;
    if (halted != 0) begin
      out_cls = OUT_HALT;
      kinds++;
    end
    if (resumed != 0) begin
      out_cls = OUT_RESUME;
      kinds++;
    end
    if (ext != 0) begin
      out_cls = OUT_TRIG;
      kinds++;
    end
    if (irq != 0) begin
      out_cls = OUT_IRQ;
      kinds++;
    end
    if (kinds > 1) out_cls = OUT_SEVERAL;
    gate_closed = closed;
    n_halt = $countones(halted);
    n_res = $countones(resumed);
    n_big_grp = big_grp;
    n_alone = alone;
    cg_round.sample();
  endfunction

  function void sample_step(int unsigned ret, bit hint);
    step_ret  = ret;
    step_hint = hint;
    cg_step.sample();
  endfunction
endclass
