// test wake: subsystem stop and wake of the follower through its Q-Channel (doc/ts_link.rst,
// Stop and wake). Locked, the follower's program stream ends, the SoC requests the subsystem
// quiesce (accepted), holds it for about 3,000 system cycles (frames keep coming) and exits.
// Then TSL_STATUS shows SEARCH with REASON 3 (WAKE) and no LOSS, ERR_STATUS's timestamp-lock
// bit and the error interrupt stay low, and the follower relocks within its next two good
// frames (TSL_GOOD read at the wake and at the lock). A frame cut by the stop may be bad; the
// model takes TSL_CRC_ERR and TSL_LOST as read after the relock. Done twice.
task automatic test_wake();
  logic [31:0] v;
  logic [31:0] g0;
  logic [31:0] g1;
  qch_ctrl_model::qres_e res;
  standard_start(48'h0000_0000_8000, 48'h0000_0000_0100);
  until_locked(2, "start");
  follow(2);
  for (int w = 0; w < 2; w++) begin
    int polls = 0;
    acc_on = 0;
    stop_program(DB);
    qm[DB].request(res);
    if (res != qch_ctrl_model::QRES_ACCEPT)
      fail($sformatf("follower subsystem quiesce: %s", res.name()));
    qm[DB].wait_cycles(3000 + 700 * w);
    qm[DB].exit(res);
    rd(DB, A_TSL_STATUS, v);
    rd(DB, A_TSL_GOOD, g0);
    $display("%0t wake %0d: TSL_STATUS %03h, TSL_GOOD %0d", $time, w, v, g0);
    if (v[1:0] != ST_SEARCH || v[STATUS_LOSS_BIT] || v[11:10] != REASON_WAKE)
      fail($sformatf("after wake: TSL_STATUS %08h, expected SEARCH, REASON 3, no LOSS", v));
    rd(DB, A_ERR_STATUS, v);
    if (v[ERR_TSL_BIT]) fail($sformatf("after wake: ERR_STATUS %08h", v));
    if (irq_error[DB] !== 1'b0) fail("after wake: error interrupt");
    start_trace(DB);
    do begin
      wait_fcycles(200);
      rd(DB, A_TSL_STATUS, v);
      polls++;
      if (polls > 6 * period / 200) fail("no relock within six periods of the wake");
    end while (v[1:0] != ST_LOCKED);
    rd(DB, A_TSL_GOOD, g1);
    $display("%0t wake %0d: locked, TSL_GOOD %0d", $time, w, g1);
    if (g1 - g0 > 2) fail($sformatf("relock after %0d good frames, the page states 2", g1 - g0));
    if (v[STATUS_LOSS_BIT]) fail("LOSS set by a wake");
    rd(DB, A_TSL_CRC_ERR, v);
    m_crc = v[15:0];
    rd(DB, A_TSL_LOST, v);
    m_lost = v[15:0];
    $display("%0t wake %0d: TSL_CRC_ERR %0d, TSL_LOST %0d after the relock", $time, w, m_crc,
             m_lost);
    m_state = ST_LOCKED;
    m_good = g1;
    m_good_known = 1;
    m_reason = REASON_WAKE;
    cov_event(tsl_coverage::EV_WAKE);
    // Next frame to check: the first whose reference edge arrives from now on.
    next_k = u_rx.arr_t.size();
    acc_on = 1;
    follow(3);
  end
endtask
