// ite_filt_cov: functional coverage of the instruction encoder's trace filters
// (doc/filter.rst, Instruction encoder). The bench samples, for every valid slot the model
// evaluated (ite_model.fs_q), each condition (range with its include and exclude hits,
// privilege level against the mask, sequencer state against the mask, start and stop hits),
// the trace decision, the off point and its reason, the on point and its PRIV, each crossed
// with the slot's position in its cycle; and the off records the checker consumed. Bins are
// read from the coverage data file (--coverage-user), as for ite_cov. The slot bins are
// slot 0 and slot 1 (RETIRE_WIDTH 1: slot 1 unreachable). Compiled in ite_tb_pkg (tb_ite) and
// at the compilation unit of tb_dts (dv/tests/filter_tests.f), so every name is qualified.
class ite_filt_cov;
  int       slot;
  bit       is_ret;
  bit       rng;
  bit       inc_hit;
  bit       exc_hit;
  bit       prv;
  int       priv;
  bit       sq;
  int       seq;
  bit       st_hit;
  bit       sp_hit;
  bit       ss_before;
  bit       on_before;
  bit       trc;
  int       offk;
  int       rsn;
  bit       onp;
  bit       onpriv;

  covergroup cg_cond;
    cp_slot: coverpoint slot {bins s0 = {0}; bins s1 = {1};}
    cp_kind: coverpoint is_ret {bins trap_slot = {0}; bins retired = {1};}
    cp_rng: coverpoint {
      inc_hit, exc_hit, rng
    } {
      bins no_range_holds = {3'b001};
      bins include_hit = {3'b101};
      bins outside_includes = {3'b000};
      bins exclude_hit = {3'b010};
      bins both_hit = {3'b110};
    }
    cp_prv: coverpoint {
      priv[1:0], prv
    } {
      bins u_pass = {3'b001};
      bins u_fail = {3'b000};
      bins s_pass = {3'b011};
      bins s_fail = {3'b010};
      bins m_pass = {3'b111};
      bins m_fail = {3'b110};
    }
    cp_seq: coverpoint {seq[1:0], sq} {bins st[] = {[0 : 7]};}
    x_slot_rng: cross cp_slot, cp_rng;
    x_slot_prv: cross cp_slot, cp_prv;
    x_slot_seq: cross cp_slot, cp_seq;
    x_kind_rng: cross cp_kind, cp_rng;
    x_kind_prv: cross cp_kind, cp_prv;
  endgroup

  // start and stop points against ss and on before the slot (retired instructions only)
  covergroup cg_ss;
    cp_slot: coverpoint slot {bins s0 = {0}; bins s1 = {1};}
    cp_pt: coverpoint {
      st_hit, sp_hit
    } {
      bins none = {2'b00}; bins stop = {2'b01}; bins start = {2'b10}; bins both = {2'b11};
    }
    cp_ss: coverpoint ss_before {bins ss0 = {0}; bins ss1 = {1};}
    cp_on: coverpoint on_before {bins off = {0}; bins on = {1};}
    x_slot_pt: cross cp_slot, cp_pt;
    x_pt_ss: cross cp_pt, cp_ss;
    x_pt_on: cross cp_pt, cp_on;
  endgroup

  // the decisions: traced, off point with its reason, on point with or without PRIV
  covergroup cg_dec;
    cp_slot: coverpoint slot {bins s0 = {0}; bins s1 = {1};}
    cp_kind: coverpoint is_ret {bins trap_slot = {0}; bins retired = {1};}
    cp_trc: coverpoint trc {bins untraced = {0}; bins traced = {1};}
    cp_off: coverpoint offk {bins none = {0}; bins stop_point = {1}; bins failing = {2};}
    cp_rsn: coverpoint rsn iff (offk != 0) {
      bins range = {idl_pkg::OFF_RANGE};
      bins stop = {idl_pkg::OFF_STOP};
      bins priv = {idl_pkg::OFF_PRIV};
      bins seq = {idl_pkg::OFF_SEQ};
    }
    cp_on: coverpoint {
      onp, onpriv
    } {
      bins none = {2'b00}; bins on_point = {2'b10}; bins on_point_priv = {2'b11};
    }
    x_slot_trc: cross cp_slot, cp_trc;
    x_slot_off: cross cp_slot, cp_off;
    x_slot_rsn: cross cp_slot, cp_rsn;
    x_slot_on: cross cp_slot, cp_on;
    x_kind_off: cross cp_kind, cp_off;  // a trap slot is never a stop point (unreachable)
  endgroup

  function new();
    cg_cond = new();
    cg_ss = new();
    cg_dec = new();
  endfunction

  function void sample (idl_model_pkg::mdl_fslot_t f);
    slot = f.slot;
    is_ret = f.is_ret;
    rng = f.rng;
    inc_hit = f.inc_hit;
    exc_hit = f.exc_hit;
    prv = f.prv;
    priv = int'(f.priv);
    sq = f.sq;
    seq = int'(f.seq);
    st_hit = f.st_hit;
    sp_hit = f.sp_hit;
    ss_before = f.ss_before;
    on_before = f.on_before;
    trc = f.trc;
    offk = f.offk;
    rsn = int'(f.rsn);
    onp = f.onp;
    onpriv = f.onpriv;
    cg_cond.sample();
    if (is_ret) cg_ss.sample();
    cg_dec.sample();
  endfunction
endclass
