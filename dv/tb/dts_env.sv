// dts_env: the top-level environment of tb_dts shared by every test. It owns the APB and
// retirement BFMs, a retirement monitor per core (samples the slots at the falling core-clock
// edge, i.e. what the encoder captures at the next rising edge, while the testbench has the
// core's encoder enabled), the sink readout and stream decoder, the pc decoders (the
// testbench's own itrace_decoder and the model's pc_decoder), the reference model of each
// instruction source (ite_model, pktz_model), the scoreboard and the coverage.
// The model predicts each source's records from the driven slots; what it cannot predict,
// the timing, it is told through the unit interfaces of each core's trace path only
// (itrace_tap_if): the timestamp each slot is stamped with (the encoder's ts_i), and for each
// message the cycle it was offered to the packetizer (when it was closed: idle close, full,
// before a SYNC or an OVERFLOW). With these the model checks every message timestamp, that no
// message closes for idle before ITE_IDLE_CLOSE cycles, and after an OVERFLOW finds the slot
// of the restarting SYNC_START and the dropped count. The message contents it checks are the
// packets decoded from the sink; each must equal the message the encoder handed over.
// Flushes are told to the model when the testbench requests them, only while retirement is
// quiet (with flushes during retirement the model is not used). +MODEL_OVF=0 stops the
// model at each source's first OVERFLOW (see check_models).
// With rc_check set (run-control and power tests) every capture also enables the system
// source, and its PKT_RUNCTL packets are checked against the system model (smdl) by the
// run-control scoreboard (rcsb), which records the cores' run-control pin events.
class dts_env #(
  int RW = 2  // retirement slots per core
);
  // Register addresses (doc/registers.rst)
  localparam logic [16:0] A_ID = 17'h00000;
  localparam logic [16:0] A_TS_CTRL = 17'h01000;
  localparam logic [16:0] A_TS_VALUE_LO = 17'h01004;
  localparam logic [16:0] A_TS_VALUE_HI = 17'h01008;
  localparam logic [16:0] A_FUN_CTRL = 17'h02000;
  localparam logic [16:0] A_FUN_SRC_EN = 17'h02004;
  localparam logic [16:0] A_FUN_SYNC_PER = 17'h02008;
  localparam logic [16:0] A_FUN_FLUSH = 17'h0200C;
  localparam logic [16:0] A_FUN_STATUS = 17'h02010;
  localparam logic [16:0] A_SINK_CTRL = 17'h03000;
  localparam logic [16:0] A_SINK_STATUS = 17'h03004;
  localparam logic [16:0] A_SINK_WPTR = 17'h03008;
  localparam logic [16:0] A_SINK_TRIGPTR = 17'h0300C;
  localparam logic [16:0] A_SINK_POST = 17'h03010;
  localparam logic [16:0] A_SINK_RPTR = 17'h03014;
  localparam logic [16:0] A_SINK_FILL = 17'h03020;
  localparam logic [16:0] A_SINK_TRIGGER = 17'h03024;
  localparam logic [16:0] A_SINK_DEPTH = 17'h03028;
  localparam logic [16:0] A_IRQ_STATUS = 17'h00020;
  localparam logic [16:0] A_IRQ_ENABLE = 17'h00024;
  localparam logic [16:0] A_ERR_STATUS = 17'h00028;
  localparam logic [16:0] A_SINK_THRESH = 17'h0301C;
  // Frame 4, memory sink (doc/sink_mem.rst, Registers)
  localparam logic [16:0] A_MSINK_CTRL = 17'h04000;
  localparam logic [16:0] A_MSINK_STATUS = 17'h04004;
  localparam logic [16:0] A_MSINK_WPTR = 17'h04008;
  localparam logic [16:0] A_MSINK_TRIGPTR = 17'h0400C;
  localparam logic [16:0] A_MSINK_POST = 17'h04010;
  localparam logic [16:0] A_MSINK_RPTR = 17'h04014;
  localparam logic [16:0] A_MSINK_THRESH = 17'h0401C;
  localparam logic [16:0] A_MSINK_FILL = 17'h04020;
  localparam logic [16:0] A_MSINK_TRIGGER = 17'h04024;
  localparam logic [16:0] A_MSINK_BASE_LO = 17'h04028;
  localparam logic [16:0] A_MSINK_BASE_HI = 17'h0402C;
  localparam logic [16:0] A_MSINK_SIZE = 17'h04030;
  localparam logic [16:0] A_MSINK_AXI = 17'h04034;
  localparam logic [16:0] A_MSINK_ERR = 17'h04038;
  localparam logic [16:0] A_MSINK_ERR_LO = 17'h0403C;
  localparam logic [16:0] A_MSINK_ERR_HI = 17'h04040;
  localparam logic [16:0] A_ITE0 = 17'h10000;
  localparam logic [11:0] O_ITE_CTRL = 12'h000;
  localparam logic [11:0] O_ITE_SYNC_PER = 12'h004;
  localparam logic [11:0] O_ITE_IDLE = 12'h008;
  localparam logic [11:0] O_ITE_FLUSH = 12'h00C;
  localparam logic [11:0] O_ITE_STATUS = 12'h010;
  localparam logic [11:0] O_ITE_OVF = 12'h014;
  localparam logic [11:0] O_ITE_DROP = 12'h018;
  // the instruction filters (doc/registers.rst, frame 16 + i, 0x020 to 0x07C)
  localparam logic [11:0] O_ITE_FILT_CTRL = 12'h020;
  localparam logic [11:0] O_ITE_SS_CTRL = 12'h024;
  localparam logic [11:0] O_ITE_FILT_STATUS = 12'h028;
  localparam logic [11:0] O_ITE_OFF_COUNT = 12'h02C;
  localparam logic [11:0] O_ITE_START_L = 12'h030;
  localparam logic [11:0] O_ITE_STOP_L = 12'h038;
  localparam logic [11:0] O_ITE_RANGE_LO_L = 12'h040;  // + 0x10 r
  localparam logic [11:0] O_ITE_RANGE_HI_L = 12'h048;  // + 0x10 r
  // Frame 8, system source (doc/sys_src.rst, Registers)
  localparam logic [16:0] A_SYS_CTRL = 17'h08000;
  localparam logic [16:0] A_SYS_SYNC_PERIOD = 17'h08004;

  // Configuration (tb_dts parameters)
  int unsigned num_cores;
  int unsigned num_taps;
  int unsigned funnel_w;
  int unsigned sink_bytes;
  int unsigned depth;
  int unsigned dict_entries;
  int unsigned nsrc;
  string       cases_dir = "build/cases";

  virtual tb_ctrl_if                         ctl;
  virtual clk_if                             cvif[4];
  virtual idl_retire_if #(.RETIRE_WIDTH(RW)) rvif[4];
  virtual itrace_tap_if                      tvif[4];

  // One message taken by a packetizer, with the core cycle it was first offered in (the
  // numbering of the cycles given to the model with the slots).
  typedef struct {
    idl_model_pkg::mdl_msg_t m;
    longint                  cyc;
  } tap_msg_t;

  apb_bfm                    apb;
  jtag_bfm                   jtag;  // JTAG debugger (set by tb_dts)
  retire_bfm #(RW)           rt[4];
  stream_decoder             sdec;
  itrace_decoder             idec[4];
  itrace_scoreboard          sb;
  dts_coverage               cov;
  exp_trace                  exp[4];
  idl_model_pkg::ite_model   model[4];
  idl_model_pkg::pktz_model  pktz[4];
  idl_model_pkg::pc_decoder  pdec[4];
  axi_mem_agent              mem;   // slave memory of the memory sink's AXI master (tb_dts)
  qch_ctrl_model             qcore[4];  // SoC Q-Channel controller of core domain i (tb_dts)
  qch_ctrl_model             qsys;      // SoC Q-Channel controller of the subsystem (tb_dts)
  virtual clk_mon            cmon;      // clock monitor (tb_dts)
  bit                        fun_rec;         // record the funnel output handshakes
  time                       fun_word_t[$];  // time of each word taken from the funnel
  rc_core_model #(RW)        rc[4]; // run-control side of each core (tb_dts, connect_rc)
  idl_sys_model_pkg::sys_model smdl;  // system source model for the PKT_RUNCTL check
  runctl_scoreboard          rcsb;    // run-control pin events against PKT_RUNCTL packets
  bit                        rc_check;  // captures enable and check the system source

  // Bus trace (tap j is funnel source 4 + j): one AXI agent per tap, the testbench's bus
  // decoder and scoreboard per tap, the bus coverage. Connected by tb_dts (connect_tap).
  virtual idl_axi_if         bvif[4];
  axi_tap_agent              agt[4];
  bus_decoder                bdec[4];
  bus_scoreboard             bsb[4];
  bus_coverage               bcov;
  bit                        bus_orphan_ok[4];  // tap j's checker accepts orphan responses
  bit                        bus_early_ok[4];   // tap j's checker accepts early write responses
  bit                        msink_fault_ok;  // the memory sink's slave may inject faults
  longint                    tr_map[$];  // trace-cycle count at each cycle of agt[0]

  // Encoder settings the tests program (also told to the model)
  int unsigned sync_period = 1024;
  int unsigned idle_close = 64;
  int unsigned sink_mode;
  bit          use_model = 1;
  bit          no_tap = 0;       // no message tap (netlist run): no check_models, no first ts
  bit          model_ovf = 1;    // the model goes on past an OVERFLOW (+MODEL_OVF=0: it stops)
  bit          mon_en[4];        // the testbench has this core's encoder enabled
  bit          first_pend[4];    // no valid slot seen yet since the encoder was enabled
  longint      first_tcyc[4];    // trace cycles at the first valid slot after enable
  longint      cyc[4];           // core cycles seen by the monitor
  tap_msg_t    tapq[4][$];       // messages taken since clear_expect, per core
  bit          tap_pend[4];      // a message is offered and not yet taken
  longint      tap_offer[4];     // cycle it was first offered in
  bit          draining;         // the capture is read while it runs (stream_decoder.drain)
  int unsigned seed;

  function new(int unsigned num_cores, int unsigned num_taps, int unsigned funnel_w,
               int unsigned sink_bytes, int unsigned dict_entries, virtual tb_ctrl_if ctl,
               apb_bfm apb, int unsigned seed);
    this.num_cores    = num_cores;
    this.num_taps     = num_taps;
    this.funnel_w     = funnel_w;
    this.sink_bytes   = sink_bytes;
    this.depth        = sink_bytes / (funnel_w / 8);
    this.dict_entries = dict_entries;
    this.nsrc         = num_cores + num_taps + 1;
    this.ctl          = ctl;
    this.apb          = apb;
    this.seed         = seed;
    if (!$value$plusargs("SYNC_PERIOD=%d", sync_period)) sync_period = 1024;
    if (!$value$plusargs("IDLE_CLOSE=%d", idle_close)) idle_close = 64;
    if ($test$plusargs("NO_MODEL")) use_model = 0;
    // +NO_TAP (the netlist run of make netlist-sim only): no message tap exists, so the
    // captures are checked without the tapped messages and the reference model.
    if ($test$plusargs("NO_TAP")) no_tap = 1;
    if ($test$plusargs("MODEL_OVF=0")) model_ovf = 0;
    sdec = new(apb, funnel_w, depth, num_cores, num_taps);
    smdl = new(num_cores, num_taps);
    begin
      int unsigned ch;
      int unsigned sh;
      int unsigned eq;
      if (!$value$plusargs("CORE_HALF_PS=%d", ch)) ch = 1111;
      if (!$value$plusargs("SYS_HALF_PS=%d", sh)) sh = 1250;
      if (!$value$plusargs("CLK_EQUAL=%d", eq)) eq = 0;
      // The slowest core's period (the others are up to 4 ps per half period longer).
      smdl.set_periods(2.0 * (ch + 4), 2.0 * sh, (eq != 0) ? 2.0 * sh : 2506.0);
    end
    rcsb = new(smdl, ctl, num_cores);
    sb   = new();
    cov  = new();
    bcov = new();
    for (int c = 0; c < 4; c++) begin
      idec[c]   = new(dict_entries);
      exp[c]    = new();
      mon_en[c] = 0;
      cyc[c]    = 0;
    end
    new_models();
  endfunction

  // Connects core c's virtual interfaces (called by tb_dts for c < NUM_CORES).
  function void connect_core(int c, virtual idl_retire_if #(.RETIRE_WIDTH(RW)) rv,
                             virtual clk_if cv, virtual itrace_tap_if tv);
    rvif[c] = rv;
    cvif[c] = cv;
    tvif[c] = tv;
    rt[c]   = new(rv, cv, seed * 16 + c + 1);
  endfunction

  // Makes core c's run-control model on its rc_if and retire_bfm (called by tb_dts at time
  // 0, after connect_core); tb_dts then runs it.
  function void connect_rc(int c, virtual rc_if v);
    rc[c] = new(c, v, rt[c], seed * 16 + c + 9);
    rc[c].init();
    rcsb.connect(c, v);
  endfunction

  // Takes the memory sink's slave memory (called by tb_dts at time 0).
  function void attach_mem(axi_mem_agent m);
    mem = m;
  endfunction

  // Connects tap j's AXI port (called by tb_dts for j < NUM_TAPS): the agent drives it on
  // the system clock.
  function void connect_tap(int j, virtual idl_axi_if bv, virtual clk_if sys_cv);
    bvif[j] = bv;
    agt[j]  = new(bv, sys_cv, seed * 64 + 32 + j, $sformatf("tap%0d", j));
    agt[j].idle();
    bdec[j] = new(j, dict_entries);
    bsb[j]  = new();
    if (j == 0)
      fork
        map_trace_cycles();
      join_none
  endfunction

  // tr_map[k]: ctl.trace_gcycles in system cycle k of agt[0] (sampled at the falling edge, after
  // the agent counted the rising edge), so that a bus packet's timestamp can be placed on the
  // agent's cycles. The time base's count, which holds while the subsystem is stopped
  // (doc/pwr.rst, Subsystem quiesce, Timestamp).
  protected task map_trace_cycles();
    forever begin
      @(negedge ctl.sys_clk);
      while (tr_map.size() < agt[0].cycle) tr_map.push_back(ctl.trace_gcycles);
      if (tr_map.size() == agt[0].cycle) tr_map.push_back(ctl.trace_gcycles);
    end
  endtask

  // Register address in the frame of tap j's bus trace encoder (frame 20 + j).
  function logic [16:0] bte_addr(int j, logic [11:0] ofs);
    return 17'h14000 + 17'(j) * 17'h01000 + 17'(ofs);
  endfunction

  function void new_models();
    for (int c = 0; c < 4; c++) begin
      model[c] = new(RW, dict_entries, sync_period);
      model[c].set_idle_close(idle_close);
      model[c].cov_en = 1;
      model[c].fcov_en = fcov_on;
      model[c].set_filt_static(f_ssc[c], f_start[c], f_stop[c], f_lo[c], f_hi[c]);
      model[c].set_filt_ctrl(f_ctrl[c]);
      model[c].set_seq(f_seq);
      pktz[c]  = new(funnel_w);
      pdec[c]  = new(dict_entries);
    end
  endfunction

  function void fail(string why);
    $display("TEST FAILED: %s (time %0t, system cycle %0d)", why, $time, ctl.sys_cycles);
    $fatal(1);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------------------
  task wr(input logic [16:0] addr, input logic [31:0] data);
    bit err;
    apb.write(addr, data, 4'hF, err);
    if (err) fail($sformatf("PSLVERR on write of %08h to %05h", data, addr));
  endtask

  task rd(input logic [16:0] addr, output logic [31:0] data);
    bit err;
    apb.read(addr, data, err);
    if (err) fail($sformatf("PSLVERR on read of %05h", addr));
  endtask

  task rd_expect(input logic [16:0] addr, input logic [31:0] exp_v, input string name);
    logic [31:0] d;
    rd(addr, d);
    if (d !== exp_v) fail($sformatf("%s (%05h): read %08h, expected %08h", name, addr, d, exp_v));
  endtask

  function logic [16:0] ite_addr(int c, logic [11:0] ofs);
    return A_ITE0 + 17'(c) * 17'h01000 + 17'(ofs);
  endfunction

  task wait_sys(int unsigned n);
    repeat (n) @(posedge ctl.sys_clk);
  endtask

  // ---------------------------------------------------------------------------------------
  // Reset and monitors
  // ---------------------------------------------------------------------------------------
  // Holds reset for n system cycles (at least four TCK cycles: 20 ns each), then waits for
  // every domain to leave reset.
  task reset_dut(int unsigned n = 64);
    rcsb.on = 0;
    smdl.reset();
    ctl.rst_n <= 1'b0;
    wait_sys(n);
    ctl.rst_n <= 1'b1;
    wait_sys(16);
    for (int c = 0; c < 4; c++) mon_en[c] = 0;
  endtask

  // Monitor of core c, called by tb_dts at every falling edge of its clock: while mon_en[c]
  // is set, each valid slot goes into exp[c] and the cycle's valid slots, with the timestamp
  // at the encoder's input, into the model (every cycle, so that the model knows the cycle
  // and timestamp of a flush). Every message the packetizer takes goes into tapq[c].
  function void sample_core(int c);
    idl_model_pkg::mdl_slot_t slots[$];
    cyc[c]++;
    sample_msg(c);
    if (!mon_en[c]) return;
    for (int k = 0; k < RW; k++) begin
      idl_model_pkg::mdl_slot_t s;
      if (rvif[c].valid[k] !== 1'b1) continue;
      s.valid = 1;
      s.pc    = rvif[c].pc[k];
      s.itype = rvif[c].itype[k];
      s.priv  = rvif[c].priv[k];
      s.cause = rvif[c].cause[k];
      slots.push_back(s);
    end
    model[c].push_cycle(slots, tvif[c].ts, cyc[c]);
    // the first SYNC_START is at the first slot the filters trace (every retired
    // instruction's with the filter registers at reset; a trap slot is never the first)
    foreach (slots[k])
    if (first_pend[c] && model[c].trc_q[k]) begin
      first_pend[c] = 0;
      // The time base's count (trace_gcycles): the timestamp holds while the subsystem
      // is stopped (doc/pwr.rst, Subsystem quiesce, Timestamp), trace_cycles does not.
      first_tcyc[c] = ctl.trace_gcycles;
    end
    // what the trace must rebuild: the slots the filters trace (the model's decision, from
    // doc/filter.rst; with the filter registers at reset every slot)
    foreach (slots[k])
    exp[c].add_f(slots[k].pc, slots[k].itype, slots[k].priv, slots[k].cause, model[c].trc_q[k]);
    if (fcov_on) while (model[c].fs_q.size() > 0) fcov_q[c].push_back(model[c].fs_q.pop_front());
  endfunction

  // Filter registers of core c (doc/registers.rst, frame 16 + i), written while its encoder
  // is disabled (the quasi-static ones answer PSLVERR otherwise); the model is told. The
  // values are kept so that new_models gives them to each new model.
  bit [31:0] f_ctrl[4] = '{default: 32'h0000_00F7};
  bit [1:0]  f_ssc[4];
  bit [63:0] f_start[4];
  bit [63:0] f_stop[4];
  bit [63:0] f_lo[4][4];
  bit [63:0] f_hi[4][4];
  bit [1:0]  f_seq;        // sequencer state the compare stages hold (told by the test)
  bit        fcov_on;      // collect the filter evaluations (fcov_q)
  idl_model_pkg::mdl_fslot_t fcov_q[4][$];
  task filt_write(int c, bit [31:0] ctrl, bit [1:0] ssc, bit [63:0] start, bit [63:0] stop,
                  bit [63:0] lo[4], bit [63:0] hi[4]);
    wr(ite_addr(c, O_ITE_SS_CTRL), {30'd0, ssc});
    wr(ite_addr(c, O_ITE_START_L), start[31:0]);
    wr(ite_addr(c, O_ITE_START_L + 12'h4), start[63:32]);
    wr(ite_addr(c, O_ITE_STOP_L), stop[31:0]);
    wr(ite_addr(c, O_ITE_STOP_L + 12'h4), stop[63:32]);
    for (int r = 0; r < 4; r++) begin
      wr(ite_addr(c, O_ITE_RANGE_LO_L + 12'(16 * r)), lo[r][31:0]);
      wr(ite_addr(c, O_ITE_RANGE_LO_L + 12'(16 * r + 4)), lo[r][63:32]);
      wr(ite_addr(c, O_ITE_RANGE_HI_L + 12'(16 * r)), hi[r][31:0]);
      wr(ite_addr(c, O_ITE_RANGE_HI_L + 12'(16 * r + 4)), hi[r][63:32]);
    end
    wr(ite_addr(c, O_ITE_FILT_CTRL), ctrl);
    f_ctrl[c] = ctrl;
    f_ssc[c] = ssc;
    f_start[c] = start;
    f_stop[c] = stop;
    f_lo[c] = lo;
    f_hi[c] = hi;
    model[c].set_filt_static(ssc, start, stop, lo, hi);
    model[c].set_filt_ctrl(ctrl);
  endtask

  // ITE_FILT_CTRL of core c written while tracing (live); retirement must be quiet.
  task filt_live(int c, bit [31:0] ctrl);
    wr(ite_addr(c, O_ITE_FILT_CTRL), ctrl);
    f_ctrl[c] = ctrl;
    model[c].set_filt_ctrl(ctrl);
  endtask

  // The sequencer state that the core domains hold from now on (retirement quiet since the
  // change for longer than the crossing, doc/filter.rst, Sequencer state crossing).
  function void filt_seq(bit [1:0] st);
    f_seq = st;
    for (int c = 0; c < 4; c++) if (model[c] != null) model[c].set_seq(st);
  endfunction

  // Message link of core c, sampled at the falling edge: the values the packetizer sees at
  // the next rising edge. A message is offered from the first cycle valid is high after the
  // previous message was taken; its offer cycle is numbered like the slots given to the
  // model in the same cycle minus one (the message register was loaded at the rising edge
  // before this falling edge, the slots are captured at the one after it).
  function void sample_msg(int c);
    tap_msg_t t;
    if (ctl.rst_n !== 1'b1 || tvif[c].msg_valid !== 1'b1) begin
      tap_pend[c] = 0;
      return;
    end
    if (!tap_pend[c]) tap_offer[c] = cyc[c] - 1;
    tap_pend[c] = 1;
    if (tvif[c].msg_ready !== 1'b1) return;
    t.m.mtype  = tvif[c].msg_mtype;
    t.m.nbytes = tvif[c].msg_nbytes;
    foreach (t.m.payload[i]) t.m.payload[i] = tvif[c].msg_payload[8*i+:8];
    t.m.ts     = tvif[c].msg_ts;
    t.m.flush  = tvif[c].msg_flush;
    t.cyc      = tap_offer[c];
    tapq[c].push_back(t);
    tap_pend[c] = 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Capture set-up and stop
  // ---------------------------------------------------------------------------------------
  // Sink in mode with write pointer wptr0, then the funnel (which starts with a sync frame).
  task start_capture(int unsigned mode = 0, int unsigned post = 0, int unsigned wptr0 = 0);
    sink_mode = mode;
    sdec.start_ptr = wptr0;
    wr(A_SINK_CTRL, 0);
    wr(A_FUN_CTRL, 0);
    wr(A_SINK_WPTR, wptr0);
    wr(A_SINK_POST, post);
    wr(A_SINK_CTRL, (mode << 1) | 1);
    wr(A_FUN_CTRL, 1);
    if (rc_check) start_runctl();
  endtask

  // Enables the encoders of the cores in mask; retirement must be quiet.
  task enable_cores(bit [3:0] mask);
    for (int c = 0; c < num_cores; c++) begin
      if (!mask[c]) continue;
      wr(ite_addr(c, O_ITE_SYNC_PER), sync_period);
      wr(ite_addr(c, O_ITE_IDLE), idle_close);
      wr(ite_addr(c, O_ITE_CTRL), 1);
      model[c].set_sync_period(sync_period);
      model[c].set_idle_close(idle_close);
      model[c].set_enable(1);
      first_pend[c] = 1;
      mon_en[c] = 1;
    end
  endtask

  // Disables the encoders of the cores in mask; retirement must be quiet. Clearing EN flushes
  // with SYNC (doc/registers.rst, ITE_CTRL): the task waits until ITE_FLUSH shows that flush
  // done, so its messages are out before the next capture starts. No check of the model
  // follows a disable (a capture is checked before it), so the model is not told.
  task disable_cores(bit [3:0] mask);
    for (int c = 0; c < num_cores; c++) begin
      logic [31:0] d;
      int unsigned polls;
      if (!mask[c]) continue;
      wr(ite_addr(c, O_ITE_CTRL), 0);
      model[c].set_enable(0);
      mon_en[c] = 0;
      polls = 0;
      do begin
        rd(ite_addr(c, O_ITE_FLUSH), d);
        polls++;
        if (polls > 2000) fail($sformatf("core %0d: ITE_FLUSH %08h after clearing EN", c, d));
      end while (d[0]);
    end
  endtask

  // Ends a capture; retirement must be quiet. By default SINK_CTRL.STOP (every source
  // flushes with SYNC, then capture stops), waiting for SINK_STATUS.stopped. With
  // +STOP=flush: FUN_FLUSH of the traced cores with SYNC, then SINK_CTRL.EN cleared.
  task stop_capture();
    logic [31:0] st;
    int unsigned polls;
    string mode;
    bit [3:0] mask;
    if (!$value$plusargs("STOP=%s", mode)) mode = "ctrl";
    if (mode == "ctrl") begin
      for (int c = 0; c < num_cores; c++) note_flush(c, 1);
      wr(A_SINK_CTRL, (1 << 3) | (sink_mode << 1) | 1);
      polls = 0;
      do begin
        rd(A_SINK_STATUS, st);
        polls++;
        if (polls > 2000) begin
          report_state();
          fail($sformatf("SINK_STATUS %08h: not stopped after SINK_CTRL.STOP", st));
        end
      end while (!st[3]);
    end else begin
      mask = 0;
      for (int c = 0; c < num_cores; c++) if (mon_en[c]) mask[c] = 1;
      fun_flush(mask, 1);
      wr(A_SINK_CTRL, sink_mode << 1);
    end
  endtask

  // The system source enabled for the run-control check (rc_check): periodic SYNC off, EN
  // raised (its starting SYNC), the model told, the pin events recorded from here on.
  task start_runctl();
    wr(A_SYS_CTRL, 0);
    smdl.write_sys_en(0);
    smdl.exp_q.delete();
    wr(A_SYS_SYNC_PERIOD, 0);
    wr(A_SYS_CTRL, 1);
    smdl.write_sys_en(1);
    rcsb.on = 1;
  endtask

  // The decoded capture's PKT_RUNCTL packets against the model (every one, in order, with its
  // timestamp window); the capture must be whole.
  function void check_runctl(string where);
    string e;
    if (sdec.wrapped) fail({where, ": the capture wrapped, so run-control events are missing"});
    e = rcsb.check(sdec.pkts[8]);
    if (e != "") begin
      foreach (sdec.pkts[8][i]) $display("  got %s", sdec.pkts[8][i].sprint());
      foreach (smdl.exp_q[i])
      if (smdl.exp_q[i].ptype == idl_pkg::PKT_RUNCTL)
        $display(
          "  exp core %0d event %0d pin at %0d: timestamp %0d to %0d",
          smdl.exp_q[i].core,
          smdl.exp_q[i].ev,
          smdl.exp_q[i].tcyc,
          smdl.exp_q[i].ts_lo,
          smdl.exp_q[i].ts_hi
        );
      fail({where, ": ", e});
    end
    $display("%s: %0d PKT_RUNCTL packets as the model predicts (%0d checked in all)", where,
             count_runctl(), rcsb.n_checked);
  endfunction

  function int unsigned count_runctl();
    int unsigned n = 0;
    foreach (sdec.pkts[8][i]) if (sdec.pkts[8][i].ptype == idl_pkg::PKT_RUNCTL) n++;
    return n;
  endfunction

  // A capture that only the system source writes (run-control tests): SINK_CTRL.STOP, the
  // sink read and decoded, the run-control check.
  task check_runctl_capture(string where);
    string e;
    stop_capture();
    rcsb.on = 0;
    sdec.read_sink();
    e = sdec.decode(sdec.raw, 0);
    if (e != "") fail({where, ": stream decoder: ", e});
    check_runctl(where);
    if (rcsb.d_max >= rcsb.d_min)
      $display("FIGURE runctl_pin_to_packet_ts %0d..%0d", rcsb.d_min, rcsb.d_max);
  endtask

  // Memory sink (frame 4): programs the ring and the mode with EN 0 (base a 40-bit address,
  // size in bytes, threshold in bytes), then starts it; returns MSINK_STATUS after the start
  // (code in [11:9]). The caller checks the code.
  task msink_start(input logic [39:0] base, input logic [31:0] size, input int unsigned mode,
                   input logic [31:0] post, input logic [31:0] thresh, output logic [31:0] status);
    wr(A_MSINK_CTRL, 0);
    wr(A_MSINK_BASE_LO, base[31:0]);
    wr(A_MSINK_BASE_HI, 32'(base[39:32]));
    wr(A_MSINK_SIZE, size);
    wr(A_MSINK_POST, post);
    wr(A_MSINK_THRESH, thresh);
    wr(A_MSINK_RPTR, 0);
    wr(A_MSINK_CTRL, (mode << 1) | 1);
    rd(A_MSINK_STATUS, status);
  endtask

  // Memory sink stop with SYNC (MSINK_CTRL.STOP; retirement quiet): waits for
  // MSINK_STATUS.stopped, every burst answered.
  task msink_stop(input int unsigned mode);
    logic [31:0] st;
    int unsigned polls;
    for (int c = 0; c < num_cores; c++) note_flush(c, 1);
    wr(A_MSINK_CTRL, (1 << 3) | (mode << 1) | 1);
    polls = 0;
    do begin
      rd(A_MSINK_STATUS, st);
      polls++;
      if (polls > 4000) begin
        report_state();
        fail($sformatf("MSINK_STATUS %08h: not stopped after MSINK_CTRL.STOP", st));
      end
    end while (!st[3]);
  endtask

  // Stops both sinks with SYNC (MSINK_CTRL.STOP and SINK_CTRL.STOP, mode 0; retirement quiet;
  // the model and the expectation are told one flush with SYNC) and waits until each reports
  // stopped.
  task stop_both_sinks();
    logic [31:0] st;
    int unsigned polls;
    for (int c = 0; c < num_cores; c++) note_flush(c, 1);
    wr(A_MSINK_CTRL, 32'h9);
    wr(A_SINK_CTRL, 32'h9);
    polls = 0;
    do begin
      rd(A_MSINK_STATUS, st);
      polls++;
      if (polls > 4000) fail($sformatf("MSINK_STATUS %08h: not stopped", st));
    end while (!st[3]);
    polls = 0;
    do begin
      rd(A_SINK_STATUS, st);
      polls++;
      if (polls > 4000) fail($sformatf("SINK_STATUS %08h: not stopped", st));
    end while (!st[3]);
  endtask

  // Prints the flush and status registers (diagnosis of a hang).
  task report_state();
    logic [31:0] d0;
    logic [31:0] d1;
    logic [31:0] d2;
    rd(A_FUN_FLUSH, d0);
    rd(A_FUN_STATUS, d1);
    rd(A_SINK_WPTR, d2);
    $display("FUN_FLUSH %08h FUN_STATUS %08h SINK_WPTR %0d", d0, d1, d2);
    for (int c = 0; c < num_cores; c++) begin
      rd(ite_addr(c, O_ITE_FLUSH), d0);
      rd(ite_addr(c, O_ITE_STATUS), d1);
      rd(ite_addr(c, O_ITE_CTRL), d2);
      $display("core %0d: ITE_FLUSH %08h ITE_STATUS %08h ITE_CTRL %08h", c, d0, d1, d2);
    end
  endtask

  // Tells the model and the expectation of core c that a flush was requested (retirement is
  // quiet). After a flush with SYNC the trace restarts at the next retired instruction; when
  // no instruction retired since the last SYNC_END (or the enable) the encoder has no
  // SYNC_END to send and the model takes it as optional (doc/stream.rst, When a SYNC is
  // emitted). The flush message itself reaches the model through the message tap: a
  // flush-only message makes no packet.
  function void note_flush(int c, bit with_sync);
    if (!mon_en[c]) return;
    model[c].flush(with_sync);
    if (!with_sync) return;
    exp[c].mark_restart();
  endfunction

  // Funnel flush of the cores in mask (FUN_FLUSH), waits until no flush is in progress.
  task fun_flush(bit [3:0] mask, bit with_sync);
    logic [31:0] d;
    int unsigned polls;
    for (int c = 0; c < num_cores; c++) if (mask[c]) note_flush(c, with_sync);
    wr(A_FUN_FLUSH, (with_sync ? 32'h8000_0000 : 32'h0) | 32'(mask));
    polls = 0;
    do begin
      rd(A_FUN_FLUSH, d);
      polls++;
      if (polls > 2000) begin
        report_state();
        fail($sformatf("FUN_FLUSH %08h: flush still in progress", d));
      end
    end while ((d & ((1 << nsrc) - 1)) != 0);
  endtask

  // Encoder flush of core c (ITE_FLUSH), waits until done.
  task ite_flush(int c, bit with_sync);
    logic [31:0] d;
    int unsigned polls;
    note_flush(c, with_sync);
    wr(ite_addr(c, O_ITE_FLUSH), with_sync ? 3 : 1);
    polls = 0;
    do begin
      rd(ite_addr(c, O_ITE_FLUSH), d);
      polls++;
      if (polls > 2000) fail($sformatf("ITE_FLUSH of core %0d still in progress", c));
    end while (d[0]);
  endtask

  // ---------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------
  function void load_prog(int c, string prog);
    string d;
    if ($value$plusargs("CASES=%s", d)) cases_dir = d;
    void'(rt[c].load({cases_dir, "/", prog, ".commit"}));
  endfunction

  // Drives every core in mask to the end of its stream.
  task run_cores(bit [3:0] mask);
    for (int c = 0; c < num_cores; c++) if (mask[c]) rt[c].done = 0;
    for (int c = 0; c < num_cores; c++) begin
      automatic int cc = c;
      if (mask[cc])
        fork
          rt[cc].run();
        join_none
    end
    for (int c = 0; c < num_cores; c++) begin
      if (mask[c]) wait (rt[c].done);
    end
    // Let the last slots reach the encoders.
    wait_sys(8);
  endtask

  // ---------------------------------------------------------------------------------------
  // Readout and checks
  // ---------------------------------------------------------------------------------------
  // Converts a decoded packet back to the message the packetizer was given (the flush flag
  // is not in the packet; the caller takes it from the message tap).
  function idl_model_pkg::mdl_msg_t to_msg(dts_pkt pk);
    idl_model_pkg::mdl_msg_t m;
    m.mtype  = pk.ptype;
    m.nbytes = pk.len;
    foreach (m.payload[i]) m.payload[i] = (i < pk.len) ? pk.payload[i] : 8'h00;
    m.ts     = pk.ts;
    m.flush  = 0;
    return m;
  endfunction

  // "" when the decoded message m equals the tapped message t (type, length, payload, ts).
  function string msg_diff(idl_model_pkg::mdl_msg_t m, idl_model_pkg::mdl_msg_t t);
    if (m.mtype != t.mtype || m.nbytes != t.nbytes)
      return $sformatf(
        "type %0h, %0d bytes; the encoder handed over type %0h, %0d bytes",
        m.mtype,
        m.nbytes,
        t.mtype,
        t.nbytes
      );
    for (int i = 0; i < int'(m.nbytes); i++)
    if (m.payload[i] != t.payload[i])
      return $sformatf(
        "payload byte %0d is %02h; the encoder handed over %02h", i, m.payload[i], t.payload[i]
      );
    if (m.ts != t.ts)
      return $sformatf("timestamp %012h; the encoder handed over %012h", m.ts, t.ts);
    return "";
  endfunction

  // Prints the packets around packet k of core c and the model's history around cycle dc
  // (+DUMP, diagnosis of a model mismatch).
  function void dump_model(int c, int k, longint dc);
    for (int i = (k > 3) ? k - 3 : 0; i <= k && i < sdec.pkts[c].size(); i++)
    $display("  %s", sdec.pkts[c][i].sprint());
    foreach (model[c].hist[h]) begin
      if (model[c].hist[h].cycle + 8 < dc || model[c].hist[h].cycle > dc + 8) continue;
      $display("  hist %0d: kind %0d pc %016h itype %0d priv %0d ts %0h cycle %0d", h,
               model[c].hist[h].kind, model[c].hist[h].pc, model[c].hist[h].itype,
               model[c].hist[h].priv, model[c].hist[h].ts, model[c].hist[h].cycle);
    end
    $display("%s", model[c].dump());
  endfunction

  // Checks one core's capture, read from the start of the capture, against the messages the
  // encoder handed over (tapq) and the model. Each packet must equal the next tapped message
  // (flush-only messages make no packet) and the bytes the packetizer model builds from it;
  // the model (ite_model) checks the message as decoded, with the tapped flush flag and
  // offer cycle; the model's pc_decoder must rebuild the same pcs as itrace_decoder. With
  // end_at_end every tapped message must be in the sink, and nothing may be left over in the
  // model at the end. After an OVERFLOW the model checks the dropped count and restarts at
  // the slot of the SYNC_START that follows (found by its pc, privilege and timestamp);
  // without model_ovf it stops at the first OVERFLOW instead (for streams that meet the
  // encoder's low OVERFLOW count listed in doc/known_issues.rst), and the other checks go on.
  function void check_models(int c, bit end_at_end);
    int k;
    string e;
    bit with_model;
    k = 0;
    with_model = use_model;
    pktz[c].reset();
    foreach (tapq[c][i]) begin
      tap_msg_t t;
      idl_model_pkg::mdl_msg_t m;
      t = tapq[c][i];
      if (t.m.nbytes == 0 && t.m.flush) begin
        m = t.m;
      end else begin
        dts_pkt pk;
        bit [7:0] bytes[$];
        if (k >= sdec.pkts[c].size()) begin
          if (end_at_end)
            fail($sformatf(
                 "core %0d: message %0d (type %0h, %0d bytes, cycle %0d) is not in the sink",
                 c,
                 i,
                 t.m.mtype,
                 t.m.nbytes,
                 t.cyc
                 ));
          break;
        end
        pk = sdec.pkts[c][k];
        m = to_msg(pk);
        e = msg_diff(m, t.m);
        if (e != "") fail($sformatf("core %0d: packet %0d (%s): %s", c, k, pk.sprint(), e));
        m.flush = t.m.flush;
        pktz[c].to_packet(m, bytes);
        if (bytes.size() != pk.nbytes)
          fail($sformatf(
               "core %0d: packet of %0d bytes, packetizer model builds %0d (%s)",
               c,
               pk.nbytes,
               bytes.size(),
               pk.sprint()
               ));
        foreach (bytes[b]) begin
          if (bytes[b] != sdec.raw[pk.offset+b])
            fail($sformatf(
                 "core %0d: packet byte %0d is %02h, packetizer model builds %02h (%s)",
                 c,
                 b,
                 sdec.raw[pk.offset+b],
                 bytes[b],
                 pk.sprint()
                 ));
        end
        pdec[c].put(m);
        k++;
      end
      if (with_model && !model_ovf && m.mtype == idl_pkg::PKT_OVERFLOW) begin
        $display("core %0d: reference model compared up to the first OVERFLOW (message %0d)", c, i);
        with_model = 0;
      end
      if (with_model && !model[c].check_msg(m, t.cyc)) begin
        if ($test$plusargs("DUMP")) dump_model(c, k - 1, t.cyc);
        fail($sformatf("core %0d: reference model: %s", c, model[c].err));
      end
    end
    if (k < sdec.pkts[c].size())
      fail($sformatf(
           "core %0d: %0d packets in the sink, the encoder handed over %0d messages",
           c,
           sdec.pkts[c].size(),
           k
           ));
    e = pdec[c].compare(exp[c].pcs, end_at_end);
    if (e != "") fail($sformatf("core %0d: model pc_decoder: %s", c, e));
    if (pdec[c].pcs.size() != idec[c].pcs.size())
      fail($sformatf(
           "core %0d: pc_decoder rebuilt %0d pcs, itrace_decoder %0d",
           c,
           pdec[c].pcs.size(),
           idec[c].pcs.size()
           ));
    if (with_model && end_at_end && !model[c].final_check())
      fail($sformatf("core %0d: reference model at the end: %s", c, model[c].err));
    if (use_model) begin
      cov.sample_close(model[c].n_close);
      model[c].cov_q.delete();
      model[c].close_q.delete();
      $display("core %0d: %0d messages checked by the model (%0d OVERFLOW, %0d resynchronized)", c,
               model[c].n_msgs[0], model[c].n_ovf_msgs, model[c].n_resync);
    end
  endfunction

  // The first SYNC_START after enable carries the timestamp of the first retired slot's
  // cycle. The timestamp counts trace cycles from the trace domain's reset release (two
  // trace cycles after rst_ni rises) and reaches a core domain at most 5 core cycles plus one
  // trace cycle late (doc/timestamp.rst, Lag and skew bound); the slot was sampled half a
  // core cycle before the encoder's edge. Allowed: from the TB count less the reset's 2, the
  // largest lag after that half cycle (slowest core, smdl's periods) and 1 for the sampling of
  // the count, to TB count + 1 (no lag).
  function void check_first_ts(int c);
    longint d;
    longint d_lo;
    real    lo_ps;
    lo_ps = 0.5 * smdl.t_core - (5.0 * smdl.t_core + smdl.t_trace);
    d_lo  = longint'($floor(lo_ps / smdl.t_trace)) - 2 - 1;
    if (first_pend[c]) return;
    foreach (sdec.pkts[c][i]) begin
      if (sdec.pkts[c][i].ptype != 1) continue;
      d = longint'(sdec.pkts[c][i].ts) - first_tcyc[c];
      $display("core %0d: first SYNC ts %0d, testbench trace cycle %0d at the slot (%0d)", c,
               sdec.pkts[c][i].ts, first_tcyc[c], d);
      if (d < d_lo || d > 1)
        fail($sformatf(
             {
               "core %0d: first SYNC_START ts %0d, but the slot retired at trace ",
               "cycle %0d (allowed %0d..+1)"
             },
             c,
             sdec.pkts[c][i].ts,
             first_tcyc[c],
             d_lo
             ));
      return;
    end
  endfunction

  // Reads the sink (the rest of it when the capture was drained while it ran; or takes the
  // memory sink's bytes given to stream_decoder.take_bytes), decodes it
  // and checks every core in mask. first_free: the trace may start anywhere in the driven
  // stream (wrapped buffer); end_at_end: it must end with the SYNC_END of the last driven pc;
  // allow_trunc: capture stopped inside a packet; allow_ovf: OVERFLOW may occur (otherwise
  // one fails the check, as the rebuilt trace would then have gaps). A core in mask for
  // which nothing was driven fails: the check would be empty.
  task check_capture(bit [3:0] mask, bit first_free = 0, bit end_at_end = 1, bit allow_trunc = 0,
                     bit allow_ovf = 1);
    logic [31:0] st;
    string e;
    rd(A_SINK_STATUS, st);
    cov.sample_sink(sink_mode, st);
    if (sdec.given) begin
      // Bytes of the memory sink's ring (stream_decoder.take_bytes).
      sdec.given = 0;
    end else if (draining) begin
      sdec.drain();
      cov.sample_drain(sdec.n_drains);
      draining = 0;
    end else begin
      sdec.read_sink();
    end
    e = sdec.decode(sdec.raw, allow_trunc);
    if (e != "") begin
      string b;
      b = "";
      for (int i = 0; i < sdec.raw.size() && (i < 96 || $test$plusargs("DUMP")); i++)
      b = {b, $sformatf(" %02h", sdec.raw[i])};
      $display("sink: %0d bytes, wrapped %0d, WPTR %0d, first bytes:%s", sdec.raw.size(),
               sdec.wrapped, sdec.wptr, b);
      fail({"stream decoder: ", e});
    end
    if (!sdec.wrapped && !first_free && sdec.first_frame != 0)
      fail($sformatf("unwrapped buffer: first sync frame at byte %0d, not 0", sdec.first_frame));
    cov.sample_stream(sdec);
    if (rc_check) begin
      check_runctl("capture");
      if (rcsb.d_max >= rcsb.d_min)
        $display("FIGURE runctl_pin_to_packet_ts %0d..%0d", rcsb.d_min, rcsb.d_max);
    end
    if ($test$plusargs("DUMP")) begin
      for (int c = 0; c < num_cores; c++)
      foreach (sdec.pkts[c][i]) $display("pkt %s", sdec.pkts[c][i].sprint());
    end
    for (int c = 0; c < num_cores; c++) begin
      if (!mask[c]) continue;
      // retired pcs driven, traced or cut by the filters: a filter may trace none of them
      if (exp[c].pcs.size() + exp[c].n_untraced == 0)
        fail($sformatf("core %0d: no instruction retired", c));
      // a capture whose filters trace nothing has no packet: its flushes send marker-only
      // messages, which produce none (doc/stream.rst)
      if (sdec.pkts[c].size() == 0 && exp[c].pcs.size() != 0)
        fail($sformatf("no packet of core %0d in the sink", c));
      e = idec[c].decode(sdec.pkts[c]);
      if (e != "") fail($sformatf("core %0d: itrace decoder: %s", c, e));
      e = sb.check($sformatf("core %0d", c), idec[c], exp[c], first_free, end_at_end);
      if (e != "") begin
        $display("%s", $sformatf(
                         {"sink: %0d bytes, wrapped %0d, WPTR %0d, %0d packets of core %0d, ",
                          "%0d SYNC_START, %0d SYNC_END, %0d ignored"}, sdec.raw.size(),
                           sdec.wrapped, sdec.wptr, sdec.pkts[c].size(), c, idec[c].n_sync_start,
                           idec[c].n_sync_end, idec[c].n_ignored));
        for (int i = 0; i < sdec.pkts[c].size() && i < 6; i++)
        $display("  %s", sdec.pkts[c][i].sprint());
        fail(e);
      end
      if (!allow_ovf && idec[c].n_overflow != 0)
        fail($sformatf(
             "core %0d: %0d OVERFLOW in a capture that must have none", c, idec[c].n_overflow));
      if (!first_free && !no_tap) begin
        check_models(c, end_at_end);
        check_first_ts(c);
      end
      cov.sample_itrace(c, idec[c]);
      $display(
        "%s",
        $sformatf(
          {"core %0d: %0d pcs driven, %0d rebuilt in %0d segment(s), %0d packets, %0d records ",
           "(hit %0d miss %0d repeat %0d trap %0d priv %0d), %0d OVERFLOW"}, c, exp[c].pcs.size(),
            idec[c].pcs.size(), idec[c].seg_start.size(), sdec.pkts[c].size(),
            idec[c].rec_kind.size(), idec[c].n_rec[0], idec[c].n_rec[2], idec[c].n_rec[1],
            idec[c].n_rec[3], idec[c].n_rec[4], idec[c].n_overflow));
    end
    $display("sink: %0d bytes, wrapped %0d, %0d sync frames, %0d chunks, %0d bytes skipped",
             sdec.raw.size(), sdec.wrapped, sdec.sync_frames, sdec.chunk_src.size(),
             sdec.skipped_bytes);
  endtask

  // Bits the sink stored for core c per retired instruction (stream_decoder attribution).
  function real bits_per_instr(int c);
    if (exp[c].pcs.size() == 0) return 0.0;
    return 8.0 * sdec.share_of(c) / real'(exp[c].pcs.size());
  endfunction

  // Clears what the checks compare, for a new capture of the same run.
  function void clear_expect();
    for (int c = 0; c < 4; c++) begin
      exp[c].clear();
      tapq[c].delete();
    end
    new_models();
  endfunction

  // Starts reading the capture while it runs: from the write pointer at the start (called
  // after start_capture, before anything is captured). check_capture reads the rest.
  task start_drain();
    sdec.drain_start();
    draining = 1;
  endtask

  // Reads what the sink captured since the last read when at least min_words are unread
  // (retirement is paused by the caller, so the data cannot overtake the reads).
  task drain(int unsigned min_words = 0);
    if (draining) sdec.drain(min_words);
  endtask
endclass
