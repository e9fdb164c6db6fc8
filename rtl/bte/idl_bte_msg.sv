// idl_bte_msg: message builder of the bus trace encoder.
// Function: takes one buffer entry per cycle. A group is appended to the open PKT_BUS message
//   when it fits in MSG_BYTES, else the open message moves to the message queue and the
//   group opens the next one. A control entry is worked off one step per cycle: close the
//   open message, PKT_OVERFLOW, PKT_SYNC, a marker-only message, PKT_MODE (each when it
//   applies), with the flush flag on the step doc/stream.rst (Flush) names; the entry is
//   popped with its last step. An open message closes after idle_close_i cycles
//   without an append (doc/bte.rst, Message builder).
// Latency: a group at the head is in the open message after one edge; a closed message is on
//   msg after one edge when the message queue was empty. Throughput: one entry and one
//   message per cycle. The message queue has two registers (head on msg, and one behind it);
//   the builder loads it while it holds at most one message, judged from its registered
//   count, so msg.ready selects only the queue's own register inputs and drives no decision
//   of the builder.
// Handshakes: msg is valid/ready (idl_msg_if.src); head_v_i / pop_o is the buffer read side;
//   fl_if_done_o and fl_reg_done_o pulse in the cycle after a flush-flagged message of that
//   kind was accepted.
module idl_bte_msg
  import idl_pkg::*;
  import idl_bte_pkg::*;
