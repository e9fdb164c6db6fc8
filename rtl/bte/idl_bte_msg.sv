// idl_bte_msg: message builder of the bus trace encoder.
// Function: takes one buffer entry per cycle. A group is appended to the open PKT_BUS message
//   when it fits in MSG_BYTES, else the open message moves to the message register and the
//   group opens the next one. A control entry is worked off one step per cycle: close the
//   open message, PKT_OVERFLOW, PKT_SYNC, a marker-only message, PKT_MODE (each when it
//   applies), with the flush flag on the step doc/stream.rst (Flush) names; the entry is
//   popped in the cycle after its last step. An open message closes after idle_close_i cycles
//   without an append (doc/bte.rst, Message builder).
// Latency: a group at the head is in the open message after one edge; a closed message is on
//   msg after one edge. The message register is loaded only while empty, so msg.ready drives
//   no pipeline enable.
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
  // message register
  logic                 out_v_q;
  pkt_type_e            out_type_q;
  logic [MSG_LEN_W-1:0] out_len_q;
  logic [MB-1:0]        out_pl_q;
  logic [TS_W-1:0]      out_ts_q;
  logic                 out_fl_q;
  logic                 out_flif_q;
  logic                 out_flreg_q;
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
  logic                  out_free;
  logic                  idle_close;

  assign hc = head_i.ctrl;
  assign h_grp = head_v_i && !head_i.is_ctrl;
  assign h_ctl = head_v_i && head_i.is_ctrl;
  assign out_free = !out_v_q;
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

  logic grp_open;    // the head group opens a message (none open)
  logic grp_append;  // the head group is appended
  logic grp_roll;    // the open message closes and the head group opens the next

  assign grp_open   = h_grp && !open_q;
  assign grp_append = h_grp && open_q && fits;
  assign grp_roll   = h_grp && open_q && !fits && out_free;
  assign idle_close = !head_v_i && open_q && out_free && (idle_q >= idle_close_i);
  assign pop_o      = grp_open || grp_append || grp_roll || (h_ctl && (st_need == '0));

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
    end else if (h_ctl && (st_need == '0)) begin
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
  // Message register
  // ---------------------------------------------------------------------------------------
  logic                 load;
  pkt_type_e            ld_type;
  logic [MSG_LEN_W-1:0] ld_len;
  logic [MB-1:0]        ld_pl;
  logic [TS_W-1:0]      ld_ts;
  logic                 ld_fl;     // the loaded message ends a flush
  logic                 fl_close;  // flush flag on the closed message
  logic                 fl_ovf;    // ... on PKT_OVERFLOW

  assign fl_close = hc.flush && !hc.ovf && !hc.sync;
  assign fl_ovf   = hc.flush && !hc.sync;
  assign load     = grp_roll || idle_close || (st_now != '0);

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
      ld_pl   = MB'({5'b00000, hc.sync_mode});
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

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_v_q       <= 1'b0;
      out_fl_q      <= 1'b0;
      out_flif_q    <= 1'b0;
      out_flreg_q   <= 1'b0;
      fl_if_done_q  <= 1'b0;
      fl_reg_done_q <= 1'b0;
    end else begin
      fl_if_done_q  <= msg.valid && msg.ready && out_fl_q && out_flif_q;
      fl_reg_done_q <= msg.valid && msg.ready && out_fl_q && out_flreg_q;
      if (load) begin
        out_v_q     <= 1'b1;
        out_fl_q    <= ld_fl;
        out_flif_q  <= ld_fl && hc.flush_if && h_ctl;
        out_flreg_q <= ld_fl && hc.flush_reg && h_ctl;
      end else if (msg.ready) begin
        out_v_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_type_q <= ld_type;
      out_len_q  <= ld_len;
      out_pl_q   <= ld_pl;
      out_ts_q   <= ld_ts;
    end
  end

  assign msg.valid     = out_v_q;
  assign msg.mtype     = out_type_q;
  assign msg.nbytes    = out_len_q;
  assign msg.payload   = out_pl_q;
  assign msg.ts        = out_ts_q;
  assign msg.flush     = out_fl_q;
  assign fl_if_done_o  = fl_if_done_q;
  assign fl_reg_done_o = fl_reg_done_q;
  assign busy_o        = open_q || out_v_q || (st_done_q != '0) || fl_if_done_q ||
                         fl_reg_done_q;

endmodule
