// test_readout: the sink is read through SINK_RPTR / SINK_RDATA while it captures (every word
// up to the current SINK_WPTR, repeatedly), then once more after the stop. The words read
// during capture must equal the same words read after the stop, and the whole trace must
// pass the full check (reads steal RAM cycles; nothing may be lost or corrupted).
class test_readout #(
  int RW = 2
) extends dts_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned n;
    int unsigned rptr;
    int unsigned reads;
    bit [3:0] mask;
    byte unsigned got[$];
    logic [31:0] w;
    logic [31:0] st;
    bit all_done;
    n = arg_int("N", env.sink_bytes / 4);
    mask = all_cores();
    env.clear_expect();
    env.start_capture(0);
    env.enable_cores(mask);
    for (int c = 0; c < env.num_cores; c++) begin
      env.rt[c].gen_random(n, env.seed * 3 + c + 1);
      env.rt[c].bubble_pct = 30;
    end
    fork
      env.run_cores(mask);
    join_none
    rptr = 0;
    reads = 0;
    do begin
      all_done = 1;
      for (int c = 0; c < env.num_cores; c++) if (!env.rt[c].done) all_done = 0;
      env.rd(env.A_SINK_STATUS, st);
      env.rd(env.A_SINK_WPTR, w);
      if (st[1]) env.fail("sink wrapped during the readout test; lower +N");
      if (w > rptr) begin
        env.sdec.read_words(rptr, w - rptr, got);
        reads++;
        rptr = w;
      end
    end while (!all_done);
    env.stop_capture();
    env.rd(env.A_SINK_WPTR, w);
    if (w > rptr) env.sdec.read_words(rptr, w - rptr, got);
    $display("read %0d bytes in %0d bursts during capture", got.size(), reads);
    env.cov.sample_drain(reads);
    if (reads < 2)
      env.fail($sformatf("%0d reads during the capture; the test needs several", reads));
    env.check_capture(mask);
    if (got.size() != env.sdec.raw.size())
      env.fail($sformatf("%0d bytes read during capture, %0d after", got.size(), env.sdec.raw.size()
               ));
    foreach (got[i]) begin
      if (got[i] != env.sdec.raw[i])
        env.fail($sformatf(
                 "byte %0d (word %0d): %02h read during capture, %02h after",
                 i,
                 i / (env.funnel_w / 8),
                 got[i],
                 env.sdec.raw[i]
                 ));
    end
  endtask
endclass
