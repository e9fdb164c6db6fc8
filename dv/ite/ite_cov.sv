// ite_cov: functional coverage of the instruction encoder unit test (doc/testplan.rst, cover
// points). The testbench samples every expected item the model matched (record kind, slice
// counts, dictionary hit or miss, forwarding distances), every repeat record (REPEAT by form
// and count, SEQ_REPEAT by period and count), the period of the run left open at every
// message close by close reason, growth closes and runs continued past their count limit
// by period, every message
// (type, SYNC kind, flush flag, marker only), every close reason and the model's rule events
// (REPEAT growth close, HIT after a run of 8192, TRAP with nh = 7, suppressed SYNC_END, flush
// during an overflow, a re-enable that waited for the flush of the disable, a disable ended
// at the OVERFLOW message, a disable accepted in a cycle with every slot retiring). The
// simulator's get_coverage() returns 0, so the bins are read from the coverage data file
// (--coverage-user, +verilator+coverage+file+); the testbench also prints its own counters.
class ite_cov;
  mdl_rec_kind_e rk;
  int            nb;
  int            nt;
  bit            is_hit;
  bit            intr;
  longint        fwd_cyc;
  longint        fwd_rec;
  int            fwd_case;
  int            ins_run;
  int            prev_disc;
  bit            evicted;
  int            rep_cnt;
  int            rep_len;
  int            mtype;
  bit            sync_end;
  bit            marker;
  bit            mflush;
  int            close_reason;
  int            ev;
  int            period;
  int            run_period;

  covergroup cg_rec;
    cp_kind: coverpoint rk {
      bins hit = {RK_HIT}; bins miss = {RK_MISS}; bins trap = {RK_TRAP}; bins priv = {RK_PRIV};
    }
  endgroup

  // Dictionary hit or miss against the slice counts of the pair (for a hit, the slices the
  // pair would have needed against R).
  covergroup cg_dict;
    cp_res: coverpoint is_hit {bins miss = {0}; bins hit = {1};}
    cp_nb: coverpoint nb {bins n[] = {[0 : 4]};}
    cp_nt: coverpoint nt {bins n[] = {[0 : 4]};}
    x_res_nb: cross cp_res, cp_nb;
    x_res_nt: cross cp_res, cp_nt;
  endgroup

  covergroup cg_miss;
    cp_nb: coverpoint nb {bins n[] = {[0 : 4]};}
    cp_nt: coverpoint nt {bins n[] = {[0 : 4]};}
    x_nb_nt: cross cp_nb, cp_nt;
  endgroup

  covergroup cg_trap;
    cp_irq: coverpoint intr {bins exception = {0}; bins interrupt = {1};}
    cp_ne: coverpoint nb {bins n[] = {[0 : 4]};}
    cp_nh: coverpoint nt {bins n[] = {[0 : 4]}; bins unknown = {7};}
    x_irq_nh: cross cp_irq, cp_nh;
  endgroup

  // Forwarding from stage 3 to stage 2: a HIT on the entry written by the record just ahead
  // (fwd_rec 1: the entry being written while the HIT is compared), from a slot of the same
  // cycle (two discontinuities in one cycle), of the next cycle or later; a HIT on the entry
  // written two records back, while that record may still be in flight.
  covergroup cg_fwd;
    cp_cyc: coverpoint fwd_cyc {
      bins same_cycle = {0};
      bins prev_cycle = {1};
      bins two_cycles = {2};
      bins three_to_8 = {[3 : 8]};
      bins older = {[9 : $]};
    }
    cp_rec: coverpoint fwd_rec {
      bins prev_record = {1}; bins two_back = {2}; bins older = {[3 : $]};
    }
    cp_case: coverpoint fwd_case {
      bins ahead_same_cycle = {0};
      bins ahead_next_cycle = {1};
      bins ahead_later = {2};
      bins two_back_near = {3};
      bins two_back_later = {4};
    }
  endgroup

  // The pair just inserted by a MISS, repeated back to back: n-th HIT in a row on it.
  covergroup cg_ins_run;
    cp_run: coverpoint ins_run {bins first = {1}; bins second = {2}; bins more = {[3 : $]};}
  endgroup

  // Two discontinuities completed in one cycle: the kinds of the first and the second.
  covergroup cg_pair;
    cp_first: coverpoint prev_disc {bins hit = {1}; bins miss = {2};}
    cp_second: coverpoint is_hit {bins miss = {0}; bins hit = {1};}
    x_pair: cross cp_first, cp_second;
  endgroup

  // A MISS on the pair that the MISS just ahead evicted (its entry must no longer hit).
  covergroup cg_evict;
    cp_evicted: coverpoint evicted {bins evicted = {1};}
  endgroup

  covergroup cg_repeat;
    cp_len: coverpoint rep_len {bins one_byte = {1}; bins two_bytes = {2};}
    cp_cnt: coverpoint rep_cnt {
      bins one = {1};
      bins short_run = {[2 : 31]};
      bins max_short = {32};
      bins long_run = {[33 : 8191]};
      bins max_long = {8192};
    }
  endgroup

  // SEQ_REPEAT records: period 2 to 4 against the count (a count of 1 is written as a HIT).
  covergroup cg_seqrep;
    cp_period: coverpoint period {bins p2 = {2}; bins p3 = {3}; bins p4 = {4};}
    cp_cnt: coverpoint rep_cnt {bins two = {2}; bins mid = {[3 : 1023]}; bins max_ = {1024};}
    x_period_cnt: cross cp_period, cp_cnt;
  endgroup

  // Repeat records of every period, and the period of the run open when a message closed,
  // against the close reason (0: no run open).
  covergroup cg_fold_period;
    cp_period: coverpoint period {bins p[] = {[1 : 4]};}
  endgroup

  covergroup cg_close_run;
    cp_reason: coverpoint close_reason {
      bins full = {0}; bins idle = {1}; bins flush = {2}; bins sync = {3}; bins ovf = {4};
    }
    cp_run: coverpoint run_period {bins none = {0}; bins p[] = {[1 : 4]};}
    x_reason_run: cross cp_reason, cp_run;
  endgroup

  // A message closed because a HIT joining the open run would grow it past the free bytes
  // (period 1: count 32 to 33; 2 to 4: count 1 to 2), and a HIT that continues a run closed at
  // its count limit (it opens the next run at once), by period.
  covergroup cg_grow;
    cp_period: coverpoint period {bins p[] = {[1 : 4]};}
  endgroup

  covergroup cg_after_limit;
    cp_period: coverpoint period {bins p[] = {[1 : 4]};}
  endgroup

  covergroup cg_msg;
    cp_type: coverpoint mtype {bins sync = {1}; bins inst = {2}; bins ovf = {3};}
    cp_sync_kind: coverpoint sync_end iff (mtype == 1) {bins start = {0}; bins end_ = {1};}
    cp_marker: coverpoint marker iff (mtype == 2) {bins records = {0}; bins marker_only = {1};}
    cp_flush: coverpoint mflush;
    x_type_flush: cross cp_type, cp_flush;
  endgroup

  covergroup cg_close;
    cp_reason: coverpoint close_reason {
      bins full = {0}; bins idle = {1}; bins flush = {2}; bins sync = {3}; bins ovf = {4};
    }
  endgroup

  covergroup cg_event;
    cp_ev: coverpoint ev {
      bins rep_grow_close = {EV_REP_GROW};
      bins hit_after_8192 = {EV_HIT_AFTER_8192};
      bins trap_unknown = {EV_TRAP_UNKNOWN};
      bins sync_end_suppressed = {EV_END_SUPPRESSED};
      bins flush_in_overflow = {EV_OVF_FLUSH};
      bins marker_only = {EV_MARKER};
      bins ovf_count_range = {EV_OVF_RANGE};
      bins enable_deferred = {EV_EN_DEFER};
      bins disable_at_overflow = {EV_DIS_OVF};
      bins disable_cut_full_cycle = {EV_DIS_CUT_FULL};
    }
  endgroup

  function new();
    cg_rec = new();
    cg_dict = new();
    cg_miss = new();
    cg_trap = new();
    cg_fwd = new();
    cg_ins_run = new();
    cg_pair = new();
    cg_evict = new();
    cg_repeat = new();
    cg_seqrep = new();
    cg_fold_period = new();
    cg_close_run = new();
    cg_grow = new();
    cg_after_limit = new();
    cg_msg = new();
    cg_close = new();
    cg_event = new();
  endfunction

  function void sample_item(mdl_item_t it);
    if (it.kind != IT_REC) return;
    rk = it.rkind;
    nb = it.nb;
    nt = it.nt;
    is_hit = (rk == RK_HIT);
    cg_rec.sample();
    if (rk == RK_HIT || rk == RK_MISS) begin
      cg_dict.sample();
      if (it.prev_disc != 0) begin
        prev_disc = it.prev_disc;
        cg_pair.sample();
      end
    end
    if (rk == RK_MISS) begin
      cg_miss.sample();
      evicted = it.evicted;
      if (evicted) cg_evict.sample();
    end
    if (rk == RK_TRAP) begin
      intr = it.bytes[0][4];
      cg_trap.sample();
    end
    if (rk == RK_HIT) begin
      fwd_cyc = it.fwd_cyc;
      fwd_rec = it.fwd_rec;
      if (fwd_rec == 1) fwd_case = (fwd_cyc <= 1) ? int'(fwd_cyc) : 2;
      else if (fwd_rec == 2) fwd_case = (fwd_cyc <= 1) ? 3 : 4;
      else fwd_case = -1;
      cg_fwd.sample();
      ins_run = it.ins_run;
      if (ins_run > 0) cg_ins_run.sample();
    end
  endfunction

  // r: (period << 24) | (two-byte form << 20) | count (ite_model.fold_q)
  function void sample_repeat(int r);
    rep_cnt = r & 32'hF_FFFF;
    rep_len = r[20] ? 2 : 1;
    period = r >> 24;
    cg_fold_period.sample();
    if (period == 1) cg_repeat.sample();
    else cg_seqrep.sample();
  endfunction

  // r: (close reason << 4) | period of the run open at the close (ite_model.close_run_q)
  function void sample_close_run(int r);
    close_reason = r >> 4;
    run_period = r & 15;
    cg_close_run.sample();
  endfunction

  function void sample_grow(int p);
    period = p;
    cg_grow.sample();
  endfunction

  function void sample_after_limit(int p);
    period = p;
    cg_after_limit.sample();
  endfunction

  function void sample_msg(mdl_msg_t m);
    mtype = int'(m.mtype);
    sync_end = m.payload[0][2];
    marker = (m.nbytes == 0);
    mflush = m.flush;
    cg_msg.sample();
  endfunction

  function void sample_close(int r);
    close_reason = r;
    cg_close.sample();
  endfunction

  function void sample_event(mdl_event_e e);
    ev = int'(e);
    cg_event.sample();
  endfunction
endclass
