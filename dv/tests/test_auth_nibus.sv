// test_auth_nibus: bus trace encoders enabled, with traffic running through prohibited
// intervals (doc/auth.rst, Non-invasive debug disabled: Encoders; doc/stream.rst, Prohibited
// intervals), auth_required_i = 0. Every tap's encoder is on (BMODE_FT on even taps, BMODE_BT
// on odd ones) and its agent drives +N transactions of the light profile; meanwhile the pin
// goes low +INTERVALS times for +LOW system cycles (default 500) after +ON cycles high
// (default 400), so that transactions start, run and end inside each interval and some are
// open across each edge.
// Checks per tap, from the page:
// * exactly one PKT_PROHIBITED per interval, reason 0x01;
// * the packet before it is the SYNC that ends the traced part, with mode BMODE_OFF, and
//   the packet after it a SYNC with the encoder's mode;
// * no PKT_BUS between a PKT_PROHIBITED and the next SYNC, and no PKT_BUS whose timestamp
//   lies after a PKT_PROHIBITED's and before the SYNC that follows it (nothing observed in
//   the interval is traced);
// * bus packets in every traced part (the parts around the intervals are traced), and the
//   agent drove address handshakes inside every interval (the test's own precondition);
// * the bus decoder accepts the stream (it drops the open transactions at each
//   PKT_PROHIBITED and ignores the source until its SYNC).
// Not checked here: the traced parts transaction by transaction (bus_scoreboard does not model
// a prohibited interval).
class test_auth_nibus #(
  int RW = 2
) extends test_bus_base #(RW);
  virtual auth_soc_if aif;
  auth_cov            acov;
  longint             lo_at[$];  // tap 0 agent cycle of each fall and rise of the pin
  longint             hi_at[$];

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
    acov = new();
  endfunction

  function void connect_auth(virtual auth_soc_if v);
    aif = v;
  endfunction

  function int unsigned mode_of(int j);
    return (j % 2 == 0) ? int'(idl_pkg::BMODE_FT) : int'(idl_pkg::BMODE_BT);
  endfunction

  task run();
    int unsigned modes[4];
    int unsigned n;
    int unsigned k;
    int unsigned on_c;
    int unsigned low_c;
    string       e;
    read_cfg();
    n = arg_int("N", 40);
    k = arg_int("INTERVALS", 2);
    on_c = arg_int("ON", 400);
    low_c = arg_int("LOW", 500);
    for (int j = 0; j < env.num_taps; j++) begin
      profile(j, "light");
      modes[j] = mode_of(j);
    end
    env.clear_expect();
    env.start_capture(0);
    bus_enable(all_taps(), modes, 0);
    env.wait_sys(16);
    traffic(all_taps(), n);
    for (int iv = 0; iv < int'(k); iv++) begin
      env.wait_sys(on_c);
      aif.niden <= 1'b0;
      lo_at.push_back(env.agt[0].cycle);
      env.wait_sys(low_c);
      aif.niden <= 1'b1;
      hi_at.push_back(env.agt[0].cycle);
    end
    acov.sample_gate(auth_cov::GATE_NI_BUS_TRAFFIC);
    traffic_wait(all_taps());
    env.wait_sys(100);
    env.stop_capture();
    env.sdec.read_sink();
    e = env.sdec.decode(env.sdec.raw, 0);
    if (e != "") env.fail({"stream decoder: ", e});
    if (env.sdec.wrapped) env.fail("the sink wrapped: use a smaller +N");
    for (int j = 0; j < env.num_taps; j++) check_tap(j, k);
    $display("auth_nibus: %0d taps, %0d intervals with traffic, nothing of them traced",
             env.num_taps, k);
  endtask

  function void check_tap(int j, int unsigned k);
    bus_decoder  d;
    string       e;
    int unsigned np;
    int unsigned nb[$];  // PKT_BUS per traced part
    int unsigned in_iv;
    dts_pkt      q[$];
    q = env.sdec.pkts[4+j];
    d = env.bdec[j];
    e = d.decode(q);
    if (e != "") env.fail($sformatf("tap %0d: bus decoder: %s", j, e));
    // Address handshakes inside each interval (20 cycles after the pin fell, before it rose).
    for (int iv = 0; iv < int'(k); iv++) begin
      in_iv = 0;
      foreach (env.agt[j].recs[r])
      if (env.agt[j].recs[r].cyc_addr > lo_at[iv] + 20 && env.agt[j].recs[r].cyc_addr < hi_at[iv])
        in_iv++;
      if (in_iv == 0)
        env.fail($sformatf("tap %0d: no transaction started in interval %0d: nothing tested", j, iv
                 ));
    end
    np = 0;
    nb.push_back(0);
    foreach (q[i]) begin
      if (q[i].ptype == idl_pkg::PKT_BUS) nb[np]++;
      if (q[i].ptype != idl_pkg::PKT_PROHIBITED) continue;
      np++;
      nb.push_back(0);
      if (q[i].len != 1 || q[i].payload[0] != 8'h01)
        env.fail($sformatf("tap %0d: %s: not a 1-byte PROHIBITED with reason 1", j, q[i].sprint()));
      if (i == 0 || q[i-1].ptype != idl_pkg::PKT_SYNC || q[i-1].len != 1 ||
          q[i-1].payload[0][2:0] != 3'(idl_pkg::BMODE_OFF))
        env.fail($sformatf(
                 "tap %0d: PKT_PROHIBITED %0d not after a SYNC with mode BMODE_OFF (%s)",
                 j,
                 np,
                 (i == 0) ? "first packet" : q[i-1].sprint()
                 ));
      if (i + 1 >= q.size() || q[i+1].ptype != idl_pkg::PKT_SYNC || q[i+1].len != 1 ||
          q[i+1].payload[0][2:0] != 3'(mode_of(
          j
        )))
        env.fail($sformatf(
                 "tap %0d: PKT_PROHIBITED %0d not followed by a SYNC with mode %0d (%s)",
                 j,
                 np,
                 mode_of(
                   j
                 ),
                 (i + 1 >= q.size()) ? "none" : q[i+1].sprint()
                 ));
      else
        for (int b = 0; b < q.size(); b++)
        if (q[b].ptype == idl_pkg::PKT_BUS && q[b].valid_ts && q[b].ts > q[i].ts &&
            q[b].ts < q[i+1].ts)
          env.fail($sformatf(
                   "tap %0d: %s has a timestamp inside prohibited interval %0d (%0d to %0d)",
                   j,
                   q[b].sprint(),
                   np,
                   q[i].ts,
                   q[i+1].ts
                   ));
    end
    if (np != k) env.fail($sformatf("tap %0d: %0d PKT_PROHIBITED for %0d intervals", j, np, k));
    foreach (nb[p])
    if (nb[p] == 0) env.fail($sformatf("tap %0d: no bus packet in traced part %0d", j, p));
    $display("auth_nibus: tap %0d: %0d packets, %0d PKT_PROHIBITED, bus packets per part %p", j,
             q.size(), np, nb);
  endfunction
endclass
