// test_pmu_trig: the monitor's window-hit event reaching the trigger unit (doc/trig.rst,
// Events and Trigger). For each tap j, window w = j mod 3 of its monitor covers the
// addresses from 2^39 on (the other windows are enabled on ranges no transaction uses) and
// the trigger is armed on event EVT_MON0 + 4j + w. Phase 1 drives transactions below 2^28
// only; phase 2 random addresses with bit 39 random. After each phase TRIG_STATUS and
// TRIG_COUNT must show a trigger exactly when the model has counted a start in the window
// (armed and not triggered after phase 1, triggered on EVT after phase 2), and the
// monitor's snapshot must match the model.
class test_pmu_trig #(
  int RW = 2
) extends test_pmu_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task check_trig(int j, int unsigned w, int unsigned ntrig, string where);
    logic [31:0] st;
    logic [31:0] cnt;
    bit hit;
    hit = mdl[j].n_win_pulse[w] != 0;
    env.rd(A_TRIG_STATUS, st);
    env.rd(A_TRIG_COUNT, cnt);
    $display("tap %0d window %0d %s: %0d window hits, TRIG_STATUS %08h, TRIG_COUNT %0d", j, w,
             where, mdl[j].n_win_pulse[w], st, cnt);
    if (hit && !(st[1] && !st[0] && st[5]))
      env.fail($sformatf("tap %0d %s: a start in window %0d, TRIG_STATUS %08h", j, where, w, st));
    if (!hit && !(st[0] && !st[1]))
      env.fail($sformatf("tap %0d %s: no start in window %0d, TRIG_STATUS %08h", j, where, w, st));
    if (cnt != ntrig + hit)
      env.fail($sformatf("tap %0d %s: TRIG_COUNT %0d, expected %0d", j, where, cnt, ntrig + hit));
  endtask

  virtual task run();
    int unsigned ntrig;
    setup();
    ntrig = 0;
    for (int j = 0; j < env.num_taps; j++) begin
      int unsigned w = j % 3;
      profile_mixed(j, 8);
      env.agt[j].seq_pct = 0;
      env.agt[j].near_pct = 0;
      env.agt[j].addr_mask = 40'h00_0FFF_FFFF;
      for (int k = 0; k < 3; k++) begin
        mdl[j].win_base[k] = 40'h40_0000_0000 + 40'(k) * 40'h1_0000_0000;
        mdl[j].win_limit[k] = mdl[j].win_base[k] + 40'hFFFF;
      end
      mdl[j].win_base[w] = 40'h80_0000_0000;
      mdl[j].win_limit[w] = 40'hFF_FFFF_FFFF;
      mdl[j].win_en = 3'b111;
      program_mon(j);
      env.wait_sys(8);
      clear_agent(j);
      pmu_cmd(j, CMD_START);
      env.wr(A_TRIG_CTRL, 32'h0);
      env.wr(A_TRIG_CTRL, 32'h7 | ((EVT_MON0 + 4 * j + w) << 8));
      traffic(1 << j, 12);
      traffic_wait(1 << j);
      pmu_cmd(j, CMD_SNAP);
      if (mdl[j].n_win_pulse[w] != 0)
        env.fail($sformatf("tap %0d: a start below 2^28 in window %0d", j, w));
      check_trig(j, w, ntrig, "below 2^28");
      check_snap(j, "below 2^28");
      env.agt[j].addr_mask = 40'h80_0FFF_FFFF;
      traffic(1 << j, 12);
      traffic_wait(1 << j);
      pmu_cmd(j, CMD_STOP | CMD_SNAP);
      if (mdl[j].n_win_pulse[w] == 0) env.fail($sformatf("tap %0d: no start in window %0d", j, w));
      check_trig(j, w, ntrig, "random bit 39");
      check_snap(j, "random bit 39");
      ntrig++;
      env.wr(A_TRIG_CTRL, 32'h0);
      pmu_wr(j, O_CTRL, ctrl_word(j, 0));
    end
  endtask
endclass
