// test_bus_full: full tracker tables. Every tap's agent keeps up to 2 x MAX_OUTSTANDING + 2
// reads and writes in flight over 16 IDs, with responses 60 to 90 cycles after the address,
// so each direction's table fills and starts are untracked. Taps in BT, MT, FT, BC. Checked:
// the untracked marks of every AW and AR equal an independent model of the tracker rules of
// doc/axi_tracker.rst (tracked entries with skip counts, the untracked-ID table, the overflow
// count), every transaction is still rebuilt by ID with its mark (check_cycles, check_txns),
// no response is taken for an orphan, BTE_UNTRACKED_COUNT equals the marks, and at least one
// start per tap was untracked.
class test_bus_full #(
  int RW = 2
) extends test_bus_base #(RW);
  localparam int unsigned PICK[4] = '{4, 5, 2, 3};  // mode of tap j

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned modes[4];
    read_cfg();
    for (int j = 0; j < env.num_taps; j++) begin
      profile(j, "full");
      modes[j] = PICK[j];
    end
    capture_bus(all_taps(), modes, 0, arg_int("N", 200), 0, 0, 1);
    for (int j = 0; j < env.num_taps; j++) begin
      int unsigned untrk;
      untrk = 0;
      foreach (env.bsb[j].ecyc[i])
      untrk += env.bsb[j].ecyc[i].marks[0] + env.bsb[j].ecyc[i].marks[1];
      $display("tap %0d: %0d untracked starts, peak %0d reads and %0d writes in flight", j, untrk,
               env.agt[j].peak_rd, env.agt[j].peak_wr);
      if (untrk == 0) env.fail($sformatf("tap %0d: the tables never filled", j));
    end
  endtask
endclass
