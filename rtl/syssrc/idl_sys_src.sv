// idl_sys_src: system message source, the ninth trace source (system clock, doc/sys_src.rst).
// Function: collects the events of each cycle (trigger, sequencer change, run-control
//   events, stimulus write, enable and periodic SYNC, flush) into one queue entry stamped with
//   ts_i; a 4-entry idl_fifo_sync holds the entries; the head entry is sent as one message
//   per event in the fixed order of doc/stream.rst (System records), the flush message last.
//   An event cycle that finds the queue full drops its events (counted); the first cycle
//   with room writes an OVERFLOW entry (count, then SYNC). A flush is never dropped: it waits
//   for room and joins the entry written then.
// Latency: events of cycle t enter the queue at edge t; the head is offered on msg in the
//   cycle after its write. One message per accepted transfer, back to back.
// Handshakes: msg valid/ready (valid held, fields stable, until ready); flush.req pulse,
//   flush.done pulses when the flush message is accepted. Inputs are never stalled.
module idl_sys_src
  import idl_pkg::*;
  import idl_sys_src_pkg::*;
#(
  parameter int unsigned NUM_CORES = 4  // cores with run-control events, 1 to 4
) (
  // clock and reset (system domain)
  input  logic                    clk_i,         // system clock
  input  logic                    rst_ni,        // synchronous reset
  // register frame 8
  idl_reg_if.dev                  regs,          // AW = FRAME_OFS_W
  // trigger unit
  input  logic                    trig_i,        // pulse: trigger fired
  input  logic [7:0]              trig_cause_i,  // PKT_TRIGGER byte
  input  logic                    seq_chg_i,     // pulse: sequencer change or arm
  input  logic [7:0]              seq_byte_i,    // PKT_SEQ byte
  input  logic [TST_W-1:0]        trig_state_i,  // {triggered, armed, state}
  // run control
  input  logic [NUM_CORES-1:0]    rc_halted_i,   // pulse: core i halted
  input  logic [NUM_CORES-1:0]    rc_resumed_i,  // pulse: core i resumed
  // timestamp
  input  logic [TS_W-1:0]         ts_i,          // system-domain timestamp
  // messages to the packetizer, flush from the funnel
  idl_msg_if.src                  msg,
  idl_flush_if.source             flush,
  // non-invasive debug gate (idl_prohib, doc/auth.rst)
  input  logic                    trace_allow_i, // 0: act as disabled, whatever SYS_CTRL.EN
  // status
  output logic                    idle_o         // queue empty, nothing pending
);

  localparam int unsigned NRC = 2 * MAX_CORES;  // run-control event bits
  localparam int unsigned EW = $bits(sys_entry_t);
  localparam int unsigned QCW = $clog2(SQ_DEPTH + 1);
  localparam int unsigned NEV_W = 4;  // events of one cycle, 0..11

  if (NUM_CORES < 1 || NUM_CORES > MAX_CORES) begin : g_param_check_cores
    $error("idl_sys_src: NUM_CORES must be 1 to 4");
  end

  // ---- registers -----------------------------------------------------------------------
  logic                    en;           // effective enable
  logic                    en_reg;       // SYS_CTRL.EN
  logic [SPER_W-1:0]       sync_period;
  logic                    stim;
  logic [STIM_LEN_W-1:0]   stim_len;
  logic [STIM_BYTES*8-1:0] stim_data;
  logic                    ovf_start;
  logic [NEV_W-1:0]        drop_num;

  idl_sys_src_regs u_regs (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .reg_req_i    (regs.req),
    .reg_we_i     (regs.we),
    .reg_addr_i   (regs.addr),
    .reg_wdata_i  (regs.wdata),
    .reg_wstrb_i  (regs.wstrb),
    .reg_ack_o    (regs.ack),
    .reg_rdata_o  (regs.rdata),
    .reg_err_o    (regs.err),
    .en_o         (en_reg),
    .sync_period_o(sync_period),
    .stim_o       (stim),
    .stim_len_o   (stim_len),
    .stim_data_o  (stim_data),
    .ovf_start_i  (ovf_start),
    .drop_num_i   (drop_num),
    .idle_i       (idle_o)
  );

  // Non-invasive debug disabled: the source acts as disabled by SYS_CTRL.EN; its starting
  // SYNC follows when the gate allows tracing again.
  assign en = en_reg && trace_allow_i;

  // ---- SYNC timing: enable and period ----------------------------------------------------
  logic              en_q;        // EN of the previous cycle
  logic [SPER_W-1:0] per_cnt_q;   // system cycles since the last SYNC event
  logic              per_hit;     // the period elapses this cycle
  logic              sync_ev;

  assign per_hit = en_q && (sync_period != '0) && (per_cnt_q == sync_period - 1'b1);
  assign sync_ev = en && (!en_q || per_hit);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      en_q      <= 1'b0;
      per_cnt_q <= '0;
    end else begin
      en_q <= en;
      if (!en || !en_q || per_hit) begin
        per_cnt_q <= '0;
      end else begin
        per_cnt_q <= per_cnt_q + 1'b1;
      end
    end
  end

  // ---- event capture -------------------------------------------------------------------
  logic [NRC-1:0]   rc_ev;       // bit 2 i: core i halted, 2 i + 1: resumed
  logic             trig_ev;
  logic             seq_ev;
  logic             stim_ev;
  logic [NEV_W-1:0] n_ev;        // events of this cycle (flush not counted)
  logic             flush_pend_q;
  logic             flush_sync_q;
  logic             flush_now;   // a flush goes into an entry written this cycle
  logic             flush_sync_now;

  always_comb begin
    rc_ev = '0;
    for (int unsigned i = 0; i < NUM_CORES; i++) begin
      rc_ev[2*i]   = en && rc_halted_i[i];
      rc_ev[2*i+1] = en && rc_resumed_i[i];
    end
  end

  assign trig_ev = en && trig_i;
  assign seq_ev  = en && seq_chg_i;
  assign stim_ev = en && stim;

  always_comb begin
    n_ev = NEV_W'(sync_ev) + NEV_W'(trig_ev) + NEV_W'(seq_ev) + NEV_W'(stim_ev);
    for (int unsigned r = 0; r < NRC; r++) begin
      n_ev = n_ev + NEV_W'(rc_ev[r]);
    end
  end

  assign flush_now      = flush.req || flush_pend_q;
  assign flush_sync_now = (flush.req && flush.sync) || (flush_pend_q && flush_sync_q);

  // ---- queue write and overflow --------------------------------------------------------
  logic                  q_in_valid;
  logic                  q_in_ready;
  sys_entry_t            q_in;
  logic                  q_out_valid;
  logic                  q_out_ready;
  logic [EW-1:0]         q_out_bits;
  sys_entry_t            q_out;
  logic [QCW-1:0]        q_count;
  logic                  drop_q;      // dropping: an OVERFLOW entry is due
  logic [DROP_W-1:0]     drop_cnt_q;  // events dropped since dropping began
  logic [DROP_W:0]       drop_sum;    // with this cycle's events, one carry bit
  logic                  wr_ev;       // event entry written
  logic                  wr_ovf;      // OVERFLOW entry written
  logic                  drop_now;    // this cycle's events are dropped

  assign wr_ev    = !drop_q && ((n_ev != '0) || flush_now) && q_in_ready;
  assign wr_ovf   = drop_q && q_in_ready;
  assign drop_now = drop_q || (!q_in_ready && (n_ev != '0));
  assign drop_sum = {1'b0, drop_cnt_q} + (DROP_W + 1)'(n_ev);

  always_comb begin
    q_in            = '0;
    q_in.ts         = ts_i;
    q_in.tstate     = trig_state_i;
    q_in.flush      = flush_now;
    q_in.flush_sync = flush_sync_now;
    if (drop_q) begin
      q_in.ovf  = 1'b1;
      q_in.sync = 1'b1;
      q_in.data = (STIM_BYTES * 8)'(drop_sum[DROP_W] ? {DROP_W{1'b1}} : drop_sum[DROP_W-1:0]);
    end else begin
      q_in.sync      = sync_ev;
      q_in.seq       = seq_ev;
      q_in.seq_byte  = seq_byte_i;
      q_in.trig      = trig_ev;
      q_in.trig_byte = trig_cause_i;
      q_in.rc        = rc_ev;
      q_in.stim      = stim_ev;
      q_in.stim_len  = stim_len;
      q_in.data      = stim_data;
    end
  end

  assign q_in_valid = wr_ev || wr_ovf;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drop_q       <= 1'b0;
      drop_cnt_q   <= '0;
      flush_pend_q <= 1'b0;
      flush_sync_q <= 1'b0;
    end else begin
      if (wr_ovf) begin
        drop_q     <= 1'b0;
        drop_cnt_q <= '0;
      end else if (drop_now) begin
        drop_q     <= 1'b1;
        drop_cnt_q <= drop_sum[DROP_W] ? '1 : drop_sum[DROP_W-1:0];
      end
      if (q_in_valid) begin
        flush_pend_q <= 1'b0;
        flush_sync_q <= 1'b0;
      end else begin
        flush_pend_q <= flush_now;
        flush_sync_q <= flush_sync_now;
      end
    end
  end

  assign ovf_start = drop_now && !drop_q;
  assign drop_num  = drop_now ? n_ev : '0;

  idl_fifo_sync #(
    .W    (EW),
    .DEPTH(SQ_DEPTH)
  ) u_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (q_in_valid),
    .in_ready_o (q_in_ready),
    .in_data_i  (q_in),
    .out_valid_o(q_out_valid),
    .out_ready_i(q_out_ready),
    .out_data_o (q_out_bits),
    .count_o    (q_count)
  );

  assign q_out = sys_entry_t'(q_out_bits);

  // ---- message selection from the head entry -------------------------------------------
  logic [SM_NUM-1:0] pend;     // messages of the head entry
  logic [SM_NUM-1:0] sent_q;   // messages of the head entry already accepted
  logic [SM_NUM-1:0] rem;      // still to send
  logic [SM_NUM-1:0] pick;     // one-hot: the message offered now
  logic              accept;
  logic              last;     // the offered message is the entry's last

  always_comb begin
    pend            = '0;
    pend[SM_OVF]    = q_out.ovf;
    pend[SM_SYNC]   = q_out.sync;
    pend[SM_SEQ]    = q_out.seq;
    pend[SM_TRIG]   = q_out.trig;
    pend[SM_RC0+:NRC] = q_out.rc;
    pend[SM_STIM]   = q_out.stim;
    pend[SM_FLUSH]  = q_out.flush;
  end

  assign rem    = pend & ~sent_q;
  assign pick   = rem & (~rem + 1'b1);  // lowest set bit
  assign accept = msg.valid && msg.ready;
  assign last   = (rem & ~pick) == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (accept) begin
      sent_q <= last ? '0 : (sent_q | pick);
    end
  end

  assign q_out_ready = accept && last;

  // ---- message fields ------------------------------------------------------------------
  always_comb begin
    msg.mtype   = PKT_SYNC;
    msg.nbytes  = MSG_LEN_W'(1);
    msg.payload = '0;
    msg.payload[7:0] = {{(8 - TST_W) {1'b0}}, q_out.tstate};
    msg.flush   = 1'b0;
    if (pick[SM_OVF]) begin
      msg.mtype   = PKT_OVERFLOW;
      msg.nbytes  = MSG_LEN_W'(OVF_BYTES);
      msg.payload[15:0] = q_out.data[15:0];
    end else if (pick[SM_SEQ]) begin
      msg.mtype         = PKT_SEQ;
      msg.payload[7:0]  = q_out.seq_byte;
    end else if (pick[SM_TRIG]) begin
      msg.mtype         = PKT_TRIGGER;
      msg.payload[7:0]  = q_out.trig_byte;
    end else if (pick[SM_STIM]) begin
      msg.mtype         = PKT_SWSTIM;
      msg.nbytes        = MSG_LEN_W'(q_out.stim_len);
      msg.payload[31:0] = q_out.data;
    end else if (pick[SM_FLUSH]) begin
      msg.flush  = 1'b1;
      msg.nbytes = q_out.flush_sync ? MSG_LEN_W'(1) : '0;
    end else if (pick[SM_RC0+:NRC] != '0) begin
      msg.mtype = PKT_RUNCTL;
      for (int unsigned r = 0; r < NRC; r++) begin
        if (pick[SM_RC0+r]) begin
          msg.payload[7:0] = {((r & 1) == 0) ? RC_EVT_HALTED : RC_EVT_RESUMED, 4'(r >> 1)};
        end
      end
    end
  end

  assign msg.valid = q_out_valid;
  assign msg.ts    = q_out.ts;

  assign flush.done = accept && pick[SM_FLUSH];
  assign idle_o     = !q_out_valid && !flush_pend_q && !drop_q;

  logic unused_count;
  assign unused_count = ^q_count;

endmodule
