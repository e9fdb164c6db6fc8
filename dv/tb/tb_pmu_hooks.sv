// tb_pmu_hooks: serves the performance-monitor tests' hooks (test_pmu_hooks) in tb_dts.
// Each tap's counter-overflow pulse (the monitor's cnt_ovf_o, brought out of idl_dts by
// hierarchical connection: it has no consumer at the top) is counted at the falling edge and
// stamped with tb_dts's system-cycle count (a pulse registered at rising edge E is high in the
// cycle that starts at E). A preload request forces one counter of tap 0's monitor to the
// requested value for one cycle, from one falling edge to the next, while the monitor is
// stopped, so no increment races with it and the counter holds the value afterwards. The
// forced registers are reached by hierarchical name (tb_dts.dut....u_count): a test hook into
// the design's counter registers, used only by test_pmu_ovf.
`define PMU0_COUNT tb_dts.dut.u_sys_dom.g_tap[0].u_tap_dom.u_tap_trace.u_pmu.u_count

module tb_pmu_hooks #(
  parameter int unsigned NUM_TAPS = 4  // AXI taps
) (
  input logic                clk_i,         // system clock
  input longint              sys_cycles_i,  // tb_dts's system-cycle count
  input logic [NUM_TAPS-1:0] cnt_ovf_i      // each monitor's cnt_ovf_o
);
  for (genvar j = 0; j < NUM_TAPS; j++) begin : g_ovf
    always @(negedge clk_i) begin
      if (cnt_ovf_i[j] === 1'b1) begin
        test_pmu_hooks::n_ovf[j]++;
        test_pmu_hooks::ovf_at[j].push_back(sys_cycles_i);
      end
    end
  end

  // The preload forces registers of the RTL by name; the netlist (IDL_NETLIST) has none.
`ifndef IDL_NETLIST
  logic [47:0] preload_v;  // value forced by a preload request

  always @(negedge clk_i) begin
    if (test_pmu_hooks::preload_req && !test_pmu_hooks::preload_served) begin
      preload_v = 48'(test_pmu_hooks::preload_value);
      case (test_pmu_hooks::preload_which)
        test_pmu_hooks::PL_CYCLE:
        force `PMU0_COUNT.u_cycle.cnt_q = preload_v;
        test_pmu_hooks::PL_RD_COUNT0:
        force `PMU0_COUNT.g_win[0].u_rd_count.cnt_q = preload_v[31:0];
        test_pmu_hooks::PL_WR_COUNT2:
        force `PMU0_COUNT.g_win[2].u_wr_count.cnt_q = preload_v[31:0];
        test_pmu_hooks::PL_RD_BYTES1:
        force `PMU0_COUNT.g_win[1].u_rd_bytes.cnt_q = preload_v;
        default:
        force `PMU0_COUNT.g_win[0].u_wr_bytes.cnt_q = preload_v;
      endcase
      @(negedge clk_i);
      release `PMU0_COUNT.u_cycle.cnt_q;
      release `PMU0_COUNT.g_win[0].u_rd_count.cnt_q;
      release `PMU0_COUNT.g_win[2].u_wr_count.cnt_q;
      release `PMU0_COUNT.g_win[1].u_rd_bytes.cnt_q;
      release `PMU0_COUNT.g_win[0].u_wr_bytes.cnt_q;
      test_pmu_hooks::preload_req = 0;
      test_pmu_hooks::preload_served = 1;
    end
  end
`endif
endmodule

`undef PMU0_COUNT
