// test_tport_pattern: the pattern generator (doc/tport.rst, Pattern generator), checked bit by
// bit on every beat from the pins: each PAT_SEL (walking one, walking zero, AA/55, FF/00) at
// each width of the list +LWS (default every width up to TP_MAX_W), counted (+COUNT cycles,
// default 97: 2 COUNT beats with both control pins 1, then every pin 0 and PAT_DONE) and
// continuous (+CONT_CYC cycles checked, then EN cleared: pins 0). Pins at or above the
// width stay 0 (tport_capture). While the port runs a pattern, a TP_CTRL write with another
// PAT_SEL, WIDTH and PAT_CONT and a TP_PAT_COUNT write are refused (the fields keep their
// value, the pattern continues unchanged); after EN 0 and TP_ON 0 they are taken, WIDTH above
// log2(TP_MAX_W) stored as log2(TP_MAX_W) and a sync period below 64 as 64. +PWR_CG=0 clears
// PWR_CTRL.SRC_CG_EN first (the port's idle clock gate stays open).
class test_tport_pattern #(
  int RW = 2
) extends tport_test #(RW);
  function new(dts_env#(RW) env, string name, tport_capture tpc, int unsigned tp_max_w);
    super.new(env, name, tpc, tp_max_w);
  endfunction

  // Expected pin vector of beat k (active pins only).
  function logic [15:0] pat_beat(int unsigned sel, int unsigned k);
    logic [15:0] v;
    v = 0;
    for (int j = 0; j < int'(w); j++) begin
      case (sel)
        0: v[j] = (j == int'(k % w));
        1: v[j] = (j != int'(k % w));
        2: v[j] = (j % 2) ^ (k % 2);
        default: v[j] = (k % 2 == 0);
      endcase
    end
    return v;
  endfunction

  // Checks the capture: no beat before the first cycle with the control pins 1 except 0
  // pins, then n cycles (n = 0: up to the end of the port's enable) of the pattern, then 0.
  function void check_pattern(int unsigned sel, int unsigned n, bit counted);
    int first;
    int unsigned k;
    if ($test$plusargs("TPDUMP"))
      foreach (tpc.rise[c])
      $display(
        "cycle %0d: en %0d ctl %b rise %h fall %h",
        c,
        tpc.en[c],
        tpc.ctl[c],
        tpc.rise[c],
        tpc.fall[c]
      );
    first = -1;
    foreach (tpc.rise[c]) begin
      if (tpc.ctl[c] != 0) begin
        first = c;
        break;
      end
      if (tpc.rise[c] != 0 || tpc.fall[c] != 0)
        tp_fail($sformatf(
                "cycle %0d: data pins %h %h before the pattern", c, tpc.rise[c], tpc.fall[c]));
    end
    if (first < 0) begin
      int unsigned ne;
      ne = 0;
      foreach (tpc.en[c]) ne += tpc.en[c];
      tp_fail($sformatf(
              "no cycle with the control pins 1 in %0d captured cycles (%0d with %s",
              tpc.rise.size(),
              ne,
              "clk_en high)"
              ));
    end
    k = 0;
    for (int c = first; c < tpc.rise.size(); c++) begin
      bit in_pat;
      in_pat = counted ? (c < first + int'(n)) : tpc.en[c];
      if (in_pat) begin
        if (!tpc.en[c]) tp_fail($sformatf("cycle %0d: clk_en low inside the pattern", c));
        if (tpc.ctl[c] != 2'b11)
          tp_fail(
            $sformatf(
            "cycle %0d (pattern cycle %0d): control pins %b, expected 11", c, c - first, tpc.ctl[c]
            ));
        if (tpc.rise[c] != pat_beat(sel, k))
          tp_fail($sformatf(
                  "pattern %0d w %0d beat %0d: pins %h, expected %h",
                  sel,
                  w,
                  k,
                  tpc.rise[c],
                  pat_beat(
                    sel, k
                  )
                  ));
        if (tpc.fall[c] != pat_beat(sel, k + 1))
          tp_fail($sformatf(
                  "pattern %0d w %0d beat %0d: pins %h, expected %h",
                  sel,
                  w,
                  k + 1,
                  tpc.fall[c],
                  pat_beat(
                    sel, k + 1
                  )
                  ));
        k += 2;
      end else if (tpc.rise[c] != 0 || tpc.fall[c] != 0 || tpc.ctl[c] != 0) begin
        tp_fail($sformatf(
                "cycle %0d, %0d beats after the pattern start: pins %h %h ctl %b",
                c,
                k,
                tpc.rise[c],
                tpc.fall[c],
                tpc.ctl[c]
                ));
      end
    end
    if (counted && k != 2 * n)
      tp_fail($sformatf("counted pattern: %0d beats captured, expected %0d", k, 2 * n));
    if (!counted && k < 2 * n)
      tp_fail($sformatf("continuous pattern: %0d beats captured, at least %0d expected", k, 2 * n));
  endfunction

  task run_one(int unsigned l, int unsigned sel, bit cont, int unsigned count);
    logic [31:0] st;
    logic [31:0] v;
    tp_off();
    lw = l;
    w = 1 << l;
    ctl = 0;
    tpc.w = w;
    env.wr(A_TP_PAT_COUNT, count);
    ctrl = (32'(cont) << C_PAT_CONT) | (32'(sel) << C_PAT_SEL) | (1 << C_PAT_EN) |
        (32'(l) << C_WIDTH) | 1;
    tpc.start();
    env.wr(A_TP_CTRL, ctrl);
    if (!cont) begin
      wait_status(S_PAT_DONE, 1, st);
      wait_tp(16);
      tpc.stop();
      check_pattern(sel, count, 1);
    end else begin
      wait_status(S_TP_ON, 1, st);
      wait_tp(count);
      // Refused while the port runs: another pattern, width and mode, another count.
      env.wr(A_TP_CTRL, ctrl ^ ((32'h3 << C_PAT_SEL) | (1 << C_PAT_CONT) | (32'h1 << C_WIDTH)));
      env.wr(A_TP_PAT_COUNT, count + 5);
      env.rd(A_TP_CTRL, v);
      if (v[11:2] != ctrl[11:2])
        tp_fail(
          $sformatf(
          "TP_CTRL %08h after a write while the port runs, expected fields %03h", v, ctrl[11:2]));
      env.rd(A_TP_PAT_COUNT, v);
      if (v != count) tp_fail($sformatf("TP_PAT_COUNT %0d written while the port runs", v));
      wait_tp(count);
      env.wr(A_TP_CTRL, 0);
      wait_status(S_TP_ON, 0, st);
      wait_tp(16);
      tpc.stop();
      check_pattern(sel, 2 * count, 0);
      env.rd(A_TP_STATUS, st);
      if (st[S_PAT_DONE])
        tp_fail($sformatf("TP_STATUS %08h: PAT_DONE in a continuous pattern", st));
    end
    if (tpc.n_errors != 0) tp_fail(tpc.first_error);
    tcov.sample_pat(sel, cont);
    tcov.sample_cfg(l, 0, tp_filt);
    $display("%s: pattern %0d %s at w %0d: %0d cycles checked", name, sel,
             cont ? "continuous" : "counted", w, tpc.rise.size());
  endtask

  virtual task run();
    string items[$];
    int unsigned count;
    logic [31:0] v;
    check_config();
    // +PWR_CG=0: PWR_CTRL.SRC_CG_EN cleared (the port's idle gate held open).
    if (arg_int("PWR_CG", 1) == 0) env.wr(17'h07000, 32'h3);
    tp_filt = 9'h1FF;
    count = arg_int("COUNT", 97);
    split(arg_str("LWS", ""), items);
    if (items.size() == 0)
      for (int l = 0; l <= int'(max_lw); l++) items.push_back($sformatf("%0d", l));
    foreach (items[i])
      for (int sel = 0; sel < 4; sel++) begin
        run_one(items[i].atoi(), sel, 0, count);
        run_one(items[i].atoi(), sel, 1, arg_int("CONT_CYC", 64));
      end
    // After the port is off, the configuration write is taken.
    tp_off();
    env.wr(A_TP_PAT_COUNT, 123);
    env.rd(A_TP_PAT_COUNT, v);
    if (v != 123) tp_fail($sformatf("TP_PAT_COUNT %0d after a write with the port off", v));
    // WIDTH above log2(TP_MAX_W) is stored as log2(TP_MAX_W); a period below 64 as 64.
    env.wr(A_TP_CTRL, 32'h7 << C_WIDTH);
    env.rd(A_TP_CTRL, v);
    if (v[6:4] != max_lw)
      tp_fail($sformatf("TP_CTRL %08h after WIDTH 7, expected WIDTH %0d", v, max_lw));
    env.wr(A_TP_SYNC_PERIOD, 10);
    env.rd(A_TP_SYNC_PERIOD, v);
    if (v != 64) tp_fail($sformatf("TP_SYNC_PERIOD %0d after a write of 10, expected 64", v));
    env.wr(A_TP_SYNC_PERIOD, 8192);
    env.wr(A_TP_CTRL, 0);
  endtask
endclass
