// fifo_async_cfg: clock and traffic settings of one dual-clock FIFO test, drawn with
// $urandom from the run's seed. kind selects the clock relation: write clock faster, read
// clock faster, or equal periods whose read clock drifts slowly in phase (its low phase is
// drift_ps longer, so the edges slide by drift_ps per cycle). Periods are whole picoseconds
// around the 400-450 MHz clocks of the block and slower.
class fifo_async_cfg;
  typedef enum int {
    KIND_WR_FAST,     // write clock faster than the read clock
    KIND_RD_FAST,     // read clock faster than the write clock
    KIND_EQUAL_DRIFT  // equal periods, slow phase drift
  } kind_e;

  kind_e       kind;
  int unsigned wr_half_ps;    // write clock high and low time
  int unsigned rd_half_ps;    // read clock high time
  int unsigned drift_ps;      // extra read clock low time
  int unsigned wr_valid_pct;  // probability of offering a word in a cycle
  int unsigned rd_ready_pct;  // probability of taking a word in a cycle
  int unsigned words;         // words written by the test

  function void draw(kind_e k, int unsigned n_words);
    int unsigned base;
    int unsigned ratio_pct;  // slow period as a percentage of the fast one
    kind      = k;
    words     = n_words;
    base      = $urandom_range(1100, 1500);  // fast half period: 333..455 MHz
    ratio_pct = $urandom_range(110, 400);
    drift_ps  = 0;
    unique case (k)
      KIND_WR_FAST: begin
        wr_half_ps = base;
        rd_half_ps = base * ratio_pct / 100;
      end
      KIND_RD_FAST: begin
        rd_half_ps = base;
        wr_half_ps = base * ratio_pct / 100;
      end
      default: begin
        wr_half_ps = base;
        rd_half_ps = base;
        drift_ps   = $urandom_range(1, 3);
      end
    endcase
    wr_valid_pct = $urandom_range(30, 100);
    rd_ready_pct = $urandom_range(30, 100);
  endfunction

  function string describe();
    return $sformatf(
      "%s wr %0d ps rd %0d ps (drift %0d ps/cycle) valid %0d%% ready %0d%% %0d words",
      kind.name(),
      2 * wr_half_ps,
      2 * rd_half_ps + drift_ps,
      drift_ps,
      wr_valid_pct,
      rd_ready_pct,
      words
    );
  endfunction
endclass
