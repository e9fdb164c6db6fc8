// test_bits: bits per retired instruction of the instruction trace, kernel by kernel
// (+PROGS, commit-log names) on core 0, one capture each, and their average, against the
// requirement's target of under 2.0 (+TARGET=0 prints without checking). All bytes the sink
// stores for core 0 count: its chunk ID bytes and packets (SYNC packets included), padding
// after its chunks, and sync frames in proportion to its share of chunk bytes (with one
// source traced, all of them). Prints FIGURE bits_per_instr_<kernel> and
// FIGURE bits_per_instr_avg.
class test_bits #(
  int RW = 2
) extends dts_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    string items[$];
    real sum;
    real avg;
    bit check;
    split(arg_str("PROGS", "crc32,fir,matmul,sort,fsm,memcpy,loop20k"), items);
    check = arg_int("TARGET", 1);
    sum = 0.0;
    foreach (items[i]) begin
      string progs[4];
      real b;
      progs[0] = items[i];
      capture_progs(1, progs);
      env.disable_cores(1);
      if (env.sdec.wrapped)
        env.fail({items[i], ": the sink wrapped; the figure needs the whole trace"});
      b = env.bits_per_instr(0);
      $display("FIGURE bits_per_instr_%s %.3f", items[i], b);
      sum += b;
    end
    avg = sum / real'(items.size());
    $display("FIGURE bits_per_instr_avg %.3f", avg);
    if (check && avg >= 2.0)
      env.fail($sformatf("average %.3f bits per retired instruction, target under 2.0", avg));
  endtask
endclass
