// test_random: random retirement streams (retire_bfm.gen_random, +N events per core) on the
// cores of +CORES=<mask> at once, with random bubbles, slot fill and cycles that start at
// slot 1 (a valid slot behind an invalid one) per core from the seed;
// +ROUNDS captures in a row, each with new streams; full check of each capture.
class test_random #(
  int RW = 2
) extends dts_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned n;
    int unsigned rounds;
    bit [3:0] mask;
    n = arg_int("N", 3000);
    rounds = arg_int("ROUNDS", 2);
    mask = arg_int("CORES", 15) & all_cores();
    for (int r = 0; r < rounds; r++) begin
      string progs[4];
      for (int c = 0; c < env.num_cores; c++) begin
        progs[c] = $sformatf("random:%0d", n);
        env.rt[c].bubble_pct = $urandom_range(0, 60);
        env.rt[c].fill_pct   = $urandom_range(20, 100);
        // A valid slot behind an invalid one in some cycles (two-slot cores only).
        env.rt[c].lead_gap_pct = $urandom_range(0, 30);
      end
      env.seed = env.seed + 7;
      capture_progs(mask, progs);
      for (int c = 0; c < env.num_cores; c++) begin
        if (mask[c]) begin
          $display("test_random: round %0d core %0d: %0d cycles started at slot 1", r, c,
                   env.rt[c].n_lead_gaps);
        end
      end
      env.disable_cores(mask);
    end
  endtask
endclass
