// auth_cov: cover points of the debug authentication tests (doc/testplan.rst, Debug
// authentication), sampled by test_auth_base and the gating tests, written to each run's
// coverage file (--coverage-user):
// * submit: level requested x outcome x host; consecutive failures after the submission;
// * challenge: host x a repeated value discarded before the nonce;
// * refused: kind of refused command;
// * denied: frame of a debug-access operation refused by the lock x read or write; the kind of
//   refusal (locked read, locked write, non-invasive frame-6 write, policy write per level);
// * status: each status flag seen set (RNG_WAIT, BUSY, LOCKOUT, CMD_ERR, RNG_REPEAT);
// * lockout: exponent e of a lock-out delay (0 to 3, 4 to 14, the cap 15);
// * gate: what an enable low met (invasive: commands to running cores, an open handshake, a
//   self-halted core, a step in each of its phases; non-invasive: a traced source, a source
//   off by its register, running monitors, enabled comparators, a bus encoder with traffic,
//   an enable back before its PKT_PROHIBITED, an enable low from reset);
// * sat: each saturation reached (AUTH_DENIED, F, the total, F held at 65535, the exponent);
// * lkend: each lock-out boundary checked to the cycle, on either side (first cycle of the
//   lock-out, a unit boundary of AUTH_LOCKOUT_LEFT, the end).
class auth_cov;
  typedef enum int {
    RF_MULTI,
    RF_BUSY,
    RF_LOCKOUT,
    RF_NO_NONCE,
    RF_LEVEL0,
    RF_LEVEL3,
    RF_OTHER
  } refused_e;

  int unsigned lvl;
  bit          ok;
  bit          host_jtag;
  int unsigned fails;
  bit          rep;
  int unsigned rf;         // refused_e
  int unsigned frame;
  bit          we;
  int unsigned cur_level;
  bit          st_rng_wait;
  bit          st_busy;
  bit          st_lockout;
  bit          st_cmd_err;
  bit          st_repeat;
  int unsigned expo;
  int unsigned deny_kind;  // 0 locked read, 1 locked write, 2 non-invasive frame-6 write,
                           // 3, 4, 5 policy write at level 0, 1, 2
  int unsigned gate;       // GATE_* below

  covergroup cg_submit;
    cp_lvl: coverpoint lvl {bins l[] = {[1 : 2]};}
    cp_ok: coverpoint ok;
    cp_host: coverpoint host_jtag;
    cp_fails: coverpoint fails {bins f0 = {0}; bins f[] = {[1 : 4]}; bins more = {[5 : 65535]};}
    x_lvl_ok_host: cross cp_lvl, cp_ok, cp_host;
  endgroup

  covergroup cg_challenge;
    cp_host: coverpoint host_jtag;
    cp_rep: coverpoint rep;
    x_host_rep: cross cp_host, cp_rep;
  endgroup

  covergroup cg_refused;
    cp_rf: coverpoint rf {bins k[] = {[RF_MULTI : RF_OTHER]};}
  endgroup

  covergroup cg_denied;
    cp_frame: coverpoint frame {
      bins f[] = {[1 : 10]};
      bins resv = {[12 : 15]};
      bins core = {[16 : 19]};
      bins bte = {[20 : 23]};
      bins pmu = {[24 : 27]};
    }
    cp_we: coverpoint we;
    // refusal kinds that the level table allows: locked read or write, non-invasive write
    // of frame 6, policy write at each level
    cp_kind: coverpoint deny_kind {
      bins k[] = {[0 : 5]};
    }
    x_frame_we: cross cp_frame, cp_we;
  endgroup

  covergroup cg_status;
    cp_rng_wait: coverpoint st_rng_wait;
    cp_busy: coverpoint st_busy;
    cp_lockout: coverpoint st_lockout;
    cp_cmd_err: coverpoint st_cmd_err;
    cp_repeat: coverpoint st_repeat;
  endgroup

  covergroup cg_lockout;
    cp_e: coverpoint expo {bins e[] = {[0 : 3]}; bins more = {[4 : 14]}; bins cap = {15};}
  endgroup

  // What an enable low met: invasive with commands and pulses to running cores, with an open
  // halt handshake, with a core that halted by itself; non-invasive with a traced source, with
  // a source off by its register.
  localparam int unsigned GATE_INV_CMD = 0;
  localparam int unsigned GATE_INV_OPEN = 1;
  localparam int unsigned GATE_INV_SELF = 2;
  localparam int unsigned GATE_NI_TRACED = 3;
  localparam int unsigned GATE_NI_OFF = 4;
  localparam int unsigned GATE_NI_MON = 5;  // running performance monitors
  localparam int unsigned GATE_NI_CMP = 6;  // enabled trigger comparators
  localparam int unsigned GATE_NI_BUS_TRAFFIC = 7;  // a bus encoder on, traffic running
  localparam int unsigned GATE_NI_EARLY = 8;  // back before its PKT_PROHIBITED
  localparam int unsigned GATE_NI_RESET = 9;  // low from reset
  localparam int unsigned GATE_INV_STEP_RESUME = 10;  // a step's resume handshake open
  localparam int unsigned GATE_INV_STEP_RUN = 11;  // a step running, no halt requested
  localparam int unsigned GATE_INV_STEP_HALT = 12;  // a step's halt handshake open

  covergroup cg_gate;
    cp_gate: coverpoint gate {bins g[] = {[GATE_INV_CMD : GATE_INV_STEP_HALT]};}
  endgroup

  // Saturations reached (test_auth_sat)
  localparam int unsigned SAT_DENIED = 0;
  localparam int unsigned SAT_FAILS = 1;
  localparam int unsigned SAT_TOTAL = 2;
  localparam int unsigned SAT_FAILS_HELD = 3;  // a failure at F 65535
  localparam int unsigned SAT_EXP = 4;  // e capped at 15
  int unsigned sat;

  covergroup cg_sat;
    cp_sat: coverpoint sat {bins s[] = {[SAT_DENIED : SAT_EXP]};}
  endgroup

  // Lock-out boundaries checked to the cycle (test_auth_lkend): boundary x side (0 the last
  // cycle before it, 1 the first cycle after it)
  localparam int unsigned LK_START = 0;
  localparam int unsigned LK_UNIT = 1;
  localparam int unsigned LK_END = 2;
  int unsigned lk_where;
  bit          lk_after;

  covergroup cg_lkend;
    cp_where: coverpoint lk_where {bins w[] = {[LK_START : LK_END]};}
    cp_after: coverpoint lk_after;
    x_where_after: cross cp_where, cp_after;
  endgroup

  function new();
    cg_submit = new();
    cg_challenge = new();
    cg_refused = new();
    cg_denied = new();
    cg_status = new();
    cg_lockout = new();
    cg_gate = new();
    cg_sat = new();
    cg_lkend = new();
  endfunction

  function void sample_submit(int unsigned l, bit o, bit j, int unsigned f);
    lvl = l;
    ok = o;
    host_jtag = j;
    fails = f;
    cg_submit.sample();
  endfunction

  function void sample_challenge(bit j, bit r);
    host_jtag = j;
    rep = r;
    cg_challenge.sample();
  endfunction

  function void sample_refused(string what);
    rf = int'(RF_OTHER);
    if (what == "multi") rf = int'(RF_MULTI);
    if (what == "busy") rf = int'(RF_BUSY);
    if (what == "lockout") rf = int'(RF_LOCKOUT);
    if (what == "no nonce") rf = int'(RF_NO_NONCE);
    if (what == "level 0") rf = int'(RF_LEVEL0);
    if (what == "level 3") rf = int'(RF_LEVEL3);
    cg_refused.sample();
  endfunction

  function void sample_denied(logic [16:0] addr, bit w, int unsigned l);
    frame = addr[16:12];
    we = w;
    cur_level = l;
    if (addr[16:12] == 11 && addr[11:6] == 1) deny_kind = 3 + l;  // policy write
    else if (l == 1) deny_kind = 2;
    else deny_kind = w ? 1 : 0;
    cg_denied.sample();
  endfunction

  function void sample_status(logic [31:0] s);
    st_rng_wait = s[6];
    st_busy = s[7];
    st_lockout = s[8];
    st_cmd_err = s[11];
    st_repeat = s[12];
    cg_status.sample();
  endfunction

  function void sample_lockout(int unsigned e);
    expo = e;
    cg_lockout.sample();
  endfunction

  function void sample_gate(int unsigned g);
    gate = g;
    cg_gate.sample();
  endfunction

  function void sample_sat(int unsigned s);
    sat = s;
    cg_sat.sample();
  endfunction

  function void sample_lkend(int unsigned w, bit after);
    lk_where = w;
    lk_after = after;
    cg_lkend.sample();
  endfunction
endclass
