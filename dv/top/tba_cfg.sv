// One frame bank of settings plus the immediate registers the tests use
class tba_cfg;
  int unsigned      advance;
  rand int unsigned desc_lead;
  rand int unsigned sfn_init;
  bit [1:0]         tdd[10];
  rand int unsigned dwpts_norm;
  rand int unsigned dwpts_ext;
  bit               car_en[2];
  rand int unsigned n_rb[2];
  rand bit [9:0]    cp_mask[2];
  bit [10:0]        fft_shift[2];
  rand int unsigned win_len[2];
  bit [15:0]        win[2][64];
  bit [31:0]        nco[2];
  rand bit [15:0]   gain[8];  // by stream 2a + c
  rand int unsigned ant_delay[4];
  bit [1:0]         cfr_bypass;
  bit [15:0]        cfr_thresh[2];
  int unsigned      cfr_pulse_len;
  bit [31:0]        pulse[64];
  int unsigned      meter_log2;
  bit [15:0]        clip_level;

  // REGISTER RANGES
  // Only subclasses call randomize(). These are the register ranges of the
  // specification, and a subclass narrows them further.
  constraint c_timer_legal {
    desc_lead < (1 << tba_pkg::DESC_LEAD_W);
    sfn_init < 1024;
  }

  constraint c_rb_legal {
    foreach (n_rb[c]) n_rb[c] inside {6, 15, 25, 50, 75, 100};
  }

  constraint c_win_legal {
    foreach (win_len[c]) win_len[c] <= tba_pkg::WIN_TAPS;
  }

  constraint c_delay_legal {
    foreach (ant_delay[a]) ant_delay[a] <= 63;
  }

  constraint c_dwpts_legal {
    dwpts_norm < 30720;
    dwpts_ext < 30720;
  }

  function new();
    advance = tba_pkg::ADVANCE_MAX;
    desc_lead = tba_pkg::DESC_LEAD_DEFAULT;
    sfn_init = 0;
    foreach (tdd[i]) tdd[i] = 2'd0;
    dwpts_norm = 6592;
    dwpts_ext = 7680;
    for (int c = 0; c < 2; c++) begin
      car_en[c] = 0;
      n_rb[c] = 100;
      cp_mask[c] = '0;
      fft_shift[c] = tba_pkg::FFT_SHIFT_DEFAULT;
      win_len[c] = 0;
      nco[c] = '0;
      for (int i = 0; i < 64; i++) win[c][i] = '0;
    end
    foreach (gain[i]) gain[i] = 16'h8000;
    foreach (ant_delay[i]) ant_delay[i] = 0;
    cfr_bypass = 2'b11;
    cfr_thresh[0] = 16'h7FFF;
    cfr_thresh[1] = 16'h7FFF;
    cfr_pulse_len = 1;
    foreach (pulse[i]) pulse[i] = '0;
    meter_log2 = 10;
    clip_level = 16'h7FFF;
  endfunction

  function tba_cfg copy();
    tba_cfg c = new();
    c.advance = advance;
    c.desc_lead = desc_lead;
    c.sfn_init = sfn_init;
    c.tdd = tdd;
    c.dwpts_norm = dwpts_norm;
    c.dwpts_ext = dwpts_ext;
    c.car_en = car_en;
    c.n_rb = n_rb;
    c.cp_mask = cp_mask;
    c.fft_shift = fft_shift;
    c.win_len = win_len;
    c.win = win;
    c.nco = nco;
    c.gain = gain;
    c.ant_delay = ant_delay;
    c.cfr_bypass = cfr_bypass;
    c.cfr_thresh = cfr_thresh;
    c.cfr_pulse_len = cfr_pulse_len;
    c.pulse = pulse;
    c.meter_log2 = meter_log2;
    c.clip_level = clip_level;
    return c;
  endfunction

  // Raised-cosine rising half of W taps, u1.15
  function void set_window(int c, int w);
    win_len[c] = w;
    for (int i = 0; i < 64; i++) win[c][i] = '0;
    for (int i = 0; i < w; i++) begin
      real s = $sin(3.141592653589793 * (i + 0.5) / (2.0 * w));
      win[c][i] = 16'($rtoi(32768.0 * s * s + 0.5));
    end
  endfunction

  // Linear ramp of W taps, u1.15, a second table shape
  function void set_window_linear(int c, int w);
    win_len[c] = w;
    for (int i = 0; i < 64; i++) win[c][i] = '0;
    for (int i = 0; i < w; i++) win[c][i] = 16'($rtoi(32768.0 * (i + 0.5) / w + 0.5));
  endfunction

  // Hann-windowed sinc of odd length, peak 1.0 in s1.14 at the centre tap
  function void set_cfr_pulse(int taps, real cutoff);
    int mid = taps / 2;
    cfr_pulse_len = taps;
    foreach (pulse[i]) pulse[i] = '0;
    for (int i = 0; i < taps; i++) begin
      real x = i - mid;
      real s = (x == 0) ? 1.0 : $sin(2.0 * 3.141592653589793 * cutoff * x) / (2.0 * 3.141592653589793 * cutoff * x);
      real h = 0.5 + 0.5 * $cos(2.0 * 3.141592653589793 * x / (taps + 1));
      int v = $rtoi(16384.0 * s * h + (s * h >= 0 ? 0.5 : -0.5));
      pulse[i] = {16'h0000, 16'(v)};
    end
  endfunction

  // IFFT shift schedule per RB count from the interface specification
  static function bit [10:0] shift_for(int unsigned rb);
    case (rb)
      6: return 11'h350;
      15: return 11'h361;
      25: return 11'h2D1;
      50: return 11'h35A;
      75: return 11'h353;
      default: return 11'h2AD;
    endcase
  endfunction

  function bit [19:0] tdd_word();
    bit [19:0] w;
    foreach (tdd[i]) w[2*i+:2] = tdd[i];
    return w;
  endfunction

  function bit is_ext(int c, int sf);
    return cp_mask[c][sf];
  endfunction

  function int sf_kind(int sf);
    return (tdd[sf] == 2'd3) ? 2 : int'(tdd[sf]);
  endfunction
endclass

// One descriptor as software posted it
class tba_desc;
  int              car;
  int              ring_idx;
  longint unsigned ddr_addr;
  int              sfn;
  int              sf;
  int              sym;
  bit              cp_ext;
  int              first_rb;
  int              rb_cnt;
  longint unsigned grid_addr[4];
  int              grid_of_ant[4];  // index into grids, several antennas may share one
  bit [31:0]       grids[$][$];     // RE words per distinct grid buffer
  longint          visible = -1;    // cycle the doorbell write took effect
  bit              posted;
  bit              reused;          // its ring entry holds a later descriptor
  bit              rd_err;          // the descriptor read answers SLVERR
  bit              grid_err[4];     // a grid read of that antenna answers SLVERR
  bit              wr_err;          // the status write answers SLVERR
  bit              grid_late[4];    // the test holds that grid back past its deadline
  bit              after_restart;   // posted after its ring was restarted
  bit [31:0]       final_status;    // status word when the entry was reused
  // model results
  int              exp_code;
  bit [3:0]        exp_ants;
  bit              used;

  function bit [31:0] word(int i);
    bit [31:0] w = '0;
    case (i)
      0: w = {7'd0, cp_ext, 6'd0, 10'(sfn), 4'(sf), 4'(sym)};
      1: w = {9'd0, 7'(rb_cnt), 9'd0, 7'(first_rb)};
      default: begin
        if (i >= 4 && i < 12) begin
          int a = (i - 4) / 2;
          w = (i % 2 == 0) ? grid_addr[a][31:0] : {24'd0, grid_addr[a][39:32]};
        end
      end
    endcase
    return w;
  endfunction
endclass

typedef tba_desc tba_desc_q[$];
