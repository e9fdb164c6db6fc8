// ts_cov: functional coverage of tb_ts, the timestamp's cover points of doc/testplan.rst.
// cg_rx is sampled at every change of a receiver's value (destination kind, step of one
// count or more), cg_ev at every generator, register or reset event of the tests. Verilator's
// get_coverage() returns 0: the bins are read from the coverage data file (--coverage-user),
// and the tests check the same points with the counters of cover_event.
localparam int EV_LOAD_RUN = 0;  // LOAD with EN set: counting goes on from the load value
localparam int EV_LOAD_DIS = 1;  // LOAD with EN clear: the count holds the load value
localparam int EV_CARRY24 = 2;  // carry from the low 24-bit half into the high half
localparam int EV_CARRY32 = 3;  // carry into bit 32 (TS_VALUE_LO to TS_VALUE_HI)
localparam int EV_WRAP48 = 4;  // wrap of the 48-bit count
localparam int EV_EN_OFF = 5;  // TS_CTRL.EN cleared
localparam int EV_STOP = 6;  // stop_i pulse
localparam int EV_SPLIT_READ = 7;  // TS_VALUE_LO read before a carry into bit 32, HI after it
localparam int EV_CTRL_STRB = 8;  // TS_CTRL written with byte 0 not strobed
localparam int EV_RO_WRITE = 9;  // write to TS_VALUE_LO or TS_VALUE_HI
localparam int EV_UNMAPPED = 10;  // access to an unmapped offset
localparam int EV_REQ_HELD = 11;  // req held into the cycle after ack
localparam int EV_GEN_RESET = 12;  // generator reset while the receivers run
localparam int EV_RX_RESET = 13;  // one receiver reset while the generator runs
localparam int EV_BOTH_RESET = 14;  // generator and receivers reset together
localparam int EV_N = 15;

int ev_cnt[EV_N] = '{default: 0};

covergroup cg_rx with function sample (int kind, int step);
  cp_kind: coverpoint kind {
    bins core = {DK_CORE};
    bins drift = {DK_DRIFT};
    bins equal = {DK_EQUAL};
    bins slow = {DK_SLOW};
    bins fast = {DK_FAST};
    bins ratio = {DK_RATIO};
  }
  cp_step: coverpoint step {bins one = {1}; bins more = {2};}
endgroup

covergroup cg_ev with function sample (int ev);
  cp_ev: coverpoint ev {
    bins load_running = {EV_LOAD_RUN};
    bins load_disabled = {EV_LOAD_DIS};
    bins carry24 = {EV_CARRY24};
    bins carry32 = {EV_CARRY32};
    bins wrap48 = {EV_WRAP48};
    bins en_off = {EV_EN_OFF};
    bins stop = {EV_STOP};
    bins split_read = {EV_SPLIT_READ};
    bins ctrl_strobe_off = {EV_CTRL_STRB};
    bins ro_write = {EV_RO_WRITE};
    bins unmapped = {EV_UNMAPPED};
    bins req_held = {EV_REQ_HELD};
    bins gen_reset = {EV_GEN_RESET};
    bins rx_reset = {EV_RX_RESET};
    bins both_reset = {EV_BOTH_RESET};
  }
endgroup

cg_rx cg_rx_i = new();
cg_ev cg_ev_i = new();

function automatic void cover_event(int ev);
  ev_cnt[ev]++;
  cg_ev_i.sample(ev);
endfunction
