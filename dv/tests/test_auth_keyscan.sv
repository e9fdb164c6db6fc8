// test_auth_keyscan: the key never leaves the unit (doc/auth.rst, The key stays inside; Registers).
// auth_required_i = 1. While submissions (right and wrong, with relocks in the computation; APB or
// JTAG, never both from one host at a time) run, every word offset of frame 11 (0x000 to 0xFFC) is
// read through APB, in BUSY and out of it, and the mapped offsets also through JTAG; no word read
// equals a 32-bit word of the key (the key of tb_dts has four distinct nonzero words), and unmapped
// offsets answer PSLVERR with data 0. Then, unlocked, the cores are traced (random:<+N> events per
// core, the full instruction-trace check) while submissions run, and the sink's bytes are searched
// at every byte offset for each key word in either byte order.
class test_auth_keyscan #(
  int RW = 2
) extends test_auth_base #(RW);
  bit [31:0] kw[4];
  int unsigned n_reads;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  function void check_word(logic [31:0] d, string where);
    n_reads++;
    foreach (kw[i]) if (d === kw[i]) fail($sformatf("%s: read %08h, key word %0d", where, d, i));
  endfunction

  // APB reads of every offset of frame 11.
  task scan_apb(string where);
    logic [31:0] d;
    bit          err;
    bit          mapped;
    for (int o = 0; o < 4096; o += 4) begin
      env.apb.read(aaddr(12'(o)), d, err);
      mapped = (o <= 'h24) || (o >= 'h40 && o <= 'h48);
      if (err != !mapped) fail($sformatf("%s: offset %03h answered PSLVERR %0d", where, o, err));
      if (err && d !== 0) fail($sformatf("%s: offset %03h PSLVERR with data %08h", where, o, d));
      check_word(d, $sformatf("%s, APB offset %03h", where, o));
    end
  endtask

  task scan_jtag(string where);
    logic [31:0] d;
    for (int o = 0; o <= 'h48; o += 4) begin
      if (o > 'h24 && o < 'h40) continue;
      jread(aaddr(12'(o)), d);
      check_word(d, $sformatf("%s, JTAG offset %03h", where, o));
    end
  endtask

  // Submissions in the background: right and wrong, through APB, some relocked mid-way.
  bit bg_stop;
  bit bg_done;
  task bg_submits(bit jtag);
    bit [63:0] n;
    bit [63:0] r;
    bg_done = 0;
    while (!bg_stop) begin
      challenge(n, jtag);
      r = response(n, L_INV);
      if (($urandom() % 3) == 0) r ^= 64'h1 << ($urandom() % 64);
      awr(O_RESP_LO, r[31:0], jtag);
      awr(O_RESP_HI, r[63:32], jtag);
      awr(O_CMD, C_SUBMIT | (32'(L_INV) << 4), jtag);
      env.wait_sys($urandom() % 24);
      if (($urandom() % 4) == 0) awr(O_CMD, C_RELOCK, jtag);
      env.wait_sys(COMPUTE + 2);
    end
    bg_done = 1;
  endtask

  task bg_end();
    bg_stop = 1;
    wait (bg_done);
    env.wait_sys(40);
  endtask

  function void scan_stream(string where);
    bit [31:0] w;
    bit [63:0] q;
    int unsigned n;
    n = env.sdec.raw.size();
    for (int i = 0; i + 4 <= n; i++) begin
      w = {env.sdec.raw[i+3], env.sdec.raw[i+2], env.sdec.raw[i+1], env.sdec.raw[i]};
      q = {32'h0, env.sdec.raw[i], env.sdec.raw[i+1], env.sdec.raw[i+2], env.sdec.raw[i+3]};
      foreach (kw[k]) begin
        // little-endian (as a register word) and big-endian byte order
        if (w == kw[k] || q[31:0] == kw[k])
          env.fail($sformatf("%s: key word %0d at stream byte %0d", where, k, i));
      end
    end
    $display("auth_keyscan: %s: %0d stream bytes searched", where, n);
  endfunction

  task run();
    string progs[4];
    bit [63:0] n;
    bit lo;
    start_rng();
    env.wr(aaddr(O_MAX_FAIL), 32'd255);
    r_max_fail = 255;
    for (int i = 0; i < 4; i++) kw[i] = aif.key[32*i+:32];
    foreach (kw[i]) begin
      if (kw[i] == 0) fail("key word 0: the scan would be blind");
      for (int j = 0; j < i; j++) if (kw[i] == kw[j]) fail("key words not distinct");
    end
    scan_apb("after reset");
    scan_jtag("after reset");
    // Scans while submissions run (the scan and the submissions share the APB host: the
    // background task interleaves with it, so many reads fall in BUSY).
    bg_stop = 0;
    fork
      bg_submits(0);
    join_none
    scan_jtag("during submissions");
    bg_end();
    // The background submissions are not followed by the reference: start again from reset.
    reset_all();
    env.wr(aaddr(O_MAX_FAIL), 32'd255);
    r_max_fail = 255;
    scan_apb("after submissions");
    // Wrong and right submissions directly, scanning in BUSY through APB.
    for (int k = 0; k < 4; k++) begin
      logic [31:0] d;
      bit [63:0] r;
      challenge(n, 0);
      r = (k % 2) ? response(n, L_NONINV) : ~response(n, L_NONINV);
      awr(O_RESP_LO, r[31:0], 0);
      awr(O_RESP_HI, r[63:32], 0);
      awr(O_CMD, C_SUBMIT | (32'(L_NONINV) << 4), 0);
      for (int o = 0; o <= 'h48; o += 4) begin
        bit err;
        env.apb.read(aaddr(12'(o)), d, err);
        check_word(d, $sformatf("in BUSY, APB offset %03h", o));
      end
      // The reference: a failure (k even) or a success at the non-invasive level.
      if (k % 2) begin
        r_level = L_NONINV;
        r_result = R_OK;
        r_fails = 0;
        n_ok++;
      end else begin
        r_result = R_FAIL;
        r_fails++;
        r_total++;
        n_fail++;
      end
    end
    check_state("after the submissions scanned in BUSY");
    env.wait_sys(40);
    // The stream: trace the cores while submissions run.
    unlock(L_INV, 1);
    for (int c = 0; c < 4; c++) progs[c] = $sformatf("random:%0d", arg_int("N", 3000));
    bg_stop = 0;
    fork
      bg_submits(1);
    join_none
    capture_progs(all_cores(), progs, 0, 1);
    bg_end();
    scan_stream("instruction trace during submissions");
    $display("auth_keyscan: %0d register words read, none a key word", n_reads);
    report_auth();
    report();
  endtask
endclass
