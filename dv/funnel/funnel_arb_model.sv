// funnel_arb_model: reference of the funnel's grant order, written from the funnel page
// (Intake; Arbitration: Candidates, Credit, Refill, Order, Weight 0, Flush priority, Grant
// held). Stepped once per cycle with what the testbench drove and saw: the words offered
// (valid, marker), the words taken (first word, last word, last word partial), the weights
// and enables in force and the inputs in flush. It keeps, per level (the groups, then the
// inputs of each group), used and debt of every member and the member granted last, and
// checks each grant (a packet's first word or a marker taken) against the winners the rules
// allow:
//   - a requesting input in flush wins, lowest index first; no rounds are added; while a
//     power flush holds the intake, inputs not in flush do not request;
//   - otherwise, per level, candidates without debt are eligible, or, when every candidate
//     of nonzero weight is in debt, those with the least debt n, and n rounds are then added
//     to every member (debt := max(debt - n, 0), used := 0 where debt was below n);
//   - the member granted last keeps priority while it requests and has no debt, so a source
//     continues its chunk (a lone requester always does); otherwise the first eligible
//     member in cyclic order after it wins; weight 0 members take turns only when no member
//     of nonzero weight requests;
//   - behind a partial last word (slot 1) the last winner keeps no priority at either level;
//     the next packet of another input is then read in the same cycle unless it is a marker,
//     and a grant there is an error when the rules name the open input itself;
//   - when they name the open input (its own slot-1 pick), that grant is held: the next
//     grant goes to that input if it requests then, unless an input in flush requests, with
//     the rounds its pick needed (none when flush priority won the pick); it becomes the
//     last winner then. Without its request the next grant is decided afresh (n_same_moved
//     counts those, n_same_flush the held grants an input in flush took over);
// Every word taken is then charged to its input and its group (weight 0 not charged): the
// word that fills the round ends it (used := 0, debt + 1, saturating at 63); the rounds of a
// grant are added before the words of its cycle are counted.
// Readings where the page leaves a choice, each accepted both ways and counted:
//   - after reset the member granted last is unknown: the first grant of a level may go to
//     any eligible member;
//   - behind a partial last word, the other groups' input levels may or may not let their
//     last member keep priority ("at either level" read per level or for the last winner);
//   - a weight write can leave used at or above the new weight: the next word ends the round.
// The stream grammar (funnel_stream_chk) checks that a packet continues its chunk without an
// ID byte exactly when the previous packet on out is of the same source with no padding or
// sync frame between, so with this model the ID bytes follow from the rules.
class funnel_arb_model;
  localparam int unsigned MAX_SRC = 9;
  localparam int unsigned NUM_GROUPS = 3;
  localparam int unsigned NUM_LEVELS = 4;  // level 0: groups; level 1 + g: inputs of group g
  localparam int unsigned MAX_MEM = 4;  // members of the largest level
  localparam int unsigned DEBT_MAX = 63;  // rounds
  // Priority modes of one level's pick.
  localparam int unsigned M_KEEP = 0;  // the member granted last keeps priority
  localparam int unsigned M_ROTATE = 1;  // it keeps none (slot 1)
  localparam int unsigned M_EITHER = 2;  // both readings accepted

  int unsigned nc;
  int unsigned nt;
  int unsigned ns;
  int unsigned n_mem[NUM_LEVELS];
  int unsigned base[NUM_LEVELS];  // first input of an input level
  int unsigned debt[NUM_LEVELS][MAX_MEM];  // whole rounds owed
  int unsigned used[NUM_LEVELS][MAX_MEM];  // words of the current round
  int          last[NUM_LEVELS];  // member granted last, -1 unknown
  int          open_src;  // input of the open packet, -1 none
  int          pend_same;  // input that won its own slot-1 pick: its grant is held
  bit          pend_refill[NUM_LEVELS];  // the rounds that slot-1 pick needed, per level
  int unsigned pend_n[NUM_LEVELS];
  // Pick of the current cycle, for the update
  bit          pk_refill[NUM_LEVELS];
  int unsigned pk_n[NUM_LEVELS];
  // Statistics
  longint      n_grants;
  longint      n_kept;  // the input granted last kept priority (chunk continued)
  longint      n_moved;  // a slot-0 grant to another input in cyclic order
  longint      n_slot1;  // grants behind a partial last word
  longint      n_refill;  // grants that added rounds at a level
  longint      n_flush;  // flush-priority grants
  longint      n_same_slot1;  // slot-1 picks that named the open input
  longint      n_same_moved;  // ... after which another input won the next grant
  longint      n_same_flush;  // ... an input in flush
  longint      n_sat;  // words counted at a debt of 63 that filled a round
  int          last_kind;  // of the latest grant, for coverage: one of the K_ values
  localparam int K_KEEP = 0;
  localparam int K_MOVE = 1;
  localparam int K_REFILL = 2;
  localparam int K_SLOT1 = 3;
  localparam int K_FLUSH = 4;
  localparam int K_SAME_NEXT = 5;

  function new(int unsigned nc_i, int unsigned nt_i);
    nc = nc_i;
    nt = nt_i;
    ns = nc + nt + 1;
    n_mem[0] = NUM_GROUPS;
    n_mem[1] = nc;
    n_mem[2] = nt;
    n_mem[3] = 1;
    base[0] = 0;
    base[1] = 0;
    base[2] = nc;
    base[3] = nc + nt;
    n_grants = 0;
    n_kept = 0;
    n_moved = 0;
    n_slot1 = 0;
    n_refill = 0;
    n_flush = 0;
    n_same_slot1 = 0;
    n_same_moved = 0;
    n_same_flush = 0;
    n_sat = 0;
    reset();
  endfunction

  // Funnel reset: no debt, fresh rounds, no packet open, last winners unknown.
  function void reset();
    for (int l = 0; l < NUM_LEVELS; l++) begin
      last[l] = -1;
      for (int m = 0; m < MAX_MEM; m++) begin
        debt[l][m] = 0;
        used[l][m] = 0;
      end
    end
    open_src = -1;
    pend_same = -1;
    last_kind = K_KEEP;
  endfunction

  function int unsigned group_of(int unsigned k);
    if (k < nc) return 0;
    if (k < nc + nt) return 1;
    return 2;
  endfunction

  function int unsigned member_of(int unsigned k);
    return k - base[1+group_of(k)];
  endfunction

  // Weight of member m of level l.
  function int unsigned weight(int l, int m, int unsigned w[MAX_SRC], int unsigned gw[NUM_GROUPS]);
    if (l == 0) return gw[m];
    return w[base[l]+m];
  endfunction

  // First member of elig strictly after the last winner in cyclic order (the last winner
  // itself when it is the only one); every eligible member while the last is unknown.
  function bit [MAX_MEM-1:0] cyclic_next(int l, bit [MAX_MEM-1:0] elig);
    bit [MAX_MEM-1:0] r = '0;
    if (last[l] < 0) return elig;
    for (int i = 1; i <= int'(n_mem[l]); i++) begin
      int m = (last[l] + i) % int'(n_mem[l]);
      if (elig[m]) begin
        r[m] = 1'b1;
        return r;
      end
    end
    return r;
  endfunction

  // Members of level l that may win with requests rq in priority mode mode; the rounds the
  // pick needs go to pk_refill[l] and pk_n[l].
  function bit [MAX_MEM-1:0] level_pick(int l, bit [MAX_MEM-1:0] rq, int unsigned mode,
                                        int unsigned w[MAX_SRC], int unsigned gw[NUM_GROUPS]);
    bit [MAX_MEM-1:0] rqw = '0;
    bit [MAX_MEM-1:0] nodebt = '0;
    bit [MAX_MEM-1:0] elig = '0;
    bit [MAX_MEM-1:0] keep = '0;
    bit [MAX_MEM-1:0] rot;
    int unsigned      n = DEBT_MAX + 1;
    bit               can_keep = 0;
    pk_refill[l] = 0;
    pk_n[l] = 0;
    for (int m = 0; m < int'(n_mem[l]); m++) begin
      rqw[m] = rq[m] && weight(l, m, w, gw) != 0;
      nodebt[m] = rqw[m] && debt[l][m] == 0;
      if (rqw[m] && debt[l][m] < n) n = debt[l][m];
    end
    if (rqw == '0) begin
      elig = rq;  // weight 0 members take turns: their credit is never positive
    end else if (nodebt != '0) begin
      elig = nodebt;
    end else begin
      for (int m = 0; m < int'(n_mem[l]); m++) elig[m] = rqw[m] && debt[l][m] == n;
      pk_refill[l] = 1;
      pk_n[l] = n;
    end
    rot = cyclic_next(l, elig);
    can_keep = last[l] >= 0 && nodebt[last[l]];
    if (can_keep) keep[last[l]] = 1'b1;
    else keep = rot;
    case (mode)
      M_KEEP: return keep;
      M_ROTATE: return rot;
      default: return keep | rot;
    endcase
  endfunction

  // Inputs that may win the two-level pick.
  function bit [MAX_SRC-1:0] drr_allowed(bit rq[MAX_SRC], bit slot1, int unsigned w[MAX_SRC],
                                         int unsigned gw[NUM_GROUPS]);
    bit [MAX_MEM-1:0] grq = '0;
    bit [MAX_MEM-1:0] gal;
    bit [MAX_SRC-1:0] r = '0;
    for (int l = 0; l < int'(NUM_LEVELS); l++) begin
      pk_refill[l] = 0;
      pk_n[l] = 0;
    end
    for (int k = 0; k < int'(ns); k++) if (rq[k]) grq[group_of(k)] = 1'b1;
    gal = level_pick(0, grq, slot1 ? M_ROTATE : M_KEEP, w, gw);
    for (int g = 0; g < int'(NUM_GROUPS); g++) begin
      bit [MAX_MEM-1:0] mrq = '0;
      bit [MAX_MEM-1:0] mal;
      int unsigned      mode = M_KEEP;
      if (!gal[g]) continue;
      if (slot1) mode = (open_src >= 0 && group_of(open_src) == g) ? M_ROTATE : M_EITHER;
      for (int m = 0; m < int'(n_mem[1+g]); m++) mrq[m] = rq[base[1+g]+m];
      mal = level_pick(1 + g, mrq, mode, w, gw);
      for (int m = 0; m < int'(n_mem[1+g]); m++) if (mal[m]) r[base[1+g]+m] = 1'b1;
    end
    return r;
  endfunction

  // Rounds added at level l: every member at once.
  function void add_rounds(int l, int unsigned n);
    for (int m = 0; m < int'(n_mem[l]); m++) begin
      if (debt[l][m] < n) used[l][m] = 0;
      debt[l][m] = (debt[l][m] > n) ? debt[l][m] - n : 0;
    end
  endfunction

  function void count_word(int l, int m, int unsigned wt);
    if (wt == 0) return;
    if (used[l][m] + 1 >= wt) begin
      used[l][m] = 0;
      if (debt[l][m] < DEBT_MAX) debt[l][m]++;
      else n_sat++;
    end else begin
      used[l][m]++;
    end
  endfunction

  function string sprint_state(bit rq[MAX_SRC], bit busy[MAX_SRC]);
    string s = "";
    for (int l = 0; l < NUM_LEVELS; l++) begin
      if (n_mem[l] == 0) continue;
      s = {s, (l == 0) ? " groups:" : $sformatf(" group %0d:", l - 1)};
      for (int m = 0; m < int'(n_mem[l]); m++) begin
        s = {
          s,
          $sformatf(
            " %0d(debt %0d used %0d)", (l == 0) ? m : int'(base[l]) + m, debt[l][m], used[l][m]
          )
        };
      end
      s = {s, $sformatf(" last %0d;", last[l])};
    end
    s = {s, " requests"};
    for (int k = 0; k < int'(ns); k++) begin
      if (rq[k]) s = {s, $sformatf(" %0d", k), busy[k] ? " (in flush)" : ""};
    end
    return s;
  endfunction

  function string sprint_set(bit [MAX_SRC-1:0] v);
    string s = "";
    for (int k = 0; k < int'(ns); k++) if (v[k]) s = {s, $sformatf(" %0d", k)};
    return (s == "") ? " none" : s;
  endfunction

  function void fail(longint cycle, string msg);
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    $fatal(1, "funnel arbitration model");
  endfunction

  // One cycle. valid/marker: the word each input offers; en: FUN_CTRL.EN and FUN_SRC_EN of
  // the input in force; busy: its flush in progress; hold: a power flush holds the intake
  // (only inputs in flush request); w, gw: weights in force; take: a word
  // of the input taken; first: it was a packet's first word or a marker; eop: it was a
  // packet's last word or a marker; partial: a last word of fewer than W/8 bytes.
  function void step(longint cycle, bit valid[MAX_SRC], bit marker[MAX_SRC], bit en[MAX_SRC],
                     bit busy[MAX_SRC], bit hold, int unsigned w[MAX_SRC],
                     int unsigned gw[NUM_GROUPS], bit take[MAX_SRC], bit first[MAX_SRC],
                     bit eop[MAX_SRC], bit partial[MAX_SRC]);
    bit               rq[MAX_SRC];
    bit               slot1;
    bit [MAX_SRC-1:0] fc = '0;
    bit [MAX_SRC-1:0] allowed = '0;
    int               win = -1;
    int               fwin = -1;
    bit               flush_grant = 0;
    bit               held;
    for (int k = 0; k < int'(MAX_SRC); k++) rq[k] = 0;
    for (int k = 0; k < int'(ns); k++) begin
      rq[k] = ((open_src == k) || (valid[k] && (en[k] || busy[k]))) && (!hold || busy[k]);
      if (rq[k] && busy[k]) fc[k] = 1'b1;
      if (first[k]) begin
        if (win >= 0) fail(cycle, $sformatf("inputs %0d and %0d both start a packet", win, k));
        win = k;
      end
    end
    for (int k = int'(ns) - 1; k >= 0; k--) if (fc[k]) fwin = k;
    slot1 = open_src >= 0 && take[open_src] && eop[open_src] && partial[open_src];
    if (open_src >= 0 && win >= 0 && !slot1) begin
      fail(cycle, $sformatf(
           {
             "input %0d started a packet while the packet of input %0d was ",
             "open and not at a partial last word (Funnel, Intake)"
           },
           win,
           open_src
           ));
    end
    // Winners the rules allow in this cycle: a requesting input in flush; else the input whose
    // grant is held, when it requests; else the two-level pick.
    held = fwin < 0 && !slot1 && pend_same >= 0 && rq[pend_same];
    for (int l = 0; l < int'(NUM_LEVELS); l++) pk_refill[l] = 0;
    if (fwin >= 0) begin
      allowed[fwin] = 1'b1;
    end else if (held) begin
      allowed[pend_same] = 1'b1;
    end else begin
      allowed = drr_allowed(rq, slot1, w, gw);
    end
    if (win >= 0) begin
      if (!allowed[win]) begin
        string rule;
        if (held) begin
          rule = {
            "Intake, slot 1: the open input won its own slot-1 pick, so its next ",
            "packet takes the next grant"
          };
        end else if (fwin >= 0) begin
          rule = "Arbitration, Flush priority: lowest index first";
        end else if (slot1) begin
          rule = "Arbitration, Order: behind a partial last word the last winner keeps no priority";
        end else begin
          rule = {
            "Arbitration, Order: the input granted last keeps priority while it ",
            "requests with positive credit, else the next eligible in cyclic order; Refill"
          };
        end
        fail(cycle, {
             $sformatf("input %0d granted", win),
             slot1 ? " behind a partial last word" : "",
             "; the rules allow",
             sprint_set(allowed),
             " (Funnel, ",
             rule,
             "). State before the grant:",
             sprint_state(rq, busy)
             });
      end
      flush_grant = fwin >= 0;
      n_grants++;
      if (flush_grant) begin
        n_flush++;
        last_kind = K_FLUSH;
      end else if (held) begin
        last_kind = K_SAME_NEXT;
      end else if (slot1) begin
        n_slot1++;
        last_kind = K_SLOT1;
      end else if (pk_refill[0] || pk_refill[1+group_of(win)]) begin
        last_kind = K_REFILL;
      end else if (last[1+group_of(
          win
        )] == int'(member_of(
          win
        )) && last[0] == int'(group_of(
          win
        ))) begin
        n_kept++;
        last_kind = K_KEEP;
      end else begin
        n_moved++;
        last_kind = K_MOVE;
      end
      if (pend_same >= 0 && win != pend_same) begin
        if (flush_grant) n_same_flush++;
        else n_same_moved++;
      end
      if (!flush_grant) begin
        int unsigned g = group_of(win);
        bit          rf0 = held ? pend_refill[0] : pk_refill[0];
        bit          rf1 = held ? pend_refill[1+g] : pk_refill[1+g];
        int unsigned n0 = held ? pend_n[0] : pk_n[0];
        int unsigned n1 = held ? pend_n[1+g] : pk_n[1+g];
        if (rf0) add_rounds(0, n0);
        if (rf1) add_rounds(1 + g, n1);
        if (rf0 || rf1) n_refill++;
      end
      last[0] = group_of(win);
      last[1+group_of(win)] = member_of(win);
      pend_same = -1;
    end else if (slot1) begin
      // No slot-1 read: only right when the rules name the open input or a marker.
      bit must = allowed != '0;
      for (int k = 0; k < int'(ns); k++) begin
        if (allowed[k] && (k == open_src || marker[k])) must = 0;
      end
      if (must) begin
        fail(cycle, $sformatf(
             {
               "input %0d: partial last word taken without the next packet of%0s in the same ",
               "cycle (Funnel, Intake: slot 1). State:%0s"
             },
             open_src,
             sprint_set(
               allowed
             ),
             sprint_state(
               rq, busy
             )
             ));
      end
      if (allowed[open_src]) begin
        // The open input won its own slot-1 pick: its grant is held (Intake, slot 1).
        n_same_slot1++;
        pend_same = open_src;
        for (int l = 0; l < int'(NUM_LEVELS); l++) begin
          pend_refill[l] = pk_refill[l];
          pend_n[l] = pk_n[l];
        end
        if (fwin >= 0) begin
          for (int l = 0; l < int'(NUM_LEVELS); l++) pend_refill[l] = 0;
        end
      end
    end
    // Words of this cycle: input and group charged, weight 0 not.
    for (int k = 0; k < int'(ns); k++) begin
      int unsigned g;
      if (!take[k]) continue;
      g = group_of(k);
      count_word(1 + g, member_of(k), w[k]);
      count_word(0, g, gw[g]);
    end
    // Open packet after this cycle.
    if (win >= 0) open_src = eop[win] ? -1 : win;
    else if (open_src >= 0 && take[open_src] && eop[open_src]) open_src = -1;
  endfunction
endclass
