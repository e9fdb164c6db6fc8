// axi_txn_rec: one AXI4 transaction as the tap agent drove it, with the system-cycle numbers
// of its handshakes (the agent's own edge count, axi_tap_agent.cycle). A write's data beats
// may carry cycle numbers below cyc_addr (write data before its address). An orphan record
// is a response the agent injected with no request: only id, dir, the response fields and
// cyc_resp (and, for a read, its one beat) are meaningful.
// bytes() counts the bytes of a transaction as the AXI4 specification defines the active
// byte lanes of each beat (read: every active lane; write: strobe bits set).
class axi_txn_rec;
  typedef enum bit {
    RD = 1'b0,
    WR = 1'b1
  } dir_e;

  localparam int unsigned DATA_BYTES = idl_pkg::AXI_STRB_W;
  localparam int unsigned PAGE_BYTES = 4096;

  dir_e                              dir;
  bit     [idl_pkg::AXI_ID_W-1:0]    id;
  bit     [idl_pkg::AXI_ADDR_W-1:0]  addr;
  bit     [7:0]                      len;      // AxLEN: beats - 1
  bit     [2:0]                      size;     // AxSIZE: 2**size bytes per beat
  bit     [1:0]                      burst;    // AxBURST
  bit                                lock;
  bit     [3:0]                      cache;
  bit     [2:0]                      prot;
  bit     [3:0]                      qos;
  bit     [idl_pkg::AXI_DATA_W-1:0]  data[$];  // per beat, in beat order
  bit     [idl_pkg::AXI_STRB_W-1:0]  strb[$];  // write: WSTRB per beat
  bit     [1:0]                      beat_resp[$];  // read: RRESP per beat
  bit                                beat_last[$];  // WLAST / RLAST as driven per beat
  bit     [1:0]                      resp;     // write: BRESP; read: first non-OKAY beat
                                               // response, else the last beat's
  longint                            cyc_addr;  // AW / AR handshake (-1 before it)
  longint                            cyc_beat[$];  // each W / R beat handshake
  longint                            cyc_resp;  // B handshake, or the RLAST beat (-1 before)
  bit                                orphan;    // injected response with no request
  bit                                w_first;   // write: data offered before the address
  int unsigned                       serial;    // order of creation in its agent

  function new();
    cyc_addr = -1;
    cyc_resp = -1;
  endfunction

  function int unsigned nbeats();
    return int'(len) + 1;
  endfunction

  function bit done();
    return cyc_resp >= 0;
  endfunction

  function idl_pkg::axi_txn_t to_txn();
    idl_pkg::axi_txn_t t;
    t.id    = id;
    t.addr  = addr;
    t.len   = len;
    t.size  = size;
    t.burst = burst;
    t.lock  = lock;
    t.cache = cache;
    t.prot  = prot;
    t.qos   = qos;
    return t;
  endfunction

  // Address of beat n (AXI4 burst address equations).
  function bit [idl_pkg::AXI_ADDR_W-1:0] beat_addr(int unsigned n);
    longint unsigned nb = longint'(1) << size;
    longint unsigned aligned = (longint'(addr) / nb) * nb;
    longint unsigned total = nb * (longint'(len) + 1);
    longint unsigned a;
    case (burst)
      idl_pkg::AXI_BURST_FIXED: a = addr;
      idl_pkg::AXI_BURST_WRAP: begin
        longint unsigned lower = (longint'(addr) / total) * total;
        a = longint'(addr) + nb * n;
        if (a >= lower + total) a -= total;
      end
      default: a = (n == 0) ? addr : aligned + nb * n;
    endcase
    return a[idl_pkg::AXI_ADDR_W-1:0];
  endfunction

  // Active byte lanes of beat n on the 64-bit bus.
  function bit [idl_pkg::AXI_STRB_W-1:0] lanes(int unsigned n);
    longint unsigned nb = longint'(1) << size;
    longint unsigned a = beat_addr(n);
    longint unsigned aligned = (a / nb) * nb;
    int unsigned lo = int'(a % DATA_BYTES);
    int unsigned hi = int'((aligned % DATA_BYTES) + nb - 1);
    bit [idl_pkg::AXI_STRB_W-1:0] m = '0;
    for (int unsigned k = lo; k <= hi && k < DATA_BYTES; k++) m[k] = 1'b1;
    return m;
  endfunction

  // Bytes transferred: read, active lanes of every beat; write, strobe bits set.
  function int unsigned bytes();
    int unsigned n = 0;
    for (int unsigned b = 0; b < nbeats(); b++) begin
      if (dir == WR) n += (b < strb.size()) ? $countones(strb[b]) : 0;
      else n += $countones(lanes(b));
    end
    return n;
  endfunction

  // Burst response as the tracker reports it (idl_axi_evt_if): a read's first beat response
  // other than OKAY (EXOKAY included), else OKAY; a write's B response.
  function bit [1:0] burst_resp();
    if (dir == WR) return resp;
    foreach (beat_resp[b]) if (beat_resp[b] != idl_pkg::AXI_RESP_OKAY) return beat_resp[b];
    return idl_pkg::AXI_RESP_OKAY;
  endfunction

  // Cycles from the address handshake to the completion (last R beat, B handshake).
  function longint latency();
    return cyc_resp - cyc_addr;
  endfunction

  function string str();
    return $sformatf(
      {
        "%s%s id=%02h addr=%010h len=%0d size=%0d burst=%0d lock=%0b cache=%h prot=%h ",
        "qos=%h resp=%0d a@%0d r@%0d"
      },
      orphan ? "orphan " : "",
      dir == WR ? "WR" : "RD",
      id,
      addr,
      len,
      size,
      burst,
      lock,
      cache,
      prot,
      qos,
      resp,
      cyc_addr,
      cyc_resp
    );
  endfunction
endclass
