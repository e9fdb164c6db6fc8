// idl_dap: debug-access port (doc/jtag.rst): the TAP, the DPACC and DPCSR registers in the
//   TCK domain, and the crossing of each operation into the system domain, where it is one
//   access of the debug-access host of idl_reg_arb.
// Function: a DPACC scan that captured OK issues its READ or WRITE at Update-DR; the TCK side
//   holds it (BUSY) and hands it to idl_cdc_req_ack when the cell is free; the system side
//   registers it, raises bus.req until bus.ack (or answers "refused" itself when dap_en_i is
//   low, "locked" when the authentication level does not allow it, doc/auth.rst), and
//   returns cause and read data through the cell. The power-up request leaves as the TCK
//   register pwrup_tck_o (to the power controller, which synchronizes it) and as a
//   system-domain copy for frame 9; the power controller's acknowledge comes back through an
//   idl_sync_2ff on TCK into DPCSR.PWRUPACK.
// Latency: request into the system domain 2 to 3 system cycles, then 1 to bus.req; response
//   recorded on the TCK side 4 to 5 TCK edges after the system domain answers.
// Handshakes: idl_reg_if host (bus), AW = APB_ADDR_W; req held until ack. The err_* pulses
//   and access_o feed frame 9 (idl_dap_regs).
// Resets: tck_rst_ni (TRST*) and Test-Logic-Reset reset the TAP and the TCK-side state; the
//   cell is reset by rst_ni on both sides (tck_sys_rst_ni, sys_rst_ni) and its system side
//   also until it sees tck_sys_rst_ni high, so no TCK register from before its first reset
//   edge reaches the bus. A pending operation survives a reset of the cell and is handed to
//   it again; a response for an operation issued before a TCK-side reset is discarded.
module idl_dap
  import idl_pkg::*;
  import idl_jtag_pkg::*;
  import idl_auth_pkg::*;
