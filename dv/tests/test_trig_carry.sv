// test_trig_carry: a reloading counter fed by a comparator that hits on every retirement slot
// (doc/trig.rst, Counters: the events of a terminal-count cycle past the count are carried
// into the reloaded count). Comparator 0 matches a pc range on core 0 that every slot of the
// run retires in; counter 0 counts its hits with RELOAD set and period N; counter 1 counts
// counter 0's terminal counts (EVT_TC0, no reload, from a large count). With two slots (main)
// both slots of every cycle hit; the smallest configuration has one slot, so there each core
// cycle brings one hit (several core cycles' hits still reach one system cycle together).
// Per round (+ROUNDS, default 3): N drawn from 122 to 200, larger than the most hits one
// system cycle can bring (the hit count crossing carries at most 121, doc/trig.rst), so the
// spec makes the count exact; a random number of cycles, every slot valid. Checks, from the
// number H of slots driven: CMP_HITS_0 = H; periods counted by counter 1 = floor(H / N);
// CNT_VALUE_0 = N - (H mod N).
class test_trig_carry #(
  int RW = 2
) extends test_trig_base #(RW);
  localparam logic [63:0] BASE = 64'h0000_0000_2000_0000;
  localparam bit [31:0] TC_START = 32'd1_000_000;

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int unsigned rounds = arg_int("ROUNDS", 3);
    bit [63:0] pc;
    logic [31:0] d;
    // Comparator 0: pcs in [BASE, BASE + 1 MiB) of core 0.
    set_cmp(0, cmp_cfg(
            idl_sys_model_pkg::CMODE_IN, idl_sys_model_pkg::CSRC_PC, 0, BASE, BASE + 64'h000F_FFFF
            ));
    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned n_per;
      int unsigned cycles;
      int unsigned h;
      int unsigned periods;
      n_per  = $urandom_range(122, 200);
      cycles = $urandom_range(1500, 2500);
      set_cnt(0, idl_sys_model_pkg::EVT_CMP0, 1, 1, n_per);
      set_cnt(1, idl_sys_model_pkg::EVT_TC0, 1, 0, TC_START);
      // Armed with no trigger condition: the counters count, the trigger never fires.
      set_trig(0, 0, 0, 3, 1);
      env.wait_sys(20);
      env.rt[0].clear();
      pc = BASE;
      h = cycles * RW;
      for (int unsigned i = 0; i < h; i++) begin
        env.rt[0].push(pc, idl_pkg::ITYPE_SEQ, idl_pkg::PRIV_M, 8'h00);
        pc += 4;
      end
      drive_core(0);
      env.wait_sys(200);
      periods = h / n_per;
      trd(cmp_ofs(0, 6), d);
      if (d != h) env.fail($sformatf("round %0d: CMP_HITS_0 %0d, %0d slots driven", r, d, h));
      trd(cnt_ofs(1, 2), d);
      if (TC_START - d != periods)
        env.fail($sformatf(
                 "round %0d: %0d periods counted (period %0d) for %0d hits, expected %0d",
                 r,
                 TC_START - d,
                 n_per,
                 h,
                 periods
                 ));
      trd(cnt_ofs(0, 2), d);
      if (d != n_per - (h % n_per))
        env.fail($sformatf(
                 "round %0d: CNT_VALUE_0 %0d after %0d hits at period %0d, expected %0d",
                 r,
                 d,
                 h,
                 n_per,
                 n_per - (h % n_per)
                 ));
      $display("%s: round %0d: %0d hits (%0d per core cycle), period %0d: %0d periods, exact",
               name, r, h, RW, n_per, periods);
      disarm();
      // CMP_HITS restarts at the comparator's enable.
      set_cmp(0, cmp_cfg(
              idl_sys_model_pkg::CMODE_IN, idl_sys_model_pkg::CSRC_PC, 0, BASE, BASE + 64'h000F_FFFF
              ));
    end
  endtask
endclass
