// test_thrash: a ring of DICT_ENTRIES + 1 jumps misses every time under FIFO replacement; a
// ring of DICT_ENTRIES jumps hits after its first round; chains of fresh one-instruction
// self loops repeat the pair just inserted back-to-back (hit on the entry written in the
// same or the previous cycle: forwarding from stage 3 to stage 2). Ring blocks are two
// instructions long and 40% of the slots are empty, so that the event rate stays near
// the compressor's one record per cycle and the dictionary is not reset by overflows.
task automatic test_thrash();
  bit [PC_W-1:0] a;
  int k;
  a = 64'h0000_0000_2000_0000;
  start_epoch(0, $urandom_range(64, 8), a);
  stim.p_trap = 0;
  stim.p_hole = 0;
  stim.p_bubble = 40;
  // ring of DICT_ENTRIES + 1 blocks, 60 rounds, then it exits into the ring of DICT_ENTRIES
  k = DICT_ENTRIES + 1;
  for (int i = 0; i < k; i++) begin
    bit [PC_W-1:0] s;
    bit [PC_W-1:0] t;
    s = a + 64'(i) * 64'h1_0000;
    t = (i == k - 1) ? a : a + 64'(i + 1) * 64'h1_0000;
    if (i == k - 1) stim.def_block(s, 1, ITYPE_BR_T, t, 100, 60);
    else stim.def_block(s, 2, ITYPE_JUMP, t, 100, -1);
  end
  // fall-through of the last block: ring of DICT_ENTRIES
  begin
    bit [PC_W-1:0] b;
    b = a + 64'(k - 1) * 64'h1_0000 + 4;
    for (int i = 0; i < int'(DICT_ENTRIES); i++) begin
      bit [PC_W-1:0] s;
      bit [PC_W-1:0] t;
      s = b + 64'(i) * 64'h100;
      t = (i == int'(DICT_ENTRIES) - 1) ? b : b + 64'(i + 1) * 64'h100;
      if (i == int'(DICT_ENTRIES) - 1) stim.def_block(s, 2, ITYPE_BR_T, t, 100, 60);
      else stim.def_block(s, 2, ITYPE_JUMP, t, 100, -1);
    end
    // fall-through: chain of 300 fresh self loops of 1 to 6 iterations
    b = b + 64'(DICT_ENTRIES - 1) * 64'h100 + 8;
    for (int i = 0; i < 300; i++) begin
      stim.def_block(b, 1, ITYPE_BR_T, b, 100, $urandom_range(6, 1));
      b += 4;
    end
    stim.def_block(b, 1, ITYPE_JUMP, a, 100, -1);
  end
  ready_pct = 100;
  wait_cycles(8000 * scale);
  stim.p_bubble = 60;
  ready_pct = 70;
  wait_cycles(8000 * scale);
  end_epoch();
endtask
