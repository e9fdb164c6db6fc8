// bte_cov: functional coverage of the bus trace encoder bench (doc/testplan.rst, Bus trace
// encoder): mode transitions (requested and taken, forced), outstanding depth per
// direction, table full, orphan responses, out-of-order completion, size-of bins of the four
// difference fields, dictionary hits and misses, messages by type and length, overflow.
// Covergroups are written to the coverage file (--coverage-user); report() prints the bench's
// own hit counts, since get_coverage() is not available in the simulator.
class bte_cov;
  int unsigned req_trans[8][8];
  int unsigned taken[6][6];
  int unsigned taken_forced;
  int unsigned occ_hits[2][4];
  int unsigned untracked[2];
  int unsigned orphan[2];
  int unsigned ooo;
  int unsigned sizeof_hits[4][9];
  int unsigned dict_hit[2];
  int unsigned dict_miss[2];
  int unsigned msg_type[16];
  int unsigned ovf;
  protected bit [2:0] msg_mode;

  bit [2:0] cp_from;
  bit [2:0] cp_to;
  bit       cp_forced;
  int unsigned cp_occ_rd;
  int unsigned cp_occ_wr;
  bit       cp_untrk_rd;
  bit       cp_untrk_wr;
  bit       cp_orph_rd;
  bit       cp_orph_wr;
  int unsigned cp_field;
  int unsigned cp_n;
  bit [3:0] cp_mtype;
  int unsigned cp_len;

  covergroup cg_mode;
    option.per_instance = 1;
    from: coverpoint cp_from {bins m[] = {[0 : 5]};}
    to: coverpoint cp_to {bins m[] = {[0 : 5]};}
    forced: coverpoint cp_forced;
    trans: cross from, to;
    trans_forced: cross from, to, forced;
  endgroup

  covergroup cg_trk;
    option.per_instance = 1;
    occ_rd: coverpoint cp_occ_rd {
      bins zero = {0}; bins low = {[1 : 3]}; bins mid = {[4 : 15]}; bins full = {16};
    }
    occ_wr: coverpoint cp_occ_wr {
      bins zero = {0}; bins low = {[1 : 3]}; bins mid = {[4 : 15]}; bins full = {16};
    }
    untrk_rd: coverpoint cp_untrk_rd {bins yes = {1};}
    untrk_wr: coverpoint cp_untrk_wr {bins yes = {1};}
    orph_rd: coverpoint cp_orph_rd {bins yes = {1};}
    orph_wr: coverpoint cp_orph_wr {bins yes = {1};}
  endgroup

  covergroup cg_sizeof;
    option.per_instance = 1;
    field: coverpoint cp_field {bins f[] = {[0 : 3]};}
    n: coverpoint cp_n {bins n[] = {[0 : 8]};}
    field_n: cross field, n;
  endgroup

  covergroup cg_msg;
    option.per_instance = 1;
    mtype: coverpoint cp_mtype {
      bins sync = {4'h1}; bins overflow = {4'h3}; bins bus = {4'h4}; bins mode = {4'h5};
    }
    len: coverpoint cp_len {
      bins empty = {0};
      bins short_len = {[1 : 8]};
      bins mid = {[9 : 24]};
      bins long_len = {[25 : 31]};
      bins full = {32};
    }
    mtype_len: cross mtype, len;
  endgroup

  function new();
    cg_mode = new();
    cg_trk = new();
    cg_sizeof = new();
    cg_msg = new();
  endfunction

  function void sample_req(bit [2:0] from, bit [2:0] to);
    req_trans[from][to]++;
  endfunction

  protected function int unsigned occ_bin(int unsigned occ);
    if (occ == 0) return 0;
    if (occ <= 3) return 1;
    if (occ < 16) return 2;
    return 3;
  endfunction

  function void sample_trk(int unsigned occ_rd, int unsigned occ_wr, bit untrk_rd, bit untrk_wr,
                           bit orph_rd, bit orph_wr);
    cp_occ_rd = occ_rd;
    cp_occ_wr = occ_wr;
    cp_untrk_rd = untrk_rd;
    cp_untrk_wr = untrk_wr;
    cp_orph_rd = orph_rd;
    cp_orph_wr = orph_wr;
    cg_trk.sample();
    occ_hits[0][occ_bin(occ_rd)]++;
    occ_hits[1][occ_bin(occ_wr)]++;
    untracked[0] += untrk_rd;
    untracked[1] += untrk_wr;
    orphan[0] += orph_rd;
    orphan[1] += orph_wr;
  endfunction

  function void sample_msg(idl_bte_model_pkg::bte_msg_t m);
    cp_mtype = m.mtype;
    cp_len = m.nbytes;
    cg_msg.sample();
    msg_type[m.mtype]++;
    if (m.mtype == idl_pkg::PKT_OVERFLOW) ovf++;
    if (m.mtype == idl_pkg::PKT_SYNC || m.mtype == idl_pkg::PKT_MODE) begin
      bit [2:0] to = m.payload[0][2:0];
      bit f = (m.mtype == idl_pkg::PKT_MODE) && m.payload[0][7];
      if (to != msg_mode && to < 6 && msg_mode < 6) begin
        cp_from = msg_mode;
        cp_to = to;
        cp_forced = f;
        cg_mode.sample();
        taken[msg_mode][to]++;
        taken_forced += f;
      end
      msg_mode = to;
    end
  endfunction

  function void sample_epoch(idl_bte_model_pkg::bte_model m, axi_tap_agent ag);
    for (int f = 0; f < 4; f++)
    for (int n = 0; n < 9; n++)
    if (m.sizeof_hist[f][n] > 0) begin
      cp_field = f;
      cp_n = n;
      cg_sizeof.sample();
      sizeof_hits[f][n] += m.sizeof_hist[f][n];
    end
    for (int d = 0; d < 2; d++) begin
      dict_hit[d] += m.n_hit[d];
      dict_miss[d] += m.n_miss[d];
    end
    ooo = ag.n_ooo;
    msg_mode = idl_pkg::BMODE_OFF;
  endfunction

  function void report();
    string s = "";
    int unsigned nt = 0;
    for (int a = 0; a < 6; a++) for (int b = 0; b < 6; b++) if (taken[a][b] > 0) nt++;
    $display("COVER mode transitions taken: %0d of 30 pairs, %0d forced", nt, taken_forced);
    $display("COVER occupancy rd 0/1-3/4-15/16: %0d %0d %0d %0d; wr: %0d %0d %0d %0d",
             occ_hits[0][0], occ_hits[0][1], occ_hits[0][2], occ_hits[0][3], occ_hits[1][0],
             occ_hits[1][1], occ_hits[1][2], occ_hits[1][3]);
    $display("COVER untracked rd %0d wr %0d, orphans rd %0d wr %0d, out-of-order completions %0d",
             untracked[0], untracked[1], orphan[0], orphan[1], ooo);
    for (int f = 0; f < 4; f++) begin
      s = "";
      for (int n = 0; n < 9; n++) s = {s, $sformatf(" %0d", sizeof_hits[f][n])};
      $display("COVER size-of %s n=0..8:%s",
               f == 0 ? "AWADDR" : f == 1 ? "ARADDR" : f == 2 ? "WDATA " : "RDATA ", s);
    end
    $display("COVER dictionary AW hit %0d miss %0d, AR hit %0d miss %0d", dict_hit[0],
             dict_miss[0], dict_hit[1], dict_miss[1]);
    $display("COVER messages SYNC %0d OVERFLOW %0d BUS %0d MODE %0d", msg_type[1], msg_type[3],
             msg_type[4], msg_type[5]);
  endfunction
endclass
