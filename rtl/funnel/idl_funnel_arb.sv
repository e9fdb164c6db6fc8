// idl_funnel_arb: two-level weighted round-robin arbiter and input multiplexer of the
//   funnel. Grants one input at a packet boundary and holds the grant to the packet's eop.
// Arbitration (deficit round robin on words, at both levels): every input and every group
//   (instruction, bus, system) has a signed credit. Each word taken costs one credit of the
//   input and of its group, so a packet may overdraw; the overdraft is carried. The input
//   granted last keeps priority while its credit is positive, else the next requesting
//   input in cyclic order wins. When every requesting member of a level has no credit, all
//   members are refilled (credit := min(credit, 0) + weight) in the same cycle and the
//   refilled credits decide; inputs without a word are simply not candidates. An input or
//   group of weight 0 is served only when no member of nonzero weight requests.
//   An input in flush (flush_busy_i) wins over all others until its marker passes.
// Latency: combinational from in_valid_i to in_ready_o and the output word; the output
//   feeds a skid buffer whose registered ready is out_ready_i.
// Handshakes: in valid/ready per input (FIFO read sides, first word fall through);
//   out valid/ready. in_ready_o is one-hot or zero.
module idl_funnel_arb #(
  parameter int unsigned NUM_CORES = 4,   // instruction inputs 0..NUM_CORES-1
  parameter int unsigned NUM_TAPS  = 4,   // bus inputs next
  parameter int unsigned W         = 64,  // word width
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
  // inputs (FIFO read sides)
  input  logic [NUM_SOURCES-1:0]              in_valid_i,     // word available
  output logic [NUM_SOURCES-1:0]              in_ready_o,     // word taken (one-hot)
  input  logic [NUM_SOURCES-1:0][W-1:0]       in_data_i,      // packet bytes
  input  logic [NUM_SOURCES-1:0][NB_W-1:0]    in_nbytes_i,    // valid bytes
  input  logic [NUM_SOURCES-1:0]              in_eop_i,       // last word of a packet
  input  logic [NUM_SOURCES-1:0]              in_marker_i,    // flush marker
  // selected word to the formatter (through a skid buffer)
  output logic                                out_valid_o,    // word selected
  input  logic                                out_ready_i,    // skid buffer has room
  output logic [W-1:0]                        out_data_o,
  output logic [NB_W-1:0]                     out_nbytes_o,
  output logic                                out_marker_o,
  output logic                                out_sop_o,      // first word of a packet
  output logic [SRC_W-1:0]                    out_src_o,      // input number
  // status
  output logic                                locked_o        // inside a packet
);

  localparam int unsigned NUM_GROUPS = 3;
  localparam int unsigned GRP_W = 2;
  localparam int unsigned CNT_W = 10;  // signed credit: weight up to 255, overdraft
  localparam int unsigned GRP_INST = 0;
  localparam int unsigned GRP_BUS = 1;
  localparam int unsigned GRP_SYS = 2;

  typedef logic signed [CNT_W-1:0] credit_t;
  // Lowest credit: an input in flush is served past its credit, so the debt saturates here.
  localparam credit_t CNT_MIN = {1'b1, {(CNT_W - 1) {1'b0}}};

  if (NUM_CORES < 1 || NUM_CORES > 4 || NUM_TAPS < 1 || NUM_TAPS > 4) begin : g_param_check
    $error("idl_funnel_arb: NUM_CORES and NUM_TAPS must be 1 to 4");
  end

  // Group of input k.
  function automatic logic [GRP_W-1:0] grp_of(input int unsigned k);
    if (k < NUM_CORES) return GRP_W'(GRP_INST);
    if (k < NUM_CORES + NUM_TAPS) return GRP_W'(GRP_BUS);
    return GRP_W'(GRP_SYS);
  endfunction

  // First set bit of req at or after start, in cyclic order (one-hot, or zero).
  function automatic logic [NUM_SOURCES-1:0] pick_src(input logic [NUM_SOURCES-1:0] req,
                                                      input logic [SRC_W-1:0] start);
    logic [NUM_SOURCES-1:0] sel;
    logic                   found;
    int unsigned            idx;
    sel   = '0;
    found = 1'b0;
    for (int unsigned i = 0; i < NUM_SOURCES; i++) begin
      idx = 32'(start) + i;
      if (idx >= NUM_SOURCES) idx = idx - NUM_SOURCES;
      if (!found && req[idx]) begin
        sel[idx] = 1'b1;
        found    = 1'b1;
      end
    end
    return sel;
  endfunction

  function automatic logic [NUM_GROUPS-1:0] pick_grp(input logic [NUM_GROUPS-1:0] req,
                                                     input logic [GRP_W-1:0] start);
    logic [NUM_GROUPS-1:0] sel;
    logic                  found;
    int unsigned           idx;
    sel   = '0;
    found = 1'b0;
    for (int unsigned i = 0; i < NUM_GROUPS; i++) begin
      idx = 32'(start) + i;
      if (idx >= NUM_GROUPS) idx = idx - NUM_GROUPS;
      if (!found && req[idx]) begin
        sel[idx] = 1'b1;
        found    = 1'b1;
      end
    end
    return sel;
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

  function automatic logic [GRP_W-1:0] grp_index(input logic [NUM_GROUPS-1:0] onehot);
    logic [GRP_W-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < NUM_GROUPS; i++) begin
      if (onehot[i]) idx = idx | GRP_W'(i);
    end
    return idx;
  endfunction

  // Credit after a refill.
  function automatic credit_t refill(input credit_t cnt, input logic [7:0] weight);
    credit_t base;
    base = (cnt > 0) ? credit_t'(0) : cnt;
    return base + credit_t'({1'b0, weight});
  endfunction

  // State
  logic                              locked_q;      // grant held inside a packet
  logic                              locked_d;
  logic [SRC_W-1:0]                  gnt_d;
  logic [NUM_GROUPS-1:0][SRC_W-1:0]  last_src_d;
  logic [GRP_W-1:0]                  last_grp_d;
  logic [SRC_W-1:0]                  gnt_q;         // input granted
  logic [NUM_GROUPS-1:0][SRC_W-1:0]  last_src_q;    // last input granted per group
  logic [GRP_W-1:0]                  last_grp_q;    // last group granted
  credit_t [NUM_SOURCES-1:0]         cnt_q;         // input credits
  credit_t [NUM_SOURCES-1:0]         cnt_d;
  credit_t [NUM_GROUPS-1:0]          gcnt_q;        // group credits
  credit_t [NUM_GROUPS-1:0]          gcnt_d;

  // Arbitration terms
  logic [NUM_GROUPS-1:0][NUM_SOURCES-1:0] member;   // inputs of each group
  logic [NUM_SOURCES-1:0]            req;           // input may be granted
  logic [NUM_SOURCES-1:0]            wnz;           // nonzero weight
  logic [NUM_SOURCES-1:0]            cpos;          // positive credit
  logic [NUM_SOURCES-1:0]            rpos;          // positive credit after a refill
  logic [NUM_GROUPS-1:0]             src_refill;    // refill the inputs of group g
  logic [NUM_GROUPS-1:0][NUM_SOURCES-1:0] elig;     // candidates per group
  logic [NUM_GROUPS-1:0]             greq;          // group has a candidate
  logic [NUM_GROUPS-1:0]             gwnz;
  logic [NUM_GROUPS-1:0]             gcpos;
  logic [NUM_GROUPS-1:0]             grpos;
  logic                              grp_refill;    // refill the groups
  logic [NUM_GROUPS-1:0]             gelig;
  logic [NUM_GROUPS-1:0]             grp_sel;       // winning group, one-hot
  logic [GRP_W-1:0]                  grp_win;
  logic [NUM_SOURCES-1:0]            src_sel;       // winning input, one-hot
  logic [NUM_SOURCES-1:0]            flush_req;
  logic [NUM_SOURCES-1:0]            flush_sel;
  logic                              arb_cycle;     // a new packet may be granted
  logic                              win_valid;
  logic [SRC_W-1:0]                  win_src;
  logic [SRC_W-1:0]                  cur_src;       // input selected this cycle
  logic                              pop;           // word taken from cur_src

  always_comb begin
    member = '0;
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      member[grp_of(k)][k] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Input level: candidates inside each group
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      req[k]  = in_valid_i[k] & ((en_i & src_en_i[k]) | flush_busy_i[k]);
      wnz[k]  = (weight_i[k] != '0);
      cpos[k] = (cnt_q[k] > 0);
      rpos[k] = (refill(cnt_q[k], weight_i[k]) > 0);
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      logic [NUM_SOURCES-1:0] req_w;
      req_w         = req & wnz & member[g];
      src_refill[g] = (req_w != '0) && ((req_w & cpos) == '0);
      if (req_w == '0) begin
        elig[g] = req & member[g];
      end else if (src_refill[g]) begin
        elig[g] = req_w & rpos;
      end else begin
        elig[g] = req_w & cpos;
      end
      greq[g] = (elig[g] != '0);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Group level
  // ---------------------------------------------------------------------------------------
  always_comb begin
    logic [NUM_GROUPS-1:0] greq_w;
    logic [GRP_W-1:0]      gstart;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      gwnz[g]  = (gweight_i[g] != '0);
      gcpos[g] = (gcnt_q[g] > 0);
      grpos[g] = (refill(gcnt_q[g], gweight_i[g]) > 0);
    end
    greq_w     = greq & gwnz;
    grp_refill = (greq_w != '0) && ((greq_w & gcpos) == '0);
    if (greq_w == '0) begin
      gelig = greq;
    end else if (grp_refill) begin
      gelig = greq_w & grpos;
    end else begin
      gelig = greq_w & gcpos;
    end
    // The last group keeps priority while it has credit.
    gstart = last_grp_q;
    if (!(gcpos[last_grp_q] && !grp_refill && greq_w != '0)) begin
      gstart = (last_grp_q == GRP_W'(NUM_GROUPS - 1)) ? '0 : last_grp_q + GRP_W'(1);
    end
    grp_sel = pick_grp(gelig, gstart);
    grp_win = grp_index(grp_sel);
  end

  // Input inside the winning group, and the flush override.
  always_comb begin
    logic [SRC_W-1:0] last;
    logic [SRC_W-1:0] start;
    last  = last_src_q[grp_win];
    start = last;
    if (!(cpos[last] && !src_refill[grp_win] && elig[grp_win][last])) begin
      start = (last == SRC_W'(NUM_SOURCES - 1)) ? '0 : last + SRC_W'(1);
    end
    src_sel   = pick_src(elig[grp_win], start) & {NUM_SOURCES{grp_sel != '0}};
    flush_req = req & flush_busy_i;
    flush_sel = flush_req & ~(flush_req - NUM_SOURCES'(1));  // lowest index
  end

  assign arb_cycle = ~locked_q & out_ready_i;
  assign win_valid = (flush_req != '0) | (src_sel != '0);
  assign win_src   = (flush_req != '0) ? src_index(flush_sel) : src_index(src_sel);
  assign cur_src   = locked_q ? gnt_q : win_src;
  assign pop       = out_ready_i & (locked_q ? in_valid_i[gnt_q] : win_valid);

  always_comb begin
    in_ready_o = '0;
    in_ready_o[cur_src] = pop;
  end

  // ---------------------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------------------
  always_comb begin
    cnt_d = cnt_q;
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      if (arb_cycle && src_refill[grp_of(k)]) begin
        cnt_d[k] = refill(cnt_q[k], weight_i[k]);
      end
      if (pop && cur_src == SRC_W'(k) && wnz[k] && cnt_d[k] != CNT_MIN) begin
        cnt_d[k] = cnt_d[k] - credit_t'(1);
      end
    end
  end

  always_comb begin
    gcnt_d = gcnt_q;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (arb_cycle && grp_refill) begin
        gcnt_d[g] = refill(gcnt_q[g], gweight_i[g]);
      end
      if (pop && grp_of(32'(cur_src)) == GRP_W'(g) && gwnz[g] && gcnt_d[g] != CNT_MIN) begin
        gcnt_d[g] = gcnt_d[g] - credit_t'(1);
      end
    end
  end

  // Grant state: locked from a packet's first word to its eop; last winners per level.
  always_comb begin
    locked_d   = locked_q;
    gnt_d      = gnt_q;
    last_grp_d = last_grp_q;
    last_src_d = last_src_q;
    if (pop) begin
      locked_d = ~in_eop_i[cur_src];
      gnt_d    = cur_src;
    end
    if (pop && !locked_q) begin
      last_grp_d                      = grp_of(32'(win_src));
      last_src_d[grp_of(32'(win_src))] = win_src;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      locked_q   <= 1'b0;
      gnt_q      <= '0;
      last_grp_q <= '0;
      last_src_q <= '0;
      cnt_q      <= '0;
      gcnt_q     <= '0;
    end else begin
      locked_q   <= locked_d;
      gnt_q      <= gnt_d;
      last_grp_q <= last_grp_d;
      last_src_q <= last_src_d;
      cnt_q      <= cnt_d;
      gcnt_q     <= gcnt_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Output word
  // ---------------------------------------------------------------------------------------
  assign out_valid_o  = pop;
  assign out_data_o   = in_data_i[cur_src];
  assign out_nbytes_o = in_nbytes_i[cur_src];
  assign out_marker_o = in_marker_i[cur_src];
  assign out_sop_o    = ~locked_q;
  assign out_src_o    = cur_src;
  assign locked_o     = locked_q;

endmodule
