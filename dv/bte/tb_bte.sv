// tb_bte: unit testbench of the bus trace encoder idl_bte with its tap capture register
// (idl_axi_capture) and outstanding tracker (idl_axi_tracker), connected as one tap's trace
// path connects them, driven by the AXI tap agent. Expected values come from the reference
// model (dv/model: bte_model, bte_decoder), written from doc/stream.rst and doc/bte.rst, and
// from the agent's own record (dv/bte/trk_sb.sv, from doc/axi_tracker.rst).
// Every rising edge e (the agent's cycle numbering): the bench gives the model the pins of
// cycle e and the timestamp of cycle e (the timestamp input counts system cycles, so a
// message's timestamp names its E0 cycle); the tracker scoreboard compares the events of
// cycle e; a message accepted on msg (ready random, ready_pct) is checked by the model and
// decoded by the decoder. At the end of each epoch the decoded transactions are compared with
// the agent's record. The AXI4 checker watches the pins (its reset is the bus's, not the
// tracer's). Registers are written through idl_reg_if; a write acknowledged at edge e is seen
// by the encoder's decode stage from cycle e.
// Tests, one per file in dv/bte/tests, run alone with +TEST=<name> or all with +TEST=all.
// Plusargs: +SEED=n (default 1), +TEST=name, +SCALE=n (transactions multiplier), +TRACE.
module tb_bte #(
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
  import idl_pkg::*;
  import idl_bte_model_pkg::*;

  localparam int unsigned W_EARLY = 4;  // the tracker's default (doc/axi_tracker.rst)
  localparam longint MAX_CYCLES = 64'd3_000_000;  // absolute watchdog
  localparam longint MSG_STALL = 64'd20_000;  // records due but no message for this long
  // the address and AxPROT filters (doc/filter.rst, doc/registers.rst frame 20 + j)
  localparam logic [FRAME_OFS_W-1:0] BTE_FILT_CTRL = 12'h044;
  localparam logic [FRAME_OFS_W-1:0] BTE_PROT_FILT = 12'h048;
  localparam logic [FRAME_OFS_W-1:0] BTE_FILT_COUNT = 12'h04C;
  localparam logic [FRAME_OFS_W-1:0] BTE_RANGE_LO_L = 12'h050;  // + 0x10 r; LO_H + 4
  localparam logic [FRAME_OFS_W-1:0] BTE_RANGE_HI_L = 12'h058;  // + 0x10 r; HI_H + 4

  logic            clk;
  logic            rst_n;      // tracer reset
  logic            bus_rst_n;  // bus reset (checker only)
  logic            scan_en;
  logic [TS_W-1:0] ts;
  logic            idle;
  logic            cap_en_req;  // encoder asks for the capture
  logic            cap_en_q;    // capture register's en_o
  logic            trk_err;
  logic [idl_pkg::SETTLE_W-1:0] trk_settle;  // BTE_SETTLE of the encoder, to the tracker
  logic            trk_preen_en;
  logic            orphan_ok;

  idl_axi_if bus ();
  idl_axi_if cap ();
  idl_axi_evt_if evt ();
  idl_msg_if msg_if ();
  idl_flush_if fl_if ();
  idl_reg_if #(.AW(FRAME_OFS_W)) reg_if ();
  clk_if cif (.clk(clk));

  idl_axi_capture u_cap (
    .clk_i (clk),
    .rst_ni(rst_n),
    .en_i  (cap_en_req),
    .en_o  (cap_en_q),
    .tap   (bus),
    .cap   (cap)
  );

  idl_axi_tracker #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .W_EARLY        (W_EARLY)
  ) u_trk (
    .clk_i (clk),
    .rst_ni(rst_n),
    .en_i      (cap_en_q),
    .preen_en_i(trk_preen_en),
    .settle_i  (trk_settle),
    .cap       (cap),
    .evt       (evt),
    .err_o     (trk_err)
  );

  idl_bte #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .DICT_ENTRIES   (DICT_ENTRIES)
  ) dut (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .scan_en_i(scan_en),
    .cap      (cap),
    .cap_en_i (cap_en_q),
    .cap_en_o (cap_en_req),
    .settle_o (trk_settle),
    .preen_en_o(trk_preen_en),
    .evt      (evt),
    .ts_i     (ts),
    .msg      (msg_if),
    .flush    (fl_if),
    .regs     (reg_if),
    .trace_allow_i(1'b1),  // non-invasive debug enabled (doc/auth.rst)
    .idle_o   (idle)
  );

  idl_axi_tap_chk #(
    .MAX_RD(64),
    .MAX_WR(64)
  ) u_bus_chk (
    .clk_i      (clk),
    .rst_ni     (bus_rst_n),
    .orphan_ok_i(orphan_ok),
    .early_ok_i (1'b0),
    .awvalid    (bus.awvalid),
    .awready    (bus.awready),
    .awid       (bus.awid),
    .awaddr     (bus.awaddr),
    .awlen      (bus.awlen),
    .awsize     (bus.awsize),
    .awburst    (bus.awburst),
    .awlock     (bus.awlock),
    .awcache    (bus.awcache),
    .awprot     (bus.awprot),
    .awqos      (bus.awqos),
    .wvalid     (bus.wvalid),
    .wready     (bus.wready),
    .wdata      (bus.wdata),
    .wstrb      (bus.wstrb),
    .wlast      (bus.wlast),
    .bvalid     (bus.bvalid),
    .bready     (bus.bready),
    .bid        (bus.bid),
    .bresp      (bus.bresp),
    .arvalid    (bus.arvalid),
    .arready    (bus.arready),
    .arid       (bus.arid),
    .araddr     (bus.araddr),
    .arlen      (bus.arlen),
    .arsize     (bus.arsize),
    .arburst    (bus.arburst),
    .arlock     (bus.arlock),
    .arcache    (bus.arcache),
    .arprot     (bus.arprot),
    .arqos      (bus.arqos),
    .rvalid     (bus.rvalid),
    .rready     (bus.rready),
    .rid        (bus.rid),
    .rdata      (bus.rdata),
    .rresp      (bus.rresp),
    .rlast      (bus.rlast)
  );

  // ---------------------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------------------
  axi_tap_agent ag;
  trk_sb        sb;
  bte_model     model;
  bte_decoder   dec;
  bte_cov       cov;
  bte_filt_cov  fcov;
  longint       e;            // rising edges since time 0 (the agent's cycle numbering)
  string        test_name;
  int           scale;
  bit           trace_on;
  int           ready_pct;
  int           flush_lat;    // pulse on flush.req to the decode-stage cycle that takes it
  bit           mon_on;
  bit           sb_on;
  int unsigned  n_epochs;
  int unsigned  n_msgs;
  longint       last_msg_e;
  bit [2:0]     cur_req;      // mode last written
  bit           cur_dcap;
  int unsigned  tot_txn_cmp;  // decoded transactions compared with the agent's record
  int unsigned  tot_cyc_cmp;  // decoded recorded cycles compared with the pins
  longint       sb_first_k;   // agent cycle after which the epoch's transactions count
  int unsigned  n_ambiguous;  // decoded after an overflow behind a lost transaction
  longint       filt_at[$];   // decode-stage cycles of the epoch's filter writes
  // monitor state
  bit           prev_valid;
  bit           prev_ready;
  bte_msg_t     prev_msg;

  function automatic void fail(string s);
    $display("TEST FAILED: [%s] cycle %0d: %s", test_name, e, s);
    $fatal(1);
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic bte_msg_t sample_msg();
    bte_msg_t m;
    m.mtype = msg_if.mtype;
    m.nbytes = int'(msg_if.nbytes);
    for (int i = 0; i < int'(MSG_BYTES); i++) m.payload[i] = msg_if.payload[8*i+:8];
    m.ts = msg_if.ts;
    m.flush = msg_if.flush;
    return m;
  endfunction

  function automatic bte_axi_cyc_t sample_pins();
    bte_axi_cyc_t c;
    c.cycle = e;
    c.awvalid = bus.awvalid;
    c.awready = bus.awready;
    c.aw = '{bus.awid, bus.awaddr, bus.awlen, bus.awsize, bus.awburst, bus.awlock, bus.awcache,
             bus.awprot, bus.awqos};
    c.wvalid = bus.wvalid;
    c.wready = bus.wready;
    c.wdata = bus.wdata;
    c.wstrb = bus.wstrb;
    c.wlast = bus.wlast;
    c.bvalid = bus.bvalid;
    c.bready = bus.bready;
    c.bid = bus.bid;
    c.bresp = bus.bresp;
    c.arvalid = bus.arvalid;
    c.arready = bus.arready;
    c.ar = '{bus.arid, bus.araddr, bus.arlen, bus.arsize, bus.arburst, bus.arlock, bus.arcache,
             bus.arprot, bus.arqos};
    c.rvalid = bus.rvalid;
    c.rready = bus.rready;
    c.rid = bus.rid;
    c.rdata = bus.rdata;
    c.rresp = bus.rresp;
    c.rlast = bus.rlast;
    return c;
  endfunction

  function automatic void accept(bte_msg_t m);
    if (trace_on) begin
      string s = "";
      for (int i = 0; i < int'(m.nbytes); i++) s = {s, $sformatf(" %02h", m.payload[i])};
      $display("TRACE cycle %0d msg type %0h len %0d ts %0d flush %0b:%s", e, m.mtype, m.nbytes,
               m.ts, m.flush, s);
    end
    if (!model.check_msg(m) && !$test$plusargs("NOFAIL")) fail({"model: ", model.err});
    while (model.fq.size() > 0) fcov.sample(model.fq.pop_front());
    dec.put(m);
    if (dec.n_err > 0) fail({"decoder: ", dec.err});
    cov.sample_msg(m);
    n_msgs++;
    last_msg_e = e;
  endfunction

  // Sampling at each rising edge: the values of the cycle that ends there.
  always @(posedge clk) begin
    e++;
    if (e > MAX_CYCLES) fail("watchdog: cycle limit");
    if (model != null) begin
      model.push_tap(sample_pins());
      model.push_ts(e, ts);
    end
    if (sb != null && sb_on) begin
      sb.step(e);
      if (sb.n_err > 0) fail({"tracker: ", sb.err});
      cov.sample_trk(evt.rd_occ, evt.wr_occ, evt.rd_start_valid && !evt.rd_start_tracked,
                     evt.wr_start_valid && !evt.wr_start_tracked, evt.rd_orphan, evt.wr_orphan);
    end
    if (mon_on && rst_n) begin
      if ($isunknown(msg_if.valid)) fail("msg.valid is X");
      if ($isunknown(idle)) fail("idle_o is X");
      if (msg_if.valid) begin
        bte_msg_t m;
        if ($isunknown({msg_if.mtype, msg_if.nbytes, msg_if.ts, msg_if.flush}))
          fail("msg fields X while valid");
        m = sample_msg();
        if (prev_valid && !prev_ready && m != prev_msg)
          fail("msg fields changed while valid and not ready (idl_msg_if)");
        if (msg_if.ready) accept(m);
        prev_msg = m;
      end else if (prev_valid && !prev_ready) begin
        fail("msg.valid withdrawn before ready (idl_msg_if)");
      end
      prev_valid = msg_if.valid;
      prev_ready = msg_if.ready;
    end else begin
      prev_valid = 0;
      prev_ready = 0;
    end
    // drive for the next cycle
    ts <= TS_W'(e + 1);
    msg_if.ready <= ($urandom_range(99) < ready_pct);
  end

  // ---------------------------------------------------------------------------------------
  // Register access (idl_reg_if host): returns the edge at which ack is sampled. The device
  // takes the access at the edge that raises ack (the edge before), so the decode stage sees
  // a write from the ack cycle on (doc/bte.rst, Mode change: accepted at edge w, seen from
  // cycle w + 1).
  task automatic reg_access(bit we, logic [FRAME_OFS_W-1:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata, output longint e_ack,
                            input logic [3:0] strb = 4'hF);
    int n;
    @(posedge clk);
    reg_if.req <= 1'b1;
    reg_if.we <= we;
    reg_if.addr <= addr;
    reg_if.wdata <= wdata;
    reg_if.wstrb <= strb;
    n = 0;
    do begin
      @(posedge clk);
      n++;
      if (n > 200) fail($sformatf("register access to %03h not acknowledged", addr));
    end while (reg_if.ack !== 1'b1);
    // the sampling block counts this edge in the same time step: let it run first
    #0;
    e_ack = e;
    rdata = reg_if.rdata;
    if (reg_if.err !== 1'b0) fail($sformatf("register access to %03h answered err", addr));
    reg_if.req <= 1'b0;
    reg_if.we <= 1'b0;
  endtask

  task automatic reg_write(logic [FRAME_OFS_W-1:0] addr, logic [31:0] wdata, output longint e_ack);
    logic [31:0] d;
    reg_access(1'b1, addr, wdata, d, e_ack);
  endtask

  task automatic reg_read(logic [FRAME_OFS_W-1:0] addr, output logic [31:0] d);
    longint ea;
    reg_access(1'b0, addr, 32'h0, d, ea);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Requested mode and data capture; the model is told the cycle the decode stage sees it.
  task automatic set_mode(bit [2:0] mode, bit dcap);
    longint ea;
    reg_write(BTE_CTRL, {23'd0, dcap, 5'd0, mode}, ea);
    if (trace_on)
      $display("TRACE cycle %0d: BTE_CTRL mode %0d dcap %0b acknowledged", ea, mode, dcap);
    model.write_ctrl(ea, mode, dcap);
    cov.sample_req(cur_req, mode);
    cur_req = mode;
    cur_dcap = dcap;
  endtask

  task automatic set_bound(int unsigned v);
    longint ea;
    reg_write(BTE_MODE_BOUND, v, ea);
    model.write_bound(ea, v);
  endtask

  task automatic set_idle_close(int unsigned v);
    longint ea;
    reg_write(BTE_IDLE_CLOSE, v, ea);
    model.write_idle_close(ea, v);
  endtask

  task automatic set_chan_en(bit [4:0] v);
    longint ea;
    reg_write(BTE_CHAN_EN, {27'd0, v}, ea);
    model.write_chan_en(ea, v);
    filt_at.push_back(ea);
  endtask

  // The address and AxPROT filters, written with the mode off (quasi-static); the model is
  // told the cycle of the last write. The last value written is kept in bf_*.
  bit        bf_used;
  bit [31:0] bf_ctrl;
  bit [31:0] bf_prot;
  bit [39:0] bf_lo[2];
  bit [39:0] bf_hi[2];
  task automatic set_addr_filt(bit [31:0] ctrl, bit [31:0] prot, bit [39:0] lo[2],
                               bit [39:0] hi[2]);
    longint ea;
    for (int r = 0; r < 2; r++) begin
      reg_write(BTE_RANGE_LO_L + 12'(16 * r), lo[r][31:0], ea);
      reg_write(BTE_RANGE_LO_L + 12'(16 * r + 4), {24'd0, lo[r][39:32]}, ea);
      reg_write(BTE_RANGE_HI_L + 12'(16 * r), hi[r][31:0], ea);
      reg_write(BTE_RANGE_HI_L + 12'(16 * r + 4), {24'd0, hi[r][39:32]}, ea);
    end
    reg_write(BTE_PROT_FILT, prot, ea);
    reg_write(BTE_FILT_CTRL, ctrl, ea);
    model.write_filt(ea, ctrl, prot, lo, hi);
    bf_used = 1;
    bf_ctrl = ctrl;
    bf_prot = prot;
    bf_lo = lo;
    bf_hi = hi;
  endtask

  // Random filter registers over addresses masked to 2^amask_bits: two ranges of 2^8 to
  // 2^(amask_bits-1) bytes (sometimes empty), each enabled for AW, AR or both, include or
  // exclude; an AxPROT value and care mask (care 0 half the time).
  task automatic rand_addr_filt(int unsigned amask_bits);
    bit [31:0] ctrl;
    bit [31:0] prot;
    bit [39:0] lo[2];
    bit [39:0] hi[2];
    ctrl = '0;
    for (int r = 0; r < 2; r++) begin
      bit [39:0] sz = 40'(1) << $urandom_range(amask_bits - 1, 8);
      lo[r] = 40'({$urandom(), $urandom()}) & ((40'(1) << amask_bits) - 1);
      hi[r] = lo[r] + sz - 1;
      if ($urandom_range(7) == 0) hi[r] = lo[r] - 1;
      ctrl[8*r+:3] = 3'($urandom());
    end
    prot = {21'd0, ($urandom_range(1) ? 3'($urandom()) : 3'd0), 5'd0, 3'($urandom())};
    // the filter in effect
    if (ctrl[1:0] == 0 && ctrl[9:8] == 0 && prot[10:8] == 0) ctrl[0] = 1'b1;
    set_addr_filt(ctrl, prot, lo, hi);
  endtask

  // BTE_FILT_COUNT and BTE_STATUS[5] against the model (after the epoch's disable).
  task automatic check_filt_regs();
    logic [31:0] d;
    reg_read(BTE_FILT_COUNT, d);
    if (d != model.filt_removed)
      fail($sformatf("BTE_FILT_COUNT %0d, expected %0d", d, model.filt_removed));
    reg_read(BTE_STATUS, d);
    if (d[5] !== model.w_lost_seen)
      fail($sformatf("BTE_STATUS[5] %0b, write-data order lost %0b", d[5], model.w_lost_seen));
    $display("  filter: %0d AW/AR removed; kept AW by data-ahead 00 %0d 01 %0d 10 %0d 11 %0d",
             model.filt_removed, model.n_ww[0], model.n_ww[1], model.n_ww[2], model.n_ww[3]);
    $display("  filter: cycles with AW %0d W %0d B %0d AR %0d R %0d removed", model.n_rm[0],
             model.n_rm[1], model.n_rm[2], model.n_rm[3], model.n_rm[4]);
  endtask

  task automatic set_id_filter(bit [31:0] v);
    longint ea;
    reg_write(BTE_ID_FILTER, v, ea);
    model.write_id_filter(ea, v);
    filt_at.push_back(ea);
  endtask

  // Flush through idl_flush_if: sync two cycles ahead of the req pulse, held until done. The
  // pulse is on the pins in cycle f; the decode stage takes the flush in cycle f + flush_lat
  // (doc/bte.rst, Flush: f + 1; +FLUSH_LAT=n overrides it for diagnosis).
  task automatic do_flush(bit with_sync);
    int n;
    @(posedge clk);
    fl_if.sync <= with_sync;
    wait_cycles(2);
    fl_if.req <= 1'b1;
    @(posedge clk);
    #0;  // the sampling block counts this edge first: e is the pulse's cycle
    model.flush(e + flush_lat, with_sync);
    if (trace_on) $display("TRACE cycle %0d: flush.req pulse (sync %0b)", e, with_sync);
    fl_if.req <= 1'b0;
    n = 0;
    while (fl_if.done !== 1'b1) begin
      @(posedge clk);
      n++;
      if (n > 100000) fail("flush.done never came");
    end
    @(posedge clk);
    fl_if.sync <= 1'b0;
  endtask

  // Flush through BTE_FLUSH; polls [0] until the flush message was accepted.
  task automatic reg_flush(bit with_sync);
    longint ea;
    logic [31:0] d;
    int n;
    reg_write(BTE_FLUSH, {30'd0, with_sync, 1'b1}, ea);
    model.flush(ea, with_sync);
    n = 0;
    do begin
      reg_read(BTE_FLUSH, d);
      n++;
      if (n > 20000) fail("BTE_FLUSH[0] never cleared");
    end while (d[0] !== 1'b0);
  endtask

  // Waits until the encoder is idle (disabled, nothing buffered or offered) for a while, then
  // every item the model expects up to now must have come out. (The model encodes only as far
  // as the messages have come, so that an overflow restart is known before it is passed.)
  task automatic wait_drained();
    int n = 0;
    int quiet = 0;
    while (quiet < 20) begin
      @(posedge clk);
      quiet = (idle === 1'b1 && msg_if.valid === 1'b0) ? quiet + 1 : 0;
      n++;
      if (n > 100000) fail("the encoder never became idle");
    end
    if (model.outstanding(e - 1) > 0) fail({"expected items never came:\n", model.dump()});
  endtask

  // ---------------------------------------------------------------------------------------
  // Epochs
  // ---------------------------------------------------------------------------------------
  // Reset the tracer with the port idle (or, with under_traffic, wherever the agent is),
  // new model and decoder, agent knobs left to the test.
  task automatic start_epoch(bit under_traffic = 0);
    logic [31:0] d;
    mon_on = 0;
    sb_on = 0;
    rst_n <= 1'b0;
    fl_if.req <= 1'b0;
    fl_if.sync <= 1'b0;
    reg_if.req <= 1'b0;
    wait_cycles(3);
    if (!under_traffic) begin
      ag.drain();
      wait_cycles(2);
    end
    agent_defaults();
    filt_at.delete();
    model = new(DICT_ENTRIES, MAX_OUTSTANDING, "bte");
    model.verbose = trace_on;
    model.fcov_en = 1;
    dec = new(DICT_ENTRIES, "bte");
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    model.reset(e + 1);
    wait_cycles(2);
    mon_on = 1;
    cur_req = BMODE_OFF;
    cur_dcap = 0;
    reg_read(BTE_CTRL, d);
    if (d !== 32'h0) fail($sformatf("BTE_CTRL reset value %h", d));
    reg_read(BTE_MODE_BOUND, d);
    if (d[15:0] !== 16'd1024) fail($sformatf("BTE_MODE_BOUND reset value %0d", d[15:0]));
    reg_read(BTE_CHAN_EN, d);
    if (d[4:0] !== 5'h1F) fail($sformatf("BTE_CHAN_EN reset value %h", d));
    reg_read(BTE_IDLE_CLOSE, d);
    if (d[15:0] !== 16'd64) fail($sformatf("BTE_IDLE_CLOSE reset value %0d", d[15:0]));
    n_epochs++;
  endtask

  // Agent knobs of every epoch before the test sets its own: at most MAX_OUTSTANDING in
  // flight per direction (only test_tablefull goes beyond).
  function automatic void agent_defaults();
    int unsigned mo = (MAX_OUTSTANDING < 8) ? MAX_OUTSTANDING : 8;
    ag.max_rd = mo;
    ag.max_wr = mo;
    ag.len_max = 15;
    ag.id_bits = 4;
    ag.interleave = 0;
    ag.ooo = 1;
    // light load by default (bursts of traffic, then gaps): the encoder's output takes at
    // most one message every two cycles, so dense traffic overflows in every mode; the
    // overflow tests raise the load themselves
    ag.idle_pct = 50;
    ag.idle_min = 10;
    ag.idle_max = 50;
    ag.err_pct = 5;
    ag.narrow_pct = 20;
    ag.strb_pct = 20;
    ag.fixed_pct = 10;
    ag.wrap_pct = 15;
    ag.unaligned_pct = 10;
    ag.w_first_pct = 20;
    ag.lock_pct = 0;
    ag.ctrl_pool = 4;
    ag.aw_stall_pct = 10;
    ag.w_stall_pct = 10;
    ag.ar_stall_pct = 10;
    ag.bready_stall_pct = 10;
    ag.rready_stall_pct = 10;
    ag.awready_stall_pct = 20;
    ag.wready_stall_pct = 20;
    ag.arready_stall_pct = 20;
    ag.b_stall_pct = 10;
    ag.r_stall_pct = 10;
    ag.resp_dly_min = 1;
    ag.resp_dly_max = 10;
    ag.seq_pct = 50;
    ag.near_pct = 30;
    ag.pattern = axi_tap_agent::PAT_RANDOM;
    ag.rd_pct = 50;
    ag.idle_payload = axi_tap_agent::IDLE_HOLD;
  endfunction

  // Enable mode with the port idle; the tracker scoreboard starts once the capture runs.
  task automatic enable(bit [2:0] mode, bit dcap);
    if (!ag.all_done()) ag.drain();
    sb = new(evt, ag, MAX_OUTSTANDING, W_EARLY, "trk");
    sb.verbose = trace_on;
    sb_first_k = e;
    set_mode(mode, dcap);
    wait_cycles(8);
    sb.begin_check();
    sb_on = 1;
  endtask

  // Port idle, disable (SYNC with mode off, flush), drain, compare the epoch's transactions.
  task automatic finish(bit compare_txns = 1);
    ag.drain();
    wait_cycles(10);
    if (sb.pending() != 0)
      fail($sformatf("tracker scoreboard: %0d transactions open", sb.pending()));
    sb_on = 0;
    set_mode(BMODE_OFF, cur_dcap);
    wait_drained();
    wait_cycles(20);
    if (model.n_err > 0) fail({"model: ", model.err});
    if (compare_txns) compare_decoded();
    cov.sample_epoch(model, ag);
    print_epoch();
  endtask

  function automatic void print_epoch();
    $display(
      "epoch %0d: %0d msgs, %0d groups, %0d SYNC, %0d MODE (%0d forced), %0d OVERFLOW, %0d flushes",
      n_epochs, model.n_msgs, model.n_groups, model.n_sync, model.n_mode, model.n_forced,
      model.n_ovf, model.n_flush);
    $display(
      "  tracker: starts rd %0d wr %0d, untracked %0d/%0d, orphans %0d/%0d, peak occ %0d/%0d",
      sb.n_start[0], sb.n_start[1], sb.n_untracked[0], sb.n_untracked[1], sb.n_orphan[0],
      sb.n_orphan[1], sb.peak_occ[0], sb.peak_occ[1]);
    $display("  dictionary AW hit %0d miss %0d, AR hit %0d miss %0d; decoded txns %0d",
             model.n_hit[0], model.n_miss[0], model.n_hit[1], model.n_miss[1], dec.txns.size());
  endfunction

  // The decoded transactions against the agent's record: every decoded transaction (not
  // broken by an overflow) is one the agent drove, with the same address cycle, payload,
  // beats and response; with no overflow every transaction the agent drove while tracing is
  // decoded (with no filter active).
  function automatic void compare_decoded(bit expect_all = 1);
    int unsigned ri = 0;
    int unsigned matched = 0;
    axi_txn_rec by_cyc[2][longint];
    bit seen[2][longint];
    foreach (ag.recs[i]) by_cyc[ag.recs[i].dir][ag.recs[i].cyc_addr] = ag.recs[i];
    foreach (dec.txns[i]) begin
      bte_dec_txn d = dec.txns[i];
      axi_txn_rec r;
      longint k;
      bit ambiguous = 0;
      longint gap_end;
      if (d.broken || d.orphan || !d.has_addr) continue;
      k = d.cyc_addr - 4;
      if (!by_cyc[d.is_write].exists(k))
        fail($sformatf("decoded %s at cycle %0d: the agent has no such transaction", d.str(), k));
      r = by_cyc[d.is_write][k];
      if (d.txn != r.to_txn())
        fail($sformatf("decoded payload %p, driven %p (%s)", d.txn, r.to_txn(), r.str()));
      // an older transaction of the same ID (or, for write data, any older write) that the
      // stream lost in an overflow, or that could not be checked itself, was still open: a
      // decoder cannot attribute the later beats and responses, so only the address is
      // compared (seen: transactions checked whole, in order)
      gap_end = -1;
      foreach (dec.gaps[g])
      if (dec.gaps[g].to >= 0 && dec.gaps[g].to - 4 <= k) gap_end = dec.gaps[g].to - 4;
      // a write whose own data began before the restart lost it
      if (r.dir == axi_txn_rec::WR && gap_end >= 0 && r.cyc_beat.size() > 0 &&
          r.cyc_beat[0] <= gap_end)
        ambiguous = 1;
      foreach (ag.recs[j]) begin
        axi_txn_rec o = ag.recs[j];
        if (o.cyc_addr >= r.cyc_addr) break;
        if (o.dir != r.dir || o.cyc_addr <= sb_first_k || seen[o.dir].exists(o.cyc_addr)) continue;
        if (o.id == r.id && o.cyc_resp >= r.cyc_addr) ambiguous = 1;
        if (o.dir == axi_txn_rec::WR && o.cyc_beat.size() > 0 && gap_end >= 0 &&
            o.cyc_beat[o.cyc_beat.size()-1] >= gap_end)
          ambiguous = 1;
      end
      // filters in effect (from the epoch's first filter write to its last, which restores
      // them) while this transaction, or an older one of its ID (for write data, any older
      // write), was open: the stream may show only part of it, so a decoder cannot attribute
      // the later beats and responses either (doc/stream.rst, Cycles); the model has checked
      // every record
      if (filt_at.size() > 0) begin
        longint fa = filt_at[0] - 4;
        longint fz = filt_at[filt_at.size()-1] - 4;
        foreach (ag.recs[j]) begin
          axi_txn_rec o = ag.recs[j];
          if (o.cyc_addr > r.cyc_addr) break;
          if (o.dir != r.dir || (o.id != r.id && o.dir != axi_txn_rec::WR)) continue;
          if (o.cyc_addr < fz && (o.cyc_resp < 0 || o.cyc_resp >= fa)) ambiguous = 1;
        end
      end
      if (ambiguous) begin
        n_ambiguous++;
        continue;
      end
      if (d.complete) begin
        if (d.cyc_resp - 4 != r.cyc_resp) begin
          foreach (ag.recs[j])
          if (ag.recs[j].cyc_resp == d.cyc_resp - 4)
            $display("  the response at %0d is that of %s", d.cyc_resp - 4, ag.recs[j].str());
          fail($sformatf(
               "decoded completion at %0d, driven at %0d (%s)", d.cyc_resp - 4, r.cyc_resp, r.str()
               ));
        end
        // a read completes at its RLAST beat (that beat's response) or, at the master
        // operation level, at its RC item (the burst response)
        if (d.resp != (d.is_write ? r.resp : r.beat_resp[r.len]) &&
            (d.is_write || d.resp != r.burst_resp()))
          fail($sformatf("decoded response %0d (%s)", d.resp, r.str()));
      end
      if (d.last.size() > 0) begin
        if (d.last.size() != r.nbeats()) begin
          foreach (d.cyc_beat[b]) $display("  decoded beat at %0d", d.cyc_beat[b] - 4);
          foreach (r.cyc_beat[b]) $display("  driven beat at %0d", r.cyc_beat[b]);
          foreach (dec.gaps[g])
          $display("  gap %0d..%0d", dec.gaps[g].from - 4, dec.gaps[g].to - 4);
          fail($sformatf("decoded %0d beats of %s", d.last.size(), r.str()));
        end
        for (int b = 0; b < int'(r.nbeats()); b++) begin
          if (d.cyc_beat[b] - 4 != r.cyc_beat[b])
            fail($sformatf(
                 "beat %0d decoded at %0d, driven at %0d (%s)",
                 b,
                 d.cyc_beat[b] - 4,
                 r.cyc_beat[b],
                 r.str()
                 ));
          if (d.last[b] != (b == int'(r.len)))
            fail($sformatf("beat %0d last flag (%s)", b, r.str()));
          if (r.dir == axi_txn_rec::WR && d.strb[b] != r.strb[b])
            fail($sformatf(
                 "beat %0d strobes %02h, driven %02h (%s)", b, d.strb[b], r.strb[b], r.str()));
          if (cur_dcap && d.data[b] != r.data[b])
            fail($sformatf("beat %0d data %h, driven %h (%s)", b, d.data[b], r.data[b], r.str()));
        end
      end
      if (d.complete) seen[d.is_write][k] = 1;
      matched++;
    end
    tot_txn_cmp += matched;
    if (expect_all && dec.n_ovf == 0) begin
      int unsigned n_exp = 0;
      foreach (ag.recs[i]) if (ag.recs[i].cyc_addr > sb_first_k) n_exp++;
      if (matched != n_exp)
        fail($sformatf("%0d transactions decoded, %0d driven while tracing", matched, n_exp));
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------
  `include "tests/test_modes.svh"
  `include "tests/test_modechg.svh"
  `include "tests/test_forced.svh"
  `include "tests/test_tablefull.svh"
  `include "tests/test_orphan.svh"
  `include "tests/test_overflow.svh"
  `include "tests/test_reset.svh"
  `include "tests/test_narrow.svh"
  `include "tests/test_filter.svh"
  `include "tests/test_random.svh"
  `include "tests/test_flushlat.svh"
  `include "tests/test_rate.svh"
  `include "tests/test_seqwrap.svh"
  `include "tests/test_covfill.svh"
  `include "tests/test_mtflush.svh"
  `include "tests/test_ovfwfirst.svh"
  `include "tests/test_bfilt_range.svh"
  `include "tests/test_bfilt_prot.svh"
  `include "tests/test_bfilt_worder.svh"
  `include "tests/test_bfilt_ovf.svh"
  `include "tests/test_bfilt_regs.svh"

  initial begin
    int unsigned seed;
    string t;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if (!$value$plusargs("SCALE=%d", scale)) scale = 1;
    trace_on = $test$plusargs("TRACE");
    if (!$value$plusargs("FLUSH_LAT=%d", flush_lat)) flush_lat = 1;
    process::self().srandom(seed);
    e = 0;
    rst_n = 1'b0;
    bus_rst_n = 1'b0;
    scan_en = 1'b0;
    orphan_ok = 1'b0;
    ts = '0;
    ready_pct = 100;
    mon_on = 0;
    sb_on = 0;
    fl_if.req = 1'b0;
    fl_if.sync = 1'b0;
    reg_if.req = 1'b0;
    reg_if.we = 1'b0;
    reg_if.addr = '0;
    reg_if.wdata = '0;
    reg_if.wstrb = '0;
    msg_if.ready = 1'b1;
    ag = new(bus, cif, seed, "tap0");
    cov = new();
    fcov = new();
    wait_cycles(3);
    bus_rst_n <= 1'b1;
    t = test_name;
    if (t == "all" || t == "modes") begin
      test_name = "modes";
      test_modes();
    end
    if (t == "all" || t == "modechg") begin
      test_name = "modechg";
      test_modechg();
    end
    if (t == "all" || t == "forced") begin
      test_name = "forced";
      test_forced();
    end
    if (t == "all" || t == "tablefull") begin
      test_name = "tablefull";
      test_tablefull();
    end
    if (t == "all" || t == "orphan") begin
      test_name = "orphan";
      test_orphan();
    end
    if (t == "all" || t == "overflow") begin
      test_name = "overflow";
      test_overflow();
    end
    if (t == "all" || t == "reset") begin
      test_name = "reset";
      test_reset();
    end
    if (t == "all" || t == "narrow") begin
      test_name = "narrow";
      test_narrow();
    end
    if (t == "all" || t == "filter") begin
      test_name = "filter";
      test_filter();
    end
    if (t == "all" || t == "random") begin
      test_name = "random";
      test_random();
    end
    if (t == "all" || t == "rate") begin
      test_name = "rate";
      test_rate();
    end
    if (t == "flushlat") begin
      test_name = "flushlat";
      test_flushlat();
    end
    if (t == "all" || t == "seqwrap") begin
      test_name = "seqwrap";
      test_seqwrap();
    end
    if (t == "all" || t == "covfill") begin
      test_name = "covfill";
      test_covfill();
    end
    if (t == "all" || t == "mtflush") begin
      test_name = "mtflush";
      test_mtflush();
    end
    if (t == "all" || t == "ovfwfirst") begin
      test_name = "ovfwfirst";
      test_ovfwfirst();
    end
    // the address filter tests (doc/filter.rst, Bus encoder) run only by name
    if (t == "bfilt_range") test_bfilt_range();
    if (t == "bfilt_prot") test_bfilt_prot();
    if (t == "bfilt_worder") test_bfilt_worder();
    if (t == "bfilt_ovf") test_bfilt_ovf();
    if (t == "bfilt_regs") test_bfilt_regs();
    if (n_epochs == 0) fail($sformatf("no test named %s", t));
    test_name = t;
    $display("SUMMARY: %0d epochs, %0d cycles, %0d messages, %0d transactions compared", n_epochs,
             e, n_msgs, tot_txn_cmp);
    cov.report();
    $display("TEST PASSED");
    $finish;
  end
endmodule
