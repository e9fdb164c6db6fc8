// test_auth_hooks: what the authentication saturation and lock-out timing tests need from the
// testbench module beyond the environment, as static fields that tb_auth_hooks (in tb_dts)
// serves:
//   cyc          number of the current system cycle (counted at each rising edge of the
//                system clock from time 0)
//   apb_*        the last APB transfer seen complete on the pins: the cycle in which PREADY
//                was high (apb_rdy_c), its address and direction, and the cycle of its setup
//                phase (apb_setup_c); apb_n counts transfers
//   preload      a request to set the unit's failure counts (F and the total) and AUTH_DENIED
//                to given values, so that the saturations are reached without 65535 attempts:
//                a bench deposit into the counter registers, served at the next falling edge
//                for one cycle while the unit is idle; done when preload_served is set
class test_auth_hooks;
  static longint      cyc;
  static longint      apb_rdy_c;
  static longint      apb_setup_c;
  static logic [16:0] apb_addr;
  static bit          apb_we;
  static int unsigned apb_n;
  static bit          preload_req;
  static bit          preload_served;
  static bit [15:0]   preload_fails;
  static bit [15:0]   preload_total;
  static bit [15:0]   preload_denied;
endclass
