// idl_axi_tracker_ut: untracked-ID table of one direction of the outstanding tracker.
// Function: counts the untracked transactions outstanding per ID in UT_N entries {ID,
//   count} (parallel compare, no search), and those whose ID found no entry (table full or
//   count saturated) in one overflow count. A start that is not tracked adds one; an
//   untracked completion (last R beat or B) subtracts one from its ID's entry, or from the
//   overflow count when its ID has no entry. start_cnt_o is the start ID's count after this
//   cycle's completion: the number of untracked transactions of that ID older than a
//   tracked start of this cycle. An untracked response beat that is not the last opens its
//   ID's entry (one burst per ID is open at a time: AXI4 does not interleave the beats of
//   one ID), the last closes it; open_o is high while any is open.
// Latency: outputs are combinational from the registers and the IDs; updates take effect at
//   the edge at the end of the cycle.
// Handshakes: none.
module idl_axi_tracker_ut
  import idl_pkg::*;
  import idl_axi_tracker_pkg::*;
#(
  parameter int unsigned UT_N = 16  // IDs counted, at least 1
) (
  // clock and reset
  input  logic                clk_i,        // system clock
  input  logic                rst_ni,       // synchronous reset
  input  logic                clr_i,        // tracking disabled: clear
  // start of this cycle
  input  logic [AXI_ID_W-1:0] start_id_i,   // ID of the start
  input  logic                untrk_i,      // the start is not tracked: count it
  output logic [UNTRK_W-1:0]  start_cnt_o,  // untracked of that ID, after this cycle's done
  // response of this cycle
  input  logic [AXI_ID_W-1:0] rsp_id_i,     // ID of the response
  output logic                rsp_hit_o,    // that ID has untracked transactions counted
  input  logic                beat_i,       // an untracked response beat of rsp_id_i
  input  logic                done_i,       // its last beat: the transaction completes
  // status
  output logic                ovf_o,        // untracked transactions without an entry exist
  output logic                open_o        // an untracked burst is partly delivered
);

  if (UT_N < 1) begin : g_param_check
    $error("idl_axi_tracker_ut: UT_N must be at least 1");
  end

  logic [UT_N-1:0]               valid_q;  // entry counts an ID
  logic [UT_N-1:0][AXI_ID_W-1:0] id_q;     // the ID
  logic [UT_N-1:0][UNTRK_W-1:0]  cnt_q;    // its untracked transactions, nonzero
  logic [UNTRK_W-1:0]            ovf_q;    // untracked transactions without an entry
  logic [UT_N-1:0]               open_q;   // the ID's oldest burst is partly delivered
  logic                          ovf_open_q;  // a burst counted in ovf_q is partly delivered

  // ---------------------------------------------------------------------------------------
  // Parallel compares
  // ---------------------------------------------------------------------------------------
  logic [UT_N-1:0]    a_hit;      // entry of the start ID, one-hot or zero
  logic [UT_N-1:0]    r_hit;      // entry of the response ID, one-hot or zero
  logic [UNTRK_W-1:0] a_cnt;      // count of the start ID's entry
  logic [UT_N-1:0]    free_vec;
  logic [UT_N-1:0]    new_oh;     // lowest free entry

  always_comb begin
    a_cnt = '0;
    for (int unsigned i = 0; i < UT_N; i++) begin
      a_hit[i] = valid_q[i] && (id_q[i] == start_id_i);
      r_hit[i] = valid_q[i] && (id_q[i] == rsp_id_i);
      if (a_hit[i]) begin
        a_cnt = a_cnt | cnt_q[i];
      end
    end
  end

  assign free_vec = ~valid_q;
  assign new_oh   = free_vec & (~free_vec + UT_N'(1));

  // ---------------------------------------------------------------------------------------
  // Updates
  // ---------------------------------------------------------------------------------------
  logic ent_dec;   // the completion decrements its ID's entry
  logic ovf_dec;   // the completion decrements the overflow count
  logic ent_inc;   // the untracked start increments its ID's entry
  logic ent_new;   // the untracked start takes a new entry
  logic ovf_inc;   // the untracked start goes to the overflow count

  assign ent_dec = done_i && (|r_hit);
  assign ovf_dec = done_i && !(|r_hit) && (ovf_q != '0);
  assign ent_inc = untrk_i && (|a_hit) && (a_cnt != '1);
  assign ent_new = untrk_i && !(|a_hit) && (|free_vec);
  assign ovf_inc = untrk_i && !ent_inc && !ent_new && (ovf_q != '1);

  // open bursts: an entry's flag follows its ID's untracked beats; a beat without an entry
  // goes to the overflow flag, which is exact only while such bursts do not interleave
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      open_q     <= '0;
      ovf_open_q <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < UT_N; i++) begin
        if (ent_new && new_oh[i]) begin
          open_q[i] <= 1'b0;
        end else if (beat_i && r_hit[i]) begin
          open_q[i] <= !done_i;
        end
      end
      if (beat_i && !(|r_hit)) begin
        ovf_open_q <= !done_i;
      end else if (ovf_q == '0) begin
        ovf_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clr_i) begin
      valid_q <= '0;
      ovf_q   <= '0;
    end else begin
      ovf_q <= ovf_q + UNTRK_W'(ovf_inc) - UNTRK_W'(ovf_dec);
      for (int unsigned i = 0; i < UT_N; i++) begin
        if (ent_new && new_oh[i]) begin
          valid_q[i] <= 1'b1;
        end else if (ent_dec && r_hit[i] && !(ent_inc && a_hit[i]) && (cnt_q[i] == 1)) begin
          valid_q[i] <= 1'b0;
        end
      end
    end
  end

  for (genvar i = 0; i < UT_N; i++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (ent_new && new_oh[i]) begin
        id_q[i]  <= start_id_i;
        cnt_q[i] <= UNTRK_W'(1);
      end else if ((ent_inc && a_hit[i]) || (ent_dec && r_hit[i])) begin
        cnt_q[i] <= cnt_q[i] + UNTRK_W'(ent_inc && a_hit[i]) - UNTRK_W'(ent_dec && r_hit[i]);
      end
    end
  end

  // the start ID's count after this cycle's completion
  assign start_cnt_o = a_cnt - UNTRK_W'(ent_dec && (start_id_i == rsp_id_i) && (|a_hit));
  assign rsp_hit_o   = |r_hit;
  assign ovf_o       = (ovf_q != '0);
  assign open_o      = (|(valid_q & open_q)) || ovf_open_q;

endmodule
