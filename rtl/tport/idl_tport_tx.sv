// idl_tport_tx: framing and serializer of the trace port (doc/tport.rst, Framing, Pin mapping),
//   port clock domain.
// Function: at each word slot chooses the next item (pattern word, trigger marker, flush
//   marker, alignment sync, data word from the FIFO, idle) in the page's priority order,
//   serializes it onto 2**width pins per beat, two beats per cycle, least significant bit
//   first, and drives the control pins (control-pin framing) and the clock enable. With the
//   pattern generator selected the pins come from idl_tport_pat. Counts data bytes, marks the
//   trigger, stops after the post-trigger count or at the flush marker.
// Latency: an item chosen at a slot reaches the pins from the next cycle, one slice per
//   cycle, W/(2w) cycles per word, no cycle between items. Every output is a register.
// Handshakes: FIFO read side (first word fall through): rd_ready_o only at a slot that takes
//   the word or marker, and high while disabled, stopped or in pattern mode (discard). The
//   cfg_* inputs are quasi-static: stable while en_i is high (doc/tport.rst, Registers).
module idl_tport_tx
  import idl_pkg::*;
  import idl_tport_pkg::*;
#(
  parameter int unsigned W        = 64,  // funnel word width, 32 or 64
  parameter int unsigned TP_MAX_W = 16,  // data pins, 4, 8 or 16
  localparam int unsigned LW    = $clog2(TP_MAX_W),
  localparam int unsigned NB    = W / 8,
  localparam int unsigned CNT_W = $clog2(W / 2)  // slice index, 0 to W/2 - 1
) (
  // clock and reset (port domain)
  input  logic                    clk_i,            // port clock (idle-gated)
  input  logic                    rst_ni,           // synchronous reset, active low
  // enable and configuration (quasi-static while en_i)
  input  logic                    en_i,             // TP_CTRL.EN, synchronized
  input  logic                    cfg_ctl_i,        // control-pin framing
  input  logic                    cfg_trig_stop_i,  // stop after the post-trigger count
  input  logic [TP_WIDTH_W-1:0]   cfg_width_i,      // log2 of the active pins, at most LW
  input  logic                    cfg_pat_en_i,     // pattern generator
  input  logic [TP_PAT_SEL_W-1:0] cfg_pat_sel_i,
  input  logic                    cfg_pat_cont_i,
  input  logic [REG_DATA_W-1:0]   cfg_pat_count_i,
  input  logic [TP_PERIOD_W-1:0]  cfg_period_i,     // bytes, at least 64
  input  logic [REG_DATA_W-1:0]   cfg_post_i,       // bytes after the trigger marker
  // trigger
  input  logic                    trig_i,           // pulse (synchronized)
  // FIFO read side
  input  logic                    rd_valid_i,
  input  logic                    rd_marker_i,      // the word is the flush marker
  input  logic [W-1:0]            rd_data_i,
  output logic                    rd_ready_o,
  // pins (registers)
  output logic [TP_MAX_W-1:0]     data_rise_o,
  output logic [TP_MAX_W-1:0]     data_fall_o,
  output logic                    ctl_rise_o,
  output logic                    ctl_fall_o,
  output logic                    clk_en_o,
  // status (registers)
  output logic [TP_SNAP_FLAGS_W-1:0] st_flags_o,    // TP_STATUS[6:0]
  output logic [TP_BYTES_W-1:0]   st_bytes_o,       // TP_BYTES
  output logic                    run_o,            // the port takes words
  output logic                    busy_o            // an item or a session state is held
);

  localparam int unsigned PW = tp_pat_words(W);  // words of one pattern
  localparam int unsigned PIX_W = $clog2(PW);
  localparam int unsigned NB_LG = $clog2(NB);
  localparam int unsigned SINCE_W = TP_PERIOD_W + 1;
  localparam logic [W-1:0] ONES = '1;

  typedef enum logic [1:0] {
    CH_NONE = 2'd0,  // no slot
    CH_IDLE = 2'd1,  // idle: idle pattern (start of a gap) or fill
    CH_DATA = 2'd2,  // data word
    CH_PAT  = 2'd3   // pattern (continuing, sync or trigger)
  } choice_e;

  // serializer
  logic [W-1:0]           shreg_q;      // item being sent, next slice in the low bits
  logic [W-1:0]           shreg_d;
  logic                   shreg_en;
  logic [CNT_W-1:0]       cnt_q;        // slices left after the current one
  logic [CNT_W-1:0]       cnt_d;
  logic [CNT_W-1:0]       last_idx;     // W/(2w) - 1
  tp_item_e               item_q;
  tp_item_e               item_d;
  logic                   started_q;    // the serializer holds an item
  logic [W-1:0]           shifted;      // shreg_q >> 2w
  logic [TP_MAX_W-1:0]    slice_rise;
  logic [TP_MAX_W-1:0]    slice_fall;
  // slot decision
  logic                   slot;         // a new item is chosen in this cycle
  choice_e                choice;
  logic                   pop;          // FIFO word or marker taken at the slot
  logic                   take_marker;  // flush marker taken
  logic                   start_pat;    // a pattern starts
  logic [7:0]             start_term;   // its terminator
  logic                   post_stop;    // post-trigger count exhausted
  logic                   sync_due;
  logic                   idle_pat;     // idle starts a gap: idle pattern
  logic [W-1:0]           pat_word;     // next pattern word
  // session state
  logic                   pat_busy_q;   // a continuous-framing pattern is in progress
  logic [PIX_W-1:0]       pat_idx_q;    // its next word
  logic [7:0]             pat_term_q;
  logic                   gap_q;        // in an idle gap
  logic [SINCE_W-1:0]     since_q;      // data bytes since the last sync or marker
  logic                   trig_pend_q;
  logic                   triggered_q;
  logic                   post_arm_q;   // counting words after the marker
  logic [REG_DATA_W-1:0]  post_left_q;  // data words left before the stop
  logic [REG_DATA_W:0]    post_words;   // ceil(cfg_post_i / NB)
  logic                   stopped_q;
  logic                   stop_flush_q;
  logic                   stop_trig_q;
  logic [TP_BYTES_W-1:0]  bytes_q;
  logic                   en_q;         // en_i at the last clocked edge
  logic                   out_quiet_q;  // the pins carry a fill slice or nothing
  logic                   drained_q;
  logic                   run_q;
  // pattern generator
  logic                   pat_mode;
  logic [TP_MAX_W-1:0]    pg_rise;
  logic [TP_MAX_W-1:0]    pg_fall;
  logic                   pg_valid;
  logic                   pg_done;
  // pins
  logic [TP_MAX_W-1:0]    rise_q;
  logic [TP_MAX_W-1:0]    fall_q;
  logic                   ctl_r_q;
  logic                   ctl_f_q;
  logic                   clk_en_q;

  if (W != 32 && W != 64) begin : g_param_check_w
    $error("idl_tport_tx: W must be 32 or 64");
  end
  if (TP_MAX_W < 4 || TP_MAX_W > 16 || (TP_MAX_W & (TP_MAX_W - 1)) != 0) begin : g_param_check
    $error("idl_tport_tx: TP_MAX_W must be 4, 8 or 16");
  end
  if (PW * NB != TP_PAT_BYTES) begin : g_param_check_pat
    $error("idl_tport_tx: a pattern must be whole words");
  end

  assign pat_mode = en_i && cfg_pat_en_i;

  // ---- width-dependent slice, shift and word length (quasi-static select) ----------------
  always_comb begin
    slice_rise = '0;
    slice_fall = '0;
    shifted    = '0;
    last_idx   = '0;
    for (int unsigned k = 0; k <= LW; k++) begin
      if (cfg_width_i == TP_WIDTH_W'(k)) begin
        for (int unsigned j = 0; j < (1 << k); j++) begin
          slice_rise[j] = shreg_q[j];
          slice_fall[j] = shreg_q[(1<<k)+j];
        end
        shifted  = shreg_q >> (2 << k);
        last_idx = CNT_W'((W / 2 >> k) - 1);
      end
    end
  end

  // ---- slot decision ---------------------------------------------------------------------
  assign slot       = en_i && !cfg_pat_en_i && (cnt_q == '0);
  assign post_stop  = post_arm_q && (post_left_q == '0);
  assign sync_due   = gap_q || (since_q >= SINCE_W'({cfg_period_i[TP_PERIOD_W-1:NB_LG],
                                                     NB_LG'(0)}));
  assign post_words = (REG_DATA_W + 1)'(({1'b0, cfg_post_i} + (REG_DATA_W + 1)'(NB - 1)) >> NB_LG);

  always_comb begin
    choice      = CH_NONE;
    pop         = 1'b0;
    take_marker = 1'b0;
    start_pat   = 1'b0;
    start_term  = TP_TERM_SYNC;
    if (slot) begin
      if (pat_busy_q) begin
        choice = CH_PAT;
      end else if (stopped_q || post_stop) begin
        choice = CH_IDLE;
      end else if (trig_pend_q) begin
        choice     = CH_PAT;
        start_pat  = 1'b1;
        start_term = TP_TERM_TRIG;
      end else if (rd_valid_i && rd_marker_i) begin
        choice      = CH_IDLE;
        pop         = 1'b1;
        take_marker = 1'b1;
      end else if (rd_valid_i && sync_due) begin
        choice    = CH_PAT;
        start_pat = 1'b1;
      end else if (rd_valid_i) begin
        choice = CH_DATA;
        pop    = 1'b1;
      end else begin
        choice = CH_IDLE;
      end
    end
  end

  // Continuous framing opens a gap with the idle pattern; control-pin framing sends one idle
  // cycle per slot.
  assign idle_pat = (choice == CH_IDLE) && !gap_q && !cfg_ctl_i;

  always_comb begin
    pat_word = ONES;
    if ((pat_busy_q ? pat_idx_q : '0) == PIX_W'(PW - 1)) begin
      pat_word[W-8+:8] = pat_busy_q ? pat_term_q : (idle_pat ? TP_TERM_IDLE : start_term);
    end
  end

  assign rd_ready_o = pop || !en_i || stopped_q || cfg_pat_en_i;

  // ---- serializer --------------------------------------------------------------------------
  always_comb begin
    shreg_en = en_i;
    shreg_d  = shifted;
    cnt_d    = cnt_q - CNT_W'(1);
    item_d   = item_q;
    if (!en_i) begin
      shreg_en = 1'b1;
      shreg_d  = '0;
      cnt_d    = '0;
      item_d   = ITEM_FILL;
    end else if (slot) begin
      cnt_d = last_idx;
      unique case (choice)
        CH_DATA: begin
          shreg_d = rd_data_i;
          item_d  = ITEM_DATA;
        end
        CH_PAT: begin
          if (cfg_ctl_i) begin
            // one cycle: idle for a sync, all ones for the trigger marker
            shreg_d = (start_term == TP_TERM_TRIG) ? ONES : '0;
            item_d  = (start_term == TP_TERM_TRIG) ? ITEM_MARK : ITEM_FILL;
            cnt_d   = '0;
          end else begin
            shreg_d = pat_word;
            item_d  = ITEM_PAT;
          end
        end
        default: begin
          shreg_d = (idle_pat) ? pat_word : '0;
          item_d  = (idle_pat) ? ITEM_PAT : ITEM_FILL;
          if (cfg_ctl_i) begin
            cnt_d = '0;
          end
        end
      endcase
    end else if (cfg_pat_en_i) begin
      cnt_d = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (shreg_en) begin
      shreg_q <= shreg_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cnt_q     <= '0;
      item_q    <= ITEM_FILL;
      started_q <= 1'b0;
    end else begin
      cnt_q     <= cnt_d;
      item_q    <= item_d;
      started_q <= en_i && !cfg_pat_en_i && (started_q || slot);
    end
  end

  // ---- session state -----------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !en_i) begin
      pat_busy_q   <= 1'b0;
      pat_idx_q    <= '0;
      pat_term_q   <= TP_TERM_SYNC;
      gap_q        <= 1'b1;
      since_q      <= '0;
      trig_pend_q  <= 1'b0;
      triggered_q  <= 1'b0;
      post_arm_q   <= 1'b0;
      post_left_q  <= '0;
      stopped_q    <= 1'b0;
      stop_flush_q <= 1'b0;
      stop_trig_q  <= 1'b0;
    end else begin
      // patterns of continuous framing run their words back to back
      if (slot && !cfg_ctl_i && (start_pat || idle_pat)) begin
        pat_busy_q <= (PW > 1);
        pat_idx_q  <= PIX_W'(1);
        pat_term_q <= idle_pat ? TP_TERM_IDLE : start_term;
      end else if (slot && pat_busy_q) begin
        pat_busy_q <= (pat_idx_q != PIX_W'(PW - 1));
        pat_idx_q  <= pat_idx_q + PIX_W'(1);
      end
      // gap: opened by idle, closed by a sync or the trigger marker
      if (start_pat) begin
        gap_q   <= 1'b0;
        since_q <= '0;
      end else if (choice == CH_IDLE && (idle_pat || cfg_ctl_i)) begin
        gap_q <= 1'b1;
      end else if (choice == CH_DATA) begin
        since_q <= since_q + SINCE_W'(NB);
      end
      // trigger: the first one while running is marked at the next slot
      if (trig_i && !triggered_q && !trig_pend_q && !stopped_q && !cfg_pat_en_i) begin
        trig_pend_q <= 1'b1;
      end
      if (start_pat && start_term == TP_TERM_TRIG) begin
        trig_pend_q <= 1'b0;
        triggered_q <= 1'b1;
        post_arm_q  <= cfg_trig_stop_i;
        post_left_q <= post_words[REG_DATA_W-1:0];
      end else if (choice == CH_DATA && post_arm_q) begin
        post_left_q <= post_left_q - REG_DATA_W'(1);
      end
      // stop
      if (slot && !pat_busy_q && !stopped_q && post_stop) begin
        stopped_q   <= 1'b1;
        stop_trig_q <= 1'b1;
      end
      if (take_marker) begin
        stopped_q    <= 1'b1;
        stop_flush_q <= 1'b1;
      end
    end
  end

  // ---- bytes sent ----------------------------------------------------------------------------
  // TP_BYTES counts the data bytes since EN rose and keeps its value after EN falls (the cut
  // word included), so it is cleared at the first clocked cycle with EN high, not while EN is
  // low: the idle gate may stop clk_i while the port is disabled.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      en_q <= 1'b0;
    end else begin
      en_q <= en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bytes_q <= '0;
    end else if (en_i) begin
      if (!en_q) begin
        bytes_q <= (choice == CH_DATA) ? TP_BYTES_W'(NB) : '0;
      end else if (choice == CH_DATA) begin
        bytes_q <= bytes_q + TP_BYTES_W'(NB);
      end
    end
  end

  // ---- pattern generator -------------------------------------------------------------------
  idl_tport_pat #(
    .TP_MAX_W(TP_MAX_W)
  ) u_pat (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (pat_mode),
    .width_i(cfg_width_i),
    .sel_i  (cfg_pat_sel_i),
    .cont_i (cfg_pat_cont_i),
    .count_i(cfg_pat_count_i),
    .rise_o (pg_rise),
    .fall_o (pg_fall),
    .valid_o(pg_valid),
    .done_o (pg_done)
  );

  // ---- pins and status registers -----------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !en_i) begin
      rise_q     <= '0;
      fall_q     <= '0;
      ctl_r_q    <= 1'b0;
      ctl_f_q    <= 1'b0;
      clk_en_q   <= 1'b0;
      out_quiet_q <= 1'b1;
    end else if (cfg_pat_en_i) begin
      rise_q     <= pg_rise;
      fall_q     <= pg_fall;
      ctl_r_q    <= pg_valid;
      ctl_f_q    <= pg_valid;
      clk_en_q   <= 1'b1;
      out_quiet_q <= 1'b1;
    end else begin
      rise_q     <= started_q ? slice_rise : '0;
      fall_q     <= started_q ? slice_fall : '0;
      ctl_r_q    <= started_q && cfg_ctl_i && (item_q == ITEM_DATA);
      ctl_f_q    <= started_q && cfg_ctl_i && (item_q == ITEM_DATA);
      clk_en_q   <= started_q;
      out_quiet_q <= !started_q || (item_q == ITEM_FILL);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drained_q <= 1'b1;
      run_q     <= 1'b0;
    end else begin
      // Drained: nothing to send and the port in an idle gap sending fill (no data word,
      // pattern or trigger marker in the serializer or on the pins), so that a clock stop
      // (subsystem stop) freezes the pins on fill, which a capture device discards.
      drained_q <= !rd_valid_i && (item_q == ITEM_FILL) && !pat_busy_q && gap_q && out_quiet_q;
      run_q     <= en_i && !cfg_pat_en_i && !stopped_q && !post_stop;
    end
  end

  assign data_rise_o = rise_q;
  assign data_fall_o = fall_q;
  assign ctl_rise_o  = ctl_r_q;
  assign ctl_fall_o  = ctl_f_q;
  assign clk_en_o    = clk_en_q;
  assign run_o       = run_q;
  assign busy_o      = en_i || started_q || clk_en_q || rd_valid_i;

  always_comb begin
    st_flags_o                   = '0;
    st_flags_o[TP_ST_ACTIVE]     = en_i && !stopped_q && !(cfg_pat_en_i && pg_done);
    st_flags_o[TP_ST_STOPPED]    = stopped_q;
    st_flags_o[TP_ST_TRIGGERED]  = triggered_q;
    st_flags_o[TP_ST_STOP_FLUSH] = stop_flush_q;
    st_flags_o[TP_ST_STOP_TRIG]  = stop_trig_q;
    st_flags_o[TP_ST_PAT_DONE]   = pg_done;
    st_flags_o[TP_ST_DRAINED]    = drained_q;
  end
  assign st_bytes_o = bytes_q;

  // The period's bits below a word and the top bit of the rounded post count (at most
  // 2**32 / NB words) are not used.
  logic unused;
  assign unused = ^{cfg_period_i[NB_LG-1:0], post_words[REG_DATA_W]};

endmodule
