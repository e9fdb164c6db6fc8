// idl_funnel_arb_fv: formal harness and properties of the funnel's input arbiter
//   idl_funnel_arb with its two levels of idl_funnel_drr (SymbiYosys, funnel_arb.sby).
// Environment: each input is a first-word-fall-through FIFO read side keeping the rules of
//   rtl/if/idl_word_if.sv: a word is held (valid and fields) until taken; every word of a
//   packet but the last is full, the last has 1 to W/8 bytes and eop; a flush marker has eop
//   and no bytes and comes only between packets. Packets have at most PKT_MAX words. The
//   output ready is free. With STARVE 0 the configuration (enables, weights, flush, intake
//   hold) is free in every cycle; with STARVE 1 it is constant after reset, no input is in
//   flush and the intake is not held, input 0 and its group have a nonzero weight and every
//   weight is at most W_MAX. rst_ni is low in the first cycle and free afterwards.
// Properties (doc/funnel.rst, Intake and Arbitration): words are taken only when offered and
//   only into a skid buffer with room; slot 0 carries the taken word of its input, masked,
//   with its flags; slot 1 only behind a partial last word, from another input, a packet
//   start and never a marker; every word taken is in a slot; one packet start per cycle;
//   inside a packet only its input is taken, slot 1 aside; a packet starts only from an
//   input that is enabled or in flush, and from one in flush while the intake is held; an
//   input in flush offering a packet start is passed over only for a lower input in flush.
//   STARVE 1: every member's credit stays at -PKT_MAX or above; with WAIT_MAX, while input 0
//   offers a packet start, other inputs start at most WAIT_MAX packets before it is taken.
// Form: clocked assert property of one expression, $past in explicit harness registers.
module idl_funnel_arb_fv #(
  parameter  int unsigned NUM_CORES   = 2,   // instruction inputs
  parameter  int unsigned NUM_TAPS    = 1,   // bus inputs
  parameter  int unsigned W           = 32,  // word width
  parameter  int unsigned PKT_MAX     = 3,   // longest packet in words (environment)
  parameter  bit          STARVE      = 1'b0,  // constant configuration, wait bound
  parameter  int unsigned W_MAX       = 2,   // largest weight with STARVE
  parameter  int unsigned WAIT_MAX    = 0,   // packet starts of others during a wait, 0: none
  localparam int unsigned NUM_SOURCES = NUM_CORES + NUM_TAPS + 1,
  localparam int unsigned SRC_W       = $clog2(NUM_SOURCES),
  localparam int unsigned NB_W        = $clog2(W / 8) + 1
) (
  // clock and reset
  input logic                                clk_i,         // trace clock
  input logic                                rst_ni,        // synchronous reset, active low
  // configuration (free, constant with STARVE)
  input logic                                en_i,          // FUN_CTRL.EN
  input logic [NUM_SOURCES-1:0]              src_en_i,      // FUN_SRC_EN
  input logic [NUM_SOURCES-1:0][7:0]         weight_i,      // input weights
  input logic [2:0][7:0]                     gweight_i,     // group weights
  input logic [NUM_SOURCES-1:0]              flush_busy_i,  // input in flush
  input logic                                hold_i,        // a power flush holds the intake
  // FIFO read sides (free, constrained below)
  input logic [NUM_SOURCES-1:0]              in_valid_i,
  input logic [NUM_SOURCES-1:0][W-1:0]       in_data_i,
  input logic [NUM_SOURCES-1:0][NB_W-1:0]    in_nbytes_i,
  input logic [NUM_SOURCES-1:0]              in_eop_i,
  input logic [NUM_SOURCES-1:0]              in_marker_i,
  // skid buffer room (free)
  input logic                                out_ready_i
);

  localparam int unsigned WB = W / 8;
  localparam int unsigned PW = $clog2(PKT_MAX + 1);  // packet word count width
  localparam int unsigned CW = $clog2(WAIT_MAX + 2);  // wait count width
  localparam int unsigned TARGET = 0;  // input whose wait is bounded (STARVE)

  logic [NUM_SOURCES-1:0] in_ready_o;
  logic                   out_valid_o;
  logic [W-1:0]           out_data0_o;
  logic [NB_W-1:0]        out_nbytes0_o;
  logic                   out_marker0_o;
  logic                   out_sop0_o;
  logic [SRC_W-1:0]       out_src0_o;
  logic                   out_valid1_o;
  logic [W-1:0]           out_data1_o;
  logic [NB_W-1:0]        out_nbytes1_o;
  logic [SRC_W-1:0]       out_src1_o;
  logic                   locked_o;

  idl_funnel_arb #(
    .NUM_CORES(NUM_CORES),
    .NUM_TAPS (NUM_TAPS),
    .W        (W)
  ) u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .en_i         (en_i),
    .src_en_i     (src_en_i),
    .weight_i     (weight_i),
    .gweight_i    (gweight_i),
    .flush_busy_i (flush_busy_i),
    .hold_i       (hold_i),
    .in_valid_i   (in_valid_i),
    .in_ready_o   (in_ready_o),
    .in_data_i    (in_data_i),
    .in_nbytes_i  (in_nbytes_i),
    .in_eop_i     (in_eop_i),
    .in_marker_i  (in_marker_i),
    .out_valid_o  (out_valid_o),
    .out_ready_i  (out_ready_i),
    .out_data0_o  (out_data0_o),
    .out_nbytes0_o(out_nbytes0_o),
    .out_marker0_o(out_marker0_o),
    .out_sop0_o   (out_sop0_o),
    .out_src0_o   (out_src0_o),
    .out_valid1_o (out_valid1_o),
    .out_data1_o  (out_data1_o),
    .out_nbytes1_o(out_nbytes1_o),
    .out_src1_o   (out_src1_o),
    .locked_o     (locked_o)
  );

  // Word with the bytes above nbytes cleared (the intake's rule, written from the page).
  function automatic logic [W-1:0] masked(input logic [W-1:0] data, input logic [NB_W-1:0] nb);
    logic [W-1:0] m;
    for (int unsigned b = 0; b < WB; b++) begin
      m[8*b+:8] = (b < 32'(nb)) ? data[8*b+:8] : 8'h00;
    end
    return m;
  endfunction

  // Index of a one-hot vector.
  function automatic logic [SRC_W-1:0] index_of(input logic [NUM_SOURCES-1:0] onehot);
    logic [SRC_W-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < NUM_SOURCES; i++) begin
      if (onehot[i]) idx = idx | SRC_W'(i);
    end
    return idx;
  endfunction

  // ---- observed state: packets open per input ------------------------------------------
  logic [NUM_SOURCES-1:0]          take;
  logic [NUM_SOURCES-1:0]          start;     // a packet's first word (or a marker) taken
  logic [NUM_SOURCES-1:0]          start_ok;  // enabled or in flush
  logic [NUM_SOURCES-1:0]          mid_q;     // inside a packet: a word without eop taken
  logic [NUM_SOURCES-1:0][PW-1:0]  plen_q;    // words of the open packet taken
  logic [NUM_SOURCES-1:0]          slots;     // inputs named by the pushed slots
  logic [NUM_SOURCES-1:0]          partial_q; // a partial last word taken alone last cycle
  logic                            first_q = 1'b1;
  logic                            run_q = 1'b0;  // out of reset in the previous cycle

  assign take  = in_valid_i & in_ready_o;
  assign start = take & ~mid_q;

  always_comb begin
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      start_ok[k] = (en_i && src_en_i[k]) || flush_busy_i[k];
    end
    slots = '0;
    if (out_valid_o) slots[out_src0_o] = 1'b1;
    if (out_valid1_o) slots[out_src1_o] = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    first_q   <= 1'b0;
    run_q     <= rst_ni;
    partial_q <= '0;
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      partial_q[k] <= rst_ni && take[k] && !out_valid1_o && in_eop_i[k] && !in_marker_i[k] &&
                      32'(in_nbytes_i[k]) < WB;
    end
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      if (!rst_ni) begin
        mid_q[k]  <= 1'b0;
        plen_q[k] <= '0;
      end else if (take[k]) begin
        mid_q[k]  <= !in_eop_i[k];
        plen_q[k] <= in_eop_i[k] ? '0 : plen_q[k] + 1'b1;
      end
    end
  end

  // ---- environment ---------------------------------------------------------------------
  logic [NUM_SOURCES-1:0]          wait_q;      // offered and not taken in the previous cycle
  logic [NUM_SOURCES-1:0][W-1:0]   data_q;
  logic [NUM_SOURCES-1:0][NB_W-1:0] nbytes_q;
  logic [NUM_SOURCES-1:0]          eop_q;
  logic [NUM_SOURCES-1:0]          marker_q;
  logic                            cfg_run_q = 1'b0;  // configuration held from here on
  logic                            en_q;
  logic [NUM_SOURCES-1:0]          src_en_q;
  logic [NUM_SOURCES-1:0][7:0]     weight_q;
  logic [2:0][7:0]                 gweight_q;

  always_ff @(posedge clk_i) begin
    wait_q    <= in_valid_i & ~in_ready_o;
    data_q    <= in_data_i;
    nbytes_q  <= in_nbytes_i;
    eop_q     <= in_eop_i;
    marker_q  <= in_marker_i;
    cfg_run_q <= cfg_run_q || !rst_ni;
    en_q      <= en_i;
    src_en_q  <= src_en_i;
    weight_q  <= weight_i;
    gweight_q <= gweight_i;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      if (run_q && rst_ni && wait_q[k]) begin
        assume (in_valid_i[k] && in_data_i[k] == data_q[k] && in_nbytes_i[k] == nbytes_q[k] &&
                in_eop_i[k] == eop_q[k] && in_marker_i[k] == marker_q[k]);
      end
      if (in_valid_i[k] && in_marker_i[k]) begin
        assume (in_eop_i[k] && in_nbytes_i[k] == '0 && !mid_q[k]);
      end
      if (in_valid_i[k] && !in_marker_i[k]) begin
        assume (in_nbytes_i[k] != '0 && 32'(in_nbytes_i[k]) <= WB);
        assume (in_eop_i[k] || 32'(in_nbytes_i[k]) == WB);
        assume (in_eop_i[k] || 32'(plen_q[k]) < PKT_MAX - 1);
      end
    end
  end

  if (STARVE) begin : g_starve_env
    always_comb begin
      assume (flush_busy_i == '0 && !hold_i);
      assume (weight_i[TARGET] != '0 && gweight_i[0] != '0);
      for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
        assume (32'(weight_i[k]) <= W_MAX);
      end
      for (int unsigned g = 0; g < 3; g++) begin
        assume (32'(gweight_i[g]) <= W_MAX);
      end
      if (cfg_run_q) begin
        assume (en_i == en_q && src_en_i == src_en_q && weight_i == weight_q &&
                gweight_i == gweight_q);
      end
    end
  end

  // ---- observed state: the open packet, the wait of the target -------------------------
  logic                   open_q;    // a packet is open
  logic [NUM_SOURCES-1:0] owner_q;   // its input, one-hot
  logic [CW-1:0]          waited_q;  // packet starts of other inputs while the target waits
  logic                   t_wait;    // the target offers a packet start it may send

  assign t_wait = in_valid_i[TARGET] && !mid_q[TARGET] && start_ok[TARGET];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      owner_q <= '0;
    end else if (take != '0) begin
      open_q  <= (take & ~in_eop_i) != '0;
      owner_q <= take & ~in_eop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !t_wait || start[TARGET]) begin
      waited_q <= '0;
    end else if ((start & ~(NUM_SOURCES'(1) << TARGET)) != '0 && waited_q != '1) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  // ---- properties ----------------------------------------------------------------------
  logic a_ok_flush;  // the packet start taken, if any, respects flush priority

  always_comb begin
    a_ok_flush = 1'b1;
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      for (int unsigned j = 0; j < NUM_SOURCES; j++) begin
        if (start[k] && j != k && flush_busy_i[j] && in_valid_i[j] && !mid_q[j] &&
            !(flush_busy_i[k] && k < j)) begin
          a_ok_flush = 1'b0;
        end
      end
    end
  end

  // Credit of a member of weight w: (w - used) - debt * w, at least -PKT_MAX with a constant
  // configuration and no flush (Arbitration, Credit: the debt reaches ceil((P - 1) / w)
  // rounds plus one word), and used below w. Checked on the group level and on each input
  // level (member state of idl_funnel_drr).
  logic credit_ok;

  always_comb begin
    int unsigned w;
    int unsigned base;
    credit_ok = 1'b1;
    for (int unsigned g = 0; g < 3; g++) begin
      w = 32'(gweight_i[g]);
      if (w != 0 && (32'(u_dut.u_drr_grp.used_q[g]) >= w ||
                     32'(u_dut.u_drr_grp.used_q[g]) + 32'(u_dut.u_drr_grp.debt_q[g]) * w >
                     w + PKT_MAX)) begin
        credit_ok = 1'b0;
      end
    end
    for (int unsigned i = 0; i < NUM_CORES; i++) begin
      w = 32'(weight_i[i]);
      if (w != 0 && (32'(u_dut.g_grp[0].u_drr.used_q[i]) >= w ||
                     32'(u_dut.g_grp[0].u_drr.used_q[i]) +
                     32'(u_dut.g_grp[0].u_drr.debt_q[i]) * w > w + PKT_MAX)) begin
        credit_ok = 1'b0;
      end
    end
    for (int unsigned i = 0; i < NUM_TAPS; i++) begin
      base = NUM_CORES;
      w    = 32'(weight_i[base+i]);
      if (w != 0 && (32'(u_dut.g_grp[1].u_drr.used_q[i]) >= w ||
                     32'(u_dut.g_grp[1].u_drr.used_q[i]) +
                     32'(u_dut.g_grp[1].u_drr.debt_q[i]) * w > w + PKT_MAX)) begin
        credit_ok = 1'b0;
      end
    end
    w = 32'(weight_i[NUM_SOURCES-1]);
    if (w != 0 && (32'(u_dut.g_grp[2].u_drr.used_q[0]) >= w ||
                   32'(u_dut.g_grp[2].u_drr.used_q[0]) + 32'(u_dut.g_grp[2].u_drr.debt_q[0]) * w >
                   w + PKT_MAX)) begin
      credit_ok = 1'b0;
    end
  end

  // verilog_format: off
  a_credit: assert property (@(posedge clk_i) !rst_ni || !STARVE || !run_q || credit_ok);
  a_ready_valid: assert property (@(posedge clk_i) !rst_ni || (in_ready_o & ~in_valid_i) == '0);
  a_push_room: assert property (@(posedge clk_i) !rst_ni || !out_valid_o || out_ready_i);
  a_take_slots: assert property (@(posedge clk_i) !rst_ni || take == slots);
  a_slot0: assert property (@(posedge clk_i) !rst_ni || !out_valid_o ||
    (out_data0_o == masked(in_data_i[out_src0_o], in_nbytes_i[out_src0_o]) &&
     out_nbytes0_o == in_nbytes_i[out_src0_o] && out_marker0_o == in_marker_i[out_src0_o] &&
     out_sop0_o == !mid_q[out_src0_o]));
  a_slot1: assert property (@(posedge clk_i) !rst_ni || !out_valid1_o ||
    (out_valid_o && out_src1_o != out_src0_o && !mid_q[out_src1_o] &&
     !in_marker_i[out_src1_o] && in_eop_i[out_src0_o] && !in_marker_i[out_src0_o] &&
     32'(in_nbytes_i[out_src0_o]) < WB &&
     out_data1_o == masked(in_data_i[out_src1_o], in_nbytes_i[out_src1_o]) &&
     out_nbytes1_o == in_nbytes_i[out_src1_o]));
  a_one_start: assert property (@(posedge clk_i) !rst_ni || (start & (start - 1'b1)) == '0);
  a_packet_held: assert property (@(posedge clk_i) !rst_ni || !open_q || take == '0 ||
    ((take & owner_q) != '0 && out_src0_o == index_of(owner_q)));
  a_start_ok: assert property (@(posedge clk_i) !rst_ni || (start & ~start_ok) == '0);
  a_hold: assert property (@(posedge clk_i) !rst_ni || !hold_i || (start & ~flush_busy_i) == '0);
  a_flush_first: assert property (@(posedge clk_i) !rst_ni || a_ok_flush);
  a_locked: assert property (@(posedge clk_i) !rst_ni || locked_o == open_q);
  a_wait_bound: assert property (@(posedge clk_i) !rst_ni || !STARVE || WAIT_MAX == 0 ||
    32'(waited_q) <= WAIT_MAX);

  // ---- covers --------------------------------------------------------------------------
  c_slot1: cover property (@(posedge clk_i) rst_ni && out_valid1_o && mid_q[out_src0_o]);
  c_held_grant: cover property (@(posedge clk_i) rst_ni && (start & partial_q) != '0 &&
    (in_valid_i & ~take & start_ok & ~mid_q) != '0);
  // verilog_format: on

  // A flush start over another offered start (flush is off with STARVE).
  if (!STARVE) begin : g_cover_flush
    c_flush_start :
    cover property (@(posedge clk_i) rst_ni && (start & flush_busy_i) != '0 &&
                    (in_valid_i & ~flush_busy_i & ~mid_q & start_ok) != '0);
  end

  // The wait is not vacuous: input 0 is taken after several packet starts of the others.
  if (STARVE && WAIT_MAX != 0) begin : g_cover_wait
    c_waited :
    cover property (@(posedge clk_i) rst_ni && 32'(waited_q) >= 4 && start[TARGET]);
  end

endmodule
