// trig_tap_drv: small directed driver of one AXI tap of tb_dts (tap_bus[j], idl_axi_if) for
// the trigger unit's tap comparators. It plays both ends of the observed link: each call
// makes one handshake on one channel (AR, AW, R or W) with the caller's value, after
// `stall` system cycles in which valid is high and ready low (the payload held, as AXI
// requires), so a comparator that looked at valid alone would see the value stall + 1
// times. Between handshakes the payload lines carry a decoy value (by default the value of
// the last handshake, settable), with valid low, so a match outside a handshake shows too.
// Signals change with nonblocking assignments right after a rising sys_clk edge; the design
// samples them at the next edge. Each handshake is logged in hs_q with the system cycle of
// the edge that samples it (ctl.sys_cycles as read at that edge), for the reference model.
// The taps are not traced in this branch: no ordering between channels is kept (an R beat
// may come with no AR before it), which the tap comparators do not need.
class trig_tap_drv;
  typedef enum int {
    CH_AR,  // read address (araddr)
    CH_AW,  // write address (awaddr)
    CH_R,   // read data (rdata)
    CH_W    // write data (wdata)
  } ch_e;

  typedef struct {
    ch_e         ch;
    logic [63:0] value;
    longint      cyc;   // sys_cycles read at the sampling edge (before its increment)
    longint      tcyc;  // trace_cycles read at the sampling edge
    realtime     t;     // time of the sampling edge
  } hs_t;

  virtual idl_axi_if vif;
  virtual tb_ctrl_if ctl;
  int unsigned       tap;
  hs_t               hs_q[$];
  int unsigned       n_hs[4];  // handshakes per channel

  function new(int unsigned tap, virtual idl_axi_if vif, virtual tb_ctrl_if ctl);
    this.tap = tap;
    this.vif = vif;
    this.ctl = ctl;
  endfunction

  // Every valid and ready low, payloads 0 (at once, also in reset).
  function void idle();
    vif.arvalid <= 1'b0;
    vif.arready <= 1'b0;
    vif.awvalid <= 1'b0;
    vif.awready <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.rready  <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.wready  <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.bready  <= 1'b0;
  endfunction

  // Puts value on the payload lines of channel ch (valid unchanged).
  function void put(ch_e ch, logic [63:0] value);
    case (ch)
      CH_AR: begin
        vif.araddr  <= value[idl_pkg::AXI_ADDR_W-1:0];
        vif.arid    <= 8'h01;
        vif.arlen   <= 8'd0;
        vif.arsize  <= 3'd3;
        vif.arburst <= 2'b01;
      end
      CH_AW: begin
        vif.awaddr  <= value[idl_pkg::AXI_ADDR_W-1:0];
        vif.awid    <= 8'h02;
        vif.awlen   <= 8'd0;
        vif.awsize  <= 3'd3;
        vif.awburst <= 2'b01;
      end
      CH_R: begin
        vif.rdata <= value;
        vif.rid   <= 8'h01;
        vif.rresp <= 2'b00;
        vif.rlast <= 1'b1;
      end
      default: begin
        vif.wdata <= value;
        vif.wstrb <= 8'hFF;
        vif.wlast <= 1'b1;
      end
    endcase
  endfunction

  protected function void set_vr(ch_e ch, logic v, logic r);
    case (ch)
      CH_AR: begin
        vif.arvalid <= v;
        vif.arready <= r;
      end
      CH_AW: begin
        vif.awvalid <= v;
        vif.awready <= r;
      end
      CH_R: begin
        vif.rvalid <= v;
        vif.rready <= r;
      end
      default: begin
        vif.wvalid <= v;
        vif.wready <= r;
      end
    endcase
  endfunction

  // One handshake of value on ch: stall cycles of valid without ready, then one cycle with
  // both; returns after the sampling edge with valid low again and the decoy (if given) on
  // the payload lines.
  task hs(ch_e ch, logic [63:0] value, int unsigned stall = 0, bit use_decoy = 0,
          logic [63:0] decoy = '0);
    hs_t h;
    @(posedge ctl.sys_clk);
    put(ch, value);
    for (int unsigned i = 0; i < stall; i++) begin
      set_vr(ch, 1'b1, 1'b0);
      @(posedge ctl.sys_clk);
    end
    set_vr(ch, 1'b1, 1'b1);
    @(posedge ctl.sys_clk);
    h.ch    = ch;
    h.value = value;
    h.cyc   = ctl.sys_cycles;
    h.tcyc  = ctl.trace_cycles;
    h.t     = $realtime;
    hs_q.push_back(h);
    n_hs[ch]++;
    set_vr(ch, 1'b0, 1'b0);
    if (use_decoy) put(ch, decoy);
  endtask

  // Ready high with valid low for n cycles (no handshake), the payload showing value: a
  // comparator must not count this.
  task ready_only(ch_e ch, logic [63:0] value, int unsigned n);
    @(posedge ctl.sys_clk);
    put(ch, value);
    set_vr(ch, 1'b0, 1'b1);
    repeat (n) @(posedge ctl.sys_clk);
    set_vr(ch, 1'b0, 1'b0);
  endtask

  task gap(int unsigned n);
    repeat (n) @(posedge ctl.sys_clk);
  endtask
endclass
