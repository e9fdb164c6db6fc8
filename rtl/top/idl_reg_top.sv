// idl_reg_top: register path of idl_dts in the system domain.
// Function: idl_apb_slave and the debug-access host (dap) -> idl_reg_arb -> idl_reg_fabric
//   -> frame 0 (idl_id_regs) and the system-domain frames (sys_regs, SYSF_* in idl_pkg, those
//   set in SYS_PRESENT) directly, frames 1 to 3 and 10 through one idl_reg_bridge each into
//   the trace domain (timestamp, funnel, on-chip sink, trace port), frame 16 + i through an
//   idl_reg_bridge
//   into core i. The sink threshold level crosses from the trace
//   domain through idl_sync_2ff to the sink interrupt event; the bridges' time-outs feed the
//   error status.
// Latency: from the APB setup phase to PREADY, 6 system cycles for frame 0, 4 for an absent
//   frame, 6 plus the crossing for a bridged frame (doc/regs_uarch.rst).
// Handshakes: APB4 with PREADY and PSLVERR upstream; idl_reg_if host towards each frame.
module idl_reg_top
  import idl_pkg::*;
#(
  parameter int unsigned NUM_CORES       = 4,      // cores traced
  parameter int unsigned RETIRE_WIDTH    = 2,      // retirement slots per core
  parameter int unsigned NUM_TAPS        = 4,      // AXI taps
  parameter int unsigned MAX_OUTSTANDING = 16,     // tracked transactions per direction
  parameter int unsigned DICT_ENTRIES    = 16,     // dictionary entries
  parameter int unsigned FUNNEL_W        = 64,     // funnel width in bits
  parameter int unsigned SINK_BYTES      = 32768,  // on-chip sink bytes
  parameter int unsigned HIST_BINS       = 16,     // latency histogram bins
  // system-domain frames whose unit is built (bit k: SYSF_* index k)
  parameter logic [idl_pkg::NUM_SYS_FRAMES-1:0] SYS_PRESENT = '0,
  localparam int unsigned NC             = NUM_CORES,
  localparam int unsigned NUM_TRACE_FRAMES = 4,    // frames 1, 2, 3 and 10
  localparam int unsigned APB_PROT_W     = 3       // PPROT width (APB4)
) (
  // system domain
  input  logic                  clk_i,          // system clock
  input  logic                  rst_ni,         // system synchronous reset, active low
  // APB4 slave
  input  logic                  apb_psel_i,     // select
  input  logic                  apb_penable_i,  // access phase
  input  logic                  apb_pwrite_i,   // write
  input  logic [APB_ADDR_W-1:0] apb_paddr_i,    // byte address
  input  logic [REG_DATA_W-1:0] apb_pwdata_i,   // write data
  input  logic [REG_STRB_W-1:0] apb_pstrb_i,    // write strobes
  input  logic [APB_PROT_W-1:0] apb_pprot_i,    // protection, not checked
  output logic [REG_DATA_W-1:0] apb_prdata_o,   // read data
  output logic                  apb_pready_o,   // ready
  output logic                  apb_pslverr_o,  // error response
  // interrupts (system domain)
  output logic                  irq_trigger_o,  // trigger
  output logic                  irq_sink_o,     // sink threshold
  output logic                  irq_error_o,    // error
  // events and errors of system-domain units into frame 0
  input  logic                  evt_trigger_i,  // trigger fired
  input  logic                  evt_ctm_i,      // cross-trigger channel to the interrupt
  input  logic                  evt_msink_i,    // memory sink fill at threshold (level)
  input  logic                  err_msink_i,    // memory sink bus error
  input  logic                  err_tap_i,      // tap protocol error (any tap)
  input  logic                  err_dap_i,      // debug-access error (frame 9 event)
  input  logic                  err_msink_prot_i,  // memory sink protocol error
  // debug-access host (idl_dap), AW = APB_ADDR_W
  idl_reg_if.dev                dap,
  // system-domain frames, AW = FRAME_OFS_W; an entry outside SYS_PRESENT is not requested
  idl_reg_if.host               sys_regs[NUM_SYS_FRAMES],
  // trace domain frames 1, 2, 3 and 10 (index 3)
  input  logic                  trace_clk_i,    // trace clock
  input  logic                  trace_rst_ni,   // trace synchronous reset
  idl_reg_if.host               trace_regs[NUM_TRACE_FRAMES],  // AW = FRAME_OFS_W
  input  logic                  sink_thresh_i,  // sink fill at threshold (trace level)
  input  logic                  ts_lock_loss_i, // toggles: timestamp lock lost (trace)
  // core domain frames 16 + i
  input  logic [NC-1:0]         core_clk_i,     // core clocks
  input  logic [NC-1:0]         core_rst_ni,    // core synchronous resets
  idl_reg_if.host               core_regs[NC]   // AW = FRAME_OFS_W
);

  localparam int unsigned NUM_FRAMES = 1 << FRAME_IDX_W;
  localparam int unsigned NUM_BRIDGES = NUM_TRACE_FRAMES + NUM_CORES;
  // Frames present: ID, timestamp, funnel, on-chip sink, one encoder per core.
  localparam logic [NUM_FRAMES-1:0] ONE_FRAME = NUM_FRAMES'(1);
  localparam logic [NUM_FRAMES-1:0] CORE_FRAMES = ((ONE_FRAME << NUM_CORES) - ONE_FRAME) <<
      FRAME_ITE0;
  function automatic logic [NUM_FRAMES-1:0] sys_frames_present();
    logic [NUM_FRAMES-1:0] m;
    m = '0;
    for (int unsigned k = 0; k < NUM_SYS_FRAMES; k++) begin
      if (SYS_PRESENT[k]) m[sys_frame(k)] = 1'b1;
    end
    return m;
  endfunction
  localparam logic [NUM_FRAMES-1:0] FRAME_PRESENT =
      CORE_FRAMES | (ONE_FRAME << FRAME_ID) | (ONE_FRAME << FRAME_TS) |
      (ONE_FRAME << FRAME_FUNNEL) | (ONE_FRAME << FRAME_SINK) | (ONE_FRAME << FRAME_TPORT) |
      sys_frames_present();

  idl_reg_if #(.AW(APB_ADDR_W)) apb_bus ();
  idl_reg_if #(.AW(APB_ADDR_W)) reg_bus ();
  idl_reg_if #(.AW(FRAME_OFS_W)) id_regs ();

  logic [NUM_FRAMES-1:0]                 frm_req;
  logic                                  frm_we;
  logic [FRAME_OFS_W-1:0]                frm_addr;
  logic [REG_DATA_W-1:0]                 frm_wdata;
  logic [REG_STRB_W-1:0]                 frm_wstrb;
  logic [NUM_FRAMES-1:0]                 frm_ack;
  logic [NUM_FRAMES-1:0][REG_DATA_W-1:0] frm_rdata;
  logic [NUM_FRAMES-1:0]                 frm_err;
  logic                                  frame_ack[NUM_FRAMES];    // per frame, one driver
  logic [REG_DATA_W-1:0]                 frame_rdata[NUM_FRAMES];
  logic                                  frame_err[NUM_FRAMES];
  logic                                  bridge_timeout[NUM_BRIDGES];
  logic [REG_TMO_W-1:0]                      bridge_timeout_cycles;
  logic                                  err_bridge;
  logic                                  sink_thresh_sys;          // system domain
  logic                                  lock_loss_sys;            // the toggle, synchronized
  logic                                  lock_loss_q;              // its previous value
  logic                                  err_tslock;               // the toggle changed

  idl_apb_slave u_apb_slave (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .psel_i   (apb_psel_i),
    .penable_i(apb_penable_i),
    .pwrite_i (apb_pwrite_i),
    .paddr_i  (apb_paddr_i),
    .pwdata_i (apb_pwdata_i),
    .pstrb_i  (apb_pstrb_i),
    .pprot_i  (apb_pprot_i),
    .prdata_o (apb_prdata_o),
    .pready_o (apb_pready_o),
    .pslverr_o(apb_pslverr_o),
    .bus      (apb_bus)
  );

  idl_reg_arb u_reg_arb (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .apb   (apb_bus),
    .dap   (dap),
    .bus   (reg_bus)
  );

  idl_reg_fabric #(
    .FRAME_PRESENT(FRAME_PRESENT)
  ) u_reg_fabric (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .bus        (reg_bus),
    .frm_req_o  (frm_req),
    .frm_we_o   (frm_we),
    .frm_addr_o (frm_addr),
    .frm_wdata_o(frm_wdata),
    .frm_wstrb_o(frm_wstrb),
    .frm_ack_i  (frm_ack),
    .frm_rdata_i(frm_rdata),
    .frm_err_i  (frm_err)
  );

  always_comb begin
    for (int unsigned f = 0; f < NUM_FRAMES; f++) begin
      frm_ack[f]   = frame_ack[f];
      frm_rdata[f] = frame_rdata[f];
      frm_err[f]   = frame_err[f];
    end
  end

  // Frame 0 sits in the system domain and is connected directly.
  assign id_regs.req                = frm_req[FRAME_ID];
  assign id_regs.we                 = frm_we;
  assign id_regs.addr               = frm_addr;
  assign id_regs.wdata              = frm_wdata;
  assign id_regs.wstrb              = frm_wstrb;
  assign frame_ack[FRAME_ID]        = id_regs.ack;
  assign frame_rdata[FRAME_ID]      = id_regs.rdata;
  assign frame_err[FRAME_ID]        = id_regs.err;

  // System-domain frames connect directly.
  for (genvar k = 0; k < NUM_SYS_FRAMES; k++) begin : g_sys
    localparam int unsigned FRAME = sys_frame(k);
    assign sys_regs[k].req    = frm_req[FRAME];
    assign sys_regs[k].we     = frm_we;
    assign sys_regs[k].addr   = frm_addr;
    assign sys_regs[k].wdata  = frm_wdata;
    assign sys_regs[k].wstrb  = frm_wstrb;
    if (SYS_PRESENT[k]) begin : g_present
      assign frame_ack[FRAME]   = sys_regs[k].ack;
      assign frame_rdata[FRAME] = sys_regs[k].rdata;
      assign frame_err[FRAME]   = sys_regs[k].err;
    end else begin : g_absent
      logic unused_resp;
      assign unused_resp = ^{sys_regs[k].ack, sys_regs[k].rdata, sys_regs[k].err};
    end
  end

  // Frames 1 to 3 and 10 (trace domain) and 16 + i (core i) each have a bridge.
  for (genvar b = 0; b < NUM_BRIDGES; b++) begin : g_bridge
    localparam int unsigned FRAME = (b < NUM_TRACE_FRAMES - 1) ? FRAME_TS + b :
                                    (b == NUM_TRACE_FRAMES - 1) ? FRAME_TPORT :
                                    FRAME_ITE0 + b - NUM_TRACE_FRAMES;
    idl_reg_if #(.AW(FRAME_OFS_W)) up ();

    assign up.req             = frm_req[FRAME];
    assign up.we              = frm_we;
    assign up.addr            = frm_addr;
    assign up.wdata           = frm_wdata;
    assign up.wstrb           = frm_wstrb;
    assign frame_ack[FRAME]   = up.ack;
    assign frame_rdata[FRAME] = up.rdata;
    assign frame_err[FRAME]   = up.err;

    if (b < NUM_TRACE_FRAMES) begin : g_trace
      idl_reg_bridge u_bridge (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .up        (up),
        .timeout_i (bridge_timeout_cycles),
        .timeout_o (bridge_timeout[b]),
        .dst_clk_i (trace_clk_i),
        .dst_rst_ni(trace_rst_ni),
        .down      (trace_regs[b])
      );
    end else begin : g_core
      idl_reg_bridge u_bridge (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .up        (up),
        .timeout_i (bridge_timeout_cycles),
        .timeout_o (bridge_timeout[b]),
        .dst_clk_i (core_clk_i[b-NUM_TRACE_FRAMES]),
        .dst_rst_ni(core_rst_ni[b-NUM_TRACE_FRAMES]),
        .down      (core_regs[b-NUM_TRACE_FRAMES])
      );
    end
  end

  // Absent frames are never requested by the fabric; their responses are constant.
  for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_absent
    if (!FRAME_PRESENT[f]) begin : g_tie
      assign frame_ack[f]   = 1'b0;
      assign frame_rdata[f] = '0;
      assign frame_err[f]   = 1'b0;
    end
  end

  always_comb begin
    err_bridge = 1'b0;
    for (int unsigned b = 0; b < NUM_BRIDGES; b++) begin
      err_bridge = err_bridge | bridge_timeout[b];
    end
  end

  idl_sync_2ff #(
    .W        (1),
    .RESET_VAL(1'b0)
  ) u_sync_sink_thresh (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (sink_thresh_i),
    .q_o   (sink_thresh_sys)
  );

  // The lock-loss toggle: each change is one lock loss (at least a frame period apart, so no
  // change is missed). ERR_STATUS[5] sets one system cycle after the change is synchronized.
  idl_sync_2ff #(
    .W        (1),
    .RESET_VAL(1'b0)
  ) u_sync_lock_loss (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (ts_lock_loss_i),
    .q_o   (lock_loss_sys)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lock_loss_q <= 1'b0;
    end else begin
      lock_loss_q <= lock_loss_sys;
    end
  end

  assign err_tslock = lock_loss_sys ^ lock_loss_q;

  idl_id_regs #(
    .NUM_CORES      (NUM_CORES),
    .RETIRE_WIDTH   (RETIRE_WIDTH),
    .NUM_TAPS       (NUM_TAPS),
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .DICT_ENTRIES   (DICT_ENTRIES),
    .FUNNEL_W       (FUNNEL_W),
    .SINK_BYTES     (SINK_BYTES),
    .HIST_BINS      (HIST_BINS)
  ) u_id_regs (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .regs            (id_regs),
    .evt_trigger_i   (evt_trigger_i | evt_ctm_i),
    .evt_sink_i      (sink_thresh_sys | evt_msink_i),
    .err_bridge_i    (err_bridge),
    .err_msink_i     (err_msink_i),
    .err_tap_i       (err_tap_i),
    .err_dap_i       (err_dap_i),
    .err_msink_prot_i(err_msink_prot_i),
    .err_tslock_i    (err_tslock),
    .irq_trigger_o   (irq_trigger_o),
    .irq_sink_o      (irq_sink_o),
    .irq_error_o     (irq_error_o),
    .bridge_timeout_o(bridge_timeout_cycles)
  );

endmodule