#(
  parameter logic [IDCODE_W-1:0] IDCODE = IDCODE_DEFAULT  // JEDEC identification
) (
  // JTAG (TCK domain)
  input  logic                  tck_i,           // test clock
  input  logic                  tck_rst_ni,      // TRST*, deassertion synchronized to TCK
  input  logic                  tck_sys_rst_ni,  // rst_ni, deassertion synchronized to TCK
  input  logic                  tms_i,           // test mode select
  input  logic                  tdi_i,           // test data in
  output logic                  tdo_o,           // test data out
  output logic                  tdo_oe_o,        // test data out enable
  output logic                  active_o,        // operation pending or power-up request
  output logic                  pwrup_tck_o,     // power-up request (TCK register)
  input  logic                  pwrup_ack_i,     // power-up acknowledge (idl_pwr, trace)
  // system domain
  input  logic                  sys_clk_i,       // system clock
  input  logic                  sys_rst_ni,      // system synchronous reset, active low
  idl_reg_if.host               bus,             // debug-access host, AW = APB_ADDR_W
  // frame 9 (system domain)
  input  logic                  dap_en_i,        // DAP_CTRL.EN: operations may access
  input  auth_level_e           dap_level_i,     // effective authentication level
  input  logic                  dap_policy_ro_i, // refuse writes to the policy registers
  output logic                  err_locked_o,    // an operation was refused by the lock
  output logic                  pwrup_req_o,     // power-up request, synchronized
  output logic                  access_o,        // an operation holds the register bus
  output logic                  err_bus_o,       // an operation ended with PSLVERR (pulse)
  output logic                  err_refused_o,   // an operation was refused (pulse)
  output logic [APB_ADDR_W-1:0] err_addr_o,      // byte address of that operation
  output logic                  err_we_o         // that operation was a write
);

  localparam int unsigned REQ_W = 1 + DP_ADDR_W + DP_DATA_W;  // {we, word address, wdata}
  localparam int unsigned RSP_W = DP_CAUSE_W + DP_DATA_W;  // {cause, rdata}

  // ---- TCK side ------------------------------------------------------------------------
  logic                 tap_reset;      // TAP in Test-Logic-Reset
  logic                 tck_clear;      // TRST* or Test-Logic-Reset: reset the TCK state
  logic                 dpacc_capture;
  logic [DPACC_W-1:0]   dpacc_cap;      // DPACC capture value
  logic                 dpacc_update;
  logic [DPACC_W-1:0]   dpacc;          // DPACC shifted in
  logic [DPCSR_W-1:0]   dpcsr_cap;      // DPCSR capture value
  logic                 dpcsr_update;
  logic [DPCSR_W-1:0]   dpcsr;          // DPCSR shifted in
  logic [DP_OP_W-1:0]   op;             // operation of the update
  logic                 issue;          // the update starts a READ or WRITE
  logic                 errclr;         // DPCSR update with ERRCLR
  logic                 cap_ok_q;       // the DPACC capture of this scan read OK
  logic                 cap_ok_d;
  logic                 pend_q;         // an operation is pending (BUSY)
  logic                 pend_d;
  logic                 sent_q;         // it has been handed to the cell
  logic                 sent_d;
  logic                 sent_rst_n;     // sent_q reset: also a reset of the cell
  logic                 cmd_we_q;       // operation: write
  logic [DP_ADDR_W-1:0] cmd_addr_q;     // operation: word address (captured back)
  logic [DP_DATA_W-1:0] cmd_wdata_q;    // operation: write data
  logic                 err_q;          // sticky error (status ERROR)
  logic                 err_d;
  dp_cause_e            cause_q;        // cause of the sticky error
  dp_cause_e            cause_d;
  logic [DP_DATA_W-1:0] rdata_q;        // read data of the last operation
  logic [DP_DATA_W-1:0] rdata_d;
  logic [DP_OP_W-1:0]   status;         // DPACC status of the capture
  logic                 pwrup_req_q;    // DPCSR.PWRUPREQ
  logic                 pwrup_req_d;
  logic                 pwrup_ack;      // power-up acknowledge, synchronized into TCK
  logic                 active_q;       // active_o register
  logic                 src_req;        // hand the operation to the cell
  logic                 src_busy;
  logic                 src_rsp;
  logic [RSP_W-1:0]     src_rsp_data;
  logic                 rsp_take;       // response of the operation pending
  dp_cause_e            rsp_cause;
  logic [DP_DATA_W-1:0] rsp_rdata;
  // ---- system side ---------------------------------------------------------------------
  logic                 cell_up;        // TCK side of the cell seen out of reset
  logic                 dst_rst_n;      // reset of the cell's system side
  logic                 dst_req;        // operation arrived (pulse)
  logic [REQ_W-1:0]     dst_req_data;
  logic                 dst_rsp;        // answer to dst_req
  logic [RSP_W-1:0]     dst_rsp_data;
  logic                 sys_we_q;       // command registers, loaded at dst_req
  logic [DP_ADDR_W-1:0] sys_addr_q;
  logic [DP_DATA_W-1:0] sys_wdata_q;
  logic                 bus_req_q;      // bus.req
  logic                 bus_req_d;
  logic                 refuse_q;       // answer "refused" (pulse)
  logic                 locked_q;       // answer "locked" (pulse)
  logic                 allow;          // the command arriving is allowed at the level
  logic                 bus_done;       // bus.ack of the access
  dp_cause_e            sys_cause;
  logic [DP_DATA_W-1:0] sys_rdata;

  if (bus.AW != APB_ADDR_W) begin : g_check_aw
    $error("idl_dap: bus must be an idl_reg_if with AW = APB_ADDR_W");
  end
  if (DPACC_W != DP_OP_W + DP_ADDR_W + DP_DATA_W || DP_ADDR_W + 2 != APB_ADDR_W)
  begin : g_check_dpacc
    $error("idl_dap: DPACC layout does not match the register space");
  end

  idl_jtag_tap #(
    .IDCODE(IDCODE)
  ) u_tap (
    .tck_i          (tck_i),
    .rst_ni         (tck_rst_ni),
    .tms_i          (tms_i),
    .tdi_i          (tdi_i),
    .tdo_o          (tdo_o),
    .tdo_oe_o       (tdo_oe_o),
    .reset_state_o  (tap_reset),
    .dpacc_capture_o(dpacc_capture),
    .dpacc_capture_i(dpacc_cap),
    .dpacc_update_o (dpacc_update),
    .dpacc_o        (dpacc),
    .dpcsr_capture_i(dpcsr_cap),
    .dpcsr_update_o (dpcsr_update),
    .dpcsr_o        (dpcsr)
  );

  assign tck_clear = ~tck_rst_ni | tap_reset;

  // ---- TCK side: capture values --------------------------------------------------------
  always_comb begin
    status = DP_ST_OK;
    if (pend_q) begin
      status = DP_ST_BUSY;
    end else if (err_q) begin
      status = DP_ST_ERROR;
    end
  end

  // The operation in flight has no result yet: a BUSY capture returns data 0, while the
  // address field already names that operation.
  assign dpacc_cap = {pend_q ? '0 : rdata_q, cmd_addr_q, status};

  always_comb begin
    dpcsr_cap                           = '0;
    dpcsr_cap[CSR_STICKYERR]            = err_q;
    dpcsr_cap[CSR_PWRUPREQ]             = pwrup_req_q;
    dpcsr_cap[CSR_PWRUPACK]             = pwrup_ack;
    dpcsr_cap[CSR_BUSY]                 = pend_q;
    dpcsr_cap[CSR_ERRCAUSE+:DP_CAUSE_W] = cause_q;
  end

  // ---- TCK side: operation -------------------------------------------------------------
  // Only a scan whose capture read OK issues: cap_ok_q is taken at that scan's Capture-DR,
  // and neither pend_q nor err_q can rise between its capture and its update.
  assign op     = dpacc[DPACC_OP+:DP_OP_W];
  assign issue  = dpacc_update & cap_ok_q & ((op == DP_OP_READ) | (op == DP_OP_WRITE));
  assign errclr = dpcsr_update & dpcsr[CSR_ERRCLR];

  assign src_req   = pend_q & ~sent_q & ~src_busy;
  assign rsp_take  = src_rsp & sent_q;
  assign rsp_cause = dp_cause_e'(src_rsp_data[DP_DATA_W+:DP_CAUSE_W]);
  assign rsp_rdata = src_rsp_data[DP_DATA_W-1:0];

  always_comb begin
    cap_ok_d = cap_ok_q;
    if (dpacc_capture) begin
      cap_ok_d = ~pend_q & ~err_q;
    end
  end

  always_comb begin
    pend_d = pend_q;
    if (rsp_take) begin
      pend_d = 1'b0;
    end else if (issue) begin
      pend_d = 1'b1;
    end
  end

  // A reset of the cell (rst_ni) drops what it holds: the operation is handed to it again.
  always_comb begin
    sent_d = sent_q;
    if (rsp_take) begin
      sent_d = 1'b0;
    end else if (src_req) begin
      sent_d = 1'b1;
    end
  end
  assign sent_rst_n = ~tck_clear & tck_sys_rst_ni;

  // The response has priority over ERRCLR, so an error arriving with it stays sticky.
  always_comb begin
    err_d   = err_q;
    cause_d = cause_q;
    rdata_d = rdata_q;
    if (rsp_take) begin
      err_d   = (rsp_cause != DP_CAUSE_NONE);
      cause_d = rsp_cause;
      rdata_d = rsp_rdata;
    end else if (errclr) begin
      err_d   = 1'b0;
      cause_d = DP_CAUSE_NONE;
    end
  end

  always_comb begin
    pwrup_req_d = pwrup_req_q;
    if (dpcsr_update) begin
      pwrup_req_d = dpcsr[CSR_PWRUPREQ];
    end
  end

  always_ff @(posedge tck_i) begin
    if (tck_clear) begin
      cap_ok_q    <= 1'b0;
      pend_q      <= 1'b0;
      err_q       <= 1'b0;
      cause_q     <= DP_CAUSE_NONE;
      rdata_q     <= '0;
      cmd_addr_q  <= '0;
      pwrup_req_q <= 1'b0;
      active_q    <= 1'b0;
    end else begin
      cap_ok_q    <= cap_ok_d;
      pend_q      <= pend_d;
      err_q       <= err_d;
      cause_q     <= cause_d;
      rdata_q     <= rdata_d;
      if (issue) begin
        cmd_addr_q <= dpacc[DPACC_ADDR+:DP_ADDR_W];
      end
      pwrup_req_q <= pwrup_req_d;
      active_q    <= pend_d | pwrup_req_d;
    end
  end

  always_ff @(posedge tck_i) begin
    if (!sent_rst_n) begin
      sent_q <= 1'b0;
    end else begin
      sent_q <= sent_d;
    end
  end

  // Command datapath: loaded at issue, held while the operation is pending.
  always_ff @(posedge tck_i) begin
    if (issue) begin
      cmd_we_q    <= (op == DP_OP_WRITE);
      cmd_wdata_q <= dpacc[DPACC_DATA+:DP_DATA_W];
    end
  end

  // Both levels leave the TCK domain. The synchronized TRST* (asserted asynchronously) forces
  // them low, so a register that has not yet seen a TCK edge since power-up (TCK stopped, TRST*
  // low as the integration requires) never reaches the power controller or frame 9.
  assign active_o    = active_q && tck_rst_ni;
  assign pwrup_tck_o = pwrup_req_q && tck_rst_ni;

  // ---- crossing ------------------------------------------------------------------------
  idl_cdc_req_ack #(
    .REQ_W(REQ_W),
    .RSP_W(RSP_W)
  ) u_cdc (
    .src_clk_i     (tck_i),
    .src_rst_ni    (tck_sys_rst_ni),
    .src_req_i     (src_req),
    .src_req_data_i({cmd_we_q, cmd_addr_q, cmd_wdata_q}),
    .src_busy_o    (src_busy),
    .src_rsp_o     (src_rsp),
    .src_rsp_data_o(src_rsp_data),
    .dst_clk_i     (sys_clk_i),
    .dst_rst_ni    (dst_rst_n),
    .dst_req_o     (dst_req),
    .dst_req_data_o(dst_req_data),
    .dst_rsp_i     (dst_rsp),
    .dst_rsp_data_i(dst_rsp_data)
  );

  // The cell's TCK side leaves reset only on TCK edges; until the system domain sees it out
  // of reset, the cell's system side is held in reset and ignores the request level.
  idl_sync_2ff #(
    .W(1)
  ) u_sync_cell_up (
    .clk_i (sys_clk_i),
    .rst_ni(sys_rst_ni),
    .d_i   (tck_sys_rst_ni),
    .q_o   (cell_up)
  );
  assign dst_rst_n = sys_rst_ni & cell_up;

  // ---- power-up request and acknowledge --------------------------------------------------
  // The system-domain copy is status only (frame 9); the power controller synchronizes the
  // TCK register itself and answers with pwrup_ack_i, a register of its trace always-on part.
  idl_sync_2ff #(
    .W(1)
  ) u_sync_pwrup_req (
    .clk_i (sys_clk_i),
    .rst_ni(sys_rst_ni),
    .d_i   (pwrup_tck_o),
    .q_o   (pwrup_req_o)
  );

  idl_sync_2ff #(
    .W(1)
  ) u_sync_pwrup_ack (
    .clk_i (tck_i),
    .rst_ni(tck_rst_ni),
    .d_i   (pwrup_ack_i),
    .q_o   (pwrup_ack)
  );

  // ---- system side: one register access per operation ------------------------------------
  always_ff @(posedge sys_clk_i) begin
    if (dst_req) begin
      {sys_we_q, sys_addr_q, sys_wdata_q} <= dst_req_data;
    end
  end

  assign bus_done = bus_req_q & bus.ack;

  // Authentication check (doc/auth.rst) on the command as it arrives: frame and offset bits
  // of the word address, the write flag and the level register only.
  localparam int unsigned BLK_W = FRAME_OFS_W - POLICY_OFS_LSB;  // offset bits [11:6]

  logic                   cmd_we;
  logic [FRAME_IDX_W-1:0] cmd_frame;      // byte address [16:12]
  logic [BLK_W-1:0]       cmd_blk;        // byte address [11:6]
  logic                   cmd_policy_wr;  // a write to frame 11 offsets 0x040 to 0x07C

  assign cmd_we        = dst_req_data[REQ_W-1];
  assign cmd_frame     = dst_req_data[REQ_W-2-:FRAME_IDX_W];
  assign cmd_blk       = dst_req_data[DP_DATA_W+POLICY_OFS_LSB-2+:BLK_W];
  assign cmd_policy_wr = dap_policy_ro_i && cmd_we && (cmd_frame == FRAME_IDX_W'(FRAME_AUTH))
                         && (cmd_blk == AOFS_POLICY_BASE[FRAME_OFS_W-1:POLICY_OFS_LSB]);

  always_comb begin
    unique case (dap_level_i)
      LVL_INV:    allow = !cmd_policy_wr;
      LVL_NONINV: allow = !cmd_policy_wr && !(cmd_we && (cmd_frame == FRAME_IDX_W'(FRAME_CTM)));
      default: begin
        allow = !cmd_policy_wr && ((cmd_frame == FRAME_IDX_W'(FRAME_ID))
                                   || (cmd_frame == FRAME_IDX_W'(FRAME_AUTH)));
      end
    endcase
  end

  always_comb begin
    bus_req_d = bus_req_q;
    if (bus_done) begin
      bus_req_d = 1'b0;
    end else if (dst_req && dap_en_i && allow) begin
      bus_req_d = 1'b1;
    end
  end

  always_ff @(posedge sys_clk_i) begin
    if (!sys_rst_ni) begin
      bus_req_q <= 1'b0;
      refuse_q  <= 1'b0;
      locked_q  <= 1'b0;
    end else begin
      bus_req_q <= bus_req_d;
      refuse_q  <= dst_req & ~dap_en_i;
      locked_q  <= dst_req & dap_en_i & ~allow;
    end
  end

  assign bus.req   = bus_req_q;
  assign bus.we    = sys_we_q;
  assign bus.addr  = {sys_addr_q, 2'b00};
  assign bus.wdata = sys_wdata_q;
  assign bus.wstrb = {REG_STRB_W{sys_we_q}};

  always_comb begin
    sys_cause = DP_CAUSE_NONE;
    if (refuse_q) begin
      sys_cause = DP_CAUSE_REFUSED;
    end else if (locked_q) begin
      sys_cause = DP_CAUSE_LOCKED;
    end else if (bus.err) begin
      sys_cause = DP_CAUSE_BUSERR;
    end
  end

  assign sys_rdata    = (bus_done && !bus.err && !sys_we_q) ? bus.rdata : '0;
  assign dst_rsp      = bus_done | refuse_q | locked_q;
  assign dst_rsp_data = {sys_cause, sys_rdata};

  assign access_o      = bus_req_q;
  assign err_bus_o     = bus_done & bus.err;
  assign err_refused_o = refuse_q;
  assign err_locked_o  = locked_q;
  assign err_addr_o    = {sys_addr_q, 2'b00};
  assign err_we_o      = sys_we_q;

endmodule
