// ite_tb_pkg: testbench classes of the instruction encoder unit test: the retirement stream
// generator (ite_stim) and the functional coverage collectors (ite_cov, ite_filt_cov).
package ite_tb_pkg;
  import idl_pkg::*;
  import idl_model_pkg::*;

  `include "ite_stim.sv"
  `include "ite_cov.sv"
  `include "ite_filt_cov.sv"
endpackage
