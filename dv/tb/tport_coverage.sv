// tport_coverage: functional coverage of the trace port at the top level (doc/testplan.rst,
// Trace port), sampled by the tport tests from what they programmed and what the capture
// agent decoded: active width x framing of every checked capture, the port filter's kind,
// the pattern generator's pattern x counted/continuous, and how a capture ended (trigger
// marked, stop after the trigger with a zero or non-zero count, stop with flush, disable
// under traffic, reset under traffic). Counts land in the coverage data file.
class tport_coverage;
  localparam int unsigned F_ALL = 0;  // 0x1FF
  localparam int unsigned F_NONE = 1;  // 0x000
  localparam int unsigned F_SOME = 2;  // any other value
  localparam int unsigned E_FLUSH = 0;  // stop with flush
  localparam int unsigned E_TRIG0 = 1;  // stop after the trigger, count 0
  localparam int unsigned E_TRIGN = 2;  // stop after the trigger, count above 0
  localparam int unsigned E_DISABLE = 3;  // EN cleared under traffic
  localparam int unsigned E_RESET = 4;  // reset under traffic
  localparam int unsigned E_MARK = 5;  // trigger marked, no stop on it

  covergroup cg_cfg with function sample (int unsigned lw, int unsigned ctl);
    cp_w: coverpoint lw {
      bins w1 = {0}; bins w2 = {1}; bins w4 = {2}; bins w8 = {3}; bins w16 = {4};
    }
    cp_ctl: coverpoint ctl {bins continuous = {0}; bins control_pin = {1};}
    x_w_ctl: cross cp_w, cp_ctl;
  endgroup

  covergroup cg_filter with function sample (int unsigned kind, int unsigned ctl);
    cp_kind: coverpoint kind {bins all = {F_ALL}; bins none = {F_NONE}; bins some = {F_SOME};}
    cp_ctl: coverpoint ctl {bins continuous = {0}; bins control_pin = {1};}
    x_kind_ctl: cross cp_kind, cp_ctl;
  endgroup

  covergroup cg_pat with function sample (int unsigned sel, int unsigned cont);
    cp_sel: coverpoint sel {bins walk1 = {0}; bins walk0 = {1}; bins aa55 = {2}; bins ff00 = {3};}
    cp_cont: coverpoint cont {bins counted = {0}; bins continuous = {1};}
    x_sel_cont: cross cp_sel, cp_cont;
  endgroup

  covergroup cg_end with function sample (int unsigned kind, int unsigned ctl);
    cp_kind: coverpoint kind {
      bins flush = {E_FLUSH};
      bins trig0 = {E_TRIG0};
      bins trign = {E_TRIGN};
      bins disable_ = {E_DISABLE};
      bins reset_ = {E_RESET};
      bins mark = {E_MARK};
    }
    cp_ctl: coverpoint ctl {bins continuous = {0}; bins control_pin = {1};}
  endgroup

  function new();
    cg_cfg = new();
    cg_filter = new();
    cg_pat = new();
    cg_end = new();
  endfunction

  function void sample_cfg(int unsigned lw, int unsigned ctl, logic [8:0] filt);
    cg_cfg.sample(lw, ctl);
    cg_filter.sample((filt == 9'h1FF) ? F_ALL : (filt == 0) ? F_NONE : F_SOME, ctl);
  endfunction

  function void sample_pat(int unsigned sel, int unsigned cont);
    cg_pat.sample(sel, cont);
  endfunction

  function void sample_end(int unsigned kind, int unsigned ctl);
    cg_end.sample(kind, ctl);
  endfunction
endclass
