// funnel_cov: functional coverage of the funnel unit test, sampled by tb_funnel from what it
// drove and decoded: each grant (packet or marker taken at the input) with the input of the
// grant before, group switches, inputs and groups passed over in cyclic order because they
// offered nothing, grants to inputs in flush (and whether they overtook a waiting input),
// the kind of each grant in funnel_arb_model (priority kept, moved on, rounds added, slot
// 1, flush, the open input's packet after its own slot-1 pick), packets per chunk, sync
// frames with the padding before them, padding runs at flush and before sync frames, and
// output backpressure stalls. The bins land in the coverage data
// file (Verilator --coverage-user); get_coverage() returns 0 there, so the class also keeps
// its own hit counts of the grant pairs for the log.
class funnel_cov #(
  parameter int unsigned NS      = 9,  // funnel inputs
  parameter int unsigned WB      = 8,  // bytes per word
  parameter int unsigned GRP_MAX = 4   // inputs of the largest group
);
  localparam int unsigned NUM_GROUPS = 3;

  int unsigned pair_hits[NS][NS];  // grants per (previous input, input)

  covergroup cg_grant with function sample (int unsigned prev, int unsigned cur);
    cp_prev: coverpoint prev {bins src[] = {[0 : NS - 1]};}
    cp_cur: coverpoint cur {bins src[] = {[0 : NS - 1]};}
    x_prev_cur: cross cp_prev, cp_cur;
  endgroup

  covergroup cg_group with function sample (int unsigned prev, int unsigned cur);
    cp_prev: coverpoint prev {bins grp[] = {[0 : NUM_GROUPS - 1]};}
    cp_cur: coverpoint cur {bins grp[] = {[0 : NUM_GROUPS - 1]};}
    x_switch: cross cp_prev, cp_cur;
  endgroup

  // Passed over in cyclic order since the last grant of the level: members of the granted
  // input's group (only built where a group has more than one input) and groups.
  covergroup cg_skip_in with function sample (int unsigned in_empty, int unsigned in_waiting);
    cp_in_empty: coverpoint in_empty {bins none = {0}; bins one = {1}; bins more = {[2 : 3]};}
    cp_in_waiting: coverpoint in_waiting {bins none = {0}; bins some = {[1 : 3]};}
  endgroup

  covergroup cg_skip_grp with function sample (int unsigned grp_empty);
    cp_grp_empty: coverpoint grp_empty {bins none = {0}; bins one = {1};}
  endgroup

  covergroup cg_flush with function sample (int unsigned kind, bit marker, bit overtook);
    cp_kind: coverpoint kind {bins reg_flush = {1}; bins sink = {2}; bins pwr = {3};}
    cp_marker: coverpoint marker;
    cp_overtook: coverpoint overtook;
    x_kind_overtook: cross cp_kind, cp_overtook;
  endgroup

  // Grant kinds of funnel_arb_model: kept by the input granted last, moved on in cyclic
  // order, with rounds added, behind a partial last word, flush priority, the open input's
  // packet after it won its own slot 1.
  covergroup cg_order with function sample (int kind);
    cp_kind: coverpoint kind {
      bins kept = {0};
      bins moved = {1};
      bins refill = {2};
      bins slot1 = {3};
      bins flush = {4};
      bins same_next = {5};
    }
  endgroup

  covergroup cg_chunk with function sample (int unsigned npkts);
    cp_npkts: coverpoint npkts {
      bins one = {1}; bins two = {2}; bins three_to_five = {[3 : 5]}; bins more = {[6 : $]};
    }
  endgroup

  covergroup cg_sync with function sample (int unsigned pad_before, bit first);
    cp_pad: coverpoint pad_before {bins none = {0}; bins pad[] = {[1 : WB - 1]};}
    cp_first: coverpoint first;
  endgroup

  covergroup cg_pad with function sample (int unsigned len, bit at_flush);
    cp_len: coverpoint len {bins len[] = {[1 : WB - 1]};}
    cp_flush: coverpoint at_flush;
    x_len_flush: cross cp_len, cp_flush;
  endgroup

  covergroup cg_stall with function sample (int unsigned cycles);
    cp_cycles: coverpoint cycles {
      bins one = {1}; bins short_ = {[2 : 3]}; bins mid = {[4 : 20]}; bins long_ = {[21 : $]};
    }
  endgroup

  function new();
    cg_grant = new();
    cg_group = new();
    if (GRP_MAX > 1) cg_skip_in = new();
    cg_skip_grp = new();
    cg_flush = new();
    cg_chunk = new();
    cg_order = new();
    cg_sync  = new();
    cg_pad   = new();
    cg_stall = new();
    for (int i = 0; i < int'(NS); i++) for (int j = 0; j < int'(NS); j++) pair_hits[i][j] = 0;
  endfunction

  function void sample_grant(int unsigned prev, int unsigned cur, int unsigned prev_grp,
                             int unsigned cur_grp);
    cg_grant.sample(prev, cur);
    cg_group.sample(prev_grp, cur_grp);
    pair_hits[prev][cur]++;
  endfunction

  function void sample_skip(int unsigned in_empty, int unsigned in_waiting, int unsigned grp_empty);
    if (GRP_MAX > 1) cg_skip_in.sample(in_empty, in_waiting);
    cg_skip_grp.sample(grp_empty);
  endfunction

  function int unsigned pairs_hit();
    int unsigned n = 0;
    for (int i = 0; i < int'(NS); i++) begin
      for (int j = 0; j < int'(NS); j++) n += (pair_hits[i][j] != 0);
    end
    return n;
  endfunction
endclass
