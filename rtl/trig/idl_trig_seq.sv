// idl_trig_seq: event vector, counters, sequencer and trigger of the trigger unit (system
//   clock), as in doc/trig.rst (Events, Counters, Sequencer, Trigger).
// Function: the event stage registers the comparators' hit totals, the cross-trigger
//   channels and the monitor events; with the counters' registered terminal counts they form
//   the 32-event vector. Counters, sequencer and trigger evaluate that vector in the next
//   cycle while armed. The trigger fires at most once per arm; firing disarms.
// Latency: hits_i to the event stage 1 cycle; event stage to trig_o, seq_chg_o, counter
//   values and state 1 cycle; a terminal count is in the vector 1 cycle after the counter
//   update; events past a terminal count carry into the reloaded count. arm_i acts at the
//   edge that ends its cycle and takes precedence over every other update of that cycle.
// Handshakes: none; trig_o and seq_chg_o are one-cycle registered pulses with their bytes.
module idl_trig_seq
  import idl_pkg::*;
  import idl_trig_pkg::*;
#(
  parameter int unsigned  NUM_TAPS = 4,                       // taps with monitor events
  localparam int unsigned NMON     = NUM_TAPS * MON_PER_TAP  // monitor event inputs
) (
  // clock and reset
  input  logic                              clk_i,         // system clock
  input  logic                              rst_ni,        // synchronous reset
  // events
  input  logic [NUM_CMP-1:0][HSUM_W-1:0]    hits_i,        // comparator hits this cycle
  input  logic [NUM_CTI_CH-1:0]             ext_trig_i,    // cross-trigger channel pulses
  input  logic [NMON-1:0]                   mon_evt_i,     // monitor event pulses
  // configuration
  input  trig_cfg_t                         trig_cfg_i,    // TRIG_CTRL
  input  logic                              arm_i,         // arm at the end of this cycle
  input  seq_trans_t [NUM_SEQ-1:0]          seq_trans_i,   // SEQ_TRANS_s
  input  cnt_cfg_t [NUM_CNT-1:0]            cnt_cfg_i,     // counters
  // status
  output logic [NUM_CMP-1:0][HSUM_W-1:0]    hits_o,        // event-stage hit totals
  output logic                              armed_o,
  output logic                              triggered_o,
  output logic [SEQ_W-1:0]                  state_o,
  output logic                              cause_seq_o,   // last trigger: final state
  output logic                              cause_evt_o,   // last trigger: event
  output logic [NUM_CNT-1:0][CNT_W-1:0]     cnt_value_o,
  // outputs to the sinks, the system source and the cross-trigger matrix
  output logic                              trig_o,        // pulse: trigger fired
  output logic [7:0]                        trig_byte_o,   // PKT_TRIGGER byte, with trig_o
  output logic                              seq_chg_o,     // pulse: state change or arm
  output logic [7:0]                        seq_byte_o     // PKT_SEQ byte, with seq_chg_o
);

  if (NUM_TAPS < 1 || NUM_TAPS > MAX_TAPS) begin : g_param_check_taps
    $error("idl_trig_seq: NUM_TAPS must be 1 to 4");
  end

  // ---------------------------------------------------------------------------------------
  // Event stage
  // ---------------------------------------------------------------------------------------
  logic [NUM_CMP-1:0][HSUM_W-1:0] ev_hits_q;
  logic [NUM_CTI_CH-1:0]          ev_ext_q;
  logic [NUM_MON-1:0]             ev_mon_q;
  logic [NUM_CNT-1:0]             tc_q;       // terminal count, registered at the update
  logic [NUM_EVT-1:0]             ev_pres;    // event present this cycle

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ev_hits_q <= '0;
      ev_ext_q  <= '0;
      ev_mon_q  <= '0;
    end else begin
      ev_hits_q <= hits_i;
      ev_ext_q  <= ext_trig_i;
      ev_mon_q  <= NUM_MON'(mon_evt_i);
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NUM_CMP; k++) begin
      ev_pres[EVT_CMP0+k] = ev_hits_q[k] != '0;
    end
    for (int unsigned c = 0; c < NUM_CNT; c++) begin
      ev_pres[EVT_TC0+c] = tc_q[c];
    end
    for (int unsigned ch = 0; ch < NUM_CTI_CH; ch++) begin
      ev_pres[EVT_EXT0+ch] = ev_ext_q[ch];
    end
    for (int unsigned m = 0; m < NUM_MON; m++) begin
      ev_pres[EVT_MON0+m] = ev_mon_q[m];
    end
  end

  // count of event e this cycle: a comparator's hit total, otherwise 0 or 1
  function automatic logic [HSUM_W-1:0] ev_count(input logic [EVT_W-1:0] e,
                                                 input logic [NUM_CMP-1:0][HSUM_W-1:0] h,
                                                 input logic [NUM_EVT-1:0] pres);
    if (32'(e) < EVT_TC0) return h[e[$clog2(NUM_CMP)-1:0]];
    return HSUM_W'(pres[e]);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Trigger state: armed, triggered, sequencer
  // ---------------------------------------------------------------------------------------
  logic             armed_q;
  logic             triggered_q;
  logic [SEQ_W-1:0] state_q;
  logic [SEQ_W-1:0] state_nx;      // state after this cycle's transitions
  logic             state_chg;     // a transition to another state
  logic             fire_seq;      // entering the final state
  logic             fire_evt;      // trigger event present
  logic             fire;          // the trigger fires this cycle
  logic             cause_seq_q;
  logic             cause_evt_q;

  always_comb begin
    seq_trans_t t;
    t        = seq_trans_i[state_q];
    state_nx = state_q;
    if (t.en0 && ev_pres[t.evt0]) begin
      state_nx = t.next0;
    end else if (t.en1 && ev_pres[t.evt1]) begin
      state_nx = t.next1;
    end
  end

  assign state_chg = armed_q && !arm_i && (state_nx != state_q);
  assign fire_seq  = trig_cfg_i.seq_en && state_chg && (state_nx == trig_cfg_i.final_state);
  assign fire_evt  = armed_q && !arm_i && trig_cfg_i.evt_en && ev_pres[trig_cfg_i.evt];
  assign fire      = fire_seq || fire_evt;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed_q     <= 1'b0;
      triggered_q <= 1'b0;
      state_q     <= '0;
      cause_seq_q <= 1'b0;
      cause_evt_q <= 1'b0;
    end else if (arm_i) begin
      armed_q     <= 1'b1;
      triggered_q <= 1'b0;
      state_q     <= '0;
      cause_seq_q <= 1'b0;
      cause_evt_q <= 1'b0;
    end else begin
      if (state_chg) begin
        state_q <= state_nx;
      end
      if (fire) begin
        armed_q     <= 1'b0;
        triggered_q <= 1'b1;
        cause_seq_q <= fire_seq;
        cause_evt_q <= fire_evt;
      end else if (!trig_cfg_i.en) begin
        armed_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------------------
  logic [NUM_CNT-1:0][CNT_W-1:0] cnt_q;
  logic [NUM_CNT-1:0]            done_q;

  for (genvar c = 0; c < NUM_CNT; c++) begin : g_cnt
    logic [HSUM_W-1:0] n;         // events counted this cycle
    logic              counts;    // the counter counts this cycle
    logic              reach;     // n >= max(value, 1): terminal count
    logic [HSUM_W-1:0] val_lo;    // max(value, 1), low bits (the high bits are 0 at a TC)
    logic [HSUM_W-1:0] carry;     // events past the terminal count: n - max(value, 1)
    logic              carry_ok;  // carry < reload: carried into the reloaded count
    logic [CNT_W-1:0]  reload_nx; // value after a terminal count with reload

    assign n      = ev_count(cnt_cfg_i[c].evt, ev_hits_q, ev_pres);
    assign counts = armed_q && cnt_cfg_i[c].en && !done_q[c] && (n != '0);
    // n is narrow: n >= value needs the value's high bits zero and a narrow compare (a
    // value of 0 acts as 1 and is reached by any n > 0).
    assign reach  = (cnt_q[c][CNT_W-1:HSUM_W] == '0) && (cnt_q[c][HSUM_W-1:0] <= n);
    assign val_lo = (cnt_q[c] == '0) ? HSUM_W'(1) : cnt_q[c][HSUM_W-1:0];
    assign carry  = n - val_lo;

    // The events past the terminal count start the next period (doc/trig.rst, Counters),
    // unless they complete it too (reload <= carry): a counter signals one TC per cycle.
    assign carry_ok  = (cnt_cfg_i[c].reload[CNT_W-1:HSUM_W] != '0)
                       || (cnt_cfg_i[c].reload[HSUM_W-1:0] > carry);
    assign reload_nx = carry_ok ? cnt_cfg_i[c].reload - CNT_W'(carry) : cnt_cfg_i[c].reload;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        cnt_q[c]  <= '0;
        done_q[c] <= 1'b1;
        tc_q[c]   <= 1'b0;
      end else if (arm_i) begin
        cnt_q[c]  <= cnt_cfg_i[c].reload;
        done_q[c] <= 1'b0;
        tc_q[c]   <= 1'b0;
      end else begin
        tc_q[c] <= counts && reach;
        if (counts && reach) begin
          cnt_q[c]  <= cnt_cfg_i[c].reload_mode ? reload_nx : '0;
          done_q[c] <= !cnt_cfg_i[c].reload_mode;
        end else if (counts) begin
          cnt_q[c] <= cnt_q[c] - CNT_W'(n);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Output pulses
  // ---------------------------------------------------------------------------------------
  logic       trig_q;
  logic [7:0] trig_byte_q;
  logic       seq_chg_q;
  logic [7:0] seq_byte_q;
  logic [7:0] trig_byte_d;
  logic [7:0] seq_byte_d;

  // PKT_TRIGGER 0000_epss and PKT_SEQ 000r_ppnn (doc/stream.rst, System records)
  assign trig_byte_d = {4'b0, fire_evt, fire_seq, state_chg ? state_nx : state_q};
  assign seq_byte_d  = arm_i ? {3'b0, 1'b1, state_q, 2'b00} : {3'b0, 1'b0, state_q, state_nx};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      trig_q    <= 1'b0;
      seq_chg_q <= 1'b0;
    end else begin
      trig_q    <= fire;
      seq_chg_q <= arm_i || state_chg;
    end
  end

  // payload bytes: loaded with their pulse (datapath)
  always_ff @(posedge clk_i) begin
    if (fire) begin
      trig_byte_q <= trig_byte_d;
    end
    if (arm_i || state_chg) begin
      seq_byte_q <= seq_byte_d;
    end
  end

  assign hits_o      = ev_hits_q;
  assign armed_o     = armed_q;
  assign triggered_o = triggered_q;
  assign state_o     = state_q;
  assign cause_seq_o = cause_seq_q;
  assign cause_evt_o = cause_evt_q;
  assign cnt_value_o = cnt_q;
  assign trig_o      = trig_q;
  assign trig_byte_o = trig_byte_q;
  assign seq_chg_o   = seq_chg_q;
  assign seq_byte_o  = seq_byte_q;

endmodule
