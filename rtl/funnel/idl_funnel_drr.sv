// idl_funnel_drr: one level of the funnel's deficit round robin over N members, counted in
//   words (the inputs of one group, or the three groups).
// State per member: used (words taken in its current round) and debt (whole rounds owed);
//   its credit is (weight - used) - debt * weight, positive exactly when debt is 0.
// Pick: among requesting members of nonzero weight, those without debt; when every one is in
//   debt, those with the least debt n, which are the first to reach positive credit when n
//   refills are applied at once. The member granted last keeps priority while it requests
//   and has no debt, unless rotate_i; otherwise the next eligible member in cyclic order
//   after it wins. With no requesting member of nonzero weight, requesting members of
//   weight 0 take turns.
// Update at a grant: last := grant_sel_i; when refill_i and the pick needed refills, every
//   member takes n rounds (debt := max(debt - n, 0); a member whose debt was below n starts
//   a fresh round, used := 0, so at most one round of credit is kept). Then charge_i words
//   are counted per member of nonzero weight, grant or not: a word that fills the round ends
//   it (used := 0, debt + 1, saturating at DEBT_MAX).
// Held pick: hold_set_i records the refills this cycle's pick needs (none without refill_i),
//   for a pick granted later (the open input won its own slot-1 pick); a grant with
//   hold_use_i applies the recorded refills instead of the current pick's.
// Latency: pick_o is combinational from registers and req_i; state changes at the edge.
// Handshakes: none; grant_sel_i is one-hot when grant_i is high.
module idl_funnel_drr #(
  parameter int unsigned N = 4  // members
) (
  // clock and reset (trace domain)
  input  logic                 clk_i,        // trace clock
  input  logic                 rst_ni,       // synchronous reset, active low
  // arbitration
  input  logic [N-1:0]         req_i,        // member has a packet (or a marker) waiting
  input  logic [N-1:0][7:0]    weight_i,     // words per round, 0 = served only when idle
  input  logic                 rotate_i,     // the member granted last has no priority
  output logic [N-1:0]         pick_o,       // chosen member, one-hot, zero without req_i
  // update
  input  logic                 grant_i,      // a packet of this level is granted this cycle
  input  logic [N-1:0]         grant_sel_i,  // member granted (the pick, or a flush winner)
  input  logic                 refill_i,     // the grant used pick_o: apply its refills
  input  logic                 hold_set_i,   // record this pick's refills for a later grant
  input  logic                 hold_use_i,   // this grant applies the recorded refills
  input  logic [N-1:0][1:0]    charge_i      // words taken this cycle per member, 0 to 2
);

  localparam int unsigned LW = (N > 1) ? $clog2(N) : 1;  // member index width
  localparam int unsigned DEBT_W = 6;
  localparam logic [DEBT_W-1:0] DEBT_MAX = '1;

  if (N < 1 || N > 4) begin : g_param_check
    $error("idl_funnel_drr: N must be 1 to 4");
  end

  logic [N-1:0][DEBT_W-1:0] debt_q;      // rounds owed
  logic [N-1:0][DEBT_W-1:0] debt_d;
  logic [N-1:0][7:0]        used_q;      // words taken in the current round
  logic [N-1:0][7:0]        used_d;
  logic [LW-1:0]            last_q;      // member granted last
  logic [LW-1:0]            last_d;
  logic [N-1:0]             wnz;         // nonzero weight
  logic [N-1:0]             req_w;       // requesting with nonzero weight
  logic [N-1:0]             no_debt;     // requesting with positive credit
  logic [N-1:0]             least;       // requesting with the least debt
  logic                     refill;      // every requesting member is in debt
  logic [N-1:0]             elig;
  logic [LW-1:0]            start;       // first member in cyclic order
  logic [DEBT_W-1:0]        rounds;      // refills the pick needs (the least debt)
  logic                     hold_refill_q;  // recorded pick needed refills
  logic [DEBT_W-1:0]        hold_rounds_q;  // and this many
  logic                     app_refill;     // refills applied by this cycle's grant
  logic [DEBT_W-1:0]        app_rounds;

  // Next member after i in cyclic order.
  function automatic logic [LW-1:0] next_idx(input logic [LW-1:0] i);
    return (32'(i) == N - 1) ? '0 : i + LW'(1);
  endfunction

  // First set bit of vec at or after first, in cyclic order (one-hot, or zero).
  function automatic logic [N-1:0] pick_from(input logic [N-1:0] vec, input logic [LW-1:0] first);
    logic [N-1:0] sel;
    logic         found;
    int unsigned  idx;
    sel   = '0;
    found = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      idx = 32'(first) + i;
      if (idx >= N) idx = idx - N;
      if (!found && vec[idx]) begin
        sel[idx] = 1'b1;
        found    = 1'b1;
      end
    end
    return sel;
  endfunction

  // One word counted against a member's round.
  function automatic logic [DEBT_W+7:0] count_word(
    input logic [DEBT_W-1:0] debt, input logic [7:0] used, input logic [7:0] weight);
    logic [DEBT_W-1:0] d;
    logic [7:0]        u;
    d = debt;
    u = used + 8'd1;
    if ({1'b0, used} + 9'd1 >= {1'b0, weight}) begin
      u = '0;
      d = (debt == DEBT_MAX) ? DEBT_MAX : debt + DEBT_W'(1);
    end
    return {d, u};
  endfunction

  // ---------------------------------------------------------------------------------------
  // Pick
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      wnz[i]     = (weight_i[i] != '0);
      req_w[i]   = req_i[i] & wnz[i];
      no_debt[i] = req_w[i] & (debt_q[i] == '0);
    end
  end

  // Least debt among the requesting members: all pairwise comparisons in parallel.
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      least[i] = req_w[i];
      for (int unsigned j = 0; j < N; j++) begin
        if (j != i && req_w[j] && debt_q[j] < debt_q[i]) least[i] = 1'b0;
      end
    end
  end

  // Every member in least has the same debt, so OR-ing their debts gives it.
  always_comb begin
    rounds = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (least[i]) rounds = rounds | debt_q[i];
    end
  end

  always_comb begin
    refill = (req_w != '0) && (no_debt == '0);
    if (req_w == '0) begin
      elig = req_i;
    end else if (refill) begin
      elig = least;
    end else begin
      elig = no_debt;
    end
    start  = (no_debt[last_q] && !rotate_i) ? last_q : next_idx(last_q);
    pick_o = pick_from(elig, start);
  end

  // ---------------------------------------------------------------------------------------
  // Update: refills of the grant, then the words charged this cycle
  // ---------------------------------------------------------------------------------------
  assign app_refill = grant_i && (hold_use_i ? hold_refill_q : (refill_i && refill));
  assign app_rounds = hold_use_i ? hold_rounds_q : rounds;

  always_comb begin
    logic [DEBT_W-1:0] d;
    logic [7:0]        u;
    for (int unsigned i = 0; i < N; i++) begin
      d = debt_q[i];
      u = used_q[i];
      if (app_refill) begin
        if (debt_q[i] < app_rounds) u = '0;
        d = (debt_q[i] > app_rounds) ? debt_q[i] - app_rounds : '0;
      end
      if (wnz[i] && charge_i[i] != 2'd0) {d, u} = count_word(d, u, weight_i[i]);
      if (wnz[i] && charge_i[i] == 2'd2) {d, u} = count_word(d, u, weight_i[i]);
      debt_d[i] = d;
      used_d[i] = u;
    end
  end

  always_comb begin
    last_d = last_q;
    if (grant_i) begin
      for (int unsigned i = 0; i < N; i++) begin
        if (grant_sel_i[i]) last_d = LW'(i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      debt_q        <= '0;
      used_q        <= '0;
      last_q        <= '0;
      hold_refill_q <= 1'b0;
      hold_rounds_q <= '0;
    end else begin
      debt_q <= debt_d;
      used_q <= used_d;
      last_q <= last_d;
      if (hold_set_i) begin
        hold_refill_q <= refill_i && refill;
        hold_rounds_q <= rounds;
      end
    end
  end

endmodule
