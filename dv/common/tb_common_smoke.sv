// tb_common_smoke: smoke test of every common cell with its bound checker.
// Three asynchronous clocks (a 400 MHz, b 450 MHz, c stoppable 140 MHz), 1 ps units., each domain
// reset through idl_rst_sync. Self-checking: idl_skid and idl_fifo_sync (depths 4 and 3)
// against a queue with random valid/ready; idl_fifo_async against a queue; idl_sync_pulse
// event count; idl_cdc_req_ack request/response pairs with random answer latency and a
// destination clock stopped mid-handshake; idl_sync_gray (8 and 48 bits) sampled values
// monotonic and final value exact; idl_clk_gate edge count; idl_sram_sp and idl_rf_1r1w
// read-back. Expected values come from the testbench's own queues and counters.
module tb_common_smoke #(
  parameter int unsigned NUM_CORES       = 4,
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
  parameter int unsigned AUTH            = 1       // release 2 (unused here)
);

  localparam int unsigned N_WORDS = 400;  // words through each FIFO and skid
  localparam int unsigned N_PULSES = 40;  // pulse synchronizer events
  localparam int unsigned N_REQ = 30;  // req/ack transfers
  localparam int unsigned WATCHDOG = 200000;  // clk_a cycles before a hang is declared
  localparam int unsigned GRAY_STEPS = 300;  // counter increments per Gray synchronizer

  // ---- clocks and resets ----------------------------------------------------------------
  logic clk_a;
  logic clk_b;
  logic clk_c;
  logic clk_c_run;
  logic rst_n;
  logic rst_a_n;
  logic rst_b_n;
  logic rst_c_n;

  initial begin
    clk_a = 1'b0;
    forever #1250 clk_a = ~clk_a;
  end
  initial begin
    clk_b = 1'b0;
    forever #1111 clk_b = ~clk_b;
  end
  initial begin
    clk_c = 1'b0;
    forever begin
      #3571;
      if (clk_c_run) clk_c = ~clk_c;
    end
  end

  idl_rst_sync u_rst_a (
    .clk_i      (clk_a),
    .rst_ni     (rst_n),
    .test_mode_i(1'b0),
    .rst_no     (rst_a_n)
  );
  idl_rst_sync u_rst_b (
    .clk_i      (clk_b),
    .rst_ni     (rst_n),
    .test_mode_i(1'b0),
    .rst_no     (rst_b_n)
  );
  idl_rst_sync u_rst_c (
    .clk_i      (clk_c),
    .rst_ni     (rst_n),
    .test_mode_i(1'b0),
    .rst_no     (rst_c_n)
  );

  task automatic fail(input string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, "%s", why);
  endtask

  int unsigned cycles_a;
  always @(posedge clk_a) begin
    cycles_a <= cycles_a + 1;
    if (cycles_a > WATCHDOG) begin
      fail("watchdog: test did not finish");
    end
  end

  // ---- idl_skid --------------------------------------------------------------------------
  logic        sk_in_valid;
  logic        sk_in_ready;
  logic [15:0] sk_in_data;
  logic        sk_out_valid;
  logic        sk_out_ready;
  logic [15:0] sk_out_data;
  int unsigned sk_full_run;  // longest run of back-to-back transfers with ready held high

  idl_skid #(
    .W(16)
  ) u_skid (
    .clk_i      (clk_a),
    .rst_ni     (rst_a_n),
    .in_valid_i (sk_in_valid),
    .in_ready_o (sk_in_ready),
    .in_data_i  (sk_in_data),
    .out_valid_o(sk_out_valid),
    .out_ready_i(sk_out_ready),
    .out_data_o (sk_out_data)
  );

  // ---- idl_fifo_sync, depth 4 and depth 3 --------------------------------------------------
  logic        f4_in_valid;
  logic        f4_in_ready;
  logic [15:0] f4_in_data;
  logic        f4_out_valid;
  logic        f4_out_ready;
  logic [15:0] f4_out_data;
  logic [2:0]  f4_count;
  logic        f3_in_valid;
  logic        f3_in_ready;
  logic [15:0] f3_in_data;
  logic        f3_out_valid;
  logic        f3_out_ready;
  logic [15:0] f3_out_data;
  logic [1:0]  f3_count;

  idl_fifo_sync #(
    .W    (16),
    .DEPTH(4)
  ) u_fifo4 (
    .clk_i      (clk_a),
    .rst_ni     (rst_a_n),
    .in_valid_i (f4_in_valid),
    .in_ready_o (f4_in_ready),
    .in_data_i  (f4_in_data),
    .out_valid_o(f4_out_valid),
    .out_ready_i(f4_out_ready),
    .out_data_o (f4_out_data),
    .count_o    (f4_count)
  );

  idl_fifo_sync #(
    .W    (16),
    .DEPTH(3)
  ) u_fifo3 (
    .clk_i      (clk_a),
    .rst_ni     (rst_a_n),
    .in_valid_i (f3_in_valid),
    .in_ready_o (f3_in_ready),
    .in_data_i  (f3_in_data),
    .out_valid_o(f3_out_valid),
    .out_ready_i(f3_out_ready),
    .out_data_o (f3_out_data),
    .count_o    (f3_count)
  );

  // ---- idl_fifo_async (a -> b) -----------------------------------------------------------
  logic        fa_wr_valid;
  logic        fa_wr_ready;
  logic [15:0] fa_wr_data;
  logic [3:0]  fa_wr_count;
  logic        fa_rd_valid;
  logic        fa_rd_ready;
  logic [15:0] fa_rd_data;
  logic [3:0]  fa_rd_count;

  idl_fifo_async #(
    .W    (16),
    .DEPTH(8)
  ) u_fifo_async (
    .wr_clk_i  (clk_a),
    .wr_rst_ni (rst_a_n),
    .wr_valid_i(fa_wr_valid),
    .wr_ready_o(fa_wr_ready),
    .wr_data_i (fa_wr_data),
    .wr_count_o(fa_wr_count),
    .rd_clk_i  (clk_b),
    .rd_rst_ni (rst_b_n),
    .rd_valid_o(fa_rd_valid),
    .rd_ready_i(fa_rd_ready),
    .rd_data_o (fa_rd_data),
    .rd_count_o(fa_rd_count)
  );

  // ---- idl_sync_pulse (a -> b) -----------------------------------------------------------
  logic sp_pulse;
  logic sp_busy;
  logic sp_dst_pulse;
  int unsigned sp_seen;

  idl_sync_pulse u_sync_pulse (
    .src_clk_i  (clk_a),
    .src_rst_ni (rst_a_n),
    .src_pulse_i(sp_pulse),
    .src_busy_o (sp_busy),
    .dst_clk_i  (clk_b),
    .dst_rst_ni (rst_b_n),
    .dst_pulse_o(sp_dst_pulse)
  );

  always_ff @(posedge clk_b) begin
    if (!rst_b_n) begin
      sp_seen <= 0;
    end else if (sp_dst_pulse) begin
      sp_seen <= sp_seen + 1;
    end
  end

  // ---- idl_cdc_req_ack (a -> c, stoppable destination clock) -----------------------------
  logic        ra_req;
  logic [19:0] ra_req_data;
  logic        ra_busy;
  logic        ra_rsp;
  logic [15:0] ra_rsp_data;
  logic        ra_dst_req;
  logic [19:0] ra_dst_req_data;
  logic        ra_dst_rsp;
  logic [15:0] ra_dst_rsp_data;

  idl_cdc_req_ack #(
    .REQ_W(20),
    .RSP_W(16)
  ) u_req_ack (
    .src_clk_i     (clk_a),
    .src_rst_ni    (rst_a_n),
    .src_req_i     (ra_req),
    .src_req_data_i(ra_req_data),
    .src_busy_o    (ra_busy),
    .src_rsp_o     (ra_rsp),
    .src_rsp_data_o(ra_rsp_data),
    .dst_clk_i     (clk_c),
    .dst_rst_ni    (rst_c_n),
    .dst_req_o     (ra_dst_req),
    .dst_req_data_o(ra_dst_req_data),
    .dst_rsp_i     (ra_dst_rsp),
    .dst_rsp_data_i(ra_dst_rsp_data)
  );

  // Destination responder: answers each request after 0..5 cycles with a function of it.
  function automatic logic [15:0] ra_answer(input logic [19:0] req);
    return req[15:0] ^ {req[19:16], 12'h5A5};
  endfunction

  initial begin
    ra_dst_rsp      = 1'b0;
    ra_dst_rsp_data = '0;
    forever begin
      @(negedge clk_c);
      ra_dst_rsp = 1'b0;
      if (ra_dst_req) begin
        automatic int unsigned lat = $urandom_range(0, 5);
        automatic logic [15:0] ans = ra_answer(ra_dst_req_data);
        // Latency 0 answers at the same rising edge as dst_req_o.
        repeat (lat) @(negedge clk_c);
        ra_dst_rsp      = 1'b1;
        ra_dst_rsp_data = ans;
        @(negedge clk_c);
        ra_dst_rsp      = 1'b0;
        ra_dst_rsp_data = 16'($urandom());
      end
    end
  end

  // ---- idl_sync_gray, 8 and 48 bits (a -> b) ---------------------------------------------
  logic [7:0]  g8_src;
  logic [7:0]  g8_dst;
  logic [47:0] g48_src;
  logic [47:0] g48_dst;
  logic [47:0] g48_dst_prev;
  logic [7:0]  g8_dst_prev;
  logic        gray_check_en;

  idl_sync_gray #(
    .W(8)
  ) u_gray8 (
    .src_clk_i (clk_a),
    .src_rst_ni(rst_a_n),
    .src_bin_i (g8_src),
    .dst_clk_i (clk_b),
    .dst_rst_ni(rst_b_n),
    .dst_bin_o (g8_dst)
  );

  idl_sync_gray #(
    .W(48)
  ) u_gray48 (
    .src_clk_i (clk_a),
    .src_rst_ni(rst_a_n),
    .src_bin_i (g48_src),
    .dst_clk_i (clk_b),
    .dst_rst_ni(rst_b_n),
    .dst_bin_o (g48_dst)
  );

  // 48-bit counter starts near a carry across many bits; each destination
  // sample must be at or above the previous one (no wrap in this run) and at most the source.
  always_ff @(posedge clk_b) begin
    g48_dst_prev <= g48_dst;
    g8_dst_prev  <= g8_dst;
    if (gray_check_en) begin
      if (g48_dst < g48_dst_prev) fail("idl_sync_gray 48: value went backwards");
      if (g48_dst > g48_src) fail("idl_sync_gray 48: value ahead of the source");
      if (g8_dst < g8_dst_prev) fail("idl_sync_gray 8: value went backwards");
    end
  end

  // ---- idl_clk_gate ----------------------------------------------------------------------
  logic cg_en;
  logic cg_scan;
  logic cg_clk;
  int unsigned cg_edges;

  idl_clk_gate u_clk_gate (
    .clk_i    (clk_a),
    .en_i     (cg_en),
    .scan_en_i(cg_scan),
    .clk_o    (cg_clk)
  );

  always @(posedge cg_clk) cg_edges <= cg_edges + 1;

  // ---- idl_sram_sp and idl_rf_1r1w -------------------------------------------------------
  logic        sr_req;
  logic        sr_we;
  logic [5:0]  sr_addr;
  logic [31:0] sr_wdata;
  logic [31:0] sr_rdata;
  logic        rf_wr_en;
  logic [3:0]  rf_wr_addr;
  logic [7:0]  rf_wr_data;
  logic        rf_rd_en;
  logic [3:0]  rf_rd_addr;
  logic [7:0]  rf_rd_data;

  idl_sram_sp #(
    .W    (32),
    .DEPTH(64)
  ) u_sram (
    .clk_i  (clk_a),
    .req_i  (sr_req),
    .we_i   (sr_we),
    .addr_i (sr_addr),
    .wdata_i(sr_wdata),
    .rdata_o(sr_rdata)
  );

  idl_rf_1r1w #(
    .W    (8),
    .DEPTH(16)
  ) u_rf (
    .wr_clk_i (clk_a),
    .wr_en_i  (rf_wr_en),
    .wr_addr_i(rf_wr_addr),
    .wr_data_i(rf_wr_data),
    .rd_clk_i (clk_b),
    .rd_en_i  (rf_rd_en),
    .rd_addr_i(rf_rd_addr),
    .rd_data_o(rf_rd_data)
  );

  // ---- stream stimulus: valid held until taken, random gaps and backpressure ------------
  // Every testbench drive and sample happens at the falling edge: the cells change only at
  // rising edges, so what is read at a falling edge is what the next rising edge samples.
  // Drives one valid/ready producer on clk: n words of running data from base.
  task automatic produce(const ref logic clk, ref logic valid, ref logic [15:0] data,
                         const ref logic ready, input int unsigned n, input logic [15:0] base);
    int unsigned sent = 0;
    bit          offered = 1'b0;
    while (sent < n) begin
      @(negedge clk);
      if (!offered) begin
        if ($urandom_range(0, 3) == 0) begin
          valid = 1'b0;
          continue;
        end
        valid   = 1'b1;
        data    = base + 16'(sent);
        offered = 1'b1;
      end
      if (ready) begin  // the word moves at the coming rising edge
        sent++;
        offered = 1'b0;
      end
    end
    @(negedge clk);
    valid = 1'b0;
  endtask

  // Consumes n words on clk, checking running data from base, random ready.
  task automatic consume(const ref logic clk, const ref logic valid, const ref logic [15:0] data,
                         ref logic ready, input int unsigned n, input logic [15:0] base,
                         input int unsigned stall_pct, input string name);
    int unsigned got = 0;
    while (got < n) begin
      @(negedge clk);
      ready = ($urandom_range(0, 99) >= stall_pct);
      if (valid && ready) begin  // the word moves at the coming rising edge
        if (data !== base + 16'(got)) begin
          fail($sformatf("%s: word %0d is %h, expected %h", name, got, data, base + 16'(got)));
        end
        got++;
      end
    end
    @(negedge clk);
    ready = 1'b0;
  endtask

  // ---- main sequence ---------------------------------------------------------------------
  initial begin
    // rst_n falls after time 0 and before the first clock edge, so the asynchronous reset
    // of every idl_rst_sync sees a falling edge.
    // The run's seed (+verilator+seed+N) also seeds this process's $urandom stream.
    begin : seed_rng
      automatic int unsigned seed = 1;
      if ($value$plusargs("verilator+seed+%d", seed)) void'($urandom(seed));
    end
    clk_c_run     = 1'b1;
    rst_n         = 1'b1;
    #1;
    rst_n         = 1'b0;
    cycles_a      = 0;
    sk_in_valid   = 1'b0;
    sk_in_data    = '0;
    sk_out_ready  = 1'b0;
    f4_in_valid   = 1'b0;
    f4_in_data    = '0;
    f4_out_ready  = 1'b0;
    f3_in_valid   = 1'b0;
    f3_in_data    = '0;
    f3_out_ready  = 1'b0;
    fa_wr_valid   = 1'b0;
    fa_wr_data    = '0;
    fa_rd_ready   = 1'b0;
    sp_pulse      = 1'b0;
    ra_req        = 1'b0;
    ra_req_data   = '0;
    g8_src        = '0;
    g48_src       = 48'h0000_FFFF_FF80;  // value while the source leaves reset
    gray_check_en = 1'b0;
    cg_en         = 1'b0;
    cg_scan       = 1'b0;
    cg_edges      = 0;
    sr_req        = 1'b0;
    sr_we         = 1'b0;
    sr_addr       = '0;
    sr_wdata      = '0;
    rf_wr_en      = 1'b0;
    rf_wr_addr    = '0;
    rf_wr_data    = '0;
    rf_rd_en      = 1'b0;
    rf_rd_addr    = '0;
    // rst_n changes away from every clock edge (an asynchronous input in real use).
    repeat (10) @(posedge clk_c);
    #333;
    rst_n = 1'b1;
    repeat (10) @(posedge clk_c);

    // Streams: skid, both sync FIFOs and the async FIFO, all at once.
    fork
      produce(clk_a, sk_in_valid, sk_in_data, sk_in_ready, N_WORDS, 16'h1000);
      consume(clk_a, sk_out_valid, sk_out_data, sk_out_ready, N_WORDS, 16'h1000, 30, "idl_skid");
      produce(clk_a, f4_in_valid, f4_in_data, f4_in_ready, N_WORDS, 16'h2000);
      consume(clk_a, f4_out_valid, f4_out_data, f4_out_ready, N_WORDS, 16'h2000, 40,
              "idl_fifo_sync depth 4");
      produce(clk_a, f3_in_valid, f3_in_data, f3_in_ready, N_WORDS, 16'h3000);
      consume(clk_a, f3_out_valid, f3_out_data, f3_out_ready, N_WORDS, 16'h3000, 40,
              "idl_fifo_sync depth 3");
      produce(clk_a, fa_wr_valid, fa_wr_data, fa_wr_ready, N_WORDS, 16'h4000);
      consume(clk_b, fa_rd_valid, fa_rd_data, fa_rd_ready, N_WORDS, 16'h4000, 50, "idl_fifo_async");
    join

    // Skid full throughput: with ready held high, N back-to-back words in N + 1 cycles.
    begin : skid_rate
      automatic int unsigned moved = 0;
      @(negedge clk_a);
      sk_out_ready = 1'b1;
      sk_in_valid  = 1'b1;
      for (int unsigned i = 0; i < 50; i++) begin
        sk_in_data = 16'(i);
        if (!sk_in_ready) fail("idl_skid: in_ready_o low with out_ready_i held high");
        if (sk_out_valid) moved++;
        @(negedge clk_a);
      end
      sk_in_valid = 1'b0;
      if (sk_out_valid) moved++;
      @(negedge clk_a);
      if (moved != 50) fail($sformatf("idl_skid: %0d words out in 51 cycles", moved));
      sk_out_ready = 1'b0;
    end

    // Pulse synchronizer: N events, each sent when not busy.
    for (int unsigned i = 0; i < N_PULSES; i++) begin
      @(negedge clk_a);
      repeat ($urandom_range(0, 3)) @(negedge clk_a);
      while (sp_busy) @(negedge clk_a);
      sp_pulse = 1'b1;
      @(negedge clk_a);
      sp_pulse = 1'b0;
    end
    @(negedge clk_a);
    while (sp_busy) @(negedge clk_a);
    repeat (10) @(posedge clk_b);
    if (sp_seen != N_PULSES) begin
      fail($sformatf("idl_sync_pulse: %0d events out of %0d", sp_seen, N_PULSES));
    end

    // Request/acknowledge: N transfers. Transfer 7 starts with the destination clock
    // stopped (no response, busy held); transfer 8 has it stopped a few destination cycles
    // in (the response may already be on its way, but busy must stay high until the
    // acknowledge has fallen, which needs the destination clock).
    for (int unsigned i = 0; i < N_REQ; i++) begin
      automatic logic [19:0] rq = 20'($urandom());
      automatic int unsigned wait_cycles = 0;
      automatic bit          got_rsp = 1'b0;
      automatic logic [15:0] rsp_data = '0;
      @(negedge clk_a);
      while (ra_busy) @(negedge clk_a);
      if (i == 7) clk_c_run = 1'b0;
      ra_req      = 1'b1;
      ra_req_data = rq;
      @(negedge clk_a);
      ra_req      = 1'b0;
      ra_req_data = 20'($urandom());
      if (i == 7 || i == 8) begin
        if (i == 8) begin
          repeat (3) @(negedge clk_c);
          clk_c_run = 1'b0;
        end
        repeat (200) begin
          @(negedge clk_a);
          if (!ra_busy) fail("idl_cdc_req_ack: busy fell with the destination clock stopped");
          if (ra_rsp) begin
            if (i == 7) fail("idl_cdc_req_ack: response with the destination clock stopped");
            got_rsp  = 1'b1;
            rsp_data = ra_rsp_data;
          end
        end
        clk_c_run = 1'b1;
      end
      while (!got_rsp) begin
        @(negedge clk_a);
        wait_cycles++;
        if (wait_cycles > 500) fail("idl_cdc_req_ack: no response");
        if (ra_rsp) begin
          got_rsp  = 1'b1;
          rsp_data = ra_rsp_data;
        end
      end
      if (rsp_data !== ra_answer(rq)) begin
        fail($sformatf(
             "idl_cdc_req_ack: response %h to %h, expected %h", rsp_data, rq, ra_answer(rq)));
      end
    end
    @(negedge clk_a);
    while (ra_busy) @(negedge clk_a);

    // Gray synchronizers: counters increment on random cycles; the 48-bit one starts (from
    // reset) below a carry through bits 16 and 32, across the conversion's segments.
    repeat (10) @(posedge clk_b);
    gray_check_en <= 1'b1;
    for (int unsigned i = 0; i < GRAY_STEPS; i++) begin
      @(posedge clk_a);
      if ($urandom_range(0, 3) != 0) begin
        g8_src  <= g8_src + 8'd1;
        g48_src <= g48_src + 48'd1;
      end
    end
    repeat (10) @(posedge clk_b);
    if (g48_dst !== g48_src) fail($sformatf("idl_sync_gray 48: %h, expected %h", g48_dst, g48_src));
    if (g8_dst !== g8_src) fail($sformatf("idl_sync_gray 8: %h, expected %h", g8_dst, g8_src));
    gray_check_en <= 1'b0;

    // Clock gate: 20 enabled cycles, 20 disabled, 10 with scan enable only.
    @(negedge clk_a);
    cg_edges = 0;
    cg_en    = 1'b1;
    repeat (20) @(negedge clk_a);
    cg_en = 1'b0;
    repeat (20) @(negedge clk_a);
    cg_scan = 1'b1;
    repeat (10) @(negedge clk_a);
    cg_scan = 1'b0;
    repeat (5) @(negedge clk_a);
    if (cg_edges != 30) fail($sformatf("idl_clk_gate: %0d gated edges, expected 30", cg_edges));

    // SRAM: write 16 words, read them back; rdata held over an idle and a write cycle.
    @(negedge clk_a);
    for (int unsigned i = 0; i < 16; i++) begin
      sr_req   = 1'b1;
      sr_we    = 1'b1;
      sr_addr  = 6'(i * 3);
      sr_wdata = 32'hC0DE_0000 + 32'(i);
      @(negedge clk_a);
    end
    for (int unsigned i = 0; i < 16; i++) begin
      sr_req  = 1'b1;
      sr_we   = 1'b0;
      sr_addr = 6'(i * 3);
      @(negedge clk_a);
      sr_req = 1'b0;
      if (sr_rdata !== 32'hC0DE_0000 + 32'(i)) fail("idl_sram_sp: read-back mismatch");
      @(negedge clk_a);
      sr_req   = 1'b1;
      sr_we    = 1'b1;
      sr_addr  = 6'd63;
      sr_wdata = 32'(i);
      @(negedge clk_a);
      sr_req = 1'b0;
      @(negedge clk_a);
      if (sr_rdata !== 32'hC0DE_0000 + 32'(i)) fail("idl_sram_sp: rdata not held");
    end

    // Register file: write on clk_a, read on clk_b.
    @(negedge clk_a);
    for (int unsigned i = 0; i < 16; i++) begin
      rf_wr_en   = 1'b1;
      rf_wr_addr = 4'(i);
      rf_wr_data = 8'(32'hA0 + i);
      @(negedge clk_a);
    end
    rf_wr_en = 1'b0;
    repeat (4) @(negedge clk_b);
    for (int unsigned i = 0; i < 16; i++) begin
      rf_rd_en   = 1'b1;
      rf_rd_addr = 4'(15 - i);
      @(negedge clk_b);
      rf_rd_en = 1'b0;
      if (rf_rd_data !== 8'(32'hA0 + 15 - i)) fail("idl_rf_1r1w: read-back mismatch");
      @(negedge clk_b);
    end

    // Reset under traffic for the async FIFO: both sides come back empty.
    @(negedge clk_a);
    fa_wr_valid = 1'b1;
    repeat (5) @(negedge clk_a);
    #333;
    rst_n = 1'b0;
    fa_wr_valid = 1'b0;
    repeat (5) @(posedge clk_c);
    #333;
    rst_n = 1'b1;
    repeat (20) @(posedge clk_c);
    if (fa_rd_valid || fa_rd_count != 0 || fa_wr_count != 0 || !fa_wr_ready) begin
      fail("idl_fifo_async: not empty after reset");
    end

    $display("TEST PASSED");
    $finish;
  end

endmodule
