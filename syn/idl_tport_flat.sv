// idl_tport_flat: flat-port synthesis top of the trace port with the replicator in front of
//   it, for the per-unit timing run (make synth-unit UNIT=tport). The flow cannot take
//   interface ports at the top, so this module carries the interfaces of idl_repl and
//   idl_tport to ports and wires the replicator's port output into the port; it holds no
//   logic. The port's two clocks (root-gated and idle-gated) are the one port clock here.
// Function: wiring only; idl_repl's and idl_tport's function, latency and handshakes apply.
// Latency: none added. Handshakes: fun_*, sram_* and mem_* are valid/ready; reg_* is the
//   idl_reg_if device side; flush requests and completions are pulses.
module idl_tport_flat
  import idl_pkg::*;
  import idl_tport_pkg::*;
#(
  parameter  int unsigned W        = 64,  // funnel word width
  parameter  int unsigned TP_MAX_W = 16,  // data pins
  localparam int unsigned NB_W     = $clog2(W / 8) + 1
) (
  // trace domain
  input  logic                  clk_i,              // trace clock
  input  logic                  rst_ni,             // trace reset
  input  logic                  fun_valid_i,        // funnel output word
  output logic                  fun_ready_o,
  input  logic [W-1:0]          fun_data_i,
  output logic                  sram_valid_o,       // on-chip sink output
  input  logic                  sram_ready_i,
  output logic [W-1:0]          sram_data_o,
  output logic                  mem_valid_o,        // memory-sink FIFO output
  input  logic                  mem_ready_i,
  output logic [W-1:0]          mem_data_o,
  output logic                  mem_marker_o,
  input  logic                  mem_en_i,           // memory sink captures
  input  logic                  sram_flush_req_i,   // stop flushes
  output logic                  sram_flush_done_o,
  input  logic                  mem_flush_req_i,
  output logic                  fun_flush_req_o,
  input  logic                  fun_flush_done_i,
  input  logic                  trig_i,             // trigger pulse
  output logic                  busy_o,             // drain wait
  output logic                  repl_empty_o,       // replicator stage empty
  input  logic                  reg_req_i,          // frame 10
  input  logic                  reg_we_i,
  input  logic [FRAME_OFS_W-1:0] reg_addr_i,
  input  logic [REG_DATA_W-1:0] reg_wdata_i,
  input  logic [REG_STRB_W-1:0] reg_wstrb_i,
  output logic                  reg_ack_o,
  output logic [REG_DATA_W-1:0] reg_rdata_o,
  output logic                  reg_err_o,
  // port domain
  input  logic                  tp_clk_i,           // port clock
  input  logic                  tp_rst_ni,          // port reset
  output logic                  tp_idle_o,
  output logic                  tp_wake_o,
  output logic [TP_MAX_W-1:0]   tp_data_rise_o,
  output logic [TP_MAX_W-1:0]   tp_data_fall_o,
  output logic                  tp_ctl_rise_o,
  output logic                  tp_ctl_fall_o,
  output logic                  tp_clk_en_o
);

  idl_word_if #(
    .W(W),
    .NUM_LINKS(1)
  ) fun ();
  idl_word_if #(
    .W(W),
    .NUM_LINKS(1)
  ) sram ();
  idl_word_if #(
    .W(W),
    .NUM_LINKS(1)
  ) mem ();
  idl_word_if #(
    .W(W),
    .NUM_LINKS(1)
  ) tpo ();
  idl_reg_if regs ();

  logic                               tp_en;
  logic                               tp_flush;
  logic [REPL_OUTS-1:0][NUM_SRC_IDS-1:0] filter;

  assign fun.valid[0]  = fun_valid_i;
  assign fun_ready_o   = fun.ready[0];
  assign fun.data[0]   = fun_data_i;
  assign fun.nbytes[0] = NB_W'(W / 8);
  assign fun.eop[0]    = 1'b0;
  assign fun.marker[0] = 1'b0;
  assign sram_valid_o  = sram.valid[0];
  assign sram.ready[0] = sram_ready_i;
  assign sram_data_o   = sram.data[0];
  assign mem_valid_o   = mem.valid[0];
  assign mem.ready[0]  = mem_ready_i;
  assign mem_data_o    = mem.data[0];
  assign mem_marker_o  = mem.marker[0];
  assign regs.req      = reg_req_i;
  assign regs.we       = reg_we_i;
  assign regs.addr     = reg_addr_i;
  assign regs.wdata    = reg_wdata_i;
  assign regs.wstrb    = reg_wstrb_i;
  assign reg_ack_o     = regs.ack;
  assign reg_rdata_o   = regs.rdata;
  assign reg_err_o     = regs.err;

  idl_repl #(
    .W(W)
  ) u_repl (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .in               (fun),
    .sram_out         (sram),
    .mem_out          (mem),
    .tp_out           (tpo),
    .mem_en_i         (mem_en_i),
    .tp_en_i          (tp_en),
    .filter_i         (filter),
    .empty_o          (repl_empty_o),
    .sram_flush_req_i (sram_flush_req_i),
    .sram_flush_done_o(sram_flush_done_o),
    .mem_flush_req_i  (mem_flush_req_i),
    .tp_flush_req_i   (tp_flush),
    .fun_flush_req_o  (fun_flush_req_o),
    .fun_flush_done_i (fun_flush_done_i)
  );

  idl_tport #(
    .W       (W),
    .TP_MAX_W(TP_MAX_W)
  ) u_tport (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .regs          (regs),
    .in            (tpo),
    .trig_i        (trig_i),
    .tp_en_o       (tp_en),
    .flush_req_o   (tp_flush),
    .filter_o      (filter),
    .busy_o        (busy_o),
    .tp_clk_i      (tp_clk_i),
    .tp_gclk_i     (tp_clk_i),
    .tp_rst_ni     (tp_rst_ni),
    .tp_idle_o     (tp_idle_o),
    .tp_wake_o     (tp_wake_o),
    .tp_data_rise_o(tp_data_rise_o),
    .tp_data_fall_o(tp_data_fall_o),
    .tp_ctl_rise_o (tp_ctl_rise_o),
    .tp_ctl_fall_o (tp_ctl_fall_o),
    .tp_clk_en_o   (tp_clk_en_o)
  );

endmodule
