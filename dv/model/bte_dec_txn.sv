// bte_dec_txn: one AXI4 transaction as bte_decoder rebuilds it from a bus source's records.
// Cycles are stream cycles: the timestamp of the last SYNC or PKT_MODE plus the cycle
// position (a system-cycle number when the timestamp counts system cycles, as in the unit
// bench); -1 where the stream did not show the event.
class bte_dec_txn;
  bit                          is_write;
  bit                          orphan;      // a response with no open transaction
  bit                          untracked;   // address item marked untracked
  bit                          has_addr;    // the address item was decoded
  bit                          complete;    // B, RLAST or RC decoded
  bit                          broken;      // open across an OVERFLOW or a restart
  idl_pkg::axi_txn_t           txn;         // address payload (has_addr)
  bit [idl_pkg::AXI_ID_W-1:0]  id;
  bit [63:0]                   data[$];     // data beats (data capture on)
  bit                          data_known[$];
  bit [7:0]                    strb[$];     // write strobes per beat
  bit                          last[$];     // WLAST / RLAST per beat
  bit [1:0]                    beat_resp[$];  // read beats
  bit [1:0]                    resp;        // B response, or RC / RLAST beat response
  longint                      cyc_addr = -1;
  longint                      cyc_beat[$];
  longint                      cyc_resp = -1;
  bit [2:0]                    addr_mode;   // mode of the address item's cycle

  function string str();
    return $sformatf(
      "%s%s%s id=%02h addr=%010h len=%0d beats=%0d resp=%0d a@%0d r@%0d",
      orphan ? "orphan " : "",
      broken ? "broken " : "",
      is_write ? "WR" : "RD",
      id,
      txn.addr,
      txn.len,
      last.size(),
      resp,
      cyc_addr,
      cyc_resp
    );
  endfunction
endclass