(
  // clock and reset
  input  logic               clk_i,          // gated pipeline clock
  input  logic               rst_ni,         // synchronous reset
  // buffer read side
  input  logic               head_v_i,       // an entry is offered
  input  bte_entry_t         head_i,         // the head entry
  output logic               pop_o,          // it is taken
  // configuration
  input  logic [CFG16_W-1:0] idle_close_i,   // BTE_IDLE_CLOSE
  // messages
  idl_msg_if.src             msg,            // to the packetizer
  // flush completion
  output logic               fl_if_done_o,   // pulse: interface flush message accepted
  output logic               fl_reg_done_o,  // pulse: register flush message accepted
  // status
  output logic               busy_o          // a message is open or offered, or a step runs
);

  localparam int unsigned MB = MSG_BYTES * 8;

  // Control steps of one control entry, in stream order
  localparam int unsigned ST_CLOSE = 0;
  localparam int unsigned ST_OVF = 1;
  localparam int unsigned ST_SYNC = 2;
  localparam int unsigned ST_MARK = 3;
  localparam int unsigned ST_MODE = 4;
  localparam int unsigned NUM_ST = 5;

  // open message (control: open_q, used_q; datapath: buf_q, ts_q)
  logic                 open_q;
  logic [MSG_LEN_W-1:0] used_q;
  logic [MB-1:0]        buf_q;
  logic [TS_W-1:0]      ts_q;
  logic [CFG16_W-1:0]   idle_q;       // cycles since the last append
  // control entry progress
  logic [NUM_ST-1:0]    st_done_q;    // steps done for the head control entry
  logic                 closed_q;     // the head control entry closed a message
  // message queue: head register (drives msg) and tail register
  logic                 fl_if_done_q;
  logic                 fl_reg_done_q;

  // ---------------------------------------------------------------------------------------
  // Decision of the cycle
  // ---------------------------------------------------------------------------------------
  bte_ctrl_t             hc;           // control of the head entry
  logic                  h_grp;        // head is a group
  logic                  h_ctl;        // head is a control entry
  logic [MSG_LEN_W:0]    fit_sum;
  logic                  fits;
  logic [NUM_ST-1:0]     st_need;      // steps the head control entry still needs
  logic [NUM_ST-1:0]     st_now;       // the step done in this cycle (one-hot or 0)
  logic                  out_free;     // the message queue can take a message
  logic                  q_full;       // both message registers hold a message
  logic                  idle_close;

  assign hc = head_i.ctrl;
  assign h_grp = head_v_i && !head_i.is_ctrl;
  assign h_ctl = head_v_i && head_i.is_ctrl;
  assign out_free = !q_full;
  assign fit_sum = {1'b0, used_q} + (MSG_LEN_W + 1)'(head_i.grp.len);
  assign fits = (fit_sum <= (MSG_LEN_W + 1)'(MSG_BYTES));

  always_comb begin
    st_need           = '0;
    st_need[ST_CLOSE] = open_q;
    st_need[ST_OVF]   = hc.ovf;
    st_need[ST_SYNC]  = hc.sync;
    st_need[ST_MARK]  = hc.flush && !hc.ovf && !hc.sync && !closed_q && !open_q;
    st_need[ST_MODE]  = hc.mmark;
    st_need           = st_need & ~st_done_q;
    // the first step still needed, when the message register is free
    st_now = '0;
    for (int i = NUM_ST - 1; i >= 0; i--) begin
      if (st_need[i]) begin
        st_now = NUM_ST'(1) << i;
      end
    end
    if (!h_ctl || !out_free) begin
      st_now = '0;
    end
  end

  logic ctl_last;    // the head control entry has no step left after this cycle's
  logic grp_open;    // the head group opens a message (none open)
  logic grp_append;  // the head group is appended
  logic grp_roll;    // the open message closes and the head group opens the next

  assign grp_open   = h_grp && !open_q;
  assign grp_append = h_grp && open_q && fits;
  assign grp_roll   = h_grp && open_q && !fits && out_free;
  assign idle_close = !head_v_i && open_q && out_free && (idle_q >= idle_close_i);
  assign ctl_last   = h_ctl && ((st_need & ~st_now) == '0);
  assign pop_o      = grp_open || grp_append || grp_roll || ctl_last;

  // ---------------------------------------------------------------------------------------
  // Open message
  // ---------------------------------------------------------------------------------------
  logic [MB-1:0] grp_shift;  // the head group placed at the open message's byte count

  assign grp_shift = MB'(head_i.grp.bytes) << (used_q * 8);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      used_q <= '0;
      idle_q <= '0;
    end else begin
      if (grp_open || grp_roll) begin
        open_q <= 1'b1;
        used_q <= MSG_LEN_W'(head_i.grp.len);
      end else if (grp_append) begin
        used_q <= fit_sum[MSG_LEN_W-1:0];
      end else if (st_now[ST_CLOSE] || idle_close) begin
        open_q <= 1'b0;
        used_q <= '0;
      end
      if (grp_open || grp_roll || grp_append || !open_q) begin
        idle_q <= '0;
      end else if (idle_q != '1) begin
        idle_q <= idle_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grp_open || grp_roll) begin
      buf_q <= MB'(head_i.grp.bytes);
      ts_q  <= head_i.ts;
    end else if (grp_append) begin
      buf_q <= buf_q | grp_shift;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Control entry progress
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      st_done_q <= '0;
      closed_q  <= 1'b0;
    end else if (ctl_last) begin
      st_done_q <= '0;
      closed_q  <= 1'b0;
    end else begin
      st_done_q <= st_done_q | st_now;
      if (st_now[ST_CLOSE]) begin
        closed_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Message to load
  // ---------------------------------------------------------------------------------------
  logic                 load;
  pkt_type_e            ld_type;
  logic [MSG_LEN_W-1:0] ld_len;
  logic [MB-1:0]        ld_pl;
  logic [TS_W-1:0]      ld_ts;
  logic                 ld_fl;     // the loaded message ends a flush
  logic                 ld_flif;   // ... of an interface flush
  logic                 ld_flreg;  // ... of a register flush
  logic                 fl_close;  // flush flag on the closed message
  logic                 fl_ovf;    // ... on PKT_OVERFLOW

  assign fl_close = hc.flush && !hc.ovf && !hc.sync;
  assign fl_ovf   = hc.flush && !hc.sync;
  assign load     = grp_roll || idle_close || (st_now != '0);
  assign ld_flif  = ld_fl && hc.flush_if && h_ctl;
  assign ld_flreg = ld_fl && hc.flush_reg && h_ctl;

  always_comb begin
    ld_type = PKT_BUS;
    ld_len  = used_q;
    ld_pl   = buf_q;
    ld_ts   = ts_q;
    ld_fl   = 1'b0;
    if (st_now[ST_CLOSE]) begin
      ld_fl = fl_close;
    end else if (st_now[ST_OVF]) begin
      ld_type = PKT_OVERFLOW;
      ld_len  = MSG_LEN_W'(OVF_BYTES);
      ld_pl   = MB'(head_i.ovf_cnt);
      ld_ts   = head_i.ts;
      ld_fl   = fl_ovf;
    end else if (st_now[ST_SYNC]) begin
      ld_type = PKT_SYNC;
      ld_len  = MSG_LEN_W'(1);
      ld_pl   = MB'({4'b0000, hc.sync_f, hc.sync_mode});
      ld_ts   = head_i.ts;
      ld_fl   = hc.flush;
    end else if (st_now[ST_MARK]) begin
      ld_len  = '0;
      ld_pl   = '0;
      ld_ts   = head_i.ts;
      ld_fl   = 1'b1;
    end else if (st_now[ST_MODE]) begin
      ld_type = PKT_MODE;
      ld_len  = MSG_LEN_W'(1);
      ld_pl   = MB'({hc.forced, 4'b0000, hc.mmode});
      ld_ts   = head_i.ts;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Message queue (two registers)
  // ---------------------------------------------------------------------------------------
  // A loaded message goes into the head register when that is empty or handed over in this
  // cycle with the tail empty; otherwise into the tail register. The head register takes
  // the tail's message when the head is handed over. The load decision uses only q_full
  // (registered), so msg.ready reaches the register enables and the head's input select only.
  typedef struct packed {
    pkt_type_e            mtype;
    logic [MSG_LEN_W-1:0] len;
    logic [MB-1:0]        pl;
    logic [TS_W-1:0]      ts;
  } msg_reg_t;

  msg_reg_t ld_msg;
  msg_reg_t hd_q;      // head message (datapath)
  msg_reg_t tl_q;      // tail message (datapath)
  logic     hd_v_q;    // head holds a message
  logic     hd_fl_q;   // its flush flags
  logic     hd_flif_q;
  logic     hd_flreg_q;
  logic     tl_v_q;    // tail holds a message
  logic     tl_fl_q;
  logic     tl_flif_q;
  logic     tl_flreg_q;
  logic     hd_take;   // the head is handed over in this cycle
  logic     ld_hd;     // the loaded message goes into the head register
  logic     ld_tl;     // ... into the tail register
  logic     mv_tl;     // the tail's message moves into the head register

  assign ld_msg  = '{mtype: ld_type, len: ld_len, pl: ld_pl, ts: ld_ts};
  assign q_full  = hd_v_q && tl_v_q;
  assign hd_take = hd_v_q && msg.ready;
  assign mv_tl   = hd_take && tl_v_q;
  assign ld_hd   = load && (!hd_v_q || (hd_take && !tl_v_q));
  assign ld_tl   = load && !ld_hd;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hd_v_q        <= 1'b0;
      hd_fl_q       <= 1'b0;
      hd_flif_q     <= 1'b0;
      hd_flreg_q    <= 1'b0;
      tl_v_q        <= 1'b0;
      tl_fl_q       <= 1'b0;
      tl_flif_q     <= 1'b0;
      tl_flreg_q    <= 1'b0;
      fl_if_done_q  <= 1'b0;
      fl_reg_done_q <= 1'b0;
    end else begin
      fl_if_done_q  <= hd_take && hd_fl_q && hd_flif_q;
      fl_reg_done_q <= hd_take && hd_fl_q && hd_flreg_q;
      if (ld_hd) begin
        hd_v_q     <= 1'b1;
        hd_fl_q    <= ld_fl;
        hd_flif_q  <= ld_flif;
        hd_flreg_q <= ld_flreg;
      end else if (mv_tl) begin
        hd_fl_q    <= tl_fl_q;
        hd_flif_q  <= tl_flif_q;
        hd_flreg_q <= tl_flreg_q;
      end else if (hd_take) begin
        hd_v_q <= 1'b0;
      end
      if (ld_tl) begin
        tl_v_q     <= 1'b1;
        tl_fl_q    <= ld_fl;
        tl_flif_q  <= ld_flif;
        tl_flreg_q <= ld_flreg;
      end else if (mv_tl) begin
        tl_v_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ld_hd) begin
      hd_q <= ld_msg;
    end else if (mv_tl) begin
      hd_q <= tl_q;
    end
    if (ld_tl) begin
      tl_q <= ld_msg;
    end
  end

  assign msg.valid     = hd_v_q;
  assign msg.mtype     = hd_q.mtype;
  assign msg.nbytes    = hd_q.len;
  assign msg.payload   = hd_q.pl;
  assign msg.ts        = hd_q.ts;
  assign msg.flush     = hd_fl_q;
  assign fl_if_done_o  = fl_if_done_q;
  assign fl_reg_done_o = fl_reg_done_q;
  assign busy_o        = open_q || hd_v_q || tl_v_q || (st_done_q != '0) || fl_if_done_q ||
                         fl_reg_done_q;

endmodule
