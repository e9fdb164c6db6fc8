// test_pmu_hooks: what the monitor tests need from the testbench module beyond the
// environment, as static fields that tb_pmu_hooks (in tb_dts) serves:
//   n_ovf[j]     cycles with tap j's counter-overflow pulse (the monitor's cnt_ovf_o, which
//                has no consumer at the top yet) seen at the system clock; ovf_at[j] the
//                cycle of each in tb_dts's count (ctl.sys_cycles: the cycle that starts at
//                that edge)
//   preload      a request to set one counter of tap 0's monitor while it is stopped (the
//                overflow test starts counters near their largest value instead of counting
//                2^32 events); served at the next falling edges, done when served is set
// Preload targets (tap 0): the counter named by preload_which.
class test_pmu_hooks;
  typedef enum int {
    PL_CYCLE,
    PL_RD_COUNT0,
    PL_WR_COUNT2,
    PL_RD_BYTES1,
    PL_WR_BYTES0
  } preload_e;

  static longint unsigned n_ovf[4];
  static longint          ovf_at[4][$];
  static bit              preload_req;
  static preload_e        preload_which;
  static longint unsigned preload_value;
  static bit              preload_served;
endclass
