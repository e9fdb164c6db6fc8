// idl_siphash (abstraction for the proof of the lock machine, dv/formal/auth_lock only):
// replaces the SipHash-2-4 datapath with a timing model of the same ports. The schedule is
// the one of doc/auth.rst (Computation and constant time) and of the unit's port contract:
// start_i in cycle A, busy_o from A+1 to A+17, done_o in A+17, clear_i abandons. The tag is
// not SipHash: it is the low key word captured at start_i. The harness leaves auth_key_i
// free in every cycle, so the tag of each computation is a free 64-bit value, which makes the
// "match" of the lock machine a free input the proof ranges over (a right or a wrong
// response, whatever the nonce). The harness checks separately that the key, nonce and
// message words handed to start_i are the page's.
module idl_siphash
  import idl_auth_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             start_i,
  input  logic             clear_i,
  output logic             busy_o,
  output logic             done_o,
  input  logic [KEY_W-1:0] key_i,
  input  logic [63:0]      m0_i,
  input  logic [63:0]      m1_i,
  output logic [TAG_W-1:0] tag_o
);
  logic             run_q;
  logic [4:0]       cnt_q;
  logic [TAG_W-1:0] tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      run_q <= 1'b0;
      cnt_q <= '0;
    end else if (start_i) begin
      run_q <= 1'b1;
      cnt_q <= 5'd1;
    end else if (run_q) begin
      run_q <= (cnt_q != 5'd17);
      cnt_q <= cnt_q + 5'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) tag_q <= TAG_W'(key_i[63:0]);
  end

  assign busy_o = run_q;
  assign done_o = run_q && (cnt_q == 5'd17);
  assign tag_o  = done_o ? tag_q : '0;

  logic unused_m;
  assign unused_m = ^{m0_i, m1_i, key_i[KEY_W-1:64]};
endmodule
