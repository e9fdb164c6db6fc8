// idl_bte_coder: stages C1 and C2 of the bus trace encoder.
// Function: holds the decoded tap cycle through C2 into C3 while the control dictionaries
//   of AW and AR (idl_bte_dict) and the differential coders of AWADDR, ARADDR, WDATA and RDATA
//   (idl_bte_diff) work on it: C1 compares and subtracts, C2 resolves, writes the dictionary
//   and sizes the differences (doc/bte.rst, C1 and C2). A SYNC on the cycle restarts both
//   dictionaries and all four references at that cycle.
// Latency: the cycle in C1 (from idl_bte_front) is in C3 two edges later, with its
//   dictionary results and differences.
// Handshakes: none; one tap cycle per clock, no stall.
module idl_bte_coder
  import idl_pkg::*;
  import idl_bte_pkg::*;
#(
  parameter int unsigned DICT_ENTRIES = 16  // control dictionary entries per address channel
) (
  // clock and reset
  input  logic      clk_i,     // gated pipeline clock
  input  logic      rst_ni,    // synchronous reset
  // C1
  input  bte_cyc_t  c1_i,      // decoded tap cycle
  input  logic      c1_act_i,  // C1 holds records or control
  // C3
  output bte_cyc_t  c3_o,      // the cycle, two edges later
  output logic      c3_act_o,  // C3 holds records or control
  output bte_dres_t aw_res_o,  // AW dictionary result
  output bte_dres_t ar_res_o,  // AR dictionary result
  output bte_diff_t aw_d_o,    // AWADDR difference
  output bte_diff_t ar_d_o,    // ARADDR difference
  output bte_diff_t w_d_o,     // WDATA difference
  output bte_diff_t r_d_o,     // RDATA difference
  // status
  output logic      busy_o     // C2 or C3 holds records or control
);

  logic      clear;       // SYNC of the cycle in C1
  logic      c2_act_q;
  /* verilator lint_off UNUSEDSIGNAL */ // addresses and data: consumed in C1 by the coders
  bte_cyc_t  c2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      aw_c2_look;
  logic      ar_c2_look;
  bte_dres_t aw_res;
  bte_dres_t ar_res;

  assign clear = c1_i.ctrl.sync;

  // ---------------------------------------------------------------------------------------
  // Dictionaries (C1 compare, C2 resolve)
  // ---------------------------------------------------------------------------------------
  idl_bte_dict #(
    .DICT_ENTRIES(DICT_ENTRIES)
  ) u_dict_aw (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .look_i   (c1_i.items[IT_AW]),
    .clear_i  (clear),
    .key_i    (c1_i.aw_ctl),
    .c2_look_o(aw_c2_look),
    .res_o    (aw_res)
  );

  idl_bte_dict #(
    .DICT_ENTRIES(DICT_ENTRIES)
  ) u_dict_ar (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .look_i   (c1_i.items[IT_AR]),
    .clear_i  (clear),
    .key_i    (c1_i.ar_ctl),
    .c2_look_o(ar_c2_look),
    .res_o    (ar_res)
  );

  // ---------------------------------------------------------------------------------------
  // Differential coders (C1 subtract, C2 size-of)
  // ---------------------------------------------------------------------------------------
  idl_bte_diff #(
    .FW(AXI_ADDR_W)
  ) u_diff_aw (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .use_i  (c1_i.items[IT_AW]),
    .clear_i(clear),
    .val_i  (c1_i.awaddr),
    .res_o  (aw_d_o)
  );

  idl_bte_diff #(
    .FW(AXI_ADDR_W)
  ) u_diff_ar (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .use_i  (c1_i.items[IT_AR]),
    .clear_i(clear),
    .val_i  (c1_i.araddr),
    .res_o  (ar_d_o)
  );

  idl_bte_diff #(
    .FW(AXI_DATA_W)
  ) u_diff_w (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .use_i  (c1_i.items[IT_W] && c1_i.dcap),
    .clear_i(clear),
    .val_i  (c1_i.wdata),
    .res_o  (w_d_o)
  );

  idl_bte_diff #(
    .FW(AXI_DATA_W)
  ) u_diff_r (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .use_i  (c1_i.items[IT_R] && c1_i.dcap),
    .clear_i(clear),
    .val_i  (c1_i.rdata),
    .res_o  (r_d_o)
  );

  // ---------------------------------------------------------------------------------------
  // The cycle through C2 into C3
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c2_act_q       <= 1'b0;
      c2_q.rec       <= 1'b0;
      c2_q.items     <= '0;
      c2_q.ctrl      <= '0;
      c3_act_o       <= 1'b0;
      c3_o.rec       <= 1'b0;
      c3_o.items     <= '0;
      c3_o.ctrl      <= '0;
    end else begin
      c2_act_q       <= c1_act_i;
      c2_q.rec       <= c1_i.rec;
      c2_q.items     <= c1_i.items;
      c2_q.ctrl      <= c1_i.ctrl;
      c3_act_o       <= c2_act_q;
      c3_o.rec       <= c2_q.rec;
      c3_o.items     <= c2_q.items;
      c3_o.ctrl      <= c2_q.ctrl;
    end
  end

  // Datapath fields; addresses and data reach C3 only as differences.
  always_ff @(posedge clk_i) begin
    if (c1_act_i) begin
      c2_q.lvl_m   <= c1_i.lvl_m;
      c2_q.codes   <= c1_i.codes;
      c2_q.marks   <= c1_i.marks;
      c2_q.xmarks  <= c1_i.xmarks;
      c2_q.time_v  <= c1_i.time_v;
      c2_q.dcap    <= c1_i.dcap;
      c2_q.aw_ctl  <= c1_i.aw_ctl;
      c2_q.ar_ctl  <= c1_i.ar_ctl;
      c2_q.wstrb   <= c1_i.wstrb;
      c2_q.wlast   <= c1_i.wlast;
      c2_q.bid     <= c1_i.bid;
      c2_q.bresp   <= c1_i.bresp;
      c2_q.rid     <= c1_i.rid;
      c2_q.rresp   <= c1_i.rresp;
      c2_q.rlast   <= c1_i.rlast;
      c2_q.rc_resp <= c1_i.rc_resp;
      c2_q.ts      <= c1_i.ts;
      // addresses and data are not carried past C1: the differences replace them
      c2_q.awaddr  <= '0;
      c2_q.araddr  <= '0;
      c2_q.wdata   <= '0;
      c2_q.rdata   <= '0;
    end
    if (c2_act_q) begin
      c3_o.lvl_m   <= c2_q.lvl_m;
      c3_o.codes   <= c2_q.codes;
      c3_o.marks   <= c2_q.marks;
      c3_o.xmarks  <= c2_q.xmarks;
      c3_o.time_v  <= c2_q.time_v;
      c3_o.dcap    <= c2_q.dcap;
      c3_o.aw_ctl  <= c2_q.aw_ctl;
      c3_o.ar_ctl  <= c2_q.ar_ctl;
      c3_o.wstrb   <= c2_q.wstrb;
      c3_o.wlast   <= c2_q.wlast;
      c3_o.bid     <= c2_q.bid;
      c3_o.bresp   <= c2_q.bresp;
      c3_o.rid     <= c2_q.rid;
      c3_o.rresp   <= c2_q.rresp;
      c3_o.rlast   <= c2_q.rlast;
      c3_o.rc_resp <= c2_q.rc_resp;
      c3_o.ts      <= c2_q.ts;
      c3_o.awaddr  <= '0;
      c3_o.araddr  <= '0;
      c3_o.wdata   <= '0;
      c3_o.rdata   <= '0;
    end
    if (aw_c2_look) begin
      aw_res_o <= aw_res;
    end
    if (ar_c2_look) begin
      ar_res_o <= ar_res;
    end
  end

  assign busy_o = c2_act_q || c3_act_o;

endmodule
