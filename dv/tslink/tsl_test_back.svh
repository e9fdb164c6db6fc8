// test back: the follower starts ahead of the leader. First by about 600 cycles (less than a
// period): the first good frame pauses the follower's count, the pause ends before the next
// frame, which finds |D| <= 2 and locks (the second good frame). Then, after a MODE change
// (back to SEARCH), ahead by about 3,000 cycles (more than TSL_PERIOD): each reference edge
// ends the pause in progress and that frame's correction replaces the rest (Follower
// correction), so the model takes one good frame per period of pause before |D| <= 2: the
// test checks the lock against that model (doc/known_issues.rst: the page's "from any start
// ... locks with its second good frame" does not cover this start). No count ever decreases.
task automatic test_back();
  longint lead;
  longint ahead;
  int unsigned frames;
  if (!$value$plusargs("FRAMES=%d", frames)) frames = 10;
  standard_start(48'h0000_0300_0000, 48'h0000_0300_0000 + 48'd700);
  ahead = longint'(count_b) - longint'(lcount);
  $display("%0t back: follower ahead by %0d cycles", $time, ahead);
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
  until_locked(2 + (int'(ahead) + 1023) / 1024, "far backward start");
  follow(frames);
endtask
