// dts_coverage: functional coverage of the instruction-trace path at the top level, sampled
// from what the testbench decoded out of the sink: packet types per source (SYNC_START and
// SYNC_END apart), instruction records (dictionary hit and miss, REPEAT, TRAP, PRIV) with
// their slice counts, message close reasons (from the reference model), funnel arbitration
// patterns (source of each chunk after the source of the chunk before, and chunk lengths in
// packets and bytes), the sink's mode, wrap and trigger state at readout, where a trigger
// landed against the wrap cycle, and readout during capture. Counts land in the coverage
// data file (Verilator --coverage-user); get_coverage() is not used.
class dts_coverage;
  // Packet kinds of an instruction source
  localparam int unsigned K_SYNC_START = 0;
  localparam int unsigned K_SYNC_END = 1;
  localparam int unsigned K_INST = 2;
  localparam int unsigned K_OVERFLOW = 3;
  // Trigger position against the wrap cycle
  localparam int unsigned T_BEFORE_WRAP = 0;  // record on the first pass
  localparam int unsigned T_ON_WRAP = 1;  // SINK_STATUS[5]
  localparam int unsigned T_AFTER_WRAP = 2;  // record with the wrapped flag, not on the cycle

  covergroup cg_pkt with function sample (int unsigned src, int unsigned kind);
    cp_src: coverpoint src {bins core[] = {[0 : 3]};}
    cp_kind: coverpoint kind {
      bins sync_start = {K_SYNC_START};
      bins sync_end = {K_SYNC_END};
      bins inst = {K_INST};
      bins overflow = {K_OVERFLOW};
    }
    x_src_kind: cross cp_src, cp_kind;
  endgroup

  covergroup cg_rec with function sample (int unsigned kind);
    cp_kind: coverpoint kind {
      bins hit = {itrace_decoder::R_HIT};
      bins repeat_ = {itrace_decoder::R_REPEAT};
      bins miss = {itrace_decoder::R_MISS};
      bins trap = {itrace_decoder::R_TRAP};
      bins priv = {itrace_decoder::R_PRIV};
    }
  endgroup

  // Slice counts of the records that carry addresses: MISS (branch, target) and TRAP (epc,
  // handler; no handler slice when a handler's first instruction traps to itself).
  covergroup cg_slices with function sample (int unsigned kind, int unsigned n0, int unsigned n1);
    cp_kind: coverpoint kind {
      bins miss = {itrace_decoder::R_MISS}; bins trap = {itrace_decoder::R_TRAP};
    }
    cp_n0: coverpoint n0 {bins n[] = {[0 : 4]};}
    cp_n1: coverpoint n1 {bins n[] = {[0 : 4]};}
    x_kind_n0: cross cp_kind, cp_n0;
    x_kind_n1: cross cp_kind, cp_n1;
  endgroup

  covergroup cg_close with function sample (int unsigned reason);
    cp_reason: coverpoint reason {
      bins full = {0};
      bins idle = {1};
      bins flush = {2};
      bins before_sync = {3};
      bins before_overflow = {4};
    }
  endgroup

  // Sources: the cores only; the bus and system sources are not built yet.
  covergroup cg_switch with function sample (int unsigned prev, int unsigned cur);
    cp_prev: coverpoint prev {bins core[] = {[0 : 3]};}
    cp_cur: coverpoint cur {bins core[] = {[0 : 3]};}
    x_switch: cross cp_prev, cp_cur;
  endgroup

  covergroup cg_chunk with function sample (
    int unsigned src, int unsigned npkts, int unsigned nbytes
  );
    cp_src: coverpoint src {bins core[] = {[0 : 3]};}
    cp_npkts: coverpoint npkts {
      bins one = {1}; bins two = {2}; bins three_to_seven = {[3 : 7]}; bins eight_up = {[8 : $]};
    }
    cp_nbytes: coverpoint nbytes {
      bins upto_word = {[1 : 8]};
      bins upto_16 = {[9 : 16]};
      bins upto_41 = {[17 : 41]};
      bins upto_128 = {[42 : 128]};
      bins over_128 = {[129 : $]};
    }
    x_src_npkts: cross cp_src, cp_npkts;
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

  covergroup cg_trig_pos with function sample (int unsigned pos);
    cp_pos: coverpoint pos {
      bins before_wrap = {T_BEFORE_WRAP};
      bins on_wrap = {T_ON_WRAP};
      bins after_wrap = {T_AFTER_WRAP};
    }
  endgroup

  covergroup cg_readout with function sample (int unsigned reads_during_capture);
    cp_reads: coverpoint reads_during_capture {
      bins none = {0}; bins one = {1}; bins several = {[2 : $]};
    }
  endgroup

  covergroup cg_ovf with function sample (int unsigned core, bit overflowed);
    cp_core: coverpoint core {bins core[] = {[0 : 3]};}
    cp_ovf: coverpoint overflowed;
    x_core_ovf: cross cp_core, cp_ovf;
  endgroup

  function new();
    cg_pkt      = new();
    cg_rec      = new();
    cg_slices   = new();
    cg_close    = new();
    cg_switch   = new();
    cg_chunk    = new();
    cg_sink     = new();
    cg_trig_pos = new();
    cg_readout  = new();
    cg_ovf      = new();
  endfunction

  function void sample_stream(stream_decoder d);
    for (int s = 0; s < 4; s++) begin
      foreach (d.pkts[s][i]) begin
        dts_pkt pk;
        pk = d.pkts[s][i];
        case (pk.ptype)
          1: cg_pkt.sample(s, (pk.len == 9 && pk.payload[0][2]) ? K_SYNC_END : K_SYNC_START);
          2: cg_pkt.sample(s, K_INST);
          3: cg_pkt.sample(s, K_OVERFLOW);
          default: ;
        endcase
      end
    end
    for (int i = 1; i < d.chunk_src.size(); i++) cg_switch.sample(d.chunk_src[i-1], d.chunk_src[i]);
    foreach (d.chunk_npkts[i]) cg_chunk.sample(d.chunk_src[i], d.chunk_npkts[i], d.chunk_len[i]);
  endfunction

  function void sample_itrace(int unsigned core, itrace_decoder d);
    foreach (d.rec_kind[i]) begin
      cg_rec.sample(d.rec_kind[i]);
      if (d.rec_kind[i] inside {itrace_decoder::R_MISS, itrace_decoder::R_TRAP})
        cg_slices.sample(d.rec_kind[i], d.rec_n0[i], d.rec_n1[i]);
    end
    cg_ovf.sample(core, d.n_overflow != 0);
  endfunction

  // Close reasons counted by the model (ite_model close_e order: full, idle, flush, before a
  // SYNC, before an OVERFLOW).
  function void sample_close(int n_close[5]);
    foreach (n_close[r]) if (n_close[r] != 0) cg_close.sample(r);
  endfunction

  function void sample_sink(int unsigned mode, logic [31:0] status);
    cg_sink.sample(mode, status[1], status[2], status[5]);
  endfunction

  // A trigger's record: SINK_TRIG_PTR[31] (wrapped flag after the trigger cycle) and
  // SINK_STATUS[5] (trigger on the wrap cycle).
  function void sample_trig_pos(bit trig_wrapped, bit on_wrap);
    cg_trig_pos.sample(on_wrap ? T_ON_WRAP : (trig_wrapped ? T_AFTER_WRAP : T_BEFORE_WRAP));
  endfunction

  function void sample_drain(int unsigned reads_during_capture);
    cg_readout.sample(reads_during_capture);
  endfunction
endclass
