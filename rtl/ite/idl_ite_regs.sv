// idl_ite_regs: register slice of the instruction trace encoder (frame 16 + i, core clock).
// Function: ITE_CTRL, ITE_SYNC_PERIOD, ITE_IDLE_CLOSE, ITE_FLUSH, ITE_STATUS,
//   ITE_OVF_COUNT, ITE_DROP_COUNT, ITE_CLKGATE and the trace filter registers (0x020 to
//   0x07C) as in doc/registers.rst; writes honour the byte strobes; an offset that is not a
//   register, and a write to a quasi-static filter register while EN reads 1, answer err and
//   change nothing.
//   A write that clears ITE_CTRL.EN while it is set also requests a flush with SYNC, like an
//   ITE_FLUSH write with [1] set. ITE_FLUSH[0] reads 1 from such a request until every
//   register flush requested so far has completed (overlapping requests: one while another
//   waits joins it, a later one adds one).
// Latency: ack one cycle after req rises, with rdata and err; a write takes effect at that
//   edge; the flush of an ITE_FLUSH write, and that of a write that clears EN, is requested
//   in the cycle after that edge (registered), with the slots retired in the write's cycle.
//   ITE_DROP_COUNT adds the events dropped in a cycle one edge later than the other counters
//   (the drop number is registered before the 32-bit saturating add).
// Handshakes: reg_* is the idl_reg_if device side (req held until ack, one access at a
//   time). On the ungated core clock, so software reaches it while the pipeline is gated.
module idl_ite_regs
  import idl_pkg::*;
  import idl_ite_pkg::*;
