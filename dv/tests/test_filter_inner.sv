// test_filter_inner: the figure of bits per retired traced instruction with a range filter
// that keeps only the inner loop of each kernel (+PROGS, default crc32,fir,matmul,sort,fsm,
// memcpy). The inner loop is found by the test in the program's disassembly
// (build/cases/<prog>.dis, objdump -d): of the backward conditional branches (target at or
// below the branch), those whose range [target, branch] holds no other one are innermost;
// of these the one the commit log retires most often is taken, and the range is its
// [target, branch] (inner_loop). Every core runs the kernel at full rate with one include
// range on it; the capture is checked whole (the rebuilt segments are the loop's iterations
// cut from the commit log) and FIGURE filt_<prog>_bits_per_traced_inst prints all bytes the
// sink stored in that capture (chunk ID bytes, packets with the SYNC packets, padding, sync
// frames) times eight over the retired instructions traced on all cores; FIGURE
// filt_<prog>_traced_share the share of retired instructions traced; with more than one
// program FIGURE filt_avg_bits_per_traced_inst their mean. No OVERFLOW is allowed.
class test_filter_inner #(
  int RW = 2
) extends test_filter_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // The inner loop of prog [lo, hi] and the text of main [tlo, thi] from its disassembly,
  // weighted by its commit log (loaded into core 0's BFM).
  task inner_loop(string prog, output bit [63:0] lo, output bit [63:0] hi, output bit [63:0] tlo,
                  output bit [63:0] thi);
    int fd;
    string line;
    bit [63:0] br_pc[$];
    bit [63:0] br_tg[$];
    int unsigned best_n;
    int best;
    string path;
    path = {env.cases_dir, "/", prog, ".dis"};
    fd = $fopen(path, "r");
    if (fd == 0) env.fail($sformatf("cannot open %s (make cases)", path));
    tlo = '1;
    thi = '0;
    while ($fgets(
      line, fd
    ) > 0) begin
      bit [63:0] a;
      bit [31:0] w;
      string mn;
      string ops;
      int n;
      n = $sscanf(line, " %h: %h %s %s", a, w, mn, ops);
      if (n < 3 || a < 64'h1000) continue;
      if (a < tlo) tlo = a;
      if (a > thi) thi = a;
      if (n == 4 && mn.len() >= 3 && mn.substr(0, 0) == "b") begin
        int k;
        bit [63:0] t;
        k = -1;
        for (int i = 0; i < ops.len(); i++) if (ops.substr(i, i) == ",") k = i;
        // (atohex returns a 32-bit integer: the address is read as 64 bits)
        if ($sscanf(ops.substr(k + 1, ops.len() - 1), "%h", t) != 1) t = '1;
        if (t <= a && t >= 64'h1000) begin
          br_pc.push_back(a);
          br_tg.push_back(t);
        end
      end
    end
    $fclose(fd);
    if (br_pc.size() == 0) env.fail($sformatf("%s: no backward branch in %s", prog, path));
    env.load_prog(0, prog);
    best = -1;
    best_n = 0;
    foreach (br_pc[i]) begin
      bit inner;
      int unsigned n;
      inner = 1;
      foreach (br_pc[j]) if (j != i && br_tg[i] <= br_tg[j] && br_pc[j] <= br_pc[i]) inner = 0;
      if (!inner) continue;
      n = 0;
      foreach (env.rt[0].events[e]) if (env.rt[0].events[e].pc == br_pc[i]) n++;
      if (best < 0 || n > best_n) begin
        best = i;
        best_n = n;
      end
    end
    lo = br_tg[best];
    hi = br_pc[best];
    $display("%s: inner loop %016h..%016h (branch retired %0d times), text %016h..%016h", prog, lo,
             hi, best_n, tlo, thi);
  endtask

  virtual task run();
    string progs[$];
    bit [3:0] mask;
    real sum;
    read_cfg();
    mask = all_cores();
    sum = 0.0;
    split(arg_str("PROGS", "crc32,fir,matmul,sort,fsm,memcpy"), progs);
    foreach (progs[p]) begin
      bit [63:0] lo;
      bit [63:0] hi;
      bit [63:0] tlo;
      bit [63:0] thi;
      bit [63:0] rl[4] = '{0, 0, 0, 0};
      bit [63:0] rh[4] = '{0, 0, 0, 0};
      real bytes;
      longint n_tr;
      longint n_all;
      inner_loop(progs[p], lo, hi, tlo, thi);
      rl[0] = lo;
      rh[0] = hi;
      ite_filters(mask, {16'd0, 4'b0000, 4'b0001, 4'hF, 1'b0, 3'b111}, 2'b00, 0, 0, rl, rh);
      for (int c = 0; c < env.num_cores; c++) begin
        env.load_prog(c, progs[p]);
        env.rt[c].fill_pct = 100;
        env.rt[c].bubble_pct = 0;
      end
      capture_filtered(mask, 0, 2048);
      bytes = 0.0;
      n_tr = 0;
      n_all = 0;
      for (int c = 0; c < env.num_cores; c++) begin
        if (!mask[c]) continue;
        bytes += env.sdec.share_of(c);
        n_tr += env.exp[c].pcs.size();
        n_all += env.exp[c].pcs.size() + env.exp[c].n_untraced;
      end
      if (n_tr == 0) env.fail($sformatf("%s: no instruction of the inner loop traced", progs[p]));
      $display("FIGURE filt_%s_bits_per_traced_inst %.3f", progs[p], 8.0 * bytes / real'(n_tr));
      $display("FIGURE filt_%s_traced_share %.3f", progs[p], real'(n_tr) / real'(n_all));
      sum += 8.0 * bytes / real'(n_tr);
    end
    if (progs.size() > 1)
      $display("FIGURE filt_avg_bits_per_traced_inst %.3f", sum / real'(progs.size()));
    ite_filters_reset(mask);
  endtask
endclass
