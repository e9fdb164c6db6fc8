// test_auth_niovf: the non-invasive debug enable falling while a bus encoder's overflow is
// open (doc/auth.rst, Non-invasive debug disabled: Encoders; doc/stream.rst, Prohibited
// intervals; doc/timestamp.rst: successive samples in one domain never decrease),
// auth_required_i = 0. Tap 0's encoder runs BMODE_FC with data capture under the busy profile
// (no idle time, 8 in flight per direction) and its funnel input has weight 1 (FUN_WEIGHT of
// input NUM_CORES; the other bus inputs keep 4), so that its encoder overflows again and
// again; the other taps run BMODE_FT with data capture under the light profile, and the
// system source is on. The memory sink captures the run (a 4 MiB ring that does not wrap;
// the on-chip sink captures too, circular, and is not read). Meanwhile auth_niden_i falls
// +INTERVALS times (default 4) at a random time between system clock edges, after 150 to
// +ON_MAX system cycles (default 600) high, and stays low 40 to 150 system cycles (returning
// between edges too).
// Checks per bus source, from the pages:
// * the stream decoder accepts the stream (every source's timestamps never decrease, OVERFLOW
//   and SYNC included), and here explicitly: no packet of a bus source stamped below the
//   packet before it;
// * exactly one PKT_PROHIBITED per interval, 1 byte, reason 0x01; the packet before it the
//   SYNC with mode BMODE_OFF that ends the traced part, stamped no later than it (it comes
//   after every packet of events before the fall, OVERFLOW and the disable's SYNC included);
//   the packet after it a SYNC with the encoder's mode (nothing counted for the interval, so
//   no OVERFLOW there), stamped no earlier; no PKT_BUS between them or with a timestamp
//   inside the interval;
// * the bus decoder accepts each stream (open transactions dropped at each PKT_PROHIBITED);
//   bus packets in every traced part; on tap 0 address handshakes in every interval
//   (precondition);
// * the system source: one PKT_PROHIBITED per interval, each followed by a PKT_SYNC.
// Precondition of the run: tap 0 overflowed, and at least one fall came while its overflow
// was open (an OVERFLOW between the traced part's last PKT_BUS and the PKT_PROHIBITED).
// Not checked: the traced parts transaction by transaction (bus_scoreboard does not model a
// prohibited interval).
class test_auth_niovf #(
  int RW = 2
) extends test_bus_base #(RW);
  localparam logic [16:0] A_SYS_CTRL = 17'h08000;
  localparam logic [16:0] A_FUN_WEIGHT0 = 17'h02020;
  localparam logic [39:0] RING_BASE = 40'h80_0000_0000;
  localparam int unsigned RING_SIZE = 1 << 22;
  virtual auth_soc_if aif;
  longint             lo_at[$];  // tap 0 agent cycle of each fall and rise of the pin
  longint             hi_at[$];
  int unsigned        n_in_ovf;  // intervals whose fall came with tap 0's overflow open

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  function void connect_auth(virtual auth_soc_if v);
    aif = v;
  endfunction

  function int unsigned mode_of(int j);
    return (j == 0) ? int'(idl_pkg::BMODE_FC) : int'(idl_pkg::BMODE_FT);
  endfunction

  // Sets the pin to v at a random point between two system clock edges.
  task pin_between_edges(bit v);
    @(posedge env.ctl.sys_clk);
    #($urandom_range(2400, 100));
    aif.niden = v;
  endtask

  task run();
    int unsigned modes[4];
    int unsigned k;
    int unsigned on_max;
    int unsigned fk;
    logic [16:0] wa;
    logic [31:0] wv;
    logic [31:0] st;
    logic [31:0] wp;
    byte unsigned raw[$];
    string e;
    read_cfg();
    k = arg_int("INTERVALS", 4);
    on_max = arg_int("ON_MAX", 600);
    // Tap 0's funnel input at weight 1.
    fk = env.num_cores;
    wa = A_FUN_WEIGHT0 + 17'(4 * (fk / 4));
    env.rd(wa, wv);
    wv[8*(fk%4)+:8] = 8'd1;
    env.wr(wa, wv);
    for (int j = 0; j < env.num_taps; j++) begin
      profile(j, (j == 0) ? "busy" : "light");
      modes[j] = mode_of(j);
    end
    env.clear_expect();
    env.wr(env.A_FUN_CTRL, 0);
    env.mem.clear();
    env.mem.clear_mem();
    env.msink_start(RING_BASE, RING_SIZE, 0, 0, 32'hFFFF_FFFF, st);
    if (st[11:9] != 0 || !st[0]) env.fail($sformatf("MSINK_STATUS %08h after the start", st));
    env.start_capture(0);
    env.wr(A_SYS_CTRL, 1);
    bus_enable(all_taps(), modes, 1);
    env.wait_sys(16);
    traffic(all_taps(), 1000000);
    for (int iv = 0; iv < int'(k); iv++) begin
      env.wait_sys($urandom_range(on_max, 150));
      pin_between_edges(1'b0);
      lo_at.push_back(env.agt[0].cycle);
      $display("auth_niovf: auth_niden_i falls at %0t (system cycle %0d)", $time,
               env.ctl.sys_cycles);
      env.wait_sys($urandom_range(150, 40) - 1);
      pin_between_edges(1'b1);
      hi_at.push_back(env.agt[0].cycle);
      $display("auth_niovf: auth_niden_i rises at %0t (system cycle %0d)", $time,
               env.ctl.sys_cycles);
    end
    env.wait_sys($urandom_range(on_max, 150));
    for (int j = 0; j < env.num_taps; j++) env.agt[j].drain();
    for (int j = 0; j < env.num_taps; j++) env.agt[j].idle();
    env.wait_sys(100);
    env.stop_both_sinks();
    env.rd(env.A_MSINK_STATUS, st);
    env.rd(env.A_MSINK_WPTR, wp);
    if (st[1]) env.fail($sformatf("MSINK_STATUS %08h: the ring wrapped", st));
    env.mem.get_bytes(RING_BASE, wp, raw);
    e = env.sdec.decode(raw, 0);
    if (e != "") env.fail({"stream decoder: ", e});
    for (int j = 0; j < env.num_taps; j++) check_tap(j, k);
    check_sys(k);
    if (env.bdec[0].n_overflow == 0) env.fail("tap 0 never overflowed: nothing tested");
    if (n_in_ovf == 0)
      env.fail("no fall of the enable came while tap 0's overflow was open: nothing tested");
    $display("auth_niovf: %0d bytes, %0d intervals, %0d of them fell in tap 0's overflow",
             raw.size(), k, n_in_ovf);
  endtask

  function void check_tap(int j, int unsigned k);
    bus_decoder  d;
    string       e;
    string       who;
    int unsigned np;
    int unsigned nb[$];  // PKT_BUS per traced part
    int unsigned in_iv;
    int          last_bus;
    bit          ovf_since;
    dts_pkt      q[$];
    who = $sformatf("tap %0d", j);
    q = env.sdec.pkts[4+j];
    if (q.size() == 0) env.fail({who, ": no packet in the memory sink"});
    d = env.bdec[j];
    d.dcap = 1;
    e = d.decode(q);
    if (e != "") env.fail({who, ": bus decoder: ", e});
    for (int i = 1; i < q.size(); i++)
    if (q[i].valid_ts && q[i-1].valid_ts && q[i].ts < q[i-1].ts)
      env.fail($sformatf(
               "%s: %s stamped below the packet before it, %s", who, q[i].sprint(), q[i-1].sprint()
               ));
    // Tap 0's busy traffic starts transactions in every interval; the light traffic of the
    // other taps may leave a short interval without one.
    for (int iv = 0; iv < int'(k) && j == 0; iv++) begin
      in_iv = 0;
      foreach (env.agt[j].recs[r])
      if (env.agt[j].recs[r].cyc_addr > lo_at[iv] + 20 && env.agt[j].recs[r].cyc_addr < hi_at[iv])
        in_iv++;
      if (in_iv == 0)
        env.fail($sformatf("%s: no transaction started in interval %0d: nothing tested", who, iv));
    end
    np = 0;
    nb.push_back(0);
    ovf_since = 0;
    foreach (q[i]) begin
      if (q[i].ptype == idl_pkg::PKT_BUS) begin
        nb[np]++;
        ovf_since = 0;
      end
      if (q[i].ptype == idl_pkg::PKT_OVERFLOW) ovf_since = 1;
      if (q[i].ptype != idl_pkg::PKT_PROHIBITED) continue;
      np++;
      nb.push_back(0);
      if (j == 0 && ovf_since) n_in_ovf++;
      $display("%s: PKT_PROHIBITED %0d at ts %0d, %s; before it %s", who, np, q[i].ts,
               ovf_since ? "the fall in an overflow" : "no overflow open",
               (i == 0) ? "nothing" : q[i-1].sprint());
      ovf_since = 0;
      if (q[i].len != 1 || q[i].payload[0] != 8'h01)
        env.fail($sformatf("%s: %s: not a 1-byte PROHIBITED with reason 1", who, q[i].sprint()));
      if (!q[i].valid_ts) env.fail($sformatf("%s: PKT_PROHIBITED %0d: timestamp unknown", who, np));
      if (i == 0 || q[i-1].ptype != idl_pkg::PKT_SYNC || q[i-1].len != 1 ||
          q[i-1].payload[0][2:0] != 3'(idl_pkg::BMODE_OFF))
        env.fail($sformatf(
                 "%s: PKT_PROHIBITED %0d not after a SYNC with mode BMODE_OFF (%s)",
                 who,
                 np,
                 (i == 0) ? "first packet" : q[i-1].sprint()
                 ));
      for (int b = 0; b < i; b++)
      if (q[b].valid_ts && q[b].ts > q[i].ts)
        env.fail($sformatf(
                 "%s: %s comes before PKT_PROHIBITED %0d %s but is stamped later",
                 who,
                 q[b].sprint(),
                 np,
                 q[i].sprint()
                 ));
      if (i + 1 >= q.size() || q[i+1].ptype != idl_pkg::PKT_SYNC || q[i+1].len != 1 ||
          q[i+1].payload[0][2:0] != 3'(mode_of(
          j
        )))
        env.fail($sformatf(
                 "%s: PKT_PROHIBITED %0d not followed by a SYNC with mode %0d (%s)",
                 who,
                 np,
                 mode_of(
                   j
                 ),
                 (i + 1 >= q.size()) ? "none" : q[i+1].sprint()
                 ));
      else begin
        if (q[i+1].ts < q[i].ts)
          env.fail($sformatf(
                   "%s: the SYNC after PKT_PROHIBITED %0d is stamped below it (%0d < %0d)",
                   who,
                   np,
                   q[i+1].ts,
                   q[i].ts
                   ));
        for (int b = 0; b < q.size(); b++)
        if (q[b].ptype == idl_pkg::PKT_BUS && q[b].valid_ts && q[b].ts > q[i].ts &&
            q[b].ts < q[i+1].ts)
          env.fail($sformatf(
                   "%s: %s has a timestamp inside prohibited interval %0d (%0d to %0d)",
                   who,
                   q[b].sprint(),
                   np,
                   q[i].ts,
                   q[i+1].ts
                   ));
      end
    end
    if (np != k) env.fail($sformatf("%s: %0d PKT_PROHIBITED for %0d intervals", who, np, k));
    foreach (nb[p])
    if (nb[p] == 0) env.fail($sformatf("%s: no bus packet in traced part %0d", who, p));
    $display("auth_niovf: %s: %0d packets, %0d OVERFLOW, %0d PKT_PROHIBITED, bus packets %p", who,
             q.size(), d.n_overflow, np, nb);
  endfunction

  // The system source: one PKT_PROHIBITED per interval, each followed by a PKT_SYNC.
  function void check_sys(int unsigned k);
    dts_pkt      q[$];
    int unsigned np;
    q = env.sdec.pkts[8];
    np = 0;
    foreach (q[i]) begin
      if (q[i].ptype != idl_pkg::PKT_PROHIBITED) continue;
      np++;
      if (i + 1 >= q.size() || q[i+1].ptype != idl_pkg::PKT_SYNC)
        env.fail($sformatf("system source: PKT_PROHIBITED %0d not followed by a PKT_SYNC", np));
    end
    if (np != k) env.fail($sformatf("system source: %0d PKT_PROHIBITED for %0d intervals", np, k));
  endfunction
endclass
