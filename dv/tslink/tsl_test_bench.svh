// test bench: self-check of the bench's own pieces, without the design's link: the CRC
// function against reference values of CRC-16/CCITT-FALSE (computed apart from this bench,
// by an implementation checked against the algorithm's published check value 0x29B1 of
// "123456789"), the behavioural leader against the leader-side decoder (bit timing, frame
// format, COUNT, period), and the link model's delivery and bit inversion against the
// follower-side decoder: frames 3 and 6 corrupted, all others good. Needs +LEADER=model.
task automatic test_bench();
  int unsigned n0;
  if (!model_leader) fail("test bench needs +LEADER=model");
  if (crc16(48'h0000_1234_ABCD) != 16'h28DF) fail("crc16(00001234abcd) is not 28df");
  if (crc16(48'hFFFF_FFFF_FFFF) != 16'h99CF) fail("crc16(ffffffffffff) is not 99cf");
  load_count(DA, 48'h0000_00FF_FF00);
  n0 = u_rx.arr_t.size();
  $display("%0t bench: count loaded: %012h", $time, lcount);
  leader_on(period);
  #5us;
  $display("%0t bench: %0d frames sent, %0d arrived, strobe %b", $time, u_fmon.n_frames,
           u_rx.arr_t.size(), l_strobe);
  for (int k = 0; k < 10; k++) begin
    int kk = n0 + k;
    if (k == 3 || k == 6) corrupt(kk, (k == 3) ? 70 : 33);
    wait_frame_end(kk);
    wait (u_rx.rx_ok.size() > kk);
    if (u_rx.rx_ok[kk] == bad_frame.exists(kk))
      fail($sformatf(
           "bench: frame %0d decoded %s at the follower's pins", kk, u_rx.rx_ok[kk] ? "good" : "bad"
           ));
    $display("%0t bench: frame %0d COUNT %012h arrived %0t ps after its reference edge, %s", $time,
             kk, u_fmon.f_count[kk], u_rx.arr_t[kk] - u_fmon.f_tref[kk],
             u_rx.rx_ok[kk] ? "good" : "bad");
    if (u_rx.arr_t[kk] - u_fmon.f_tref[kk] < lat_ps - TA_PS / 2 ||
        u_rx.arr_t[kk] - u_fmon.f_tref[kk] > lat_ps + jit_ps + TA_PS / 2)
      fail("bench: reference edge arrival outside the link delay");
    u_link.flip_frame = -1;
  end
  if (u_link.n_flipped != 2) fail($sformatf("bench: %0d frames corrupted", u_link.n_flipped));
endtask
