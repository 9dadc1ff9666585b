// One section of a U-plane message
class tba_fh_section;
  bit [11:0] id;
  bit        rb;
  bit        sym_inc;
  int        start;       // startPrbu
  int        num_field;   // numPrbu as sent, 0 for every PRB to the carrier's last
  int        count;       // PRBs encoded
  bit        has_hdr;     // udCompHdr present
  bit [3:0]  width;
  bit [3:0]  meth;
  bit        bfp;         // how the PRBs are encoded
  int        raw[$][24];  // values of the grid, s2.13
  int        exps[$];     // udCompParam exponent per PRB (BFP)
  int        mant[$][24]; // mantissas (BFP) or 16-bit values
  int        dec[$][24];  // values the store takes
  int        exp_force = -1;  // exponent sent in the first PRB instead of the chosen one

  function int prb_bytes();
    return bfp ? tba_fh_pkg::PRB_BYTES_BFP : tba_fh_pkg::PRB_BYTES_16;
  endfunction

  function int n_bytes();
    return 4 + (has_hdr ? 2 : 0) + count * prb_bytes();
  endfunction

  // Smallest exponent whose rounded mantissas fit 9 bits, as a unit would choose it
  static function void bfp_encode(input int v[24], output int e, output int m[24], output int d[24]);
    bit fits = 0;
    for (e = 0; e < 8 && !fits; e++) begin
      fits = 1;
      foreach (v[i]) begin
        int r = (e == 0) ? v[i] : ((v[i] + (1 << (e - 1))) >>> e);
        if (r < -256 || r > 255) fits = 0;
      end
      if (fits) break;
    end
    if (!fits) e = 7;
    foreach (v[i]) begin
      int r = (e == 0) ? v[i] : ((v[i] + (1 << (e - 1))) >>> e);
      if (r < -256) r = -256;
      if (r > 255) r = 255;
      m[i] = r;
      d[i] = r <<< e;
    end
  endfunction

  function tba_fh_section clone();
    tba_fh_section c = new();
    c.id = id;
    c.rb = rb;
    c.sym_inc = sym_inc;
    c.start = start;
    c.num_field = num_field;
    c.count = count;
    c.has_hdr = has_hdr;
    c.width = width;
    c.meth = meth;
    c.bfp = bfp;
    c.raw = raw;
    c.exp_force = exp_force;
    c.encode();
    return c;
  endfunction

  // Encodes raw into exps, mant and dec
  function void encode();
    exps.delete();
    mant.delete();
    dec.delete();
    foreach (raw[k]) begin
      int e;
      int m[24];
      int d[24];
      if (bfp) bfp_encode(raw[k], e, m, d);
      else begin
        e = 0;
        m = raw[k];
        d = raw[k];
      end
      exps.push_back(e);
      mant.push_back(m);
      dec.push_back(d);
    end
  endfunction

  function void put(ref byte unsigned b[$]);
    b.push_back({id[11:4]});
    b.push_back({id[3:0], rb, sym_inc, 2'(start >> 8)});
    b.push_back(8'(start));
    b.push_back(8'(num_field));
    if (has_hdr) begin
      b.push_back({width, meth});
      b.push_back(8'd0);
    end
    for (int k = 0; k < count; k++) begin
      if (bfp) begin
        bit [215:0] bits;
        int e = (k == 0 && exp_force >= 0) ? exp_force : exps[k];
        b.push_back({4'($urandom), 4'(e)});
        for (int i = 0; i < 24; i++) bits[215-9*i-:9] = 9'(mant[k][i]);
        for (int j = 0; j < 27; j++) b.push_back(bits[215-8*j-:8]);
      end else
        for (int i = 0; i < 24; i++) begin
          bit [15:0] w = 16'(mant[k][i]);
          b.push_back(w[15:8]);
          b.push_back(w[7:0]);
        end
    end
  endfunction
endclass

// Timing the test asks of a frame, which the model confirms from the cycles it was sent in
typedef enum int {
  WHEN_WINDOW,   // every beat inside the reception window
  WHEN_EARLY,    // before its symbol's record, or before the previous empty symbol's seal
  WHEN_LATE,     // first beat after its symbol's seal
  WHEN_SEAL_CUT, // header on time, last beat after the seal
  WHEN_ANY       // outcome decided before the timing step
} tba_fh_when_e;

// One Ethernet frame carrying one eAxC and one symbol
class tba_fh_frame;
  // ETHERNET
  bit [47:0] dmac;
  bit [47:0] smac = 48'h02_00_5E_10_00_01;
  bit        vlan_tagged;
  bit [15:0] tci;
  bit        second_tag;   // a second 802.1Q tag after the first
  bit [15:0] ethertype = tba_fh_pkg::ETH_TYPE_ECPRI;
  // ECPRI
  bit [3:0]  revision = 4'd1;
  bit [2:0]  ecpri_rsvd;
  bit        c_bit;
  bit [7:0]  msg_type = 8'd0;
  int        p_adjust;     // added to the true payload size in the P field
  bit [15:0] pc_id;
  bit [7:0]  seq;
  bit        seq_auto = 1; // the driver numbers it at its first beat, as a unit numbers what it sends
  int        seq_skip;     // numbers the unit skips before this frame
  bit        e_bit = 1;
  bit [6:0]  subseq;
  // O-RAN APPLICATION HEADER
  bit        dir = 1;
  bit [2:0]  pver = 3'd1;
  bit [3:0]  filter;
  bit [7:0]  frame_id;
  bit [3:0]  sf;
  bit [5:0]  slot;
  bit [5:0]  sym;
  tba_fh_section sections[$];
  int        tail_bytes;   // bytes after the last section, inside the payload
  int        tail_fill = -1;  // their value, random when negative
  int        cut_to = -1;  // frame length forced below the message, no padding
  int        pad_extra;    // padding past the message besides the Ethernet minimum
  bit        mac_pad = 1;  // pad to 60 bytes as a MAC does
  // PORT
  bit        tuser;
  int        keep_fault;   // 1 a short middle beat, 2 a last TKEEP that is not a run
  int        gaps_pct;     // chance of an idle cycle before each beat after the first

  // STIMULUS AND RESULT
  int        stream = -1;  // stream the unit meant, -1 for none
  tba_sym    target;       // the symbol the unit meant
  tba_fh_when_e when = WHEN_WINDOW;
  longint    not_before;   // earliest core cycle of the first beat
  int        index;
  byte unsigned bytes[$];
  longint    first_cycle = -1;
  longint    last_cycle = -1;
  longint    fh_first = -1;  // stream clock cycle of the first beat
  longint    fh_last = -1;   // and of the last
  int        n_sent_bytes;   // length on the port, kept after the bytes are dropped
  bit        sent;
  bit        cut_reset;    // the stream reset came in the middle of it
  bit        cut_core;     // a core reset came in the middle of it
  bit        overflow;     // the test expects the FIFO to overflow in it
  int        fh_since_reset = -1;    // stream cycles from the later reset's end to the first beat, -1 in reset
  longint    core_since_reset = -1;  // the same in core cycles
  tba_fh_cfg cfg;          // settings at its first beat
  bit        disabled_mid; // ENABLE cleared or a relock between its first and last beat
  int        outcome = -1; // counter index the model gives it, -1 for none
  int        verdict = -1; // answer to its tag (FH_FORMAT to FH_ON_TIME), -1 if not reached
  bit        seal_cut;     // on time at its header, its last beat after the seal
  bit        seq_gap;      // counted in FH_SEQUENCE
  int        n_dup;        // PRBs counted in FH_DUPLICATE
  int        clock_khz;    // stream clock at its first beat
  string     why;

  function int e_off();
    return vlan_tagged ? 18 + (second_tag ? 4 : 0) : 14;
  endfunction

  function int payload_bytes();
    int n = 8 + tail_bytes;
    foreach (sections[i]) n += sections[i].n_bytes();
    return n;
  endfunction

  function int p_field();
    return payload_bytes() + p_adjust;
  endfunction

  function void build();
    int p = p_field();
    bytes.delete();
    for (int i = 5; i >= 0; i--) bytes.push_back(dmac[8*i+:8]);
    for (int i = 5; i >= 0; i--) bytes.push_back(smac[8*i+:8]);
    if (vlan_tagged) begin
      bytes.push_back(8'h81);
      bytes.push_back(8'h00);
      bytes.push_back(tci[15:8]);
      bytes.push_back(tci[7:0]);
      if (second_tag) begin
        bytes.push_back(8'h81);
        bytes.push_back(8'h00);
        bytes.push_back(tci[15:8]);
        bytes.push_back(tci[7:0]);
      end
    end
    bytes.push_back(ethertype[15:8]);
    bytes.push_back(ethertype[7:0]);
    bytes.push_back({revision, ecpri_rsvd, c_bit});
    bytes.push_back(msg_type);
    bytes.push_back(8'(p >> 8));
    bytes.push_back(8'(p));
    bytes.push_back(pc_id[15:8]);
    bytes.push_back(pc_id[7:0]);
    bytes.push_back(seq);
    bytes.push_back({e_bit, subseq});
    bytes.push_back({dir, pver, filter});
    bytes.push_back(frame_id);
    bytes.push_back({sf, slot[5:2]});
    bytes.push_back({slot[1:0], sym});
    foreach (sections[i]) sections[i].put(bytes);
    repeat (tail_bytes) bytes.push_back(tail_fill < 0 ? 8'($urandom) : 8'(tail_fill));
    if (cut_to >= 0) begin
      while (bytes.size() > cut_to) void'(bytes.pop_back());
      return;
    end
    if (mac_pad) while (bytes.size() < tba_fh_pkg::MIN_FRAME_BYTES) bytes.push_back(8'd0);
    repeat (pad_extra) bytes.push_back(8'd0);
  endfunction

  function int length();
    return bytes.size();
  endfunction

  function string describe();
    return $sformatf("frame %0d stream %0d pc_id %h seq %0d tag %0d/%0d/%0d, %0d bytes, %0d sections, when %s, sent %0d to %0d",
                     index, stream, pc_id, seq, frame_id, sf, sym, bytes.size(), sections.size(), when.name(),
                     first_cycle, last_cycle);
  endfunction
endclass
