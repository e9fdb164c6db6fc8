// test_ctm_stepkeep: RC_STATUS.STEP_RET kept across a plain resume and a plain halt
// (doc/ctm.rst, Run control of one core: "for a step the step flag sets and the retired count
// clears"; Status: "step_ret changes only while the step flag is set"; RC_STATUS [7:6]
// "instructions retired by the last step", stable while STEP_OPEN is 0). On every core, in
// turn, with no background retirement, a sequence of steps from HALTED by RC_CMD_i.STEP
// (test_ctm_stepret's one_step: a halt by RC_CMD_i.HALT, the step, its checks, then a plain
// RC_CMD_i.RESUME), each followed by:
// * the core running after the plain resume: RC_STATUS exactly RUNNING with STEP_RET of the
//   last step (0x002 | ret << 6; 0x042 after a step that retired one instruction);
// * a plain RC_CMD_i.HALT: the core halted, RC_STATUS exactly HALTED with the same STEP_RET;
// * a plain RC_CMD_i.RESUME again: RUNNING with the same STEP_RET.
// The steps retire 1 (a self-stopping core), 0 (a hint-only core with nothing to retire,
// ended by RC_CMD_i.HALT), 1 (a hint-only core), and with RETIRE_WIDTH 2 also 2 (two slots in
// one cycle), then 1 again: every value is kept until the next step and replaced by it.
class test_ctm_stepkeep #(
  int RW = 2
) extends test_ctm_stepret #(RW);
  int unsigned n_checked;  // RC_STATUS reads checked with STEP_RET kept

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // RC_STATUS of core c, settled, against exactly the pins' state st0 (0x001 halted, 0x002
  // running) with STEP_RET ret and every other bit clear.
  task expect_status(int c, logic [11:0] st0, int unsigned ret, string where);
    logic [31:0] st;
    logic [11:0] want;
    want = st0 | (12'(ret) << ST_STEP_RET);
    crd(rc_ofs(c, O_RC_STATUS), st);
    $display("%s: RC_STATUS %03h", where, st[11:0]);
    if (st[11:0] != want)
      env.fail($sformatf(
               "%s: RC_STATUS %03h, expected %03h (STEP_RET %0d of the last step)",
               where,
               st[11:0],
               want,
               ret
               ));
    n_checked++;
  endtask

  // One step of case (want, hint, width), then the plain resume, halt and resume.
  task step_and_keep(int c, int unsigned want, bit hint, int unsigned width, string what);
    string where;
    where = $sformatf("core %0d: step %s", c, what);
    one_step(c, want, hint, width, where);
    // one_step ends with a plain RC_CMD_i.RESUME (set_states), settled: the core runs.
    if (env.rc[c].is_halted()) env.fail({where, ": core still halted after the resume"});
    expect_status(c, 12'h002, want, {where, ", then a plain resume"});
    set_states(4'(1 << c), {where, ": plain halt"});
    expect_status(c, 12'h001, want, {where, ", then a plain halt"});
    set_states(4'h0, {where, ": plain resume"});
    expect_status(c, 12'h002, want, {where, ", then a plain resume again"});
  endtask

  virtual task body();
    clear_matrix();
    clear_status();
    for (int c = 0; c < env.num_cores; c++) begin
      step_and_keep(c, 1, 0, 1, "retiring one (self-stopping core)");
      step_and_keep(c, 0, 1, 1, "retiring none (hint, halted by RC_CMD)");
      step_and_keep(c, 1, 1, 1, "retiring one (hint)");
      if (RW > 1) step_and_keep(c, 2, 0, 2, "retiring two (two slots in one cycle)");
      step_and_keep(c, 1, 0, 1, "retiring one again");
    end
    $display("ctm_stepkeep: %0d RC_STATUS reads after plain resumes and halts, STEP_RET kept",
             n_checked);
  endtask
endclass
