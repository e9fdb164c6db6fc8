// test_filter_seq: the sequencer-state filter at the top level (doc/filter.rst, Sequencer
// state; Sequencer state crossing). The trigger unit is armed with every state stepping to
// the next on a software pulse of the cross-trigger matrix (test_filter_base.seq_setup); one
// capture per SEQ_MASK (+SEQ_MASKS, default 5,A,1,E), in which a commit-log kernel is driven
// in pieces with the sequencer stepped (retirement quiet, longer than the crossing) between
// pieces through all four states twice: off points with OFF_SEQ and on points at the first
// instruction of a piece whose state passes; ITE_FILT_STATUS.SEQ of every core read against
// the state driven.
//   +PROG=<name> (default fir), +PIECE=<n> (default 600)
class test_filter_seq #(
  int RW = 2
) extends test_filter_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    string ms[$];
    bit [63:0] z[4] = '{0, 0, 0, 0};
    bit [3:0] mask;
    int unsigned piece;
    read_cfg();
    mask = all_cores();
    piece = arg_int("PIECE", 600);
    split(arg_str("SEQ_MASKS", "5,A,1,E"), ms);
    seq_setup();
    foreach (ms[k]) begin
      retire_bfm#(RW)::slot_t full[4][$];
      int unsigned at;
      bit left;
      bit [3:0] sm = 4'(ms[k].atohex());
      ite_filters(mask, {24'h0, sm, 1'b0, 3'b111}, 2'b00, 0, 0, z, z);
      for (int c = 0; c < env.num_cores; c++) begin
        env.load_prog(c, arg_str("PROG", "fir"));
        env.rt[c].fill_pct = 100;
        env.rt[c].bubble_pct = 5;
        full[c] = env.rt[c].events;
      end
      env.clear_expect();
      env.start_capture(0);
      env.start_drain();
      env.enable_cores(mask);
      at = 0;
      do begin
        left = 0;
        for (int c = 0; c < env.num_cores; c++) begin
          env.rt[c].events.delete();
          for (int unsigned i = at; i < at + piece && i < full[c].size(); i++)
          env.rt[c].events.push_back(full[c][i]);
          if (at + piece < full[c].size()) left = 1;
        end
        at += piece;
        env.run_cores(mask);
        env.drain(env.depth / 4);
        seq_step();
        for (int c = 0; c < env.num_cores; c++) begin
          logic [31:0] d;
          env.rd(env.ite_addr(c, env.O_ITE_FILT_STATUS), d);
          if (d[3:2] !== seq_st)
            env.fail($sformatf(
                     "core %0d: ITE_FILT_STATUS.SEQ %0d, sequencer state %0d", c, d[3:2], seq_st));
        end
      end while (left);
      for (int c = 0; c < env.num_cores; c++) env.rt[c].events = full[c];
      env.stop_capture();
      env.check_capture(mask, 0, 1, 0, 0);
      check_ite_regs(mask);
      sample_fcov();
      env.disable_cores(mask);
      $display("capture: SEQ_MASK %04b done, sequencer in state %0d", sm, seq_st);
    end
    ite_filters_reset(mask);
    $display("FIGURE filter_seq_off_records %0d", n_off_seen);
    if (n_off_seen == 0) env.fail("no TRACE_OFF in the captures");
  endtask
endclass
