// idl_bte_dict: control dictionary of one address channel of the bus trace encoder.
// Function: DICT_ENTRIES control tuples with valid bits and a FIFO write index. C1 compares
//   the tuple of the cycle in C1 with every entry in parallel and corrects the hit vector for
//   what C2 does at the same edge (a miss written at the write index is forwarded and the
//   entry it evicts no longer hits; a clear leaves only the forwarded entry at index 0); C2
//   resolves hit and index from the registered one-hot vector and, on a miss, writes the tuple
//   and advances the index. A clear (SYNC of the cycle) empties the dictionary before the
//   cycle's own write and gives the cycle's lookup an empty vector (doc/stream.rst, Control
//   dictionary; doc/bte.rst, C1 and C2).
// Latency: lookup in C1, result registered with the cycle into C2 (res_o valid in C2).
// Handshakes: none; one lookup per cycle, the pipeline never stalls.
module idl_bte_dict
  import idl_bte_pkg::*;
#(
  parameter int unsigned DICT_ENTRIES = 16  // entries (power of two, 2 to 16)
) (
  // clock and reset
  input  logic             clk_i,      // gated pipeline clock
  input  logic             rst_ni,     // synchronous reset
  // C1
  input  logic             look_i,     // the cycle in C1 has an address item
  input  logic             clear_i,    // the cycle in C1 restarts the coders
  input  logic [CTL_W-1:0] key_i,      // its control tuple
  // C2
  output logic             c2_look_o,  // the cycle in C2 has an address item
  output bte_dres_t        res_o       // its hit and index
);

  localparam int unsigned DI_W = $clog2(DICT_ENTRIES);

  if ((DICT_ENTRIES < 2) || (DICT_ENTRIES > (1 << IDX_W)) ||
      ((1 << DI_W) != DICT_ENTRIES)) begin : g_de_chk
    $error("idl_bte_dict: DICT_ENTRIES must be a power of two from 2 to 16");
  end

  logic [DICT_ENTRIES-1:0]            ent_v_q;   // entry valid (control)
  logic [DICT_ENTRIES-1:0][CTL_W-1:0] ent_q;     // entry tuples (datapath)
  logic [DI_W-1:0]                    widx_q;    // FIFO write index (control)
  logic                               c2_look_q;
  logic                               c2_clear_q;
  logic [CTL_W-1:0]                   c2_key_q;
  logic [DICT_ENTRIES-1:0]            c2_hv_q;   // one-hot hit vector

  // ---------------------------------------------------------------------------------------
  // C2: resolve and write
  // ---------------------------------------------------------------------------------------
  logic            c2_hit;
  logic [DI_W-1:0] c2_idx;
  logic            wr_now;     // C2 writes a miss at this edge
  logic [DI_W-1:0] widx_eff;   // write index after a clear

  assign c2_hit = |c2_hv_q;
  assign wr_now = c2_look_q && !c2_hit;
  assign widx_eff = c2_clear_q ? '0 : widx_q;

  always_comb begin
    c2_idx = '0;
    for (int unsigned i = 0; i < DICT_ENTRIES; i++) begin
      c2_idx = c2_idx | (c2_hv_q[i] ? DI_W'(i) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ent_v_q <= '0;
      widx_q  <= '0;
    end else begin
      if (c2_clear_q) begin
        ent_v_q <= '0;
        widx_q  <= '0;
      end
      if (wr_now) begin
        if (c2_clear_q) begin
          ent_v_q <= DICT_ENTRIES'(1);
        end else begin
          ent_v_q[widx_q] <= 1'b1;
        end
        widx_q <= widx_eff + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_now) begin
      ent_q[widx_eff] <= c2_key_q;
    end
  end

  assign c2_look_o = c2_look_q;
  assign res_o.hit = c2_hit;
  assign res_o.idx = IDX_W'(c2_idx);

  // ---------------------------------------------------------------------------------------
  // C1: parallel compare, corrected for the C2 write of this edge
  // ---------------------------------------------------------------------------------------
  logic [DICT_ENTRIES-1:0] raw;      // matches against the entry flops
  logic [DICT_ENTRIES-1:0] widx_oh;  // one-hot index C2 writes
  logic                    fwd;      // the C1 tuple equals the tuple C2 writes
  logic [DICT_ENTRIES-1:0] hv;

  always_comb begin
    for (int unsigned i = 0; i < DICT_ENTRIES; i++) begin
      raw[i] = ent_v_q[i] && (ent_q[i] == key_i);
    end
  end

  assign widx_oh = DICT_ENTRIES'(1) << widx_eff;
  assign fwd = (c2_key_q == key_i);

  always_comb begin
    hv = c2_clear_q ? '0 : raw;
    if (wr_now) begin
      hv = (hv & ~widx_oh) | (fwd ? widx_oh : '0);
    end
    if (clear_i || !look_i) begin
      hv = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c2_look_q  <= 1'b0;
      c2_clear_q <= 1'b0;
      c2_hv_q    <= '0;
    end else begin
      c2_look_q  <= look_i;
      c2_clear_q <= clear_i;
      c2_hv_q    <= hv;
    end
  end

  always_ff @(posedge clk_i) begin
    if (look_i) begin
      c2_key_q <= key_i;
    end
  end

endmodule
