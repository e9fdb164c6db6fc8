// pc_decoder: rebuilds the retired pc sequence of one instruction source from its messages,
// exactly per doc/stream.rst, "Decoding": next_pc (possibly unknown), a mirror of the target
// dictionary and of the slice reference R, 4-byte steps through sequential instructions.
//
// API:
//   new(dict_entries)
//   put(m)                   one message (PKT_SYNC, PKT_INST, PKT_OVERFLOW) in stream order
//   pcs[$], seg_start[$]     the rebuilt pcs; segment k starts at pcs[seg_start[k]]; a new
//                            segment starts at the first pc emitted after an OVERFLOW
//   compare(drv, exact_end)  compares with the pcs the testbench drove: segment 0 must start
//                            at drv[0] (unless an OVERFLOW came first), every segment must be a
//                            contiguous run of drv, in order, after the previous one; with
//                            exact_end the last one ends at the end of drv (unless the stream
//                            ends inside an overflow). Returns "" or the reason.
//   err, n_err               decode errors (HIT on an invalid entry, a repeat record whose
//                            period exceeds the HITs in the repeat history, branch behind
//                            next_pc, reserved code, ...)
// REPEAT (period 1) and SEQ_REPEAT (periods 2 to 4) expand per doc/stream.rst, Repeat folding:
// each of the count HITs is a copy of H[P], the P-th most recent HIT of the message since its
// last MISS, TRAP or PRIV, and then enters that history.
// A TRAP with nh = 7 (handler unknown) emits up to its epc and leaves next_pc unknown; the
// SYNC_END after it then emits nothing and the next SYNC_START restarts.
class pc_decoder;
  int unsigned           dict_entries;
  longint unsigned       pcs[$];
  int                    seg_start[$];
  bit                    seg_free[$];
  string                 err;
  int                    n_err;
  int                    n_ignored;
  int                    n_trap_unknown;  // TRAP records with nh = 7 decoded
  bit [PRIV_W-1:0]       priv;
  local bit              known;
  local bit [PC_W-1:0]   next_pc;
  local bit              state_ok;
  local bit              d_valid[64];
  local bit [PC_W-1:0]   d_br[64];
  local bit [PC_W-1:0]   d_tg[64];
  local int unsigned     d_widx;
  local bit [PC_W-1:0]   ref_pc;
  local bit              new_seg;
  local bit              after_ovf;
  local bit              ends_in_ovf;  // no SYNC since the last OVERFLOW: the tail was dropped
  localparam longint MAX_STEPS = 64'd1 << 22;

  function new(int unsigned de);
    dict_entries = de;
    err = "";
    n_err = 0;
    known = 0;
    state_ok = 0;
    new_seg = 1;
    after_ovf = 0;
    clear();
  endfunction

  local function void clear();
    for (int i = 0; i < 64; i++) d_valid[i] = 0;
    d_widx = 0;
  endfunction

  local function void fail(string s);
    if (n_err == 0) err = s;
    n_err++;
  endfunction

  local function void emit_one(bit [PC_W-1:0] pc);
    if (new_seg) begin
      seg_start.push_back(pcs.size());
      seg_free.push_back(after_ovf);
      new_seg = 0;
    end
    pcs.push_back(pc);
  endfunction

  // Emit next_pc up to b (inclusive when incl), stepping 4 bytes.
  local function void emit_to(bit [PC_W-1:0] b, bit incl);
    longint n;
    if (!known) return;
    if (b < next_pc) begin
      fail($sformatf("address %h behind next_pc %h", b, next_pc));
      return;
    end
    n = (b - next_pc) >> 2;
    if (incl) n++;
    if (n > MAX_STEPS) begin
      fail($sformatf("address %h too far past next_pc %h", b, next_pc));
      return;
    end
    for (longint i = 0; i < n; i++) emit_one(next_pc + 64'(4 * i));
  endfunction

  local function bit [PC_W-1:0] unslice(bit [7:0] p[MSG_BYTES], int at, int n);
    bit [PC_W-1:0] a;
    a = ref_pc;
    for (int i = 0; i < 2 * n; i++) a[8*i+:8] = p[at+i];
    ref_pc = a;
    return a;
  endfunction

  local function void do_disc(bit [PC_W-1:0] b, bit [PC_W-1:0] t);
    emit_to(b, 1'b1);
    next_pc = t;
    known = 1;
  endfunction

  function void put(mdl_msg_t m);
    bit [PC_W-1:0] pc;
    bit [5:0] hh[$];  // repeat history: HIT indices of this message, most recent last
    case (m.mtype)
      PKT_OVERFLOW: begin
        known = 0;
        state_ok = 0;
        new_seg = 1;
        after_ovf = 1;
        ends_in_ovf = 1;
      end
      PKT_SYNC: begin
        for (int i = 0; i < 8; i++) pc[8*i+:8] = m.payload[1+i];
        priv = m.payload[0][1:0];
        if (m.payload[0][2]) begin
          emit_to(pc, 1'b1);
          known = 0;
        end else begin
          emit_to(pc, 1'b0);
          next_pc = pc;
          known = 1;
        end
        clear();
        ref_pc = pc;
        state_ok = 1;
        ends_in_ovf = 0;
      end
      PKT_INST: begin
        int at;
        at = 0;
        hh.delete();
        if (!state_ok) begin
          n_ignored++;
          return;
        end
        while (at < int'(m.nbytes)) begin
          bit [7:0] b0;
          int len;
          b0 = m.payload[at];
          len = ite_model::rec_len(b0, (at + 2 < MSG_BYTES) ? m.payload[at+2] : 8'h00);
          if (len == 0 || at + len > int'(m.nbytes)) begin
            fail($sformatf("bad record %02h at byte %0d", b0, at));
            return;
          end
          if (ite_model::rep_period(b0) > 0) begin
            int per;
            int cnt;
            per = ite_model::rep_period(b0);
            cnt = ite_model::rep_count(b0, (at + 1 < MSG_BYTES) ? m.payload[at+1] : 8'h00);
            if (hh.size() < per) begin
              fail($sformatf("repeat record %02h of period %0d after %0d HITs", b0, per, hh.size()
                   ));
              return;
            end
            for (int k = 0; k < cnt; k++) begin
              int i;
              i = int'(hh[hh.size()-per]);
              do_disc(d_br[i], d_tg[i]);
              hh.push_back(6'(i));
              if (hh.size() > 4) void'(hh.pop_front());
            end
            at += len;
            continue;
          end
          case (mdl_rec_kind(
            b0
          ))
            RK_HIT: begin
              int i;
              i = int'(b0[5:0]);
              if (i >= int'(dict_entries) || !d_valid[i]) begin
                fail($sformatf("HIT on invalid entry %0d", i));
                return;
              end
              do_disc(d_br[i], d_tg[i]);
              hh.push_back(b0[5:0]);
              if (hh.size() > 4) void'(hh.pop_front());
            end
            RK_MISS: begin
              bit [PC_W-1:0] b;
              bit [PC_W-1:0] t;
              b = unslice(m.payload, at + 1, int'(b0[5:3]));
              t = unslice(m.payload, at + 1 + 2 * int'(b0[5:3]), int'(b0[2:0]));
              d_valid[d_widx] = 1;
              d_br[d_widx] = b;
              d_tg[d_widx] = t;
              d_widx = (d_widx + 1) % dict_entries;
              do_disc(b, t);
              hh.delete();
            end
            RK_TRAP: begin
              bit [PC_W-1:0] e;
              bit [PC_W-1:0] h;
              int ne;
              int nh;
              ne = int'(b0[2:0]);
              nh = int'(m.payload[at+2][2:0]);
              e = unslice(m.payload, at + 3, ne);
              emit_to(e, 1'b0);
              if (nh == 7) begin
                // handler unknown (trap pending at a SYNC_END): R stays at the epc
                known = 0;
                n_trap_unknown++;
              end else begin
                h = unslice(m.payload, at + 3 + 2 * ne, nh);
                next_pc = h;
                known = 1;
              end
              hh.delete();
            end
            RK_PRIV: begin
              priv = b0[1:0];
              hh.delete();
            end
            // TRACE_OFF: nothing changes; the SYNC_END that follows ends the traced part
            RK_OFF: hh.delete();
            default: begin
              fail($sformatf("reserved record code %02h", b0));
              return;
            end
          endcase
          at += len;
        end
      end
      default: fail($sformatf("packet type %0h in an instruction stream", m.mtype));
    endcase
  endfunction

  function string compare(longint unsigned drv[$], bit exact_end);
    int pos;
    if (n_err > 0) return {"decoder error: ", err};
    // a stream that ends inside an overflow (no SYNC after its OVERFLOW) lost its tail
    if (ends_in_ovf) exact_end = 0;
    pos = 0;
    for (int s = 0; s < seg_start.size(); s++) begin
      int a;
      int e;
      int len;
      int j;
      bit found;
      a = seg_start[s];
      e = (s + 1 < seg_start.size()) ? seg_start[s+1] : pcs.size();
      len = e - a;
      found = 0;
      if (s == 0 && !seg_free[0]) begin
        for (int i = 0; i < len; i++) begin
          if (i >= drv.size() || drv[i] != pcs[a+i])
            return $sformatf(
              "segment 0: rebuilt pc #%0d = %h, driven %s",
              i,
              pcs[a+i],
              (i < drv.size()) ? $sformatf(
                "%h", drv[i]
              ) : "nothing"
            );
        end
        j = 0;
        found = 1;
      end else begin
        // the first run at or after pos; the last segment of an exact comparison must end
        // at the end of drv (a loop can repeat the same run earlier)
        for (
          j = (exact_end && s + 1 == seg_start.size()) ? drv.size() - len : pos;
          j >= pos && j + len <= drv.size();
          j++
        ) begin
          bit ok;
          ok = 1;
          for (int i = 0; i < len && ok; i++) if (drv[j+i] != pcs[a+i]) ok = 0;
          if (ok) begin
            found = 1;
            break;
          end
        end
        if (!found)
          return {
            $sformatf("segment %0d (%0d pcs from %h) ", s, len, pcs[a]),
            $sformatf("is not a run of the driven pcs after #%0d", pos)
          };
      end
      pos = j + len;
    end
    if (exact_end && pos != drv.size())
      return $sformatf("rebuilt sequence ends at driven pc #%0d of %0d", pos, drv.size());
    return "";
  endfunction
endclass
