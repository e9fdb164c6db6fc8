// tb_trk_pre_smoke: smoke bench of the tracker's pre-enable classification and
// early write response, through the bus encoder (not a CI test; the tests of record are in
// dv/bte and dv/bus). Directed traffic on the tap pins in BMODE_MT without data capture:
// responses of IDs with no address since the enable, an orphan inside and one outside the
// settle window, a B before its WLAST, and an orphan with the classification off. It checks
// the tracker's events, err_o, the encoder's counters and BTE_STATUS[4], and finds each
// response's records (CYC, B or RC item, XMARK) in the PKT_BUS byte stream as
// doc/stream.rst (Record encodings) writes them. Plusargs: none.
module tb_trk_pre_smoke;
  import idl_pkg::*;

  localparam int unsigned MAX_OUTSTANDING = 4;
  localparam int unsigned WINDOW = 64;  // BTE_SETTLE.CYCLES of the run
  localparam logic [11:0] A_CTRL = 12'h000;
  localparam logic [11:0] A_STATUS = 12'h01C;
  localparam logic [11:0] A_ORPH = 12'h030;
  localparam logic [11:0] A_SETTLE = 12'h038;
  localparam logic [11:0] A_PREEN = 12'h03C;
  localparam logic [11:0] A_EARLY = 12'h040;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic cap_en_req;
  logic cap_en_q;
  logic trk_err;
  logic idle;
  logic [SETTLE_W-1:0] settle;
  logic preen_en;
  logic [TS_W-1:0] ts = '0;

  always #1 clk = !clk;
  always @(posedge clk) ts <= ts + 1'b1;

  idl_axi_if pins ();
  idl_axi_if cap ();
  idl_axi_evt_if evt ();
  idl_msg_if msg_if ();
  idl_flush_if fl_if ();
  idl_reg_if reg_if ();

  idl_axi_capture u_cap (
    .clk_i (clk),
    .rst_ni(rst_n),
    .en_i  (cap_en_req),
    .en_o  (cap_en_q),
    .tap   (pins),
    .cap   (cap)
  );

  idl_axi_tracker #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) u_trk (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .en_i      (cap_en_q),
    .preen_en_i(preen_en),
    .settle_i  (settle),
    .cap       (cap),
    .evt       (evt),
    .err_o     (trk_err)
  );

  idl_bte #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .DICT_ENTRIES   (4)
  ) u_bte (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .scan_en_i (1'b0),
    .cg_force_i(1'b0),
    .cap       (cap),
    .cap_en_i  (cap_en_q),
    .cap_en_o  (cap_en_req),
    .settle_o  (settle),
    .preen_en_o(preen_en),
    .evt       (evt),
    .ts_i      (ts),
    .msg       (msg_if),
    .flush     (fl_if),
    .regs      (reg_if),
    .idle_o    (idle)
  );

  assign fl_if.req    = 1'b0;
  assign fl_if.sync   = 1'b0;
  assign msg_if.ready = 1'b1;

  // ---- event counts and the record stream ------------------------------------------------
  int unsigned n_rd_pre;
  int unsigned n_wr_pre;
  int unsigned n_orph;
  int unsigned n_early;
  int unsigned n_err;
  int unsigned n_fail;
  byte unsigned rec[$];  // PKT_BUS payload bytes in stream order

  always @(posedge clk) begin
    if (rst_n) begin
      n_rd_pre <= n_rd_pre + int'(evt.rd_preen);
      n_wr_pre <= n_wr_pre + int'(evt.wr_preen);
      n_orph   <= n_orph + int'(evt.rd_orphan) + int'(evt.wr_orphan);
      n_early  <= n_early + int'(evt.wr_done_valid && evt.wr_done_early);
      n_err    <= n_err + int'(trk_err);
      if (msg_if.valid && msg_if.mtype == PKT_BUS) begin
        for (int i = 0; i < int'(msg_if.nbytes); i++) rec.push_back(msg_if.payload[8*i+:8]);
      end
    end
  end

  task automatic fail(string what);
    $display("SMOKE FAIL: %s", what);
    n_fail++;
  endtask

  task automatic reg_access(bit we, logic [11:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata);
    @(negedge clk);
    reg_if.req   = 1'b1;
    reg_if.we    = we;
    reg_if.addr  = addr;
    reg_if.wdata = wdata;
    reg_if.wstrb = 4'hF;
    do @(posedge clk); while (reg_if.ack !== 1'b1);
    rdata = reg_if.rdata;
    @(negedge clk);
    reg_if.req = 1'b0;
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] d);
    logic [31:0] unused;
    reg_access(1'b1, addr, d, unused);
  endtask

  task automatic rd_expect(logic [11:0] addr, logic [31:0] mask, logic [31:0] exp_v, string what);
    logic [31:0] d;
    reg_access(1'b0, addr, '0, d);
    if ((d & mask) != exp_v) fail($sformatf("%s: read %08h, expected %08h", what, d, exp_v));
  endtask

  // ---- tap pin stimulus: one handshake per call, one cycle -------------------------------
  task automatic idle_pins();
    pins.awvalid = 1'b0;
    pins.awready = 1'b1;
    pins.wvalid  = 1'b0;
    pins.wready  = 1'b1;
    pins.bvalid  = 1'b0;
    pins.bready  = 1'b1;
    pins.arvalid = 1'b0;
    pins.arready = 1'b1;
    pins.rvalid  = 1'b0;
    pins.rready  = 1'b1;
  endtask

  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic aw(int id, int len);
    @(negedge clk);
    pins.awvalid = 1'b1;
    pins.awid    = AXI_ID_W'(id);
    pins.awaddr  = AXI_ADDR_W'(40'h1000 + 64 * id);
    pins.awlen   = AXI_LEN_W'(len);
    pins.awsize  = 3'd3;
    pins.awburst = 2'b01;
    pins.awlock  = 1'b0;
    pins.awcache = '0;
    pins.awprot  = '0;
    pins.awqos   = '0;
    @(negedge clk);
    pins.awvalid = 1'b0;
  endtask

  task automatic w(bit last);
    @(negedge clk);
    pins.wvalid = 1'b1;
    pins.wdata  = 64'h1234;
    pins.wstrb  = 8'hFF;
    pins.wlast  = last;
    @(negedge clk);
    pins.wvalid = 1'b0;
  endtask

  task automatic b(int id);
    @(negedge clk);
    pins.bvalid = 1'b1;
    pins.bid    = AXI_ID_W'(id);
    pins.bresp  = 2'b00;
    @(negedge clk);
    pins.bvalid = 1'b0;
  endtask

  task automatic r(int id, bit last);
    @(negedge clk);
    pins.rvalid = 1'b1;
    pins.rid    = AXI_ID_W'(id);
    pins.rdata  = 64'h5678;
    pins.rresp  = 2'b00;
    pins.rlast  = last;
    @(negedge clk);
    pins.rvalid = 1'b0;
  endtask

  // Number of places where the byte sequence s starts in the record stream (followed by a
  // record header other than XMARK when no_xmark is set).
  function automatic int unsigned count_seq(byte unsigned s[], bit no_xmark);
    int unsigned n = 0;
    for (int i = 0; i + s.size() <= rec.size(); i++) begin
      bit hit = 1;
      foreach (s[k]) if (rec[i+k] != s[k]) hit = 0;
      if (hit && no_xmark && i + s.size() < rec.size() && rec[i+s.size()][7:6] == 2'b11) hit = 0;
      if (hit) n++;
    end
    return n;
  endfunction

  initial begin
    logic [31:0] d;
    int unsigned k;
    idle_pins();
    reg_if.req = 1'b0;
    n_rd_pre = 0;
    n_wr_pre = 0;
    n_orph = 0;
    n_early = 0;
    n_err = 0;
    n_fail = 0;
    cycles(8);
    rst_n = 1'b1;
    cycles(4);
    wr(A_SETTLE, 32'h8000_0000 | WINDOW);
    rd_expect(A_SETTLE, 32'hFFFF_FFFF, 32'h8000_0000 | WINDOW, "BTE_SETTLE");
    // A write opened before the enable: its AW is not captured.
    aw(5, 0);
    w(1'b1);
    wr(A_CTRL, 32'h5);  // BMODE_MT, no data capture
    while (!cap_en_q) cycles(1);
    // 1: pre-enable B (ID 5, no AW since the enable) and a two-beat read of ID 3.
    b(5);
    r(3, 1'b0);
    r(3, 1'b1);
    // 2: a whole write of ID 9, then a second B of ID 9 inside the window: pre-enable.
    aw(9, 0);
    w(1'b1);
    cycles(2);
    b(9);
    b(9);
    // 3: past the window, a third B of ID 9 is an orphan.
    cycles(WINDOW + 8);
    b(9);
    // 4: a B before the WLAST of its write (ID 2): early write response.
    aw(2, 1);
    w(1'b0);
    cycles(2);
    b(2);
    w(1'b1);
    // 5: classification off: a B of an ID never addressed is an orphan.
    wr(A_SETTLE, 32'h0000_0000 | WINDOW);
    b(77);
    cycles(200);  // open messages close (BTE_IDLE_CLOSE 64)
    // Events and counters
    if (n_rd_pre != 2) fail($sformatf("%0d read pre-enable events, expected 2", n_rd_pre));
    if (n_wr_pre != 2) fail($sformatf("%0d write pre-enable events, expected 2", n_wr_pre));
    if (n_orph != 2) fail($sformatf("%0d orphan events, expected 2", n_orph));
    if (n_early != 1) fail($sformatf("%0d early write responses, expected 1", n_early));
    if (n_err != 3) fail($sformatf("%0d err_o pulses, expected 3", n_err));
    rd_expect(A_PREEN, 32'hFFFF_FFFF, 32'd4, "BTE_PREEN_COUNT");
    rd_expect(A_EARLY, 32'hFFFF_FFFF, 32'd1, "BTE_EARLY_B_COUNT");
    rd_expect(A_ORPH, 32'hFFFF_FFFF, 32'd2, "BTE_ORPHAN_COUNT");
    rd_expect(A_STATUS, 32'h10, 32'h10, "BTE_STATUS[4]");
    // Records: CYC (b or rc present), marks, item, XMARK
    k = count_seq('{8'h88, 8'h00, 8'h00, 8'h05, 8'hC2}, 0);
    if (k != 1) fail($sformatf("pre-enable B of ID 5 with XMARK 0xC2 found %0d times", k));
    k = count_seq('{8'h81, 8'h00, 8'h00, 8'h03, 8'hC4}, 0);
    if (k != 2) fail($sformatf("pre-enable RC of ID 3 with XMARK 0xC4 found %0d times", k));
    k = count_seq('{8'h88, 8'h00, 8'h00, 8'h09, 8'hC2}, 0);
    if (k != 1) fail($sformatf("in-window B of ID 9 with XMARK 0xC2 found %0d times", k));
    k = count_seq('{8'h88, 8'h04, 8'h00, 8'h09}, 1);
    if (k != 1) fail($sformatf("orphan B of ID 9 (mark 0x04, no XMARK) found %0d times", k));
    k = count_seq('{8'h88, 8'h00, 8'h00, 8'h02, 8'hC1}, 0);
    if (k != 1) fail($sformatf("early B of ID 2 with XMARK 0xC1 found %0d times", k));
    k = count_seq('{8'h88, 8'h04, 8'h00, 8'h4D}, 1);
    if (k != 1) fail($sformatf("orphan B of ID 77 with PREEN clear found %0d times", k));
    $display("tb_trk_pre_smoke: %0d record bytes, events rd_pre %0d wr_pre %0d orphan %0d",
             rec.size(), n_rd_pre, n_wr_pre, n_orph);
    if (n_fail == 0) $display("SMOKE PASSED");
    else $display("SMOKE FAILED: %0d checks", n_fail);
    $finish;
  end
endmodule
