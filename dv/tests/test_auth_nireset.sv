// test_auth_nireset: the non-invasive debug enable held low from before reset (doc/auth.rst,
// Synchronization of the enables: "a pin held low from reset gives the same sequence as a pin
// that falls"), auth_required_i = 0. The pin is low before the first reset (tb_dts), every
// core's encoder and the system source are enabled with it low and a part is retired on every
// core (not traced); then the pin rises and a second part is retired (traced).
// Checks, per source, in the capture (started before the encoders are enabled):
// * cores: exactly one PKT_PROHIBITED, reason 1, before any SYNC of the core (the fall came
//   two cycles after reset, with nothing traced), then a SYNC_START; the decoded pcs equal the
//   second part exactly (nothing retired while the pin was low is traced);
// * taps (off by their registers) and the system source (on): exactly one PKT_PROHIBITED,
//   reason 1; no PKT_BUS; the system source's packet after it is a PKT_SYNC;
// * AUTH_STATUS.NIDEN reads 0 while the pin is low and 1 after it rose.
class test_auth_nireset #(
  int RW = 2
) extends test_auth_niden #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // Source s: one PKT_PROHIBITED with reason 1 and no PKT_SYNC before it; with sync_after,
  // the next packet is a PKT_SYNC.
  function void check_first(int s, bit sync_after, string what);
    int unsigned np;
    bit          synced;
    np = 0;
    synced = 0;
    foreach (env.sdec.pkts[s][i]) begin
      dts_pkt p;
      p = env.sdec.pkts[s][i];
      if (p.ptype == idl_pkg::PKT_BUS)
        env.fail($sformatf("%s %0d: PKT_BUS from an encoder that is off", what, s));
      if (p.ptype == idl_pkg::PKT_SYNC) synced = 1;
      if (p.ptype != idl_pkg::PKT_PROHIBITED) continue;
      np++;
      if (synced)
        env.fail($sformatf("%s %0d: PKT_PROHIBITED after a SYNC: not the one of the reset", what, s
                 ));
      if (p.len != 1 || p.payload[0] != 8'h01)
        env.fail($sformatf("%s %0d: %s: not a 1-byte PROHIBITED with reason 1", what, s, p.sprint()
                 ));
      if (sync_after && (i + 1 >= env.sdec.pkts[s].size() ||
                         env.sdec.pkts[s][i+1].ptype != idl_pkg::PKT_SYNC))
        env.fail($sformatf("%s %0d: no PKT_SYNC right after the PKT_PROHIBITED", what, s));
    end
    if (np != 1) env.fail($sformatf("%s %0d: %0d PKT_PROHIBITED, expected 1", what, s, np));
  endfunction

  task run();
    longint unsigned parts[4][$][$];
    longint unsigned part[4][$];
    int unsigned     n;
    string           e;
    logic [31:0]     d;
    n = arg_int("N", 300);
    for (int c = 0; c < env.num_cores; c++) begin
      env.rt[c].bubble_pct = 40;
      env.rt[c].fill_pct   = 50;
    end
    env.rd(17'h0B000, d);
    if (d[4] !== 1'b0) env.fail($sformatf("AUTH_STATUS %08h: NIDEN not 0 with the pin low", d));
    acov.sample_gate(auth_cov::GATE_NI_RESET);
    env.clear_expect();
    env.start_capture(0);
    env.enable_cores(all_cores());
    env.wr(A_SYS_CTRL, 32'h1);
    run_part(n, 1, part);  // retired with the pin low: in no part
    env.wait_sys(100);
    aif.niden <= 1'b1;
    env.wait_sys(200);
    env.rd(17'h0B000, d);
    if (d[4] !== 1'b1) env.fail($sformatf("AUTH_STATUS %08h: NIDEN not 1 after the pin rose", d));
    run_part(n, 2, part);
    for (int c = 0; c < env.num_cores; c++) parts[c].push_back(part[c]);
    env.wait_sys(100);
    env.disable_cores(all_cores());
    env.wr(A_SYS_CTRL, 32'h0);
    env.stop_capture();
    env.sdec.read_sink();
    e = env.sdec.decode(env.sdec.raw, 0);
    if (e != "") env.fail({"stream decoder: ", e});
    if (env.sdec.wrapped) env.fail("the sink wrapped: use a smaller +N");
    for (int c = 0; c < env.num_cores; c++) begin
      e = env.idec[c].decode(env.sdec.pkts[c]);
      if (e != "") env.fail($sformatf("core %0d: itrace decoder: %s", c, e));
      if (env.idec[c].n_overflow != 0)
        env.fail($sformatf(
                 "core %0d: %0d OVERFLOW: the exact check needs none", c, env.idec[c].n_overflow));
      // One segment, after the PKT_PROHIBITED: the second part, pc by pc.
      if (env.idec[c].seg_start.size() != 1)
        env.fail($sformatf(
                 "core %0d: %0d segments decoded, expected 1", c, env.idec[c].seg_start.size()));
      if (env.idec[c].pcs.size() != parts[c][0].size())
        env.fail($sformatf(
                 "core %0d: %0d pcs decoded, the traced part has %0d",
                 c,
                 env.idec[c].pcs.size(),
                 parts[c][0].size()
                 ));
      foreach (parts[c][0][i])
      if (env.idec[c].pcs[i] != parts[c][0][i])
        env.fail($sformatf(
                 "core %0d: pc %0d is %016h, driven %016h", c, i, env.idec[c].pcs[i], parts[c][0][i]
                 ));
      check_first(c, 1, "core");
      $display("auth_nireset: core %0d: %0d pcs traced, %0d PKT_PROHIBITED", c,
               env.idec[c].pcs.size(), env.idec[c].n_prohibited);
    end
    for (int j = 0; j < env.num_taps; j++) check_first(4 + j, 0, "tap");
    check_first(8, 1, "system source");
    $display("auth_nireset: the enable low from reset, every source checked");
  endtask
endclass
