// idl_pwr_sys: system always-on part of the power and clock controller (doc/pwr.rst,
//   Subsystem quiesce, System stop). One clock: sys_clk_i.
// Function: the hub interface registers (q_req_o, q_active_o), the exact APB and AXI idle at
//   the system stop (state pwr_sstate_e: the acknowledge), the outstanding-write count of the
//   memory-sink master, the APB enable filter, the system root gate and the out-of-reset flag.
// Latency: the trace domain's requests arrive 2 to 3 system edges after they change; the
//   acknowledge sets at the first edge after that with no APB select and no AXI write seen.
// Handshakes: sys_stop_i (trace register) is answered by sys_ack_o, which the trace domain
//   synchronizes back; the gate closes only at an edge where no APB access is open and no AXI
//   write is issued or outstanding; APB PENABLE is passed only for a select the slave took.
// Crossings: sys_stop_i, core_stopped_i, core_quiesce_i and core_qaccept_ni enter one
//   idl_sync_2ff at this module's port; every other input is a system-domain signal.
// Ordering: q_req_o stays high until QACCEPTn of the core is seen high again, so a command
//   that the hub held during a quiesce reaches the core only after QACCEPTn rose.
module idl_pwr_sys
  import idl_pkg::*;
  import idl_pwr_pkg::*;
#(
  parameter int unsigned NUM_CORES = 4  // cores
) (
  // clock and reset (system always-on), DFT
  input  logic                 sys_clk_i,       // system clock
  input  logic                 sys_rst_ni,      // system domain reset
  input  logic                 scan_en_i,       // DFT: gate open
  output logic                 sys_gclk_o,      // system root-gated clock
  // from the trace domain (registers there, async here)
  input  logic                 sys_stop_i,      // subsystem stop decided
  input  logic [NUM_CORES-1:0] core_quiesce_i,  // core channel quiescing
  input  logic [NUM_CORES-1:0] core_stopped_i,  // core channel in Q_STOPPED
  input  logic [NUM_CORES-1:0] core_qaccept_ni, // core QACCEPTn
  // to the trace domain (registers)
  output logic                 sys_ack_o,       // stop acknowledged, gate may be closed
  output logic                 sys_up_o,        // system domain out of reset
  // cross-trigger hub
  output logic [NUM_CORES-1:0] q_req_o,         // quiesce of core i wanted
  output logic [NUM_CORES-1:0] q_active_o,      // core i quiesced
  // APB
  input  logic                 apb_psel_i,      // APB select (pin)
  input  logic                 apb_penable_i,   // APB enable (pin)
  output logic                 apb_penable_o,   // to the APB slave
  // memory-sink AXI write master, observed
  input  logic                 m_awvalid_i,     // AWVALID
  input  logic                 m_awready_i,     // AWREADY
  input  logic                 m_wvalid_i,      // WVALID
  input  logic                 m_bvalid_i,      // BVALID
  input  logic                 m_bready_i,      // BREADY
  input  logic [AXI_ID_W-1:0]  m_bid_i          // BID
);

  localparam int unsigned NC = NUM_CORES;

  logic [NC-1:0]      q_req_s;      // core quiesce wanted, in the system domain
  logic [NC-1:0]      q_stopped_s;  // core in Q_STOPPED, in the system domain
  logic [NC-1:0]      q_acc_n_s;    // core QACCEPTn, in the system domain
  logic               stop_s;       // subsystem stop request
  logic [OUTST_W-1:0] outst_q;      // AXI writes issued and not answered
  logic               axi_busy;
  logic               sys_up_q;
  pwr_sstate_e        sstate_q;
  pwr_sstate_e        sstate_d;
  logic               sys_ack_q;    // sstate_q is SSTOP_ACK
  logic               sys_en;

  idl_sync_2ff #(
    .W        (3 * NC + 1),
    .RESET_VAL({1'b0, {NC{1'b1}}, {(2 * NC) {1'b0}}})
  ) u_sync_t2s (
    .clk_i (sys_clk_i),
    .rst_ni(sys_rst_ni),
    .d_i   ({sys_stop_i, core_qaccept_ni, core_stopped_i, core_quiesce_i}),
    .q_o   ({stop_s, q_acc_n_s, q_stopped_s, q_req_s})
  );

  // The request to the hub covers the exit too: the hub sends a held command once the request
  // falls, which is now 2 to 3 system edges after QACCEPTn rose, not after the exit started.
  assign q_req_o    = q_req_s | ~q_acc_n_s;
  assign q_active_o = q_stopped_s & q_req_s;  // never high after the request fell

  // ---- outstanding writes of the memory sink ---------------------------------------------
  // Only a response the memory sink takes as its own retires a burst: its BID (MSINK_AXI_ID,
  // idl_pkg) with a burst outstanding (a stray response is the slave's protocol error,
  // reported by the sink).
  logic b_own;

  assign b_own    = m_bvalid_i && m_bready_i && (m_bid_i == MSINK_AXI_ID) && (outst_q != '0);
  assign axi_busy = m_awvalid_i || m_wvalid_i || (outst_q != '0);

  always_ff @(posedge sys_clk_i) begin
    if (!sys_rst_ni) begin
      outst_q  <= '0;
      sys_up_q <= 1'b0;
    end else begin
      outst_q  <= outst_q + OUTST_W'(m_awvalid_i && m_awready_i) - OUTST_W'(b_own);
      sys_up_q <= 1'b1;
    end
  end

  // ---- stop acknowledge ------------------------------------------------------------------
  // The gate closes only at an edge before which no APB select and no AXI write was seen;
  // after the acknowledge a new select waits (the slave is frozen with no access open).
  always_comb begin
    sstate_d = sstate_q;
    unique case (sstate_q)
      SSTOP_RUN: if (stop_s && !(axi_busy || apb_psel_i)) sstate_d = SSTOP_ACK;
      SSTOP_ACK: if (!stop_s) sstate_d = SSTOP_RUN;
      default:   sstate_d = SSTOP_RUN;
    endcase
  end

  always_ff @(posedge sys_clk_i) begin
    if (!sys_rst_ni) begin
      sstate_q <= SSTOP_RUN;
    end else begin
      sstate_q <= sstate_d;
    end
  end

  assign sys_ack_q = (sstate_q == SSTOP_ACK);

  // ---- APB enable filter -----------------------------------------------------------------
  // An APB transfer whose setup phase came while the system clock was stopped is in its
  // access phase when the clock returns: the slave would never see the setup. PENABLE is
  // passed only once the current select has been taken at an edge that reached the gated
  // clock, so the first gated edge after the wake presents a setup phase; in run the select
  // is always one cycle ahead of PENABLE (APB4), so nothing changes.
  logic apb_sel_seen_q;  // the slave has seen this select (PSEL high since then)

  always_ff @(posedge sys_clk_i) begin
    if (!sys_rst_ni) begin
      apb_sel_seen_q <= 1'b0;
    end else begin
      apb_sel_seen_q <= apb_psel_i && (apb_sel_seen_q || sys_en);
    end
  end

  assign apb_penable_o = apb_penable_i && apb_sel_seen_q;

  // ---- system root gate ------------------------------------------------------------------
  assign sys_en = !sys_rst_ni || !stop_s || axi_busy || (apb_psel_i && !sys_ack_q);

  idl_clk_gate u_cg_sys (
    .clk_i    (sys_clk_i),
    .en_i     (sys_en),
    .scan_en_i(scan_en_i),
    .clk_o    (sys_gclk_o)
  );

  assign sys_ack_o = sys_ack_q;
  assign sys_up_o  = sys_up_q;

endmodule
