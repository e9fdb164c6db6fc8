// jtag_cov: covergroups of the debug access (doc/testplan.rst, Cover points of the debug
// access), sampled by jtag_bfm: the instruction and length of every IR scan, the status of
// every DPACC capture with the operation code shifted in, the resets the debugger drives (TRST*
// with TCK running or stopped, five TMS ones from each TAP state), and the TCK half period and
// mode (free-running or stopped between operations) of every DPACC scan. System resets and
// the cause of an ERROR are the tests' (the bench's checks count them), not this model's.
class jtag_cov;
  covergroup cg_ir with function sample (logic [4:0] code, int unsigned len);
    cp_code: coverpoint code;  // all 32 instruction codes
    cp_len: coverpoint len {bins ir5 = {5}; bins ir12 = {12};}
  endgroup

  covergroup cg_dpacc with function sample (logic [2:0] status, logic [2:0] op);
    cp_status: coverpoint status {bins ok = {3'b001}; bins busy = {3'b010}; bins error = {3'b100};}
    cp_op: coverpoint op {
      bins nop = {3'b000};
      bins read = {3'b101};
      bins write = {3'b110};
      bins undefined = {3'b001, 3'b010, 3'b011, 3'b100, 3'b111};
    }
  endgroup

  covergroup cg_reset with function sample (int unsigned kind, int unsigned from_state);
    // kind 0: TRST* with TCK running, 1: TRST* with TCK stopped, 2: five TMS ones
    cp_kind: coverpoint kind {
      bins trst_running = {0}; bins trst_stopped = {1}; bins tms = {2};
    }
    cp_from: coverpoint from_state iff (kind == 2) {bins state[] = {[0 : 15]};}
  endgroup

  covergroup cg_tck with function sample (int unsigned half_ps, bit free_run);
    cp_period: coverpoint half_ps {
      bins mhz50 = {10000};  // 50 MHz, 8:1 to the 400 MHz system clock
      bins drift = {10005};  // 20.01 ns period: drifting phase
      bins mhz1 = {500000};  // 1 MHz
    }
    cp_mode: coverpoint free_run {bins stopped = {0}; bins running = {1};}
  endgroup

  function new();
    cg_ir = new();
    cg_dpacc = new();
    cg_reset = new();
    cg_tck = new();
  endfunction
endclass
