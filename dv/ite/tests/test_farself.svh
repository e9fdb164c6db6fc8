// test_farself: a MISS whose branch slices are many and whose target needs none (doc/ite.rst,
// stage 3: a miss slices the branch against R and the target against the branch). A branch
// to itself far from R: block P jumps to B (MISS, R = B), B falls through first, B + 4 jumps
// to Q near P and Q back to P (two MISS, R = P); the jump P -> B then HITs (R stays P), and
// at that second arrival B is redefined as a branch to itself: its pair (B, B) is a MISS
// with the branch 3 slices from R (B differs from P in bit 40) or 4 (bit 56) and the target
// 0 slices from the branch. Four pairs stay in the dictionary (DICT_ENTRIES 4 or more). The
// loop then retires as HITs; the model checks every byte, end_epoch the rebuilt pcs.
task automatic test_farself();
  for (int k = 0; k < 2; k++) begin
    bit [PC_W-1:0] p;
    bit [PC_W-1:0] b;
    bit [PC_W-1:0] q;
    p = {32'h0000_0012, $urandom()} & ~64'hFFF;
    b = p ^ ((k == 0) ? 64'h0000_0100_0000_0000 : 64'h0100_0000_0000_0000);
    q = p + 64'h200;
    start_epoch(0, $urandom_range(64, 16), p, 0, 1);
    stim.p_trap = 0;
    stim.def_block(p, 2, ITYPE_JUMP, b, 100, -1);
    stim.def_block(b, 1, ITYPE_BR_T, b, 100, 0);  // iters 0: not taken
    stim.def_block(b + 4, 2, ITYPE_JUMP, q, 100, -1);
    stim.def_block(q, 2, ITYPE_JUMP, p, 100, -1);
    // hold when the next pc is B the second time (after the HIT of P -> B)
    stim.stop_pc = b;
    stim.stop_visits = 2;
    stim.hold = 0;
    quiet = 0;
    wait_hold();
    stim.def_block(b, 1, ITYPE_BR_T, b, 100, 1);  // taken once, then falls through
    stim.hold = 0;
    run_random(300);
    end_epoch();
  end
endtask
