// idl_axi_tracker_age: age matrix of one table of the outstanding tracker.
// Function: older_q[i][j] is set when entry j was allocated before entry i. Allocating entry
//   k sets row k to the valid entries and clears column k, so every two valid entries are
//   ordered. sel_o is the oldest entry of match_i, one-hot or zero:
//   sel[i] = match[i] & ~|(match & older[i]) (parallel, no search).
// Latency: sel_o is combinational from match_i and the matrix registers; an allocation takes
//   effect at the edge at the end of its cycle.
// Handshakes: none. The caller passes only valid entries in match_i and the entry it
//   allocates (free, one-hot) in alloc_oh_i.
module idl_axi_tracker_age #(
  parameter int unsigned N = 16  // table entries
) (
  // clock and reset
  input  logic         clk_i,       // system clock
  input  logic         rst_ni,      // synchronous reset
  // allocation
  input  logic         alloc_i,     // an entry is allocated this cycle
  input  logic [N-1:0] alloc_oh_i,  // the entry, one-hot
  input  logic [N-1:0] valid_i,     // valid entries before this cycle's frees
  // selection
  input  logic [N-1:0] match_i,     // valid entries that match
  output logic [N-1:0] sel_o        // the oldest of them
);

  if (N < 1) begin : g_param_check
    $error("idl_axi_tracker_age: N must be at least 1");
  end

  logic [N-1:0][N-1:0] older_q;  // [i][j]: entry j is older than entry i

  for (genvar i = 0; i < N; i++) begin : g_row
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        older_q[i] <= '0;
      end else if (alloc_i) begin
        if (alloc_oh_i[i]) begin
          older_q[i] <= valid_i & ~alloc_oh_i;
        end else begin
          older_q[i] <= older_q[i] & ~alloc_oh_i;
        end
      end
    end

    assign sel_o[i] = match_i[i] && !(|(match_i & older_q[i]));
  end

endmodule
