// test_filter_rand: every instruction filter at once, random (doc/filter.rst), at the top
// level: random streams (retire_bfm.gen_random: loops, branches, traps, privilege changes)
// under random ranges over their pcs, privilege masks, start and stop points at pcs they
// retire (range 0 always an include range over a stretch of them, M always traced, so that
// every capture traces something), at full rate (they may overflow: the segments are then
// checked around each
// OVERFLOW and the counts by the model), +N captures (default 6) of +LEN events per core
// (default 6000), with bubbles.
class test_filter_rand #(
  int RW = 2
) extends test_filter_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    bit [3:0] mask;
    read_cfg();
    mask = all_cores();
    for (int n = 0; n < int'(arg_int("N", 6)); n++) begin
      bit [63:0] rl[4];
      bit [63:0] rh[4];
      bit [63:0] pcs[$];
      bit [31:0] ctrl;
      bit [1:0] ssc;
      // the streams first (their pcs choose the filter), the filters with the encoders off
      for (int c = 0; c < env.num_cores; c++) begin
        env.rt[c].gen_random(int'(arg_int("LEN", 6000)), env.seed * 97 + 7 * n + c + 1);
        env.rt[c].fill_pct = $urandom_range(100, 60);
        env.rt[c].bubble_pct = $urandom_range(20, 0);
      end
      foreach (env.rt[0].events[e])
      if (env.rt[0].events[e].itype < idl_pkg::ITYPE_EXC) pcs.push_back(env.rt[0].events[e].pc);
      for (int r = 0; r < 4; r++) begin
        rl[r] = pcs[$urandom_range(pcs.size() - 1)];
        rh[r] = rl[r] + 64'(4 * $urandom_range(200));
        if ($urandom_range(7) == 0) rh[r] = rl[r] - 4;
      end
      // range 0 an include range on a stretch of retired pcs and M in the privilege mask (the
      // streams start in M): every capture traces something
      rh[0] = rl[0] + 64'(4 * $urandom_range(2000, 200));
      ctrl = {16'd0, 4'($urandom()) & 4'hE, 4'($urandom()) | 4'h1, 4'hF, 1'b0,
              ($urandom_range(1) ? 3'b111 : 3'($urandom()) | 3'b100)};
      ssc = 2'($urandom());
      ite_filters(mask, ctrl, ssc, pcs[$urandom_range(pcs.size()-1)], pcs[$urandom_range(
                  pcs.size()-1)], rl, rh);
      $display("capture %0d: FILT_CTRL %08h SS_CTRL %0d", n, ctrl, ssc);
      capture_filtered(mask, 1, 2048);
    end
    ite_filters_reset(mask);
    $display("FIGURE filter_rand_traced_pcs %0d", n_traced);
    $display("FIGURE filter_rand_cut_pcs %0d", n_cut);
  endtask
endclass
