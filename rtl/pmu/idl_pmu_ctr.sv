// idl_pmu_ctr: one counter of the performance monitor (doc/pmu.rst, Overflow).
// Function: adds inc_i in every cycle; an add that passes the largest value raises ovf_o
//   and either saturates (sat_i) or wraps. next_o is the value after this cycle's add (what
//   a snapshot of this cycle copies); clr_i loads zero instead of next_o.
// Latency: the counter is registered; next_o and ovf_o are combinational from it, inc_i and
//   sat_i.
// Handshakes: none.
module idl_pmu_ctr #(
  parameter int unsigned W     = 32,  // counter width
  parameter int unsigned INC_W = 1    // increment width, at most W
) (
  // clock and reset
  input  logic             clk_i,   // system clock
  input  logic             rst_ni,  // synchronous reset
  // control
  input  logic [INC_W-1:0] inc_i,   // amount to add this cycle
  input  logic             sat_i,   // saturate (1) or wrap (0)
  input  logic             clr_i,   // load zero
  // value
  output logic [W-1:0]     next_o,  // value after this cycle's add
  output logic             ovf_o    // this cycle's add overflowed
);

  if ((INC_W < 1) || (INC_W > W)) begin : g_param_check
    $error("idl_pmu_ctr: INC_W must be 1 to W");
  end

  logic [W-1:0] cnt_q;  // counter
  logic [W:0]   sum;    // counter plus increment, with carry

  assign sum    = {1'b0, cnt_q} + (W + 1)'(inc_i);
  assign ovf_o  = sum[W];
  assign next_o = (sum[W] && sat_i) ? '1 : sum[W-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      cnt_q <= '0;
    end else if (inc_i != '0) begin
      cnt_q <= next_o;
    end
  end

endmodule
