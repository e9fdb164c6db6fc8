// idl_bte_buf: buffer writer and entry buffer of the bus trace encoder.
// Function: takes the entries of one tap cycle per clock from the group registers (control
//   entry, group A, group B; groups A and B are merged into one entry when together they fit
//   GRP_MAXB bytes; 0 to 3 entries) and writes them at consecutive positions of a buffer of
//   BUF_DEPTH flop entries when they all fit; otherwise drops the whole cycle and opens an
//   overflow. While an overflow is open every cycle is dropped and its records counted; once
//   ENT_MAX entries are free the writer asks idl_bte_front for a restart cycle (rst_req_o
//   until rst_ack_i), and writes that cycle with the drop count in its control entry, which
//   closes the overflow. A flush of a dropped cycle is held and rides on the restart cycle
//   (doc/bte.rst, Overflow).
// Latency: an entry written at an edge is at the head one cycle later when the buffer was
//   empty. One entry is read per cycle (pop_i).
// Handshakes: none on the write side (it never stalls); the read side offers the head entry
//   with head_v_o, and pop_i removes it in that cycle.
module idl_bte_buf
  import idl_pkg::*;
  import idl_bte_pkg::*;
(
  // clock and reset
  input  logic              clk_i,        // gated pipeline clock
  input  logic              rst_ni,       // synchronous reset
  // group registers of one tap cycle
  input  logic              g_act_i,      // a cycle is offered
  input  logic              g_ctrl_v_i,   // control entry
  input  bte_ctrl_t         g_ctrl_i,
  input  logic              g_a_v_i,      // group A
  input  logic              g_b_v_i,      // group B
  input  bte_grp_t          g_a_i,
  input  bte_grp_t          g_b_i,
  input  logic [NREC_W-1:0] g_nrec_i,     // records of the cycle
  input  logic [TS_W-1:0]   g_ts_i,       // its timestamp
  // restart request to the decode stage
  output logic              rst_req_o,    // a restart cycle is wanted
  input  logic              rst_ack_i,    // the decode stage took it
  // read side
  output logic              head_v_o,     // an entry is offered
  output bte_entry_t        head_o,       // the head entry
  input  logic              pop_i,        // the head entry is taken
  // status
  output logic              empty_o,      // no entry buffered
  output logic              ovf_open_o,   // an overflow is open
  output logic              ovf_start_o,  // pulse: an overflow opened
  output logic              ovf_msg_o,    // pulse: an OVERFLOW entry was written
  output logic              fl_merge_o,   // pulse: a held register flush absorbed another
  output logic [NREC_W-1:0] rec_num_o,    // records written this cycle
  output logic [NREC_W-1:0] drop_num_o    // records dropped this cycle
);

  localparam int unsigned PTR_W = $clog2(BUF_DEPTH);
  localparam logic [OVF_BYTES*8-1:0] OVF_MAX = '1;

  if ((1 << PTR_W) != BUF_DEPTH) begin : g_depth_chk
    $error("idl_bte_buf: BUF_DEPTH must be a power of two");
  end

  bte_entry_t [BUF_DEPTH-1:0] ent_q;     // entries (datapath)
  logic [PTR_W-1:0]           wptr_q;
  logic [PTR_W-1:0]           rptr_q;
  logic [BUF_CNT_W-1:0]       cnt_q;
  logic                       ovf_q;     // overflow open
  logic                       req_done_q;  // restart requested, not yet arrived
  logic [OVF_BYTES*8-1:0]     ovf_cnt_q;   // records dropped, saturating
  logic                       hold_fl_q;   // flush of a dropped cycle
  logic                       hold_if_q;
  logic                       hold_reg_q;

  // ---------------------------------------------------------------------------------------
  // Write decision
  // ---------------------------------------------------------------------------------------
  logic [BUF_CNT_W-1:0] free;
  logic [GLEN_W:0]      ab_len;    // bytes of groups A and B together
  logic                 merge;     // group B is appended to group A in one entry
  logic                 b_ent;     // group B is an entry of its own
  bte_grp_t             grp_ab;    // group A, with group B appended when merged
  logic [BUF_CNT_W-1:0] n_ent;     // entries of the offered cycle
  logic                 restart;   // the offered cycle is the restart cycle
  logic                 wr;        // the cycle is written
  logic                 drop;      // the cycle is dropped
  logic [BUF_CNT_W-1:0] n_wr;

  assign free = BUF_CNT_W'(BUF_DEPTH) - cnt_q;

  // The message builder appends one entry per cycle; a tap cycle whose records fit one group
  // costs it one cycle instead of two. Group B never comes without group A (the CYC record).
  assign ab_len = {1'b0, g_a_i.len} + {1'b0, g_b_i.len};
  assign merge  = g_a_v_i && g_b_v_i && (ab_len <= (GLEN_W + 1)'(GRP_MAXB));
  assign b_ent  = g_b_v_i && !merge;

  always_comb begin
    grp_ab = g_a_i;
    if (merge) begin
      grp_ab.len   = ab_len[GLEN_W-1:0];
      grp_ab.bytes = g_a_i.bytes | (g_b_i.bytes << (g_a_i.len * 8));
    end
  end

  assign n_ent = BUF_CNT_W'(g_ctrl_v_i) + BUF_CNT_W'(g_a_v_i) + BUF_CNT_W'(b_ent);
  assign restart = g_act_i && g_ctrl_v_i && g_ctrl_i.ovf;
  assign wr = g_act_i && (ovf_q ? restart : (n_ent <= free));
  assign drop = g_act_i && !wr;
  assign n_wr = wr ? n_ent : '0;

  // the control entry of a written cycle, with the count and a held flush
  bte_ctrl_t wctrl;

  always_comb begin
    wctrl = g_ctrl_i;
    if (restart) begin
      wctrl.flush     = g_ctrl_i.flush || hold_fl_q;
      wctrl.flush_if  = g_ctrl_i.flush_if || hold_if_q;
      wctrl.flush_reg = g_ctrl_i.flush_reg || hold_reg_q;
    end
  end

  // entries in write order: control, group A, group B
  bte_entry_t [ENT_MAX-1:0]          slot;
  logic [ENT_MAX-1:0]                slot_v;
  logic [ENT_MAX-1:0][PTR_W-1:0]     slot_pos;

  always_comb begin
    for (int unsigned k = 0; k < ENT_MAX; k++) begin
      slot[k].ctrl    = wctrl;
      slot[k].ovf_cnt = ovf_cnt_q;
      slot[k].ts      = g_ts_i;
    end
    slot[0].is_ctrl = 1'b1;
    slot[0].grp     = '0;
    slot[1].is_ctrl = 1'b0;
    slot[1].grp     = grp_ab;
    slot[2].is_ctrl = 1'b0;
    slot[2].grp     = g_b_i;
    slot_v          = {b_ent, g_a_v_i, g_ctrl_v_i};
    slot_pos[0]     = wptr_q;
    slot_pos[1]     = wptr_q + PTR_W'(g_ctrl_v_i);
    slot_pos[2]     = wptr_q + PTR_W'(g_ctrl_v_i) + PTR_W'(g_a_v_i);
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < BUF_DEPTH; e++) begin
      for (int unsigned k = 0; k < ENT_MAX; k++) begin
        if (wr && slot_v[k] && (slot_pos[k] == PTR_W'(e))) begin
          ent_q[e] <= slot[k];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Pointers, count, overflow state
  // ---------------------------------------------------------------------------------------
  logic [OVF_BYTES*8:0]   cnt_sum;  // with carry
  logic [OVF_BYTES*8-1:0] cnt_add;  // saturating

  assign cnt_sum = {1'b0, ovf_cnt_q} + (OVF_BYTES * 8 + 1)'(g_nrec_i);
  assign cnt_add = cnt_sum[OVF_BYTES*8] ? OVF_MAX : cnt_sum[OVF_BYTES*8-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wptr_q <= '0;
      rptr_q <= '0;
      cnt_q  <= '0;
    end else begin
      wptr_q <= wptr_q + PTR_W'(n_wr);
      rptr_q <= rptr_q + PTR_W'(pop_i);
      cnt_q  <= cnt_q + n_wr - BUF_CNT_W'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ovf_q      <= 1'b0;
      req_done_q <= 1'b0;
      ovf_cnt_q  <= '0;
      hold_fl_q  <= 1'b0;
      hold_if_q  <= 1'b0;
      hold_reg_q <= 1'b0;
    end else begin
      if (rst_ack_i) begin
        req_done_q <= 1'b1;
      end
      if (drop) begin
        ovf_q     <= 1'b1;
        ovf_cnt_q <= ovf_q ? cnt_add : (OVF_BYTES * 8)'(g_nrec_i);
        if (g_ctrl_v_i && g_ctrl_i.flush) begin
          hold_fl_q  <= 1'b1;
          hold_if_q  <= hold_if_q || g_ctrl_i.flush_if;
          hold_reg_q <= hold_reg_q || g_ctrl_i.flush_reg;
        end
      end else if (restart) begin
        ovf_q      <= 1'b0;
        req_done_q <= 1'b0;
        ovf_cnt_q  <= '0;
        hold_fl_q  <= 1'b0;
        hold_if_q  <= 1'b0;
        hold_reg_q <= 1'b0;
      end
    end
  end

  assign rst_req_o = ovf_q && !req_done_q && (free >= BUF_CNT_W'(ENT_MAX));

  // ---------------------------------------------------------------------------------------
  // Read side and status
  // ---------------------------------------------------------------------------------------
  assign head_v_o    = (cnt_q != '0);
  assign head_o      = ent_q[rptr_q];
  assign empty_o     = (cnt_q == '0);
  assign ovf_open_o  = ovf_q;
  assign ovf_start_o = drop && !ovf_q;
  assign ovf_msg_o   = restart;
  assign fl_merge_o  = hold_reg_q && g_ctrl_v_i && g_ctrl_i.flush_reg && (drop || restart);
  assign rec_num_o   = wr ? g_nrec_i : '0;
  assign drop_num_o  = drop ? g_nrec_i : '0;

endmodule
