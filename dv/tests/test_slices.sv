// test_slices: a directed stream that makes the address compressor emit every slice count.
// Each iteration enters a far region by a jump whose pair is already in the dictionary (a
// HIT leaves the slice reference R at the near address; two misses in between, so the pair
// stays even in a four-entry dictionary), then leaves it by a new jump (even iterations) or
// an exception (odd ones): the MISS branch (or the TRAP epc) is sliced against the near R,
// giving two slices (far region differing in bits 31:16), three (in bits 47:32) or four (in
// bits 63:48), and the target (or handler) against it. Run on every core at once with +ITER
// iterations (at least six, for every region with both exits); full check (pcs, traps,
// model), and a MISS and a TRAP of each first-address slice count 2 to 4. +SELFTRAP ends the
// stream with an exception at a handler's first instruction whose handler is itself.
class test_slices #(
  int RW = 2
) extends dts_test #(RW);
  bit selftrap;  // +SELFTRAP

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
      case (i % 3)
        0: far = 64'hffff_ffc0_0020_0000 + 64'(i) * 64'h100;
        1: far = 64'h0000_0012_3400_0000 + 64'(i) * 64'h100;
        default: far = 64'h0000_0000_8234_0000 + 64'(i) * 64'h100;
      endcase
      x2  = ((i / 2) % 2 == 0) ? 64'h0000_0000_8123_4000 + 64'(i) * 64'h40
                               : 64'h0000_0056_0000_0000 + 64'(i) * 64'h40;
      hnd = 64'h0000_0000_8000_0100;
      // {a0, far}, {far, a0b}, {a0b, a0}: misses; then a0 -> far again: a HIT, R = a0.
      r.push(a0, idl_pkg::ITYPE_JUMP, idl_pkg::PRIV_M, 8'h00);
      r.push(far, idl_pkg::ITYPE_JUMP_IND, idl_pkg::PRIV_M, 8'h00);
      r.push(a0b, idl_pkg::ITYPE_JUMP, idl_pkg::PRIV_M, 8'h00);
      r.push(a0, idl_pkg::ITYPE_JUMP, idl_pkg::PRIV_M, 8'h00);
      if (i % 2 == 0) begin
        // A new jump out of the far region, sliced against the near R, to the next a0.
        r.push(far, idl_pkg::ITYPE_SEQ, idl_pkg::PRIV_M, 8'h00);
        r.push(far + 4, idl_pkg::ITYPE_SEQ, idl_pkg::PRIV_M, 8'h00);
        r.push(far + 8, idl_pkg::ITYPE_JUMP_IND, idl_pkg::PRIV_M, 8'h00);
        r.push(x2, idl_pkg::ITYPE_JUMP, idl_pkg::PRIV_M, 8'h00);
      end else begin
        // An exception at far: epc against the near R, the handler against the epc; the
        // handler returns to far + 4, which jumps to the next a0.
        r.push(far, idl_pkg::ITYPE_EXC, idl_pkg::PRIV_M, 8'h02);
        r.push(hnd, idl_pkg::ITYPE_SEQ, idl_pkg::PRIV_M, 8'h00);
        r.push(hnd + 4, idl_pkg::ITYPE_XRET, idl_pkg::PRIV_M, 8'h00);
        r.push(far + 4, idl_pkg::ITYPE_JUMP, idl_pkg::PRIV_M, 8'h00);
      end
    end
    if (selftrap) begin
      // +SELFTRAP: the last jump goes to the handler, whose first instruction takes an
      // exception with the handler as its own handler: a TRAP whose handler equals its epc
      // (no handler slice). The xret returns past it, to a jump to the end.
      logic [63:0] hnd;
      hnd = 64'h0000_0000_8000_0100;
      r.push(hnd, idl_pkg::ITYPE_EXC, idl_pkg::PRIV_M, 8'h02);
      r.push(hnd, idl_pkg::ITYPE_SEQ, idl_pkg::PRIV_M, 8'h00);
      r.push(hnd + 4, idl_pkg::ITYPE_XRET, idl_pkg::PRIV_M, 8'h00);
      r.push(hnd + 4, idl_pkg::ITYPE_JUMP, idl_pkg::PRIV_M, 8'h00);
    end
    r.push(64'h0000_0000_8000_0000, idl_pkg::ITYPE_SEQ, idl_pkg::PRIV_M, 8'h00);
    if (r.count_illegal() != 0) env.fail("gen_slices built an illegal stream");
  endfunction

  virtual task run();
    string progs[4];
    int unsigned iters;
    iters = arg_int("ITER", 10);
    selftrap = $test$plusargs("SELFTRAP");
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
      // First-address slice counts 2 to 4 of MISS (row 0) and TRAP (row 1) records.
      int unsigned n[2][5];
      foreach (n[k, j]) n[k][j] = 0;
      foreach (env.idec[c].rec_kind[i]) begin
        if (env.idec[c].rec_kind[i] == itrace_decoder::R_MISS) n[0][env.idec[c].rec_n0[i]]++;
        if (env.idec[c].rec_kind[i] == itrace_decoder::R_TRAP) n[1][env.idec[c].rec_n0[i]]++;
      end
      $display("core %0d: MISS with a 2-, 3-, 4-slice branch: %0d %0d %0d; TRAP epc: %0d %0d %0d",
               c, n[0][2], n[0][3], n[0][4], n[1][2], n[1][3], n[1][4]);
      if (env.idec[c].n_overflow != 0)
        env.fail($sformatf("core %0d: OVERFLOW in the slices stream; raise +BUBBLE", c));
      for (int k = 0; k < 2; k++)
      for (int j = 2; j <= 4; j++)
      if (n[k][j] == 0)
        env.fail(
          $sformatf(
          "core %0d: no %s record with a %0d-slice first address", c, (k == 0) ? "MISS" : "TRAP", j
          ));
    end
  endtask
endclass
