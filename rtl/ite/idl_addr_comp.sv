// idl_addr_comp: address compressor, stages 2 and 3 of the instruction trace encoder.
// Function: stage 2 compares the {branch, target} pair of a discontinuity with every valid
//   dictionary entry in parallel (DICT_ENTRIES x 128-bit equality) and registers a one-hot
//   hit vector, corrected for the entry that stage 3 writes in the same cycle (forwarding:
//   a repeat of the pair just inserted, two discontinuities of one cycle). Stage 3 resolves
//   hit or miss, writes a miss at the FIFO write index, slices addresses against the
//   reference R (branch against R, target against branch; epc against R, handler against
//   epc; a trap with unknown handler carries nh = 7 and leaves R at its epc), applies SYNC
//   (R := pc, dictionary cleared; also at the SYNC_END of a flush or an off point) and packs
//   the record bytes (TRACE_OFF one byte, like PRIV).
// Latency: one record per cycle; a record taken from the record buffer at one edge reaches
//   the stage-4 register (out_*) two edges later.
// Handshakes: rec_valid_i / rec_take_o and out_valid_o / out_take_i are valid/ready; every
//   stage register holds its record until the next stage takes it. The dictionary and R
//   change only when a record leaves stage 3.
module idl_addr_comp
  import idl_pkg::*;
  import idl_ite_pkg::*;
