// idl_ite_flat: flat-port synthesis top of idl_ite for the per-unit timing run (make
//   synth-unit). The flow cannot take interface ports at the top, so this module carries
//   every interface signal of idl_ite to a port of its own and holds no logic.
// Function: wiring only; idl_ite's function, latency and handshakes apply unchanged.
// Latency: none added. Handshakes: msg is valid/ready; flush_req_i is a pulse answered by
//   flush_done_o; the reg_* ports are the idl_reg_if device side.
module idl_ite_flat
  import idl_pkg::*;
#(
  parameter int unsigned RETIRE_WIDTH = 2,  // retirement slots per cycle (1 or 2)
  parameter int unsigned DICT_ENTRIES = 16  // target dictionary entries (power of two)
) (
  // clock, reset, DFT
  input  logic                                 clk_i,          // core clock
  input  logic                                 rst_ni,         // synchronous reset
  input  logic                                 scan_en_i,      // DFT: clock gate open
  input  logic                                 cg_force_i,     // power policy: gate open
  // retirement ingress
  input  logic [RETIRE_WIDTH-1:0]              rt_valid_i,     // slot valid
  input  logic [RETIRE_WIDTH-1:0][PC_W-1:0]    rt_pc_i,        // pc or epc
  input  logic [RETIRE_WIDTH-1:0][2:0]         rt_itype_i,     // instruction type
  input  logic [RETIRE_WIDTH-1:0][PRIV_W-1:0]  rt_priv_i,      // privilege level
  input  logic [RETIRE_WIDTH-1:0][CAUSE_W-1:0] rt_cause_i,     // trap cause
  // timestamp
  input  logic [TS_W-1:0]                      ts_i,           // binary timestamp
  // trigger sequencer state, core domain (from idl_ite_seqx)
  input  logic [1:0]                           seq_i,          // sequencer state
  // messages to the packetizer
  output logic                                 msg_valid_o,    // message offered
  input  logic                                 msg_ready_i,    // message taken
  output logic [3:0]                           msg_mtype_o,    // packet type
  output logic [MSG_LEN_W-1:0]                 msg_nbytes_o,   // payload length
  output logic [MSG_BYTES*8-1:0]               msg_payload_o,  // payload bytes
  output logic [TS_W-1:0]                      msg_ts_o,       // first-event timestamp
  output logic                                 msg_flush_o,    // last message of a flush
  // flush
  input  logic                                 flush_req_i,    // request pulse
  input  logic                                 flush_sync_i,   // flush with SYNC
  output logic                                 flush_done_o,   // completion pulse
  // registers (frame offsets)
  input  logic                                 reg_req_i,      // access request
  input  logic                                 reg_we_i,       // write access
  input  logic [FRAME_OFS_W-1:0]               reg_addr_i,     // byte offset
  input  logic [REG_DATA_W-1:0]                reg_wdata_i,    // write data
  input  logic [REG_STRB_W-1:0]                reg_wstrb_i,    // write strobes
  output logic                                 reg_ack_o,      // completion pulse
  output logic [REG_DATA_W-1:0]                reg_rdata_o,    // read data
  output logic                                 reg_err_o,      // error response
  // non-invasive debug gate
  input  logic                                 trace_allow_i,  // tracing allowed
  input  logic                                 trace_dis_i,    // pulse: tracing stopped
  // power
  output logic                                 idle_o          // encoder idle
);

  idl_retire_if #(.RETIRE_WIDTH(RETIRE_WIDTH)) retire ();
  idl_msg_if msg ();
  idl_flush_if flush ();
  idl_reg_if #(.AW(FRAME_OFS_W)) regs ();

  always_comb begin
    for (int unsigned s = 0; s < RETIRE_WIDTH; s++) begin
      retire.valid[s] = rt_valid_i[s];
      retire.pc[s]    = rt_pc_i[s];
      retire.itype[s] = itype_e'(rt_itype_i[s]);
      retire.priv[s]  = priv_e'(rt_priv_i[s]);
      retire.cause[s] = rt_cause_i[s];
    end
  end

  assign msg_valid_o   = msg.valid;
  assign msg.ready     = msg_ready_i;
  assign msg_mtype_o   = msg.mtype;
  assign msg_nbytes_o  = msg.nbytes;
  assign msg_payload_o = msg.payload;
  assign msg_ts_o      = msg.ts;
  assign msg_flush_o   = msg.flush;

  assign flush.req    = flush_req_i;
  assign flush.sync   = flush_sync_i;
  assign flush_done_o = flush.done;

  assign regs.req    = reg_req_i;
  assign regs.we     = reg_we_i;
  assign regs.addr   = reg_addr_i;
  assign regs.wdata  = reg_wdata_i;
  assign regs.wstrb  = reg_wstrb_i;
  assign reg_ack_o   = regs.ack;
  assign reg_rdata_o = regs.rdata;
  assign reg_err_o   = regs.err;

  idl_ite #(
    .RETIRE_WIDTH(RETIRE_WIDTH),
    .DICT_ENTRIES(DICT_ENTRIES)
  ) u_ite (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .scan_en_i (scan_en_i),
    .cg_force_i(cg_force_i),
    .retire    (retire),
    .ts_i      (ts_i),
    .seq_i     (seq_i),
    .msg       (msg),
    .flush     (flush),
    .regs      (regs),
    .trace_allow_i(trace_allow_i),
    .trace_dis_i  (trace_dis_i),
    .idle_o    (idle_o)
  );

endmodule
