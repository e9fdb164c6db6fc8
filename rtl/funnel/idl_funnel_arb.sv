// idl_funnel_arb: input side of the funnel: two-level weighted round robin (idl_funnel_drr
//   for each group and across the groups) and the multiplexer that takes up to two words a
//   cycle from the FIFOs into the formatter's skid buffer, in grant order.
// Slots: slot 0 carries the next word of the open packet, or the first word of a packet
//   granted in this cycle. Behind a partial last word the next packet is granted in the same
//   cycle: another input's first word goes into slot 1 (a second FIFO read); when the open
//   input wins, the grant is held for it (hold_q) and its next packet takes the next grant,
//   in slot 0, with the refills that pick needed, unless an input in flush wins there or it
//   offers no word then (a fresh arbitration decides). One packet is granted per cycle; a
//   marker only into slot 0; a grant is held to the packet's eop.
// Arbitration: an input requests when it offers a word and is enabled or in flush. An input
//   in flush wins over the others (lowest index first); while hold_i (a power flush waits
//   for its words) only inputs in flush request. Otherwise the group level picks a
//   group and that group's level an input; behind a partial last word neither level lets
//   the last winner keep priority, so the next packet pairs with it when another input is
//   eligible. Every word taken costs one word of the input's and of its group's credit.
// Latency: a word taken in cycle t is in the skid buffer, bytes above nbytes cleared, in t+1.
// Handshakes: in valid/ready per input (first word fall through), at most two readies;
//   in_ready_o depends combinationally on in_valid_i; out valid/ready towards the skid
//   buffer, whose ready is a register.
module idl_funnel_arb #(
  parameter  int unsigned NUM_CORES   = 4,                           // instruction inputs
  parameter  int unsigned NUM_TAPS    = 4,                           // bus inputs next
  parameter  int unsigned W           = 64,                          // word width
  localparam int unsigned NUM_SOURCES = NUM_CORES + NUM_TAPS + 1,
  localparam int unsigned SRC_W       = $clog2(NUM_SOURCES),
  localparam int unsigned NB_W        = $clog2(W / 8) + 1
) (
  // clock and reset (trace domain)
  input  logic                                clk_i,          // trace clock
  input  logic                                rst_ni,         // synchronous reset
  // configuration
  input  logic                                en_i,           // FUN_CTRL.EN
  input  logic [NUM_SOURCES-1:0]              src_en_i,       // FUN_SRC_EN
  input  logic [NUM_SOURCES-1:0][7:0]         weight_i,       // input weights
  input  logic [2:0][7:0]                     gweight_i,      // group weights
  input  logic [NUM_SOURCES-1:0]              flush_busy_i,   // input in flush: priority
  input  logic                                hold_i,         // only inputs in flush start
  // inputs (FIFO read sides)
  input  logic [NUM_SOURCES-1:0]              in_valid_i,     // word available
  output logic [NUM_SOURCES-1:0]              in_ready_o,     // word taken
  input  logic [NUM_SOURCES-1:0][W-1:0]       in_data_i,      // packet bytes
  input  logic [NUM_SOURCES-1:0][NB_W-1:0]    in_nbytes_i,    // valid bytes
  input  logic [NUM_SOURCES-1:0]              in_eop_i,       // last word of a packet
  input  logic [NUM_SOURCES-1:0]              in_marker_i,    // flush marker
  // word pair to the formatter (through a skid buffer)
  output logic                                out_valid_o,    // pair offered
  input  logic                                out_ready_i,    // skid buffer has room
  output logic [W-1:0]                        out_data0_o,    // slot 0 bytes
  output logic [NB_W-1:0]                     out_nbytes0_o,
  output logic                                out_marker0_o,  // slot 0 is a flush marker
  output logic                                out_sop0_o,     // slot 0 starts a packet
  output logic [SRC_W-1:0]                    out_src0_o,     // slot 0 input number
  output logic                                out_valid1_o,   // slot 1 used: a packet start
  output logic [W-1:0]                        out_data1_o,
  output logic [NB_W-1:0]                     out_nbytes1_o,
  output logic [SRC_W-1:0]                    out_src1_o,
  // status
  output logic                                locked_o        // inside a packet
);

  localparam int unsigned WB = W / 8;
  localparam int unsigned NUM_GROUPS = 3;
  localparam int unsigned GRP_INST = 0;
  localparam int unsigned GRP_BUS = 1;
  localparam int unsigned GRP_SYS = 2;
  localparam int unsigned BUS_BASE = NUM_CORES;
  localparam int unsigned SYS_BASE = NUM_CORES + NUM_TAPS;
  // First input and number of inputs of each group
  localparam int unsigned GRP_BASE[NUM_GROUPS] = '{0, BUS_BASE, SYS_BASE};
  localparam int unsigned GRP_SIZE[NUM_GROUPS] = '{NUM_CORES, NUM_TAPS, 1};

  if (NUM_CORES < 1 || NUM_CORES > 4 || NUM_TAPS < 1 || NUM_TAPS > 4) begin : g_param_check
    $error("idl_funnel_arb: NUM_CORES and NUM_TAPS must be 1 to 4");
  end
  if (W != 32 && W != 64) begin : g_param_check_w
    $error("idl_funnel_arb: W must be 32 or 64");
  end

  // Group of input k.
  function automatic int unsigned grp_of(input int unsigned k);
    if (k < NUM_CORES) return GRP_INST;
    if (k < NUM_CORES + NUM_TAPS) return GRP_BUS;
    return GRP_SYS;
  endfunction

  // Index of a one-hot vector.
  function automatic logic [SRC_W-1:0] src_index(input logic [NUM_SOURCES-1:0] onehot);
    logic [SRC_W-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < NUM_SOURCES; i++) begin
      if (onehot[i]) idx = idx | SRC_W'(i);
    end
    return idx;
  endfunction

  // Word with the bytes above nbytes cleared.
  function automatic logic [W-1:0] mask_bytes(input logic [W-1:0] data,
                                              input logic [NB_W-1:0] nbytes);
    logic [W-1:0] m;
    for (int unsigned b = 0; b < WB; b++) begin
      m[8*b+:8] = (NB_W'(b) < nbytes) ? data[8*b+:8] : 8'h00;
    end
    return m;
  endfunction

  // Grant state
  logic                             locked_q;    // a packet of cur_q is open
  logic                             locked_d;
  logic [SRC_W-1:0]                 cur_q;       // input of the open (or last) packet
  logic [SRC_W-1:0]                 cur_d;
  logic                             hold_q;      // cur_q won its own slot-1 pick: its next
  logic                             hold_d;      //   packet takes the next grant
  // Arbitration
  logic [NUM_SOURCES-1:0]           start_ok;    // enabled or in flush
  logic [NUM_SOURCES-1:0]           may_req;     // not held off by a power flush
  logic [NUM_SOURCES-1:0]           is_cur;      // input of the open packet
  logic [NUM_SOURCES-1:0]           bl;          // requests a grant
  logic [NUM_GROUPS-1:0]            greq;
  logic [NUM_GROUPS-1:0]            gpick;       // group pick, one-hot
  logic [NUM_SOURCES-1:0]           mpick;       // pick of each group's level
  logic [NUM_SOURCES-1:0]           drr_win;     // two-level pick, one-hot
  logic [NUM_SOURCES-1:0]           flush_cand;
  logic [NUM_SOURCES-1:0]           flush_win;   // lowest input in flush, one-hot
  logic                             use_flush;
  logic [NUM_SOURCES-1:0]           cur_onehot;  // cur_q as a one-hot vector
  logic                             hold_ok;     // the held grant's input offers its word
  logic [NUM_SOURCES-1:0]           win;         // winner, one-hot
  logic                             win_valid;
  logic                             win_other;   // winner is not the open packet's input
  logic [SRC_W-1:0]                 win_src;
  logic [NUM_GROUPS-1:0]            win_grp;     // winner's group, one-hot
  logic [W-1:0]                     win_data;
  logic [W-1:0]                     win_data_m;  // win_data with the bytes past win_nbytes 0
  logic [NB_W-1:0]                  win_nbytes;
  logic                             win_eop;
  logic                             win_marker;
  // Slots
  logic                             cont;        // slot 0 continues the open packet
  logic                             slot1_ok;    // slot 0 is a partial last word
  logic                             use0;        // slot 0 carries a new grant
  logic                             use1;        // slot 1 carries a new grant
  logic                             use_same;    // the open input wins its own slot-1 pick
  logic                             hold_use;    // the grant is the held one
  logic                             grant;
  logic                             push;
  logic [NUM_SOURCES-1:0]           take0;       // slot 0 takes the open packet's word
  logic [NUM_SOURCES-1:0][1:0]      take;        // words taken per input, 0 or 1
  logic [NUM_GROUPS-1:0]            cur_grp;     // open packet's group, one-hot
  logic [NUM_GROUPS-1:0][1:0]       gcharge;     // words taken per group

  // ---------------------------------------------------------------------------------------
  // Requests. Inside a packet the open input's word is the packet's, so the input requests
  // its next packet unseen: if it wins that grant, the packet starts in the next cycle.
  // ---------------------------------------------------------------------------------------
  // While a power flush holds the intake, inputs not in flush do not request: the flushed
  // input's words, which arrive later, then never wait behind another input's packet.
  always_comb begin
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      start_ok[k]   = (en_i & src_en_i[k]) | flush_busy_i[k];
      may_req[k]    = ~hold_i | flush_busy_i[k];
      cur_onehot[k] = (cur_q == SRC_W'(k));
      is_cur[k]     = locked_q && cur_onehot[k];
      bl[k]         = (is_cur[k] | (in_valid_i[k] & start_ok[k])) & may_req[k];
    end
  end

  // A held grant is taken when its input offers a word and may start one; otherwise the next
  // grant is decided afresh.
  assign hold_ok = hold_q & ~locked_q & ((cur_onehot & in_valid_i & start_ok & may_req) != '0);

  // ---------------------------------------------------------------------------------------
  // Two-level arbitration
  // ---------------------------------------------------------------------------------------
  always_comb begin
    win_grp = '0;
    cur_grp = '0;
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      if (win[k]) win_grp[grp_of(k)] = 1'b1;
      if (cur_q == SRC_W'(k)) cur_grp[grp_of(k)] = 1'b1;
    end
  end

  idl_funnel_drr #(
    .N(NUM_GROUPS)
  ) u_drr_grp (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (greq),
    .weight_i   (gweight_i),
    .rotate_i   (locked_q),
    .pick_o     (gpick),
    .grant_i    (grant),
    .grant_sel_i(win_grp),
    .refill_i   (~use_flush),
    .hold_set_i (use_same),
    .hold_use_i (hold_use),
    .charge_i   (gcharge)
  );

  // One input level per group, over the group's slice of the inputs.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_grp
    assign greq[g] = |bl[GRP_BASE[g]+:GRP_SIZE[g]];

    idl_funnel_drr #(
      .N(GRP_SIZE[g])
    ) u_drr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (bl[GRP_BASE[g]+:GRP_SIZE[g]]),
      .weight_i   (weight_i[GRP_BASE[g]+:GRP_SIZE[g]]),
      .rotate_i   (locked_q),
      .pick_o     (mpick[GRP_BASE[g]+:GRP_SIZE[g]]),
      .grant_i    (grant & win_grp[g]),
      .grant_sel_i(win[GRP_BASE[g]+:GRP_SIZE[g]]),
      .refill_i   (~use_flush),
      .hold_set_i (use_same),
      .hold_use_i (hold_use),
      .charge_i   (take[GRP_BASE[g]+:GRP_SIZE[g]])
    );
  end

  always_comb begin
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      drr_win[k] = mpick[k] & gpick[grp_of(k)];
    end
    flush_cand = bl & flush_busy_i;
    flush_win  = flush_cand & ~(flush_cand - NUM_SOURCES'(1));  // lowest index
    use_flush  = (flush_cand != '0);
    if (use_flush) begin
      win = flush_win;
    end else if (hold_ok) begin
      win = cur_onehot;
    end else begin
      win = drr_win;
    end
    win_valid  = (win != '0);
    win_other  = ((win & is_cur) == '0);
    win_src    = src_index(win);
  end

  // Winner's FIFO word (AND-OR multiplexer on the one-hot winner).
  always_comb begin
    win_data   = '0;
    win_nbytes = '0;
    win_eop    = 1'b0;
    win_marker = 1'b0;
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      if (win[k]) begin
        win_data   = win_data | in_data_i[k];
        win_nbytes = win_nbytes | in_nbytes_i[k];
        win_eop    = win_eop | in_eop_i[k];
        win_marker = win_marker | in_marker_i[k];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Slots. A pair is pushed only when the skid buffer has room (out_ready_i is a register).
  // ---------------------------------------------------------------------------------------
  assign cont     = locked_q & in_valid_i[cur_q];
  assign slot1_ok = cont & in_eop_i[cur_q] & (in_nbytes_i[cur_q] < NB_W'(WB));
  assign use0     = out_ready_i & ~locked_q & win_valid;
  assign use1     = out_ready_i & slot1_ok & win_valid & win_other & ~win_marker;
  assign use_same = out_ready_i & slot1_ok & win_valid & ~win_other;
  assign grant    = use0 | use1;
  assign push     = out_ready_i & (cont | use0);
  // A held grant updates the levels when it is taken (the new last winner), with the refills
  // its pick needed, recorded at the pick; a slot-1 pick of the open input updates nothing
  // but the record. A pick won by flush priority records no refills.
  assign hold_use = use0 & hold_ok & ~use_flush;

  always_comb begin
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      take0[k] = cont & out_ready_i & is_cur[k];
      take[k]  = 2'(take0[k]) + 2'(grant & win[k]);
    end
  end

  // Words taken per group: slot 0 of the open packet and the new grant's first word.
  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      gcharge[g] = 2'(cont && out_ready_i && cur_grp[g]) + 2'(grant && win_grp[g]);
    end
  end

  always_comb begin
    locked_d = locked_q;
    cur_d    = cur_q;
    hold_d   = hold_q;
    if (grant) begin
      locked_d = ~win_eop;
      cur_d    = win_src;
      hold_d   = 1'b0;
    end else if (use_same) begin
      locked_d = 1'b0;  // the open packet's last word leaves in slot 0 now
      hold_d   = 1'b1;
    end else if (push) begin
      locked_d = ~in_eop_i[cur_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      cur_q    <= '0;
      hold_q   <= 1'b0;
    end else begin
      locked_q <= locked_d;
      cur_q    <= cur_d;
      hold_q   <= hold_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // FIFO readies and the output pair
  // ---------------------------------------------------------------------------------------
  assign in_ready_o    = take0 | (win & {NUM_SOURCES{grant}});
  assign out_valid_o   = push;
  assign win_data_m    = mask_bytes(win_data, win_nbytes);
  assign out_data0_o   = locked_q ? mask_bytes(in_data_i[cur_q], in_nbytes_i[cur_q]) : win_data_m;
  assign out_nbytes0_o = locked_q ? in_nbytes_i[cur_q] : win_nbytes;
  assign out_marker0_o = ~locked_q & win_marker;
  assign out_sop0_o    = ~locked_q;
  assign out_src0_o    = locked_q ? cur_q : win_src;
  assign out_valid1_o  = use1;
  assign out_data1_o   = win_data_m;
  assign out_nbytes1_o = win_nbytes;
  assign out_src1_o    = win_src;
  assign locked_o      = locked_q;

endmodule