#(
  parameter int unsigned DICT_ENTRIES = 16  // dictionary entries, a power of two, 2..64
) (
  // clock and reset
  input  logic     clk_i,        // gated core clock
  input  logic     rst_ni,       // synchronous reset
  // records from the record buffer
  input  logic     rec_valid_i,  // record offered
  input  ite_rec_t rec_i,        // record
  output logic     rec_take_o,   // stage 2 takes it
  // encoded records to stage 4
  output logic     out_valid_o,  // encoded record offered
  output ite_enc_t out_o,        // encoded record
  input  logic     out_take_i,   // stage 4 takes it
  // status
  output logic     busy_o        // a record is inside stages 2 or 3 or the output register
);

  localparam int unsigned IW = $clog2(DICT_ENTRIES);  // dictionary index width

  if ((DICT_ENTRIES < 2) || (DICT_ENTRIES > 64) || ((1 << IW) != DICT_ENTRIES)) begin : g_dict_chk
    $error("idl_addr_comp: DICT_ENTRIES must be a power of two from 2 to 64");
  end

  // ---------------------------------------------------------------------------------------
  // Pipeline registers and flow control
  // ---------------------------------------------------------------------------------------
  logic                    s2_valid_q;  // stage 2 holds a record
  ite_rec_t                s2_q;        // stage-2 record
  logic                    s3_valid_q;  // stage 3 holds a record
  ite_rec_t                s3_q;        // stage-3 record
  logic [DICT_ENTRIES-1:0] s3_hv_q;     // stage-3 hit vector, one-hot or zero
  logic                    out_valid_q; // stage-4 register holds an encoded record
  ite_enc_t                out_q;       // stage-4 register

  logic s3_fire;  // the stage-3 record moves into the stage-4 register
  logic s2_fire;  // the stage-2 record moves into stage 3
  logic s2_load;  // a record moves from the buffer into stage 2

  assign s3_fire    = s3_valid_q && (!out_valid_q || out_take_i);
  assign s2_fire    = s2_valid_q && (!s3_valid_q || s3_fire);
  assign s2_load    = rec_valid_i && (!s2_valid_q || s2_fire);
  assign rec_take_o = s2_load;

  // ---------------------------------------------------------------------------------------
  // Dictionary and slice reference
  // ---------------------------------------------------------------------------------------
  logic [DICT_ENTRIES-1:0]           dict_v_q;  // entry valid
  logic [DICT_ENTRIES-1:0][PC_W-1:0] dict_b_q;  // entry branch address
  logic [DICT_ENTRIES-1:0][PC_W-1:0] dict_t_q;  // entry target address
  logic [IW-1:0]                     widx_q;    // FIFO write index
  logic [PC_W-1:0]                   ref_q;     // slice reference R

  // ---------------------------------------------------------------------------------------
  // Stage 3 decisions (needed by the stage-2 correction)
  // ---------------------------------------------------------------------------------------
  logic          s3_hit;
  logic          s3_miss;   // a discontinuity that is not in the dictionary
  logic          s3_clear;  // SYNC_START or SYNC_END: clear the dictionary
  logic [IW-1:0] s3_idx;    // index of the hit

  assign s3_hit   = |s3_hv_q;
  assign s3_miss  = (s3_q.kind == REC_DISC) && !s3_hit;
  assign s3_clear = (s3_q.kind == REC_SYNC) || ((s3_q.kind == REC_FLUSH) && s3_q.flush_sync);

  always_comb begin
    s3_idx = '0;
    for (int unsigned i = 0; i < DICT_ENTRIES; i++) begin
      if (s3_hv_q[i]) begin
        s3_idx = s3_idx | IW'(i);  // one-hot: OR of the set positions is the index
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: parallel compare and correction for the write of the record in stage 3
  // ---------------------------------------------------------------------------------------
  logic [DICT_ENTRIES-1:0] s2_raw;    // matches against the dictionary flops
  logic                    s2_fwd;    // matches the pair stage 3 writes now
  logic [DICT_ENTRIES-1:0] widx_oh;   // one-hot write index
  logic [DICT_ENTRIES-1:0] s2_hv;     // corrected hit vector into stage 3
  logic                    wr_now;    // stage 3 writes a miss at this edge
  logic                    clr_now;   // stage 3 clears the dictionary at this edge

  assign wr_now  = s3_fire && s3_miss;
  assign clr_now = s3_fire && s3_clear;
  assign widx_oh = DICT_ENTRIES'(1) << widx_q;

  always_comb begin
    for (int unsigned i = 0; i < DICT_ENTRIES; i++) begin
      s2_raw[i] = dict_v_q[i] && (dict_b_q[i] == s2_q.a0) && (dict_t_q[i] == s2_q.a1);
    end
  end

  assign s2_fwd = (s3_q.a0 == s2_q.a0) && (s3_q.a1 == s2_q.a1);

  always_comb begin
    s2_hv = s2_raw;
    if (wr_now) begin
      // the entry at the write index is replaced by the stage-3 pair
      s2_hv = (s2_raw & ~widx_oh) | (s2_fwd ? widx_oh : '0);
    end
    if (clr_now || (s2_q.kind != REC_DISC)) begin
      s2_hv = '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 3: slicing and record bytes
  // ---------------------------------------------------------------------------------------
  // number of low slices to emit for a against reference b
  function automatic logic [NSLICE_W-1:0] nslices(input logic [PC_W-1:0] a,
                                                  input logic [PC_W-1:0] b);
    logic [NSLICE_W-1:0] n;
    n = '0;
    for (int unsigned j = 0; j < NUM_SLICES; j++) begin
      if (a[j*SLICE_W+:SLICE_W] != b[j*SLICE_W+:SLICE_W]) begin
        n = NSLICE_W'(j + 1);
      end
    end
    return n;
  endfunction

  // the low n slices of a, other bits zero
  function automatic logic [PC_W-1:0] low_slices(input logic [PC_W-1:0] a,
                                                 input logic [NSLICE_W-1:0] n);
    logic [PC_W-1:0] m;
    m = '0;
    for (int unsigned j = 0; j < NUM_SLICES; j++) begin
      if (NSLICE_W'(j) < n) begin
        m[j*SLICE_W+:SLICE_W] = '1;
      end
    end
    return a & m;
  endfunction

  localparam int unsigned EB = ENC_BYTES * 8;  // record bits
  localparam logic [NSLICE_W-1:0] TRAP_NH_UNKNOWN = 3'd7;  // TRAP byte 2: handler unknown

  logic [NSLICE_W-1:0] n_first;   // slices of the first address (branch or epc) against R
  logic [NSLICE_W-1:0] n_second;  // slices of the second (target or handler) against first
  logic [EB-1:0]       first_b;   // first address slices
  logic [EB-1:0]       second_b;  // second address slices
  ite_enc_t            enc;       // encoded stage-3 record

  assign n_first  = nslices(s3_q.a0, ref_q);
  assign n_second = nslices(s3_q.a1, s3_q.a0);
  assign first_b  = EB'(low_slices(s3_q.a0, n_first));
  assign second_b = EB'(low_slices(s3_q.a1, n_second));

  always_comb begin
    enc            = '0;
    enc.kind       = ENC_INST;
    enc.flush_sync = s3_q.flush_sync;
    enc.off_end    = s3_q.off_end;
    enc.flush_if   = s3_q.flush_if;
    enc.flush_reg  = s3_q.flush_reg;
    enc.ts         = s3_q.ts;
    unique case (s3_q.kind)
      REC_DISC: begin
        if (s3_hit) begin
          enc.is_hit   = 1'b1;
          enc.hit_idx  = HIT_IDX_W'(s3_idx);
          enc.bytes    = EB'({IREC_HIT_PFX, HIT_IDX_W'(s3_idx)});
          enc.len      = ENC_LEN_W'(1);
        end else begin
          enc.bytes    = EB'({IREC_MISS_PFX, n_first, n_second}) | (first_b << 8) |
                         (second_b << (8 + 16 * n_first));
          enc.len      = ENC_LEN_W'(1) + ENC_LEN_W'({n_first, 1'b0}) +
                         ENC_LEN_W'({n_second, 1'b0});
        end
      end
      REC_TRAP: begin
        if (s3_q.trap_nh) begin
          // handler unknown (trap pending at a SYNC_END): nh = 7, no handler slices
          enc.bytes    = EB'({IREC_TRAP_PFX, s3_q.irq, 1'b0, n_first}) |
                         (EB'(s3_q.cause) << 8) | (EB'({5'b0, TRAP_NH_UNKNOWN}) << 16) |
                         (first_b << 24);
          enc.len      = ENC_LEN_W'(3) + ENC_LEN_W'({n_first, 1'b0});
        end else begin
          enc.bytes    = EB'({IREC_TRAP_PFX, s3_q.irq, 1'b0, n_first}) |
                         (EB'(s3_q.cause) << 8) | (EB'({5'b0, n_second}) << 16) |
                         (first_b << 24) | (second_b << (24 + 16 * n_first));
          enc.len      = ENC_LEN_W'(3) + ENC_LEN_W'({n_first, 1'b0}) +
                         ENC_LEN_W'({n_second, 1'b0});
        end
      end
      REC_PRIV: begin
        enc.bytes      = EB'({IREC_PRIV_PFX, s3_q.priv});
        enc.len        = ENC_LEN_W'(1);
      end
      REC_OFF: begin
        // TRACE_OFF, one byte like PRIV; the SYNC_END that follows it clears the dictionary
        enc.bytes      = EB'({IREC_OFF_PFX, s3_q.off_reason});
        enc.len        = ENC_LEN_W'(1);
      end
      REC_SYNC: begin
        enc.kind       = ENC_SYNC;
        enc.bytes      = EB'({s3_q.a1, 5'b0, SYNC_START, s3_q.priv});
        enc.len        = ENC_LEN_W'(ISYNC_BYTES);
      end
      REC_OVF: begin
        enc.kind       = ENC_OVF;
        enc.bytes      = EB'(s3_q.a0[OVF_BYTES*8-1:0]);
        enc.len        = ENC_LEN_W'(OVF_BYTES);
      end
      REC_FLUSH: begin
        enc.kind = ENC_FLUSH;
        if (s3_q.flush_sync) begin
          enc.bytes    = EB'({s3_q.a1, 5'b0, SYNC_END, s3_q.priv});
          enc.len      = ENC_LEN_W'(ISYNC_BYTES);
        end
      end
      default: begin
        enc.kind = ENC_INST;
      end
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s3_valid_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (s2_load) begin
        s2_valid_q <= 1'b1;
      end else if (s2_fire) begin
        s2_valid_q <= 1'b0;
      end
      if (s2_fire) begin
        s3_valid_q <= 1'b1;
      end else if (s3_fire) begin
        s3_valid_q <= 1'b0;
      end
      if (s3_fire) begin
        out_valid_q <= 1'b1;
      end else if (out_take_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // stage payloads: datapath, loaded when the stage takes a record
  always_ff @(posedge clk_i) begin
    if (s2_load) begin
      s2_q <= rec_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s3_hv_q <= '0;
    end else if (s2_fire) begin
      s3_hv_q <= s2_hv;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_fire) begin
      s3_q <= s2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_fire) begin
      out_q <= enc;
    end
  end

  // dictionary control: valid bits and FIFO write index
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dict_v_q <= '0;
      widx_q   <= '0;
    end else if (clr_now) begin
      dict_v_q <= '0;
      widx_q   <= '0;
    end else if (wr_now) begin
      dict_v_q <= dict_v_q | widx_oh;
      widx_q   <= widx_q + 1'b1;
    end
  end

  // dictionary pairs: datapath, written on a miss
  for (genvar i = 0; i < DICT_ENTRIES; i++) begin : g_dict
    always_ff @(posedge clk_i) begin
      if (wr_now && widx_oh[i]) begin
        dict_b_q[i] <= s3_q.a0;
        dict_t_q[i] <= s3_q.a1;
      end
    end
  end

  // slice reference: the last address emitted in sliced form (the epc of a trap with unknown
  // handler), or the SYNC pc
  logic ref_epc;  // R takes the epc

  assign ref_epc = (s3_q.kind == REC_TRAP) && s3_q.trap_nh;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_q <= '0;
    end else if (s3_fire && (s3_miss || (s3_q.kind == REC_TRAP) || s3_clear)) begin
      ref_q <= ref_epc ? s3_q.a0 : s3_q.a1;
    end
  end

  assign out_valid_o  = out_valid_q;
  assign out_o        = out_q;
  assign busy_o       = s2_valid_q || s3_valid_q || out_valid_q;

endmodule
