// test_kernel: commit-log programs (+PROGS=<a,b,...>) one after the other, each on every core
// of +CORES=<mask> at once at full rate (RETIRE_WIDTH retirements per cycle, no bubbles), one
// capture each. The sink is read while it captures (+PIECE events per core between reads), so
// the whole trace is checked whatever its size: each core's rebuilt pc sequence must equal
// its commit log exactly, with no OVERFLOW, and every packet must match the reference model.
// A program named random:<n> is a synthetic stream (retire_bfm.gen_random): its
// one-instruction loops of taken branches complete an event in every slot, more records per
// cycle than the compressor takes (doc/ite.rst, Latency and throughput), so at full rate it
// may overflow; its segments are then checked around each OVERFLOW and its counts by the
// model, and only commit logs must be traced without OVERFLOW.
// Figures, per program: FIGURE bits_per_instr_<prog><+FIG_SUFFIX>, all bytes the sink stored
// in that capture (chunk ID bytes, packets with the SYNC packets, padding, sync frames) times
// eight over the instructions retired on all its cores; with +AVG=1 also
// FIGURE bits_per_instr_avg<+FIG_SUFFIX>, their mean (not printed for one program, whose
// figure it is), which must be under 2.0 unless +TARGET=0. A program named loop20k on four cores at two retirements per cycle is the
// no-overflow target: FIGURE no_overflow_packets, which must be 0.
class test_kernel #(
  int RW = 2
) extends dts_test #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    string items[$];
    string sfx;
    bit [3:0] mask;
    int unsigned piece;
    real sum;
    split(arg_str("PROGS", "crc32"), items);
    mask = arg_int("CORES", 15) & all_cores();
    piece = arg_int("PIECE", 2048);
    sfx = arg_str("FIG_SUFFIX", "");
    if (items.size() == 0 || mask == 0) env.fail("no program or no core selected");
    sum = 0.0;
    foreach (items[p]) begin
      string progs[4];
      real bytes;
      real bits;
      longint n_instr;
      int unsigned novf;
      for (int c = 0; c < env.num_cores; c++) begin
        progs[c] = items[p];
        env.rt[c].fill_pct   = 100;
        env.rt[c].bubble_pct = 0;
      end
      capture_progs(mask, progs, piece, 1);
      bytes = 0.0;
      n_instr = 0;
      novf = 0;
      for (int c = 0; c < env.num_cores; c++) begin
        if (!mask[c]) continue;
        bytes += env.sdec.share_of(c);
        n_instr += env.exp[c].pcs.size();
        novf += env.idec[c].n_overflow;
        $display("core %0d: %s, %.3f bits per retired instruction (its share of the sink)", c,
                 items[p], env.bits_per_instr(c));
      end
      // Only the cores are traced. The system source answers the stop's flush with SYNC by a
      // PKT_SYNC, also while disabled (doc/sys_src.rst, Flush): that, and nothing else, may be
      // in its chunks.
      for (int s = env.num_cores; s < 8; s++)
      if (env.sdec.chunk_bytes[s] != 0)
        env.fail($sformatf(
                 "%0d bytes of source %0d, which is not traced", env.sdec.chunk_bytes[s], s));
      foreach (env.sdec.pkts[8][k]) begin
        if (env.sdec.pkts[8][k].ptype != idl_pkg::PKT_SYNC)
          env.fail($sformatf(
                   "system source packet %s in a capture that does not enable it",
                   env.sdec.pkts[8][k].type_name()
                   ));
      end
      bits = 8.0 * bytes / real'(n_instr);
      $display("%s: %0d sink bytes, %0d sync frames, %0d instructions on %0d core(s)", items[p],
               env.sdec.raw.size(), env.sdec.sync_frames, n_instr, $countones(mask));
      $display("FIGURE bits_per_instr_%s%s %.3f", items[p], sfx, bits);
      sum += bits;
      if (items[p] == "loop20k" && env.num_cores == 4 && mask == 4'hF && RW == 2)
        $display("FIGURE no_overflow_packets %0d", novf);
      if (novf != 0 && items[p].substr(0, 6) != "random:")
        env.fail($sformatf(
                 "%s: %0d OVERFLOW packets; a commit log must be traced whole", items[p], novf));
      env.disable_cores(mask);
    end
    if (arg_int("AVG", 0) != 0) begin
      real avg;
      avg = sum / real'(items.size());
      // With one program the mean is that program's figure, printed above.
      if (items.size() > 1) $display("FIGURE bits_per_instr_avg%s %.3f", sfx, avg);
      if (arg_int("TARGET", 1) != 0 && avg >= 2.0)
        env.fail($sformatf("average %.3f bits per retired instruction, target under 2.0", avg));
    end
  endtask
endclass
