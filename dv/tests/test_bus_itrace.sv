// test_bus_itrace: bus trace together with instruction trace. Commit-log programs (+PROGS,
// default trap_timer) run one after the other on every core at full rate while every tap
// carries the dma profile, taps in BT, MT, FT, BC (+DCAP: data capture). The sink is read
// while it captures (+PIECE events per core between reads), so the whole trace is checked:
// each core's pc sequence equals its commit log with every packet against the reference
// model, and each tap's cycles, items, marks, transactions and counters against its agent.
// OVERFLOW of a bus source is tolerated where the specification allows it; instruction trace
// must have none.
class test_bus_itrace #(
  int RW = 2
) extends test_bus_base #(RW);
  localparam int unsigned PICK[4] = '{4, 5, 2, 3};

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    string items[$];
    bit [3:0] cmask;
    int unsigned piece;
    read_cfg();
    split(arg_str("PROGS", "trap_timer"), items);
    cmask = all_cores();
    piece = arg_int("PIECE", 2048);
    foreach (items[p]) begin
      string progs[4];
      int unsigned modes[4];
      for (int j = 0; j < env.num_taps; j++) begin
        profile(j, "dma");
        modes[j] = PICK[(j+p)%4];
      end
      env.clear_expect();
      env.start_capture(0);
      env.start_drain();
      env.enable_cores(cmask);
      bus_enable(all_taps(), modes, arg_int("DCAP", 0));
      for (int c = 0; c < env.num_cores; c++) begin
        env.load_prog(c, items[p]);
        env.rt[c].fill_pct = 100;
        env.rt[c].bubble_pct = 0;
      end
      run_pieces_bus(cmask, all_taps(), piece);
      env.stop_capture();
      env.check_capture(cmask, 0, 1, 0, 0);
      for (int c = 0; c < env.num_cores; c++)
      if (env.idec[c].pcs.size() != env.rt[c].retired_pcs.size())
        env.fail($sformatf(
                 "core %0d: %0d pcs rebuilt, %s retires %0d",
                 c,
                 env.idec[c].pcs.size(),
                 items[p],
                 env.rt[c].retired_pcs.size()
                 ));
      check_bus(all_taps(), 1);
      bus_disable(all_taps());
      env.disable_cores(cmask);
    end
  endtask
endclass
