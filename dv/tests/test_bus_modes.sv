// test_bus_modes: every resolution mode on every tap, all taps traced at once, with random
// instruction streams on the cores of +CORES (default all) in the same captures. +ROUNDS
// captures (default 5) from round +FIRST_ROUND (default 0); in round r tap j runs mode ((r + j) mod 5) + 1, so each round has
// different modes side by side and every tap sees every mode; data capture is on in odd
// rounds. Each tap carries +N transactions of the light profile per round (every burst
// type, narrow and unaligned beats, strobes, write data first, errors, stalls). Checked per
// round: each core's trace (as in every tb_dts capture) and each tap's cycles, items, marks,
// transactions and counters (test_bus_base.check_bus); OVERFLOW is tolerated where the
// specification allows it (gaps at OVERFLOW, restart at the SYNC after it) and counted.
// The rate monitor's figures of each round are printed as modes_r<r>_... (test_bus_base,
// rate_figures).
class test_bus_modes #(
  int RW = 2
) extends test_bus_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned rounds;
    int unsigned first;
    int unsigned n;
    int unsigned ncore;
    bit [3:0] cmask;
    read_cfg();
    rounds = arg_int("ROUNDS", 5);
    n = arg_int("N", 60);
    ncore = arg_int("NCORE", 1500);
    cmask = arg_int("CORES", 15) & all_cores();
    first = arg_int("FIRST_ROUND", 0);
    // Round r draws with the seed it has in a run from round 0, so a run of the rounds in
    // parts (+FIRST_ROUND, +ROUNDS) has each round's modes, data capture and seed.
    env.seed = env.seed + first;
    for (int unsigned r = first; r < first + rounds; r++) begin
      int unsigned modes[4];
      for (int j = 0; j < env.num_taps; j++) begin
        modes[j] = ((r + j) % 5) + 1;
        profile(j, "light");
      end
      $display("round %0d: modes %0d %0d %0d %0d, data capture %0d", r, modes[0], modes[1],
               modes[2], modes[3], r % 2);
      env.seed = env.seed + 1;
      capture_bus(all_taps(), modes, r % 2, n, cmask, ncore, 1);
      rate_figures($sformatf("modes_r%0d", r), all_taps(), 1);
    end
    $display("bus: %0d transactions compared, %0d OVERFLOW", n_txn_total, n_ovf_total);
  endtask
endclass
