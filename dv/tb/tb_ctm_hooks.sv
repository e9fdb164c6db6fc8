// tb_ctm_hooks: serves the cross-trigger tests' hooks (test_ctm_hooks) in tb_dts. It counts,
// at each falling edge of the system clock, the cycles in which each cross-trigger input of
// the trigger unit (idl_trig's ext_trig_i, doc/trig.rst: one-cycle pulse = one event) is
// high. The port is reached by hierarchical connection in tb_dts: it is an observation of
// the matrix's ext_trig_o, which has no pin of its own.
module tb_ctm_hooks #(
  parameter int unsigned NUM_CH = 4  // cross-trigger channels
) (
  input logic              clk_i,      // system clock
  input logic [NUM_CH-1:0] ext_trig_i  // the trigger unit's ext_trig_i
);
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    always @(negedge clk_i) begin
      if (ext_trig_i[ch] === 1'b1) test_ctm_hooks::n_ext[ch]++;
    end
  end
endmodule
