// test_multi: every core at once, each with its own program (+PROGS=<a,b,c,d>, commit-log
// names or random:<n>), at two retirements per cycle when RETIRE_WIDTH is 2 (fill_pct 100,
// no bubbles) or with +BUBBLE=<pct> +FILL=<pct>; one capture, full check of every core.
class test_multi #(
  int RW = 2
) extends dts_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    string items[$];
    string progs[4];
    split(arg_str("PROGS", "crc32,fir,matmul,sort"), items);
    for (int c = 0; c < env.num_cores; c++) begin
      progs[c] = items[c % items.size()];
      env.rt[c].bubble_pct = arg_int("BUBBLE", 0);
      env.rt[c].fill_pct   = arg_int("FILL", 100);
    end
    capture_progs(all_cores(), progs);
  endtask
endclass