#(
  parameter int unsigned DROP_W = 3,  // width of drop_num_i
  parameter int unsigned FLQ_W  = 6,  // register flushes in flight (entries past stage 1)
  parameter int unsigned OFF_W  = 2   // width of off_num_i
) (
  // clock and reset
  input  logic                    clk_i,            // ungated core clock
  input  logic                    rst_ni,           // synchronous reset
  // register bus (device)
  input  logic                    reg_req_i,        // access request, held until ack
  input  logic                    reg_we_i,         // write
  /* verilator lint_off UNUSEDSIGNAL */ // addr[1:0]: registers are word aligned
  input  logic [FRAME_OFS_W-1:0]  reg_addr_i,       // byte offset in the frame
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [REG_DATA_W-1:0]   reg_wdata_i,      // write data
  input  logic [REG_STRB_W-1:0]   reg_wstrb_i,      // byte strobes
  output logic                    reg_ack_o,        // one-cycle completion
  output logic [REG_DATA_W-1:0]   reg_rdata_o,      // read data
  output logic                    reg_err_o,        // unmapped offset
  // configuration out
  output logic                    en_o,             // ITE_CTRL.EN
  output logic [CFG16_W-1:0]      sync_period_o,    // ITE_SYNC_PERIOD
  output logic [CFG16_W-1:0]      idle_close_o,     // ITE_IDLE_CLOSE
  output logic [CFG16_W-1:0]      cg_cycles_o,      // ITE_CLKGATE[15:0]
  output logic                    cg_en_o,          // ITE_CLKGATE[31]
  output logic                    flush_req_o,      // pulse: ITE_FLUSH written with [0]
  output logic                    flush_sync_o,     // ITE_FLUSH[1] of that write
  output logic                    flush_dis_o,      // pulse: EN cleared, flush with SYNC
  output ite_filt_cfg_t           filt_o,           // trace filter registers
  // status in
  input  logic                    flush_wait_i,     // a register flush waits in stage 1
  input  logic                    flush_wr_i,       // pulse: its entry entered the buffer
  input  logic                    flush_done_i,     // pulse: a register flush completed
  input  logic                    gated_i,          // pipeline clock is gated
  input  logic                    ovf_start_i,      // pulse: an overflow began
  input  logic                    ovf_msg_i,        // pulse: an OVERFLOW marker was written
  input  logic [DROP_W-1:0]       drop_num_i,       // events dropped this cycle
  input  logic                    on_i,             // filter: trace state on
  input  logic                    ss_i,             // filter: start/stop state
  input  logic [SEQ_STATE_W-1:0]  seq_i,            // sequencer state, core domain
  input  logic [OFF_W-1:0]        off_num_i,        // TRACE_OFF records written this cycle
  input  trace_off_e              off_reason_i      // reason of the last of them
);

  // register offsets
  localparam logic [FRAME_OFS_W-1:0] OFS_CTRL = 12'h000;
  localparam logic [FRAME_OFS_W-1:0] OFS_SYNC_PERIOD = 12'h004;
  localparam logic [FRAME_OFS_W-1:0] OFS_IDLE_CLOSE = 12'h008;
  localparam logic [FRAME_OFS_W-1:0] OFS_FLUSH = 12'h00C;
  localparam logic [FRAME_OFS_W-1:0] OFS_STATUS = 12'h010;
  localparam logic [FRAME_OFS_W-1:0] OFS_OVF_COUNT = 12'h014;
  localparam logic [FRAME_OFS_W-1:0] OFS_DROP_COUNT = 12'h018;
  localparam logic [FRAME_OFS_W-1:0] OFS_CLKGATE = 12'h01C;
  localparam logic [FRAME_OFS_W-1:0] OFS_FILT_CTRL = 12'h020;
  localparam logic [FRAME_OFS_W-1:0] OFS_SS_CTRL = 12'h024;
  localparam logic [FRAME_OFS_W-1:0] OFS_FILT_STATUS = 12'h028;
  localparam logic [FRAME_OFS_W-1:0] OFS_OFF_COUNT = 12'h02C;
  localparam logic [FRAME_OFS_W-1:0] OFS_START_L = 12'h030;
  localparam logic [FRAME_OFS_W-1:0] OFS_START_H = 12'h034;
  localparam logic [FRAME_OFS_W-1:0] OFS_STOP_L = 12'h038;
  localparam logic [FRAME_OFS_W-1:0] OFS_STOP_H = 12'h03C;
  localparam logic [FRAME_OFS_W-1:0] OFS_RANGE = 12'h040;  // + 0x10 r: LO_L, LO_H, HI_L, HI_H
  localparam logic [FRAME_OFS_W-1:0] OFS_LAST = 12'h07C;  // last register of the frame

  // reset values
  localparam logic [CFG16_W-1:0] RST_SYNC_PERIOD = 16'd1024;
  localparam logic [CFG16_W-1:0] RST_IDLE_CLOSE = 16'd64;
  localparam logic [CFG16_W-1:0] RST_CG_CYCLES = 16'd16;
  localparam logic [FLT_PRIV_W-1:0] RST_PRIV_MASK = '1;  // every level traced
  localparam logic [FLT_SEQ_W-1:0] RST_SEQ_MASK = '1;  // every sequencer state traced

  // ITE_FILT_CTRL, ITE_SS_CTRL and ITE_FILT_STATUS field positions
  localparam int unsigned FC_PRIV = 0;  // [2:0]
  localparam int unsigned FC_SEQ = 4;  // [7:4]
  localparam int unsigned FC_REN = 8;  // [11:8]
  localparam int unsigned FC_REXCL = 12;  // [15:12]
  localparam int unsigned SS_START_EN = 0;
  localparam int unsigned SS_STOP_EN = 1;
  localparam int unsigned FS_ON = 0;
  localparam int unsigned FS_SS = 1;
  localparam int unsigned FS_SEQ = 2;  // [3:2]
  localparam int unsigned FS_REASON = 4;  // [5:4]
  localparam int unsigned HALF_W = PC_W / 2;  // a 64-bit address is two registers

  // status bit positions
  localparam int unsigned ST_ENABLED = 0;
  localparam int unsigned ST_GATED = 1;
  localparam int unsigned ST_OVF = 2;
  localparam int unsigned CG_EN_BIT = 31;

  logic                  en_q;
  logic [CFG16_W-1:0]    sync_period_q;
  logic [CFG16_W-1:0]    idle_close_q;
  logic [CFG16_W-1:0]    cg_cycles_q;
  logic                  cg_en_q;
  logic                  ovf_flag_q;     // ITE_STATUS[2]
  logic [FLQ_W-1:0]      fl_cnt_q;       // register flushes past stage 1, not completed
  logic                  dis_q;          // the write at the last edge cleared EN while set
  logic                  flush_q;        // the write at the last edge was an ITE_FLUSH flush
  logic                  flush_sync_q;   // ITE_FLUSH[1] of that write (datapath)
  logic                  fl_busy;        // ITE_FLUSH[0] read: flush in progress
  logic [STAT_CNT_W-1:0] ovf_cnt_q;      // ITE_OVF_COUNT
  logic [STAT_CNT_W-1:0] drop_cnt_q;     // ITE_DROP_COUNT
  logic [DROP_W-1:0]     drop_num_q;     // events dropped in the previous cycle
  logic                  ack_q;
  logic [REG_DATA_W-1:0] rdata_q;
  logic                  err_q;
  // trace filter (doc/filter.rst); ITE_FILT_CTRL is live, the others are quasi-static
  logic [FLT_PRIV_W-1:0]           priv_mask_q;   // ITE_FILT_CTRL.PRIV_MASK
  logic [FLT_SEQ_W-1:0]            seq_mask_q;    // ITE_FILT_CTRL.SEQ_MASK
  logic [FLT_RANGES-1:0]           range_en_q;    // ITE_FILT_CTRL.RANGE_EN
  logic [FLT_RANGES-1:0]           range_excl_q;  // ITE_FILT_CTRL.RANGE_EXCL
  logic                            start_en_q;    // ITE_SS_CTRL.START_EN
  logic                            stop_en_q;     // ITE_SS_CTRL.STOP_EN
  logic [PC_W-1:0]                 start_q;       // ITE_START_H, ITE_START_L
  logic [PC_W-1:0]                 stop_q;        // ITE_STOP_H, ITE_STOP_L
  logic [FLT_RANGES-1:0][PC_W-1:0] lo_q;          // ITE_RANGE_LO_H(r), ITE_RANGE_LO_L(r)
  logic [FLT_RANGES-1:0][PC_W-1:0] hi_q;          // ITE_RANGE_HI_H(r), ITE_RANGE_HI_L(r)
  logic [STAT_CNT_W-1:0]           off_cnt_q;     // ITE_OFF_COUNT
  logic [OFF_W-1:0]                off_num_q;     // TRACE_OFF records of the previous cycle
  trace_off_e                      reason_q;      // ITE_FILT_STATUS.REASON

  // ---------------------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------------------
  logic                  acc;      // access accepted this cycle
  logic                  wr;       // write access accepted
  logic                  mapped;   // offset is a register
  logic                  quasi;    // a quasi-static filter register
  logic                  locked;   // a write to it while EN reads 1: err, no change
  logic [REG_DATA_W-1:0] bmask;    // byte strobes as a bit mask
  logic [REG_DATA_W-1:0] wbits;    // written bits (data and strobe)
  logic [FRAME_OFS_W-1:0] ofs;     // word-aligned offset

  assign acc = reg_req_i && !ack_q;
  assign ofs = {reg_addr_i[FRAME_OFS_W-1:2], 2'b00};

  always_comb begin
    for (int unsigned b = 0; b < REG_STRB_W; b++) begin
      bmask[b*8+:8] = {8{reg_wstrb_i[b]}};
    end
  end

  assign wbits = reg_wdata_i & bmask;

  // Every word offset from 0x000 to 0x07C is a register.
  assign mapped = (ofs <= OFS_LAST);
  assign quasi  = (ofs == OFS_SS_CTRL) || (ofs >= OFS_START_L);
  assign locked = reg_we_i && quasi && en_q;
  assign wr     = acc && reg_we_i && mapped && !locked;

  // Range registers: 0x040 + 0x10 r + 4 w, w = 0 LO_L, 1 LO_H, 2 HI_L, 3 HI_H.
  logic                          rng_sel;  // the offset is a range register
  logic [$clog2(FLT_RANGES)-1:0] rng_r;    // its range
  logic                          rng_hi;   // HI (else LO)
  logic                          rng_top;  // bits [63:32] (else [31:0])

  assign rng_sel = (ofs >= OFS_RANGE);
  assign rng_r   = ofs[5:4];
  assign rng_hi  = ofs[3];
  assign rng_top = ofs[2];

  // merge written bytes into a 32-bit half of an address
  function automatic logic [HALF_W-1:0] wr32(
    input logic [HALF_W-1:0] old, input logic [HALF_W-1:0] data, input logic [HALF_W-1:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // the 32-bit half of a 64-bit register that an offset names
  function automatic logic [HALF_W-1:0] half(input logic [PC_W-1:0] v, input logic top);
    return top ? v[PC_W-1:HALF_W] : v[HALF_W-1:0];
  endfunction

  // merge written bytes into a field
  function automatic logic [CFG16_W-1:0] wr16(
    input logic [CFG16_W-1:0] old, input logic [CFG16_W-1:0] data, input logic [CFG16_W-1:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------
  logic [REG_DATA_W-1:0] rdata_d;

  always_comb begin
    rdata_d = '0;
    unique case (ofs)
      OFS_CTRL:        rdata_d[0] = en_q;
      OFS_SYNC_PERIOD: rdata_d[CFG16_W-1:0] = sync_period_q;
      OFS_IDLE_CLOSE:  rdata_d[CFG16_W-1:0] = idle_close_q;
      OFS_FLUSH:       rdata_d[0] = fl_busy;
      OFS_STATUS: begin
        rdata_d[ST_ENABLED] = en_q;
        rdata_d[ST_GATED]   = gated_i;
        rdata_d[ST_OVF]     = ovf_flag_q;
      end
      OFS_OVF_COUNT:   rdata_d = ovf_cnt_q;
      OFS_DROP_COUNT:  rdata_d = drop_cnt_q;
      OFS_CLKGATE: begin
        rdata_d[CFG16_W-1:0] = cg_cycles_q;
        rdata_d[CG_EN_BIT]   = cg_en_q;
      end
      OFS_FILT_CTRL: begin
        rdata_d[FC_PRIV+:FLT_PRIV_W]   = priv_mask_q;
        rdata_d[FC_SEQ+:FLT_SEQ_W]     = seq_mask_q;
        rdata_d[FC_REN+:FLT_RANGES]    = range_en_q;
        rdata_d[FC_REXCL+:FLT_RANGES]  = range_excl_q;
      end
      OFS_SS_CTRL: begin
        rdata_d[SS_START_EN] = start_en_q;
        rdata_d[SS_STOP_EN]  = stop_en_q;
      end
      OFS_FILT_STATUS: begin
        rdata_d[FS_ON]                 = on_i;
        rdata_d[FS_SS]                 = ss_i;
        rdata_d[FS_SEQ+:SEQ_STATE_W]   = seq_i;
        rdata_d[FS_REASON+:2]          = reason_q;
      end
      OFS_OFF_COUNT:   rdata_d = off_cnt_q;
      OFS_START_L:     rdata_d = start_q[HALF_W-1:0];
      OFS_START_H:     rdata_d = start_q[PC_W-1:HALF_W];
      OFS_STOP_L:      rdata_d = stop_q[HALF_W-1:0];
      OFS_STOP_H:      rdata_d = stop_q[PC_W-1:HALF_W];
      default: begin
        rdata_d = '0;
        if (rng_sel) begin
          rdata_d = half(rng_hi ? hi_q[rng_r] : lo_q[rng_r], rng_top);
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Counters and flags
  // ---------------------------------------------------------------------------------------
  logic                  st_clr;      // W1C of ITE_STATUS[2]
  logic [STAT_CNT_W-1:0] drop_cnt_d;
  logic [STAT_CNT_W-1:0] ovf_cnt_d;

  assign st_clr = wr && (ofs == OFS_STATUS) && wbits[ST_OVF];

  // A write that clears EN while it is set requests a flush with SYNC. It is registered, so
  // the request reaches stage 1 in the cycle in which stage 1 filters the last slots sampled
  // with EN set, and the flush entry lands behind their entries.
  logic dis_d;

  assign dis_d = wr && (ofs == OFS_CTRL) && reg_wstrb_i[0] && !reg_wdata_i[0] && en_q;

  // An ITE_FLUSH write is registered too: the request opens the pipeline's clock gate, and a
  // register decode straight into the gate's enable latch would leave no timing margin.
  logic flush_d;

  assign flush_d = wr && (ofs == OFS_FLUSH) && reg_wstrb_i[0] && reg_wdata_i[0];

  // The drop number arrives late in the cycle (after stage 1's space check); it is
  // registered first, so the 32-bit saturating add starts from flops.
  always_comb begin
    if (STAT_CNT_W'(drop_num_q) > ~drop_cnt_q) begin
      drop_cnt_d = '1;
    end else begin
      drop_cnt_d = drop_cnt_q + STAT_CNT_W'(drop_num_q);
    end
    ovf_cnt_d = ovf_cnt_q;
    if (ovf_msg_i && (ovf_cnt_q != '1)) begin
      ovf_cnt_d = ovf_cnt_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      en_q          <= 1'b0;
      sync_period_q <= RST_SYNC_PERIOD;
      idle_close_q  <= RST_IDLE_CLOSE;
      cg_cycles_q   <= RST_CG_CYCLES;
      cg_en_q       <= 1'b1;
    end else if (wr) begin
      unique case (ofs)
        OFS_CTRL: begin
          if (reg_wstrb_i[0]) begin
            en_q <= reg_wdata_i[0];
          end
        end
        OFS_SYNC_PERIOD: sync_period_q <= wr16(sync_period_q, reg_wdata_i[CFG16_W-1:0],
                                              bmask[CFG16_W-1:0]);
        OFS_IDLE_CLOSE:  idle_close_q  <= wr16(idle_close_q, reg_wdata_i[CFG16_W-1:0],
                                              bmask[CFG16_W-1:0]);
        OFS_CLKGATE: begin
          cg_cycles_q <= wr16(cg_cycles_q, reg_wdata_i[CFG16_W-1:0], bmask[CFG16_W-1:0]);
          if (reg_wstrb_i[3]) begin
            cg_en_q <= reg_wdata_i[CG_EN_BIT];
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Trace filter registers. ITE_FILT_CTRL is live: the compare stage reads it directly, so
  // slots sampled at the edge that accepts the write are compared with the new value. The
  // others are written only while EN reads 0 (locked above).
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      priv_mask_q  <= RST_PRIV_MASK;
      seq_mask_q   <= RST_SEQ_MASK;
      range_en_q   <= '0;
      range_excl_q <= '0;
      start_en_q   <= 1'b0;
      stop_en_q    <= 1'b0;
    end else if (wr && (ofs == OFS_FILT_CTRL)) begin
      if (reg_wstrb_i[0]) begin
        priv_mask_q <= reg_wdata_i[FC_PRIV+:FLT_PRIV_W];
        seq_mask_q  <= reg_wdata_i[FC_SEQ+:FLT_SEQ_W];
      end
      if (reg_wstrb_i[1]) begin
        range_en_q   <= reg_wdata_i[FC_REN+:FLT_RANGES];
        range_excl_q <= reg_wdata_i[FC_REXCL+:FLT_RANGES];
      end
    end else if (wr && (ofs == OFS_SS_CTRL) && reg_wstrb_i[0]) begin
      start_en_q <= reg_wdata_i[SS_START_EN];
      stop_en_q  <= reg_wdata_i[SS_STOP_EN];
    end
  end

  // addresses: reset 0 (doc/registers.rst), so they carry a reset although quasi-static
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      start_q <= '0;
      stop_q  <= '0;
      lo_q    <= '0;
      hi_q    <= '0;
    end else if (wr) begin
      unique case (ofs)
        OFS_START_L: start_q[HALF_W-1:0] <= wr32(start_q[HALF_W-1:0], reg_wdata_i, bmask);
        OFS_START_H: start_q[PC_W-1:HALF_W] <= wr32(start_q[PC_W-1:HALF_W], reg_wdata_i, bmask);
        OFS_STOP_L:  stop_q[HALF_W-1:0] <= wr32(stop_q[HALF_W-1:0], reg_wdata_i, bmask);
        OFS_STOP_H:  stop_q[PC_W-1:HALF_W] <= wr32(stop_q[PC_W-1:HALF_W], reg_wdata_i, bmask);
        default: begin
          if (rng_sel) begin
            if (rng_hi && rng_top) begin
              hi_q[rng_r][PC_W-1:HALF_W] <= wr32(hi_q[rng_r][PC_W-1:HALF_W], reg_wdata_i, bmask);
            end else if (rng_hi) begin
              hi_q[rng_r][HALF_W-1:0] <= wr32(hi_q[rng_r][HALF_W-1:0], reg_wdata_i, bmask);
            end else if (rng_top) begin
              lo_q[rng_r][PC_W-1:HALF_W] <= wr32(lo_q[rng_r][PC_W-1:HALF_W], reg_wdata_i, bmask);
            end else begin
              lo_q[rng_r][HALF_W-1:0] <= wr32(lo_q[rng_r][HALF_W-1:0], reg_wdata_i, bmask);
            end
          end
        end
      endcase
    end
  end

  // ITE_OFF_COUNT adds the TRACE_OFF records of a cycle one edge later (the number is late
  // in stage 1, so it is registered before the saturating add), like ITE_DROP_COUNT.
  logic [STAT_CNT_W-1:0] off_cnt_d;

  always_comb begin
    if (STAT_CNT_W'(off_num_q) > ~off_cnt_q) begin
      off_cnt_d = '1;
    end else begin
      off_cnt_d = off_cnt_q + STAT_CNT_W'(off_num_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      off_num_q <= '0;
      off_cnt_q <= '0;
      reason_q  <= OFF_RANGE;
    end else begin
      off_num_q <= off_num_i;
      off_cnt_q <= off_cnt_d;
      if (off_num_i != '0) begin
        reason_q <= off_reason_i;
      end
    end
  end

  // The SYNC flag of a flush write, held for its request pulse.
  always_ff @(posedge clk_i) begin
    if (flush_d) begin
      flush_sync_q <= reg_wdata_i[1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ovf_flag_q <= 1'b0;
      fl_cnt_q   <= '0;
      dis_q      <= 1'b0;
      flush_q    <= 1'b0;
      ovf_cnt_q  <= '0;
      drop_cnt_q <= '0;
      drop_num_q <= '0;
      ack_q      <= 1'b0;
      rdata_q    <= '0;
      err_q      <= 1'b0;
    end else begin
      ovf_flag_q <= ovf_start_i || (ovf_flag_q && !st_clr);
      fl_cnt_q   <= fl_cnt_q + FLQ_W'(flush_wr_i) - FLQ_W'(flush_done_i);
      dis_q      <= dis_d;
      flush_q    <= flush_d;
      ovf_cnt_q  <= ovf_cnt_d;
      drop_cnt_q <= drop_cnt_d;
      drop_num_q <= drop_num_i;
      ack_q      <= acc;
      if (acc) begin
        rdata_q <= reg_we_i ? '0 : rdata_d;
        err_q   <= !mapped || locked;
      end
    end
  end

  // A request is in progress while it waits in stage 1 or its entry is in the pipeline. The
  // request of an ITE_FLUSH write, and that of a write that clears EN, reaches stage 1 one
  // cycle after the write, in the cycle of the ack, in which no access is accepted; flush_q
  // and dis_q cover that cycle all the same. So the next read already sees either.
  assign fl_busy       = flush_wait_i || (fl_cnt_q != '0) || dis_q || flush_q;
  assign flush_req_o   = flush_q;
  assign flush_sync_o  = flush_sync_q;
  assign flush_dis_o   = dis_q;
  assign en_o          = en_q;
  assign sync_period_o = sync_period_q;
  assign idle_close_o  = idle_close_q;
  assign cg_cycles_o   = cg_cycles_q;
  assign cg_en_o       = cg_en_q;

  always_comb begin
    filt_o            = '0;
    filt_o.priv_mask  = priv_mask_q;
    filt_o.seq_mask   = seq_mask_q;
    filt_o.range_en   = range_en_q;
    filt_o.range_excl = range_excl_q;
    filt_o.start_en   = start_en_q;
    filt_o.stop_en    = stop_en_q;
    filt_o.start      = start_q;
    filt_o.stop       = stop_q;
    filt_o.lo         = lo_q;
    filt_o.hi         = hi_q;
  end
  assign reg_ack_o     = ack_q;
  assign reg_rdata_o   = rdata_q;
  assign reg_err_o     = err_q;

endmodule
