// pmu_tests.svh: the tb_dts tests of the performance monitors (frame 24 + j), included in
// tb_dts. make_test_pmu returns the test named by +TEST, or null when the name is not one of
// them. The hooks of test_pmu_hooks are served here: each tap's cnt_ovf pulses are counted
// and stamped with the agents' cycle numbers, and a preload request sets one counter of tap 0's monitor (forced
// for one cycle at the falling edges while the monitor is stopped, so that no increment
// races with it; the counter then holds the value).
function automatic dts_test#(RW) make_test_pmu(string name);
  test_pmu_count #(RW) t_count;
  test_pmu_hist #(RW) t_hist;
  test_pmu_peak #(RW) t_peak;
  test_pmu_ovf #(RW) t_ovf;
  test_pmu_trig #(RW) t_trig;
  test_pmu_reset #(RW) t_reset;
  case (name)
    "pmu_count": begin
      t_count = new(env, name);
      return t_count;
    end
    "pmu_hist": begin
      t_hist = new(env, name);
      return t_hist;
    end
    "pmu_peak": begin
      t_peak = new(env, name);
      return t_peak;
    end
    "pmu_ovf": begin
      t_ovf = new(env, name);
      return t_ovf;
    end
    "pmu_trig": begin
      t_trig = new(env, name);
      return t_trig;
    end
    "pmu_reset": begin
      t_reset = new(env, name);
      return t_reset;
    end
    default: return null;
  endcase
endfunction

// Sampled at the falling edge: a pulse registered at rising edge E is high in the cycle that
// starts at E, numbered E by the agents (their count of E is done by then).
for (genvar j = 0; j < NT; j++) begin : g_pmu_ovf
  always @(negedge sys_clk)
    if (dut.g_tap[j].u_tap_trace.mon_cnt_ovf_o === 1'b1 && env != null) begin
      test_pmu_hooks::n_ovf[j]++;
      test_pmu_hooks::ovf_at[j].push_back(env.agt[j].cycle);
    end
end

logic [47:0] pmu_preload_v;  // value forced by a preload request
always @(negedge sys_clk) begin
  if (test_pmu_hooks::preload_req && !test_pmu_hooks::preload_served) begin
    pmu_preload_v = 48'(test_pmu_hooks::preload_value);
    case (test_pmu_hooks::preload_which)
      test_pmu_hooks::PL_CYCLE: force dut.g_tap[0].u_tap_trace.u_pmu.u_count.u_cycle.cnt_q =
          pmu_preload_v;
      test_pmu_hooks::PL_RD_COUNT0:
      force dut.g_tap[0].u_tap_trace.u_pmu.u_count.g_win[0].u_rd_count.cnt_q =
          pmu_preload_v[31:0];
      test_pmu_hooks::PL_WR_COUNT2:
      force dut.g_tap[0].u_tap_trace.u_pmu.u_count.g_win[2].u_wr_count.cnt_q =
          pmu_preload_v[31:0];
      test_pmu_hooks::PL_RD_BYTES1:
      force dut.g_tap[0].u_tap_trace.u_pmu.u_count.g_win[1].u_rd_bytes.cnt_q = pmu_preload_v;
      default: force dut.g_tap[0].u_tap_trace.u_pmu.u_count.g_win[0].u_wr_bytes.cnt_q =
          pmu_preload_v;
    endcase
    @(negedge sys_clk);
    release dut.g_tap[0].u_tap_trace.u_pmu.u_count.u_cycle.cnt_q;
    release dut.g_tap[0].u_tap_trace.u_pmu.u_count.g_win[0].u_rd_count.cnt_q;
    release dut.g_tap[0].u_tap_trace.u_pmu.u_count.g_win[2].u_wr_count.cnt_q;
    release dut.g_tap[0].u_tap_trace.u_pmu.u_count.g_win[1].u_rd_bytes.cnt_q;
    release dut.g_tap[0].u_tap_trace.u_pmu.u_count.g_win[0].u_wr_bytes.cnt_q;
    test_pmu_hooks::preload_req = 0;
    test_pmu_hooks::preload_served = 1;
  end
end
