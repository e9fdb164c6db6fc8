// test_disovf: EN is cleared while events are dropped (stream.rst, Overflow: a flush that
// arrives while events are dropped completes after the OVERFLOW message and emits no
// SYNC_END). With the output held, the slots write 60 to 100 entries, far past what the
// pipeline holds, and retirement goes on for 0 to 40 cycles more; then EN is cleared. The
// flush must end at the OVERFLOW message, with no SYNC_END and no TRAP with nh = 7 even with
// a trap waiting for its handler at the disable (it is discarded with the OVERFLOW). In half
// of the rounds EN is set again while the flush waits, with instructions retiring: none of
// them may be traced. Holds of 10 to 200 cycles after the disable.
task automatic test_disovf();
  ite_model::dis_rec_t rec;
  start_epoch(0, $urandom_range(32, 8), 64'h0000_0700_0000_0000, 0, 1);
  miss_ring(64'h0000_0700_0000_0000);
  stim.p_trap = 0;
  stim.p_hole = 0;
  stim.p_bubble = 30;
  ts_hold_pct = 0;
  for (int r = 0; r < 24; r++) begin
    int ne;
    int nu;
    int ns;
    int no;
    bit reen;
    ne = model.n_sync_end;
    nu = model.n_trap_unknown;
    ns = model.n_en_skip;
    no = model.n_ovf_msgs;
    reen = r[1];
    dis_round($urandom_range(100, 60), $urandom_range(40, 0), r[0], $urandom_range(200, 10), reen,
              $urandom_range(40, 10), rec);
    if (!rec.by_ovf)
      fail($sformatf("round %0d: the disable's flush did not end at the OVERFLOW", r));
    if (model.n_sync_end != ne)
      fail($sformatf("round %0d: SYNC_END at a disable during overflow", r));
    if (model.n_trap_unknown != nu)
      fail($sformatf("round %0d: TRAP with nh = 7 at a disable during overflow", r));
    if (model.n_en_skip != ns + int'(reen))
      fail($sformatf(
           "round %0d: %0d re-enables after untraced instructions, expected %0d",
           r,
           model.n_en_skip - ns,
           int'(reen)
           ));
    if (model.n_ovf_msgs < no + 1) fail($sformatf("round %0d: no OVERFLOW message", r));
  end
  ts_hold_pct = 20;
  end_epoch();
endtask
