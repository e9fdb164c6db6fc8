// test_slices: a directed stream that makes the address compressor emit every slice count.
// Each iteration enters a far region by a jump whose pair is already in the dictionary (a
// HIT leaves the slice reference R at the near address), then leaves it by a new jump or an
// exception: the MISS branch (or the TRAP epc) is sliced against the near R, giving three
// slices (far region differing in bits 47:32) or four (differing in bits 63:48), and the
// target (or handler) against it, again three or four. Run on every core at once with
// +ITER iterations; full check (pcs, traps, model).
class test_slices #(
  int RW = 2
) extends dts_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  function void gen_slices(int c, int unsigned iters);
    retire_bfm #(RW) r;
    r = env.rt[c];
    r.clear();
    for (int unsigned i = 0; i < iters; i++) begin
      logic [63:0] a0;
      logic [63:0] a0b;
      logic [63:0] far;
      logic [63:0] x2;
      logic [63:0] hnd;
      a0  = 64'h0000_0000_8000_1000 + 64'(i) * 64'h100;
      a0b = 64'h0000_0000_8000_8000 + 64'(i) * 64'h100;
      far = (i % 2 == 0) ? 64'hffff_ffc0_0020_0000 + 64'(i) * 64'h100
                         : 64'h0000_0012_3400_0000 + 64'(i) * 64'h100;
      x2  = (i % 2 == 0) ? 64'h0000_0000_8123_4000 + 64'(i) * 64'h40
                         : 64'h0000_0056_0000_0000 + 64'(i) * 64'h40;
      hnd = 64'h0000_0000_8000_0100;
      // {a0, far}, {far, a0b}, {a0b, a0}: misses; then a0 -> far again: a HIT, R = a0.
      r.push(a0, idl_pkg::ITYPE_JUMP, idl_pkg::PRIV_M, 8'h00);
      r.push(far, idl_pkg::ITYPE_JUMP_IND, idl_pkg::PRIV_M, 8'h00);
      r.push(a0b, idl_pkg::ITYPE_JUMP, idl_pkg::PRIV_M, 8'h00);
      r.push(a0, idl_pkg::ITYPE_JUMP, idl_pkg::PRIV_M, 8'h00);
      // In the far region: a new jump, sliced against the near R.
      r.push(far, idl_pkg::ITYPE_SEQ, idl_pkg::PRIV_M, 8'h00);
      r.push(far + 4, idl_pkg::ITYPE_SEQ, idl_pkg::PRIV_M, 8'h00);
      r.push(far + 8, idl_pkg::ITYPE_JUMP_IND, idl_pkg::PRIV_M, 8'h00);
      // Back near: {x2, a0b + 0x40}, {a0b + 0x40, a0} misses (R = a0), a0 -> far a HIT.
      r.push(x2, idl_pkg::ITYPE_JUMP, idl_pkg::PRIV_M, 8'h00);
      r.push(a0b + 64'h40, idl_pkg::ITYPE_JUMP, idl_pkg::PRIV_M, 8'h00);
      r.push(a0, idl_pkg::ITYPE_JUMP, idl_pkg::PRIV_M, 8'h00);
      // An exception at far: epc against the near R, the handler against the epc.
      r.push(far, idl_pkg::ITYPE_EXC, idl_pkg::PRIV_M, 8'h02);
      r.push(hnd, idl_pkg::ITYPE_SEQ, idl_pkg::PRIV_M, 8'h00);
      r.push(hnd + 4, idl_pkg::ITYPE_XRET, idl_pkg::PRIV_M, 8'h00);
      r.push(far + 4, idl_pkg::ITYPE_JUMP, idl_pkg::PRIV_M, 8'h00);
    end
    r.push(64'h0000_0000_8000_0000, idl_pkg::ITYPE_SEQ, idl_pkg::PRIV_M, 8'h00);
    if (r.count_illegal() != 0) env.fail("gen_slices built an illegal stream");
  endfunction

  virtual task run();
    string progs[4];
    int unsigned iters;
    iters = arg_int("ITER", 40);
    env.clear_expect();
    env.start_capture(0);
    env.enable_cores(all_cores());
    for (int c = 0; c < env.num_cores; c++) begin
      gen_slices(c, iters);
      // Slow enough that no encoder overflows (every record here is a long MISS or TRAP).
      env.rt[c].bubble_pct = arg_int("BUBBLE", 95);
      env.rt[c].fill_pct   = 50;
    end
    env.run_cores(all_cores());
    env.stop_capture();
    env.check_capture(all_cores());
    for (int c = 0; c < env.num_cores; c++) begin
      int unsigned n3;
      int unsigned n4;
      n3 = 0;
      n4 = 0;
      foreach (env.idec[c].rec_kind[i]) begin
        if (env.idec[c].rec_kind[i] inside {itrace_decoder::R_MISS, itrace_decoder::R_TRAP}) begin
          if (env.idec[c].rec_n0[i] == 3) n3++;
          if (env.idec[c].rec_n0[i] == 4) n4++;
        end
      end
      $display("core %0d: %0d records with a 3-slice and %0d with a 4-slice first address", c, n3,
               n4);
      if (env.idec[c].n_overflow != 0)
        env.fail($sformatf("core %0d: OVERFLOW in the slices stream; raise +BUBBLE", c));
      if (n3 == 0 || n4 == 0)
        env.fail($sformatf("core %0d: no record with a 3- or 4-slice first address", c));
    end
  endtask
endclass
