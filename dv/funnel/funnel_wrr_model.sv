// funnel_wrr_model: expected long-run shares of the funnel's two-level deficit round robin
// (funnel page, Arbitration and Fairness argument; register frame 2: FUN_WEIGHTn and
// FUN_GROUP_WEIGHT in words per round), written from the specification. Groups are the
// instruction inputs, the bus inputs and the system input. Inputs without a word are not
// candidates and cost nothing, so the shares are taken over the inputs that request:
// share() and group_share() take a mask of the requesting inputs (all of them in a
// saturated run).
// Expected value: group g receives gw[g] / sum(gw of requesting groups) of the words and
// input k of g receives w[k] / sum(w of requesting members of g) of its group's words.
// Tolerance, from the credit rules, for a window in which the inputs of the mask request
// without pause and no flush or weight write falls: a member's credit is
// (w - used) - debt w, at most w, since a refill leaves at most one round. A member is
// granted only with positive credit (no debt, or its least debt just cleared by the rounds
// added) and the packet takes P words at most; a grant decided behind a partial last word
// sees the credit before that word is counted (the page's "plus one word": for a group when
// the word is another member's, for an input when it wins its own slot-1 pick), so a
// member's credit stays in [-P, w]. Rounds are added to every member at once and only when
// every requesting member is in debt, by the least debt n, so no requesting member's debt is
// below n and none loses credit to the one-round limit. Over a window with R rounds added at
// a level, member k takes R w[k] + d[k] words, d[k] the fall of its credit, |d[k]| <=
// w[k] + P. So the words of k differ from its share f = w[k] / w_sum of its level's words
// by at most (1 - f) (w[k] + P) + f sum_{j != k} (w[j] + P); input k's error in words is its
// own plus f times its group's (words_tol()). Divided by the window's words it bounds the
// share.
class funnel_wrr_model;
  localparam int unsigned MAX_SRC = 9;
  localparam int unsigned NUM_GROUPS = 3;

  int unsigned nc;
  int unsigned nt;
  int unsigned ns;
  int unsigned w[MAX_SRC];       // per-input weight
  int unsigned gw[NUM_GROUPS];   // group weights: instruction, bus, system

  function new(int unsigned nc_i, int unsigned nt_i);
    nc = nc_i;
    nt = nt_i;
    ns = nc + nt + 1;
  endfunction

  function int unsigned group_of(int unsigned k);
    if (k < nc) return 0;
    if (k < nc + nt) return 1;
    return 2;
  endfunction

  function bit group_req(int unsigned g, bit req[MAX_SRC]);
    for (int unsigned j = 0; j < ns; j++) if (req[j] && group_of(j) == g) return 1;
    return 0;
  endfunction

  function real group_share(int unsigned g, bit req[MAX_SRC]);
    real gsum = 0.0;
    if (!group_req(g, req)) return 0.0;
    for (int unsigned h = 0; h < NUM_GROUPS; h++) if (group_req(h, req)) gsum += real'(gw[h]);
    return real'(gw[g]) / gsum;
  endfunction

  // Share of input k inside its group.
  function real member_share(int unsigned k, bit req[MAX_SRC]);
    real wsum = 0.0;
    int unsigned g = group_of(k);
    if (!req[k]) return 0.0;
    for (int unsigned j = 0; j < ns; j++) if (req[j] && group_of(j) == g) wsum += real'(w[j]);
    return real'(w[k]) / wsum;
  endfunction

  function real share(int unsigned k, bit req[MAX_SRC]);
    return group_share(group_of(k), req) * member_share(k, req);
  endfunction

  // Largest error in words of group g's word count against its share of all words.
  function real group_words_tol(int unsigned g, int unsigned p, bit req[MAX_SRC]);
    real f = group_share(g, req);
    real other = 0.0;
    for (int unsigned h = 0; h < NUM_GROUPS; h++) begin
      if (h != g && group_req(h, req)) other += real'(gw[h] + p);
    end
    return (1.0 - f) * real'(gw[g] + p) + f * other;
  endfunction

  // Largest error in words of input k's word count against its share of all words.
  function real words_tol(int unsigned k, int unsigned p, bit req[MAX_SRC]);
    int unsigned g = group_of(k);
    real f = member_share(k, req);
    real other = 0.0;
    real own;
    for (int unsigned j = 0; j < ns; j++) begin
      if (j != k && req[j] && group_of(j) == g) other += real'(w[j] + p);
    end
    own = (1.0 - f) * real'(w[k] + p) + f * other;
    return own + f * group_words_tol(g, p, req);
  endfunction
endclass
