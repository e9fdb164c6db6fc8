// ite_cov: functional coverage of the instruction encoder unit test. The testbench samples
// every expected item the model matched (record kind, slice counts, dictionary forwarding
// distance), every message type and every message close reason. Verilator's
// get_coverage() returns 0, so the bins are read from the coverage data file
// (--coverage-user); the testbench also prints its own counters.
class ite_cov;
  mdl_rec_kind_e rk;
  int            nb;
  int            nt;
  longint        fwd_cyc;
  longint        fwd_rec;
  int            mtype;
  int            close_reason;

  covergroup cg_rec;
    cp_kind: coverpoint rk {
      bins hit = {RK_HIT}; bins miss = {RK_MISS}; bins trap = {RK_TRAP}; bins priv = {RK_PRIV};
    }
  endgroup

  covergroup cg_miss;
    cp_nb: coverpoint nb {bins n[] = {[0 : 4]};}
    cp_nt: coverpoint nt {bins n[] = {[0 : 4]};}
    x_nb_nt: cross cp_nb, cp_nt;
  endgroup

  covergroup cg_trap;
    cp_ne: coverpoint nb {bins n[] = {[0 : 4]};}
    cp_nh: coverpoint nt {bins n[] = {[0 : 4]};}
  endgroup

  // HIT on an entry written 0 cycles before (two in one cycle), 1 cycle before, ...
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
  endgroup

  covergroup cg_msg;
    cp_type: coverpoint mtype {bins sync = {1}; bins inst = {2}; bins ovf = {3};}
  endgroup

  covergroup cg_close;
    cp_reason: coverpoint close_reason {
      bins full = {0}; bins idle = {1}; bins flush = {2}; bins sync = {3}; bins ovf = {4};
    }
  endgroup

  function new();
    cg_rec = new();
    cg_miss = new();
    cg_trap = new();
    cg_fwd = new();
    cg_msg = new();
    cg_close = new();
  endfunction

  function void sample_item(mdl_item_t it);
    if (it.kind != IT_REC) return;
    rk = it.rkind;
    nb = it.nb;
    nt = it.nt;
    cg_rec.sample();
    if (rk == RK_MISS) cg_miss.sample();
    if (rk == RK_TRAP) cg_trap.sample();
    if (rk == RK_HIT) begin
      fwd_cyc = it.fwd_cyc;
      fwd_rec = it.fwd_rec;
      cg_fwd.sample();
    end
  endfunction

  function void sample_msg(int t);
    mtype = t;
    cg_msg.sample();
  endfunction

  function void sample_close(int r);
    close_reason = r;
    cg_close.sample();
  endfunction
endclass
