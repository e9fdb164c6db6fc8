// jtag_bfm: JTAG debugger bus-functional model driving a jtag_if, with the debug-access
// operations of doc/jtag.rst. It generates TCK itself (half period half_ps, in the bench's time
// unit, ps): TMS and TDI change while TCK is low, TDO and TDO_OE are sampled at the rising edge
// as a debugger does. With free_run set TCK runs between operations (TMS holding the stable
// state); otherwise TCK stops low between operations. Every rising edge goes through
// jtag_tap_model (tap), which tracks the TAP state from the driven pins and checks TDO_OE and
// TDO on every edge; a mismatch ends the test with TEST FAILED.
// TAP tasks: trst_reset (TRST*), tms_reset (five TMS ones), goto(state), idle(n), scan_ir,
// scan_dr (optionally through Pause). Debug access: dpacc (one DPACC scan), write and read
// (issued again while the scan captures BUSY, then NOP scans until the result is not BUSY),
// dpcsr, read_status, clear_error, set_pwrup. After each DPACC Update-DR the TAP spends
// rti_cycles TCK cycles in Run-Test/Idle. Each DPACC capture is checked against the port's
// rules: a one-hot status, the address of the last operation issued (0 after Test-Logic-Reset)
// and data 0 unless the last operation was a READ that completed OK (checked after each DPACC
// scan: an ERROR capture marks the last operation failed; in a BUSY capture, the operation in
// flight has not completed, so its data must be 0 too unless check_busy_data is cleared).
// One caller at a time: the tasks do not arbitrate between callers.
class jtag_bfm;
  typedef jtag_tap_model::state_e state_e;

  localparam int unsigned MAX_SCAN = 128;  // longest scan_ir or scan_dr
  localparam logic [2:0] OP_NOP = 3'b000;
  localparam logic [2:0] OP_READ = 3'b101;
  localparam logic [2:0] OP_WRITE = 3'b110;
  localparam logic [2:0] ST_OK = 3'b001;
  localparam logic [2:0] ST_BUSY = 3'b010;
  localparam logic [2:0] ST_ERROR = 3'b100;
  // DPCSR fields (doc/jtag.rst)
  localparam int unsigned CSR_ERRCLR = 0;
  localparam int unsigned CSR_STICKYERR = 0;
  localparam int unsigned CSR_PWRUPREQ = 1;
  localparam int unsigned CSR_PWRUPACK = 2;
  localparam int unsigned CSR_BUSY = 3;
  localparam int unsigned CSR_ERRCAUSE = 4;  // [5:4]

  typedef logic [MAX_SCAN-1:0] scan_t;

  // One DPACC capture.
  typedef struct {
    logic [2:0]  status;
    logic [16:0] addr;  // byte address {addr, 2'b00}
    logic [31:0] data;
  } dpacc_cap_t;

  virtual jtag_if vif;
  jtag_tap_model  tap;
  jtag_cov        cov;               // covergroups of the debug access

  // Knobs
  int unsigned half_ps = 10000;      // TCK half period (ps): 50 MHz
  int unsigned phase_ps = 4321;      // delay of the first TCK edge after init()
  bit          free_run = 1;         // TCK runs between operations
  int unsigned rti_cycles = 4;       // TCK cycles in Run-Test/Idle after a DPACC Update-DR
  int unsigned max_retries = 200;    // BUSY scans of one operation before TEST FAILED
  bit          nop_junk = 0;         // NOP scans carry random address and data
  bit          check_capture = 1;    // check each DPACC capture against the port's rules
  bit          check_busy_data = 1;  // ... also data 0 in a BUSY capture
  bit          verbose = 0;

  // State of the port as this debugger drove it
  logic [4:0]  cur_ir;               // instruction last updated
  bit          pwrupreq;             // PWRUPREQ shifted in with every DPCSR scan
  bit          last_known;           // last_addr and last_read are known
  logic [16:0] last_addr;            // address of the last operation issued
  bit          last_read;            // the last operation issued was a READ
  bit          last_failed;          // an ERROR was captured since it was issued

  // Statistics
  int unsigned n_edges;              // rising edges of TCK
  int unsigned n_ir_scans;
  int unsigned n_dr_scans;
  int unsigned n_ops;                // READ and WRITE operations completed
  int unsigned n_busy;               // DPACC scans that captured BUSY
  int unsigned n_error;              // DPACC scans that captured ERROR
  int unsigned max_busy_run;         // most BUSY captures in a row within one operation

  protected int unsigned op_active;  // operations holding the pins
  protected bit          idle_in_cycle;
  protected event        wake;
  protected event        idle_cycle_done;
  protected bit [31:0]   rng_state;

  function new(virtual jtag_if vif_i, logic [31:0] idcode, int unsigned seed = 1);
    cov = new();
    vif = vif_i;
    tap = new(idcode);
    rng_state = (seed == 0) ? 32'h2545_f491 : seed ^ 32'h5bd1_e995;
    cur_ir = jtag_tap_model::IR_IDCODE;
    pwrupreq = 0;
    last_known = 0;
    last_addr = '0;
    last_read = 0;
    last_failed = 0;
  endfunction

  function void fail(string why);
    $display("TEST FAILED: jtag_bfm: %s (time %0t, TAP %s)", why, $time, tap.state.name());
    $fatal(1);
  endfunction

  function int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function state_e state();
    return tap.state;
  endfunction

  // Power-up: TRST* falls just after time 0 (an edge, so that the asynchronous reset acts
  // whatever the random initial state), TCK low, then TCK starts after phase_ps (free_run)
  // and the pins are driven idle. Call at time 0; release_trst() ends the power-up reset.
  task init();
    vif.trst_n = 1'b1;
    vif.tck = 1'b0;
    vif.tms = 1'b1;
    vif.tdi = 1'b0;
    tap.trst_assert();
    cur_ir = jtag_tap_model::IR_IDCODE;
    last_known = 1;
    fork
      #1 vif.trst_n = 1'b0;
      idle_clock();
    join_none
  endtask

  // Ends the power-up reset at once (call where no TCK edge falls in the same time step; the
  // next two rising edges still reset the TAP, see goto).
  function void release_trst();
    vif.trst_n = 1'b1;
  endfunction

  function void set_free_run(bit on);
    free_run = on;
    ->wake;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------------------
  // Between operations, with free_run set, TCK keeps running with TMS holding the stable
  // state the last operation left (TMS 1 in Test-Logic-Reset, else 0) and TDI 0.
  protected task idle_clock();
    logic unused_tdo;
    #(phase_ps);
    forever begin
      while (op_active != 0 || !free_run) @(wake);
      idle_in_cycle = 1;
      tck_cycle(tap.state == jtag_tap_model::TLR, 1'b0, unused_tdo);
      idle_in_cycle = 0;
      ->idle_cycle_done;
    end
  endtask

  // An operation holds the pins from begin_op to end_op (nested calls count): the idle clock
  // ends the cycle it is in and then waits. With TCK free-running, an operation must leave the
  // TAP in a stable state, since the idle clock goes on from there.
  task begin_op();
    op_active++;
    while (idle_in_cycle) @(idle_cycle_done);
  endtask

  task end_op();
    op_active--;
    if (op_active != 0) return;
    if (free_run && tap.known && !tap.in_reset && !jtag_tap_model::is_stable(tap.state))
      fail($sformatf("operation left the TAP in %s with TCK free-running", tap.state.name()));
    ->wake;
  endtask

  // One TCK period from TCK low: drive TMS and TDI, half a period, sample TDO and TDO_OE at
  // the rising edge (checked by the model), TCK high for half a period, TCK low (the TAP's
  // falling-edge registers update).
  // TDO and TDO_OE are checked again 1 ps after the rising edge: registers on the falling edge
  // keep their value through the high phase.
  protected task tck_cycle(input logic tms, input logic tdi, output logic tdo);
    string err;
    logic  oe;
    vif.tms = tms;
    vif.tdi = tdi;
    #(half_ps);
    tdo = vif.tdo;
    oe = vif.tdo_oe;
    err = tap.check(vif.tdo, vif.tdo_oe);
    if (err != "") fail(err);
    tap.clock_edge(vif.trst_n, tms, tdi);
    if (tap.known && tap.state == jtag_tap_model::TLR) port_reset();
    vif.tck = 1'b1;
    n_edges++;
    #1;
    if (tap.known && vif.trst_n === 1'b1 && (vif.tdo !== tdo || vif.tdo_oe !== oe))
      fail(
        $sformatf(
        "TDO/TDO_OE changed from %b/%b to %b/%b after the rising edge", tdo, oe, vif.tdo, vif.tdo_oe
        ));
    #(half_ps - 1);
    vif.tck = 1'b0;
  endtask

  // One TCK cycle of an operation; tdo is TDO at its rising edge.
  task cycle(input bit tms, input bit tdi, output logic tdo);
    begin_op();
    tck_cycle(tms, tdi, tdo);
    end_op();
  endtask

  // n cycles holding the current stable state (TMS 1 in Test-Logic-Reset, else 0).
  task idle(int unsigned n);
    logic unused_tdo;
    bit   tms;
    begin_op();
    tms = (tap.state == jtag_tap_model::TLR);
    for (int unsigned i = 0; i < n; i++) cycle(tms, 1'b0, unused_tdo);
    end_op();
  endtask

  // ---------------------------------------------------------------------------------------
  // TAP navigation and resets
  // ---------------------------------------------------------------------------------------
  // TRST* low for low_cycles TCK cycles (TCK running), high again, then five TMS ones as a
  // debugger does. With low_cycles 0, TRST* pulses with TCK stopped and TDO_OE is checked low
  // within the pulse.
  task trst_reset(int unsigned low_cycles = 4);
    logic unused_tdo;
    begin_op();
    cov.cg_reset.sample((low_cycles == 0) ? 1 : 0, 0);
    vif.trst_n = 1'b0;
    tap.trst_assert();
    #1;
    if (vif.tdo_oe !== 1'b0) fail("TDO_OE not low while TRST* is low");
    for (int unsigned i = 0; i < low_cycles; i++) cycle(1'b1, 1'b0, unused_tdo);
    if (low_cycles == 0) #(half_ps);
    vif.trst_n = 1'b1;
    for (int i = 0; i < 5; i++) cycle(1'b1, 1'b0, unused_tdo);
    end_op();
  endtask

  // Five TCK cycles with TMS high: Test-Logic-Reset from any state.
  task tms_reset();
    logic unused_tdo;
    begin_op();
    if (tap.known) cov.cg_reset.sample(2, int'(tap.state));
    for (int i = 0; i < 5; i++) cycle(1'b1, 1'b0, unused_tdo);
    end_op();
    if (tap.known && tap.state != jtag_tap_model::TLR) fail("five TMS ones did not reach TLR");
  endtask

  // Test-Logic-Reset resets the instruction register and the port's TCK side.
  function void port_reset();
    cur_ir = jtag_tap_model::IR_IDCODE;
    pwrupreq = 0;
    last_known = 1;
    last_addr = '0;
    last_read = 0;
    last_failed = 0;
  endfunction

  // TMS sequence of the shortest path from the current state to target (breadth first).
  task goto(state_e target);
    state_e from[jtag_tap_model::NUM_STATES];
    bit     via[jtag_tap_model::NUM_STATES];
    bit     seen[jtag_tap_model::NUM_STATES];
    state_e q[$];
    bit     path[$];
    state_e s;
    logic   unused_tdo;
    if (!tap.known) fail("goto with the TAP state unknown");
    begin_op();
    // The edges that still reset the TAP after TRST* rose come first.
    while (tap.in_reset) begin
      if (vif.trst_n !== 1'b1) fail("goto with TRST* low");
      cycle(1'b1, 1'b0, unused_tdo);
    end
    if (tap.state == target) begin
      end_op();
      return;
    end
    foreach (seen[i]) seen[i] = 0;
    seen[tap.state] = 1;
    q.push_back(tap.state);
    while (q.size() != 0 && !seen[target]) begin
      s = q.pop_front();
      for (int t = 0; t < 2; t++) begin
        state_e n;
        n = jtag_tap_model::next_state(s, t[0]);
        if (seen[n]) continue;
        seen[n] = 1;
        from[n] = s;
        via[n] = t[0];
        q.push_back(n);
      end
    end
    s = target;
    while (s != tap.state) begin
      path.push_front(via[s]);
      s = from[s];
    end
    foreach (path[i]) cycle(path[i], 1'b0, unused_tdo);
    end_op();
    if (tap.state != target)
      fail($sformatf("goto %s ended in %s", target.name(), tap.state.name()));
  endtask

  // Shifts len bits of din (bit 0 first) through the shift state sh, from Capture into
  // Exit1; dout gets TDO. With pause_at > 0 the shift leaves through Exit1 to Pause for
  // pause_cycles after pause_at bits and comes back through Exit2.
  protected task shift(state_e sh, state_e pause, input scan_t din, input int unsigned len,
                       output scan_t dout, input int unsigned pause_at,
                       input int unsigned pause_cycles);
    logic tdo;
    logic unused_tdo;
    dout = '0;
    if (len == 0 || len > MAX_SCAN) fail($sformatf("scan length %0d", len));
    goto(sh);
    for (int unsigned i = 0; i < len; i++) begin
      bit last;
      last = (i == len - 1) || (pause_at != 0 && i == pause_at - 1);
      cycle(last, din[i], tdo);
      dout[i] = tdo;
      if (last && i != len - 1) begin
        goto(pause);
        for (int unsigned k = 0; k < pause_cycles; k++) cycle(1'b0, 1'b0, unused_tdo);
        goto(sh);
      end
    end
  endtask

  // IR scan: Capture-IR, len bits of din, Update-IR, then end_state (Run-Test/Idle by default).
  task scan_ir(input scan_t din, input int unsigned len, output scan_t dout,
               input state_e end_state = jtag_tap_model::RTI, input int unsigned pause_at = 0,
               input int unsigned pause_cycles = 2);
    begin_op();
    shift(jtag_tap_model::SHIFT_IR, jtag_tap_model::PAUSE_IR, din, len, dout, pause_at,
          pause_cycles);
    goto(jtag_tap_model::UPD_IR);
    goto(end_state);
    cur_ir = din[jtag_tap_model::IR_LEN-1:0];
    cov.cg_ir.sample(din[4:0], len);
    n_ir_scans++;
    end_op();
  endtask

  // DR scan: Capture-DR, len bits of din, Update-DR, then end_state.
  task scan_dr(input scan_t din, input int unsigned len, output scan_t dout,
               input state_e end_state = jtag_tap_model::RTI, input int unsigned pause_at = 0,
               input int unsigned pause_cycles = 2);
    begin_op();
    shift(jtag_tap_model::SHIFT_DR, jtag_tap_model::PAUSE_DR, din, len, dout, pause_at,
          pause_cycles);
    goto(jtag_tap_model::UPD_DR);
    goto(end_state);
    n_dr_scans++;
    end_op();
  endtask

  task select_ir(logic [4:0] code);
    scan_t unused_dout;
    if (cur_ir === code) return;
    scan_ir(scan_t'(code), jtag_tap_model::IR_LEN, unused_dout);
  endtask

  // ---------------------------------------------------------------------------------------
  // Debug access (doc/jtag.rst)
  // ---------------------------------------------------------------------------------------
  // One DPACC scan shifting op, addr[16:2] and wdata; returns the capture. The operation is
  // taken exactly when the capture is OK.
  task dpacc(input logic [2:0] op, input logic [16:0] addr, input logic [31:0] wdata,
             output dpacc_cap_t cap);
    scan_t din;
    scan_t dout;
    begin_op();
    select_ir(jtag_tap_model::IR_DPACC);
    din = '0;
    din[2:0] = op;
    din[17:3] = addr[16:2];
    din[49:18] = wdata;
    scan_dr(din, jtag_tap_model::DPACC_LEN, dout);
    idle(rti_cycles);
    end_op();
    cap.status = dout[2:0];
    cov.cg_dpacc.sample(cap.status, op);
    cov.cg_tck.sample(half_ps, free_run);
    cap.addr = {dout[17:3], 2'b00};
    cap.data = dout[49:18];
    if (verbose)
      $display(
        "%0t jtag_bfm: DPACC op %03b addr %05h data %08h -> status %03b addr %05h data %08h",
        $time,
        op,
        addr,
        wdata,
        cap.status,
        cap.addr,
        cap.data
      );
    check_cap(cap);
    if (cap.status == ST_BUSY) n_busy++;
    if (cap.status == ST_ERROR) n_error++;
    if (cap.status == ST_OK && (op == OP_READ || op == OP_WRITE)) begin
      last_known = 1;
      last_addr = {addr[16:2], 2'b00};
      last_read = (op == OP_READ);
      last_failed = 0;
    end else if (cap.status == ST_ERROR) begin
      last_failed = 1;
    end
  endtask

  function void check_cap(dpacc_cap_t cap);
    if (cap.status !== ST_OK && cap.status !== ST_BUSY && cap.status !== ST_ERROR)
      fail($sformatf("DPACC captured status %03b", cap.status));
    if (!check_capture || !last_known) return;
    if (cap.addr !== last_addr)
      fail($sformatf(
           "DPACC captured address %05h, last operation issued at %05h", cap.addr, last_addr));
    if (cap.status == ST_BUSY && !check_busy_data) return;
    if ((cap.status != ST_OK || !last_read || last_failed) && cap.data !== 32'h0)
      fail($sformatf(
           "DPACC captured data %08h with status %03b after a %s",
           cap.data,
           cap.status,
           last_read ? "READ" : "WRITE or reset"
           ));
  endfunction

  // NOP scan (random address and data with nop_junk).
  task nop(output dpacc_cap_t cap);
    logic [16:0] a;
    logic [31:0] d;
    a = nop_junk ? 17'(rand32()) : '0;
    d = nop_junk ? rand32() : '0;
    dpacc(OP_NOP, a, d, cap);
  endtask

  // Issues op (repeated while the scan captures BUSY); returns the capture that took it (OK)
  // or refused it (ERROR: the sticky error is set).
  task issue(input logic [2:0] op, input logic [16:0] addr, input logic [31:0] wdata,
             output dpacc_cap_t cap);
    int unsigned n;
    n = 0;
    forever begin
      dpacc(op, addr, wdata, cap);
      if (cap.status != ST_BUSY) break;
      n++;
      if (n > max_busy_run) max_busy_run = n;
      if (n >= max_retries) fail($sformatf("operation at %05h BUSY for %0d scans", addr, n));
    end
  endtask

  // NOP scans until the capture is not BUSY: the result of the last operation.
  task result(output dpacc_cap_t cap);
    int unsigned n;
    n = 0;
    forever begin
      nop(cap);
      if (cap.status != ST_BUSY) break;
      n++;
      if (n > max_busy_run) max_busy_run = n;
      if (n >= max_retries) fail($sformatf("result BUSY for %0d scans", n));
    end
  endtask

  // Register write through DPACC; status OK or ERROR (refused at issue or failed).
  task write(input logic [16:0] addr, input logic [31:0] data, output logic [2:0] status);
    dpacc_cap_t cap;
    issue(OP_WRITE, addr, data, cap);
    if (cap.status == ST_OK) begin
      result(cap);
      n_ops++;
    end
    status = cap.status;
  endtask

  // Register read through DPACC; data is valid with status OK.
  task read(input logic [16:0] addr, output logic [31:0] data, output logic [2:0] status);
    dpacc_cap_t cap;
    issue(OP_READ, addr, 32'h0, cap);
    if (cap.status == ST_OK) begin
      result(cap);
      n_ops++;
    end
    status = cap.status;
    data = cap.data;
  endtask

  // One DPCSR scan: shifts ERRCLR and the held PWRUPREQ, returns the captured register.
  task dpcsr(input bit errclr, output logic [7:0] csr);
    scan_t din;
    scan_t dout;
    begin_op();
    select_ir(jtag_tap_model::IR_DPCSR);
    din = '0;
    din[CSR_ERRCLR] = errclr;
    din[CSR_PWRUPREQ] = pwrupreq;
    scan_dr(din, jtag_tap_model::DPCSR_LEN, dout);
    end_op();
    csr = dout[7:0];
    if (csr[7:6] !== 2'b00 || $isunknown(csr)) fail($sformatf("DPCSR captured %08b", csr));
  endtask

  task read_status(output logic [7:0] csr);
    dpcsr(1'b0, csr);
  endtask

  task clear_error(output logic [7:0] csr);
    dpcsr(1'b1, csr);
  endtask

  // The request is taken into pwrupreq only once DPCSR is selected: the edges that select it
  // may start in Test-Logic-Reset, and every edge in that state clears the port's request
  // (port_reset), as it clears the design's.
  task set_pwrup(input bit on, output logic [7:0] csr);
    begin_op();
    select_ir(jtag_tap_model::IR_DPCSR);
    pwrupreq = on;
    dpcsr(1'b0, csr);
    end_op();
  endtask
endclass
