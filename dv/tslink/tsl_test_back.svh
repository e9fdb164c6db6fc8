// test back: the follower starts ahead of the leader (doc/ts_link.rst, Lock: a follower ahead by
// at most TSL_PERIOD - 576 cycles locks with its second good frame; one further ahead gains
// TSL_PERIOD - 576 cycles per frame, as each reference edge ends the pause in progress). First
// ahead by about 300 cycles: the first good frame pauses the count, the second finds
// |D| <= 2 and locks. Then, after a MODE change (back to SEARCH), ahead by about 3,000 cycles:
// the lock must come by good frame 1 + ceil(ahead / (TSL_PERIOD - 576)). The state machine,
// the offsets and the accuracy after lock are checked frame by frame; no count ever decreases.
task automatic test_back();
  longint lead;
  longint ahead;
  int unsigned frames;
  int unsigned gain;
  if (!$value$plusargs("FRAMES=%d", frames)) frames = 10;
  gain = ((period < PERIOD_MIN) ? PERIOD_MIN : period) - CHECK_CYCLES;
  standard_start(48'h0000_0300_0000, 48'h0000_0300_0000 + 48'd400);
  ahead = longint'(count_b) - longint'(lcount);
  $display("%0t back: follower ahead by %0d cycles", $time, ahead);
  if (ahead <= 0 || ahead > gain) fail("near backward start not within (0, P - 576]");
  until_locked(2, "near backward start");
  follow(frames);
  // Far backward start: follower off, loaded ahead, on again.
  acc_on = 0;
  wr(DB, A_TSL_CTRL, {30'h0, MODE_OFF});
  lead = longint'(lcount);
  load_count(DB, 48'(lead + 3000));
  ahead = longint'(count_b) - longint'(lcount);
  $display("%0t back: follower ahead by %0d cycles", $time, ahead);
  follower_on();
  until_locked(1 + (int'(ahead) + int'(gain) - 1) / int'(gain), "far backward start");
  follow(frames);
endtask
