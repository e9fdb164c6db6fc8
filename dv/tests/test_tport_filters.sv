// test_tport_filters: the three replicator outputs, each with its own source filter
// (doc/tport.rst, Replicator: Filter, What an output sees; doc/sink_mem.rst, Replicator):
// REPL_FILTER_SRAM +F_SRAM, REPL_FILTER_MEM +F_MEM, REPL_FILTER_TPORT +F_TP (each default
// 0x1FF; one of them must be 0x1FF: that output's copy is the unfiltered funnel stream, the
// reference's input). Commit-log programs (+PROGS, one per core in turn) on +CORES and the
// dma profile on the taps of +TAPS are captured at once by the on-chip sink (read while it
// runs), the memory sink (a ring large enough not to wrap) and the port (+LW, +CTL); all
// three are stopped with flush together (one funnel flush). Then:
// - each filtered output's words equal the unfiltered copy put through repl_filter_model
//   with that output's filter, byte for byte, none lost, repeated or left over;
// - per source, the packets of each output (stream_decoder, pads allowed after a sync frame
//   on a filtered output) are those of the unfiltered copy for every source its filter
//   passes, and none for a source it drops;
// - the unfiltered copy passes the environment's full check (each core's pc sequence equal
//   to its commit log, every packet against the model, each tap's transactions).
class test_tport_filters #(
  int RW = 2
) extends tport_vt_test #(RW);
  localparam logic [39:0] RING_BASE = 40'h80_0000_0000;
  localparam int unsigned RING_SIZE = 1 << 22;

  function new(dts_env#(RW) env, string name, tport_capture tpc, int unsigned tp_max_w,
               virtual tport_clk_if ck);
    super.new(env, name, tpc, tp_max_w, ck);
  endfunction

  virtual task run();
    string items[$];
    string progs[4];
    string oname[3];
    bit [3:0] cmask;
    bit [3:0] tmask;
    logic [8:0] filt[3];
    byte unsigned outb[3][$];
    string ref_pk[9][$];
    int ref_o;
    int unsigned modes[4];
    logic [31:0] st;
    read_cfg();
    check_config();
    oname = '{"on-chip sink", "memory sink", "port"};
    filt[0] = 9'(arg_int("F_SRAM", 'h1FF));
    filt[1] = 9'(arg_int("F_MEM", 'h1FF));
    filt[2] = 9'(arg_int("F_TP", 'h1FF));
    ref_o = -1;
    for (int o = 2; o >= 0; o--) if (ref_o < 0 && filt[o] == 9'h1FF) ref_o = o;
    if (ref_o < 0) tp_fail("one of +F_SRAM, +F_MEM, +F_TP must be 0x1FF (the unfiltered copy)");
    split(arg_str("PROGS", "trap_timer"), items);
    cmask = arg_int("CORES", 15) & all_cores();
    tmask = arg_int("TAPS", 0) & all_taps();
    for (int c = 0; c < env.num_cores; c++) progs[c] = items[c%items.size()];
    $display("%s: filters on-chip %03h, memory %03h, port %03h; reference: the %s's copy", name,
             filt[0], filt[1], filt[2], oname[ref_o]);
    vcov.cg_outputs.sample(ref_o, filt[0] != 9'h1FF, filt[1] != 9'h1FF, filt[2] != 9'h1FF);
    // Set-up: filters, the port, the memory sink on its ring, the on-chip sink, then the
    // funnel (env.start_capture), so that all three start at the funnel's first word.
    env.clear_expect();
    env.wr(env.A_FUN_CTRL, 0);
    env.wr(A_REPL_FILTER_SRAM, 32'(filt[0]));
    env.wr(A_REPL_FILTER_MEM, 32'(filt[1]));
    tp_start(arg_int("LW", max_lw), arg_int("CTL", 0), filt[2]);
    cap_start(64);
    env.mem.clear();
    env.mem.clear_mem();
    env.msink_start(RING_BASE, RING_SIZE, 0, 0, 32'hFFFF_FFFF, st);
    if (st[11:9] != 0 || !st[0])
      tp_fail($sformatf("MSINK_STATUS %08h after a start on a valid ring", st));
    env.start_capture(0);
    env.start_drain();
    if (cmask != 0) env.enable_cores(cmask);
    for (int j = 0; j < env.num_taps; j++) begin
      profile(j, "dma");
      modes[j] = (j % 2 == 0) ? 5 : 4;
    end
    if (tmask != 0) bus_enable(tmask, modes, 0);
    for (int c = 0; c < env.num_cores; c++) begin
      if (!cmask[c]) continue;
      env.load_prog(c, progs[c]);
      env.rt[c].fill_pct = 100;
      env.rt[c].bubble_pct = 0;
    end
    if (tmask != 0) run_pieces_bus(cmask, tmask, arg_int("PIECE", 2048));
    else run_pieces(cmask, arg_int("PIECE", 2048));
    stop_three();
    // The three copies.
    cap_decode();
    check_start();
    check_bytes();
    read_sink_rest();
    outb[0] = sink_raw;
    begin
      logic [31:0] wp;
      env.rd(env.A_MSINK_STATUS, st);
      env.rd(env.A_MSINK_WPTR, wp);
      if (st[1]) tp_fail($sformatf("MSINK_STATUS %08h: the ring wrapped", st));
      env.mem.get_bytes(RING_BASE, wp, outb[1]);
    end
    outb[2] = tdec.bytes;
    for (int o = 0; o < 3; o++)
      $display("%s: %s: %0d bytes, filter %03h", name, oname[o], outb[o].size(), filt[o]);
    // Each filtered output against the reference of its filter.
    for (int o = 0; o < 3; o++) begin
      byte unsigned expb[$];
      if (o == ref_o) continue;
      fmodel.reset();
      fmodel.filter(outb[ref_o], nb, filt[o], expb);
      $display("%s: %s: reference %0d bytes (%0d words left out, %0d bytes replaced)", name,
               oname[o], expb.size(), fmodel.n_omitted, fmodel.n_replaced);
      if (filt[o] != 9'h1FF && fmodel.n_replaced == 0)
        tp_fail($sformatf(
                "%s: filter %03h replaced no byte: the run does not test it", oname[o], filt[o]));
      if (outb[o].size() != expb.size())
        tp_fail($sformatf(
                "%s: %0d bytes, the filtered %s copy has %0d",
                oname[o],
                outb[o].size(),
                oname[ref_o],
                expb.size()
                ));
      foreach (expb[i])
      if (outb[o][i] != expb[i])
        tp_fail($sformatf(
                "%s: byte %0d (word %0d) is %02h, the filtered %s copy has %02h",
                oname[o],
                i,
                i / nb,
                outb[o][i],
                oname[ref_o],
                expb[i]
                ));
    end
    // Per source: the packets of each output against the unfiltered copy's.
    begin
      string e;
      env.sdec.pad_after_sync = 0;
      e = env.sdec.decode(outb[ref_o], 0);
      if (e != "") tp_fail({oname[ref_o], ": stream decoder: ", e});
      for (int s = 0; s < 9; s++)
      foreach (env.sdec.pkts[s][i]) ref_pk[s].push_back(strip_ofs(env.sdec.pkts[s][i].sprint()));
    end
    for (int o = 0; o < 3; o++) begin
      string e;
      if (o == ref_o) continue;
      env.sdec.pad_after_sync = (filt[o] != 9'h1FF);
      e = env.sdec.decode(outb[o], 0);
      if (e != "") tp_fail({oname[o], ": stream decoder: ", e});
      for (int s = 0; s < 9; s++) begin
        int unsigned want;
        want = filt[o][s] ? ref_pk[s].size() : 0;
        if (env.sdec.pkts[s].size() != want)
          tp_fail($sformatf(
                  "%s: source %0d: %0d packets, filter %03h of %0d in the funnel stream gives %0d",
                  oname[o],
                  s,
                  env.sdec.pkts[s].size(),
                  filt[o],
                  ref_pk[s].size(),
                  want
                  ));
        foreach (env.sdec.pkts[s][i])
        if (strip_ofs(env.sdec.pkts[s][i].sprint()) != ref_pk[s][i])
          tp_fail($sformatf(
                  "%s: source %0d packet %0d: %s, the funnel stream has %s",
                  oname[o],
                  s,
                  i,
                  env.sdec.pkts[s][i].sprint(),
                  ref_pk[s][i]
                  ));
      end
      $display("%s: %s: packets of every passed source equal the funnel stream's", name, oname[o]);
    end
    env.sdec.pad_after_sync = 0;
    // The unfiltered copy through the full check.
    env.sdec.take_bytes(outb[ref_o], 0);
    if (cmask != 0) begin
      env.check_capture(cmask, 0, 1, 0, arg_int("OVF", 0));
      for (int c = 0; c < env.num_cores; c++)
      if (cmask[c] && env.idec[c].pcs.size() != env.rt[c].retired_pcs.size())
        tp_fail($sformatf(
                "core %0d: %0d pcs rebuilt from the %s, the program retires %0d",
                c,
                env.idec[c].pcs.size(),
                oname[ref_o],
                env.rt[c].retired_pcs.size()
                ));
    end
    if (tmask != 0) begin
      check_bus(tmask, 1);
      bus_disable(tmask);
    end
    if (cmask != 0) env.disable_cores(cmask);
  endtask
endclass
