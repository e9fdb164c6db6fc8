// tb_ite: unit testbench of the instruction trace encoder idl_ite. Expected values come from
// the reference model (dv/model: ite_model, pc_decoder), written from doc/stream.rst.
// Every cycle (at the falling edge) the bench drives RETIRE_WIDTH slots from ite_stim, a
// timestamp counter that sometimes holds, msg.ready with random backpressure and the flush
// request; it feeds the same slots to ite_model. Every message accepted on msg is checked
// by ite_model.check_msg (records, REPEAT expansion, message rules, OVERFLOW recovery) and
// decoded by pc_decoder, whose rebuilt pc sequence must equal the retired pcs driven
// (segment-wise around OVERFLOW; less those the model found untraced: a re-enable that
// waited for the flush of the disable, slots after the cut of a disable window).
// Registers go through idl_reg_if (req held until ack).
// Tests, one per file in dv/ite/tests, run in sequence with +TEST=all (default) or alone
// with +TEST=<name>; each runs one or more epochs from reset with a final flush with SYNC.
// Plusargs: +SEED=n (default 1), +TEST=name, +SCALE=n (cycles multiplier, default 1),
// +TRACE (print every valid slot and every message), +OVF_LENIENT (diagnosis: accept a low
// OVERFLOW count).
module tb_ite #(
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
  import idl_model_pkg::*;
  import ite_tb_pkg::*;


  // register offsets of frame 16 + i (doc/registers.rst)
  localparam logic [FRAME_OFS_W-1:0] ITE_CTRL = 12'h000;
  localparam logic [FRAME_OFS_W-1:0] ITE_SYNC_PERIOD = 12'h004;
  localparam logic [FRAME_OFS_W-1:0] ITE_IDLE_CLOSE = 12'h008;
  localparam logic [FRAME_OFS_W-1:0] ITE_FLUSH = 12'h00C;
  localparam logic [FRAME_OFS_W-1:0] ITE_STATUS = 12'h010;
  localparam logic [FRAME_OFS_W-1:0] ITE_OVF_COUNT = 12'h014;
  localparam logic [FRAME_OFS_W-1:0] ITE_DROP_COUNT = 12'h018;
  localparam logic [FRAME_OFS_W-1:0] ITE_CLKGATE = 12'h01C;
  // the filters (doc/filter.rst, doc/registers.rst frame 16 + i, 0x020 to 0x07C)
  localparam logic [FRAME_OFS_W-1:0] ITE_FILT_CTRL = 12'h020;
  localparam logic [FRAME_OFS_W-1:0] ITE_SS_CTRL = 12'h024;
  localparam logic [FRAME_OFS_W-1:0] ITE_FILT_STATUS = 12'h028;
  localparam logic [FRAME_OFS_W-1:0] ITE_OFF_COUNT = 12'h02C;
  localparam logic [FRAME_OFS_W-1:0] ITE_START_L = 12'h030;
  localparam logic [FRAME_OFS_W-1:0] ITE_STOP_L = 12'h038;
  localparam logic [FRAME_OFS_W-1:0] ITE_RANGE_LO_L = 12'h040;  // + 0x10 r
  localparam logic [FRAME_OFS_W-1:0] ITE_RANGE_HI_L = 12'h048;  // + 0x10 r
  localparam longint MAX_CYCLES = 64'd20_000_000;  // absolute watchdog
  // No message while records are due: a HIT run closes only at 8192 occurrences and a
  // message holds ten such runs, so a tight loop may legally hold records this long.
  localparam longint STALL_CYCLES = 64'd150_000;

  logic             clk;
  logic             rst_n;
  logic             scan_en;
  logic [TS_W-1:0]  ts;
  logic             idle;
  logic [31:0]      cg_written;  // ITE_CLKGATE as last written
  // The sequencer state at the encoder's seq_i, which is the core domain's seq_q
  // (doc/filter.rst, Sequencer state crossing): driven with the slots at the falling edge,
  // so the slots sampled at the next edge, and later, are compared with it; the model is told
  // in the same cycle. seq_next is applied at the next drive_cycle.
  logic [1:0]       seq_drv;
  logic [1:0]       seq_mdl;   // the state the model holds (seq_drv follows it a cycle later)
  logic [1:0]       seq_next;

  idl_retire_if #(.RETIRE_WIDTH(RETIRE_WIDTH)) ret_if ();
  idl_msg_if msg_if ();
  idl_flush_if fl_if ();
  idl_reg_if #(.AW(FRAME_OFS_W)) reg_if ();

  idl_ite #(
    .RETIRE_WIDTH(RETIRE_WIDTH),
    .DICT_ENTRIES(DICT_ENTRIES)
  ) dut (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .scan_en_i(scan_en),
    .retire   (ret_if),
    .ts_i     (ts),
    .seq_i    (seq_drv),  // sequencer state as the core domain holds it (seq_q)
    .msg      (msg_if),
    .flush    (fl_if),
    .regs     (reg_if),
    .trace_allow_i(1'b1),  // non-invasive debug enabled (doc/auth.rst)
    .trace_dis_i  (1'b0),
    .idle_o   (idle)
  );

  // ---------------------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------------------
  ite_model        model;
  pc_decoder       dec;
  ite_stim         stim;
  ite_cov          cov;
  ite_filt_cov     fcov;
  // filter registers programmed at the next start_epoch (filt_used: the test uses them; the
  // release-1 tests leave them at reset and never access them)
  bit              filt_used;
  bit [31:0]       pf_ctrl;
  bit [1:0]        pf_ssc;
  bit [PC_W-1:0]   pf_start;
  bit [PC_W-1:0]   pf_stop;
  bit [PC_W-1:0]   pf_lo[4];
  bit [PC_W-1:0]   pf_hi[4];
  int              st_traced;
  int              st_untraced;
  longint unsigned drv[$];
  longint          drv_cyc[$];    // cycle of each driven pc (pcs the model finds untraced go)
  longint          cyc;
  bit              quiet;
  bit              stim_on;
  bit              mon_on;
  int              ready_pct;
  int              ready_release;  // > 0: cycles until ready_pct returns to 100
  int              ts_hold_pct;
  int              scale;
  string           test_name;
  bit              trace_on;
  // flush request sequencer (flush_if)
  bit              fl_cmd;
  bit              fl_cmd_sync;
  int              fl_state;
  int              fl_wait;
  int              fl_lead;       // cycles from the command to the req pulse (at least 2)
  int              fl_gap;        // > 0: no slot in the last fl_gap cycles up to the req
  bit              fl_quiet_after;  // retirement stops at the req (the test restarts it)
  bit              fl_hold_slots;
  int              fill_target;   // >= 0: retirement stops once model.n_entries reaches it
  int              n_flush_msgs;
  int              n_done;
  int              n_flush_req;
  // monitor state
  bit              prev_valid;
  bit              prev_ready;
  mdl_msg_t        prev_msg;
  longint          valid_rise;
  longint          last_accept;
  int              n_accepted;
  // statistics over the whole run
  int              tot_msgs;
  int              tot_items;
  int              tot_ovf;
  int              tot_resync;
  int              tot_pcs;
  int              tot_epochs;
  int              st_hit;
  int              st_miss;
  int              st_trap;
  int              st_priv;
  int              st_fwd0;
  int              st_fwd1;
  int              st_nb[5];
  int              st_nt[5];
  int              st_close[5];
  int              st_repeat;
  int              st_sync_end;
  int              st_trap_unknown;
  int              st_marker;
  int              st_ovf_flush;
  int              st_rep_8192;
  int              st_hit_after_8192;
  int              st_rep_grow;
  int              fold_log[$];   // repeat records seen, (P << 24) | count (test_seqrep)
  int              st_fold_recs[5];
  int              st_fold_limit[5];
  int              st_fold_after_limit[5];
  int              st_fold_grow[5];
  int              st_close_run[5][5];

  function automatic void fail(string s);
    $display("TEST FAILED: [%s] cycle %0d: %s", test_name, cyc, s);
    $fatal(1);
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > MAX_CYCLES) fail("watchdog: cycle limit");
  end

  // ---------------------------------------------------------------------------------------
  // Per-cycle driver and monitor (falling edge: drive, then sample 1 ns later)
  // ---------------------------------------------------------------------------------------
  task automatic drive_cycle();
    mdl_slot_t slots[$];
    // flush request: sync fl_lead (at least two) cycles ahead of the req pulse, held until
    // done; with fl_gap > 0 no slot retires in the fl_gap cycles that end with the pulse
    case (fl_state)
      0:
      if (fl_cmd) begin
        fl_if.sync = fl_cmd_sync;
        fl_wait = fl_lead;
        fl_state = 1;
      end
      1: begin
        fl_wait--;
        // fl_wait is now the number of cycles from these slots to the req pulse
        if (fl_wait == 0) begin
          fl_if.req = 1'b1;
          if (fl_quiet_after) quiet = 1;
          model.flush(fl_cmd_sync);
          n_flush_req++;
          fl_state = 2;
        end
      end
      2: begin
        fl_if.req = 1'b0;
        fl_state = 3;
      end
      default: ;
    endcase
    fl_hold_slots = (fl_state == 1 || (fl_state == 2 && fl_if.req)) && fl_wait < fl_gap;
    // fill_entries: the slots pushed so far reached the entry count, none from this cycle on
    if (fill_target >= 0 && model.n_entries >= fill_target) quiet = 1;
    if ($urandom_range(99) >= ts_hold_pct) ts = ts + 1;
    stim.next_cycle(quiet || !stim_on || fl_hold_slots, slots);
    // the compare stage evaluates the slots of the ingress register with seq_i of the cycle
    // after their sampling edge: the pin follows the model one cycle later, so that the
    // slots pushed with the model's new state are compared with it
    seq_drv = seq_mdl;
    if (seq_next != seq_mdl) begin
      seq_mdl = seq_next;
      model.set_seq(seq_next);
    end
    // the driven pcs the decoder must rebuild: retired instructions the filters trace
    model.push_cycle(slots, ts, cyc + 1);
    if (model.is_enabled())
      foreach (slots[i])
        if (slots[i].valid && slots[i].itype != ITYPE_EXC && slots[i].itype != ITYPE_INT) begin
          if (model.trc_q[i]) begin
            drv.push_back(slots[i].pc);
            drv_cyc.push_back(cyc + 1);
            st_traced++;
          end else st_untraced++;
        end
    while (model.fs_q.size() > 0) fcov.sample(model.fs_q.pop_front());
    if (trace_on)
      foreach (slots[i])
        if (slots[i].valid)
          $display(
            "TRACE cycle %0d slot %0d pc %h itype %0d priv %0d en %0b",
            cyc + 1,
            i,
            slots[i].pc,
            slots[i].itype,
            slots[i].priv,
            model.is_enabled()
          );
    for (int i = 0; i < int'(RETIRE_WIDTH); i++) begin
      ret_if.valid[i] = slots[i].valid;
      ret_if.pc[i] = slots[i].pc;
      ret_if.itype[i] = itype_e'(slots[i].itype);
      ret_if.priv[i] = priv_e'(slots[i].priv);
      ret_if.cause[i] = slots[i].cause;
    end
    if (ready_release > 0) begin
      ready_release--;
      if (ready_release == 0) ready_pct = 100;
    end
    msg_if.ready = ($urandom_range(99) < ready_pct);
  endtask

  function automatic mdl_msg_t sample_msg();
    mdl_msg_t m;
    m.mtype = msg_if.mtype;
    m.nbytes = int'(msg_if.nbytes);
    for (int i = 0; i < int'(MSG_BYTES); i++) m.payload[i] = msg_if.payload[8*i+:8];
    m.ts = msg_if.ts;
    m.flush = msg_if.flush;
    return m;
  endfunction

  function automatic void accept(mdl_msg_t m);
    if (trace_on)
      $display(
        "TRACE cycle %0d message type %0h, %0d bytes, flush %0b, ts %0h",
        cyc,
        m.mtype,
        m.nbytes,
        m.flush,
        m.ts
      );
    if (!model.check_msg(m, valid_rise)) fail({"model: ", model.err, "\n", model.dump()});
    dec.put(m);
    if (dec.n_err > 0) fail({"pc_decoder: ", dec.err});
    cov.sample_msg(m);
    while (model.cov_q.size() > 0) begin
      mdl_item_t it;
      it = model.cov_q.pop_front();
      cov.sample_item(it);
      if (it.kind == IT_REC) begin
        case (it.rkind)
          RK_HIT: begin
            st_hit++;
            if (it.fwd_cyc == 0) st_fwd0++;
            if (it.fwd_cyc == 1) st_fwd1++;
          end
          RK_MISS: begin
            st_miss++;
            st_nb[it.nb]++;
            st_nt[it.nt]++;
          end
          RK_TRAP: st_trap++;
          RK_PRIV: st_priv++;
          default: ;
        endcase
      end
    end
    while (model.close_q.size() > 0) begin
      int r;
      r = model.close_q.pop_front();
      cov.sample_close(r);
      st_close[r]++;
    end
    while (model.fold_q.size() > 0) begin
      int r;
      r = model.fold_q.pop_front();
      cov.sample_repeat(r);
      fold_log.push_back(r & ~(1 << 20));
    end
    while (model.close_run_q.size() > 0) cov.sample_close_run(model.close_run_q.pop_front());
    while (model.grow_q.size() > 0) cov.sample_grow(model.grow_q.pop_front());
    while (model.lim_q.size() > 0) cov.sample_after_limit(model.lim_q.pop_front());
    while (model.ev_q.size() > 0) cov.sample_event(model.ev_q.pop_front());
    if (m.flush) n_flush_msgs++;
    n_accepted++;
    last_accept = cyc;
  endfunction

  task automatic monitor_cycle();
    mdl_msg_t m;
    if (!mon_on || !rst_n) begin
      prev_valid = 0;
      prev_ready = 0;
      return;
    end
    if ($isunknown(msg_if.valid)) fail("msg.valid is X");
    if ($isunknown(fl_if.done)) fail("flush.done is X");
    if ($isunknown(idle)) fail("idle_o is X");
    if (msg_if.valid) begin
      if ($isunknown({msg_if.mtype, msg_if.nbytes, msg_if.ts, msg_if.flush}))
        fail("msg fields X while valid");
      m = sample_msg();
      for (int i = 0; i < int'(m.nbytes) && i < int'(MSG_BYTES); i++)
      if ($isunknown(msg_if.payload[8*i+:8])) fail($sformatf("msg payload byte %0d X", i));
      if (!prev_valid) valid_rise = cyc;
      if (prev_valid && !prev_ready &&
          (m.mtype != prev_msg.mtype || m.nbytes != prev_msg.nbytes || m.ts != prev_msg.ts ||
           m.flush != prev_msg.flush || m.payload != prev_msg.payload))
        fail("msg fields changed while valid and not ready (idl_msg_if)");
      if (msg_if.ready) accept(m);
      prev_msg = m;
    end else if (prev_valid && !prev_ready) begin
      fail("msg.valid withdrawn before ready (idl_msg_if)");
    end
    prev_valid = msg_if.valid;
    prev_ready = msg_if.ready;
    if (fl_if.done) begin
      n_done++;
      if (n_done > n_flush_msgs) fail("flush.done before the flush message was accepted");
      if (fl_state == 3) begin
        fl_state = 0;
        fl_cmd = 0;
      end
    end
    if (model.outstanding() > 0 && n_accepted > 0 && cyc - last_accept > STALL_CYCLES)
      fail($sformatf(
           "watchdog: no message for %0d cycles with %0d records due",
           STALL_CYCLES,
           model.outstanding()
           ));
  endtask

  always @(negedge clk) begin
    if (model != null) begin
      drive_cycle();
      #1;
      monitor_cycle();
    end
  end

  // ---------------------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------------------
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic reg_access(bit we, logic [FRAME_OFS_W-1:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata);
    int n;
    @(negedge clk);
    reg_if.req = 1'b1;
    reg_if.we = we;
    reg_if.addr = addr;
    reg_if.wdata = wdata;
    reg_if.wstrb = 4'hF;
    n = 0;
    do begin
      @(negedge clk);
      #2;
      n++;
      if (n > 2000) fail($sformatf("register access to %03h not acknowledged", addr));
    end while (reg_if.ack !== 1'b1);
    rdata = reg_if.rdata;
    if (reg_if.err !== 1'b0) fail($sformatf("register access to %03h answered err", addr));
    // idl_reg_if: the host drops req in the cycle after ack, so req is still high at the
    // edge that samples the ack
    @(negedge clk);
    reg_if.req = 1'b0;
    reg_if.we = 1'b0;
  endtask

  task automatic reg_write(logic [FRAME_OFS_W-1:0] addr, logic [31:0] wdata);
    logic [31:0] d;
    reg_access(1'b1, addr, wdata, d);
  endtask

  task automatic reg_read(logic [FRAME_OFS_W-1:0] addr, output logic [31:0] d);
    reg_access(1'b0, addr, 32'h0, d);
  endtask

  // Writes the filter registers of pf_* (the encoder disabled: the quasi-static ones answer
  // PSLVERR while EN reads 1) and tells the model.
  task automatic write_filters();
    reg_write(ITE_SS_CTRL, {30'd0, pf_ssc});
    reg_write(ITE_START_L, pf_start[31:0]);
    reg_write(ITE_START_L + 12'h4, pf_start[63:32]);
    reg_write(ITE_STOP_L, pf_stop[31:0]);
    reg_write(ITE_STOP_L + 12'h4, pf_stop[63:32]);
    for (int r = 0; r < 4; r++) begin
      reg_write(ITE_RANGE_LO_L + 12'(16 * r), pf_lo[r][31:0]);
      reg_write(ITE_RANGE_LO_L + 12'(16 * r + 4), pf_lo[r][63:32]);
      reg_write(ITE_RANGE_HI_L + 12'(16 * r), pf_hi[r][31:0]);
      reg_write(ITE_RANGE_HI_L + 12'(16 * r + 4), pf_hi[r][63:32]);
    end
    reg_write(ITE_FILT_CTRL, pf_ctrl);
    model.set_filt_static(pf_ssc, pf_start, pf_stop, pf_lo, pf_hi);
    model.set_filt_ctrl(pf_ctrl);
  endtask

  // ITE_FILT_CTRL written while tracing (live), retirement quiet around the write so that
  // the slots on each side are those the model compares with the old and the new value.
  task automatic filt_live(bit [31:0] v);
    bit q;
    q = quiet;
    quiet = 1;
    wait_cycles(3);
    model.set_filt_ctrl(v);
    reg_write(ITE_FILT_CTRL, v);
    wait_cycles(3);
    quiet = q;
  endtask

  // Disable, write the filter registers of pf_* and enable again (the quasi-static fields
  // change only while disabled); the disable's flush ends with its SYNC_END as release 1's.
  task automatic refilter();
    set_enable(0);
    wait_cycles(20);
    write_filters();
    set_enable(1);
  endtask

  // Random filter registers around the program's addresses near base: ranges of 2^12 to
  // 2^31 bytes (sometimes empty, LO > HI), random include/exclude kinds and enables, a
  // random privilege mask (0b111 half the time), sequencer mask 0xF (the bench holds the
  // sequencer state at 0), start and stop points at pcs the program visits (pick).
  function automatic void rand_filters(bit [PC_W-1:0] base, bit [PC_W-1:0] pick[$]);
    bit [3:0] ren;
    bit [3:0] rex;
    bit [2:0] pm;
    for (int r = 0; r < 4; r++) begin
      bit [PC_W-1:0] sz;
      sz = 64'(1) << $urandom_range(31, 12);
      pf_lo[r] = (pick.size() > 0 && $urandom_range(1)) ? pick[$urandom_range(pick.size() - 1)] :
                 base + {32'h0, $urandom()};
      pf_lo[r][1:0] = 2'b00;
      pf_hi[r] = pf_lo[r] + sz - 4;
      if ($urandom_range(9) == 0) pf_hi[r] = pf_lo[r] - 4;  // empty range
    end
    ren = 4'($urandom());
    rex = 4'($urandom());
    if ($urandom_range(3) == 0) ren = 4'd0;
    pm = ($urandom_range(1)) ? 3'b111 : 3'($urandom());
    pf_ctrl = {16'd0, rex, ren, 4'hF, 1'b0, pm};
    pf_ssc = 2'($urandom());
    pf_start = (pick.size() > 0) ? pick[$urandom_range(pick.size() - 1)] : base;
    pf_stop = (pick.size() > 0) ? pick[$urandom_range(pick.size() - 1)] : base;
  endfunction

  // One pc of every block of the program so far (start and stop points, range bounds).
  function automatic void filt_picks(ref bit [PC_W-1:0] q[$]);
    q.delete();
    foreach (stim.starts[i]) begin
      int l;
      l = stim.blk[stim.starts[i]].len;
      q.push_back(stim.starts[i] + 64'(4 * $urandom_range((l > 0) ? l - 1 : 0)));
    end
  endfunction

  // A register access that may answer err (returned in e instead of failing).
  task automatic reg_access_err(bit we, logic [FRAME_OFS_W-1:0] addr, logic [31:0] wdata,
                                output logic [31:0] rdata, output bit e);
    int n;
    @(negedge clk);
    reg_if.req = 1'b1;
    reg_if.we = we;
    reg_if.addr = addr;
    reg_if.wdata = wdata;
    reg_if.wstrb = 4'hF;
    n = 0;
    do begin
      @(negedge clk);
      #2;
      n++;
      if (n > 2000) fail($sformatf("register access to %03h not acknowledged", addr));
    end while (reg_if.ack !== 1'b1);
    rdata = reg_if.rdata;
    e = (reg_if.err === 1'b1);
    @(negedge clk);
    reg_if.req = 1'b0;
    reg_if.we = 1'b0;
  endtask

  // Filter registers at reset values (pf_*).
  function automatic void reset_filters();
    pf_ctrl = 32'h0000_00F7;
    pf_ssc = 2'b00;
    pf_start = '0;
    pf_stop = '0;
    foreach (pf_lo[r]) begin
      pf_lo[r] = '0;
      pf_hi[r] = '0;
    end
  endfunction

  // The filter status and TRACE_OFF count against the model (filter tests only).
  task automatic check_filt_regs();
    logic [31:0] d;
    reg_read(ITE_OFF_COUNT, d);
    if (d != model.n_off_taken)
      fail($sformatf("ITE_OFF_COUNT %0d, TRACE_OFF records seen %0d", d, model.n_off_taken));
    reg_read(ITE_FILT_STATUS, d);
    if (d[0] !== model.f_on || d[1] !== model.f_ss)
      fail($sformatf(
           "ITE_FILT_STATUS ON %0b SS %0b, model %0b %0b", d[0], d[1], model.f_on, model.f_ss));
    if (d[3:2] !== seq_drv)
      fail($sformatf("ITE_FILT_STATUS.SEQ %0d, sequencer state driven %0d", d[3:2], seq_drv));
    if (model.n_off_taken > 0 && d[5:4] !== model.last_off_rsn)
      fail($sformatf(
           "ITE_FILT_STATUS.REASON %0d, last TRACE_OFF seen %0d", d[5:4], model.last_off_rsn));
  endtask

  // Enable or disable with the retirement quiet around the register write. Clearing EN is a
  // flush with SYNC; the model is told before the write, as for a register flush.
  task automatic set_enable(bit en);
    bit q;
    q = quiet;
    quiet = 1;
    wait_cycles(3);
    model.set_enable(en);
    reg_write(ITE_CTRL, {31'd0, en});
    wait_cycles(3);
    quiet = q;
  endtask

  // Flush through idl_flush_if; with SYNC the retirement is quiet around the request so
  // that the cycle of the cut is known.
  task automatic do_flush(bit with_sync);
    bit q;
    int n;
    q = quiet;
    if (with_sync) begin
      quiet = 1;
      wait_cycles(3);
    end
    fl_cmd_sync = with_sync;
    fl_cmd = 1;
    n = 0;
    while (fl_cmd) begin
      @(negedge clk);
      n++;
      if (n > 200000) fail("flush.done never came");
    end
    if (with_sync) wait_cycles(3);
    quiet = q;
  endtask

  // Flush through the ITE_FLUSH register (retirement quiet around the whole access). The
  // model is told before the write: the request reaches the encoder during the access, and
  // its timestamp is at least that of the cycle the access starts in.
  task automatic reg_flush(bit with_sync);
    bit q;
    q = quiet;
    quiet = 1;
    wait_cycles(3);
    model.flush(with_sync);
    reg_write(ITE_FLUSH, {30'd0, with_sync, 1'b1});
    wait_cycles(3);
    quiet = q;
  endtask

  // Interface flush whose req pulse comes gap cycles after the last slot that may retire
  // before it (gap 0: slots retire in the cycle of the pulse too, and follow the flush);
  // retirement resumes after the pulse. Waits for flush.done.
  task automatic flush_gap(bit with_sync, int gap);
    int n;
    fl_lead = (gap > 2) ? gap : 2;
    fl_gap = gap;
    fl_cmd_sync = with_sync;
    fl_cmd = 1;
    n = 0;
    while (fl_cmd) begin
      @(negedge clk);
      n++;
      if (n > 200000) fail("flush.done never came");
    end
    fl_lead = 2;
    fl_gap = 0;
  endtask

  // All records due must come out within IDLE_CLOSE plus the pipeline latency once the
  // output is ready and nothing retires.
  task automatic drain(int unsigned idle_close);
    int r;
    int n;
    bit q;
    r = ready_pct;
    q = quiet;
    quiet = 1;
    ready_pct = 100;
    n = 0;
    while (model.outstanding() > 0) begin
      @(negedge clk);
      n++;
      if (n > int'(idle_close) + 200)
        fail({
             $sformatf(
               "%0d records not out %0d cycles after retirement stopped (IDLE_CLOSE %0d)",
               model.outstanding(),
               n,
               idle_close
             ),
             "\n",
             model.dump()
             });
    end
    ready_pct = r;
    quiet = q;
  endtask

  // Reset the encoder, make a new model and decoder, program and enable (retirement starts
  // at once unless start_quiet).
  task automatic start_epoch(int unsigned sync_period, int unsigned idle_close,
                             bit [PC_W-1:0] entry, bit traffic_in_reset = 0, bit start_quiet = 0);
    logic [31:0] d;
    quiet = !traffic_in_reset;
    mon_on = 0;
    rst_n = 1'b0;
    fl_if.req = 1'b0;
    fl_if.sync = 1'b0;
    fl_cmd = 0;
    fl_state = 0;
    fl_lead = 2;
    fl_gap = 0;
    fl_quiet_after = 0;
    reg_if.req = 1'b0;
    model = new(RETIRE_WIDTH, DICT_ENTRIES, sync_period);
    model.set_idle_close(idle_close);
    model.set_seq(seq_mdl);
    model.cov_en = 1;
    model.ovf_count_strict = !$test$plusargs("OVF_LENIENT");
    dec = new(DICT_ENTRIES);
    if (!traffic_in_reset || stim == null) stim = new(RETIRE_WIDTH, entry);
    drv.delete();
    drv_cyc.delete();
    fill_target = -1;
    n_flush_msgs = 0;
    n_done = 0;
    n_flush_req = 0;
    n_accepted = 0;
    last_accept = cyc;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);
    quiet = 1;
    mon_on = 1;
    reg_read(ITE_CTRL, d);
    if (d[0] !== 1'b0) fail("ITE_CTRL.EN not 0 after reset");
    reg_read(ITE_SYNC_PERIOD, d);
    if (d[15:0] !== 16'd1024)
      fail($sformatf("ITE_SYNC_PERIOD reset value %0d, expected 1024", d[15:0]));
    reg_read(ITE_IDLE_CLOSE, d);
    if (d[15:0] !== 16'd64) fail($sformatf("ITE_IDLE_CLOSE reset value %0d, expected 64", d[15:0]));
    reg_write(ITE_SYNC_PERIOD, sync_period);
    reg_write(ITE_IDLE_CLOSE, idle_close);
    cg_written = {($urandom_range(3) != 0), 15'd0, 16'($urandom_range(40, 2))};
    reg_write(ITE_CLKGATE, cg_written);
    tot_epochs++;
    ready_release = 0;
    model.fcov_en = 1;
    if (filt_used) write_filters();
    set_enable(1);
    stim_on = 1;
    quiet = start_quiet;
  endtask

  // A ring of DICT_ENTRIES + 1 blocks of three instructions from a, each ending with a jump
  // to the next one 2^32 bytes on: under FIFO replacement every jump is a MISS of 7 to 11
  // bytes, so a held output fills the open message and the record buffer within tens of
  // cycles (no REPEAT run absorbs the stream).
  task automatic miss_ring(bit [PC_W-1:0] a);
    for (int i = 0; i <= int'(DICT_ENTRIES); i++) begin
      bit [PC_W-1:0] s;
      s = a + {32'(i), 32'h0};
      stim.def_block(s, 3, ITYPE_JUMP, (i == int'(DICT_ENTRIES)) ? a : s + {32'h1, 32'h0}, 100, -1);
    end
  endtask

  // Waits until the retirement generator holds (stop_at_trap, stop_at_xret).
  task automatic wait_hold();
    int n;
    n = 0;
    while (!stim.hold) begin
      @(negedge clk);
      n++;
      if (n > 100000) fail("the retirement generator never reached its stop");
    end
  endtask

  // Waits until the model has seen n OVERFLOW messages.
  task automatic wait_ovf(int n);
    int k;
    k = 0;
    while (model.n_ovf_msgs < n) begin
      @(negedge clk);
      k++;
      if (k > 100000) fail($sformatf("OVERFLOW message %0d never came", n));
    end
  endtask

  // Polls ITE_FLUSH until bit 0 (flush in progress) clears.
  task automatic wait_reg_flush_done();
    logic [31:0] d;
    int n;
    n = 0;
    do begin
      reg_read(ITE_FLUSH, d);
      n++;
      if (n > 20000) fail("ITE_FLUSH[0] never cleared");
    end while (d[0] !== 1'b0);
  endtask

  // Close the epoch: flush with SYNC, everything delivered, rebuilt pcs equal the driven
  // ones, counters equal what was seen.
  task automatic end_epoch();
    logic [31:0] d;
    string r;
    longint unsigned drv_t[$];
    bit q;
    // retirement stays quiet from the flush to the last register read: the model's state
    // (ITE_FILT_STATUS, the counts) is that of the slots pushed so far, which the encoder
    // takes two cycles later, so a slot retiring during a read would race with it
    q = quiet;
    quiet = 1;
    do_flush(1);
    drain(model.idle_close);
    if (!model.final_check()) fail({"model at end: ", model.err});
    // pcs driven while the model traced them that the encoder did not trace by the rules (a
    // re-enable that waited for the flush of the disable, slots after the cut of a disable)
    foreach (drv[i]) if (!model.untraced(drv_cyc[i])) drv_t.push_back(drv[i]);
    drv = drv_t;
    r = dec.compare(drv, 1);
    if (r != "") begin
      for (int i = (drv.size() > 4) ? drv.size() - 4 : 0; i < drv.size(); i++)
      $display("  driven pc #%0d = %h", i, drv[i]);
      for (int i = (dec.pcs.size() > 6) ? dec.pcs.size() - 6 : 0; i < dec.pcs.size(); i++)
      $display("  rebuilt pc #%0d = %h", i, dec.pcs[i]);
      fail({"pc sequence: ", r, "\n", model.dump()});
    end
    if (dec.seg_start.size() > model.n_ovf_msgs + 1)
      fail($sformatf(
           "%0d rebuilt segments for %0d OVERFLOW messages", dec.seg_start.size(), model.n_ovf_msgs
           ));
    if (filt_used) check_filt_regs();
    reg_read(ITE_STATUS, d);
    if (d[0] !== 1'b1) fail("ITE_STATUS.enabled not set");
    if (d[2] !== (model.n_ovf_msgs > 0))
      fail($sformatf("ITE_STATUS.overflow %0b after %0d OVERFLOW messages", d[2], model.n_ovf_msgs
           ));
    reg_read(ITE_OVF_COUNT, d);
    if (d != model.n_ovf_msgs)
      fail($sformatf("ITE_OVF_COUNT %0d, OVERFLOW messages seen %0d", d, model.n_ovf_msgs));
    reg_read(ITE_DROP_COUNT, d);
    if (model.n_dropped < 65535 && longint'(d) != model.n_dropped)
      fail($sformatf("ITE_DROP_COUNT %0d, OVERFLOW counts add up to %0d", d, model.n_dropped));
    tot_msgs += model.n_msgs[0];
    tot_items += model.n_items;
    tot_ovf += model.n_ovf_msgs;
    tot_resync += model.n_resync;
    tot_pcs += dec.pcs.size();
    st_repeat += model.n_repeat_recs;
    st_sync_end += model.n_sync_end;
    st_trap_unknown += model.n_trap_unknown;
    st_marker += model.n_marker;
    st_ovf_flush += model.n_ovf_flush;
    st_rep_8192 += model.n_rep_8192;
    st_hit_after_8192 += model.n_hit_after_8192;
    st_rep_grow += model.n_rep_grow;
    for (int p = 1; p <= 4; p++) begin
      st_fold_recs[p] += model.n_fold_recs[p];
      st_fold_limit[p] += model.n_fold_limit[p];
      st_fold_after_limit[p] += model.n_fold_after_limit[p];
      st_fold_grow[p] += model.n_fold_grow[p];
      for (int r = 0; r < 5; r++) st_close_run[r][p] += model.n_close_run[r][p];
    end
    $display("[%s] epoch: %0d retired pcs rebuilt in %0d segments, %0d messages, %0d OVERFLOW",
             test_name, drv.size(), dec.seg_start.size(), model.n_msgs[0], model.n_ovf_msgs);
    quiet = q;
  endtask

  // Retire until the slots from now on have written n record-buffer entries (model
  // n_entries: slots with records), then keep retirement quiet (from the next cycle).
  task automatic fill_entries(int n);
    int k;
    fill_target = model.n_entries + n;
    quiet = 0;
    k = 0;
    while (!quiet || model.n_entries < fill_target) begin
      @(negedge clk);
      k++;
      if (k > 20000) fail($sformatf("fill_entries(%0d) never reached its count", n));
    end
    fill_target = -1;
  endtask

  // One round of a disable under stress (test_disfull, test_disreen, test_disovf). From a
  // drained pipeline with retirement quiet: the output is held, the slots write n entries,
  // retirement goes on for run_on more cycles (with trap, a trap slot follows and waits for
  // its handler), EN is cleared (retirement quiet around the write), the output
  // stays held for hold cycles; with reen, EN is set again and instructions retire from
  // reen_cycles before the output opens to 40 cycles after; then EN is set (if not yet),
  // retirement runs and the pipeline drains. Returns the model's record of the
  // disable's flush (its request and end timestamps, OVERFLOW or SYNC_END at its end).
  task automatic dis_round(int n, int run_on, bit trap, int hold, bit reen, int reen_cycles,
                           output ite_model::dis_rec_t rec);
    int nd;
    nd = model.dis_q.size();
    ready_pct = 0;
    wait_cycles(4);
    fill_entries(n);
    if (run_on > 0) begin
      quiet = 0;
      wait_cycles(run_on);
      quiet = 1;
    end
    if (trap) begin
      stim.trap_next = 1;
      stim.stop_at_trap = 1;
      quiet = 0;
      wait_hold();
      quiet = 1;
    end
    wait_cycles(8);
    set_enable(0);
    wait_cycles(hold);
    if (reen) begin
      set_enable(1);
      stim.hold = 0;
      quiet = 0;
      wait_cycles(reen_cycles);
    end
    // with reen, instructions go on retiring while the output opens and the waiting flush
    // entry is written, so slots retire on both sides of the cycle the re-enable takes effect
    ready_pct = 100;
    wait_cycles(40);
    quiet = 1;
    if (!reen) set_enable(1);
    stim.hold = 0;
    quiet = 0;
    wait_cycles($urandom_range(60, 20));
    drain(model.idle_close);
    if (model.dis_q.size() != nd + 1)
      fail($sformatf("%0d disable flushes ended in the round, expected 1", model.dis_q.size() - nd
           ));
    rec = model.dis_q[nd];
  endtask

  task automatic run_random(int n);
    for (int i = 0; i < n; i += 100) begin
      ready_pct = $urandom_range(100, 40);
      wait_cycles(100);
    end
  endtask

  `include "tests/test_loop.svh"
  `include "tests/test_disc.svh"
  `include "tests/test_thrash.svh"
  `include "tests/test_sync.svh"
  `include "tests/test_flush.svh"
  `include "tests/test_overflow.svh"
  `include "tests/test_ovfq.svh"
  `include "tests/test_reset.svh"
  `include "tests/test_edge.svh"
  `include "tests/test_random.svh"
  `include "tests/test_flushtrap.svh"
  `include "tests/test_ovflush.svh"
  `include "tests/test_repeat.svh"
  `include "tests/test_flushbusy.svh"
  `include "tests/test_noend.svh"
  `include "tests/test_flushpipe.svh"
  `include "tests/test_disfull.svh"
  `include "tests/test_disreen.svh"
  `include "tests/test_disovf.svh"
  `include "tests/test_dis2slot.svh"
  `include "tests/test_fullrate.svh"
  `include "tests/test_seqrep.svh"
  `include "tests/test_farself.svh"
  `include "tests/test_filt_range.svh"
  `include "tests/test_filt_priv.svh"
  `include "tests/test_filt_ss.svh"
  `include "tests/test_filt_rand.svh"
  `include "tests/test_filt_regs.svh"
  `include "tests/test_filt_reset.svh"
  `include "tests/test_filt_seq.svh"

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if (!$value$plusargs("SCALE=%d", scale)) scale = 1;
    trace_on = $test$plusargs("TRACE");
    process::self().srandom(seed);
    cyc = 0;
    rst_n = 1'b0;
    scan_en = 1'b0;
    ts = 48'({$urandom(), $urandom()});
    ready_pct = 100;
    ready_release = 0;
    ts_hold_pct = 20;
    fl_lead = 2;
    fl_gap = 0;
    quiet = 1;
    stim_on = 0;
    mon_on = 0;
    cov = new();
    fcov = new();
    seq_drv = 2'd0;
    seq_mdl = 2'd0;
    seq_next = 2'd0;
    filt_used = 0;
    reset_filters();
    begin
      string t;
      t = test_name;
      if (t == "all" || t == "loop") begin
        test_name = "loop";
        test_loop();
      end
      if (t == "all" || t == "disc") begin
        test_name = "disc";
        test_disc();
      end
      if (t == "all" || t == "thrash") begin
        test_name = "thrash";
        test_thrash();
      end
      if (t == "all" || t == "sync") begin
        test_name = "sync";
        test_sync();
      end
      if (t == "all" || t == "flush") begin
        test_name = "flush";
        test_flush();
      end
      if (t == "all" || t == "overflow") begin
        test_name = "overflow";
        test_overflow();
      end
      if (t == "all" || t == "ovfq") begin
        test_name = "ovfq";
        test_ovfq();
      end
      if (t == "all" || t == "reset") begin
        test_name = "reset";
        test_reset();
      end
      if (t == "all" || t == "edge") begin
        test_name = "edge";
        test_edge();
      end
      if (t == "all" || t == "random") begin
        test_name = "random";
        test_random();
      end
      if (t == "all" || t == "flushtrap") begin
        test_name = "flushtrap";
        test_flushtrap();
      end
      if (t == "all" || t == "ovflush") begin
        test_name = "ovflush";
        test_ovflush();
      end
      if (t == "all" || t == "repeat") begin
        test_name = "repeat";
        test_repeat();
      end
      if (t == "all" || t == "flushbusy") begin
        test_name = "flushbusy";
        test_flushbusy();
      end
      if (t == "all" || t == "noend") begin
        test_name = "noend";
        test_noend();
      end
      if (t == "all" || t == "flushpipe") begin
        test_name = "flushpipe";
        test_flushpipe();
      end
      if (t == "all" || t == "disfull") begin
        test_name = "disfull";
        test_disfull();
      end
      if (t == "all" || t == "disreen") begin
        test_name = "disreen";
        test_disreen();
      end
      if (t == "all" || t == "disovf") begin
        test_name = "disovf";
        test_disovf();
      end
      if (t == "all" || t == "dis2slot") begin
        test_name = "dis2slot";
        test_dis2slot();
      end
      if (t == "all" || t == "fullrate") begin
        test_name = "fullrate";
        test_fullrate();
      end
      if (t == "all" || t == "seqrep") begin
        test_name = "seqrep";
        test_seqrep();
      end
      if (t == "all" || t == "farself") begin
        test_name = "farself";
        test_farself();
      end
      // the filter tests (doc/filter.rst) run only by name: +TEST=all keeps release 1's set
      if (t == "filt_range") test_filt_range();
      if (t == "filt_priv") test_filt_priv();
      if (t == "filt_ss") test_filt_ss();
      if (t == "filt_rand") test_filt_rand();
      if (t == "filt_regs") test_filt_regs();
      if (t == "filt_reset") test_filt_reset();
      if (t == "filt_seq") test_filt_seq();
      if (tot_epochs == 0) fail($sformatf("no test named %s", t));
      test_name = t;
    end
    // ITE_CLKGATE is RW (doc/registers.rst): [15:0] idle cycles and [31] read back as last
    // written (each epoch writes it after its reset). Read at the end, so that the epochs'
    // cycles and draws are those of the runs without this check.
    begin
      logic [31:0] d;
      reg_read(ITE_CLKGATE, d);
      if (d[15:0] !== cg_written[15:0] || d[31] !== cg_written[31])
        fail($sformatf("ITE_CLKGATE reads %08h, last written %08h", d, cg_written));
    end
    $display("SUMMARY: %0d epochs, %0d cycles, %0d messages, %0d expected items,", tot_epochs, cyc,
             tot_msgs, tot_items);
    $display("SUMMARY: %0d pcs rebuilt, %0d OVERFLOW, %0d resyncs", tot_pcs, tot_ovf, tot_resync);
    $display("COVER records: hit %0d miss %0d trap %0d priv %0d repeat-records %0d", st_hit,
             st_miss, st_trap, st_priv, st_repeat);
    $display("COVER forwarding: hit on entry written same cycle %0d, previous cycle %0d", st_fwd0,
             st_fwd1);
    $display("COVER miss slices branch n=0..4: %0d %0d %0d %0d %0d; target: %0d %0d %0d %0d %0d",
             st_nb[0], st_nb[1], st_nb[2], st_nb[3], st_nb[4], st_nt[0], st_nt[1], st_nt[2],
             st_nt[3], st_nt[4]);
    $display("COVER close reasons full %0d idle %0d flush %0d sync %0d overflow %0d", st_close[0],
             st_close[1], st_close[2], st_close[3], st_close[4]);
    $display("COVER SYNC_END %0d, TRAP nh=7 %0d, flush markers %0d, flushes inside overflow %0d",
             st_sync_end, st_trap_unknown, st_marker, st_ovf_flush);
    $display("COVER REPEAT of 8192 %0d, HIT after a run of 8192 %0d, REPEAT growth closes %0d",
             st_rep_8192, st_hit_after_8192, st_rep_grow);
    for (int p = 1; p <= 4; p++) begin
      $display("COVER period %0d: %0d repeat records, %0d at the limit, %0d continued past it,", p,
               st_fold_recs[p], st_fold_limit[p], st_fold_after_limit[p]);
      $display(
        "COVER period %0d: %0d growth closes; closes with the run open %s %0d %0d %0d %0d %0d", p,
        st_fold_grow[p], "(full idle flush sync overflow)", st_close_run[0][p], st_close_run[1][p],
        st_close_run[2][p], st_close_run[3][p], st_close_run[4][p]);
    end
    if (st_traced + st_untraced > 0)
      $display(
        "COVER filters: %0d retired instructions traced, %0d not traced", st_traced, st_untraced
      );
    $display("TEST PASSED");
    $finish;
  end
endmodule
