// dts_coverage: functional coverage of the instruction-trace path at the top level, sampled
// from what the testbench decoded out of the sink: packet types per source, instruction
// records (dictionary hit and miss, REPEAT, TRAP, PRIV) with their slice counts, funnel
// arbitration patterns (source of each chunk after the source of the chunk before), and the
// sink's mode, wrap and trigger state at readout. Counts land in the coverage data file
// (Verilator --coverage-user); get_coverage() is not used.
class dts_coverage;
  covergroup cg_pkt with function sample (int unsigned src, int unsigned ptype);
    cp_src: coverpoint src {bins core[] = {[0 : 3]};}
    cp_type: coverpoint ptype {bins sync = {1}; bins inst = {2}; bins overflow = {3};}
    x_src_type: cross cp_src, cp_type;
  endgroup

  covergroup cg_rec with function sample (int unsigned kind, int unsigned n0, int unsigned n1);
    cp_kind: coverpoint kind {
      bins hit = {itrace_decoder::R_HIT};
      bins repeat_ = {itrace_decoder::R_REPEAT};
      bins miss = {itrace_decoder::R_MISS};
      bins trap = {itrace_decoder::R_TRAP};
      bins priv = {itrace_decoder::R_PRIV};
    }
    cp_n0: coverpoint n0 {bins n[] = {[0 : 4]};}
    cp_n1: coverpoint n1 {bins n[] = {[0 : 4]};}
    x_kind_n0: cross cp_kind, cp_n0;
    x_kind_n1: cross cp_kind, cp_n1;
  endgroup

  covergroup cg_switch with function sample (int unsigned prev, int unsigned cur);
    cp_prev: coverpoint prev {bins src[] = {[0 : 8]};}
    cp_cur: coverpoint cur {bins src[] = {[0 : 8]};}
    x_switch: cross cp_prev, cp_cur;
  endgroup

  covergroup cg_sink with function sample (
    int unsigned mode, bit wrapped, bit triggered, bit trig_on_wrap
  );
    cp_mode: coverpoint mode {bins circular = {0}; bins stop_after = {1}; bins start_on_trig = {2};}
    cp_wrapped: coverpoint wrapped;
    cp_triggered: coverpoint triggered;
    cp_trig_on_wrap: coverpoint trig_on_wrap;
    x_mode_wrap: cross cp_mode, cp_wrapped;
  endgroup

  covergroup cg_ovf with function sample (int unsigned core, bit overflowed);
    cp_core: coverpoint core {bins core[] = {[0 : 3]};}
    cp_ovf: coverpoint overflowed;
    x_core_ovf: cross cp_core, cp_ovf;
  endgroup

  function new();
    cg_pkt    = new();
    cg_rec    = new();
    cg_switch = new();
    cg_sink   = new();
    cg_ovf    = new();
  endfunction

  function void sample_stream(stream_decoder d);
    for (int s = 0; s < 4; s++) begin
      foreach (d.pkts[s][i]) cg_pkt.sample(s, d.pkts[s][i].ptype);
    end
    for (int i = 1; i < d.chunk_src.size(); i++) cg_switch.sample(d.chunk_src[i-1], d.chunk_src[i]);
  endfunction

  function void sample_itrace(int unsigned core, itrace_decoder d);
    foreach (d.rec_kind[i]) cg_rec.sample(d.rec_kind[i], d.rec_n0[i], d.rec_n1[i]);
    cg_ovf.sample(core, d.n_overflow != 0);
  endfunction

  function void sample_sink(int unsigned mode, logic [31:0] status);
    cg_sink.sample(mode, status[1], status[2], status[5]);
  endfunction
endclass
