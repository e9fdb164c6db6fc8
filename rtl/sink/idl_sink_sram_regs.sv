// idl_sink_sram_regs: register frame 3 (on-chip sink) in the trace domain.
// Function: decodes the frame's registers (doc/registers.rst, frame 3), holds the
//   configuration (EN, MODE, POST_COUNT, THRESHOLD, RPTR), turns writes of STOP, SINK_TRIGGER
//   and SINK_WPTR into one-cycle commands for the capture control, and reads SRAM words for
//   SINK_RDATA through a request to the RAM port arbiter.
// Latency: ordinary register: regs.ack 1 cycle after regs.req. SINK_RDATA: ram_rd_req_o from
//   the cycle after regs.req until ram_rd_grant_i; regs.ack 2 cycles after the grant.
// Handshakes: idl_reg_if device. Write side effects happen once, in the cycle that accepts
//   the access; after each ack the block ignores req for one cycle, so a host that drops
//   req in the cycle after ack is never served twice. ram_rd_req_o is held until granted;
//   ram_rdata_i is sampled in the cycle after the grant.
// Reset: configuration as in doc/registers.rst; THRESHOLD resets to DEPTH.
module idl_sink_sram_regs
  import idl_pkg::*;
#(
  parameter int unsigned W      = 64,    // SRAM word width (FUNNEL_W), 32 or 64
  parameter int unsigned DEPTH  = 4096,  // SRAM words
  localparam int unsigned PTR_W = $clog2(DEPTH),
  localparam int unsigned FILL_W = PTR_W + 1,
  localparam int unsigned MODE_W = 2  // SINK_CTRL.MODE
) (
  // clock and reset (trace domain)
  input  logic                  clk_i,              // trace clock
  input  logic                  rst_ni,             // synchronous reset, active low
  // register access, frame 3
  idl_reg_if.dev                regs,               // AW = FRAME_OFS_W
  // configuration and commands to the capture control
  output logic                  cfg_en_o,           // SINK_CTRL.EN
  output logic [MODE_W-1:0]     cfg_mode_o,         // SINK_CTRL.MODE
  output logic [REG_DATA_W-1:0] cfg_post_count_o,   // SINK_POST_COUNT
  output logic [REG_DATA_W-1:0] cfg_threshold_o,    // SINK_THRESHOLD
  output logic                  cmd_start_o,        // pulse: EN written from 0 to 1
  output logic                  cmd_stop_o,         // pulse: STOP written 1, EN stays 1
  output logic                  cmd_trig_o,         // pulse: SINK_TRIGGER written 1
  output logic                  cmd_wptr_o,         // pulse: SINK_WPTR written, EN is 0
  output logic [PTR_W-1:0]      cmd_wptr_val_o,     // new write pointer
  // status from the capture control
  input  logic                  st_capturing_i,     // words are being stored
  input  logic                  st_wrapped_i,       // write pointer has wrapped
  input  logic                  st_triggered_i,     // trigger recorded
  input  logic                  st_stopped_i,       // capture stopped
  input  logic                  st_thresh_i,        // fill at or above threshold
  input  logic                  st_trig_on_wrap_i,  // trigger came on a wrap cycle
  input  logic [PTR_W-1:0]      st_wptr_i,          // write pointer
  input  logic [PTR_W-1:0]      st_trig_ptr_i,      // write pointer after the trigger
  input  logic                  st_trig_wrapped_i,  // wrapped flag after the trigger
  input  logic [FILL_W-1:0]     st_fill_i,          // words stored since EN rose
  // SRAM read for SINK_RDATA
  output logic                  ram_rd_req_o,       // read wanted, held until granted
  output logic [PTR_W-1:0]      ram_rd_addr_o,      // word to read (SINK_RPTR)
  input  logic                  ram_rd_grant_i,     // read issued to the SRAM this cycle
  input  logic [W-1:0]          ram_rdata_i,        // SRAM read data, cycle after grant
  // activity
  output logic                  busy_o              // an access is in progress
);

  // Register offsets of frame 3 (doc/registers.rst)
  localparam logic [FRAME_OFS_W-1:0] OFS_CTRL = 12'h000;
  localparam logic [FRAME_OFS_W-1:0] OFS_STATUS = 12'h004;
  localparam logic [FRAME_OFS_W-1:0] OFS_WPTR = 12'h008;
  localparam logic [FRAME_OFS_W-1:0] OFS_TRIG_PTR = 12'h00C;
  localparam logic [FRAME_OFS_W-1:0] OFS_POST_COUNT = 12'h010;
  localparam logic [FRAME_OFS_W-1:0] OFS_RPTR = 12'h014;
  localparam logic [FRAME_OFS_W-1:0] OFS_RDATA = 12'h018;
  localparam logic [FRAME_OFS_W-1:0] OFS_THRESHOLD = 12'h01C;
  localparam logic [FRAME_OFS_W-1:0] OFS_FILL = 12'h020;
  localparam logic [FRAME_OFS_W-1:0] OFS_TRIGGER = 12'h024;
  localparam logic [FRAME_OFS_W-1:0] OFS_DEPTH = 12'h028;
  // SINK_CTRL fields
  localparam int unsigned CTRL_EN_BIT = 0;
  localparam int unsigned CTRL_MODE_LSB = 1;
  localparam int unsigned CTRL_STOP_BIT = 3;
  // SINK_STATUS fields
  localparam int unsigned STATUS_CAPTURING = 0;
  localparam int unsigned STATUS_WRAPPED = 1;
  localparam int unsigned STATUS_TRIGGERED = 2;
  localparam int unsigned STATUS_STOPPED = 3;
  localparam int unsigned STATUS_THRESH = 4;
  localparam int unsigned STATUS_TRIG_ON_WRAP = 5;
  // SINK_TRIGGER field: write 1 to trigger
  localparam int unsigned TRIGGER_BIT = 0;
  // byte-address bits inside a 32-bit register (not decoded: registers are word aligned)
  localparam int unsigned WORD_LSB = $clog2(REG_STRB_W);
  // SINK_TRIG_PTR wrapped flag
  localparam int unsigned TRIG_WRAP_BIT = 31;
  // 32-bit halves of one SRAM word, read low half first
  localparam int unsigned HALVES = W / REG_DATA_W;
  localparam int unsigned HALF_W = (HALVES > 1) ? $clog2(HALVES) : 1;
  localparam logic [HALF_W-1:0] LAST_HALF = HALF_W'(HALVES - 1);

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,  // waiting for an access
    ST_RAM    = 3'd1,  // SINK_RDATA read waiting for the RAM port
    ST_RDATA  = 3'd2,  // SRAM read data available this cycle
    ST_ACK    = 3'd3,  // ack this cycle
    ST_HOLD   = 3'd4   // cycle after ack: req ignored
  } state_e;

  state_e                  state_q;
  state_e                  state_d;
  logic                    start;        // access accepted this cycle
  logic                    wr;           // accepted write
  logic                    rd_ram;       // accepted read of SINK_RDATA
  logic [FRAME_OFS_W-1:0]  ofs;          // word-aligned offset
  logic                    hit;          // offset is a register of the frame
  logic [REG_DATA_W-1:0]   rd_mux;       // read data of an ordinary register
  logic [REG_DATA_W-1:0]   wmask;        // byte strobes expanded to bits
  logic                    wr_byte0;     // write with strobe of byte 0
  logic                    err_q;        // response registers (datapath, set on start)
  logic                    err_d;
  logic [REG_DATA_W-1:0]   rdata_q;
  logic [REG_DATA_W-1:0]   rdata_d;
  logic                    resp_en;      // load the response registers
  logic                    en_q;
  logic                    en_d;
  logic [MODE_W-1:0]       mode_q;
  logic [MODE_W-1:0]       mode_d;
  logic [REG_DATA_W-1:0]   post_count_q;
  logic [REG_DATA_W-1:0]   post_count_d;
  logic [REG_DATA_W-1:0]   threshold_q;
  logic [REG_DATA_W-1:0]   threshold_d;
  logic [PTR_W-1:0]        rptr_q;
  logic [PTR_W-1:0]        rptr_d;
  logic [HALF_W-1:0]       half_q;       // next 32-bit half of the word at rptr_q
  logic [HALF_W-1:0]       half_d;
  logic [REG_DATA_W-1:0]   ram_half;     // selected half of the SRAM word

  if (W != 32 && W != 64) begin : g_param_check_w
    $error("idl_sink_sram_regs: W must be 32 or 64");
  end
  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_param_check_depth_pow2
    $error("idl_sink_sram_regs: DEPTH must be a power of two, at least 2 (SINK_RPTR wraps)");
  end
  if (PTR_W > TRIG_WRAP_BIT) begin : g_param_check_depth
    $error("idl_sink_sram_regs: DEPTH must be below 2**31 (SINK_TRIG_PTR[31] is a flag)");
  end

  // ---- access decode -------------------------------------------------------------------
  assign ofs      = {regs.addr[FRAME_OFS_W-1:WORD_LSB], WORD_LSB'(0)};
  assign start    = regs.req && (state_q == ST_IDLE);
  assign wr       = start && regs.we;
  assign rd_ram   = start && !regs.we && (ofs == OFS_RDATA);
  assign wr_byte0 = wr && regs.wstrb[0];

  always_comb begin
    for (int unsigned b = 0; b < REG_STRB_W; b++) begin
      wmask[8*b+:8] = {8{regs.wstrb[b]}};
    end
  end

  always_comb begin
    hit = 1'b1;
    unique case (ofs)
      OFS_CTRL, OFS_STATUS, OFS_WPTR, OFS_TRIG_PTR, OFS_POST_COUNT, OFS_RPTR, OFS_RDATA,
      OFS_THRESHOLD, OFS_FILL, OFS_TRIGGER, OFS_DEPTH: hit = 1'b1;
      default: hit = 1'b0;
    endcase
  end

  // ---- read data of the ordinary registers ----------------------------------------------
  always_comb begin
    rd_mux = '0;
    unique case (ofs)
      OFS_CTRL: begin
        rd_mux[CTRL_EN_BIT]             = en_q;
        rd_mux[CTRL_MODE_LSB+:MODE_W]   = mode_q;
      end
      OFS_STATUS: begin
        rd_mux[STATUS_CAPTURING]    = st_capturing_i;
        rd_mux[STATUS_WRAPPED]      = st_wrapped_i;
        rd_mux[STATUS_TRIGGERED]    = st_triggered_i;
        rd_mux[STATUS_STOPPED]      = st_stopped_i;
        rd_mux[STATUS_THRESH]       = st_thresh_i;
        rd_mux[STATUS_TRIG_ON_WRAP] = st_trig_on_wrap_i;
      end
      OFS_WPTR:       rd_mux[PTR_W-1:0]    = st_wptr_i;
      OFS_TRIG_PTR: begin
        rd_mux[PTR_W-1:0]    = st_trig_ptr_i;
        rd_mux[TRIG_WRAP_BIT] = st_trig_wrapped_i;
      end
      OFS_POST_COUNT: rd_mux               = post_count_q;
      OFS_RPTR:       rd_mux[PTR_W-1:0]    = rptr_q;
      OFS_THRESHOLD:  rd_mux               = threshold_q;
      OFS_FILL:       rd_mux[FILL_W-1:0]   = st_fill_i;
      OFS_DEPTH:      rd_mux               = REG_DATA_W'(DEPTH);
      default:        rd_mux               = '0;
    endcase
  end

  // ---- access sequencing ---------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (rd_ram) begin
          state_d = ST_RAM;
        end else if (start) begin
          state_d = ST_ACK;
        end
      end
      ST_RAM: begin
        if (ram_rd_grant_i) begin
          state_d = ST_RDATA;
        end
      end
      ST_RDATA: state_d = ST_ACK;
      ST_ACK:   state_d = ST_HOLD;
      ST_HOLD:  state_d = ST_IDLE;
      default:  state_d = ST_IDLE;
    endcase
  end

  // The half select picks the 32 bits of the SRAM word that the read returns.
  always_comb begin
    ram_half = ram_rdata_i[REG_DATA_W-1:0];
    for (int unsigned h = 0; h < HALVES; h++) begin
      if (HALF_W'(h) == half_q) begin
        ram_half = ram_rdata_i[REG_DATA_W*h+:REG_DATA_W];
      end
    end
  end

  always_comb begin
    resp_en = 1'b0;
    rdata_d = rdata_q;
    err_d   = err_q;
    if (start && !rd_ram) begin
      resp_en = 1'b1;
      rdata_d = regs.we ? '0 : rd_mux;
      err_d   = !hit;
    end else if (state_q == ST_RDATA) begin
      resp_en = 1'b1;
      rdata_d = ram_half;
      err_d   = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (resp_en) begin
      rdata_q <= rdata_d;
      err_q   <= err_d;
    end
  end

  // ---- configuration registers ---------------------------------------------------------
  always_comb begin
    en_d         = en_q;
    mode_d       = mode_q;
    post_count_d = post_count_q;
    threshold_d  = threshold_q;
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
  end

  // SINK_RDATA reads advance the half, then the read pointer; a SINK_RPTR write restarts
  // at the low half. The two cannot coincide (one access at a time).
  always_comb begin
    rptr_d  = rptr_q;
    half_d  = half_q;
    if (wr && ofs == OFS_RPTR) begin
      rptr_d = (rptr_q & ~wmask[PTR_W-1:0]) | (regs.wdata[PTR_W-1:0] & wmask[PTR_W-1:0]);
      half_d = '0;
    end else if (state_q == ST_RDATA) begin
      if (half_q == LAST_HALF) begin
        rptr_d = rptr_q + PTR_W'(1);
        half_d = '0;
      end else begin
        half_d = half_q + HALF_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      en_q         <= 1'b0;
      mode_q       <= '0;
      post_count_q <= '0;
      threshold_q  <= REG_DATA_W'(DEPTH);
      rptr_q       <= '0;
      half_q       <= '0;
    end else begin
      en_q         <= en_d;
      mode_q       <= mode_d;
      post_count_q <= post_count_d;
      threshold_q  <= threshold_d;
      rptr_q       <= rptr_d;
      half_q       <= half_d;
    end
  end

  // ---- commands ------------------------------------------------------------------------
  always_comb begin
    cmd_start_o    = wr_byte0 && (ofs == OFS_CTRL) && regs.wdata[CTRL_EN_BIT] && !en_q;
    cmd_stop_o     = wr_byte0 && (ofs == OFS_CTRL) && regs.wdata[CTRL_EN_BIT] &&
                     regs.wdata[CTRL_STOP_BIT];
    cmd_trig_o     = wr_byte0 && (ofs == OFS_TRIGGER) && regs.wdata[TRIGGER_BIT];
    cmd_wptr_o     = wr && (ofs == OFS_WPTR) && !en_q;
    cmd_wptr_val_o = (st_wptr_i & ~wmask[PTR_W-1:0]) | (regs.wdata[PTR_W-1:0] & wmask[PTR_W-1:0]);
  end

  // ---- outputs -------------------------------------------------------------------------
  assign cfg_en_o         = en_q;
  assign cfg_mode_o       = mode_q;
  assign cfg_post_count_o = post_count_q;
  assign cfg_threshold_o  = threshold_q;
  assign ram_rd_req_o     = (state_q == ST_RAM);
  assign ram_rd_addr_o    = rptr_q;
  assign busy_o           = (state_q != ST_IDLE);
  assign regs.ack         = (state_q == ST_ACK);
  assign regs.rdata       = rdata_q;
  assign regs.err         = err_q;

  // Registers are word aligned: the byte-address bits are not decoded.
  logic unused_addr_lsb;
  assign unused_addr_lsb = ^regs.addr[WORD_LSB-1:0];

endmodule
