// funnel_wrr_model: expected long-run shares of the funnel's two-level weighted round robin
// with every input always loaded (doc/registers.rst frame 2: FUN_WEIGHTn words per round,
// FUN_GROUP_WEIGHT per group; groups are the instruction inputs, the bus inputs and the
// system input). Weights count words and deficit carries over, so over a long window group
// g receives gw[g] / sum(gw) of the words and input k of group g receives w[k] / sum of the
// weights in g of its group's words.
// Tolerance: with deficit carried over, the words an input has received after any number of
// rounds differ from its ideal share by at most its quantum plus one packet at each level
// (a grant is held to the end of a packet). A window that starts and ends mid-round adds
// that error at both ends, so the bound on input k's word count is
// 2 * (w[k] + gw[g] + 2 * P), with P the largest packet in words; tolerance() returns that
// bound as a share of the window's words.
class funnel_wrr_model;
  localparam int unsigned MAX_SRC = 9;

  int unsigned nc;
  int unsigned nt;
  int unsigned ns;
  int unsigned w[MAX_SRC];   // per-input weight
  int unsigned gw[3];        // group weights: instruction, bus, system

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

  function real share(int unsigned k);
    real gsum = 0.0;
    real wsum = 0.0;
    int unsigned g = group_of(k);
    for (int unsigned i = 0; i < 3; i++) gsum += real'(gw[i]);
    for (int unsigned j = 0; j < ns; j++) if (group_of(j) == g) wsum += real'(w[j]);
    return (real'(gw[g]) / gsum) * (real'(w[k]) / wsum);
  endfunction

  function real tolerance(int unsigned k, int unsigned max_pkt_words, longint window_words);
    real bound = 2.0 * real'(w[k] + gw[group_of(k)] + 2 * max_pkt_words);
    return bound / real'(window_words);
  endfunction
endclass
