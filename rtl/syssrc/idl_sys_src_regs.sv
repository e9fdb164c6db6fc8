// idl_sys_src_regs: register slice of the system message source (frame 8, system clock).
// Function: SYS_CTRL, SYS_SYNC_PERIOD, SYS_STATUS, SYS_DROP_COUNT and the write-only
//   stimulus registers SYS_STIM1..4, as in doc/sys_src.rst; writes honour the byte strobes;
//   an unmapped offset answers err and changes nothing. A stimulus write with at least one
//   strobe set while EN is set gives one stim_o pulse with its length and bytes (a byte
//   whose strobe is clear is 0).
// Latency: ack one cycle after req rises, with rdata and err; a write takes effect at that
//   edge; stim_o is registered at that edge (high in the cycle after it).
// Handshakes: reg_* is the idl_reg_if device side (req held until ack). A stimulus write
//   never waits: the source drops it if its queue is full.
module idl_sys_src_regs
  import idl_pkg::*;
  import idl_sys_src_pkg::*;
(
  // clock and reset
  input  logic                          clk_i,          // system clock
  input  logic                          rst_ni,         // synchronous reset
  // register bus (device)
  input  logic                          reg_req_i,      // access request, held until ack
  input  logic                          reg_we_i,       // write
  /* verilator lint_off UNUSEDSIGNAL */ // addr[1:0]: registers are word aligned
  input  logic [FRAME_OFS_W-1:0]        reg_addr_i,     // byte offset in the frame
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [REG_DATA_W-1:0]         reg_wdata_i,    // write data
  input  logic [REG_STRB_W-1:0]         reg_wstrb_i,    // byte strobes
  output logic                          reg_ack_o,      // one-cycle completion
  output logic [REG_DATA_W-1:0]         reg_rdata_o,    // read data
  output logic                          reg_err_o,      // unmapped offset
  // configuration out
  output logic                          en_o,           // SYS_CTRL.EN
  output logic [SPER_W-1:0]             sync_period_o,  // SYS_SYNC_PERIOD
  output logic                          stim_o,         // pulse: stimulus event
  output logic [STIM_LEN_W-1:0]         stim_len_o,     // its length, 1..4
  output logic [STIM_BYTES*8-1:0]       stim_data_o,    // its bytes
  // status in
  input  logic                          ovf_start_i,    // pulse: events began to drop
  input  logic [3:0]                    drop_num_i,     // events dropped this cycle
  input  logic                          idle_i          // queue empty, nothing pending
);

  localparam int unsigned ST_ENABLED = 0;
  localparam int unsigned ST_OVF = 1;
  localparam int unsigned ST_IDLE = 2;

  logic                    en_q;
  logic [SPER_W-1:0]       sync_period_q;
  logic                    ovf_flag_q;
  logic [STAT_W-1:0]       drop_cnt_q;
  logic                    stim_q;
  logic [STIM_LEN_W-1:0]   stim_len_q;
  logic [STIM_BYTES*8-1:0] stim_data_q;
  logic                    ack_q;
  logic [REG_DATA_W-1:0]   rdata_q;
  logic                    err_q;

  // ---- access decode ---------------------------------------------------------------------
  logic                   acc;
  logic                   wr;
  logic                   mapped;
  logic                   is_stim;
  logic [REG_DATA_W-1:0]  bmask;
  logic [FRAME_OFS_W-1:0] ofs;

  assign acc = reg_req_i && !ack_q;
  assign ofs = {reg_addr_i[FRAME_OFS_W-1:2], 2'b00};

  always_comb begin
    for (int unsigned b = 0; b < REG_STRB_W; b++) begin
      bmask[b*8+:8] = {8{reg_wstrb_i[b]}};
    end
  end

  assign is_stim = (ofs == SOFS_STIM1) || (ofs == SOFS_STIM2) || (ofs == SOFS_STIM3)
                   || (ofs == SOFS_STIM4);
  assign mapped  = (ofs == SOFS_CTRL) || (ofs == SOFS_SYNC_PERIOD) || (ofs == SOFS_STATUS)
                   || (ofs == SOFS_DROP_COUNT) || is_stim;
  assign wr      = acc && reg_we_i && mapped;

  // ---- read data -----------------------------------------------------------------------
  logic [REG_DATA_W-1:0] rdata_d;

  always_comb begin
    rdata_d = '0;
    unique case (ofs)
      SOFS_CTRL:        rdata_d[0] = en_q;
      SOFS_SYNC_PERIOD: rdata_d[SPER_W-1:0] = sync_period_q;
      SOFS_STATUS: begin
        rdata_d[ST_ENABLED] = en_q;
        rdata_d[ST_OVF]     = ovf_flag_q;
        rdata_d[ST_IDLE]    = idle_i;
      end
      SOFS_DROP_COUNT:  rdata_d = drop_cnt_q;
      default:          rdata_d = '0;
    endcase
  end

  // ---- stimulus ------------------------------------------------------------------------
  logic                  stim_d;
  logic [STIM_LEN_W-1:0] stim_len_d;

  assign stim_d     = wr && is_stim && en_q && (reg_wstrb_i != '0);
  assign stim_len_d = STIM_LEN_W'(ofs[3:2]) + 1'b1;  // STIM1 at 0x010 .. STIM4 at 0x01C

  // ---- registers -----------------------------------------------------------------------
  logic st_clr;

  assign st_clr = wr && (ofs == SOFS_STATUS) && reg_wstrb_i[0] && reg_wdata_i[ST_OVF];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      en_q          <= 1'b0;
      sync_period_q <= RST_SYNC_PERIOD;
    end else if (wr) begin
      unique case (ofs)
        SOFS_CTRL: begin
          if (reg_wstrb_i[0]) begin
            en_q <= reg_wdata_i[0];
          end
        end
        SOFS_SYNC_PERIOD: begin
          sync_period_q <= (sync_period_q & ~bmask[SPER_W-1:0])
                           | (reg_wdata_i[SPER_W-1:0] & bmask[SPER_W-1:0]);
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ovf_flag_q <= 1'b0;
      drop_cnt_q <= '0;
      stim_q     <= 1'b0;
      ack_q      <= 1'b0;
      rdata_q    <= '0;
      err_q      <= 1'b0;
    end else begin
      ovf_flag_q <= ovf_start_i || (ovf_flag_q && !st_clr);
      if (STAT_W'(drop_num_i) > ~drop_cnt_q) begin
        drop_cnt_q <= '1;
      end else begin
        drop_cnt_q <= drop_cnt_q + STAT_W'(drop_num_i);
      end
      stim_q <= stim_d;
      ack_q  <= acc;
      if (acc) begin
        rdata_q <= reg_we_i ? '0 : rdata_d;
        err_q   <= !mapped;
      end
    end
  end

  // stimulus bytes: loaded with their pulse (datapath)
  always_ff @(posedge clk_i) begin
    if (stim_d) begin
      stim_len_q  <= stim_len_d;
      stim_data_q <= reg_wdata_i & bmask;
    end
  end

  assign en_o          = en_q;
  assign sync_period_o = sync_period_q;
  assign stim_o        = stim_q;
  assign stim_len_o    = stim_len_q;
  assign stim_data_o   = stim_data_q;
  assign reg_ack_o     = ack_q;
  assign reg_rdata_o   = rdata_q;
  assign reg_err_o     = err_q;

endmodule
