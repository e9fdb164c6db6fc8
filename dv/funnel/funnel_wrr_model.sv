// funnel_wrr_model: expected long-run shares of the funnel's two-level deficit round robin
// (funnel page, Arbitration; register frame 2: FUN_WEIGHTn and FUN_GROUP_WEIGHT in words per
// round), written from the specification. Groups are the instruction inputs, the bus inputs
// and the system input. Inputs without a word are not candidates and cost nothing, so the
// shares are taken over the inputs that request: share() and group_share() take a mask of
// the requesting inputs (all of them in a saturated run).
// Expected value: group g receives gw[g] / sum(gw of requesting groups) of the words and
// input k of g receives w[k] / sum(w of requesting members of g) of its group's words.
// Tolerance, from the credit rules: a requesting input's credit stays in [1 - P, w] (a
// packet is granted only at a positive credit and runs to its end, P words at most; a
// refill happens only when every requesting member is at zero or below, so nothing is
// dropped). Over a window with R refills input k takes R w[k] + d[k] words, |d[k]| <=
// w[k] + P - 1, and its group R w_sum + sum(d). So the words of k differ from its share of
// its group's words by at most (1 - f) (w[k] + P - 1) + f sum_{j != k} (w[j] + P - 1),
// f = w[k] / w_sum; the same at the group level; input k's error in words is its own plus
// f times its group's (words_tol()). Divided by the window's words it bounds the share.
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
      if (h != g && group_req(h, req)) other += real'(gw[h] + p - 1);
    end
    return (1.0 - f) * real'(gw[g] + p - 1) + f * other;
  endfunction

  // Largest error in words of input k's word count against its share of all words.
  function real words_tol(int unsigned k, int unsigned p, bit req[MAX_SRC]);
    int unsigned g = group_of(k);
    real f = member_share(k, req);
    real other = 0.0;
    real own;
    for (int unsigned j = 0; j < ns; j++) begin
      if (j != k && req[j] && group_of(j) == g) other += real'(w[j] + p - 1);
    end
    own = (1.0 - f) * real'(w[k] + p - 1) + f * other;
    return own + f * group_words_tol(g, p, req);
  endfunction
endclass
