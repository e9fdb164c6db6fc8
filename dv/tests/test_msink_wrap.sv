// test_msink_wrap: circular wrap of the ring. Random streams of +N=<events> per core (dense
// enough to wrap a +RING=<bytes> ring, default 4096, several times) are captured in mode 0 and
// stopped. Every burst's address must follow the stream offset modulo the ring size (the
// ring restarts at MSINK_BASE), MSINK_STATUS.wrapped must be set with MSINK_FILL at the ring
// size, every ring byte must hold the newest stream byte of its offset, and the ring read
// from MSINK_WPTR (oldest) must decode from its first sync frame with each core's pcs a
// part of what it retired.
class test_msink_wrap #(
  int RW = 2
) extends msink_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    string progs[4];
    bit [3:0] mask;
    int unsigned n;
    setup_agent();
    mask = all_cores();
    size = arg_int("RING", 4096);
    base = 40'h80_0010_0000 - 40'(size);  // the ring ends on a 1 MiB boundary
    n = arg_int("N", 20000);
    for (int c = 0; c < env.num_cores; c++) progs[c] = $sformatf("random:%0d", n);
    mode = 0;
    capture_msink(mask, progs, 1);
    if (env.mem.bursts.size() * 128 < size + size / 2)
      env.fail(
        $sformatf(
        "%0d bursts: less than one and a half rings of %0d bytes", env.mem.bursts.size(), size));
    check_pcs(mask, progs, 0);
  endtask
endclass
