// test_pmu_ovf: saturating and wrapping counters on tap 0. The monitor is stopped while
// counters are set near their largest value through the testbench hook (test_pmu_hooks:
// 2^32 events would take too long); the model starts from the same values. Pass 0 (SAT):
// RD_COUNT[0], WR_COUNT[2], RD_BYTES[1], WR_BYTES[0] a few increments below their largest
// value, traffic in every window; pass 1 (wrap): the same and CYCLE; pass 2 (SAT): CYCLE
// alone, a few running cycles past its largest value. Each pass: STOP with SNAPSHOT against
// the model (counts and PMU_SNAP_OVF), the live PMU_OVF, PMU_STATUS[2], and the cycles of
// the cnt_ovf pulses (one two cycles after each evt cycle with an increment past a largest
// value); then CLEAR must clear every flag.
class test_pmu_ovf #(
  int RW = 2
) extends test_pmu_base #(RW);
  localparam longint unsigned MAX32 = 64'hFFFF_FFFF;
  localparam longint unsigned MAX48 = 64'hFFFF_FFFF_FFFF;
  localparam int unsigned PULSE_LAT = 2;  // cnt_ovf_o two cycles after the event

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task preload(test_pmu_hooks::preload_e which, longint unsigned v);
    test_pmu_hooks::preload_which = which;
    test_pmu_hooks::preload_value = v;
    test_pmu_hooks::preload_served = 0;
    test_pmu_hooks::preload_req = 1;
    wait (test_pmu_hooks::preload_served);
    case (which)
      test_pmu_hooks::PL_CYCLE: mdl[0].live.cycle = v;
      test_pmu_hooks::PL_RD_COUNT0: mdl[0].live.rd_count[0] = v;
      test_pmu_hooks::PL_WR_COUNT2: mdl[0].live.wr_count[2] = v;
      test_pmu_hooks::PL_RD_BYTES1: mdl[0].live.rd_bytes[1] = v;
      default: mdl[0].live.wr_bytes[0] = v;
    endcase
  endtask

  virtual task run();
    logic [31:0] v;
    longint sys_ofs;
    setup();
    // agt[0].cycle - ctl.sys_cycles, both settled at a falling edge
    @(negedge env.ctl.sys_clk);
    sys_ofs = env.agt[0].cycle - env.ctl.sys_cycles;
    profile_mixed(0, 8);
    for (int w = 0; w < 3; w++) begin
      mdl[0].win_base[w] = 40'h0;
      mdl[0].win_limit[w] = 40'hFF_FFFF_FFFF;
    end
    mdl[0].win_en = 3'b111;
    for (int pass = 0; pass < 3; pass++) begin
      longint unsigned pulses0;
      mdl[0].sat = (pass != 1);
      program_mon(0);
      env.wait_sys(8);
      pmu_cmd(0, CMD_CLEAR);
      clear_agent(0);
      if (pass < 2) begin
        preload(test_pmu_hooks::PL_RD_COUNT0, MAX32 - 2);
        preload(test_pmu_hooks::PL_WR_COUNT2, MAX32 - 1);
        preload(test_pmu_hooks::PL_RD_BYTES1, MAX48 - 40);
        preload(test_pmu_hooks::PL_WR_BYTES0, MAX48 - 100);
      end
      if (pass > 0) preload(test_pmu_hooks::PL_CYCLE, MAX48 - ((pass == 1) ? 60 : 300));
      pulses0 = test_pmu_hooks::n_ovf[0];
      test_pmu_hooks::ovf_at[0].delete();
      mdl[0].ovf_cyc.delete();
      pmu_cmd(0, CMD_START);
      if (pass < 2) begin
        traffic(1, 30);
        traffic_wait(1);
      end else begin
        env.wait_sys(320);
      end
      pmu_cmd(0, CMD_STOP | CMD_SNAP);
      env.wait_sys(4);
      check_snap(0, $sformatf("overflow pass %0d", pass));
      pmu_rd(0, O_OVF, v);
      if (v[16:0] != mdl[0].live.ovf)
        env.fail($sformatf("pass %0d: PMU_OVF %05h, expected %05h", pass, v, mdl[0].live.ovf));
      if (mdl[0].live.ovf == 0) env.fail($sformatf("pass %0d: nothing overflowed", pass));
      check_status(0, 1, $sformatf("overflow pass %0d", pass));
      $display("pass %0d (%s): PMU_OVF %05h, %0d cnt_ovf pulses, %0d expected", pass,
               mdl[0].sat ? "saturating" : "wrapping", v, test_pmu_hooks::n_ovf[0] - pulses0,
               mdl[0].n_ovf_pulses());
      begin
        longint e[$];
        string s;
        foreach (mdl[0].ovf_cyc[k]) e.push_back(k + PULSE_LAT - sys_ofs);
        s = "";
        if (e.size() != test_pmu_hooks::ovf_at[0].size()) s = "counts differ";
        else foreach (e[i]) if (e[i] != test_pmu_hooks::ovf_at[0][i]) s = "cycles differ";
        if (s != "") begin
          $display("cnt_ovf pulses at %p", test_pmu_hooks::ovf_at[0]);
          $display("expected at       %p", e);
          env.fail($sformatf("pass %0d: cnt_ovf pulses against the model: %s", pass, s));
        end
      end
      pmu_cmd(0, CMD_CLEAR | CMD_SNAP);
      pmu_rd(0, O_OVF, v);
      if (v != 0) env.fail($sformatf("pass %0d: PMU_OVF %08h after CLEAR", pass, v));
      check_status(0, 1, "after CLEAR");
    end
  endtask
endclass
