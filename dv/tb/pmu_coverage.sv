// pmu_coverage: functional coverage of the performance monitors at the top level
// (doc/testplan.rst, Performance monitor): latency histogram bins hit per direction, window
// hits per direction, and the commands written (with the monitor running or stopped).
// Sampled by pmu_model from the transactions it counts (what the monitor must count and the
// snapshot confirmed) and by the tests from the commands they write. Counts land in the
// coverage data file (Verilator --coverage-user); get_coverage() is not used.
class pmu_coverage;
  covergroup cg_bin with function sample (bit is_write, int unsigned bin);
    cp_dir: coverpoint is_write;
    cp_bin: coverpoint bin {bins b[] = {[0 : 15]};}
    x_dir_bin: cross cp_dir, cp_bin;
  endgroup

  covergroup cg_win with function sample (bit is_write, int unsigned w);
    cp_dir: coverpoint is_write;
    cp_win: coverpoint w {bins w[] = {[0 : 2]};}
    x_dir_win: cross cp_dir, cp_win;
  endgroup

  covergroup cg_cmd with function sample (bit [3:0] cmd, bit running);
    cp_cmd: coverpoint cmd {
      bins start = {4'b0001};
      bins stop = {4'b0010};
      bins clear = {4'b0100};
      bins snapshot = {4'b1000};
      bins stop_snapshot = {4'b1010};
      bins snapshot_clear = {4'b1100};
      bins start_stop = {4'b0011};
      bins other = default;
    }
    cp_running: coverpoint running;
    x_cmd_running: cross cp_cmd, cp_running;
  endgroup

  function new();
    cg_bin = new();
    cg_win = new();
    cg_cmd = new();
  endfunction

  function void sample_bin(bit is_write, int unsigned bin);
    cg_bin.sample(is_write, bin);
  endfunction

  function void sample_win(bit is_write, int unsigned w);
    cg_win.sample(is_write, w);
  endfunction

  function void sample_cmd(bit [3:0] cmd, bit running);
    cg_cmd.sample(cmd, running);
  endfunction
endclass
