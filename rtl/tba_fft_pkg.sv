// Widths, tags and latencies of the tba_fft pipeline.
package tba_fft_pkg;

  localparam int unsigned FFT_W = 18;  // internal I and Q, s2.15
  localparam int unsigned FFT_GUARD = FFT_W - 16;  // fraction bits below s2.13
  localparam int unsigned FFT_STAGES = 11;
  localparam int unsigned FFT_PAIRS = 5;
  localparam int unsigned FFT_POS_W = 11;
  localparam int unsigned TW_W = 16;  // s1.14 twiddle
  localparam int unsigned TW_FRAC = 14;
  localparam int unsigned TW_LEAD = 3;  // twiddle lookup ahead of the data
  localparam int unsigned TW_LAT = 4;
  localparam int unsigned BF_LAT_EXTRA = 2;  // butterfly latency beyond its delay
  localparam int unsigned IN_LAT = 1;
  localparam int unsigned WR_LAT = 2;
  localparam int unsigned N_TAG = 4;  // job table entries, three jobs in flight at most
  localparam int unsigned TAG_W = 2;

  // Bin 0 on the input to word 0 of the first output write, and last bin to last write
  localparam int unsigned FFT_LAT = IN_LAT + (1 << FFT_STAGES) - 1 + FFT_STAGES * BF_LAT_EXTRA
                                    + FFT_PAIRS * TW_LAT + WR_LAT;

  typedef logic [TAG_W-1:0] fft_tag_t;

  typedef struct packed {
    logic signed [FFT_W-1:0] q;
    logic signed [FFT_W-1:0] i;
  } cplx18_t;

endpackage
