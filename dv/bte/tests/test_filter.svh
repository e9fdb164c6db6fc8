// test_filter: channel enables and the ID filter changed during traffic (no marker): the
// records carry only the channels and IDs that pass; what is decoded matches the agent.
task automatic test_filter();
  start_epoch();
  ag.id_bits = 8;
  enable(BMODE_FC, 1);
  ag.start(300 * scale);
  for (int i = 0; i < 8; i++) begin
    wait_cycles($urandom_range(80, 300));
    if (i % 2 == 0) set_chan_en(5'($urandom_range(1, 31)));
    else set_id_filter({1'b1, 15'd0, 8'($urandom_range(0, 255)), 8'($urandom_range(0, 7))});
  end
  set_chan_en(5'h1F);
  set_id_filter(32'h0);
  ag.wait_done();
  finish(0);
  compare_decoded(0);
endtask
