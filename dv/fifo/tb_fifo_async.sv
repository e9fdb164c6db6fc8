// tb_fifo_async: unit test of the dual-clock FIFO idl_fifo_async, written from its port
// description and doc/architecture.rst (power-of-two DEPTH, first-word-fall-through, write
// fill count never below the true fill, read fill count never above it, 4 to 5 read cycles
// from a write to rd_valid_o).
// Phases, all with random valid and ready and a queue-model scoreboard on every word:
//   write clock faster, read clock faster, equal periods with slow phase drift; the full and
//   empty corners (exact capacity, counts at full and empty); write-to-valid latency; the
//   throughput at equal clocks with both sides always ready (words per read cycle, with and
//   without drift); reset of both sides together under traffic, released in a random order
//   at different times, after which the FIFO must be empty and work.
// On every edge: wr_count_o >= true fill, rd_count_o <= true fill, no write accepted while
//   the true fill is DEPTH, rd_valid_o only while the true fill is above zero. The true fill
//   is words accepted minus words taken, counted by this testbench.
// Seeds: +verilator+seed+N (all $urandom draws), or +seed=N. Resets and clock changes happen
//   half a picosecond off the clock grid, so no edge races them.
module tb_fifo_async #(
  parameter int unsigned NUM_CORES       = 4,      // configuration of idl_dts (unused here)
  parameter int unsigned RETIRE_WIDTH    = 2,
  parameter int unsigned NUM_TAPS        = 4,
  parameter int unsigned MAX_OUTSTANDING = 16,
  parameter int unsigned DICT_ENTRIES    = 16,
  parameter int unsigned FUNNEL_W        = 64,
  parameter int unsigned SINK_BYTES      = 32768,
  parameter int unsigned HIST_BINS       = 16,
  parameter int unsigned TP_MAX_W        = 16,     // release 2 (unused here)
  parameter int unsigned DTRACE          = 1,      // release 2 (unused here)
  parameter int unsigned TS_LINK         = 1,      // release 2 (unused here)
  parameter int unsigned AUTH            = 1,      // release 2 (unused here)
  parameter int unsigned FIFO_W          = 16,     // word width under test
  parameter int unsigned FIFO_DEPTH      = 16      // depth under test
);
  timeunit 1ps; timeprecision 100fs;

  localparam int unsigned CW = $clog2(FIFO_DEPTH) + 1;
  localparam int unsigned RANDOM_WORDS = 20000;  // words per random-traffic phase
  localparam int unsigned LAT_SAMPLES = 48;  // single-word latency measurements
  localparam int unsigned TP_CYCLES = 2000;  // read cycles of a throughput window
  localparam int unsigned RESET_ROUNDS = 10;  // resets under traffic
  localparam int unsigned LAT_MAX_SPEC = 5;  // read cycles, doc/architecture.rst
  localparam int unsigned DRAIN_LIMIT = 20000;  // read cycles without a word moved: a hang
  localparam longint WATCHDOG_WR = 5000000;  // write cycles before the run is a hang
  localparam real TP_MIN = 0.95;  // words per cycle at DEPTH >= 16

  typedef enum int {
    RD_RANDOM,  // rd_ready with probability rd_ready_pct
    RD_ALWAYS,  // rd_ready high
    RD_NEVER    // rd_ready low
  } rd_mode_e;

  // ---- clocks and resets ----------------------------------------------------------------
  int unsigned wr_half = 1250;  // write clock half period, ps
  int unsigned rd_high = 1250;  // read clock high time, ps
  int unsigned rd_low  = 1250;  // read clock low time, ps
  logic        wr_clk  = 1'b0;
  logic        rd_clk  = 1'b0;
  logic        wr_rst_n = 1'b0;
  logic        rd_rst_n = 1'b0;

  initial begin
    forever begin
      #(wr_half) wr_clk = 1'b1;
      #(wr_half) wr_clk = 1'b0;
    end
  end

  initial begin
    #($urandom_range(1, 2000));
    forever begin
      #(rd_low) rd_clk = 1'b1;
      #(rd_high) rd_clk = 1'b0;
    end
  end

  // ---- DUT ------------------------------------------------------------------------------
  logic              wr_valid = 1'b0;
  logic              wr_ready;
  logic [FIFO_W-1:0] wr_data = '0;
  logic [CW-1:0]     wr_count;
  logic              rd_valid;
  logic              rd_ready = 1'b0;
  logic [FIFO_W-1:0] rd_data;
  logic [CW-1:0]     rd_count;

  idl_fifo_async #(
    .W    (FIFO_W),
    .DEPTH(FIFO_DEPTH)
  ) u_dut (
    .wr_clk_i  (wr_clk),
    .wr_rst_ni (wr_rst_n),
    .wr_valid_i(wr_valid),
    .wr_ready_o(wr_ready),
    .wr_data_i (wr_data),
    .wr_count_o(wr_count),
    .rd_clk_i  (rd_clk),
    .rd_rst_ni (rd_rst_n),
    .rd_valid_o(rd_valid),
    .rd_ready_i(rd_ready),
    .rd_data_o (rd_data),
    .rd_count_o(rd_count)
  );

  // ---- test state -----------------------------------------------------------------------
  fifo_async_sb #(.W(FIFO_W)) sb = new();
  fifo_async_cfg cfg = new();

  longint   n_wr = 0;          // words accepted since the last reset
  longint   n_rd = 0;          // words taken since the last reset
  int       wr_left = 0;       // words the writer still offers
  bit       wr_stop = 1'b1;    // no new offer (a held offer is never withdrawn)
  int       valid_pct = 100;
  int       ready_pct = 100;
  rd_mode_e rd_mode = RD_NEVER;
  longint   wr_cycles = 0;
  longint   rd_cycles = 0;
  // latency measurement
  bit          lat_armed = 1'b0;
  realtime     lat_t_write;
  int unsigned lat_edges;
  int unsigned lat_min = '1;
  int unsigned lat_max = 0;
  int unsigned lat_last;
  bit          lat_done = 1'b0;

  task automatic fail(string msg);
    $display("TEST FAILED: %s (t=%0t ps, %s)", msg, $realtime, cfg.describe());
    $fatal(1, "tb_fifo_async: %s", msg);
  endtask

  // ---- write side: driver and monitor ---------------------------------------------------
  always @(posedge wr_clk) begin
    wr_cycles++;
    if (wr_cycles > WATCHDOG_WR) fail("watchdog: run did not finish");
    if (!wr_rst_n) begin
      wr_valid <= 1'b0;
    end else begin
      // Values sampled here are those of the cycle that this edge ends.
      if (longint'(wr_count) < n_wr - n_rd) begin
        fail($sformatf("wr_count_o %0d below the true fill %0d", wr_count, n_wr - n_rd));
      end
      if (wr_count > CW'(FIFO_DEPTH)) fail($sformatf("wr_count_o %0d above DEPTH", wr_count));
      if (wr_valid && wr_ready) begin
        if (n_wr - n_rd >= FIFO_DEPTH) fail("write accepted while the FIFO holds DEPTH words");
        sb.push(wr_data);
        n_wr++;
        wr_left--;
        if (lat_armed) lat_t_write = $realtime;
      end
      if (!wr_valid || wr_ready) begin
        if (!wr_stop && wr_left > 0 && $urandom_range(1, 100) <= valid_pct) begin
          wr_valid <= 1'b1;
          wr_data  <= FIFO_W'($urandom());
        end else begin
          wr_valid <= 1'b0;
        end
      end
    end
  end

  // ---- read side: driver and monitor ----------------------------------------------------
  always @(posedge rd_clk) begin
    rd_cycles++;
    if (!rd_rst_n) begin
      rd_ready <= 1'b0;
    end else begin
      if (longint'(rd_count) > n_wr - n_rd) begin
        fail($sformatf("rd_count_o %0d above the true fill %0d", rd_count, n_wr - n_rd));
      end
      if (rd_valid && n_wr - n_rd <= 0) begin
        fail("rd_valid_o with no word in the FIFO (stale word or underflow)");
      end
      if (lat_armed && lat_t_write > 0 && $realtime > lat_t_write) begin
        lat_edges++;
        if (rd_valid) begin
          lat_last  = lat_edges - 1;  // edge that raised rd_valid_o, counted from the write
          lat_done  = 1'b1;
          lat_armed = 1'b0;
        end
      end
      if (rd_valid && rd_ready) begin
        if (!sb.pop_check(rd_data, "read")) fail(sb.first_err);
        n_rd++;
      end
      unique case (rd_mode)
        RD_ALWAYS: rd_ready <= 1'b1;
        RD_NEVER:  rd_ready <= 1'b0;
        default:   rd_ready <= ($urandom_range(1, 100) <= ready_pct);
      endcase
    end
  end

  // ---- helpers --------------------------------------------------------------------------
  // Clock settings change only while the FIFO is idle, between phases.
  task automatic set_clocks();
    wr_half = cfg.wr_half_ps;
    rd_high = cfg.rd_half_ps;
    rd_low  = cfg.rd_half_ps + cfg.drift_ps;
    $display("phase clocks: %s", cfg.describe());
  endtask

  task automatic wr_cycles_wait(int unsigned n);
    repeat (n) @(posedge wr_clk);
  endtask

  task automatic rd_cycles_wait(int unsigned n);
    repeat (n) @(posedge rd_clk);
  endtask

  task automatic slow_cycles_wait(int unsigned n);
    wr_cycles_wait(n);
    rd_cycles_wait(n);
  endtask

  // Wait until the writer has offered everything and the reader has taken it all.
  // A hang is DRAIN_LIMIT read cycles in which no word moves on either side.
  task automatic wait_drained(string what);
    longint start = rd_cycles;
    longint moved = n_wr + n_rd;
    while (wr_left > 0 || wr_valid || n_rd != n_wr) begin
      @(posedge rd_clk);
      if (n_wr + n_rd != moved) begin
        moved = n_wr + n_rd;
        start = rd_cycles;
      end
      if (rd_cycles - start > DRAIN_LIMIT) begin
        fail($sformatf(
             "%s: no progress (written %0d, read %0d, left %0d)", what, n_wr, n_rd, wr_left));
      end
    end
    if (sb.size() != 0) fail($sformatf("%s: %0d words left in the model", what, sb.size()));
  endtask

  // Off the clock grid: every edge is at a whole picosecond.
  task automatic off_grid();
    #(0.5);
  endtask

  // Random traffic of cfg.words words under cfg's clocks and probabilities.
  task automatic random_phase(fifo_async_cfg::kind_e kind);
    cfg.draw(kind, RANDOM_WORDS);
    set_clocks();
    valid_pct = cfg.wr_valid_pct;
    ready_pct = cfg.rd_ready_pct;
    rd_mode   = RD_RANDOM;
    wr_left   = cfg.words;
    wr_stop   = 1'b0;
    wait_drained(cfg.kind.name());
    wr_stop = 1'b1;
    $display("phase %s: %0d words checked", cfg.kind.name(), n_rd);
  endtask

  // Fill until full with reads stopped, check capacity and counts, then drain to empty.
  task automatic full_empty_phase();
    longint base_wr;
    cfg.draw(fifo_async_cfg::kind_e'($urandom_range(0, 2)), 0);
    set_clocks();
    rd_mode   = RD_NEVER;
    valid_pct = 100;
    base_wr   = n_wr;
    wr_left   = FIFO_DEPTH + 8;
    wr_stop   = 1'b0;
    wr_cycles_wait(FIFO_DEPTH + 40);
    if (n_wr - base_wr != FIFO_DEPTH) begin
      fail($sformatf(
           "full: %0d words accepted with reads stopped, DEPTH is %0d", n_wr - base_wr, FIFO_DEPTH
           ));
    end
    if (wr_ready) fail("full: wr_ready_o high with DEPTH words held");
    if (wr_count != CW'(FIFO_DEPTH)) fail($sformatf("full: wr_count_o %0d", wr_count));
    rd_cycles_wait(10);
    if (rd_count != CW'(FIFO_DEPTH)) fail($sformatf("full: rd_count_o %0d", rd_count));
    if (!rd_valid) fail("full: rd_valid_o low");
    // The 8 words beyond DEPTH still on offer go in as space returns.
    rd_mode = RD_ALWAYS;
    wait_drained("full_empty");
    wr_stop = 1'b1;
    rd_cycles_wait(10);
    wr_cycles_wait(10);
    if (rd_valid || rd_count != '0)
      fail($sformatf("empty: rd_valid_o %0d rd_count_o %0d", rd_valid, rd_count));
    if (!wr_ready || wr_count != '0)
      fail($sformatf("empty: wr_ready_o %0d wr_count_o %0d", wr_ready, wr_count));
    $display("phase full_empty: capacity %0d words, counts at full and empty as specified",
             FIFO_DEPTH);
  endtask

  // One word into an empty FIFO at a random phase: read edges until rd_valid_o rises.
  task automatic latency_phase();
    for (int unsigned i = 0; i < LAT_SAMPLES; i++) begin
      if (i % 8 == 0) begin
        cfg.draw(fifo_async_cfg::kind_e'(i / 8 % 3), 1);
        set_clocks();
      end
      rd_mode   = RD_ALWAYS;
      valid_pct = 100;
      #($urandom_range(0, 4 * wr_half));
      @(posedge wr_clk);
      lat_edges   = 0;
      lat_done    = 1'b0;
      lat_t_write = 0;
      lat_armed   = 1'b1;
      wr_left     = 1;
      wr_stop     = 1'b0;
      wait_drained("latency");
      wr_stop = 1'b1;
      if (!lat_done) fail("latency: word read without rd_valid_o seen");
      if (lat_last < lat_min) lat_min = lat_last;
      if (lat_last > lat_max) lat_max = lat_last;
      rd_cycles_wait(4);
    end
    $display("FIGURE fifo_async write-to-rd_valid latency %0d..%0d read cycles (%0d samples)",
             lat_min, lat_max, LAT_SAMPLES);
    if (lat_max > LAT_MAX_SPEC) begin
      fail($sformatf("latency %0d read cycles above the specified %0d", lat_max, LAT_MAX_SPEC));
    end
  endtask

  // Equal clocks, both sides always ready: words taken per read cycle in steady state.
  task automatic throughput_phase(int unsigned drift);
    longint rd0;
    real    tp;
    cfg.draw(fifo_async_cfg::KIND_EQUAL_DRIFT, 0);
    cfg.drift_ps = drift;
    set_clocks();
    rd_mode   = RD_ALWAYS;
    valid_pct = 100;
    wr_left   = 1 << 30;
    wr_stop   = 1'b0;
    rd_cycles_wait(100);
    rd0 = n_rd;
    rd_cycles_wait(TP_CYCLES);
    tp = real'(n_rd - rd0) / real'(TP_CYCLES);
    wr_stop = 1'b1;
    wr_left = 0;
    wait_drained("throughput");
    $display("FIGURE fifo_async throughput %.3f words/cycle (DEPTH %0d, %0d ps, drift %0d ps)", tp,
             FIFO_DEPTH, 2 * cfg.wr_half_ps, drift);
    if (FIFO_DEPTH >= 16 && tp < TP_MIN) begin
      fail($sformatf("throughput %.3f words/cycle below %.2f", tp, TP_MIN));
    end
  endtask

  // Both resets asserted together mid-stream, released at different times.
  task automatic reset_phase(int unsigned round);
    bit          wr_first;     // write side leaves reset first
    bit          early_write;  // the writer starts as soon as its side is out of reset
    int unsigned gap;
    int unsigned hold;
    cfg.draw(fifo_async_cfg::kind_e'($urandom_range(0, 2)), 0);
    set_clocks();
    valid_pct = cfg.wr_valid_pct;
    ready_pct = cfg.rd_ready_pct;
    rd_mode   = RD_RANDOM;
    wr_left   = 1 << 30;
    wr_stop   = 1'b0;
    wr_cycles_wait($urandom_range(30, 300));
    wr_first    = $urandom_range(0, 1);
    early_write = $urandom_range(0, 1);
    gap         = $urandom_range(0, 12);
    hold        = $urandom_range(4, 8);
    off_grid();
    wr_rst_n = 1'b0;
    rd_rst_n = 1'b0;
    wr_stop  = 1'b1;
    wr_left  = 0;
    n_wr     = 0;
    n_rd     = 0;
    sb.clear();
    slow_cycles_wait(hold);
    if (early_write) begin
      wr_left = 400;
      wr_stop = 1'b0;
    end
    if (wr_first) begin
      off_grid();
      wr_rst_n = 1'b1;
      wr_cycles_wait(gap);
      off_grid();
      rd_rst_n = 1'b1;
    end else begin
      off_grid();
      rd_rst_n = 1'b1;
      rd_cycles_wait(gap);
      off_grid();
      wr_rst_n = 1'b1;
    end
    if (!early_write) begin
      slow_cycles_wait(8);
      if (rd_valid || rd_count != '0 || wr_count != '0 || !wr_ready) begin
        fail($sformatf(
             "after reset: rd_valid_o %0d rd_count_o %0d wr_count_o %0d wr_ready_o %0d",
             rd_valid,
             rd_count,
             wr_count,
             wr_ready
             ));
      end
      wr_left = 400;
      wr_stop = 1'b0;
    end
    wait_drained("after reset");
    wr_stop = 1'b1;
    $display("phase reset %0d: %s released first, gap %0d cycles, writes %s; %0d words after",
             round, wr_first ? "write" : "read", gap,
             early_write ? "from write-side release" : "after both released", n_rd);
  endtask

  // ---- sequence -------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
      $display("seed %0d", seed);
    end
    $display("tb_fifo_async: W %0d DEPTH %0d", FIFO_W, FIFO_DEPTH);
    slow_cycles_wait(6);
    off_grid();
    wr_rst_n = 1'b1;
    rd_cycles_wait($urandom_range(0, 5));
    off_grid();
    rd_rst_n = 1'b1;
    slow_cycles_wait(4);

    random_phase(fifo_async_cfg::KIND_WR_FAST);
    random_phase(fifo_async_cfg::KIND_RD_FAST);
    random_phase(fifo_async_cfg::KIND_EQUAL_DRIFT);
    full_empty_phase();
    latency_phase();
    throughput_phase(0);
    throughput_phase($urandom_range(1, 3));
    for (int unsigned r = 0; r < RESET_ROUNDS; r++) begin
      reset_phase(r);
    end
    random_phase(fifo_async_cfg::kind_e'($urandom_range(0, 2)));

    if (sb.n_err != 0) fail(sb.first_err);
    $display("tb_fifo_async: %0d words checked against the model", sb.n_pop);
    $display("TEST PASSED");
    $finish;
  end

endmodule
