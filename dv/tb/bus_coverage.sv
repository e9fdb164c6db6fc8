// bus_coverage: functional coverage of the bus trace at the top level, sampled from what the
// testbench decoded out of the sink (bus_decoder) and from what the tests programmed: the mode
// programmed per tap, the mode carried by each bus PKT_SYNC, every mode transition seen in a
// PKT_MODE marker (old mode to new mode) with its forced flag, OVERFLOW per tap and per mode,
// bus records by kind and mode, transactions by direction, burst length and response, and
// the tracker's untracked (table full) and orphan-response marks. Counts land in the coverage
// data file (Verilator --coverage-user); get_coverage() is not used.
class bus_coverage;
  // Burst length classes (beats)
  localparam int unsigned L_ONE = 0;  // one beat
  localparam int unsigned L_SHORT = 1;  // 2 to 4
  localparam int unsigned L_MID = 2;  // 5 to 16
  localparam int unsigned L_LONG = 3;  // 17 to 256

  // Mode programmed into a tap's encoder by a test (0 = encoder disabled).
  covergroup cg_prog with function sample (int unsigned tap, int unsigned mode);
    cp_tap: coverpoint tap {bins tap[] = {[0 : 3]};}
    cp_mode: coverpoint mode {
      bins off = {0}; bins fc = {1}; bins ft = {2}; bins bc = {3}; bins bt = {4}; bins mt = {5};
    }
    x_tap_mode: cross cp_tap, cp_mode;
  endgroup

  // Mode announced by a bus PKT_SYNC.
  covergroup cg_sync with function sample (int unsigned tap, int unsigned mode);
    cp_tap: coverpoint tap {bins tap[] = {[0 : 3]};}
    cp_mode: coverpoint mode {
      bins fc = {1}; bins ft = {2}; bins bc = {3}; bins bt = {4}; bins mt = {5};
    }
    x_tap_mode: cross cp_tap, cp_mode;
  endgroup

  // Mode transitions seen in the stream (PKT_MODE: the mode in force before it, the new mode,
  // the forced flag).
  covergroup cg_trans with function sample (int unsigned from, int unsigned to, bit forced);
    cp_from: coverpoint from {
      bins fc = {1}; bins ft = {2}; bins bc = {3}; bins bt = {4}; bins mt = {5};
    }
    cp_to: coverpoint to {
      bins fc = {1}; bins ft = {2}; bins bc = {3}; bins bt = {4}; bins mt = {5};
    }
    cp_forced: coverpoint forced;
    x_from_to: cross cp_from, cp_to;
    x_to_forced: cross cp_to, cp_forced;
  endgroup

  // OVERFLOW packets per tap and the mode in force when they came.
  covergroup cg_ovf with function sample (int unsigned tap, int unsigned mode);
    cp_tap: coverpoint tap {bins tap[] = {[0 : 3]};}
    cp_mode: coverpoint mode {
      bins fc = {1}; bins ft = {2}; bins bc = {3}; bins bt = {4}; bins mt = {5};
    }
    x_tap_mode: cross cp_tap, cp_mode;
  endgroup

  // Transactions rebuilt from the stream: direction, burst length class, response, mode.
  covergroup cg_txn with function sample (
    bit write, int unsigned len_class, int unsigned resp, int unsigned mode
  );
    cp_dir: coverpoint write;
    cp_len: coverpoint len_class {
      bins one = {L_ONE}; bins short_ = {L_SHORT}; bins mid = {L_MID}; bins long_ = {L_LONG};
    }
    cp_resp: coverpoint resp {
      bins okay = {0}; bins exokay = {1}; bins slverr = {2}; bins decerr = {3};
    }
    cp_mode: coverpoint mode {
      bins fc = {1}; bins ft = {2}; bins bc = {3}; bins bt = {4}; bins mt = {5};
    }
    x_dir_len: cross cp_dir, cp_len;
    x_dir_mode: cross cp_dir, cp_mode;
    x_dir_resp: cross cp_dir, cp_resp;
  endgroup

  // Records of a bus source by kind (bus_decoder record kinds) and mode.
  covergroup cg_rec with function sample (int unsigned kind, int unsigned mode);
    cp_kind: coverpoint kind {bins k[] = {[0 : 15]};}
    cp_mode: coverpoint mode {
      bins fc = {1}; bins ft = {2}; bins bc = {3}; bins bt = {4}; bins mt = {5};
    }
    x_kind_mode: cross cp_kind, cp_mode;
  endgroup

  // Tracker marks: a transaction untracked because the table was full, an orphan response.
  covergroup cg_mark with function sample (bit write, bit untracked, bit orphan);
    cp_dir: coverpoint write;
    cp_untracked: coverpoint untracked {bins seen = {1};}
    cp_orphan: coverpoint orphan {bins seen = {1};}
    x_dir_untracked: cross cp_dir, cp_untracked;
    x_dir_orphan: cross cp_dir, cp_orphan;
  endgroup

  // Sources granted one after the other by the funnel, bus and instruction sources together.
  covergroup cg_switch with function sample (int unsigned prev, int unsigned cur);
    cp_prev: coverpoint prev {bins core = {[0 : 3]}; bins tap[] = {[4 : 7]};}
    cp_cur: coverpoint cur {bins core = {[0 : 3]}; bins tap[] = {[4 : 7]};}
    x_switch: cross cp_prev, cp_cur;
  endgroup

  function new();
    cg_prog   = new();
    cg_sync   = new();
    cg_trans  = new();
    cg_ovf    = new();
    cg_txn    = new();
    cg_rec    = new();
    cg_mark   = new();
    cg_switch = new();
  endfunction

  function int unsigned len_class(int unsigned beats);
    if (beats <= 1) return L_ONE;
    if (beats <= 4) return L_SHORT;
    if (beats <= 16) return L_MID;
    return L_LONG;
  endfunction

  function void sample_prog(int unsigned tap, int unsigned mode);
    cg_prog.sample(tap, mode);
  endfunction

  function void sample_sync(int unsigned tap, int unsigned mode);
    cg_sync.sample(tap, mode);
  endfunction

  function void sample_trans(int unsigned from, int unsigned to, bit forced);
    cg_trans.sample(from, to, forced);
  endfunction

  function void sample_ovf(int unsigned tap, int unsigned mode);
    cg_ovf.sample(tap, mode);
  endfunction

  function void sample_txn(bit write, int unsigned beats, int unsigned resp, int unsigned mode);
    cg_txn.sample(write, len_class(beats), resp, mode);
  endfunction

  function void sample_rec(int unsigned kind, int unsigned mode);
    cg_rec.sample(kind, mode);
  endfunction

  function void sample_mark(bit write, bit untracked, bit orphan);
    cg_mark.sample(write, untracked, orphan);
  endfunction

  function void sample_switches(stream_decoder d);
    for (int i = 1; i < d.chunk_src.size(); i++) begin
      if (d.chunk_src[i-1] < 4 && d.chunk_src[i] < 4) continue;
      if (d.chunk_src[i-1] > 7 || d.chunk_src[i] > 7) continue;
      cg_switch.sample(d.chunk_src[i-1], d.chunk_src[i]);
    end
  endfunction
endclass
