// test_ctm_hooks: what the cross-trigger tests need from the testbench module beyond the
// environment, as static fields that tb_ctm_hooks (in tb_dts) serves:
//   n_ext[ch]   system cycles with the trigger unit's cross-trigger input ext_trig_i[ch]
//               high (the matrix's ext_trig_o, one-cycle pulses: one per channel event
//               routed to the trigger unit), counted at the falling edge of the system clock
class test_ctm_hooks;
  static longint unsigned n_ext[4];
endclass
