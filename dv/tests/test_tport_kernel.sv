// test_tport_kernel: commit-log programs (+PROGS, one per core in turn, default trap_timer) on
// the cores of +CORES and, with +TAPS=<mask>, the dma profile on those taps (MT on even
// taps, BT on odd), captured through the trace port (+LW=<TP_CTRL.WIDTH>, default
// log2(TP_MAX_W); +CTL=0|1 framing; +FILT=<port filter>, default 0x1FF) and the on-chip sink at
// once, read while it runs (+PIECE events per core). Stop with flush of both; the port's words
// equal the filtered sink stream; the port's stream rebuilds each passed core's pc sequence
// equal to its commit log (no OVERFLOW unless +OVF=1) and each passed tap's transactions
// (tport_test.capture_port).
class test_tport_kernel #(
  int RW = 2
) extends tport_test #(RW);
  function new(dts_env#(RW) env, string name, tport_capture tpc, int unsigned tp_max_w);
    super.new(env, name, tpc, tp_max_w);
  endfunction

  virtual task run();
    string items[$];
    string progs[4];
    bit [3:0] cmask;
    bit [3:0] tmask;
    read_cfg();
    check_config();
    split(arg_str("PROGS", "trap_timer"), items);
    cmask = arg_int("CORES", 15) & all_cores();
    tmask = arg_int("TAPS", 0) & all_taps();
    for (int c = 0; c < env.num_cores; c++) progs[c] = items[c%items.size()];
    capture_port(arg_int("LW", max_lw), arg_int("CTL", 0), 9'(arg_int("FILT", 'h1FF)), cmask, progs,
                 tmask, arg_int("PIECE", 2048), arg_int("OVF", 0));
    for (int c = 0; c < env.num_cores; c++) if (cmask[c] & tp_filt[c]) check_pcs_of(c, progs[c]);
  endtask

  // The pcs the monitor saw are the program's (the port's rebuilt pcs were compared with the
  // monitor's by the full check).
  function void check_pcs_of(int c, string prog);
    if (env.exp[c].pcs.size() != env.rt[c].retired_pcs.size())
      tp_fail($sformatf(
              "core %0d: the monitor saw %0d retired pcs, %s has %0d",
              c,
              env.exp[c].pcs.size(),
              prog,
              env.rt[c].retired_pcs.size()
              ));
    foreach (env.exp[c].pcs[i])
    if (env.exp[c].pcs[i] != env.rt[c].retired_pcs[i])
      tp_fail($sformatf(
              "core %0d: retired pc %0d seen %016h, %s has %016h",
              c,
              i,
              env.exp[c].pcs[i],
              prog,
              env.rt[c].retired_pcs[i]
              ));
  endfunction
endclass
