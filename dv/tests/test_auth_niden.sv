// test_auth_niden: the non-invasive debug enable at the top level (doc/auth.rst, Non-invasive
// debug disabled; doc/stream.rst, Prohibited intervals), auth_required_i = 0. Every core is
// traced (random streams, +N=<n> events per part, bubbles so that no OVERFLOW occurs) and the
// system source is enabled; the bus encoders stay off by their registers. The stream has
// +INTERVALS=<k> prohibited intervals (default 2): traced part, retirement idle, enable low,
// a part retired while it is low, idle, enable high, the next traced part. Checks, per source:
// * cores: exactly one PKT_PROHIBITED per interval, after the SYNC_END of the traced part,
//   then nothing until a SYNC_START; the decoded segments equal the traced parts pc by pc
//   (itrace_scoreboard.compare_parts: nothing retired while prohibited is traced);
// * taps (encoder off by its register) and the system source (on): exactly one PKT_PROHIBITED
//   per interval, no PKT_BUS, and, for the system source, a PKT_SYNC as the next packet after
//   each PKT_PROHIBITED;
// * every PKT_PROHIBITED has the 1-byte reason 0x01; that of a traced source a timestamp
//   known from its SYNC.
class test_auth_niden #(
  int RW = 2
) extends dts_test #(RW);
  localparam logic [16:0] A_SYS_CTRL = 17'h08000;
  virtual auth_soc_if aif;
  auth_cov            acov;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
    acov = new();
  endfunction

  function void connect_auth(virtual auth_soc_if v);
    aif = v;
  endfunction

  // One random part on every core; returns each core's retired pcs.
  task run_part(int unsigned n, int unsigned seed, ref longint unsigned part[4][$]);
    for (int c = 0; c < env.num_cores; c++) begin
      env.rt[c].gen_random(n, seed * 13 + c + 1);
      part[c].delete();
      foreach (env.rt[c].retired_pcs[i]) part[c].push_back(env.rt[c].retired_pcs[i]);
    end
    env.run_cores(all_cores());
  endtask

  task set_niden(bit v);
    aif.niden <= v;
    env.wait_sys(200);  // every domain's synchronizer, the encoders' disable flush, the gate
  endtask

  task run();
    longint unsigned parts[4][$][$];
    longint unsigned part[4][$];
    int unsigned     n;
    int unsigned     k;
    string           e;
    n = arg_int("N", 400);
    k = arg_int("INTERVALS", 2);
    for (int c = 0; c < env.num_cores; c++) begin
      env.rt[c].bubble_pct = 40;
      env.rt[c].fill_pct   = 50;
    end
    env.clear_expect();
    env.start_capture(0);
    env.enable_cores(all_cores());
    env.wr(A_SYS_CTRL, 32'h1);
    for (int iv = 0; iv <= k; iv++) begin
      run_part(n, 2 * iv + 1, part);
      for (int c = 0; c < env.num_cores; c++) parts[c].push_back(part[c]);
      if (iv == k) break;
      env.wait_sys(100);
      set_niden(0);
      acov.sample_gate(auth_cov::GATE_NI_TRACED);
      acov.sample_gate(auth_cov::GATE_NI_OFF);
      run_part(n, 2 * iv + 2, part);  // retired while prohibited: in no part
      env.wait_sys(100);
      set_niden(1);
    end
    env.wait_sys(100);
    env.disable_cores(all_cores());
    env.wr(A_SYS_CTRL, 32'h0);
    env.stop_capture();
    env.sdec.read_sink();
    e = env.sdec.decode(env.sdec.raw, 0);
    if (e != "") env.fail({"stream decoder: ", e});
    if (env.sdec.wrapped) env.fail("the sink wrapped: use a smaller +N");
    // Cores.
    for (int c = 0; c < env.num_cores; c++) begin
      e = env.idec[c].decode(env.sdec.pkts[c]);
      if (e != "") env.fail($sformatf("core %0d: itrace decoder: %s", c, e));
      if (env.idec[c].n_overflow != 0)
        env.fail($sformatf(
                 "core %0d: %0d OVERFLOW: the exact check needs none", c, env.idec[c].n_overflow));
      e = env.sb.compare_parts(env.idec[c], parts[c]);
      if (e != "") env.fail($sformatf("core %0d: %s", c, e));
      check_after(c, k, 1, "core");
      $display("auth_niden: core %0d: %0d parts, %0d pcs traced, %0d PKT_PROHIBITED", c,
               parts[c].size(), env.idec[c].pcs.size(), env.idec[c].n_prohibited);
    end
    for (int j = 0; j < env.num_taps; j++) check_after(4 + j, k, 0, "tap");
    check_after(8, k, 1, "system source");
    $display("auth_niden: %0d intervals, every source checked", k);
  endtask

  // Source s: k PKT_PROHIBITED with reason 0x01; with sync_after, the next packet after each
  // is a PKT_SYNC; a tap (encoder off) writes no PKT_BUS.
  function void check_after(int s, int unsigned k, bit sync_after, string what);
    int unsigned np;
    np = 0;
    foreach (env.sdec.pkts[s][i]) begin
      dts_pkt p;
      p = env.sdec.pkts[s][i];
      if (p.ptype == idl_pkg::PKT_BUS)
        env.fail($sformatf("%s %0d: PKT_BUS from an encoder that is off", what, s));
      if (p.ptype != idl_pkg::PKT_PROHIBITED) continue;
      np++;
      if (p.len != 1 || p.payload[0] != 8'h01)
        env.fail($sformatf("%s %0d: %s: not a 1-byte PROHIBITED with reason 1", what, s, p.sprint()
                 ));
      if (sync_after) begin
        // A traced source has had its SYNC: the packet's timestamp is known.
        if (!p.valid_ts) env.fail($sformatf("%s %0d: PROHIBITED before any SYNC", what, s));
        if (i + 1 >= env.sdec.pkts[s].size())
          env.fail($sformatf("%s %0d: nothing after PKT_PROHIBITED %0d", what, s, np));
        else if (env.sdec.pkts[s][i+1].ptype != idl_pkg::PKT_SYNC)
          env.fail($sformatf(
                   "%s %0d: %s after PKT_PROHIBITED, expected PKT_SYNC",
                   what,
                   s,
                   env.sdec.pkts[s][i+1].sprint()
                   ));
      end
    end
    if (np != k)
      env.fail($sformatf("%s %0d: %0d PKT_PROHIBITED for %0d prohibited intervals", what, s, np, k
               ));
  endfunction
endclass
