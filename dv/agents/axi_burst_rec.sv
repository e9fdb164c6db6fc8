// axi_burst_rec: what axi_mem_agent recorded of one AXI4 write burst: the address-channel
// payload and its handshake cycle, every data beat (data, strobes, WLAST, handshake cycle),
// the response the agent chose and the cycle it was taken. Cycles count rising edges of the
// agent's clock (axi_mem_agent.cyc).
class axi_burst_rec;
  int unsigned num;                            // burst number: AW handshakes since clear()
  logic [idl_pkg::AXI_ID_W-1:0]    id;
  logic [idl_pkg::AXI_ADDR_W-1:0]  addr;
  logic [idl_pkg::AXI_LEN_W-1:0]   len;        // AWLEN (beats - 1)
  logic [idl_pkg::AXI_SIZE_W-1:0]  size;
  logic [idl_pkg::AXI_BURST_W-1:0] burst;
  logic                            lock;
  logic [idl_pkg::AXI_CACHE_W-1:0] cache;
  logic [idl_pkg::AXI_PROT_W-1:0]  prot;
  logic [idl_pkg::AXI_QOS_W-1:0]   qos;
  longint                          aw_cyc;     // AW handshake
  longint                          aw_valid_cyc;  // first edge with its AWVALID high
  logic [idl_pkg::AXI_DATA_W-1:0]  data[$];    // one entry per beat
  logic [idl_pkg::AXI_STRB_W-1:0]  strb[$];
  bit                              last[$];    // WLAST of each beat
  longint                          beat_cyc[$];
  logic [idl_pkg::AXI_RESP_W-1:0]  resp;       // response chosen at the AW handshake
  longint                          due;        // earliest cycle of the B handshake
  longint                          b_cyc;      // B handshake (-1: not yet)
  bit                              data_done;  // every beat taken
  bit                              aborted;    // reset came before the response was taken

  function new();
    b_cyc = -1;
  endfunction

  function int unsigned beats();
    return int'(len) + 1;
  endfunction

  // Byte address of byte lane l in beat k (INCR or FIXED, any size up to the bus width).
  function logic [idl_pkg::AXI_ADDR_W-1:0] lane_addr(int unsigned k, int unsigned l);
    logic [idl_pkg::AXI_ADDR_W-1:0] a;
    int unsigned nb;
    nb = 1 << size;
    a  = addr & ~(idl_pkg::AXI_ADDR_W'(nb) - 1);
    if (burst == idl_pkg::AXI_BURST_INCR) a = a + idl_pkg::AXI_ADDR_W'(k * nb);
    a = a & ~idl_pkg::AXI_ADDR_W'(idl_pkg::AXI_STRB_W - 1);
    return a + idl_pkg::AXI_ADDR_W'(l);
  endfunction

  function string sprint();
    string tail;
    tail = aborted ? " (aborted by reset)" : "";
    return $sformatf(
      {
        "burst %0d: id %0h addr %010h len %0d size %0d burst %0d, AW at %0d, %0d beats, ",
        "resp %0d, B at %0d%s"
      },
      num,
      id,
      addr,
      len,
      size,
      burst,
      aw_cyc,
      data.size(),
      resp,
      b_cyc,
      tail
    );
  endfunction
endclass
