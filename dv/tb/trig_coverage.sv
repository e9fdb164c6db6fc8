// trig_coverage: functional coverage of the trigger unit and the system message source at
// the top level (doc/testplan.rst, Trigger unit and System message source): comparator
// match modes crossed with sources, each with a hit and with no hit; sequencer transitions
// (previous state x new state, and arms); counter terminal counts per counter, stopping and
// reloading; trigger causes; the system source's packet types as decoded from the sink,
// with the stimulus lengths. Sampled by the tests from the model's record (what the model
// predicted and the sink confirmed). Counts land in the coverage data file (Verilator
// --coverage-user); get_coverage() is not used.
class trig_coverage;
  covergroup cg_cmp with function sample (int unsigned mode, int unsigned src, bit hit);
    cp_mode: coverpoint mode {
      bins mask = {0};
      bins in_range = {1};
      bins out_range = {2};
      bins gt = {3};
      bins lt = {4};
      bins reserved = {[5 : 7]};
    }
    cp_src: coverpoint src {
      bins pc = {0};
      bins ar = {1};
      bins aw = {2};
      bins r = {3};
      bins w = {4};
      bins reserved = {[5 : 7]};
    }
    cp_hit: coverpoint hit;
    x_mode_src: cross cp_mode, cp_src;
    x_mode_hit: cross cp_mode, cp_hit;
  endgroup

  covergroup cg_seq with function sample (int unsigned prev, int unsigned next, bit arm);
    cp_prev: coverpoint prev {bins s[] = {[0 : 3]};}
    cp_next: coverpoint next {bins s[] = {[0 : 3]};}
    cp_arm: coverpoint arm;
    x_trans: cross cp_prev, cp_next;
    x_arm_prev: cross cp_arm, cp_prev;
  endgroup

  covergroup cg_tc with function sample (int unsigned cnt, bit reload, bit chained);
    cp_cnt: coverpoint cnt {bins c[] = {[0 : 3]};}
    cp_reload: coverpoint reload;
    cp_chained: coverpoint chained;  // the counter counts another counter's terminal count
    x_cnt_reload: cross cp_cnt, cp_reload;
  endgroup

  covergroup cg_cause with function sample (bit on_final, bit on_evt, int unsigned state);
    cp_final: coverpoint on_final;
    cp_evt: coverpoint on_evt;
    cp_state: coverpoint state {bins s[] = {[0 : 3]};}
    x_cause: cross cp_final, cp_evt;
  endgroup

  covergroup cg_sys_pkt with function sample (int unsigned ptype, int unsigned len);
    cp_type: coverpoint ptype {
      bins sync = {1}; bins overflow = {3}; bins trigger = {6}; bins seq = {7}; bins swstim = {9};
    }
    cp_len: coverpoint len {bins l[] = {[1 : 4]};}
    x_type_len: cross cp_type, cp_len;
  endgroup

  function new();
    cg_cmp     = new();
    cg_seq     = new();
    cg_tc      = new();
    cg_cause   = new();
    cg_sys_pkt = new();
  endfunction

  // Every comparator of the model's configuration, with whether it hit.
  function void sample_cmp(idl_sys_model_pkg::sys_model m);
    for (int k = 0; k < idl_pkg::NUM_CMP; k++) begin
      if (!m.cmp[k].en) continue;
      cg_cmp.sample(m.cmp[k].mode, m.cmp[k].src, m.cmp_hits[k] != 0);
    end
  endfunction

  // The decoded packets of the system source: types, sequencer changes, trigger causes.
  function void sample_pkts(dts_pkt pkts[$]);
    foreach (pkts[i]) begin
      cg_sys_pkt.sample(pkts[i].ptype, pkts[i].len);
      if (pkts[i].len == 0) continue;
      if (pkts[i].ptype == 7)
        cg_seq.sample(pkts[i].payload[0][3:2], pkts[i].payload[0][1:0], pkts[i].payload[0][4]);
      if (pkts[i].ptype == 6)
        cg_cause.sample(pkts[i].payload[0][2], pkts[i].payload[0][3], pkts[i].payload[0][1:0]);
    end
  endfunction

  // Terminal counts the model counted, per counter.
  function void sample_tc(idl_sys_model_pkg::sys_model m);
    for (int c = 0; c < idl_pkg::NUM_CNT; c++) begin
      if (m.n_tc[c] == 0) continue;
      cg_tc.sample(
        c, m.cnt[c].reload,
        m.cnt[c].evt >= idl_sys_model_pkg::EVT_TC0 && m.cnt[c].evt < idl_sys_model_pkg::EVT_EXT0);
    end
  endfunction
endclass
