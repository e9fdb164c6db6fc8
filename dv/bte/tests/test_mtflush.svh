// test_mtflush: cover points of the encoder bench that no other test reaches (doc/bte.rst,
// Mode change and Flush; doc/stream.rst, Flush). (1) Unforced changes from BMODE_MT to
// BMODE_FC and to BMODE_BC: each written while the port is idle, so the change needs no
// burst boundary and takes effect at once (PKT_MODE not forced). (2) Marker-only messages:
// a flush without SYNC once the idle close has closed the open message (nothing to send),
// and a flush while the encoder is disabled (the marker only). Every message is checked
// against the model and every transaction is compared as in every epoch.
task automatic test_mtflush();
  start_epoch();
  ag.len_max = 7;
  set_idle_close(16);
  enable(BMODE_MT, 1);
  ag.run(6);
  wait_cycles(40);
  set_mode(BMODE_FC, 1);
  ag.run(6);
  wait_cycles(40);
  set_mode(BMODE_MT, 1);
  ag.run(6);
  wait_cycles(40);
  set_mode(BMODE_BC, 1);
  ag.run(6);
  // the idle close shuts the open message; the flush then has nothing to send
  wait_cycles(200);
  do_flush(0);
  ag.run(4);
  finish();
  // a flush while disabled: the marker only
  do_flush(0);
  wait_drained();
  if (model.n_err > 0) fail({"model: ", model.err});
endtask
