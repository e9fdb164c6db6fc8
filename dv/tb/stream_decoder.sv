// stream_decoder: reads the on-chip sink through APB as software would and parses the funnel
// stream of doc/stream.rst ("Funnel stream", "Packets").
// Readout: SINK_STATUS (wrapped flag), SINK_WPTR and SINK_FILL, then SINK_RPTR and
// SINK_RDATA from the oldest valid word, SINK_WPTR - SINK_FILL (doc/sink_sram.rst, Capture),
// SINK_FILL words, one 32-bit read per word with FUNNEL_W 32, two (bits [31:0] then [63:32])
// with FUNNEL_W 64. The three registers must agree with the capture's start pointer. Or,
// for a trace larger than the buffer, read while it is captured (drain_start, drain): each
// drain reads the words from the last read position up to SINK_WPTR and appends them, so raw
// holds the whole stream from the capture start. The caller drains before the writes can
// overtake the reads; if they did, the data would be corrupt and the decode or the pc
// comparison would fail. Or take the bytes from the memory sink's ring (take_bytes).
// Decoding from anywhere: the first word-aligned run of eight 0xFF bytes that parses without
// error up to the next sync frame (or the end) is taken as the first sync frame; bytes before
// it are skipped. Chunks are split by source ID, packets by their length byte, timestamps are
// rebuilt per source from tsn; packets before a source's first PKT_SYNC are kept with
// valid_ts clear. Every rule violation is returned as an error string ("" when clean).
// Byte attribution (for bits per instruction): a chunk's ID byte and packet bytes belong to
// its source; padding belongs to the source of the chunk before it; sync frames are shared
// in proportion to each source's chunk bytes (see share_of()).
class stream_decoder;
  localparam int unsigned NSRC = 9;
  localparam logic [16:0] A_SINK_STATUS = 17'h03004;
  localparam logic [16:0] A_SINK_WPTR = 17'h03008;
  localparam logic [16:0] A_SINK_RPTR = 17'h03014;
  localparam logic [16:0] A_SINK_RDATA = 17'h03018;
  localparam logic [16:0] A_SINK_FILL = 17'h03020;
  localparam logic [16:0] A_SINK_DEPTH = 17'h03028;

  apb_bfm      apb;
  int unsigned funnel_w;     // FUNNEL_W of the configuration
  int unsigned depth;        // sink depth in words
  int unsigned num_cores;
  int unsigned num_taps;

  // Readout result
  byte unsigned raw[$];      // sink bytes, oldest first
  bit           wrapped;     // SINK_STATUS[1] at readout (0 for a drained capture)
  int unsigned  wptr;        // SINK_WPTR at readout
  int unsigned  start_ptr;   // write pointer the capture started at (set by the caller)
  int unsigned  rptr;        // drained capture: next word to read
  int unsigned  n_drains;    // drained capture: reads of new words during the capture
  bit           given;       // raw was given by take_bytes, not read from the on-chip sink
  bit           pad_after_sync;  // a filtered replicator output: pads may follow a sync
                                 // frame (doc/tport.rst, Replicator, What an output sees)

  // Decode result
  dts_pkt       pkts[NSRC][$];      // packets per source, in stream order
  int unsigned  chunk_src[$];       // source of each chunk, in stream order
  int unsigned  chunk_npkts[$];     // packets of each complete chunk
  int unsigned  chunk_len[$];       // bytes of each complete chunk, its ID byte included
  int unsigned  chunk_bytes[NSRC];  // ID bytes and packet bytes per source
  int unsigned  pad_bytes[NSRC];    // padding attributed to the preceding chunk's source
  int unsigned  pad_unattr;         // padding with no chunk before it
  int unsigned  sync_frames;        // alignment sync frames parsed
  int unsigned  skipped_bytes;      // bytes before the first confirmed sync frame
  int unsigned  first_frame;        // offset of the first confirmed sync frame
  int unsigned  rejected_cands;     // candidates that failed confirmation
  string        first_reject;       // why the first candidate failed
  bit           truncated;          // the data ended inside a packet or a sync frame

  function new(apb_bfm apb, int unsigned funnel_w, int unsigned depth, int unsigned num_cores,
               int unsigned num_taps);
    this.apb       = apb;
    this.funnel_w  = funnel_w;
    this.depth     = depth;
    this.num_cores = num_cores;
    this.num_taps  = num_taps;
  endfunction

  // ---------------------------------------------------------------------------------------
  // APB readout
  // ---------------------------------------------------------------------------------------
  protected task rd(input logic [16:0] addr, output logic [31:0] data);
    bit err;
    apb.read(addr, data, err);
    if (err) begin
      $display("TEST FAILED: stream_decoder: PSLVERR reading %05h", addr);
      $fatal(1);
    end
  endtask

  protected task wr(input logic [16:0] addr, input logic [31:0] data);
    bit err;
    apb.write(addr, data, 4'hF, err);
    if (err) begin
      $display("TEST FAILED: stream_decoder: PSLVERR writing %05h", addr);
      $fatal(1);
    end
  endtask

  // Reads count words starting at word start (wrapping at depth) and appends their bytes.
  task read_words(input int unsigned start, input int unsigned count, ref byte unsigned dst[$]);
    logic [31:0] d;
    wr(A_SINK_RPTR, start);
    for (int unsigned i = 0; i < count; i++) begin
      for (int unsigned h = 0; h < funnel_w / 32; h++) begin
        rd(A_SINK_RDATA, d);
        for (int k = 0; k < 4; k++) dst.push_back(d[8*k+:8]);
      end
    end
  endtask

  // Reads the whole valid content, oldest word first, into raw.
  task read_sink();
    logic [31:0] st;
    logic [31:0] wp;
    logic [31:0] dp;
    logic [31:0] fl;
    int unsigned oldest;
    rd(A_SINK_DEPTH, dp);
    if (dp != depth) begin
      $display("TEST FAILED: stream_decoder: SINK_DEPTH %0d, expected %0d", dp, depth);
      $fatal(1);
    end
    rd(A_SINK_STATUS, st);
    rd(A_SINK_WPTR, wp);
    wrapped = st[1];
    wptr    = wp;
    if (wptr >= depth) begin
      $display("TEST FAILED: stream_decoder: SINK_WPTR %0d beyond depth %0d", wptr, depth);
      $fatal(1);
    end
    rd(A_SINK_FILL, fl);
    // Below DEPTH the fill counts every word since the start; the wrapped flag is set by the
    // store of word DEPTH - 1.
    if (fl > depth || (fl < depth && wptr != (start_ptr + fl) % depth) ||
        (wrapped != (start_ptr + fl >= depth))) begin
      $display("TEST FAILED: stream_decoder: SINK_FILL %0d, SINK_WPTR %0d, wrapped %0d, %s %0d",
               fl, wptr, wrapped, "capture started at", start_ptr);
      $fatal(1);
    end
    raw.delete();
    oldest = (wptr + depth - fl) % depth;
    if (fl != 0) read_words(oldest, fl, raw);
  endtask

  // Takes the stream from elsewhere (the memory sink's ring, read from the slave memory as
  // software would read system memory), oldest byte first, instead of the APB readout: the
  // next check_capture of the environment decodes these bytes.
  function void take_bytes(const ref byte unsigned b[$], input bit wrapped_i);
    raw      = b;
    wrapped  = wrapped_i;
    wptr     = 0;
    n_drains = 0;
    given    = 1;
  endfunction

  // Starts a drained capture at the current write pointer.
  task drain_start();
    logic [31:0] wp;
    rd(A_SINK_WPTR, wp);
    rptr     = wp;
    wptr     = wp;
    wrapped  = 0;
    n_drains = 0;
    raw.delete();
  endtask

  // Appends the words written since the last drain, when there are at least min_words.
  task drain(int unsigned min_words = 0);
    logic [31:0] wp;
    int unsigned n;
    rd(A_SINK_WPTR, wp);
    if (wp >= depth) begin
      $display("TEST FAILED: stream_decoder: SINK_WPTR %0d beyond depth %0d", wp, depth);
      $fatal(1);
    end
    n = (wp >= rptr) ? wp - rptr : wp + depth - rptr;
    if (n == 0 || n < min_words) return;
    read_words(rptr, n, raw);
    rptr = wp;
    wptr = wp;
    if (min_words != 0) n_drains++;
  endtask

  // ---------------------------------------------------------------------------------------
  // Stream parsing
  // ---------------------------------------------------------------------------------------
  function bit src_present(int unsigned s);
    if (s < num_cores) return 1;
    if (s >= 4 && s < 4 + num_taps) return 1;
    return (s == 8);
  endfunction

  protected function bit is_frame(const ref byte unsigned b[$], input int unsigned p);
    if (p + 8 > b.size()) return 0;
    for (int unsigned k = 0; k < 8; k++) if (b[p+k] != 8'hFF) return 0;
    return 1;
  endfunction

  // Parses b from position start, which is just after a sync frame. With commit clear it
  // stops at the next sync frame and records nothing (candidate confirmation). Returns ""
  // or the first violation.
  protected function string parse(const ref byte unsigned b[$], input int unsigned start,
                                  input bit commit, input bit allow_trunc);
    int unsigned p;
    int unsigned n;
    int          last_src;
    bit          expect_id;
    logic [47:0] prev_ts[NSRC];
    logic [47:0] mono_ts[NSRC];
    bit          seen_sync[NSRC];
    p         = start;
    n         = b.size();
    last_src  = -1;
    expect_id = 1;
    for (int s = 0; s < NSRC; s++) begin
      prev_ts[s]   = '0;
      mono_ts[s]   = '0;
      seen_sync[s] = 0;
    end
    while (p < n) begin
      byte unsigned c;
      c = b[p];
      if (c == 8'hFF) begin
        if ((p % (funnel_w / 8)) != 0)
          return $sformatf("0xFF at chunk boundary, offset %0d, not word aligned", p);
        if (p + 8 > n) begin
          if (allow_trunc) begin
            if (commit) truncated = 1;
            return "";
          end
          return $sformatf("sync frame cut by the end of data at offset %0d", p);
        end
        if (!is_frame(b, p)) return $sformatf("incomplete sync frame at offset %0d", p);
        if (!commit) return "";
        sync_frames++;
        p += 8;
        expect_id = 1;
      end else if (c == 8'h00) begin
        if (expect_id && !pad_after_sync)
          return $sformatf("padding right after a sync frame at offset %0d", p);
        if (commit) begin
          if (last_src >= 0) pad_bytes[last_src]++;
          else pad_unattr++;
        end
        p++;
      end else if (c >= 8'hF0 && c <= 8'hF8) begin
        int unsigned s;
        int unsigned npk;
        int unsigned at;
        s = c - 8'hF0;
        at = p;
        if (!src_present(s))
          return $sformatf("source ID %02h of an absent source at offset %0d", c, p);
        expect_id = 0;
        last_src  = s;
        if (commit) begin
          chunk_src.push_back(s);
          chunk_bytes[s]++;
        end
        p++;
        npk = 0;
        // One or more whole packets; a header byte is 0x10..0xEF.
        while (p < n && b[p] >= 8'h10 && b[p] <= 8'hEF) begin
          int unsigned ty;
          int unsigned tsn;
          int unsigned len;
          int unsigned tot;
          logic [47:0] field;
          logic [47:0] ts;
          ty  = b[p] >> 4;
          tsn = b[p] & 7;
          if ((b[p] & 8) != 0) return $sformatf("header bit 3 set at offset %0d", p);
          // Types 1 to 10 (doc/stream.rst, Packet types; 0xA is PKT_PROHIBITED, any source).
          if (ty < 1 || ty > 10) return $sformatf("packet type %0h at offset %0d", ty, p);
          if (tsn > 6) return $sformatf("tsn %0d at offset %0d", tsn, p);
          if (p + 2 > n) begin
            if (allow_trunc) begin
              if (commit) truncated = 1;
              return "";
            end
            return $sformatf("packet header cut by the end of data at offset %0d", p);
          end
          len = b[p+1];
          if (len > 32) return $sformatf("payload length %0d at offset %0d", len, p);
          tot = 2 + tsn + len;
          if (p + tot > n) begin
            if (allow_trunc) begin
              if (commit) truncated = 1;
              return "";
            end
            return $sformatf("packet cut by the end of data at offset %0d", p);
          end
          if (ty == 1 && tsn != 6) return $sformatf("PKT_SYNC with tsn %0d at offset %0d", tsn, p);
          field = '0;
          for (int unsigned k = 0; k < tsn; k++) field[8*k+:8] = b[p+2+k];
          ts = prev_ts[s];
          for (int unsigned k = 0; k < tsn; k++) ts[8*k+:8] = field[8*k+:8];
          if (commit) begin
            dts_pkt pk;
            pk          = new();
            pk.src      = s;
            pk.ptype    = ty;
            pk.tsn      = tsn;
            pk.len      = len;
            pk.offset   = p;
            pk.nbytes   = tot;
            pk.valid_ts = seen_sync[s] || (ty == 1);
            pk.ts       = ts;
            for (int unsigned k = 0; k < len; k++) pk.payload.push_back(b[p+2+tsn+k]);
            pkts[s].push_back(pk);
            chunk_bytes[s] += tot;
          end
          if (seen_sync[s] || ty == 1) begin
            // tsn is the position of the highest differing byte plus one.
            if (seen_sync[s] && tsn >= 1 && tsn <= 5 &&
                ts[8*(tsn-1) +: 8] == prev_ts[s][8*(tsn-1) +: 8])
              return $sformatf(
                "src %0d tsn %0d but timestamp byte %0d unchanged, offset %0d", s, tsn, tsn - 1, p
              );
            // Timestamps of a source never decrease, OVERFLOW packets included (doc/stream.rst,
            // Timestamps: an OVERFLOW message takes the retirement cycle of the slots its
            // entry is written ahead of).
            if (seen_sync[s] && ts < mono_ts[s])
              return $sformatf(
                "src %0d timestamp %012h after %012h, offset %0d", s, ts, mono_ts[s], p
              );
            mono_ts[s] = ts;
            seen_sync[s] = 1;
          end
          prev_ts[s] = ts;
          p += tot;
          npk++;
        end
        if (npk == 0 && p < n)
          return $sformatf("chunk of source %0d without a packet at offset %0d", s, p - 1);
        if (commit) begin
          chunk_npkts.push_back(npk);
          chunk_len.push_back(p - at);
        end
      end else begin
        return $sformatf("byte %02h at a chunk boundary, offset %0d", c, p);
      end
    end
    return "";
  endfunction

  // Decodes b (oldest byte first). Returns "" or the first violation.
  function string decode(const ref byte unsigned b[$], input bit allow_trunc = 0);
    int unsigned wb;
    wb = funnel_w / 8;
    foreach (pkts[s]) pkts[s].delete();
    chunk_src.delete();
    chunk_npkts.delete();
    chunk_len.delete();
    for (int s = 0; s < NSRC; s++) begin
      chunk_bytes[s] = 0;
      pad_bytes[s]   = 0;
    end
    pad_unattr     = 0;
    sync_frames    = 0;
    skipped_bytes  = 0;
    rejected_cands = 0;
    truncated      = 0;
    if (b.size() % wb != 0) return $sformatf("%0d bytes is not whole words", b.size());
    for (int unsigned p = 0; p + 8 <= b.size(); p += wb) begin
      if (is_frame(b, p)) begin
        string e;
        e = parse(b, p + 8, 0, 1);
        if (e == "") begin
          first_frame   = p;
          skipped_bytes = p;
          sync_frames   = 1;
          return parse(b, p + 8, 1, allow_trunc);
        end
        if (rejected_cands == 0) first_reject = $sformatf("candidate at %0d: %s", p, e);
        rejected_cands++;
      end
    end
    if (rejected_cands != 0)
      return $sformatf(
        "no sync frame confirmed (%0d candidates; %s)", rejected_cands, first_reject
      );
    return "no sync frame in the data";
  endfunction

  // Bytes the sink stored for source s under the attribution rule above.
  function real share_of(int unsigned s);
    int unsigned total;
    total = 0;
    for (int i = 0; i < NSRC; i++) total += chunk_bytes[i];
    if (total == 0) return 0.0;
    return real'(chunk_bytes[s]) + real'(pad_bytes[s]) +
           (real'(sync_frames * 8) + real'(pad_unattr)) * real'(chunk_bytes[s]) / real'(total);
  endfunction
endclass
