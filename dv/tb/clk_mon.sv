// clk_mon: clock monitor of tb_dts. Counts the rising edges of up to MAX_CLKS clocks (the
// block's root input clocks and TCK, and every gated clock inside the block, connected by
// tb_dts through hierarchical references to the gate outputs) over a window that a test opens
// and closes, and measures every high pulse inside the window: a pulse shorter than
// min_high_ps of its clock (a glitch of a gate) is counted and kept as the shortest seen.
// Window API for the classes (virtual clk_mon): set_name, set_root and set_min_high (tb_dts,
// at time 0), start, stop, count, count_of, index_of, short_pulses, n_clocks, is_root,
// gated_edges, report. The counters only move between start and stop. Clock k is named
// names[k]; a root clock (an input clock of the block, or TCK) is marked; every other named
// clock is a clock the block gates. Inputs with no name are not used.
interface clk_mon #(
  parameter int unsigned MAX_CLKS = 128  // clocks watched, at most
) (
  input logic [MAX_CLKS-1:0] clks  // clocks watched
);
  // Initialized at declaration (before any initial block, and not randomized at start).
  string       names[MAX_CLKS];
  bit          root[MAX_CLKS] = '{default: 1'b0};  // an input clock of the block
  longint      cnt[MAX_CLKS];        // rising edges in the window
  longint      n_short[MAX_CLKS];    // high pulses shorter than min_high_ps[k]
  time         shortest[MAX_CLKS];   // shortest high pulse in the window
  time         min_high_ps[MAX_CLKS] = '{default: 0};  // shortest legal high pulse (0: none)
  time         rise_t[MAX_CLKS];
  bit          rise_seen[MAX_CLKS] = '{default: 1'b0};  // a rising edge in the window
  int unsigned n_used = 0;            // clocks named (indices 0 .. n_used - 1)
  bit          armed = 1'b0;          // the window is open
  time         t_start;
  time         t_stop;

  for (genvar k = 0; k < MAX_CLKS; k++) begin : g_clk
    always @(posedge clks[k]) begin
      if (armed) begin
        cnt[k]++;
        rise_t[k]    = $time;
        rise_seen[k] = 1;
      end
    end
    always @(negedge clks[k]) begin
      if (armed && rise_seen[k]) begin
        time w;
        w = $time - rise_t[k];
        if (w < shortest[k]) shortest[k] = w;
        if (min_high_ps[k] != 0 && w < min_high_ps[k]) n_short[k]++;
      end
    end
  end

  // Names clock k (tb_dts, time 0); the clocks in use are 0 .. n_clocks() - 1.
  function automatic void set_name(int k, string name);
    names[k] = name;
    if (k + 1 > int'(n_used)) n_used = k + 1;
  endfunction

  function automatic void set_root(int k);
    root[k] = 1;
  endfunction

  function automatic bit is_root(int k);
    return root[k];
  endfunction

  function automatic void set_min_high(int k, time ps);
    min_high_ps[k] = ps;
  endfunction

  function automatic int n_clocks();
    return n_used;
  endfunction

  // Opens the window: every count starts at 0.
  function automatic void start();
    for (int k = 0; k < MAX_CLKS; k++) begin
      cnt[k]       = 0;
      n_short[k]   = 0;
      shortest[k]  = '1;
      rise_seen[k] = 0;
    end
    t_start = $time;
    armed   = 1;
  endfunction

  // Closes the window: the counts hold until the next start.
  function automatic void stop();
    armed  = 0;
    t_stop = $time;
  endfunction

  function automatic longint count(int k);
    return cnt[k];
  endfunction

  function automatic longint short_pulses(int k);
    return n_short[k];
  endfunction

  // Index of the clock named name, -1 when none is.
  function automatic int index_of(string name);
    for (int k = 0; k < int'(n_used); k++) if (names[k] == name) return k;
    return -1;
  endfunction

  // Edges of the clock named name; -1 when no clock has that name (the caller fails).
  function automatic longint count_of(string name);
    int k;
    k = index_of(name);
    if (k < 0) return -1;
    return cnt[k];
  endfunction

  // Edges of every gated (not root) clock in the window, summed; names lists those with edges.
  function automatic longint gated_edges(output string names_seen);
    longint n;
    n = 0;
    names_seen = "";
    for (int k = 0; k < int'(n_used); k++) begin
      if (root[k] || names[k] == "" || cnt[k] == 0) continue;
      n += cnt[k];
      names_seen = {names_seen, " ", names[k], $sformatf("(%0d)", cnt[k])};
    end
    return n;
  endfunction

  // One line per clock: name, edges, short pulses.
  function automatic string report();
    string s;
    s = $sformatf("clk_mon window %0t .. %0t:", t_start, t_stop);
    for (int k = 0; k < int'(n_used); k++)
    if (names[k] != "")
      s = {
        s,
        $sformatf(
          "\n  %-40s %0d edges, %0d short pulses%s",
          names[k],
          cnt[k],
          n_short[k],
          root[k] ? " (root)" : ""
        )
      };
    return s;
  endfunction
endinterface
