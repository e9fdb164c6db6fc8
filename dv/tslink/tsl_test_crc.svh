// test crc: CRC-error injection while locked. Single frames with one bit inverted (in MARK,
// in COUNT's high, middle and low bits, in CRC) are each counted once in TSL_CRC_ERR, leave
// TSL_OFFSET and the count alone (the accuracy bound holds through them; a used COUNT with a
// high bit inverted would step the follower by 2^39 or more), and, as no good frame comes
// within TSL_PERIOD + TSL_PERIOD/4, each is one missing frame (TSL_LOST) without loss of lock.
// Two consecutive bad frames are LOST_MAX missing frames: the lock is lost (REASON 1),
// ERR_STATUS's timestamp-lock bit and the error interrupt rise; the follower relocks with
// its second good frame; clearing the status drops the interrupt.
task automatic test_crc();
  int unsigned bits[6] = '{70, 66, 55, 30, 16, 9};
  standard_start(48'h0000_1234_0000, 48'h0000_1000_0000);
  until_locked(2, "start");
  follow(2);
  foreach (bits[i]) begin
    corrupt(next_k + 1, bits[i]);
    follow(4);
    if (m_state != ST_LOCKED) fail("lock lost after one bad frame");
  end
  corrupt(next_k + 1, 40);
  corrupt(next_k + 2, 12, 1);
  follow(1);
  acc_on = 0;
  follow(2);
  until_locked(2, "after two bad frames");
  if (m_reason != REASON_MISSING) fail("two bad frames did not lose the lock");
  clear_follower_status();
  #100ns;
  if (irq_error[DB] !== 1'b0) fail("error interrupt still high after clearing the status");
  follow(3);
endtask
