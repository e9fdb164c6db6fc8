// test_trig_rearm: the trigger fires once per arm (doc/trig.rst, Trigger). Comparator 0 on
// a read address and comparator 1 on a write address of tap 0; the sequencer goes 0 -> 1 on
// comparator 1; a counter counts comparator 0. Hits after the trigger change neither the
// counter nor the state and fire nothing; an arm while in state 1 reports SEQ with the arm
// flag and previous state 1 and returns to state 0; clearing EN disarms; setting EN without
// ARM does not arm; ARM while armed re-arms. After every step the registers against
// sys_model; at the end the system packets, and the sink's trigger record against the first
// TRIGGER packet (the sink keeps the first trigger after it is enabled).
class test_trig_rearm #(
  int RW = 2
) extends test_trig_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  task hs(trig_tap_drv::ch_e ch, bit [63:0] v, string where);
    drv[0].hs(ch, v);
    drv[0].gap(30);
    feed(1);
    check_regs(where);
  endtask

  virtual task run();
    bit [63:0] x;
    bit [63:0] y;
    int unsigned dw;
    x = 64'({$urandom} & 32'hFFFF_FFF8);
    y = x + 64'h100;
    start_sys_capture(0);
    set_cmp_eq(0, idl_sys_model_pkg::CSRC_AR, 0, x);
    set_cmp_eq(1, idl_sys_model_pkg::CSRC_AW, 0, y);
    set_cnt(0, idl_sys_model_pkg::EVT_CMP0, 1, 0, 5);
    set_seq(0, 1, idl_sys_model_pkg::EVT_CMP0 + 1, 1);
    set_trig(1, idl_sys_model_pkg::EVT_CMP0, 0, 3, 1);
    hs(trig_tap_drv::CH_AR, x, "first trigger");
    if (mdl.trig_count != 1) env.fail("model: no first trigger");
    hs(trig_tap_drv::CH_AR, x, "hit after the trigger");
    hs(trig_tap_drv::CH_AW, y, "sequencer event after the trigger");
    arm();
    hs(trig_tap_drv::CH_AW, y, "state 1");
    if (mdl.state != 1) env.fail("model: not in state 1");
    arm();
    check_regs("re-armed in state 1");
    hs(trig_tap_drv::CH_AR, x, "second trigger");
    arm();
    disarm();
    hs(trig_tap_drv::CH_AR, x, "disarmed");
    set_trig(1, idl_sys_model_pkg::EVT_CMP0, 0, 3, 0);
    hs(trig_tap_drv::CH_AR, x, "enabled without ARM");
    arm();
    arm();
    check_regs("armed twice");
    hs(trig_tap_drv::CH_AR, x, "third trigger");
    if (mdl.trig_count != 3) env.fail($sformatf("model: %0d triggers, 3 meant", mdl.trig_count));
    stop_sys_capture();
    read_stream();
    check_sys_pkts("re-arm");
    check_trig_pos(16, dw);
    print_figures();
  endtask
endclass
