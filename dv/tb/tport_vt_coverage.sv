// tport_vt_coverage: functional coverage of the trace-port tests of tport_vt_tests.svh
// (doc/testplan.rst, Trace port), for what dv/tb/tport_coverage.sv does not count. Sampled
// by those tests from what they programmed and what the capture agent decoded: the trigger
// unit's trigger marked on the port (with or without the stop after it, count zero or not)
// x framing; the replicator output used as the unfiltered reference and whether the two
// others had filters other than 0x1FF; the sync period (the 64-byte floor or another
// value) x framing, with whether a periodic sync was seen back to back with data; a
// subsystem quiesce accepted while the port drained, and resumed, x framing; tp_clk
// stopped and started with the port disabled, x framing of the capture after it.
class tport_vt_coverage;
  localparam int unsigned T_MARK = 0;  // trigger unit's trigger, marked, no stop on it
  localparam int unsigned T_STOP0 = 1;  // marked, stop after it with TP_POST_COUNT 0
  localparam int unsigned T_STOPN = 2;  // marked, stop after it with a count above 0
  localparam int unsigned P_FLOOR = 0;  // TP_SYNC_PERIOD written below 64 (stored as 64)
  localparam int unsigned P_OTHER = 1;  // any other value than the reset value

  covergroup cg_trig with function sample (int unsigned kind, int unsigned ctl);
    cp_kind: coverpoint kind {bins mark = {T_MARK}; bins stop0 = {T_STOP0}; bins stopn = {T_STOPN};}
    cp_ctl: coverpoint ctl {bins continuous = {0}; bins control_pin = {1};}
    x_kind_ctl: cross cp_kind, cp_ctl;
  endgroup

  covergroup cg_outputs with function sample (
    int unsigned ref_out, bit sram_f, bit mem_f, bit tp_f
  );
    cp_ref: coverpoint ref_out {bins sram = {0}; bins mem = {1}; bins tport = {2};}
    cp_sram: coverpoint sram_f {bins filtered = {1};}
    cp_mem: coverpoint mem_f {bins filtered = {1};}
    cp_tp: coverpoint tp_f {bins all = {0}; bins filtered = {1};}
  endgroup

  covergroup cg_period with function sample (int unsigned kind, int unsigned ctl, bit periodic);
    cp_kind: coverpoint kind {bins floor = {P_FLOOR}; bins other = {P_OTHER};}
    cp_ctl: coverpoint ctl {bins continuous = {0}; bins control_pin = {1};}
    cp_periodic: coverpoint periodic {bins seen = {1};}
    x_kind_ctl: cross cp_kind, cp_ctl;
  endgroup

  covergroup cg_quiesce with function sample (int unsigned ctl, int unsigned lw);
    cp_ctl: coverpoint ctl {bins continuous = {0}; bins control_pin = {1};}
    cp_narrow: coverpoint lw {bins one_pin = {0}; bins two_pins = {1}; bins wider = {[2 : 4]};}
  endgroup

  covergroup cg_clkstop with function sample (int unsigned ctl);
    cp_ctl: coverpoint ctl {bins continuous = {0}; bins control_pin = {1};}
  endgroup

  function new();
    cg_trig = new();
    cg_outputs = new();
    cg_period = new();
    cg_quiesce = new();
    cg_clkstop = new();
  endfunction
endclass
