// test_wrap: a random stream on core 0, driven again (joined by a jump) until the sink wraps; after
// SINK_CTRL.STOP the buffer is read from its oldest word (SINK_WPTR) and decoded from the
// first confirmed sync frame; the rebuilt pcs must be a run of the driven pcs that ends at
// the last one (decode from anywhere, doc/stream.rst).
class test_wrap #(
  int RW = 2
) extends dts_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned n;
    logic [31:0] st;
    n = arg_int("N", env.sink_bytes);
    env.clear_expect();
    env.start_capture(0);
    env.enable_cores(1);
    env.rt[0].gen_random(n, env.seed + 11, 10, 30);
    env.rt[0].bubble_pct = 10;
    // The stream is driven again (joined by a jump) until the sink has wrapped.
    begin
      retire_bfm#(RW)::slot_t ev[$];
      retire_bfm#(RW)::slot_t last;
      ev = env.rt[0].events;
      last = ev[ev.size() - 1];
      for (int r = 0; r < 16; r++) begin
        env.run_cores(1);
        env.rd(env.A_SINK_STATUS, st);
        if (st[1]) break;
        env.rt[0].clear();
        env.rt[0].push(
          (last.itype inside {idl_pkg::ITYPE_SEQ, idl_pkg::ITYPE_BR_NT}) ?
                       last.pc + 4 : 64'h0000_0000_8000_2000,
          idl_pkg::ITYPE_JUMP, last.priv, 8'h00);
        foreach (ev[i]) env.rt[0].push(ev[i].pc, ev[i].itype, ev[i].priv, ev[i].cause);
      end
    end
    env.stop_capture();
    env.rd(env.A_SINK_STATUS, st);
    if (!st[1]) env.fail($sformatf("the sink did not wrap (SINK_STATUS %08h)", st));
    env.check_capture(1, 1, 1);
    if (env.sdec.skipped_bytes == 0 && env.sdec.first_frame == 0 && env.sdec.wptr != 0)
      $display("note: the oldest word was a sync frame");
  endtask
endclass
