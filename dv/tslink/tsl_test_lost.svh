// test lost: missing frames and loss by offset. Locked, the leader stops (after a frame):
// after TSL_LOST_MAX missing frames the follower is in SEARCH with LOSS, REASON 1,
// TSL_LOST 2 (SEARCH counts no more), ERR_STATUS's timestamp-lock bit, IRQ_STATUS[2] and the
// error interrupt; W1C clears them. The leader restarts: relock with the second good frame.
// Then the leader's count is loaded 100 cycles forward (TS_CTRL.LOAD, announced to its
// receivers): the next good frame has D > LOSS_TOL, the lock is lost (REASON 2) with that
// correction applied, and the follower relocks.
task automatic test_lost();
  logic [31:0] v;
  int unsigned n_sent;
  standard_start(48'h0000_0040_0000, 48'h0000_0000_4000);
  until_locked(2, "start");
  follow(3);
  acc_on = 0;
  leader_off();
  n_sent = u_fmon.n_frames;
  repeat (6 * period) @(posedge ltrace_clk);
  if (u_fmon.n_frames != n_sent || u_fmon.in_frame)
    fail("the leader sent a frame with TSL_CTRL.MODE 0");
  m_lost += 2;
  cov_event(tsl_coverage::EV_LOST);
  model_loss(REASON_MISSING);
  rd(DB, A_TSL_STATUS, v);
  $display("%0t lost: leader stopped, TSL_STATUS %03h", $time, v);
  if (v[1:0] != ST_SEARCH || v[STATUS_LOCKED_BIT] || !v[STATUS_LOSS_BIT] ||
      v[11:10] != REASON_MISSING)
    fail($sformatf("leader stopped: TSL_STATUS %08h, expected SEARCH, LOSS, REASON 1", v));
  rd(DB, A_TSL_LOST, v);
  if (v != 2) fail($sformatf("leader stopped: TSL_LOST %0d, expected 2", v));
  rd(DB, A_ERR_STATUS, v);
  if (!v[ERR_TSL_BIT]) fail($sformatf("leader stopped: ERR_STATUS %08h", v));
  rd(DB, A_IRQ_STATUS, v);
  if (!v[IRQ_ERR_BIT]) fail($sformatf("leader stopped: IRQ_STATUS %08h", v));
  if (irq_error[DB] !== 1'b1) fail("leader stopped: no error interrupt");
  clear_follower_status();
  #100ns;
  rd(DB, A_TSL_STATUS, v);
  if (v[STATUS_LOSS_BIT]) fail("TSL_STATUS.LOSS not cleared by W1C");
  rd(DB, A_TSL_LOST, v);
  if (v != 0) fail("TSL_LOST not cleared");
  if (irq_error[DB] !== 1'b0) fail("error interrupt high after clearing");
  // The frame the leader finished before it stopped was not checked: TSL_GOOD restarts its
  // comparison at the next frame.
  next_k = u_rx.arr_t.size();
  m_good_known = 0;
  leader_on(period);
  until_locked(2, "leader restarted");
  follow(3);
  acc_on = 0;
  load_count(DA, 48'(longint'(lcount) + 100));
  // The load lands before the next reference edge or during that frame: the loss comes with
  // one of the next two frames.
  for (int n = 0; n < 2 && m_state == ST_LOCKED; n++) frame_check();
  if (m_state == ST_LOCKED || m_reason != REASON_OFFSET)
    fail("a 100-cycle offset did not lose the lock");
  until_locked(2, "after the leader's load");
  follow(3);
endtask
