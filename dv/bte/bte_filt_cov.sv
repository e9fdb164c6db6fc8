// bte_filt_cov: functional coverage of the bus encoder's address and AxPROT filters
// (doc/filter.rst, Bus encoder). The bench samples every decoded cycle with the filter in
// effect and a VALID high (bte_model.fq): per channel whether it was removed, crossed with
// the mode; the AW and AR range hits (include 0, include 1, exclude) crossed with the AxPROT
// condition and with the removal; the data-ahead field of the AW handshakes crossed with the
// mode; the write-data order lost. Bins are read from the coverage data file, as for bte_cov.
class bte_filt_cov;
  int ch;
  bit valid;
  bit removed;
  int mode;
  int hit;
  bit prot_ok;
  int ww;
  bit lost;

  covergroup cg_rm;
    cp_ch: coverpoint ch {bins aw = {0}; bins w = {1}; bins b = {2}; bins ar = {3}; bins r = {4};}
    cp_rm: coverpoint removed {bins kept = {0}; bins removed = {1};}
    cp_mode: coverpoint mode {bins m[] = {[1 : 5]};}
    x_ch_rm: cross cp_ch, cp_rm;
    x_ch_rm_mode: cross cp_ch, cp_rm, cp_mode;
  endgroup

  covergroup cg_addr;
    cp_ch: coverpoint ch {bins aw = {0}; bins ar = {3};}
    cp_hit: coverpoint hit {
      bins none = {0}; bins inc0 = {1}; bins inc1 = {2}; bins both = {3}; bins exc = {[4 : 7]};
    }
    cp_prot: coverpoint prot_ok {bins fails = {0}; bins holds = {1};}
    cp_rm: coverpoint removed {bins kept = {0}; bins removed = {1};}
    x_ch_hit_prot: cross cp_ch, cp_hit, cp_prot;
    x_ch_hit_rm: cross cp_ch, cp_hit, cp_rm;
  endgroup

  covergroup cg_ww;
    cp_ww: coverpoint ww {bins none = {0}; bins part = {1}; bins whole = {2}; bins lost = {3};}
    cp_mode: coverpoint mode {bins m[] = {[1 : 5]};}
    x_ww_mode: cross cp_ww, cp_mode;
  endgroup

  covergroup cg_lost;
    cp_lost: coverpoint lost {bins exact = {0}; bins lost = {1};}
  endgroup

  function new();
    cg_rm = new();
    cg_addr = new();
    cg_ww = new();
    cg_lost = new();
  endfunction

  function void sample (idl_bte_model_pkg::bte_fcyc_t f);
    mode = int'(f.mode);
    lost = f.lost;
    for (int k = 0; k < 5; k++) begin
      if (!f.v[k]) continue;
      ch = k;
      removed = f.rm[k];
      cg_rm.sample();
      if (k == 0 || k == 3) begin
        hit = int'((k == 0) ? f.aw_hit : f.ar_hit);
        prot_ok = (k == 0) ? f.aw_prot : f.ar_prot;
        cg_addr.sample();
      end
    end
    if (f.aw_hs && !f.rm[0]) begin
      ww = int'(f.ww);
      cg_ww.sample();
    end
    cg_lost.sample();
  endfunction
endclass
