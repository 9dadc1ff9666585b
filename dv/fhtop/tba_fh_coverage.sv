class tba_fh_coverage;
  localparam int UNCOMPRESSED = 16;  // compression value of a 16-bit section
  localparam int NOT_COUNTED = -2;   // frame the model drops before FH_RECEIVED
  localparam int INTAKE_OFF = -1;    // frame of step 3, counted in FH_RECEIVED alone
  localparam int CNT_ON_TIME = int'(tba_fh_pkg::FH_CNT_ON_TIME);
  localparam int CNT_EARLY = int'(tba_fh_pkg::FH_CNT_EARLY);
  localparam int CNT_LATE = int'(tba_fh_pkg::FH_CNT_LATE);
  localparam int CNT_NOT_TX = int'(tba_fh_pkg::FH_CNT_NOT_TX);
  localparam int CNT_CORRUPT = int'(tba_fh_pkg::FH_CNT_CORRUPT);
  localparam int CNT_FILTERED = int'(tba_fh_pkg::FH_CNT_FILTERED);
  localparam int CNT_UNKNOWN = int'(tba_fh_pkg::FH_CNT_UNKNOWN);
  localparam int CNT_UNSUPPORTED = int'(tba_fh_pkg::FH_CNT_UNSUPPORTED);
  localparam int CNT_FORMAT = int'(tba_fh_pkg::FH_CNT_FORMAT);
  localparam int CNT_OVERFLOW = int'(tba_fh_pkg::FH_CNT_OVERFLOW);

  // FRAME OUTCOME
  // Sampled when the model has judged a frame. The verdict is the answer to
  // its tag, -1 for a frame that stopped before it.
  covergroup cg_fh_frame with function sample(int outcome, int verdict, bit seal_cut, bit seq_gap, int n_dup);
    outcome: coverpoint outcome {
      bins on_time = {CNT_ON_TIME};
      bins early = {CNT_EARLY};
      bins late = {CNT_LATE};
      bins not_tx = {CNT_NOT_TX};
      bins corrupt = {CNT_CORRUPT};
      bins filtered = {CNT_FILTERED};
      bins unknown = {CNT_UNKNOWN};
      bins unsupported = {CNT_UNSUPPORTED};
      bins format = {CNT_FORMAT};
      bins overflow = {CNT_OVERFLOW};
      bins intake_off = {INTAKE_OFF};
      bins not_counted = {NOT_COUNTED};
    }
    verdict: coverpoint verdict {
      bins format = {CNT_FORMAT};
      bins not_tx = {CNT_NOT_TX};
      bins early = {CNT_EARLY};
      bins late = {CNT_LATE};
      bins on_time = {CNT_ON_TIME};
    }
    seal: coverpoint seal_cut {bins cut = {1};}
    seq_id: coverpoint seq_gap {bins gap = {1};}
    duplicate: coverpoint n_dup {bins some = {[1:$]};}
  endgroup

  // Committed frames: the tag, the stream clock in kHz and the length
  covergroup cg_fh_commit with function sample(bit has_tag, int clock_khz, int bytes);
    vlan: coverpoint has_tag {
      bins untagged = {0};
      bins one_tag = {1};
    }
    stream_clock: coverpoint clock_khz {
      bins mhz_156_25 = {156250};
      bins mhz_390_625 = {390625};
      bins mhz_402_84 = {402840};
    }
    frame_size: coverpoint bytes {
      bins to_1500 = {[1:1500]};
      bins to_9000 = {[1501:9000]};
    }
  endgroup

  // PRBs of committed frames: the BFP exponent, or uncompressed
  covergroup cg_fh_prb with function sample(int compression);
    compression: coverpoint compression {
      bins exp_0 = {0};
      bins exp_1 = {1};
      bins exp_2 = {2};
      bins exp_3 = {3};
      bins exp_4 = {4};
      bins exp_5 = {5};
      bins exp_6 = {6};
      bins exp_7 = {7};
      bins uncompressed = {UNCOMPRESSED};
    }
  endgroup

  // Stream symbols at their seal: no RB, some or all of them written
  covergroup cg_fh_symbol with function sample(int written);
    written: coverpoint written {
      bins missing = {0};
      bins partial = {1};
      bins complete = {2};
    }
  endgroup

  function new();
    cg_fh_frame = new();
    cg_fh_commit = new();
    cg_fh_prb = new();
    cg_fh_symbol = new();
  endfunction

  function void symbol(int n_written, int n_rb);
    cg_fh_symbol.sample((n_written == 0) ? 0 : (n_written < n_rb) ? 1 : 2);
  endfunction

  function void frame(tba_fh_frame f, int outcome);
    cg_fh_frame.sample(outcome, f.verdict, f.seal_cut, f.seq_gap, f.n_dup);
    if (outcome != CNT_ON_TIME) return;
    cg_fh_commit.sample(f.vlan_tagged, f.clock_khz, f.length());
    // each exponent once per section is enough
    foreach (f.sections[i]) begin
      bit [7:0] seen = '0;
      if (!f.sections[i].bfp) begin
        cg_fh_prb.sample(UNCOMPRESSED);
        continue;
      end
      foreach (f.sections[i].exps[k]) seen[f.sections[i].exps[k]] = 1'b1;
      for (int e = 0; e < 8; e++) if (seen[e]) cg_fh_prb.sample(e);
    end
  endfunction
endclass
