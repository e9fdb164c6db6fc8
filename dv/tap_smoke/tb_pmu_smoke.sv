// tb_pmu_smoke: smoke bench of the performance monitor (not a CI test; the
// monitor's tests are written from doc/pmu.rst by the verification team). Random tracker
// events on evt; windows, bounds and thresholds programmed through the register port;
// START, SNAPSHOT (with and without CLEAR) and STOP during traffic; every snapshot register
// read back and compared with counts built from doc/pmu.rst; win_hit_o and lat_over_o
// compared in every cycle. Plusargs: +seed=N, +rounds=N.
module tb_pmu_smoke;
  import idl_pkg::*;

  parameter int unsigned HIST_BINS = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  idl_axi_evt_if evt ();
  idl_reg_if regs ();
  logic [NUM_WIN-1:0] win_hit;
  logic lat_over;
  logic cnt_ovf;
  logic idle;

  idl_pmu #(
    .HIST_BINS(HIST_BINS)
  ) u_pmu (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .evt       (evt),
    .niden_i   (1'b1),  // non-invasive debug enabled (doc/auth.rst)
    .regs      (regs),
    .win_hit_o (win_hit),
    .lat_over_o(lat_over),
    .cnt_ovf_o (cnt_ovf),
    .idle_o    (idle)
  );

  // ---------------------------------------------------------------------------------------
  // Model (doc/pmu.rst, Counting rules and Command timing)
  // ---------------------------------------------------------------------------------------
  longint unsigned base[NUM_WIN];
  longint unsigned limit[NUM_WIN];
  int              rd_bound[HIST_BINS-1];
  int              wr_bound[HIST_BINS-1];
  int              rd_thr;
  int              wr_thr;
  bit              running = 0;
  bit              sat = 1;          // PMU_CTRL.SAT
  bit              ovf_cycle = 0;    // overflow flag of CYCLE
  bit              snap_ovf_cycle = 0;
  bit              ovf_phase = 0;    // cnt_ovf_o pulses are expected
  int              n_cnt_ovf = 0;
  localparam longint unsigned CYC_MAX = 48'hFFFF_FFFF_FFFF;

  typedef struct {
    longint unsigned rd_count[NUM_WIN];
    longint unsigned wr_count[NUM_WIN];
    longint unsigned rd_bytes[NUM_WIN];
    longint unsigned wr_bytes[NUM_WIN];
    longint unsigned rd_hist[HIST_BINS];
    longint unsigned wr_hist[HIST_BINS];
    longint unsigned rd_untrk;
    longint unsigned wr_untrk;
    longint unsigned cycle;
    int              rd_peak;
    int              wr_peak;
  } counts_t;

  counts_t live;
  counts_t snap;
  bit exp_hit[int][NUM_WIN];
  bit exp_lat[int];
  int cyc = 0;
  int errors = 0;

  function automatic int bin_of(int lat, bit rd);
    int n = 0;
    for (int i = 0; i < HIST_BINS - 1; i++) begin
      if (lat >= (rd ? rd_bound[i] : wr_bound[i])) n++;
    end
    return n;
  endfunction

  function automatic bit in_win(longint unsigned a, int w);
    return (a >= base[w]) && (a <= limit[w]);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Register access (idl_reg_if host), driven on the falling edge
  // ---------------------------------------------------------------------------------------
  bit cmd_pending = 0;  // a PMU_CMD write is accepted in this cycle
  int cmd_bits = 0;

  task automatic reg_access(input bit we, input int ofs, input int data, output int rdata,
                            output bit err);
    @(negedge clk);
    regs.req = 1;
    regs.we = we;
    regs.addr = 12'(ofs);
    regs.wdata = data;
    regs.wstrb = 4'hF;
    if (we && ofs == 'h004) begin
      cmd_pending = 1;
      cmd_bits = data;
    end
    @(posedge clk);
    while (!regs.ack) @(posedge clk);
    rdata = regs.rdata;
    err = regs.err;
    @(negedge clk);
    regs.req = 0;
  endtask

  task automatic wr(int ofs, int data);
    int rd;
    bit e;
    reg_access(1, ofs, data, rd, e);
    if (e) begin
      errors++;
      $display("ERROR: write 0x%03x answered err", ofs);
    end
  endtask

  task automatic rd_chk(int ofs, longint unsigned exp, string what);
    int rd;
    bit e;
    reg_access(0, ofs, 0, rd, e);
    if (e || rd != int'(exp)) begin
      errors++;
      if (errors < 30)
        $display(
          "ERROR: %s (0x%03x) = %0d, expected %0d%s", what, ofs, rd, int'(exp), e ? " (err)" : ""
        );
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Traffic and model, one step per cycle on the falling edge
  // ---------------------------------------------------------------------------------------
  bit traffic = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      // the events of this cycle
      evt.rd_start_valid = traffic && ($urandom_range(0, 2) == 0);
      evt.wr_start_valid = traffic && ($urandom_range(0, 2) == 0);
      evt.rd_done_valid = traffic && ($urandom_range(0, 2) == 0);
      evt.wr_done_valid = traffic && ($urandom_range(0, 2) == 0);
      evt.rd_start_tracked = 1'($urandom_range(0, 5) != 0);
      evt.wr_start_tracked = 1'($urandom_range(0, 5) != 0);
      evt.rd_start_txn.addr = AXI_ADDR_W'($urandom_range(0, 'h3000));
      evt.wr_start_txn.addr = AXI_ADDR_W'($urandom_range(0, 'h3000));
      evt.rd_done_txn.addr = AXI_ADDR_W'($urandom_range(0, 'h3000));
      evt.wr_done_txn.addr = AXI_ADDR_W'($urandom_range(0, 'h3000));
      evt.rd_done_bytes = TXN_BYTES_W'($urandom_range(1, 2048));
      evt.wr_done_bytes = TXN_BYTES_W'($urandom_range(0, 2048));
      evt.rd_done_lat = TXN_LAT_W'($urandom_range(1, 300));
      evt.wr_done_lat = TXN_LAT_W'($urandom_range(1, 300));
      evt.rd_occ = TXN_OCC_W'($urandom_range(0, 16));
      evt.wr_occ = TXN_OCC_W'($urandom_range(0, 16));
      // count them
      if (running) begin
        if (live.cycle == CYC_MAX) begin
          ovf_cycle = 1;
          if (!sat) live.cycle = 0;
        end else begin
          live.cycle++;
        end
        if (evt.rd_start_valid && !evt.rd_start_tracked) live.rd_untrk++;
        if (evt.wr_start_valid && !evt.wr_start_tracked) live.wr_untrk++;
        if (int'(evt.rd_occ) > live.rd_peak) live.rd_peak = evt.rd_occ;
        if (int'(evt.wr_occ) > live.wr_peak) live.wr_peak = evt.wr_occ;
        for (int w = 0; w < NUM_WIN; w++) begin
          exp_hit[cyc+1][w] = (evt.rd_start_valid && in_win(evt.rd_start_txn.addr, w)) ||
            (evt.wr_start_valid && in_win(evt.wr_start_txn.addr, w));
          if (evt.rd_done_valid && in_win(evt.rd_done_txn.addr, w)) begin
            live.rd_count[w]++;
            live.rd_bytes[w] += evt.rd_done_bytes;
          end
          if (evt.wr_done_valid && in_win(evt.wr_done_txn.addr, w)) begin
            live.wr_count[w]++;
            live.wr_bytes[w] += evt.wr_done_bytes;
          end
        end
        if (evt.rd_done_valid) live.rd_hist[bin_of(evt.rd_done_lat, 1)]++;
        if (evt.wr_done_valid) live.wr_hist[bin_of(evt.wr_done_lat, 0)]++;
        exp_lat[cyc+1] = (evt.rd_done_valid && int'(evt.rd_done_lat) > rd_thr) ||
                         (evt.wr_done_valid && int'(evt.wr_done_lat) > wr_thr);
      end
      // then the command accepted in this cycle
      if (cmd_pending) begin
        if (cmd_bits[3]) begin
          snap = live;
          snap_ovf_cycle = ovf_cycle;
        end
        if (cmd_bits[2]) begin
          live = '{default: 0};
          ovf_cycle = 0;
        end
        if (cmd_bits[1]) running = 0;
        else if (cmd_bits[0]) running = 1;
        cmd_pending = 0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int w = 0; w < NUM_WIN; w++) begin
        bit e;
        e = exp_hit.exists(cyc) ? exp_hit[cyc][w] : 1'b0;
        if (win_hit[w] !== e) begin
          errors++;
          if (errors < 30) $display("ERROR cycle %0d: win_hit[%0d] = %0d", cyc, w, win_hit[w]);
        end
      end
      if (lat_over !== (exp_lat.exists(cyc) ? exp_lat[cyc] : 1'b0)) begin
        errors++;
        if (errors < 30) $display("ERROR cycle %0d: lat_over = %0d", cyc, lat_over);
      end
      if (cnt_ovf === 1'b1) n_cnt_ovf++;
      if (cnt_ovf !== 1'b0 && !ovf_phase) begin
        errors++;
        $display("ERROR cycle %0d: cnt_ovf", cyc);
      end
      cyc <= cyc + 1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Readout of the whole snapshot
  // ---------------------------------------------------------------------------------------
  task automatic check_snapshot();
    rd_chk('h100, snap.cycle & 'hFFFF_FFFF, "CYCLE_LO");
    rd_chk('h104, snap.cycle >> 32, "CYCLE_HI");
    rd_chk('h108, snap.rd_peak | (snap.wr_peak << 16), "PEAK");
    rd_chk('h10C, snap_ovf_cycle << 14, "SNAP_OVF");
    rd_chk('h110, snap.rd_untrk, "RD_UNTRK");
    rd_chk('h114, snap.wr_untrk, "WR_UNTRK");
    for (int w = 0; w < NUM_WIN; w++) begin
      rd_chk('h120 + 'h18 * w, snap.rd_count[w], $sformatf("RD_COUNT[%0d]", w));
      rd_chk('h124 + 'h18 * w, snap.wr_count[w], $sformatf("WR_COUNT[%0d]", w));
      rd_chk('h128 + 'h18 * w, snap.rd_bytes[w] & 'hFFFF_FFFF, $sformatf("RD_BYTES_LO[%0d]", w));
      rd_chk('h12C + 'h18 * w, snap.rd_bytes[w] >> 32, $sformatf("RD_BYTES_HI[%0d]", w));
      rd_chk('h130 + 'h18 * w, snap.wr_bytes[w] & 'hFFFF_FFFF, $sformatf("WR_BYTES_LO[%0d]", w));
      rd_chk('h134 + 'h18 * w, snap.wr_bytes[w] >> 32, $sformatf("WR_BYTES_HI[%0d]", w));
    end
    for (int k = 0; k < HIST_BINS; k++) begin
      rd_chk('h180 + 4 * k, snap.rd_hist[k], $sformatf("RD_HIST[%0d]", k));
      rd_chk('h1C0 + 4 * k, snap.wr_hist[k], $sformatf("WR_HIST[%0d]", k));
    end
  endtask

  initial begin
    int seed = 1;
    int rounds = 6;
    int rdv;
    bit e;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rounds=%d", rounds));
    void'($urandom(seed));
    regs.req = 0;
    regs.we = 0;
    regs.addr = '0;
    regs.wdata = '0;
    regs.wstrb = '0;
    live = '{default: 0};
    snap = '{default: 0};
    repeat (3) @(posedge clk);
    rst_n = 1;
    // reset values and errors
    rd_chk('h000, 1, "CTRL reset");
    rd_chk('h010, 'hFFFF, "RD_LAT_THRESH reset");
    rd_chk('h028, 'hFFFF_FFFF, "WIN_LIMIT_LO reset");
    rd_chk('h080, 16, "RD_BOUND[0] reset");
    reg_access(1, 'h100, 1, rdv, e);
    if (!e) begin
      errors++;
      $display("ERROR: write to a snapshot register did not answer err");
    end
    reg_access(0, 'h180 + 4 * HIST_BINS, 0, rdv, e);
    if (HIST_BINS < 16 && !e) begin
      errors++;
      $display("ERROR: read of an absent bin did not answer err");
    end
    // configuration
    for (int w = 0; w < NUM_WIN; w++) begin
      base[w] = $urandom_range(0, 'h1800);
      limit[w] = base[w] + $urandom_range(0, 'h1800);
      wr('h020 + 16 * w, int'(base[w]));
      wr('h024 + 16 * w, 0);
      wr('h028 + 16 * w, int'(limit[w]));
      wr('h02C + 16 * w, 0);
    end
    for (int i = 0; i < HIST_BINS - 1; i++) begin
      rd_bound[i] = (i == 3) ? 5 : 10 + 17 * i;  // one bound out of order
      wr_bound[i] = 20 * (i + 1);
      wr('h080 + 4 * i, rd_bound[i]);
      wr('h0C0 + 4 * i, wr_bound[i]);
    end
    rd_thr = 150;
    wr_thr = 200;
    wr('h010, rd_thr);
    wr('h014, wr_thr);
    wr('h000, 'h3F);  // SAT, all windows, latency events, EN
    traffic = 1;
    wr('h004, 'h1);  // START
    for (int r = 0; r < rounds; r++) begin
      repeat ($urandom_range(50, 400)) @(posedge clk);
      wr('h004, (r % 2) ? 'hC : 'h8);  // SNAPSHOT, every second one with CLEAR
      check_snapshot();
    end
    wr('h004, 'hA);  // STOP and SNAPSHOT
    repeat (20) @(posedge clk);
    wr('h004, 'h8);  // SNAPSHOT while stopped: no change
    check_snapshot();
    traffic = 0;
    // overflow of CYCLE, saturating then wrapping: the counter is forced near its largest
    // value while stopped (no increment then), so the model starts from the same value
    ovf_phase = 1;
    for (int pass = 0; pass < 2; pass++) begin
      sat = (pass == 0);
      wr('h000, sat ? 'h3F : 'h3E);
      wr('h004, 'h4);  // CLEAR
      @(negedge clk);
      force u_pmu.u_count.u_cycle.cnt_q = CYC_MAX - 4;
      @(negedge clk);
      release u_pmu.u_count.u_cycle.cnt_q;
      live.cycle = CYC_MAX - 4;
      n_cnt_ovf = 0;
      wr('h004, 'h1);  // START
      repeat (12) @(posedge clk);
      wr('h004, 'hA);  // STOP and SNAPSHOT
      repeat (4) @(posedge clk);
      check_snapshot();
      rd_chk('h00C, 1 << 14, "PMU_OVF live");
      // every running cycle at the largest value overflows: with SAT the counter stays there
      if (n_cnt_ovf == 0) begin
        errors++;
        $display("ERROR: no cnt_ovf_o pulse in overflow pass %0d", pass);
      end
      $display("FIGURE pmu_smoke overflow pass %0d (%s): CYCLE %0h, cnt_ovf_o pulses %0d", pass,
               sat ? "saturate" : "wrap", snap.cycle, n_cnt_ovf);
    end
    if (idle !== 1'b0) begin
      errors++;
      $display("ERROR: idle_o high while enabled");
    end
    $display("FIGURE pmu_smoke snapshots checked %0d, read count in window 0 at the last %0d",
             rounds + 1, snap.rd_count[0]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
