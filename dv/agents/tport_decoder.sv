// tport_decoder: rebuilds the funnel byte stream from a tport_capture, written from
// doc/tport.rst (Pin mapping and bit order, Framing). Inputs: the capture, the active width
// w, the framing (ctl 0 continuous, 1 control pin) and the port word width W (FUNNEL_W).
// Only cycles with clk_en high carry beats. Beat n carries stream bits n w .. n w + w - 1
// (rise beat first, pin j = bit j of the beat); stream bit 8k + i is bit i of byte k.
// Continuous framing: the capture may start at any cycle. The decoder searches the bit
// stream for the first run of at least 376 one bits ended by a 0 bit: that 0 bit is bit 0 of a
// pattern's terminator, the last byte of a port word, which gives the byte and word
// alignment. From the end of that pattern it reads word by word with the page's rule: a run
// of all-ones words ends at the first other word; when that word is 0xFF in every byte but
// its top byte, whose bit 0 is 0, and at least PW - 1 all-ones words precede it, the pattern
// is that word and the PW - 1 words before it (earlier all-ones words are data); otherwise the
// run is data. Terminators: 0x02 TP_SYNC, 0x04 TP_IDLE, 0x08 TP_TRIG (any other is an error).
// Words from a TP_IDLE to the next pattern are fill words: dropped, and each must be all
// 0x00. Words before the first pattern are not decoded (pre_words counts them, pre_nonzero
// those that are not all 0x00: zero when the capture began in the start's fill words). A
// capture without a pattern decodes nothing and leaves aligned_cyc at -1.
// Control-pin framing: a cycle with both control pins 1 holds two data beats; a cycle with
// both at 0 is an idle cycle (every data pin 0) or the trigger marker (every active pin 1 on
// both beats); control pins that differ, other 0-cycle contents, or a data word cut by a
// 0-cycle are errors. Alignment at the first 0-cycle; data beats before it are not decoded.
// Results: bytes (the data words in order), word_cyc (capture cycle of each data word's first
// beat), the patterns and markers with the number of data words before each, counts.
// End of a capture that the port did not end between words (a disable): in continuous framing
// a run of all-ones words that no word ends is left undecided (tail_ones: data words, or the
// first words of a pattern cut by the disable; the pins cannot tell); in both framings the
// bits of a word cut before its end are kept in cut_bits, not decoded.
class tport_decoder;
  localparam int unsigned PAT_BYTES = 48;  // TP_PAT_BYTES
  localparam int unsigned T_SYNC = 8'h02;
  localparam int unsigned T_IDLE = 8'h04;
  localparam int unsigned T_TRIG = 8'h08;
  localparam int unsigned RUN_MIN = 376;  // 47 x 8 one bits of a pattern
  // Kinds of a marker (pat_kind)
  localparam int unsigned K_SYNC = 0;
  localparam int unsigned K_IDLE = 1;
  localparam int unsigned K_TRIG = 2;

  int unsigned w;
  int unsigned ctl;
  int unsigned fw;       // W
  int unsigned nb;       // W / 8
  int unsigned pw;       // pattern words

  byte unsigned bytes[$];       // data words' bytes, in order
  int unsigned  word_cyc[$];    // capture cycle of the first beat of each data word
  int unsigned  pat_kind[$];    // markers in order: K_SYNC, K_IDLE, K_TRIG
  int unsigned  pat_word[$];    // data words before each marker
  int unsigned  pat_cyc[$];     // capture cycle of the marker's last beat
  int unsigned  n_words;        // data words
  int unsigned  n_fill;         // fill words (continuous) after TP_IDLE
  int unsigned  n_idle_cyc;     // idle cycles (control pin)
  int unsigned  pre_words;      // words (continuous) before the first pattern
  int unsigned  pre_nonzero;    // of those, words not all 0x00
  int unsigned  pre_beats;      // data beats (control pin) before alignment
  int unsigned  tail_ones;      // all-ones words left undecided at the end (continuous)
  bit           cut_bits[$];    // bits of a word cut before its end (last in the capture)
  int           aligned_cyc;    // capture cycle at which the decoder aligned (-1: never)
  int           trig_word;      // data words before the first trigger marker (-1: none)
  int unsigned  n_en_cycles;    // cycles with clk_en high

  function void clear();
    bytes.delete();
    word_cyc.delete();
    pat_kind.delete();
    pat_word.delete();
    pat_cyc.delete();
    n_words = 0;
    n_fill = 0;
    n_idle_cyc = 0;
    pre_words = 0;
    pre_nonzero = 0;
    pre_beats = 0;
    tail_ones = 0;
    cut_bits.delete();
    aligned_cyc = -1;
    trig_word = -1;
    n_en_cycles = 0;
  endfunction

  function string decode(tport_capture cap, int unsigned w_i, int unsigned ctl_i,
                         int unsigned fw_i);
    clear();
    w   = w_i;
    ctl = ctl_i;
    fw  = fw_i;
    nb  = fw / 8;
    pw  = PAT_BYTES / nb;
    if (cap.n_errors != 0) return {cap.name, ": ", cap.first_error};
    if (ctl != 0) return decode_ctl(cap);
    return decode_cont(cap);
  endfunction

  protected function void add_marker(int unsigned k, int unsigned cyc);
    pat_kind.push_back(k);
    pat_word.push_back(n_words);
    pat_cyc.push_back(cyc);
    if (k == K_TRIG && trig_word < 0) trig_word = int'(n_words);
  endfunction

  protected function void add_word(const ref byte unsigned wd[$], input int unsigned cyc);
    foreach (wd[i]) bytes.push_back(wd[i]);
    word_cyc.push_back(cyc);
    n_words++;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Continuous framing
  // ---------------------------------------------------------------------------------------
  protected function string decode_cont(tport_capture cap);
    bit bits[$];
    int unsigned beat_cyc[$];
    int unsigned run;
    int z;
    int unsigned p;
    int unsigned ones;
    int unsigned ones_at[$];
    bit idle;
    // Bit stream of the enabled cycles; control pins must be 0.
    foreach (cap.rise[c]) begin
      if (!cap.en[c]) continue;
      n_en_cycles++;
      if (cap.ctl[c] != 0)
        return $sformatf("cycle %0d: control pins %b in continuous framing", c, cap.ctl[c]);
      beat_cyc.push_back(c);
      for (int j = 0; j < int'(w); j++) bits.push_back(cap.rise[c][j]);
      beat_cyc.push_back(c);
      for (int j = 0; j < int'(w); j++) bits.push_back(cap.fall[c][j]);
    end
    // First run of RUN_MIN one bits ended by a 0 bit.
    z = -1;
    run = 0;
    foreach (bits[i]) begin
      if (bits[i]) begin
        run++;
      end else begin
        if (run >= RUN_MIN) begin
          z = i;
          break;
        end
        run = 0;
      end
    end
    // No pattern: nothing decoded, aligned_cyc stays -1 (the caller decides).
    if (z < 0) return "";
    if (z + 8 > bits.size()) return "the capture ends inside the first pattern's terminator";
    // Words before the first pattern (aligned now): counted, not decoded.
    // The pattern starts at z + 8 - pw W >= 0: its 376 one bits are in the capture.
    for (p = (z + 8) % fw; p + fw <= z + 8 - pw * fw; p += fw) begin
      bit nz;
      nz = 0;
      for (int unsigned b = p; b < p + fw; b++) if (bits[b]) nz = 1;
      pre_words++;
      if (nz) pre_nonzero++;
    end
    begin
      byte unsigned t;
      t = bits_byte(bits, z);
      aligned_cyc = beat_cyc[(z+7)/w];
      case (t)
        T_SYNC: add_marker(K_SYNC, aligned_cyc);
        T_IDLE: add_marker(K_IDLE, aligned_cyc);
        T_TRIG: add_marker(K_TRIG, aligned_cyc);
        default: return $sformatf("first pattern: terminator %02h", t);
      endcase
      idle = (t == T_IDLE);
    end
    p = z + 8;
    ones = 0;
    while (p + fw <= bits.size()) begin
      byte unsigned wd[$];
      bit all1;
      bit is_pat;
      wd.delete();
      for (int unsigned b = 0; b < nb; b++) wd.push_back(bits_byte(bits, p + 8 * b));
      all1 = 1;
      foreach (wd[i]) if (wd[i] != 8'hFF) all1 = 0;
      if (all1) begin
        ones++;
        ones_at.push_back(beat_cyc[p/w]);
        p += fw;
        continue;
      end
      is_pat = (ones >= pw - 1) && (wd[nb-1][0] == 1'b0);
      for (int unsigned i = 0; i + 1 < nb; i++) if (wd[i] != 8'hFF) is_pat = 0;
      begin
        // Data words of the run (all of it unless a pattern ends here).
        int unsigned nd;
        byte unsigned ff[$];
        nd = is_pat ? ones - (pw - 1) : ones;
        for (int unsigned i = 0; i < nb; i++) ff.push_back(8'hFF);
        for (int unsigned i = 0; i < nd; i++) begin
          if (idle)
            return $sformatf(
              "cycle %0d: all-ones word after TP_IDLE (fill words are 0x00)", ones_at[i]
            );
          add_word(ff, ones_at[i]);
        end
      end
      ones = 0;
      ones_at.delete();
      if (is_pat) begin
        int unsigned cyc;
        cyc = beat_cyc[(p+fw-1)/w];
        case (wd[nb-1])
          T_SYNC: begin
            add_marker(K_SYNC, cyc);
            idle = 0;
          end
          T_IDLE: begin
            add_marker(K_IDLE, cyc);
            idle = 1;
          end
          T_TRIG: begin
            add_marker(K_TRIG, cyc);
            idle = 0;
          end
          default: return $sformatf("cycle %0d: pattern terminator %02h", cyc, wd[nb-1]);
        endcase
      end else if (idle) begin
        foreach (wd[i])
        if (wd[i] != 8'h00)
          return $sformatf(
            "cycle %0d: word after TP_IDLE with byte %0d = %02h (fill is 0x00)",
            beat_cyc[p/w],
            i,
            wd[i]
          );
        n_fill++;
      end else begin
        add_word(wd, beat_cyc[p/w]);
      end
      p += fw;
    end
    tail_ones = ones;
    while (p < bits.size()) begin
      cut_bits.push_back(bits[p]);
      p++;
    end
    return "";
  endfunction

  protected function byte unsigned bits_byte(const ref bit bits[$], input int unsigned p);
    byte unsigned v;
    v = 0;
    for (int i = 0; i < 8; i++) v[i] = bits[p+i];
    return v;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Control-pin framing
  // ---------------------------------------------------------------------------------------
  protected function string decode_ctl(tport_capture cap);
    bit aligned;
    bit acc[$];
    int unsigned acc_cyc;
    logic [15:0] act;
    act = (w >= 16) ? 16'hFFFF : 16'((1 << w) - 1);
    aligned = 0;
    foreach (cap.rise[c]) begin
      if (!cap.en[c]) continue;
      n_en_cycles++;
      case (cap.ctl[c])
        2'b11: begin
          if (!aligned) begin
            pre_beats += 2;
            continue;
          end
          if (acc.size() == 0) acc_cyc = c;
          for (int j = 0; j < int'(w); j++) acc.push_back(cap.rise[c][j]);
          if (acc.size() == fw) return $sformatf("cycle %0d: a data word ends on a rise beat", c);
          for (int j = 0; j < int'(w); j++) acc.push_back(cap.fall[c][j]);
          if (acc.size() == fw) begin
            byte unsigned wd[$];
            for (int unsigned b = 0; b < nb; b++) begin
              byte unsigned v;
              for (int i = 0; i < 8; i++) v[i] = acc[8*b+i];
              wd.push_back(v);
            end
            add_word(wd, acc_cyc);
            acc.delete();
          end
        end
        2'b00: begin
          if (aligned && acc.size() != 0)
            return $sformatf(
              "cycle %0d: control pins 0 inside a data word (%0d of %0d bits)", c, acc.size(), fw
            );
          if (!aligned) aligned_cyc = c;
          aligned = 1;
          if (cap.rise[c] == 0 && cap.fall[c] == 0) begin
            n_idle_cyc++;
          end else if (cap.rise[c] == act && cap.fall[c] == act) begin
            add_marker(K_TRIG, c);
          end else begin
            return $sformatf(
              "cycle %0d: control pins 0 with data rise %h fall %h (neither idle %s",
              c,
              cap.rise[c],
              cap.fall[c],
              "nor the trigger marker)"
            );
          end
        end
        default: return $sformatf("cycle %0d: control pins differ (%b)", c, cap.ctl[c]);
      endcase
    end
    foreach (acc[i]) cut_bits.push_back(acc[i]);
    return "";
  endfunction
endclass
