// itrace_scoreboard: compares the pc sequence that itrace_decoder rebuilt from the sink with
// the retired pcs the testbench drove (exp_trace).
// Each decoded segment must be a contiguous run of the driven pcs, in order, with the same
// privilege level on every pc. A segment starts where the previous one ended, except after a
// segment that ended at an OVERFLOW (a gap is allowed there and only there) and, when
// first_free is set (wrapped buffer, trace started mid-stream), for the first segment.
// With end_at_end the last segment must end with a SYNC_END at the last driven pc (and,
// with first_free and no OVERFLOW, the decoded pcs must be exactly the driven pcs' tail).
// Without OVERFLOW and with first_free clear the decoded sequence must equal the driven one
// exactly, and the decoded traps (epc, cause, interrupt flag, handler) must equal the driven
// trap slots; with first_free set they must equal the driven traps' tail.
class itrace_scoreboard;
  int unsigned n_checked;        // sources checked
  int unsigned n_pcs;            // pcs compared

  protected function string seg_str(itrace_decoder d, int s);
    int unsigned b;
    int unsigned e;
    b = d.seg_start[s];
    e = (s + 1 < d.seg_start.size()) ? d.seg_start[s + 1] : d.pcs.size();
    return $sformatf("segment %0d (%0d pcs from %016h)", s, e - b, (e > b) ? d.pcs[b] : 64'h0);
  endfunction

  // With end_at_end, places the segments from the last one backwards: the last ends at the
  // last driven pc, each earlier one ends where the next starts unless an OVERFLOW lies
  // between them, where the latest matching run is taken. A stream that repeats itself is
  // placed at its last repetition. Unless first_free, the segments up to the first OVERFLOW
  // are placed from driven pc 0 (the trace starts at the first retired pc, doc/stream.rst,
  // When a SYNC is emitted) and the later ones are searched only after them. place[s] is -1
  // where no run matched.
  protected function void place_backward(itrace_decoder d, exp_trace x, bit first_free,
                                         ref int place[$]);
    int  stop;
    bit  gap;
    int  nfix;  // segments up to the first OVERFLOW: placed from driven pc 0
    int  lo;    // first driven pc after them
    nfix = 0;
    lo   = 0;
    if (!first_free) begin
      nfix = d.seg_start.size();
      for (int s = 0; s < d.seg_start.size() && nfix == d.seg_start.size(); s++)
      if (d.seg_end[s] == itrace_decoder::SEG_END_OVERFLOW) nfix = s + 1;
      lo = (nfix < d.seg_start.size()) ? d.seg_start[nfix] : d.pcs.size();
      for (int s = 0; s < nfix; s++) place[s] = d.seg_start[s];
    end
    stop = x.pcs.size();
    gap  = 0;
    for (int s = d.seg_start.size() - 1; s >= nfix; s--) begin
      int m;
      int at;
      m = ((s + 1 < d.seg_start.size()) ? d.seg_start[s+1] : d.pcs.size()) - d.seg_start[s];
      if (d.seg_end[s] == itrace_decoder::SEG_END_OVERFLOW) gap = 1;
      if (m == 0) continue;
      at = -1;
      if (!gap) begin
        at = stop - m;
      end else begin
        for (int j = stop - m; j >= lo && at < 0; j--) begin
          bit same;
          same = 1;
          for (int k = 0; k < m && same; k++) same = (x.pcs[j+k] == d.pcs[d.seg_start[s]+k]);
          if (same) at = j;
        end
      end
      if (at < 0) return;
      place[s] = at;
      stop = at;
      gap  = 0;
    end
  endfunction

  // Returns "" or the first mismatch.
  function string check(string who, itrace_decoder d, exp_trace x, bit first_free, bit end_at_end);
    int unsigned cur;      // next driven pc a contiguous segment must start at
    int unsigned nseg;
    bit          gap_ok;
    int          place[$];  // driven-pc index of each segment, -1 for a forward search
    nseg   = d.seg_start.size();
    cur    = 0;
    gap_ok = first_free;
    // From anywhere to the end without OVERFLOW: the decoded pcs are the driven pcs' tail
    // (this also places a trace of a stream that repeats itself).
    if (first_free && end_at_end && d.n_overflow == 0) begin
      if (d.pcs.size() > x.pcs.size())
        return $sformatf("%s: %0d pcs decoded, only %0d driven", who, d.pcs.size(), x.pcs.size());
      cur    = x.pcs.size() - d.pcs.size();
      gap_ok = 0;
    end
    place.delete();
    for (int k = 0; k < nseg; k++) place.push_back(-1);
    if (end_at_end && d.n_overflow != 0) place_backward(d, x, first_free, place);
    n_checked++;
    if (nseg == 0) begin
      if (x.pcs.size() == 0) return "";
      return $sformatf("%s: no decoded segment, %0d pcs driven", who, x.pcs.size());
    end
    for (int s = 0; s < nseg; s++) begin
      int unsigned b;
      int unsigned e;
      int unsigned m;
      int          at;
      b  = d.seg_start[s];
      e  = (s + 1 < nseg) ? d.seg_start[s + 1] : d.pcs.size();
      m  = e - b;
      at = -1;
      if (m == 0) begin
        if (d.seg_end[s] == itrace_decoder::SEG_END_OVERFLOW) gap_ok = 1;
        continue;
      end
      if (place[s] >= 0) begin
        at = place[s];
        if (at < cur || (!gap_ok && at != cur))
          return $sformatf(
            "%s: %s placed at driven pc %0d, after pc %0d without an OVERFLOW",
            who,
            seg_str(
              d, s
            ),
            at,
            cur
          );
        for (int unsigned k = 0; k < m; k++) begin
          if (x.pcs[at+k] != d.pcs[b+k])
            return $sformatf(
              "%s: pc %0d: expected %016h, got %016h (%s)",
              who,
              at + k,
              x.pcs[at+k],
              d.pcs[b+k],
              seg_str(
                d, s
              )
            );
        end
      end else if (gap_ok) begin
        // Earliest contiguous run of the driven pcs, at or after cur, equal to the segment.
        for (int unsigned j = cur; j + m <= x.pcs.size() && at < 0; j++) begin
          bit same;
          same = 1;
          for (int unsigned k = 0; k < m && same; k++) same = (x.pcs[j+k] == d.pcs[b+k]);
          if (same) at = j;
        end
        if (at < 0)
          return $sformatf(
            "%s: %s is not a run of the driven pcs after index %0d", who, seg_str(d, s), cur
          );
      end else begin
        at = cur;
        for (int unsigned k = 0; k < m; k++) begin
          if (at + k >= x.pcs.size())
            return $sformatf(
              "%s: %s runs past the %0d driven pcs", who, seg_str(d, s), x.pcs.size()
            );
          if (x.pcs[at+k] != d.pcs[b+k])
            return $sformatf(
              "%s: pc %0d: expected %016h, got %016h (%s)",
              who,
              at + k,
              x.pcs[at+k],
              d.pcs[b+k],
              seg_str(
                d, s
              )
            );
        end
      end
      for (int unsigned k = 0; k < m; k++) begin
        if (x.privs[at+k] != d.privs[b+k])
          return $sformatf(
            "%s: pc %0d (%016h): privilege expected %0d, got %0d",
            who,
            at + k,
            x.pcs[at+k],
            x.privs[at+k],
            d.privs[b+k]
          );
      end
      n_pcs += m;
      cur    = at + m;
      gap_ok = (d.seg_end[s] == itrace_decoder::SEG_END_OVERFLOW);
    end
    if (end_at_end) begin
      if (d.seg_end[nseg-1] != itrace_decoder::SEG_END_SYNC)
        return $sformatf("%s: the trace does not end with SYNC_END", who);
      if (cur != x.pcs.size())
        return $sformatf("%s: decoded trace ends at driven pc %0d of %0d", who, cur, x.pcs.size());
    end
    if (d.n_overflow == 0) begin
      int unsigned nt;
      int unsigned nx;
      int unsigned off;
      nt = d.trap_epc.size();
      // A trap driven last has no handler yet: the closing SYNC_END discards it.
      nx = x.trap_epc.size();
      if (nx != 0 && x.trap_handler[nx-1] == 0) nx--;
      // Decoded traps: the driven ones in full (from the start, to the end), their head
      // (from the start, capture stopped early), or their tail (from anywhere, to the end).
      if (nt > nx) return $sformatf("%s: %0d traps decoded, only %0d driven", who, nt, nx);
      if (!first_free && end_at_end && nt != nx)
        return $sformatf("%s: %0d traps decoded, %0d driven", who, nt, nx);
      off = first_free ? nx - nt : 0;
      for (int unsigned i = 0; i < nt && (end_at_end || !first_free); i++) begin
        if (d.trap_epc[i] != x.trap_epc[off + i] || d.trap_cause[i] != x.trap_cause[off + i] ||
            d.trap_int[i] != x.trap_int[off + i] ||
            d.trap_handler[i] != x.trap_handler[off + i])
          return $sformatf(
            {
              "%s: trap %0d: expected epc %016h cause %02h int %0d handler ",
              "%016h, got %016h %02h %0d %016h"
            },
            who,
            off + i,
            x.trap_epc[off+i],
            x.trap_cause[off+i],
            x.trap_int[off+i],
            x.trap_handler[off+i],
            d.trap_epc[i],
            d.trap_cause[i],
            d.trap_int[i],
            d.trap_handler[i]
          );
      end
    end
    return "";
  endfunction

  // Prohibited intervals (doc/stream.rst, Prohibited intervals): parts[k] are the pcs retired
  // while the source was traced, one entry per traced part, in order; between two parts the
  // source was prohibited once (its pcs retired then are in no part). The decoded stream must
  // hold exactly one segment per part, each equal to its part pc by pc, ended by a SYNC_END,
  // with exactly one PKT_PROHIBITED after each part but the last and before the next one.
  // Returns "" or the first difference.
  function string compare_parts(itrace_decoder d, const ref longint unsigned parts[$][$]);
    if (d.seg_start.size() != parts.size())
      return $sformatf(
        "%0d segments decoded, %0d traced parts driven", d.seg_start.size(), parts.size()
      );
    if (d.n_prohibited != parts.size() - 1)
      return $sformatf("%0d PKT_PROHIBITED, expected %0d", d.n_prohibited, parts.size() - 1);
    foreach (d.prohib_seg[k])
    if (d.prohib_seg[k] != k + 1)
      return $sformatf(
        "PKT_PROHIBITED %0d after %0d segments, expected %0d", k, d.prohib_seg[k], k + 1
      );
    foreach (parts[s]) begin
      int unsigned b;
      int unsigned e;
      b = d.seg_start[s];
      e = (s + 1 < d.seg_start.size()) ? d.seg_start[s+1] : d.pcs.size();
      if (d.seg_end[s] != itrace_decoder::SEG_END_SYNC && s + 1 < parts.size())
        return $sformatf("%s did not end with SYNC_END", seg_str(d, s));
      if (e - b != parts[s].size())
        return $sformatf(
          "%s: %0d pcs, the traced part has %0d", seg_str(d, s), e - b, parts[s].size()
        );
      for (int unsigned i = 0; i < parts[s].size(); i++) begin
        if (d.pcs[b+i] != parts[s][i])
          return $sformatf(
            "%s: pc %0d is %016h, driven %016h", seg_str(d, s), i, d.pcs[b+i], parts[s][i]
          );
        n_pcs++;
      end
    end
    n_checked++;
    return "";
  endfunction
endclass
