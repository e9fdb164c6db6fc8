// funnel_pwr_model: reference of the funnel's power-controller status, written from the funnel
// page (Power-controller status; Arbitration, Candidates; Formatter; Flush protocol). Stepped
// once per cycle: check() compares pwr_usable_o, pwr_tail_o and pwr_empty_o of the cycle, then
// step() records the words the bench saw taken in it (valid and ready per input, the marker).
//   pwr_usable_o, exact: usable[k] is FUN_CTRL.EN and FUN_SRC_EN[k] in force in the cycle and,
//   for a core's input, pwr_core_off_i[k] low in it (every input built; the page: "the enables
//   and pwr_core_off_i in force in that cycle").
//   pwr_tail_o, exact: tail[k] is set by a word of k other than a marker and cleared by k's
//   marker, visible from the next cycle (a register); last_data says the last item taken was
//   not a marker (a marker is taken alone, never in slot 1, so a cycle with a marker took only
//   it). Expected: usable[k] && (tail[k] || last_data && no usable j has tail[j]). With strict
//   clear (not used by tb_funnel) the value computed with the usable inputs of the cycle
//   before is accepted too, and counted (n_tail_prev).
//   pwr_empty_o: the arbiter's packet state and the formatter's contents are not visible, so
//   the bench derives them: inside a packet = a packet's first word taken and not yet its eop;
//   bytes held = a packet taken and not yet decoded whole from out (funnel_stream_chk).
//   Every cycle these exact implications hold:
//     empty_o implies pwr_empty_o; with every input usable they are equal;
//     pwr_empty_o implies no input that may start a packet (enabled, whatever pwr_core_off_i,
//     or flush busy) offers a word, no packet is open, no word was taken in the two cycles
//     before (it is then still in the skid buffer or the pack stage), out.valid is low (high:
//     a full word held), and, with a usable input, no packet taken is still inside.
//   Once no word has been taken for QUIET_TAKE cycles and out.valid has been low for
//   QUIET_OUT cycles, the skid buffer, pack stage and vector register are empty, the
//   accumulator holds less than a word and no marker point is pending (its words ahead would
//   be full words on out, and with none ahead it completes in the cycle after the pad); then
//   pwr_empty_o is predicted exactly: no offer from an input that may start a packet, no open
//   packet, and no packet inside unless no input is usable (a partial word then does not
//   count).
class funnel_pwr_model;
  localparam int unsigned MAX_SRC = 9;
  localparam longint QUIET_TAKE = 8;  // cycles: a take to its last vector in the accumulator
  localparam longint QUIET_OUT = 4;  // cycles: the vectors of a split pair appended

  int unsigned ns;
  bit          tail[MAX_SRC];  // a word other than a marker taken after the input's last marker
  bit          last_data;  // the last item taken was not a marker
  bit          last_src[MAX_SRC];  // inputs of the last cycle that took a word (not a marker)
  bit          usable_q[MAX_SRC];  // usable in the cycle before
  bit          strict;  // the enables' effect in the same cycle only (+pwr_tail_strict)
  longint      last_take;  // cycle of the last word taken
  longint      last_outv;  // last cycle with out.valid high
  // statistics
  longint      n_cycles = 0;
  longint      n_tail_ones = 0;  // cycles with some pwr_tail_o bit high
  longint      n_tail_prev = 0;  // cycles that matched with the enables of the cycle before only
  longint      n_all_rule = 0;  // cycles in which the rule for the last bytes of a disabled
                                // input made a usable input read 1
  longint      n_exact = 0;  // cycles with pwr_empty_o predicted exactly
  longint      n_exact_high = 0;  // of those, predicted high
  longint      n_pwr_only = 0;  // pwr_empty_o high while empty_o low
  longint      n_partial = 0;  // pwr_empty_o high with a packet inside (no usable input)
  longint      n_off = 0;  // cycles with a core marked off whose input is enabled or in flush
  longint      n_all_rule_off = 0;  // of the n_all_rule cycles, those in which such a core's
                                    // input took one of the last words taken

  function new(int unsigned ns_i);
    ns = ns_i;
    strict = 0;
    reset(0);
  endfunction

  // Funnel reset in cycle c: nothing taken, nothing held (as after a long idle time).
  function void reset(longint c);
    for (int k = 0; k < MAX_SRC; k++) begin
      tail[k] = 0;
      last_src[k] = 0;
      usable_q[k] = 0;  // FUN_CTRL.EN resets to 0
    end
    last_data = 0;
    last_take = c - QUIET_TAKE;
    last_outv = c - QUIET_OUT;
  endfunction

  // pwr_tail_o expected in this cycle from the takes before it; all_rule says the rule for the
  // last bytes of an input disabled since applies.
  function void exp_tail(input bit usable[MAX_SRC], output bit e[MAX_SRC], output bit all_rule);
    bit own = 0;
    for (int k = 0; k < ns; k++) if (usable[k] && tail[k]) own = 1;
    all_rule = last_data && !own;
    for (int k = 0; k < MAX_SRC; k++) e[k] = (k < ns) && usable[k] && (tail[k] || all_rule);
  endfunction

  function bit quiet(longint c, bit out_valid);
    return !out_valid && c - last_take >= QUIET_TAKE && c - last_outv >= QUIET_OUT;
  endfunction

  // Checks cycle c; returns "" or what failed. open_pkt: a packet is open (first word taken,
  // not its eop) at the start of the cycle; pending: a packet taken is not yet whole on out.
  // off[k]: input k is a core marked off (pwr_core_off_i), for the counts.
  function string check(longint c, bit usable[MAX_SRC], bit may_start[MAX_SRC],
                        bit offered[MAX_SRC], bit open_pkt, bit pending, bit out_valid, logic empty,
                        logic pwr_empty, logic [MAX_SRC-1:0] tail_dut, bit off[MAX_SRC],
                        logic [MAX_SRC-1:0] usable_dut);
    bit    e[MAX_SRC];
    bit    e_prev[MAX_SRC];
    bit    all_rule;
    bit    all_rule_prev;
    bit    now_ok = 1;
    bit    prev_ok = 1;
    bit    any_usable = 0;
    bit    all_usable = 1;
    bit    offer_ms = 0;
    bit    any_off = 0;
    bit    last_off = 0;
    int    offer_k = -1;
    string st;
    n_cycles++;
    for (int k = 0; k < ns; k++) begin
      if (usable_dut[k] !== usable[k]) begin
        st = "";
        for (int j = 0; j < ns; j++) st = {st, $sformatf("%0d", usable[ns-1-j])};
        return $sformatf(
          {
            "pwr_usable_o[%0d] %0b, expected %0d (Funnel, Power-controller status: enabled, ",
            "present and not a core marked off; usable inputs %0s, pwr_core_off_i of input: %0d)"
          },
          k,
          usable_dut[k],
          usable[k],
          st,
          off[k]
        );
      end
      if (off[k] && may_start[k]) any_off = 1;
      if (off[k] && may_start[k] && last_src[k]) last_off = 1;
    end
    if (any_off) n_off++;
    exp_tail(usable, e, all_rule);
    exp_tail(usable_q, e_prev, all_rule_prev);
    for (int k = 0; k < ns; k++) begin
      if (usable[k]) any_usable = 1;
      else all_usable = 0;
      if (offered[k] && may_start[k] && offer_k < 0) begin
        offer_ms = 1;
        offer_k = k;
      end
    end
    for (int k = 0; k < ns; k++) begin
      if (tail_dut[k] !== e[k]) now_ok = 0;
      if (tail_dut[k] !== e_prev[k]) prev_ok = 0;
    end
    for (int k = 0; k < MAX_SRC; k++) usable_q[k] = usable[k];
    if (!now_ok && prev_ok && !strict) n_tail_prev++;
    for (int k = 0; k < ns; k++) begin
      if (!now_ok && (strict || !prev_ok) && tail_dut[k] !== e[k]) begin
        st = "";
        for (int j = 0; j < ns; j++) st = {st, $sformatf(" %0d:%0d%0d", j, tail[j], usable[j])};
        return $sformatf(
          {
            "pwr_tail_o[%0d] %0b, expected %0d (Funnel, Power-controller status; input:own ",
            "tail,usable%s; last item taken %0s%0s; with the enables of the cycle before: ",
            "%0d%0s)"
          },
          k,
          tail_dut[k],
          e[k],
          st,
          last_data ? "not a marker" : "a marker or none",
          all_rule ? ", no usable input has its own tail: every usable input reads 1" : "",
          e_prev[k],
          strict ? ", not accepted (+pwr_tail_strict)" : ""
        );
      end
    end
    if (tail_dut != '0) n_tail_ones++;
    if (all_rule && any_usable) n_all_rule++;
    if (all_rule && any_usable && last_off) n_all_rule_off++;
    if ($isunknown(pwr_empty) || $isunknown(empty)) begin
      return $sformatf("pwr_empty_o %0b, empty_o %0b: not 0 or 1", pwr_empty, empty);
    end
    if (empty && !pwr_empty) return "empty_o high, pwr_empty_o low (empty_o implies pwr_empty_o)";
    if (all_usable && pwr_empty !== empty) begin
      return
        $sformatf("every input usable, pwr_empty_o %0b differs from empty_o %0b", pwr_empty, empty);
    end
    if (pwr_empty) begin
      if (offer_ms) begin
        return $sformatf(
          {
            "pwr_empty_o high while input %0d, which may start a packet (usable %0d), offers ",
            "a word"
          },
          offer_k,
          usable[offer_k]
        );
      end
      if (open_pkt) return "pwr_empty_o high while the arbiter is inside a packet";
      if (c - last_take <= 2) begin
        return $sformatf("pwr_empty_o high %0d cycles after a word was taken", c - last_take);
      end
      if (out_valid) return "pwr_empty_o high while out.valid shows a full word held";
      if (any_usable && pending) begin
        return "pwr_empty_o high with an input usable and a packet taken not yet out";
      end
      if (!empty) n_pwr_only++;
      if (pending) n_partial++;
    end
    if (quiet(c, out_valid)) begin
      bit exp = !offer_ms && !open_pkt && (!pending || !any_usable);
      n_exact++;
      if (exp) n_exact_high++;
      if (pwr_empty !== exp) begin
        return $sformatf(
          {
            "pwr_empty_o %0b, expected %0d with nothing taken for %0d cycles and out.valid ",
            "low (input offering with a possible packet start: %0d; packet open %0d; packet ",
            "inside %0d; usable input %0d)"
          },
          pwr_empty,
          exp,
          c - last_take,
          offer_k,
          open_pkt,
          pending,
          any_usable
        );
      end
    end
    return "";
  endfunction

  // Records the words taken in cycle c and out.valid.
  function void step(longint c, bit take[MAX_SRC], bit marker[MAX_SRC], bit out_valid);
    bit any = 0;
    bit mk = 0;
    for (int k = 0; k < ns; k++) begin
      if (!take[k]) continue;
      any = 1;
      if (marker[k]) begin
        mk = 1;
        tail[k] = 0;
      end else tail[k] = 1;
    end
    if (any) begin
      last_take = c;
      last_data = !mk;
      for (int k = 0; k < MAX_SRC; k++) last_src[k] = (k < ns) && take[k] && !mk;
    end
    if (out_valid) last_outv = c;
  endfunction
endclass
