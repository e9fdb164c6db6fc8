// test_kernel: one kernel (+PROG=<commit log name>) on each core of +CORES=<mask> in turn,
// one capture per core, with the full check, and the kernel's bits per retired instruction
// on the first core printed as FIGURE bits_per_instr_<prog> (not when the sink wrapped).
class test_kernel #(
  int RW = 2
) extends dts_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    string prog;
    bit [3:0] mask;
    bit first;
    prog = arg_str("PROG", "crc32");
    mask = arg_int("CORES", 1) & all_cores();
    first = 1;
    for (int c = 0; c < env.num_cores; c++) begin
      string progs[4];
      if (!mask[c]) continue;
      progs[c] = prog;
      capture_progs(4'(1 << c), progs);
      if (env.sdec.wrapped) begin
        $display("core %0d: %s wrapped the sink: bits per instruction not measured", c, prog);
      end else begin
        $display("core %0d: %s, %.3f bits per retired instruction", c, prog, env.bits_per_instr(c));
        if (first) $display("FIGURE bits_per_instr_%s %.3f", prog, env.bits_per_instr(c));
      end
      first = 0;
      env.disable_cores(4'(1 << c));
    end
  endtask
endclass
