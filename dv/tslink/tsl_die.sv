// tsl_die: one die of the timestamp-link bench: idl_dts with its clocks, an APB requester's
// bus, one core's retirement ingress and the subsystem's Q-Channel; AXI taps and the memory
// sink's responses idle, JTAG held in Test-Logic-Reset, authentication not required, no
// data-address slots. Core Q-Channels stay in Q_RUN. The link pins are the die's ports.
module tsl_die #(
  parameter int unsigned NUM_CORES       = 1,
  parameter int unsigned RETIRE_WIDTH    = 1,
  parameter int unsigned NUM_TAPS        = 1,
  parameter int unsigned MAX_OUTSTANDING = 4,
  parameter int unsigned DICT_ENTRIES    = 4,
  parameter int unsigned FUNNEL_W        = 32,
  parameter int unsigned SINK_BYTES      = 4096,
  parameter int unsigned HIST_BINS       = 4,
  parameter int unsigned TP_MAX_W        = 4,
  parameter int unsigned DTRACE          = 0,
  parameter int unsigned TS_LINK         = 1,
  parameter int unsigned AUTH            = 1
) (
  // clocks and reset
  input  logic                 core_clk_i,   // core clock of every core of the die
  input  logic                 sys_clk_i,    // system clock
  input  logic                 trace_clk_i,  // trace clock
  input  logic                 tp_clk_i,     // trace port clock
  input  logic                 rst_ni,       // reset, active low
  // APB requester's bus
  apb_if.completer             apb,
  // retirement of core 0 (the other cores idle)
  idl_retire_if.enc            rif,
  // subsystem Q-Channel
  input  logic                 sys_qreq_ni,
  output logic                 sys_qaccept_no,
  output logic                 sys_qdeny_o,
  output logic                 sys_qactive_o,
  // timestamp link
  output logic                 ts_link_strobe_o,
  output logic                 ts_link_data_o,
  input  logic                 ts_link_strobe_i,
  input  logic                 ts_link_data_i,
  // error interrupt
  output logic                 irq_error_o
);
  import idl_pkg::*;
  localparam int unsigned NC = NUM_CORES;
  localparam int unsigned RW = RETIRE_WIDTH;
  localparam int unsigned NT = NUM_TAPS;
  localparam logic [AUTH_KEY_W-1:0] AUTH_KEY = 128'h0F1E_2D3C_4B5A_6978_8796_A5B4_C3D2_E1F0;

  logic [NC-1:0][RW-1:0]              rt_valid;
  logic [NC-1:0][RW-1:0][PC_W-1:0]    rt_pc;
  logic [NC-1:0][RW-1:0][2:0]         rt_itype;
  logic [NC-1:0][RW-1:0][PRIV_W-1:0]  rt_priv;
  logic [NC-1:0][RW-1:0][CAUSE_W-1:0] rt_cause;
  logic [NC-1:0]                      rc_halt_req;
  logic [NC-1:0]                      rc_resume_req;
  logic [NC-1:0]                      rc_step;
  logic [NC-1:0]                      core_qaccept_n;
  logic [NC-1:0]                      core_qdeny;
  logic [NC-1:0]                      core_qactive;
  logic                               irq_trigger;
  logic                               irq_sink;

  for (genvar i = 0; i < NC; i++) begin : g_core
    for (genvar k = 0; k < RW; k++) begin : g_slot
      assign rt_valid[i][k] = (i == 0) ? rif.valid[k] : 1'b0;
      assign rt_pc[i][k]    = rif.pc[k];
      assign rt_itype[i][k] = rif.itype[k];
      assign rt_priv[i][k]  = rif.priv[k];
      assign rt_cause[i][k] = rif.cause[k];
    end
  end

  idl_dts #(
    .NUM_CORES      (NUM_CORES),
    .RETIRE_WIDTH   (RETIRE_WIDTH),
    .NUM_TAPS       (NUM_TAPS),
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .DICT_ENTRIES   (DICT_ENTRIES),
    .FUNNEL_W       (FUNNEL_W),
    .SINK_BYTES     (SINK_BYTES),
    .HIST_BINS      (HIST_BINS),
    .TP_MAX_W       (TP_MAX_W),
    .DTRACE         (DTRACE),
    .TS_LINK        (TS_LINK),
    .AUTH           (AUTH)
  ) dut (
    .core_clk_i      ({NC{core_clk_i}}),
    .sys_clk_i       (sys_clk_i),
    .trace_clk_i     (trace_clk_i),
    .rst_ni          (rst_ni),
    .dft_scan_en_i   (1'b0),
    .dft_test_mode_i (1'b0),
    .apb_psel_i      (apb.psel),
    .apb_penable_i   (apb.penable),
    .apb_pwrite_i    (apb.pwrite),
    .apb_paddr_i     (apb.paddr),
    .apb_pwdata_i    (apb.pwdata),
    .apb_pstrb_i     (apb.pstrb),
    .apb_pprot_i     (apb.pprot),
    .apb_prdata_o    (apb.prdata),
    .apb_pready_o    (apb.pready),
    .apb_pslverr_o   (apb.pslverr),
    .jtag_tck_i      (1'b0),
    .jtag_tms_i      (1'b1),
    .jtag_tdi_i      (1'b0),
    .jtag_trst_ni    (rst_ni),
    .jtag_tdo_o      (),
    .jtag_tdo_oe_o   (),
    .rt_valid_i      (rt_valid),
    .rt_pc_i         (rt_pc),
    .rt_itype_i      (rt_itype),
    .rt_priv_i       (rt_priv),
    .rt_cause_i      (rt_cause),
    .rc_halt_req_o   (rc_halt_req),
    .rc_halted_i     ('0),
    .rc_resume_req_o (rc_resume_req),
    .rc_running_i    ({NC{1'b1}}),
    .rc_step_o       (rc_step),
    .core_qreq_ni    ({NC{1'b1}}),
    .core_qaccept_no (core_qaccept_n),
    .core_qdeny_o    (core_qdeny),
    .core_qactive_o  (core_qactive),
    .sys_qreq_ni     (sys_qreq_ni),
    .sys_qaccept_no  (sys_qaccept_no),
    .sys_qdeny_o     (sys_qdeny_o),
    .sys_qactive_o   (sys_qactive_o),
    .tap_awvalid_i   ('0),
    .tap_awready_i   ('0),
    .tap_awid_i      ('0),
    .tap_awaddr_i    ('0),
    .tap_awlen_i     ('0),
    .tap_awsize_i    ('0),
    .tap_awburst_i   ('0),
    .tap_awlock_i    ('0),
    .tap_awcache_i   ('0),
    .tap_awprot_i    ('0),
    .tap_awqos_i     ('0),
    .tap_wvalid_i    ('0),
    .tap_wready_i    ('0),
    .tap_wdata_i     ('0),
    .tap_wstrb_i     ('0),
    .tap_wlast_i     ('0),
    .tap_bvalid_i    ('0),
    .tap_bready_i    ('0),
    .tap_bid_i       ('0),
    .tap_bresp_i     ('0),
    .tap_arvalid_i   ('0),
    .tap_arready_i   ('0),
    .tap_arid_i      ('0),
    .tap_araddr_i    ('0),
    .tap_arlen_i     ('0),
    .tap_arsize_i    ('0),
    .tap_arburst_i   ('0),
    .tap_arlock_i    ('0),
    .tap_arcache_i   ('0),
    .tap_arprot_i    ('0),
    .tap_arqos_i     ('0),
    .tap_rvalid_i    ('0),
    .tap_rready_i    ('0),
    .tap_rid_i       ('0),
    .tap_rdata_i     ('0),
    .tap_rresp_i     ('0),
    .tap_rlast_i     ('0),
    .m_axi_awvalid_o (),
    .m_axi_awready_i (1'b0),
    .m_axi_awid_o    (),
    .m_axi_awaddr_o  (),
    .m_axi_awlen_o   (),
    .m_axi_awsize_o  (),
    .m_axi_awburst_o (),
    .m_axi_awlock_o  (),
    .m_axi_awcache_o (),
    .m_axi_awprot_o  (),
    .m_axi_awqos_o   (),
    .m_axi_wvalid_o  (),
    .m_axi_wready_i  (1'b0),
    .m_axi_wdata_o   (),
    .m_axi_wstrb_o   (),
    .m_axi_wlast_o   (),
    .m_axi_bvalid_i  (1'b0),
    .m_axi_bready_o  (),
    .m_axi_bid_i     ('0),
    .m_axi_bresp_i   ('0),
    .m_axi_arvalid_o (),
    .m_axi_arready_i (1'b0),
    .m_axi_arid_o    (),
    .m_axi_araddr_o  (),
    .m_axi_arlen_o   (),
    .m_axi_arsize_o  (),
    .m_axi_arburst_o (),
    .m_axi_arlock_o  (),
    .m_axi_arcache_o (),
    .m_axi_arprot_o  (),
    .m_axi_arqos_o   (),
    .m_axi_rvalid_i  (1'b0),
    .m_axi_rready_o  (),
    .m_axi_rid_i     ('0),
    .m_axi_rdata_i   ('0),
    .m_axi_rresp_i   ('0),
    .m_axi_rlast_i   (1'b0),
    .irq_trigger_o   (irq_trigger),
    .irq_sink_o      (irq_sink),
    .irq_error_o     (irq_error_o),
    .tp_clk_i        (tp_clk_i),
    .tp_data_rise_o  (),
    .tp_data_fall_o  (),
    .tp_ctl_rise_o   (),
    .tp_ctl_fall_o   (),
    .tp_clk_en_o     (),
    .rt_mem_valid_i  ('0),
    .rt_mem_store_i  ('0),
    .rt_mem_size_i   ('0),
    .rt_mem_addr_i   ('0),
    .ts_link_strobe_o(ts_link_strobe_o),
    .ts_link_data_o  (ts_link_data_o),
    .ts_link_strobe_i(ts_link_strobe_i),
    .ts_link_data_i  (ts_link_data_i),
    .auth_dbgen_i    (1'b1),
    .auth_niden_i    (1'b1),
    .auth_required_i (1'b0),
    .auth_key_i      (AUTH_KEY),
    .rng_valid_i     (1'b0),
    .rng_ready_o     (),
    .rng_data_i      ('0)
  );
endmodule
