// test_trig_seq: counters, sequencer and trigger against sys_model, one capture of the
// system source per round. Four event sources: comparator 0 on a pc of core 0, 1 on a read
// address of tap 0, 2 on a pc of the last core, 3 on write data of the last tap; each event
// is driven alone (a core stream of fillers around the pc, or one handshake), so events
// reach the event stage far apart and in the order driven. Round 0 is directed: a reloading
// counter on comparator 0, a second counting the first one's terminal counts, a stopping
// counter with CNT_RELOAD 0 (acts as 1) and one counting its terminal count; the sequencer
// goes 0 -> 1 on a terminal count, back 1 -> 0, 1 -> 2 on a tap event, stays in 2 on an event
// (not reported), and 2 -> 3 on the chained terminal count, which fires the trigger on the
// final state. Later rounds draw the counters (event, enable, reload, CNT_RELOAD 0 to 3),
// both transitions of every state, the final state and sometimes an event trigger, drive 30
// random events (some with the pc in both slots of one cycle: two hits in one cycle) and
// sometimes re-arm while armed in the middle. Checks per round: CNT_VALUE, TRIG_STATUS,
// TRIG_COUNT, CMP_HITS, and every system packet (arm SEQ, each state change, TRIGGER with
// its cause and the final state, the flush SYNC with the state byte) with its timestamp.
//   +ROUNDS=<n> (default 6)
//   +SEQX: rounds 1 and 2 directed too (config_seqx: 1 -> 3, 2 -> 1, a trigger on both causes
//     that leaves state 1)
class test_trig_seq #(
  int RW = 2
) extends test_trig_base #(RW);
  localparam bit [63:0] P0 = 64'h0000_0000_9000_0000;
  localparam bit [63:0] P2 = 64'h0000_0000_9000_4000;
  bit [63:0] x1;
  bit [63:0] x3;
  bit [63:0] fill_pc = 64'h0000_0000_4000_0000;
  bit seqx;  // +SEQX

  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  // One event of source e (0..3); dbl: the pc in both slots of one cycle.
  task event_of(int e, bit dbl = 0);
    int c;
    case (e)
      0, 2: begin
        c = (e == 0) ? 0 : env.num_cores - 1;
        env.rt[c].clear();
        push_fill(c, 2 * RW * 4, fill_pc);
        env.rt[c].push((e == 0) ? P0 : P2, idl_pkg::ITYPE_SEQ, idl_pkg::PRIV_M, 0);
        if (dbl && RW == 2)
          env.rt[c].push((e == 0) ? P0 : P2, idl_pkg::ITYPE_SEQ, idl_pkg::PRIV_M, 0);
        push_fill(c, 2 * RW * 4, fill_pc);
        drive_core(c);
      end
      1: begin
        drv[0].hs(trig_tap_drv::CH_AR, x1, $urandom_range(0, 2));
        drv[0].gap(30);
      end
      default: begin
        drv[env.num_taps-1].hs(trig_tap_drv::CH_W, x3, $urandom_range(0, 2));
        drv[env.num_taps-1].gap(30);
      end
    endcase
  endtask

  function int unsigned rand_evt(int unsigned max_tc);
    int unsigned r;
    r = $urandom_range(0, 3 + max_tc);
    return (r < 4) ? idl_sys_model_pkg::EVT_CMP0 + r : idl_sys_model_pkg::EVT_TC0 + (r - 4);
  endfunction

  task config_directed();
    set_cnt(0, idl_sys_model_pkg::EVT_CMP0 + 0, 1, 1, 2);
    set_cnt(1, idl_sys_model_pkg::EVT_TC0 + 0, 1, 1, 2);
    set_cnt(2, idl_sys_model_pkg::EVT_CMP0 + 1, 1, 0, 0);
    set_cnt(3, idl_sys_model_pkg::EVT_TC0 + 2, 1, 0, 1);
    set_seq(0, 1, idl_sys_model_pkg::EVT_TC0 + 0, 1, 1, idl_sys_model_pkg::EVT_CMP0 + 3, 2);
    set_seq(1, 1, idl_sys_model_pkg::EVT_CMP0 + 1, 2, 1, idl_sys_model_pkg::EVT_CMP0 + 3, 0);
    set_seq(2, 1, idl_sys_model_pkg::EVT_TC0 + 1, 3, 1, idl_sys_model_pkg::EVT_CMP0 + 2, 2);
    set_seq(3, 1, idl_sys_model_pkg::EVT_CMP0 + 2, 0);
    set_trig(0, 0, 1, 3, 1);
  endtask

  // +SEQX rounds 1 and 2. Round 1: 0 -> 3 -> 2 -> 1 with state 1 final and the event of
  // 2 -> 1 also the trigger event, so the trigger fires on both causes in one cycle and
  // leaves the sequencer in state 1. Round 2: 0 -> 1 -> 3, state 3 final. Counters off.
  task config_seqx(int r);
    for (int c = 0; c < 4; c++) set_cnt(c, idl_sys_model_pkg::EVT_CMP0, 0, 0, 0);
    if (r == 1) begin
      set_seq(0, 1, idl_sys_model_pkg::EVT_CMP0 + 0, 3);
      set_seq(1, 0, idl_sys_model_pkg::EVT_CMP0 + 0, 0);
      set_seq(2, 1, idl_sys_model_pkg::EVT_CMP0 + 3, 1);
      set_seq(3, 1, idl_sys_model_pkg::EVT_CMP0 + 2, 2);
      set_trig(1, idl_sys_model_pkg::EVT_CMP0 + 3, 1, 1, 1);
    end else begin
      set_seq(0, 1, idl_sys_model_pkg::EVT_CMP0 + 0, 1);
      set_seq(1, 1, idl_sys_model_pkg::EVT_CMP0 + 1, 3);
      set_seq(2, 0, idl_sys_model_pkg::EVT_CMP0 + 0, 0);
      set_seq(3, 0, idl_sys_model_pkg::EVT_CMP0 + 0, 0);
      set_trig(0, 0, 1, 3, 1);
    end
  endtask

  task config_random();
    for (int c = 0; c < 4; c++)
      set_cnt(c, rand_evt(c), $urandom_range(0, 4) != 0, $urandom_range(0, 1), $urandom_range(0, 3
              ));
    for (int s = 0; s < 4; s++)
      set_seq(s, $urandom_range(0, 3) != 0, rand_evt(4), $urandom_range(0, 3), $urandom_range(0, 3
              ) != 0, rand_evt(4), $urandom_range(0, 3));
    set_trig($urandom_range(0, 4) == 0, rand_evt(4), 1, $urandom_range(1, 3), 1);
  endtask

  task run_round(int r);
    int ev[$];
    start_sys_capture(0);
    if (r == 0) begin
      config_directed();
      ev = '{0, 0, 3, 0, 0, 1, 2, 0, 0, 0, 0};
    end else if (seqx && r <= 2) begin
      config_seqx(r);
      ev = (r == 1) ? '{0, 2, 3} : '{0, 1};
    end else begin
      config_random();
      for (int i = 0; i < 30; i++) ev.push_back($urandom_range(0, 3));
    end
    foreach (ev[i]) begin
      event_of(ev[i], $urandom_range(0, 4) == 0);
      if (r != 0 && i == 15 && $urandom_range(0, 2) == 0) begin
        feed(1);
        $display("round %0d: re-arm while %s", r, mdl.armed ? "armed" : "not armed");
        arm();
      end
    end
    feed(1);
    if (r == 0 && !(mdl.triggered && mdl.last_p && mdl.state == 3))
      env.fail("directed round: the model did not reach the final state");
    if (seqx && (r == 1 || r == 2) &&
        !(mdl.triggered && mdl.last_p && mdl.state == ((r == 1) ? 1 : 3)))
      env.fail($sformatf("+SEQX round %0d: the model did not reach the final state", r));
    $display("round %0d: state %0d, armed %0d, triggered %0d, TC %0d %0d %0d %0d", r, mdl.state,
             mdl.armed, mdl.triggered, mdl.n_tc[0], mdl.n_tc[1], mdl.n_tc[2], mdl.n_tc[3]);
    check_regs($sformatf("round %0d", r));
    stop_sys_capture();
    read_stream();
    check_sys_pkts($sformatf("round %0d", r));
    foreach (mdl.n_tc[c]) mdl.n_tc[c] = 0;
  endtask

  virtual task run();
    int unsigned rounds;
    rounds = arg_int("ROUNDS", 6);
    seqx   = $test$plusargs("SEQX");
    x1 = 64'({$urandom} & 32'hFFFF_FFF0);
    x3 = {$urandom, $urandom};
    start_monitors();
    set_cmp_eq(0, idl_sys_model_pkg::CSRC_PC, 0, P0);
    set_cmp_eq(1, idl_sys_model_pkg::CSRC_AR, 0, x1);
    set_cmp_eq(2, idl_sys_model_pkg::CSRC_PC, env.num_cores - 1, P2);
    set_cmp_eq(3, idl_sys_model_pkg::CSRC_W, env.num_taps - 1, x3);
    for (int r = 0; r < int'(rounds); r++) run_round(r);
    print_figures();
  endtask
endclass
