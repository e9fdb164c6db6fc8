// test_no_overflow: the requirement's no-overflow target. Every core runs the
// 20,000-instruction loop kernel (+PROG) at two retirements per cycle (fill_pct 100, no
// bubbles) at once; the trace must pass the full check with zero OVERFLOW packets. Prints
// FIGURE no_overflow_packets (the sum over cores) and each core's bits per instruction.
class test_no_overflow #(
  int RW = 2
) extends dts_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    string progs[4];
    int unsigned novf;
    for (int c = 0; c < env.num_cores; c++) begin
      progs[c] = arg_str("PROG", "loop20k");
      env.rt[c].fill_pct   = 100;
      env.rt[c].bubble_pct = 0;
    end
    capture_progs(all_cores(), progs);
    novf = 0;
    for (int c = 0; c < env.num_cores; c++) begin
      novf += env.idec[c].n_overflow;
      $display("core %0d: %.3f bits per retired instruction", c, env.bits_per_instr(c));
    end
    $display("FIGURE no_overflow_packets %0d", novf);
    if (novf != 0)
      env.fail($sformatf(
               "%0d OVERFLOW packets with every core on %s at %0d retirements per cycle",
               novf,
               progs[0],
               RW
               ));
  endtask
endclass
