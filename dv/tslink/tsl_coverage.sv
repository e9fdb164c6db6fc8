// tsl_coverage: functional coverage of the cross-die timestamp link (doc/testplan.rst,
// Timestamp link, cover points), sampled by tb_tslink's scoreboard: every frame checked at
// the follower (its outcome, the kind of bad frame, the correction the offset read asks for,
// the lock state before and after as the page's state machine gives it, the sign of the
// follower's clock offset, whether the reference edge took the bench's extra synchronizer
// cycle), the link's events as the scoreboard sees them (lock, each kind of lock loss, a bad
// frame, a missing frame, a wake, a leader stop with and without a frame cut, the wrap of the
// 48-bit count while locked and a correction across it) and each run's configuration
// (TSL_PERIOD, clock offset, TSL_LOCK). Plain coverpoints and crosses only; the counts land in
// the coverage data file (Verilator --coverage-user), get_coverage() is not used.
class tsl_coverage;
  // Kinds of bad frame (cp_bad)
  localparam int unsigned BAD_NONE = 0;
  localparam int unsigned BAD_MARK = 1;
  localparam int unsigned BAD_COUNT = 2;
  localparam int unsigned BAD_CRC = 3;
  localparam int unsigned BAD_CUT = 4;
  // Correction of a good frame (cp_corr)
  localparam int unsigned CORR_NA = 0;
  localparam int unsigned CORR_STEP = 1;
  localparam int unsigned CORR_PAUSE = 2;
  localparam int unsigned CORR_NONE = 3;
  // Clock offset of the follower (cp_ppm)
  localparam int unsigned PPM_NEG = 0;
  localparam int unsigned PPM_ZERO = 1;
  localparam int unsigned PPM_POS = 2;
  // Events (cp_ev)
  localparam int unsigned EV_LOCK = 0;
  localparam int unsigned EV_LOSS_OFFSET = 1;
  localparam int unsigned EV_LOSS_MISSING = 2;
  localparam int unsigned EV_WAKE = 3;
  localparam int unsigned EV_CRC_ERR = 4;
  localparam int unsigned EV_LOST = 5;
  localparam int unsigned EV_STEP = 6;
  localparam int unsigned EV_PAUSE = 7;
  localparam int unsigned EV_WRAP_LOCKED = 8;
  localparam int unsigned EV_WRAP_STEP = 9;
  localparam int unsigned EV_WRAP_PAUSE = 10;
  localparam int unsigned EV_LSTOP_CUT = 11;
  localparam int unsigned EV_LSTOP_GAP = 12;
  localparam int unsigned EV_LEADER_WAKE = 13;

  covergroup cg_frame with function sample (
    bit good, int unsigned bad, int unsigned corr, int unsigned trans, int unsigned ppm, bit late
  );
    cp_good: coverpoint good;
    cp_bad: coverpoint bad {
      bins mark = {BAD_MARK}; bins count = {BAD_COUNT}; bins crc = {BAD_CRC}; bins cut = {BAD_CUT};
    }
    cp_corr: coverpoint corr {
      bins step = {CORR_STEP}; bins pause = {CORR_PAUSE}; bins none = {CORR_NONE};
    }
    // {state before, state after}, 2 bits each (1 search, 2 acquire, 3 locked)
    cp_trans: coverpoint trans {
      bins search_acquire = {4'b01_10};
      bins acquire_acquire = {4'b10_10};
      bins acquire_locked = {4'b10_11};
      bins locked_locked = {4'b11_11};
      bins locked_search = {4'b11_01};
      bins search_search = {4'b01_01};
    }
    cp_ppm: coverpoint ppm {bins neg = {PPM_NEG}; bins zero = {PPM_ZERO}; bins pos = {PPM_POS};}
    cp_late: coverpoint late;
    x_ppm_corr: cross cp_ppm, cp_corr;
    x_late_corr: cross cp_late, cp_corr;
  endgroup

  covergroup cg_event with function sample (int unsigned ev, int unsigned ppm);
    cp_ev: coverpoint ev {
      bins lock = {EV_LOCK};
      bins loss_offset = {EV_LOSS_OFFSET};
      bins loss_missing = {EV_LOSS_MISSING};
      bins wake = {EV_WAKE};
      bins crc_err = {EV_CRC_ERR};
      bins lost = {EV_LOST};
      bins step = {EV_STEP};
      bins pause = {EV_PAUSE};
      bins wrap_locked = {EV_WRAP_LOCKED};
      bins wrap_step = {EV_WRAP_STEP};
      bins wrap_pause = {EV_WRAP_PAUSE};
      bins leader_stop_cut = {EV_LSTOP_CUT};
      bins leader_stop_gap = {EV_LSTOP_GAP};
      bins leader_wake = {EV_LEADER_WAKE};
    }
    cp_ppm: coverpoint ppm {bins neg = {PPM_NEG}; bins zero = {PPM_ZERO}; bins pos = {PPM_POS};}
  endgroup

  // Each run's configuration: TSL_PERIOD as written to the leader and the follower, the clock
  // offset, TSL_LOCK's three fields as written.
  covergroup cg_cfg with function sample (
    int unsigned lper,
    int unsigned fper,
    int ppm_v,
    int unsigned tol,
    int unsigned loss_tol,
    int unsigned lost_max
  );
    cp_lper: coverpoint lper {
      bins below_min = {[0 : 1023]};
      bins min = {1024};
      bins mid = {[1025 : 24'hFF_FFFE]};
      bins max = {24'hFF_FFFF};
    }
    cp_fper: coverpoint fper {
      bins below_min = {[0 : 1023]};
      bins min = {1024};
      bins mid = {[1025 : 24'hFF_FFFE]};
      bins max = {24'hFF_FFFF};
    }
    cp_ppm: coverpoint ppm_v {
      bins neg_max = {-1000};
      bins neg = {[-999 : -1]};
      bins zero = {0};
      bins pos = {[1 : 999]};
      bins pos_max = {1000};
    }
    cp_tol: coverpoint tol {bins zero = {0}; bins reset = {2}; bins max = {255};}
    cp_loss_tol: coverpoint loss_tol {bins zero = {0}; bins reset = {8}; bins max = {255};}
    cp_lost_max: coverpoint lost_max {bins zero = {0}; bins reset = {2}; bins max = {15};}
  endgroup

  function new();
    cg_frame = new();
    cg_event = new();
    cg_cfg = new();
  endfunction

  static function int unsigned ppm_sign(int ppm_v);
    return (ppm_v < 0) ? PPM_NEG : (ppm_v == 0) ? PPM_ZERO : PPM_POS;
  endfunction
endclass
