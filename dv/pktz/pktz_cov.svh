// pktz_cov: functional coverage of tb_pktz, the packetizer's cover points of doc/testplan.rst.
// cg_pkt is sampled at every message with a packet, cg_marker at every flush marker, cg_flow
// at every cycle. Verilator's get_coverage() returns 0: the bins are read from the coverage
// data file (--coverage-user), and the tests check the same points with their own counters.
covergroup cg_pkt with function sample (int tsn, int words, int last_nb, int mtype, bit flush);
  cp_tsn: coverpoint tsn {bins tsn[] = {[0 : TS_BYTES]};}
  cp_words: coverpoint words {bins words[] = {[1 : PKT_WORDS]};}
  cp_last_nb: coverpoint last_nb {bins nb[] = {[1 : BPW]};}
  cp_type: coverpoint mtype {
    bins sync = {PKT_SYNC}; bins inst = {PKT_INST}; bins other = {[PKT_OVERFLOW : PKT_SWSTIM]};
  }
  cp_flush: coverpoint flush {bins no_marker = {0}; bins marker_after = {1};}
  x_tsn_flush: cross cp_tsn, cp_flush;
endgroup

covergroup cg_marker with function sample (bit lone);
  cp_lone: coverpoint lone {bins after_packet = {0}; bins alone = {1};}
endgroup

covergroup cg_flow with function sample (
  bit backpressure, bit blocked, bit tight, bit b2b, bit rst_busy, bit rst_in_pkt
);
  cp_backpressure: coverpoint backpressure {bins msg_not_ready = {1};}
  cp_blocked: coverpoint blocked {bins waiting_for_room = {1};}
  cp_tight: coverpoint tight {bins start_with_exact_room = {1};}
  cp_b2b: coverpoint b2b {bins no_gap_between_packets = {1};}
  cp_rst_busy: coverpoint rst_busy {bins reset_with_work_held = {1};}
  cp_rst_in_pkt: coverpoint rst_in_pkt {bins reset_inside_packet = {1};}
endgroup

cg_pkt cg_pkt_i = new();
cg_marker cg_marker_i = new();
cg_flow cg_flow_i = new();
