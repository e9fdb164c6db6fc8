// test lwake: subsystem stop and wake of the leader die through its Q-Channel (doc/ts_link.rst,
// Stop and wake; doc/pwr.rst, Subsystem quiesce). Locked, the leader's program stream ends and
// the SoC requests the leader subsystem's quiesce at a chosen point of the frame period, so
// that the stop decision falls once between frames and once inside a frame (the delay from
// the request to the decision is learnt from the first stop). While stopped (about 2,400
// system cycles, past two missing-frame limits) the leader's count and link outputs hold and
// no frame is sent (tsl_frame_mon); the follower takes a cut frame as bad (TSL_CRC_ERR), counts
// missing frames and, after LOST_MAX of them, loses the lock: SEARCH, LOSS, REASON 1,
// TSL_LOST 2, ERR_STATUS's timestamp-lock bit, the error interrupt. After the exit the leader
// restarts its period from the wake: its next reference edge is P + 6 cycles after the exit
// edge (tsl_frame_mon, exactly, from Microarchitecture, Restart and Leader timing). The
// follower kept counting, so it is ahead by the stopped time: it pauses and relocks by good
// frame 1 + ceil(ahead / (TSL_PERIOD - 576)) (Lock), frames checked after. The frames that
// arrived between the last check and the stop are not checked (TSL_GOOD's comparison restarts).
task automatic test_lwake();
  longint pp = longint'((period < PERIOD_MIN) ? PERIOD_MIN : period);
  longint gain = pp - CHECK_CYCLES;
  longint lat_est = 0;
  bit cut;
  bit seen_cut = 0;
  bit seen_gap = 0;
  logic [31:0] v;
  standard_start(48'h0000_0000_9000, 48'h0000_0000_0200);
  until_locked(2, "start");
  follow(2);
  for (int w = 0; w < 2; w++) begin
    longint ahead;
    longint stopped;
    longint pos;
    acc_on = 0;
    stop_program(DA);
    // The first stop aims between frames (900 cycles after a reference edge, the frame ends
    // at 572), the second at the kind the first did not give (250: inside a frame).
    pos = (w == 0 || seen_cut) ? 900 : 250;
    lwake_stop(pp, pos, lat_est, cut);
    // The follower's frames since the stop decision are the wake's (next_k from now on).
    next_k = u_rx.arr_t.size();
    m_good_known = 0;
    stopped = u_fmon.exit_cyc - u_fmon.stop_cyc;
    ahead = sdiff48(count_b, lcount);
    $display("%0t lwake %0d: leader stopped %0d cycles, %0d after a reference edge (%s); \
follower ahead by %0d", $time,
             w, stopped, u_fmon.stop_pos, cut ? "frame cut" : "between frames", ahead);
    if (cut) seen_cut = 1;
    else seen_gap = 1;
    cov_event(cut ? tsl_coverage::EV_LSTOP_CUT : tsl_coverage::EV_LSTOP_GAP);
    cov_event(tsl_coverage::EV_LEADER_WAKE);
    if (cut)
      cov.cg_frame.sample(0, tsl_coverage::BAD_CUT, tsl_coverage::CORR_NA, {ST_LOCKED, ST_LOCKED},
                          tsl_coverage::ppm_sign(ppm_i), 1'b0);
    // Only the follower's count ran while the leader's held.
    if (ahead < stopped - 4 || ahead > stopped + 4)
      fail($sformatf("follower ahead by %0d after the leader stopped %0d cycles", ahead, stopped));
    // The model: a cut frame is bad; LOST_MAX missing frames (the cut one among them) lose
    // the lock.
    if (cut) begin
      m_crc++;
      cov_event(tsl_coverage::EV_CRC_ERR);
    end
    m_lost += m_lost_max;
    for (int i = 0; i < int'(m_lost_max); i++) cov_event(tsl_coverage::EV_LOST);
    model_loss(REASON_MISSING);
    rd(DB, A_TSL_STATUS, v);
    $display("%0t lwake %0d: follower TSL_STATUS %03h", $time, w, v);
    if (v[1:0] != ST_SEARCH || v[STATUS_LOCKED_BIT] || !v[STATUS_LOSS_BIT] ||
        v[11:10] != REASON_MISSING)
      fail($sformatf("leader stopped: TSL_STATUS %08h, expected SEARCH, LOSS, REASON 1", v));
    rd(DB, A_TSL_CRC_ERR, v);
    if (v[15:0] != 16'(m_crc))
      fail($sformatf("leader stopped: TSL_CRC_ERR %0d, model %0d", v, m_crc));
    rd(DB, A_TSL_LOST, v);
    if (v[15:0] != 16'(m_lost))
      fail($sformatf("leader stopped: TSL_LOST %0d, model %0d", v, m_lost));
    rd(DB, A_ERR_STATUS, v);
    if (!v[ERR_TSL_BIT]) fail($sformatf("leader stopped: ERR_STATUS %08h", v));
    rd(DB, A_IRQ_STATUS, v);
    if (!v[IRQ_ERR_BIT]) fail($sformatf("leader stopped: IRQ_STATUS %08h", v));
    if (irq_error[DB] !== 1'b1) fail("leader stopped: no error interrupt");
    start_trace(DA);
    until_locked(int'(1 + (ahead + gain - 1) / gain), "after the leader's wake");
    follow(3);
    clear_follower_status();
    #100ns;
    if (irq_error[DB] !== 1'b0) fail("error interrupt high after clearing");
  end
  if (!seen_cut || !seen_gap)
    fail("bench: the stops did not fall once inside and once between frames");
endtask

// Requests the leader subsystem's quiesce so that the stop decision falls pos cycles after a
// reference edge (lat_est: the request-to-decision delay in leader cycles, updated from this
// stop), holds it 2,400 system cycles and exits; cut: a frame was cut.
task automatic lwake_stop(longint pp, longint pos, inout longint lat_est, output bit cut);
  qch_ctrl_model::qres_e res;
  longint tgt;
  longint c_req;
  int unsigned cut0 = u_fmon.n_cut;
  int unsigned st0 = u_fmon.n_stops;
  @(negedge ltrace_clk);
  #1;
  tgt = u_fmon.last_ref_cyc + pos;
  while (tgt - lat_est < u_fmon.cycles + 20) tgt += pp;
  while (u_fmon.cycles < tgt - lat_est) @(negedge ltrace_clk);
  c_req = u_fmon.cycles;
  qm[DA].request(res);
  if (res != qch_ctrl_model::QRES_ACCEPT)
    fail($sformatf("leader subsystem quiesce: %s", res.name()));
  if (u_fmon.n_stops == st0) fail("leader subsystem accepted without a stop decision");
  $display("%0t lwake: stop decision %0d cycles after the request, aimed at %0d, fell at %0d",
           $time, u_fmon.stop_cyc - c_req, pos, u_fmon.stop_pos);
  lat_est = u_fmon.stop_cyc - c_req;
  qm[DA].wait_cycles(2400);
  qm[DA].exit(res);
  repeat (4) @(negedge ltrace_clk);
  if (u_fmon.exit_cyc <= u_fmon.stop_cyc) fail("leader: no exit edge seen");
  cut = (u_fmon.n_cut != cut0);
endtask
