// repl_filter_model: reference of one replicator output's source filter, written from
// doc/tport.rst (Replicator: Parser, Filter, What an output sees). Input: the funnel's words
// (an unfiltered copy, for instance the on-chip sink's with REPL_FILTER_SRAM at 0x1FF) and
// the output's 9-bit filter; output: the words that output must receive.
// Parser, from a chunk boundary: 0x00 a pad and 0xFF a sync-frame byte (each closes the
// chunk), 0xF0..0xFE an ID byte (opens the chunk of source = low nibble; the decision is the
// filter bit, or for a source above 8 whether the filter is all ones), any other value a
// packet header followed by its length byte L and tsn + L bytes (tsn = header[2:0]), after
// which the next byte is again at a boundary. Bytes of a packet with no chunk open pass.
// A byte the output drops (ID byte or packet byte of a dropped chunk) is replaced with 0x00;
// a word with at least one replaced byte whose every byte is replaced or a pad is not written.
class repl_filter_model;
  // Parser state, kept across calls (the replicator parses from reset)
  bit          in_chunk;   // a chunk is open
  bit          keep;       // decision of the open chunk
  int unsigned left;       // packet bytes still to come (0: at a boundary)
  bit          want_len;   // the next byte is a length byte
  int unsigned tsn;        // tsn of the packet whose length byte is awaited
  int unsigned n_omitted;  // words not written
  int unsigned n_replaced; // bytes replaced

  function void reset();
    in_chunk = 0;
    keep = 1;
    left = 0;
    want_len = 0;
    n_omitted = 0;
    n_replaced = 0;
  endfunction

  function new();
    reset();
  endfunction

  // Filters the words of src (nb bytes each, byte 0 first) into dst.
  function void filter(const ref byte unsigned src[$], input int unsigned nb,
                       input logic [8:0] filt, ref byte unsigned dst[$]);
    dst.delete();
    for (int unsigned p = 0; p + nb <= src.size(); p += nb) begin
      byte unsigned wd[$];
      bit any_rep;
      bit all_rep_pad;
      any_rep = 0;
      all_rep_pad = 1;
      wd.delete();
      for (int unsigned b = 0; b < nb; b++) begin
        byte unsigned v;
        bit pass;
        bit pad;
        v = src[p+b];
        pass = 1;
        pad = 0;
        if (want_len) begin
          want_len = 0;
          left = tsn + v;
          pass = !in_chunk || keep;
        end else if (left != 0) begin
          left--;
          pass = !in_chunk || keep;
        end else if (v == 8'h00) begin
          pad = 1;
          in_chunk = 0;
        end else if (v == 8'hFF) begin
          in_chunk = 0;
        end else if (v >= 8'hF0) begin
          in_chunk = 1;
          keep = (v[3:0] <= 8) ? filt[v[3:0]] : (filt == 9'h1FF);
          pass = keep;
        end else begin
          want_len = 1;
          tsn = v[2:0];
          pass = !in_chunk || keep;
        end
        if (!pass) begin
          any_rep = 1;
          n_replaced++;
          wd.push_back(8'h00);
        end else begin
          if (!pad) all_rep_pad = 0;
          wd.push_back(v);
        end
      end
      if (any_rep && all_rep_pad) begin
        n_omitted++;
        continue;
      end
      foreach (wd[i]) dst.push_back(wd[i]);
    end
  endfunction
endclass
