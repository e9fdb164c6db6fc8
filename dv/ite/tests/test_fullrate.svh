// test_fullrate: a stream at full rate from the enable (every slot filled, no bubble, the
// output always ready) that opens with a one-instruction loop of taken branches, then an
// indirect jump, then random code at full rate. At RETIRE_WIDTH 2 each slot of the loop
// completes an event, twice the compressor's rate, so the record buffer fills with no
// backpressure and overflows (doc/ite.rst, Latency and throughput). The model checks every
// record, the OVERFLOW counts and the restarting SYNC_STARTs; end_epoch compares the rebuilt
// pcs with the driven ones, segment 0 from the first driven pc (doc/stream.rst, When a SYNC
// is emitted: no OVERFLOW precedes the first SYNC_START, so no retirement after the enable
// may be missing). After the drain the first rebuilt pc must be the loop's. Round 0 has 31
// iterations (30 taken, one not taken), the stream that top_random_fullrate_m drives on
// core 1; round 1 has 100, which must overflow at two retirements per cycle; the others draw
// the count.
task automatic test_fullrate();
  for (int r = 0; r < 8; r++) begin
    bit [PC_W-1:0] a;
    int iters;
    a = {32'h0000_0000, 16'h8000 + 16'($urandom_range(255)), 16'h1000};
    iters = (r == 0) ? 30 : (r == 1) ? 99 : $urandom_range(120, 3);
    start_epoch(1024, $urandom_range(64, 8), a, 0, 1);
    stim.p_bubble = 0;
    stim.p_hole = 0;
    stim.p_trap = 0;
    stim.def_block(a, 1, ITYPE_BR_T, a, 100, iters);
    stim.def_block(a + 4, 1, ITYPE_JUMP_IND, a + 64'h0126_d700, 100, -1);
    ready_pct = 100;
    quiet = 0;
    wait_cycles(iters / int'(RETIRE_WIDTH) + 4);
    stim.p_trap = 10;
    wait_cycles($urandom_range(400, 100));
    end_epoch();
    if (r == 1 && RETIRE_WIDTH > 1 && model.n_ovf_msgs == 0)
      fail("a 100-iteration one-instruction loop at full rate did not overflow");
    if (dec.pcs.size() == 0 || dec.pcs[0] != a)
      fail($sformatf(
           "first rebuilt pc %h, the first pc retired after the enable is %h",
           (dec.pcs.size() != 0) ? dec.pcs[0] : 64'h0,
           a
           ));
  end
endtask
