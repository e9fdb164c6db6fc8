// idl_sink_mem_regs: register frame 4 (memory sink) in the system domain.
// Function: decodes the frame's registers (doc/sink_mem.rst, Registers), holds the
//   configuration (EN, MODE, POST_COUNT, RPTR, THRESHOLD, BASE, SIZE, AXI attributes), the
//   bus-error and protocol-error logs (MSINK_ERR, W1C) and the code of the last start, and
//   turns writes into
//   one-cycle commands: start (EN 0 to 1), stop, software trigger, read-pointer write.
// Latency: regs.ack 1 cycle after regs.req; the response registers are loaded in the cycle
//   that accepts the access. After each ack the block ignores req for one cycle, so a host
//   that drops req in the cycle after ack is never served twice.
// Ring registers (BASE, SIZE) ignore writes while EN is 1, so the ring is static during a
//   capture. RPTR is cleared by a successful start (start_ok_i, the cycle after cmd_start_o).
module idl_sink_mem_regs
  import idl_pkg::*;
  import idl_sink_mem_pkg::*;
(
  // clock and reset (system domain)
  input  logic                   clk_i,              // system clock
  input  logic                   rst_ni,             // synchronous reset, active low
  // register access, frame 4
  idl_reg_if.dev                 regs,               // AW = FRAME_OFS_W
  // configuration
  output logic                   cfg_en_o,           // MSINK_CTRL.EN
  output logic [MODE_W-1:0]      cfg_mode_o,         // MSINK_CTRL.MODE
  output logic [REG_DATA_W-1:0]  cfg_post_count_o,   // MSINK_POST_COUNT
  output logic [REG_DATA_W-1:0]  cfg_threshold_o,    // MSINK_THRESHOLD
  output logic [OFS_W-1:0]       cfg_rptr_o,         // MSINK_RPTR, bits [2:0] zero
  output logic [AXI_ADDR_W-1:0]  cfg_base_o,         // MSINK_BASE
  output logic [REG_DATA_W-1:0]  cfg_size_o,         // MSINK_SIZE
  output logic [AXI_CACHE_W-1:0] cfg_cache_o,        // AWCACHE
  output logic [AXI_PROT_W-1:0]  cfg_prot_o,         // AWPROT
  output logic [AXI_QOS_W-1:0]   cfg_qos_o,          // AWQOS
  output logic                   cfg_bus_err_o,      // MSINK_ERR[0]
  output logic                   cfg_prot_err_o,     // MSINK_ERR[3]
  // commands (one-cycle pulses)
  output logic                   cmd_start_o,        // EN written from 0 to 1
  output logic                   cmd_stop_o,         // STOP written 1 with EN 1
  output logic                   cmd_trig_o,         // MSINK_TRIGGER written 1
  output logic                   cmd_rptr_o,         // MSINK_RPTR written
  // start result and bus-error log
  input  logic                   start_ok_i,         // the start of cmd_start_o succeeded
  input  logic [CODE_W-1:0]      start_code_i,       // code of the start of cmd_start_o
  input  logic                   err_log_i,          // pulse: first bus error of a capture
  input  logic [AXI_RESP_W-1:0]  err_resp_i,         // its BRESP
  input  logic [AXI_ADDR_W-1:0]  err_addr_i,         // its AWADDR (held)
  input  logic                   prot_log_i,         // pulse: a protocol error to log
  input  logic                   prot_cause_i,       // 1: BID is not AWID; 0: none outstanding
  input  logic [AXI_RESP_W-1:0]  prot_resp_i,        // its BRESP
  input  logic [AXI_ID_W-1:0]    prot_bid_i,         // its BID
  // status
  input  logic                   st_capturing_i,     // capture running
  input  logic                   st_wrapped_i,       // write pointer has wrapped
  input  logic                   st_triggered_i,     // trigger recorded
  input  logic                   st_stopped_i,       // capture ended, nothing busy
  input  logic                   st_thresh_i,        // fill at or above threshold
  input  logic                   st_trig_on_wrap_i,  // trigger came on the wrap cycle
  input  logic                   st_busy_i,          // data or bursts in flight
  input  logic                   st_stop_pend_i,     // stop flush pending
  input  logic [OFS_W-1:0]       st_wptr_i,          // write pointer
  input  logic [OFS_W-1:0]       st_trig_ptr_i,      // accept pointer after the trigger
  input  logic                   st_trig_wrapped_i,  // its wrapped flag
  input  logic [REG_DATA_W-1:0]  st_fill_i,          // fill in bytes
  // activity
  output logic                   busy_o              // an access is in progress
);

  // byte-address bits inside a 32-bit register (not decoded: registers are word aligned)
  localparam int unsigned WORD_LSB = $clog2(REG_STRB_W);
  localparam logic [REG_DATA_W-1:0] RESET_THRESHOLD = '1;  // never reached

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,  // waiting for an access
    ST_ACK  = 2'd1,  // ack this cycle
    ST_HOLD = 2'd2   // cycle after ack: req ignored
  } state_e;

  state_e                 state_q;
  state_e                 state_d;
  logic                   start;       // access accepted this cycle
  logic                   wr;          // accepted write
  logic                   wr_byte0;    // accepted write with strobe of byte 0
  logic [FRAME_OFS_W-1:0] ofs;         // word-aligned offset
  logic                   hit;         // offset is a register of the frame
  logic [REG_DATA_W-1:0]  rd_mux;      // read data
  logic [REG_DATA_W-1:0]  wmask;       // byte strobes expanded to bits
  logic [REG_DATA_W-1:0]  rdata_q;     // response registers (datapath, loaded on start)
  logic                   err_q;
  logic                   en_q;
  logic                   en_d;
  logic [MODE_W-1:0]      mode_q;
  logic [MODE_W-1:0]      mode_d;
  logic [REG_DATA_W-1:0]  post_count_q;
  logic [REG_DATA_W-1:0]  post_count_d;
  logic [REG_DATA_W-1:0]  threshold_q;
  logic [REG_DATA_W-1:0]  threshold_d;
  logic [REG_DATA_W-1:0]  rptr_q;      // bits [2:0] and [31] are kept zero
  logic [REG_DATA_W-1:0]  rptr_d;
  logic [REG_DATA_W-1:0]  base_lo_q;
  logic [REG_DATA_W-1:0]  base_lo_d;
  logic [ADDR_HI_W-1:0]   base_hi_q;
  logic [ADDR_HI_W-1:0]   base_hi_d;
  logic [REG_DATA_W-1:0]  size_q;
  logic [REG_DATA_W-1:0]  size_d;
  logic [AXI_CACHE_W-1:0] cache_q;
  logic [AXI_CACHE_W-1:0] cache_d;
  logic [AXI_PROT_W-1:0]  prot_q;
  logic [AXI_PROT_W-1:0]  prot_d;
  logic [AXI_QOS_W-1:0]   qos_q;
  logic [AXI_QOS_W-1:0]   qos_d;
  logic                   bus_err_q;
  logic                   bus_err_d;
  logic [AXI_RESP_W-1:0]  bus_resp_q;
  logic [AXI_RESP_W-1:0]  bus_resp_d;
  logic                   prot_err_q;   // MSINK_ERR[3]
  logic                   prot_err_d;
  logic                   prot_cause_q; // MSINK_ERR[4]
  logic [AXI_RESP_W-1:0]  prot_resp_q;  // MSINK_ERR[6:5]
  logic [AXI_ID_W-1:0]    prot_bid_q;   // MSINK_ERR[15:8]
  logic [CODE_W-1:0]      code_q;

  // ---- access decode -------------------------------------------------------------------
  assign ofs      = {regs.addr[FRAME_OFS_W-1:WORD_LSB], WORD_LSB'(0)};
  assign start    = regs.req && (state_q == ST_IDLE);
  assign wr       = start && regs.we;
  assign wr_byte0 = wr && regs.wstrb[0];

  always_comb begin
    for (int unsigned b = 0; b < REG_STRB_W; b++) begin
      wmask[8*b+:8] = {8{regs.wstrb[b]}};
    end
  end

  always_comb begin
    unique case (ofs)
      OFS_CTRL, OFS_STATUS, OFS_WPTR, OFS_TRIG_PTR, OFS_POST_COUNT, OFS_RPTR, OFS_THRESHOLD,
      OFS_FILL, OFS_TRIGGER, OFS_BASE_LO, OFS_BASE_HI, OFS_SIZE, OFS_AXI, OFS_ERR,
      OFS_ERR_ADDR_LO, OFS_ERR_ADDR_HI: hit = 1'b1;
      default: hit = 1'b0;
    endcase
  end

  // ---- read data -----------------------------------------------------------------------
  always_comb begin
    rd_mux = '0;
    unique case (ofs)
      OFS_CTRL: begin
        rd_mux[CTRL_EN_BIT]           = en_q;
        rd_mux[CTRL_MODE_LSB+:MODE_W] = mode_q;
      end
      OFS_STATUS: begin
        rd_mux[STATUS_CAPTURING]         = st_capturing_i;
        rd_mux[STATUS_WRAPPED]           = st_wrapped_i;
        rd_mux[STATUS_TRIGGERED]         = st_triggered_i;
        rd_mux[STATUS_STOPPED]           = st_stopped_i;
        rd_mux[STATUS_THRESH]            = st_thresh_i;
        rd_mux[STATUS_TRIG_ON_WRAP]      = st_trig_on_wrap_i;
        rd_mux[STATUS_BUSY]              = st_busy_i;
        rd_mux[STATUS_STOP_PEND]         = st_stop_pend_i;
        rd_mux[STATUS_BUS_ERR]           = bus_err_q;
        rd_mux[STATUS_CODE_LSB+:CODE_W]  = code_q;
        rd_mux[STATUS_PROT_ERR]          = prot_err_q;
      end
      OFS_WPTR:       rd_mux[OFS_W-1:0] = st_wptr_i;
      OFS_TRIG_PTR: begin
        rd_mux[OFS_W-1:0]     = st_trig_ptr_i;
        rd_mux[TRIG_WRAP_BIT] = st_trig_wrapped_i;
      end
      OFS_POST_COUNT: rd_mux = post_count_q;
      OFS_RPTR:       rd_mux = rptr_q;
      OFS_THRESHOLD:  rd_mux = threshold_q;
      OFS_FILL:       rd_mux = st_fill_i;
      OFS_BASE_LO:    rd_mux = base_lo_q;
      OFS_BASE_HI:    rd_mux[ADDR_HI_W-1:0] = base_hi_q;
      OFS_SIZE:       rd_mux = size_q;
      OFS_AXI: begin
        rd_mux[AXI_CACHE_LSB+:AXI_CACHE_W] = cache_q;
        rd_mux[AXI_PROT_LSB+:AXI_PROT_W]   = prot_q;
        rd_mux[AXI_QOS_LSB+:AXI_QOS_W]     = qos_q;
      end
      OFS_ERR: begin
        rd_mux[ERR_BIT]                   = bus_err_q;
        rd_mux[ERR_RESP_LSB+:AXI_RESP_W]  = bus_resp_q;
        rd_mux[ERR_PROT_BIT]              = prot_err_q;
        rd_mux[ERR_PROT_CAUSE]            = prot_cause_q;
        rd_mux[ERR_PROT_RESP+:AXI_RESP_W] = prot_resp_q;
        rd_mux[ERR_PROT_BID+:AXI_ID_W]    = prot_bid_q;
      end
      OFS_ERR_ADDR_LO: rd_mux = err_addr_i[REG_DATA_W-1:0];
      OFS_ERR_ADDR_HI: rd_mux[ADDR_HI_W-1:0] = err_addr_i[AXI_ADDR_W-1:REG_DATA_W];
      default:        rd_mux = '0;
    endcase
  end

  // ---- access sequencing ---------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: if (start) state_d = ST_ACK;
      ST_ACK:  state_d = ST_HOLD;
      ST_HOLD: state_d = ST_IDLE;
      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      rdata_q <= regs.we ? '0 : rd_mux;
      err_q   <= !hit;
    end
  end

  // ---- configuration -------------------------------------------------------------------
  always_comb begin
    en_d         = en_q;
    mode_d       = mode_q;
    post_count_d = post_count_q;
    threshold_d  = threshold_q;
    cache_d      = cache_q;
    prot_d       = prot_q;
    qos_d        = qos_q;
    if (wr_byte0 && ofs == OFS_CTRL) begin
      en_d   = regs.wdata[CTRL_EN_BIT];
      mode_d = regs.wdata[CTRL_MODE_LSB+:MODE_W];
    end
    if (wr && ofs == OFS_POST_COUNT) begin
      post_count_d = (post_count_q & ~wmask) | (regs.wdata & wmask);
    end
    if (wr && ofs == OFS_THRESHOLD) begin
      threshold_d = (threshold_q & ~wmask) | (regs.wdata & wmask);
    end
    if (wr_byte0 && ofs == OFS_AXI) begin
      cache_d = regs.wdata[AXI_CACHE_LSB+:AXI_CACHE_W];
      prot_d  = regs.wdata[AXI_PROT_LSB+:AXI_PROT_W];
    end
    if (wr && regs.wstrb[1] && ofs == OFS_AXI) begin
      qos_d = regs.wdata[AXI_QOS_LSB+:AXI_QOS_W];
    end
  end

  // The ring registers change only while EN is 0.
  always_comb begin
    base_lo_d = base_lo_q;
    base_hi_d = base_hi_q;
    size_d    = size_q;
    if (wr && !en_q && ofs == OFS_BASE_LO) begin
      base_lo_d = (base_lo_q & ~wmask) | (regs.wdata & wmask);
    end
    if (wr_byte0 && !en_q && ofs == OFS_BASE_HI) begin
      base_hi_d = regs.wdata[ADDR_HI_W-1:0];
    end
    if (wr && !en_q && ofs == OFS_SIZE) begin
      size_d = (size_q & ~wmask) | (regs.wdata & wmask);
    end
  end

  // Read pointer: bits [30:3] are kept; a successful start clears it (it comes the cycle after
  // the CTRL write, so it never meets an RPTR write).
  always_comb begin
    rptr_d = rptr_q;
    if (start_ok_i) begin
      rptr_d = '0;
    end else if (wr && ofs == OFS_RPTR) begin
      rptr_d = (rptr_q & ~wmask) | (regs.wdata & wmask);
    end
    rptr_d[BEAT_LSB-1:0] = '0;
    rptr_d[REG_DATA_W-1:OFS_W] = '0;
  end

  // Bus-error status: set by the first error of a capture, cleared by writing 1 to bit 0.
  // An error logged in the cycle of the clear wins.
  always_comb begin
    bus_err_d  = bus_err_q;
    bus_resp_d = bus_resp_q;
    if (err_log_i) begin
      bus_err_d  = 1'b1;
      bus_resp_d = err_resp_i;
    end else if (wr_byte0 && ofs == OFS_ERR && regs.wdata[ERR_BIT]) begin
      bus_err_d  = 1'b0;
      bus_resp_d = '0;
    end
  end

  // Protocol-error log: the caller logs only while MSINK_ERR[3] is clear; writing 1 to bit 3
  // clears the log fields. A response logged in the cycle of the clear wins.
  always_comb begin
    prot_err_d = prot_err_q;
    if (prot_log_i) begin
      prot_err_d = 1'b1;
    end else if (wr_byte0 && ofs == OFS_ERR && regs.wdata[ERR_PROT_BIT]) begin
      prot_err_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prot_err_q   <= 1'b0;
      prot_cause_q <= 1'b0;
      prot_resp_q  <= '0;
      prot_bid_q   <= '0;
    end else begin
      prot_err_q <= prot_err_d;
      if (prot_log_i) begin
        prot_cause_q <= prot_cause_i;
        prot_resp_q  <= prot_resp_i;
        prot_bid_q   <= prot_bid_i;
      end else if (!prot_err_d) begin
        prot_cause_q <= 1'b0;
        prot_resp_q  <= '0;
        prot_bid_q   <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      en_q         <= 1'b0;
      mode_q       <= MODE_CIRCULAR;
      post_count_q <= '0;
      threshold_q  <= RESET_THRESHOLD;
      rptr_q       <= '0;
      base_lo_q    <= '0;
      base_hi_q    <= '0;
      size_q       <= '0;
      cache_q      <= RESET_CACHE;
      prot_q       <= RESET_PROT;
      qos_q        <= RESET_QOS;
      bus_err_q    <= 1'b0;
      bus_resp_q   <= '0;
      code_q       <= CODE_OK;
    end else begin
      en_q         <= en_d;
      mode_q       <= mode_d;
      post_count_q <= post_count_d;
      threshold_q  <= threshold_d;
      rptr_q       <= rptr_d;
      base_lo_q    <= base_lo_d;
      base_hi_q    <= base_hi_d;
      size_q       <= size_d;
      cache_q      <= cache_d;
      prot_q       <= prot_d;
      qos_q        <= qos_d;
      bus_err_q    <= bus_err_d;
      bus_resp_q   <= bus_resp_d;
      if (cmd_start_o) begin
        code_q <= start_code_i;
      end
    end
  end

  // ---- commands ------------------------------------------------------------------------
  always_comb begin
    cmd_start_o = wr_byte0 && (ofs == OFS_CTRL) && regs.wdata[CTRL_EN_BIT] && !en_q;
    cmd_stop_o  = wr_byte0 && (ofs == OFS_CTRL) && regs.wdata[CTRL_EN_BIT] && en_q &&
                  regs.wdata[CTRL_STOP_BIT];
    cmd_trig_o  = wr_byte0 && (ofs == OFS_TRIGGER) && regs.wdata[TRIGGER_BIT];
    cmd_rptr_o  = wr && (ofs == OFS_RPTR);
  end

  // ---- outputs -------------------------------------------------------------------------
  assign cfg_en_o         = en_q;
  assign cfg_mode_o       = mode_q;
  assign cfg_post_count_o = post_count_q;
  assign cfg_threshold_o  = threshold_q;
  assign cfg_rptr_o       = rptr_q[OFS_W-1:0];
  assign cfg_base_o       = {base_hi_q, base_lo_q};
  assign cfg_size_o       = size_q;
  assign cfg_cache_o      = cache_q;
  assign cfg_prot_o       = prot_q;
  assign cfg_qos_o        = qos_q;
  assign cfg_bus_err_o    = bus_err_q;
  assign cfg_prot_err_o   = prot_err_q;
  assign busy_o           = (state_q != ST_IDLE);
  assign regs.ack         = (state_q == ST_ACK);
  assign regs.rdata       = rdata_q;
  assign regs.err         = err_q;

  // Registers are word aligned: the byte-address bits are not decoded.
  logic unused_addr_lsb;
  assign unused_addr_lsb = ^regs.addr[WORD_LSB-1:0];

endmodule
