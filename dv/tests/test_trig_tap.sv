// test_trig_tap: the tap comparators (address of AR and AW, data of R and W) on every tap.
// Per tap j, one capture of the system source: comparators 0..3 equal a random value on
// channel 0..3 of tap j, comparators 4..7 the same values on tap j + 1 (on a tap index at
// NUM_TAPS, which selects nothing, with one tap). Handshakes with the value, with a value one
// bit off, after a stall of valid without ready, ready without valid showing the value, the
// value on another channel, and the value left on the lines after the handshake; CMP_HITS
// of every comparator against sys_model. Then per channel the trigger armed on its
// comparator, a handshake that misses and one that hits: TRIG_STATUS, TRIG_COUNT and the
// system packets (arm SEQ, TRIGGER with its timestamp) against the model, and the sink's
// trigger record against the first TRIGGER packet.
class test_trig_tap #(
  int RW = 2
) extends test_trig_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  function bit [63:0] rand_val(int ch);
    bit [63:0] v;
    v = {$urandom, $urandom};
    if (ch < 2) v[63:idl_pkg::AXI_ADDR_W] = '0;
    return v;
  endfunction

  task run_tap(int j);
    bit [63:0] v[4];
    int unsigned dwords;
    int jn;
    trig_tap_drv::ch_e ch;
    jn = (env.num_taps > 1) ? (j + 1) % env.num_taps : env.num_taps;
    start_sys_capture(0);
    for (int c = 0; c < 4; c++) begin
      v[c] = rand_val(c);
      set_cmp_eq(c, c + 1, j, v[c]);
      set_cmp_eq(c + 4, c + 1, jn, v[c]);
    end
    for (int c = 0; c < 4; c++) begin
      ch = trig_tap_drv::ch_e'(c);
      drv[j].hs(ch, v[c]);
      drv[j].gap(20);
      drv[j].hs(ch, v[c] ^ 64'(1 << $urandom_range(0, (c < 2) ? 39 : 63)));
      drv[j].gap(20);
      drv[j].hs(ch, v[c], $urandom_range(1, 5));
      drv[j].gap(20);
      drv[j].ready_only(ch, v[c], 3);
      drv[j].gap(20);
      drv[j].hs(trig_tap_drv::ch_e'((c + 1) % 4), v[c], 0, 1, v[c]);
      drv[j].gap(20);
      drv[j].hs(ch, ~v[c], 0, 1, v[c]);
      drv[j].gap(20);
      if (jn < env.num_taps) begin
        drv[jn].hs(ch, v[c]);
        drv[jn].gap(20);
      end
    end
    env.wait_sys(20);
    feed(1);
    check_regs($sformatf("tap %0d, unarmed", j));
    for (int c = 0; c < 4; c++) begin
      ch = trig_tap_drv::ch_e'(c);
      set_trig(1, idl_sys_model_pkg::EVT_CMP0 + c, 0, 3, 1);
      drv[j].gap(20);
      drv[j].hs(ch, v[c] + 1);
      drv[j].gap(20);
      drv[j].hs(ch, v[c], $urandom_range(0, 2));
      drv[j].gap(20);
      feed(1);
      if (mdl.trig_grp < 0 || !mdl.triggered)
        env.fail($sformatf("tap %0d channel %0d: the model saw no trigger", j, c));
      check_regs($sformatf("tap %0d, channel %0d armed", j, c));
    end
    stop_sys_capture();
    read_stream();
    check_sys_pkts($sformatf("tap %0d", j));
    check_trig_pos(16, dwords);
    $display("tap %0d: TRIGGER packet %0d words after SINK_TRIG_PTR", j, dwords);
    for (int c = 0; c < 8; c++) begin
      idl_sys_model_pkg::cmp_cfg_t off;
      off = mdl.cmp[c];
      off.en = 0;
      mdl.write_cmp(c, off);
      twr(cmp_ofs(c, 0), mdl.cmp_ctrl_word(c));
    end
  endtask

  virtual task run();
    for (int j = 0; j < env.num_taps; j++) run_tap(j);
    print_figures();
  endtask
endclass
