// funnel_starve_chk: no-starvation check of the funnel arbiter, from the funnel page
// (Arbitration, Fairness argument). An input waits from the first cycle it offers the first
// word of a packet (or a marker) while enabled with nonzero input and group weight, until
// that word is taken. During the wait every word taken from another input that is not in
// flush is counted; the count must stay within bound(), in words, derived from the credit
// rules (P = MAX_PKT_BYTES in words, D debts, flush words aside):
//   input level: k's credit is at least -Dk, so after r = floor(Dk / w[k]) + 1 refills of
//     its group it is positive; no refill comes while k is positive and requests, and
//     between two refills each other member j takes at most w[j] + P - 1 words, so the
//     members take X_in <= (r + 1) sum_{j != k} (w[j] + P - 1) words before k;
//   group level: group g takes n gw[g] - Dg - gw[g] words or more in n group refills, so
//     until k is taken (X_in words, the flush words F of g's members, k's packet of P)
//     there are at most n = floor((X_in + F + P + Dg + gw[g]) / gw[g]) refills, and in
//     each of the n + 1 intervals every other group h takes at most gw[h] + P - 1 words;
//   bound = X_in + (n + 1) sum_{h != g} (gw[h] + P - 1) + P (a grant decided before the
//     wait began).
// Debts: normally P - 1. Flush words are charged but granted whatever the credit, so D
// grows by the flush words of the input (of the group's members) since its last grant not
// in flush, up to the -512 saturation. After a weight write a credit may still be at the
// old weight until the next refill: caps use the larger, refills the smaller of the old
// and the new weights. Weight 0 inputs and groups are served only when no nonzero weight
// requests, so they are not checked.
class funnel_starve_chk;
  localparam int unsigned MAX_SRC = 9;
  localparam int unsigned NUM_GROUPS = 3;
  localparam longint CREDIT_MIN = 512;  // credits saturate at -512

  int unsigned nc;
  int unsigned nt;
  int unsigned ns;
  int unsigned p;                     // largest packet in words
  int unsigned w_old[MAX_SRC];        // input weights before the last write
  int unsigned w_new[MAX_SRC];
  int unsigned gw_old[NUM_GROUPS];
  int unsigned gw_new[NUM_GROUPS];
  longint      fd_in[MAX_SRC];        // flush words of input k since its last normal grant
  longint      fd_grp[NUM_GROUPS];    // flush words of g's members since g's last normal grant
  bit          waiting[MAX_SRC];
  longint      wait_words[MAX_SRC];   // words of other inputs not in flush during the wait
  longint      wait_start[MAX_SRC];   // cycle the wait began
  longint      wait_dk[MAX_SRC];      // Dk at the start of the wait
  longint      wait_dg[MAX_SRC];      // Dg at the start of the wait
  longint      wait_fg[MAX_SRC];      // flush words of k's group during the wait
  longint      max_words[MAX_SRC];    // longest wait in words
  longint      max_bound[MAX_SRC];    // bound in force at that wait
  longint      max_cycles[MAX_SRC];   // longest wait in cycles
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

  // Funnel reset: credits restart, weights are the reset values given.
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
    for (int k = 0; k < MAX_SRC; k++) begin
      fd_in[k] = 0;
      waiting[k] = 0;
      wait_words[k] = 0;
    end
    for (int g = 0; g < NUM_GROUPS; g++) fd_grp[g] = 0;
  endfunction

  // Called before the weight registers are written with w and gw.
  function void set_weights(int unsigned w[MAX_SRC], int unsigned gw[NUM_GROUPS]);
    for (int k = 0; k < MAX_SRC; k++) begin
      w_old[k] = w_new[k];
      w_new[k] = w[k];
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      gw_old[g] = gw_new[g];
      gw_new[g] = gw[g];
    end
  endfunction

  function longint umin(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function longint umax(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function bit checked(int k);
    int unsigned g = group_of(k);
    return umin(w_old[k], w_new[k]) != 0 && umin(gw_old[g], gw_new[g]) != 0;
  endfunction

  function longint bound(int k);
    int unsigned g = group_of(k);
    longint      p1 = longint'(p) - 1;
    longint      r;
    longint      s_in = 0;
    longint      s_out = 0;
    longint      x_in;
    longint      n;
    r = wait_dk[k] / umin(w_old[k], w_new[k]) + 1;
    for (int j = 0; j < int'(ns); j++) begin
      if (j != k && group_of(j) == g) s_in += umax(w_old[j], w_new[j]) + p1;
    end
    x_in = (r + 1) * s_in;
    n = (x_in + wait_fg[k] + longint'(p) + wait_dg[k] + umax(gw_old[g], gw_new[g])) /
        umin(gw_old[g], gw_new[g]);
    for (int h = 0; h < int'(NUM_GROUPS); h++) begin
      bit present = 0;
      for (int j = 0; j < int'(ns); j++) if (group_of(j) == h) present = 1;
      if (h != int'(g) && present) s_out += umax(gw_old[h], gw_new[h]) + p1;
    end
    return x_in + (n + 1) * s_out + longint'(p);
  endfunction

  // One cycle. offer_first: the input offers the first word of a packet or a marker; take:
  // a word of the input was taken; take_first: that word was a packet's first or a marker;
  // in_flush: a flush of the input is open; en: FUN_CTRL.EN and FUN_SRC_EN of the input.
  function void step(longint cycle, bit offer_first[MAX_SRC], bit take[MAX_SRC],
                     bit take_first[MAX_SRC], bit in_flush[MAX_SRC], bit en[MAX_SRC]);
    longint p1 = longint'(p) - 1;
    for (int j = 0; j < int'(ns); j++) begin
      if (!take[j]) continue;
      if (in_flush[j]) begin
        fd_in[j]++;
        fd_grp[group_of(j)]++;
        for (int k = 0; k < int'(ns); k++) begin
          if (waiting[k] && k != j && group_of(k) == group_of(j)) wait_fg[k]++;
        end
      end else begin
        for (int k = 0; k < int'(ns); k++) if (waiting[k] && k != j) wait_words[k]++;
        if (take_first[j]) begin
          fd_in[j] = 0;
          fd_grp[group_of(j)] = 0;
        end
      end
    end
    for (int k = 0; k < int'(ns); k++) begin
      if (waiting[k] && (take_first[k] || !en[k] || !checked(k))) begin
        if (wait_words[k] > max_words[k]) begin
          max_words[k] = wait_words[k];
          max_bound[k] = bound(k);
        end
        if (cycle - wait_start[k] > max_cycles[k]) max_cycles[k] = cycle - wait_start[k];
        waiting[k] = 0;
      end else if (!waiting[k] && offer_first[k] && !take_first[k] && en[k] && checked(k)) begin
        waiting[k] = 1;
        wait_words[k] = 0;
        wait_start[k] = cycle;
        wait_dk[k] = umin(p1 + fd_in[k], CREDIT_MIN);
        wait_dg[k] = umin(p1 + fd_grp[group_of(k)], CREDIT_MIN);
        wait_fg[k] = 0;
        n_waits[k]++;
      end
      if (waiting[k] && wait_words[k] > bound(k)) begin
        $display("%s",
                 $sformatf(
                   {"TEST FAILED: cycle %0d: input %0d waiting since cycle %0d: %0d words of ",
                    "other inputs taken, bound %0d (Funnel, Fairness argument: no enabled ",
                    "input with nonzero weight starves; weight %0d, group weight %0d, debts ",
                    "%0d and %0d, P %0d)"}, cycle, k, wait_start[k], wait_words[k], bound(k),
                     w_new[k], gw_new[group_of(k)], wait_dk[k], wait_dg[k], p));
        $fatal(1, "funnel starvation check");
      end
    end
  endfunction
endclass
