// bus_scoreboard: compares what one tap's bus trace rebuilt from the sink (bus_decoder) with
// what the tap agent drove (axi_txn_rec records and the per-cycle channel log).
// Both sides are reduced to items: a key string that holds exactly the fields the mode in
// force carries (doc/stream.rst, "Bus records"), and, on the driven side, an ordering group
// (the system cycle in which the encoder sees the event, so events of one cycle may come in
// any order). The rebuilt items must be the driven items in group order:
// * a segment of the rebuilt trace is contiguous: it consumes the driven items in order,
//   with items of one group in any order, and no driven item may be skipped;
// * a segment may start after a gap only where the decoder restarted after an OVERFLOW (and,
//   for a trace read from a wrapped buffer, at its first segment); the driven items in the
//   gap are counted as dropped;
// * with end_at_end every driven item after the last gap must be rebuilt (the capture was
//   stopped with a flush after the traffic ended); a trace that ends in an OVERFLOW may lose
//   its tail.
// Nothing else is tolerated: an extra item, a changed field or a reordering across groups
// fails. Each rebuilt item records the driven item it matched, so that mode boundaries can be
// checked against the driven cycles (check_boundary).
class bus_scoreboard;
  typedef struct {
    string  key;     // fields that must match
    longint grp;     // driven: ordering group; rebuilt: not used
    int     seg;     // rebuilt: segment number (0, 1, ...)
    bit     resync;  // rebuilt: first item of a segment that may follow a gap
    int     tag;     // free for the caller (driven: record index; rebuilt: mode)
  } item_t;

  item_t       exp_items[$];  // driven, in any order (sorted by grp in compare)
  item_t       dec_items[$];  // rebuilt, in stream order
  int          dec_match[$];  // index into exp_sorted matched by each rebuilt item
  item_t       exp_sorted[$];
  int unsigned n_matched;
  int unsigned n_dropped;
  int unsigned n_checked;     // compare() calls that passed

  function void clear();
    exp_items.delete();
    dec_items.delete();
    dec_match.delete();
    exp_sorted.delete();
    n_matched = 0;
    n_dropped = 0;
  endfunction

  function void add_exp(string key, longint grp, int tag = 0);
    item_t it;
    it.key    = key;
    it.grp    = grp;
    it.seg    = 0;
    it.resync = 0;
    it.tag    = tag;
    exp_items.push_back(it);
  endfunction

  function void add_dec(string key, int seg, bit resync, int tag = 0);
    item_t it;
    it.key    = key;
    it.grp    = 0;
    it.seg    = seg;
    it.resync = resync;
    it.tag    = tag;
    dec_items.push_back(it);
  endfunction

  // Driven items sorted by group, stable (insertion order inside a group).
  protected function void sort_exp();
    longint ord[$];
    exp_sorted.delete();
    foreach (exp_items[i]) ord.push_back((exp_items[i].grp << 20) | longint'(i));
    ord.sort();
    foreach (ord[k]) begin
      int idx;
      idx = int'(ord[k] & 64'hF_FFFF);
      exp_sorted.push_back(exp_items[idx]);
    end
  endfunction

  protected function string group_str(int b, int e, const ref bit used[$]);
    string s;
    int    n;
    s = "";
    n = 0;
    for (int k = b; k < e && n < 4; k++) begin
      if (used[k]) continue;
      s = {s, "\n    ", exp_sorted[k].key, $sformatf(" (cycle %0d)", exp_sorted[k].grp)};
      n++;
    end
    return (s == "") ? " (none)" : s;
  endfunction

  // Returns "" or the first mismatch. who names the tap; end_at_end: see the header;
  // tail_gap: the last segment ended in an OVERFLOW.
  function string compare(string who, bit end_at_end, bit tail_gap);
    int gb[$];  // first index of each group in exp_sorted
    int ge[$];  // one past its last
    bit used[$];
    int cur;     // current group
    int lenient;  // group whose unmatched items may have been dropped (-1: none)
    sort_exp();
    dec_match.delete();
    n_matched = 0;
    n_dropped = 0;
    for (int k = 0; k < exp_sorted.size(); k++) begin
      used.push_back(0);
      if (k == 0 || exp_sorted[k].grp != exp_sorted[k-1].grp) begin
        if (k != 0) ge.push_back(k);
        gb.push_back(k);
      end
    end
    if (exp_sorted.size() != 0) ge.push_back(exp_sorted.size());
    cur = 0;
    lenient = -1;
    foreach (dec_items[i]) begin
      bit new_seg;
      int hit;
      new_seg = (i == 0) || (dec_items[i].seg != dec_items[i-1].seg);
      hit = -1;
      if (new_seg && dec_items[i].resync) begin
        // After a gap: the first driven item with this key at or after the current group.
        for (int g = cur; g < gb.size() && hit < 0; g++) begin
          for (int k = gb[g]; k < ge[g] && hit < 0; k++)
          if (!used[k] && exp_sorted[k].key == dec_items[i].key) hit = k;
          if (hit < 0) begin
            for (int k = gb[g]; k < ge[g]; k++) if (!used[k]) n_dropped++;
            for (int k = gb[g]; k < ge[g]; k++) used[k] = 1;
          end else begin
            cur = g;
            lenient = g;
          end
        end
        if (hit < 0)
          return $sformatf(
            "%s: rebuilt item %0d (segment %0d, after a restart) matches no driven item left: %s",
            who,
            i,
            dec_items[i].seg,
            dec_items[i].key
          );
      end else begin
        // Contiguous: in the current group, else the current group must be complete and the
        // item must be in the next one.
        if (cur < gb.size())
          for (int k = gb[cur]; k < ge[cur] && hit < 0; k++)
          if (!used[k] && exp_sorted[k].key == dec_items[i].key) hit = k;
        if (hit < 0) begin
          if (cur >= gb.size())
            return $sformatf(
              "%s: rebuilt item %0d (segment %0d) after every driven item: %s",
              who,
              i,
              dec_items[i].seg,
              dec_items[i].key
            );
          for (int k = gb[cur]; k < ge[cur]; k++) begin
            if (used[k]) continue;
            if (lenient != cur)
              return $sformatf(
                "%s: rebuilt item %0d (segment %0d) is %s;\n  driven and not rebuilt:%s",
                who,
                i,
                dec_items[i].seg,
                dec_items[i].key,
                group_str(
                  gb[cur], ge[cur], used
                )
              );
            used[k] = 1;
            n_dropped++;
          end
          cur++;
          if (cur < gb.size())
            for (int k = gb[cur]; k < ge[cur] && hit < 0; k++)
            if (!used[k] && exp_sorted[k].key == dec_items[i].key) hit = k;
          if (hit < 0)
            return $sformatf(
              "%s: rebuilt item %0d (segment %0d) is %s;\n  driven next:%s",
              who,
              i,
              dec_items[i].seg,
              dec_items[i].key,
              (cur < gb.size()) ? group_str(
                gb[cur], ge[cur], used
              ) : " (nothing)"
            );
        end
      end
      used[hit] = 1;
      dec_match.push_back(hit);
      n_matched++;
    end
    // What is left after the last rebuilt item.
    for (int k = 0; k < exp_sorted.size(); k++) begin
      int g;
      if (used[k]) continue;
      g = 0;
      while (g + 1 < gb.size() && gb[g+1] <= k) g++;
      if (g < cur) begin
        n_dropped++;
        continue;
      end
      if (end_at_end && !tail_gap && !(g == lenient))
        return $sformatf(
          "%s: driven item not rebuilt (after %0d rebuilt): %s (cycle %0d)",
          who,
          n_matched,
          exp_sorted[k].key,
          exp_sorted[k].grp
        );
      n_dropped++;
    end
    n_checked++;
    return "";
  endfunction

  // Driven group (cycle) of the item that rebuilt item i matched.
  function longint matched_grp(int i);
    return exp_sorted[dec_match[i]].grp;
  endfunction

  function int matched_tag(int i);
    return exp_sorted[dec_match[i]].tag;
  endfunction
endclass
