// idl_addr_comp_chk: bound checker of idl_addr_comp (reads its internal registers).
// Checks: the stage-3 hit vector is one-hot or zero and set only for a discontinuity, and
//   names a valid entry; valid dictionary entries are pairwise distinct (no pair is
//   inserted twice, so forwarding and replacement are consistent); a hit record carries
//   the index of the matching entry; each stage holds its record until the next takes it.
module idl_addr_comp_chk
  import idl_pkg::*;
  import idl_ite_pkg::*;
#(
  parameter int unsigned DICT_ENTRIES = 16  // dictionary entries
) (
  input logic                              clk_i,        // gated clock
  input logic                              rst_ni,       // reset
  input logic                              s3_valid_q,   // stage 3 holds a record
  /* verilator lint_off UNUSEDSIGNAL */ // only the kind and the pair are checked
  input ite_rec_t                          s3_q,         // stage-3 record
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [DICT_ENTRIES-1:0]           s3_hv_q,      // stage-3 hit vector
  input logic [DICT_ENTRIES-1:0]           dict_v_q,     // entry valid
  input logic [DICT_ENTRIES-1:0][PC_W-1:0] dict_b_q,     // entry branch
  input logic [DICT_ENTRIES-1:0][PC_W-1:0] dict_t_q,     // entry target
  input logic                              out_valid_o,  // stage-4 register full
  input ite_enc_t                          out_o,        // stage-4 register
  input logic                              out_take_i    // taken by stage 4
);

  logic dup;  // two valid entries hold the same pair
  logic hv_match;  // the hit entry holds the stage-3 pair

  always_comb begin
    dup = 1'b0;
    for (int unsigned i = 0; i < DICT_ENTRIES; i++) begin
      for (int unsigned j = i + 1; j < DICT_ENTRIES; j++) begin
        if (dict_v_q[i] && dict_v_q[j] && (dict_b_q[i] == dict_b_q[j]) &&
            (dict_t_q[i] == dict_t_q[j])) begin
          dup = 1'b1;
        end
      end
    end
    hv_match = 1'b1;
    for (int unsigned i = 0; i < DICT_ENTRIES; i++) begin
      if (s3_hv_q[i] && !(dict_v_q[i] && (dict_b_q[i] == s3_q.a0) &&
                          (dict_t_q[i] == s3_q.a1))) begin
        hv_match = 1'b0;
      end
    end
  end

  a_hit_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q |-> $onehot0(s3_hv_q))
  else $error("idl_addr_comp_chk: dictionary hit vector not one-hot");

  a_hit_only_disc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (s3_valid_q && (s3_hv_q != '0)) |-> (s3_q.kind == REC_DISC))
  else $error("idl_addr_comp_chk: hit on a record that is not a discontinuity");

  a_hit_is_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q |-> hv_match)
  else $error("idl_addr_comp_chk: hit entry does not hold the record's pair");

  a_no_duplicate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dup)
  else $error("idl_addr_comp_chk: two valid dictionary entries hold the same pair");

  a_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (out_valid_o && !out_take_i) |=> (out_valid_o && $stable(
    out_o
  )))
  else $error("idl_addr_comp_chk: stage-4 register changed before taken");

endmodule
