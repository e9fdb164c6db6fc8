// auth_soc_if: the SoC side of the debug authentication ports of idl_dts (doc/auth.rst,
// Ports), driven by the tests: the two debug enables and the authentication-required strap
// (levels, asynchronous to every clock), the device key (static) and the random-number port
// (system domain, valid/ready), with the system clock for the random-number driver. tb_dts
// holds the first-release values (enables 1, not required, no value offered) until a test
// changes them.
interface auth_soc_if (
  input logic clk  // system clock (random-number port)
);
  logic         dbgen;      // auth_dbgen_i
  logic         niden;      // auth_niden_i
  logic         required;   // auth_required_i
  logic [127:0] key;        // auth_key_i
  logic         rng_valid;  // rng_valid_i
  logic         rng_ready;  // rng_ready_o
  logic [63:0]  rng_data;   // rng_data_i
endinterface
