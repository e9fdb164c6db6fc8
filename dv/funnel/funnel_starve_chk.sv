// funnel_starve_chk: no-starvation check of the funnel arbiter, from the funnel page
// (Arbitration: Credit, Refill, Order, Flush priority; Fairness argument). An input k of group
// g waits from the first cycle it offers the first word of a packet (or a marker) while
// enabled with nonzero input and group weight, until that word is taken. During the wait the
// words taken from other inputs not in flush are counted, those of g's other members (in)
// and those of the other groups (out) apart; each count has its own bound. P is the longest
// packet in words, w[j] and gw[h] the weights, debts are whole rounds.
// Credit of a member: (w - used) - debt w, at most w (a refill leaves at most one round).
// A member is granted only with positive credit (no debt, or its debt just cleared by a
// refill) and the packet takes P words at most; a grant decided behind a partial last word
// sees the credit before that word is counted (a group's when the word is another member's,
// an input's when it wins its own slot-1 pick and its grant is held), so a credit stays at
// -P or above. Flush words (the words of a packet whose grant was decided in flush) are
// charged but granted whatever the credit; they are not counted here. A grant is decided
// in flush when the input is in flush as it is taken or, behind its own partial last word,
// when that word was taken (its slot-1 pick, whose grant is held into the next cycle).
//   in: rounds are added at g's input level only at a grant of g when every requesting
//     member is in debt; k requests throughout, so each such refill lowers k's debt Dk by
//     one round or more, and none comes once k has no debt. Between two refills another
//     member j can take at most w[j] + P words (its credit only falls), so
//     in <= (Dk + 1) sum_{j != k in g} (w[j] + P).
//   out: likewise group rounds are added only while g is in debt, one round of g's debt or
//     more each time. g's debt comes from the Ng words charged to g since its last grant
//     not in flush was decided (the packet, a word counted after the decision, flush words,
//     and every word of g during the wait), at most ceil(Ng / gw[g]) rounds, so
//     out <= (ceil(Ng / gw[g]) + 1) sum_{h != g} (gw[h] + P).
//   Dk: from the Nk words charged to k since its last grant not in flush was decided (k
//     then had no debt), at most min(63, ceil(Nk / w[k])). A word counted after the
//     decision is one of the same cycle (another input's last word, in slot 0) or, when
//     the grant follows the same input's partial last word with no grant between, that
//     word.
// A weight write lands in four register writes; it cannot shorten a round of the new weight
// below one word, so from the write on a cap uses the larger and a debt the smaller of the
// weights in force, and each write inside the counted span adds one round to Dk or the
// group rounds. Before the write has landed on every register, a wait needs the old and the
// new weights nonzero. Weight 0 inputs and groups are served only when no nonzero weight
// of their level requests, so they are not checked, and during a wait one of g's inputs or
// a group of weight 0 takes only the rest of a packet open when the wait began (P - 1
// words) or, when the wait began behind its partial last word with no grant since, the
// packet of a grant held for it (P words); weight 0 inputs of another group are charged
// to that group.
class funnel_starve_chk;
  localparam int unsigned MAX_SRC = 9;
  localparam int unsigned NUM_GROUPS = 3;
  localparam longint DEBT_MAX = 63;  // rounds: debts saturate
  localparam longint WT_SETTLE = 2;  // cycles from the last weight write's ack to its effect

  int unsigned nc;
  int unsigned nt;
  int unsigned ns;
  int unsigned p;                     // largest packet in words
  int unsigned w_old[MAX_SRC];        // input weights before the write in progress
  int unsigned w_new[MAX_SRC];
  int unsigned gw_old[NUM_GROUPS];
  int unsigned gw_new[NUM_GROUPS];
  bit          wt_open;               // a weight write has not yet landed everywhere
  longint      wt_end;                // cycle from which it has
  int          last_src;              // input of the latest grant, -1 none
  bit          last_partial;          // its packet ended with a partial last word
  bit          last_pick_flush;       // the input was in flush when that word was taken
  bit          pkt_flush[MAX_SRC];    // the input's latest packet was granted in flush
  int          open_src;              // input of the open packet, -1 none
  // Since the start of the last grant not in flush (or the reset)
  longint      n_in[MAX_SRC];         // words charged to input k
  int unsigned wlo_in[MAX_SRC];       // smallest nonzero weight in force, 0 none
  int unsigned chg_in[MAX_SRC];       // weight writes
  longint      n_grp[NUM_GROUPS];
  int unsigned wlo_grp[NUM_GROUPS];
  int unsigned chg_grp[NUM_GROUPS];
  // Waits
  bit          waiting[MAX_SRC];
  longint      wait_start[MAX_SRC];   // cycle the wait began
  longint      wait_in[MAX_SRC];      // words of g's other members not in flush
  longint      wait_out[MAX_SRC];     // words of the other groups not in flush
  longint      wait_dk[MAX_SRC];      // Dk at the start of the wait
  longint      wait_ng[MAX_SRC];      // Ng, counting on during the wait
  int          wait_open[MAX_SRC];    // input of the packet open (or held) when the wait began
  int unsigned wait_rest[MAX_SRC];    // words of that input's packet still to come, at most
  int unsigned wait_gwlo[MAX_SRC];
  int unsigned wait_gchg[MAX_SRC];
  int unsigned wcap[MAX_SRC][MAX_SRC];      // cap weight of input j during k's wait
  int unsigned gcap[MAX_SRC][NUM_GROUPS];   // cap weight of group h during k's wait
  // Results
  longint      max_words[MAX_SRC];    // longest wait in words (in + out)
  longint      max_bound[MAX_SRC];    // bound in force at that wait
  longint      max_cycles[MAX_SRC];   // longest wait in cycles
  real         max_ratio[MAX_SRC];    // largest count over its bound, in or out
  longint      n_waits[MAX_SRC];

  function new(int unsigned nc_i, int unsigned nt_i, int unsigned p_i);
    nc = nc_i;
    nt = nt_i;
    ns = nc + nt + 1;
    p = p_i;
    for (int k = 0; k < MAX_SRC; k++) begin
      w_old[k] = 0;
      w_new[k] = 0;
      max_words[k] = 0;
      max_bound[k] = 0;
      max_cycles[k] = 0;
      max_ratio[k] = 0.0;
      n_waits[k] = 0;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      gw_old[g] = 0;
      gw_new[g] = 0;
    end
    clear();
  endfunction

  function int unsigned group_of(int unsigned k);
    if (k < nc) return 0;
    if (k < nc + nt) return 1;
    return 2;
  endfunction

  function longint umin(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function longint umax(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function int unsigned nz_min(int unsigned a, int unsigned b);
    if (a == 0) return b;
    if (b == 0) return a;
    return (a < b) ? a : b;
  endfunction

  function longint ceil_div(longint a, longint b);
    return (a + b - 1) / b;
  endfunction

  // Funnel reset: no debt, fresh rounds, weights are the reset values given.
  function void reset(int unsigned w[MAX_SRC], int unsigned gw[NUM_GROUPS]);
    for (int k = 0; k < MAX_SRC; k++) begin
      w_old[k] = w[k];
      w_new[k] = w[k];
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      gw_old[g] = gw[g];
      gw_new[g] = gw[g];
    end
    clear();
  endfunction

  function void clear();
    wt_open = 0;
    last_src = -1;
    last_partial = 0;
    last_pick_flush = 0;
    open_src = -1;
    for (int k = 0; k < MAX_SRC; k++) begin
      waiting[k] = 0;
      pkt_flush[k] = 0;
      n_in[k] = 0;
      wlo_in[k] = w_new[k];
      chg_in[k] = 0;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      n_grp[g] = 0;
      wlo_grp[g] = gw_new[g];
      chg_grp[g] = 0;
    end
  endfunction

  // Called before the weight registers are written with w and gw.
  function void set_weights(int unsigned w[MAX_SRC], int unsigned gw[NUM_GROUPS]);
    for (int k = 0; k < MAX_SRC; k++) begin
      w_old[k] = w_new[k];
      w_new[k] = w[k];
      wlo_in[k] = nz_min(wlo_in[k], w[k]);
      chg_in[k]++;
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      gw_old[g] = gw_new[g];
      gw_new[g] = gw[g];
      wlo_grp[g] = nz_min(wlo_grp[g], gw[g]);
      chg_grp[g]++;
    end
    for (int k = 0; k < int'(ns); k++) begin
      if (!waiting[k]) continue;
      for (int j = 0; j < int'(ns); j++) wcap[k][j] = umax(wcap[k][j], w[j]);
      for (int h = 0; h < NUM_GROUPS; h++) gcap[k][h] = umax(gcap[k][h], gw[h]);
      wait_gwlo[k] = nz_min(wait_gwlo[k], gw[group_of(k)]);
      wait_gchg[k]++;
    end
    wt_open = 1;
  endfunction

  // Called when the last weight register write of set_weights() was acknowledged.
  function void weights_done(longint cycle);
    wt_end = cycle + WT_SETTLE;
  endfunction

  function bit checked(int k);
    int unsigned g = group_of(k);
    if (wt_open && (w_old[k] == 0 || gw_old[g] == 0)) return 0;
    return w_new[k] != 0 && gw_new[g] != 0;
  endfunction

  function longint bound_in(int k);
    longint s = 0;
    int     o = wait_open[k];
    for (int j = 0; j < int'(ns); j++) begin
      if (j != k && group_of(j) == group_of(k) && wcap[k][j] != 0) s += wcap[k][j] + p;
    end
    s *= wait_dk[k] + 1;
    if (o >= 0 && o != k && group_of(o) == group_of(k) && wcap[k][o] == 0) s += wait_rest[k];
    return s;
  endfunction

  function longint bound_out(int k);
    longint s = 0;
    longint r = 0;
    for (int h = 0; h < int'(NUM_GROUPS); h++) begin
      if (h != int'(group_of(k)) && gcap[k][h] != 0) s += gcap[k][h] + p;
    end
    if (wait_gwlo[k] != 0) r = ceil_div(wait_ng[k], wait_gwlo[k]);
    s *= r + wait_gchg[k] + 1;
    if (wait_open[k] >= 0 && group_of(
        wait_open[k]
      ) != group_of(
        k
      ) && gcap[k][group_of(
        wait_open[k]
      )] == 0) begin
      s += wait_rest[k];
    end
    return s;
  endfunction

  function void start_wait(longint cycle, int k);
    int unsigned g = group_of(k);
    longint      dk = 0;
    waiting[k] = 1;
    wait_start[k] = cycle;
    wait_in[k] = 0;
    wait_out[k] = 0;
    if (wlo_in[k] != 0) dk = ceil_div(n_in[k], wlo_in[k]);
    wait_dk[k] = umin(dk + chg_in[k], DEBT_MAX);
    wait_ng[k] = n_grp[g];
    // Behind a partial last word with no grant since, the next grant may be held for its input.
    wait_open[k] = open_src;
    wait_rest[k] = p - 1;
    if (open_src < 0 && last_partial) begin
      wait_open[k] = last_src;
      wait_rest[k] = p;
    end
    wait_gwlo[k] = wlo_grp[g];
    wait_gchg[k] = chg_grp[g];
    for (int j = 0; j < int'(ns); j++) wcap[k][j] = wt_open ? umax(w_old[j], w_new[j]) : w_new[j];
    for (int h = 0; h < NUM_GROUPS; h++) begin
      gcap[k][h] = wt_open ? umax(gw_old[h], gw_new[h]) : gw_new[h];
    end
    n_waits[k]++;
  endfunction

  function void end_wait(longint cycle, int k);
    longint b = bound_in(k) + bound_out(k);
    if (wait_in[k] + wait_out[k] > max_words[k]) begin
      max_words[k] = wait_in[k] + wait_out[k];
      max_bound[k] = b;
    end
    if (cycle - wait_start[k] > max_cycles[k]) max_cycles[k] = cycle - wait_start[k];
    waiting[k] = 0;
  endfunction

  // One cycle. offer_first: the input offers the first word of a packet or a marker; take:
  // a word of the input was taken; take_first: that word was a packet's first or a marker;
  // in_flush: a flush of the input is open (from before its request until after its done);
  // en: FUN_CTRL.EN and FUN_SRC_EN of the input, from when the write has landed; eop: the
  // word taken was a packet's last word or a marker; partial: a last word of fewer than W/8
  // bytes.
  function void step(longint cycle, bit offer_first[MAX_SRC], bit take[MAX_SRC],
                     bit take_first[MAX_SRC], bit in_flush[MAX_SRC], bit en[MAX_SRC],
                     bit eop[MAX_SRC], bit partial[MAX_SRC]);
    if (wt_open && cycle >= wt_end) begin
      wt_open = 0;
      for (int k = 0; k < MAX_SRC; k++) w_old[k] = w_new[k];
      for (int g = 0; g < NUM_GROUPS; g++) gw_old[g] = gw_new[g];
    end
    // Grants not in flush restart the counts of the input and of its group.
    for (int j = 0; j < int'(ns); j++) begin
      int unsigned g = group_of(j);
      bit          behind = last_src == j && last_partial;  // its own partial last word
      bit          gf = in_flush[j] || (behind && last_pick_flush);  // decided in flush
      if (!take_first[j]) continue;
      pkt_flush[j] = gf;
      if (gf) continue;
      n_in[j] = behind;
      n_grp[g] = behind;
      wlo_in[j] = wt_open ? nz_min(w_old[j], w_new[j]) : w_new[j];
      chg_in[j] = wt_open;
      wlo_grp[g] = wt_open ? nz_min(gw_old[g], gw_new[g]) : gw_new[g];
      chg_grp[g] = wt_open;
    end
    for (int j = 0; j < int'(ns); j++) begin
      if (take_first[j]) begin
        last_src = j;
        last_partial = 0;
      end
      if (take[j] && partial[j] && last_src == j) begin
        last_partial = 1;
        last_pick_flush = in_flush[j];
      end
      if (take[j] && eop[j] && open_src == j) open_src = -1;
    end
    for (int j = 0; j < int'(ns); j++) if (take_first[j] && !eop[j]) open_src = j;
    for (int j = 0; j < int'(ns); j++) begin
      int unsigned g = group_of(j);
      bit          fw;  // a flush word
      if (!take[j]) continue;
      fw = in_flush[j] || pkt_flush[j];
      n_in[j]++;
      n_grp[g]++;
      for (int k = 0; k < int'(ns); k++) begin
        if (!waiting[k] || k == j || group_of(k) != g) continue;
        wait_ng[k]++;
        if (!fw) wait_in[k]++;
      end
      if (!fw) begin
        for (int k = 0; k < int'(ns); k++) if (waiting[k] && group_of(k) != g) wait_out[k]++;
      end
    end
    for (int k = 0; k < int'(ns); k++) begin
      if (waiting[k] && (take_first[k] || !en[k] || !checked(k))) begin
        end_wait(cycle, k);
      end else if (!waiting[k] && offer_first[k] && !take_first[k] && en[k] && checked(k)) begin
        start_wait(cycle, k);
      end
      if (waiting[k]) begin
        longint bi = bound_in(k);
        longint bo = bound_out(k);
        if (bi != 0 && real'(wait_in[k]) / real'(bi) > max_ratio[k]) begin
          max_ratio[k] = real'(wait_in[k]) / real'(bi);
        end
        if (bo != 0 && real'(wait_out[k]) / real'(bo) > max_ratio[k]) begin
          max_ratio[k] = real'(wait_out[k]) / real'(bo);
        end
        if (wait_in[k] > bi || wait_out[k] > bo) begin
          $display("%s",
                   $sformatf(
                     {"TEST FAILED: cycle %0d: input %0d waiting since cycle %0d: %0d words ",
                      "of its group's other inputs (bound %0d) and %0d of the other groups ",
                      "(bound %0d) taken (Funnel, Fairness argument: no enabled input with ",
                      "nonzero weight starves; weight %0d, group weight %0d, debt %0d rounds, ",
                      "group words %0d, P %0d)"}, cycle, k, wait_start[k], wait_in[k], bi,
                       wait_out[k], bo, w_new[k], gw_new[group_of(k)], wait_dk[k], wait_ng[k], p));
          $fatal(1, "funnel starvation check");
        end
      end
    end
  endfunction
endclass
