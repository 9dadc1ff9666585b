// Shared constants, records and register map of the Touba-LPHY block.
package tba_pkg;

  // CLOCK AND FRAME NUMEROLOGY
  localparam int unsigned CYC_PER_TS = 16;  // 491.52 MHz over 30.72 Msps
  localparam int unsigned CYC_PER_DAC = 4;  // 491.52 MHz over 122.88 Msps
  localparam int unsigned FRAME_TS = 307200;
  localparam int unsigned SUBFRAME_TS = 30720;
  localparam int unsigned SLOT_TS = 15360;
  localparam int unsigned FRAME_CYC = FRAME_TS * CYC_PER_TS;
  localparam int unsigned SUBFRAME_CYC = SUBFRAME_TS * CYC_PER_TS;
  localparam int unsigned NFFT = 2048;
  localparam int unsigned NFFT_W = 11;
  localparam int unsigned CP_NORM_FIRST = 160;
  localparam int unsigned CP_NORM = 144;
  localparam int unsigned CP_EXT = 512;
  localparam int unsigned SYM_PER_SF_NORM = 14;
  localparam int unsigned SYM_PER_SF_EXT = 12;
  localparam int unsigned MAX_SYM_TS = CP_EXT + NFFT;  // 2560
  localparam int unsigned N_SUBFRAME = 10;

  // STREAMS, GRID AND POOL
  localparam int unsigned N_CAR = 2;
  localparam int unsigned N_ANT = 4;
  localparam int unsigned N_STREAM = N_CAR * N_ANT;  // stream s = 2a + c
  localparam int unsigned STREAM_W = 3;
  localparam int unsigned MAX_RB = 100;
  localparam int unsigned RB_W = 7;
  localparam int unsigned SC_PER_RB = 12;
  localparam int unsigned BEATS_PER_RB = 3;
  localparam int unsigned MANT_W = 9;
  localparam int unsigned EXP_W = 4;
  localparam int unsigned GRID_WORD_W = EXP_W + 2 * SC_PER_RB * MANT_W;  // 220
  localparam int unsigned N_PAGE = 88;
  localparam int unsigned PAGE_W = 7;
  localparam int unsigned PAGE_WORDS = 256;
  localparam int unsigned PAGES_PER_SYM = NFFT / PAGE_WORDS;  // 8
  localparam int unsigned SEQ_W = 2;  // symbol slots per carrier in the job table
  localparam int unsigned N_SEQ = 1 << SEQ_W;

  // TIME BASES AND DEADLINES (cycles)
  localparam int unsigned LOOKAHEAD = 65536;
  localparam int unsigned GRID_LEAD = 21504;
  localparam int unsigned START_LEAD = 4384;
  localparam int unsigned DESC_LEAD_DEFAULT = 16384;
  localparam int unsigned DESC_LEAD_W = 17;
  localparam int unsigned ADVANCE_W = 23;

  // Per-unit latencies. L_OUT is the fixed delay from the tba_cpw output slot
  // to the DAC port with every antenna delay at zero.
  localparam int unsigned POOL_RD_LAT = 4;
  localparam int unsigned CPW_READAHEAD = 96;
  localparam int unsigned GRID_RD_LAT_MAX = 32;
  localparam int unsigned FFT_LAT_MAX = 2150;
  localparam int unsigned DUC_LAT = 150;
  localparam int unsigned MIX_LAT = 16;
  localparam int unsigned CFR_STAGE_LAT = 169;
  localparam int unsigned CFR_LAT = 2 * CFR_STAGE_LAT;
  localparam int unsigned DAC_LAT = 2;
  localparam int unsigned L_OUT = 3 + DUC_LAT + MIX_LAT + CFR_LAT + DAC_LAT;
  localparam int unsigned TIMER_LEAD = 32;  // least lead of the first record time after a lock
  localparam int unsigned FLUSH_DRAIN = 1024;  // cycles after a relock with flush busy ignored
  localparam int unsigned ADVANCE_MAX = FRAME_CYC - LOOKAHEAD - L_OUT - TIMER_LEAD;
  localparam logic [10:0] FFT_SHIFT_DEFAULT = 11'h2AD;

  // AXI
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 2;
  localparam logic [AXI_ID_W-1:0] AXI_ID_GRID = 2'd0;
  localparam logic [AXI_ID_W-1:0] AXI_ID_DESC = 2'd1;
  localparam logic [AXI_ID_W-1:0] AXI_ID_STATUS = 2'd2;
  localparam int unsigned AXI_MAX_READS = 8;
  localparam int unsigned AXI_MAX_BURST = 64;
  localparam int unsigned AXI_MAX_WRITES = 2;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // DESCRIPTOR RINGS
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned RING_IDX_W = 10;  // up to 1024 entries
  localparam int unsigned DESC_STATUS_BYTE = 48;

  typedef enum logic [7:0] {
    DSTAT_NONE      = 8'd0,
    DSTAT_DONE      = 8'd1,
    DSTAT_LATE      = 8'd2,
    DSTAT_INVALID   = 8'd3,
    DSTAT_GRID_LATE = 8'd4,
    DSTAT_BUS_ERR   = 8'd5,
    DSTAT_ABORTED   = 8'd6
  } desc_status_e;

  typedef enum logic [1:0] {
    RING_IDLE     = 2'd0,
    RING_RUNNING  = 2'd1,
    RING_ABORTING = 2'd2
  } ring_state_e;

  typedef enum logic [1:0] {
    SF_DL      = 2'd0,
    SF_SPECIAL = 2'd1,
    SF_UL      = 2'd2
  } sf_type_e;

  // SAMPLES
  typedef logic [31:0] cyc_t;  // free-running output-time count, compared modulo 2^32

  typedef struct packed {
    logic signed [15:0] q;
    logic signed [15:0] i;
  } cplx16_t;  // s2.13, I in the low half as in DDR and at the DAC port

  // SYMBOL RECORD (tba_timer to tba_sched)
  typedef struct packed {
    logic            car;
    logic [9:0]      sfn;
    logic [3:0]      subframe;
    logic [3:0]      symbol;
    logic            cp_ext;
    logic [9:0]      cp_len;
    cyc_t            t_start;         // output time of the first CP sample
    logic            tx;              // carrier enabled and symbol inside the DL part
    logic [11:0]     gate_len;        // transmitted samples from t_start
    logic            last_tx;         // transmission ends at the end of the gate
    logic            first_of_frame;
    logic [RB_W-1:0] n_rb;            // carrier RB count
    logic [10:0]     fft_shift;       // right shift of each butterfly stage
    logic [6:0]      win_len;
  } sym_rec_t;

  // JOBS
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    seq;
  } job_id_t;

  typedef logic [PAGES_PER_SYM-1:0][PAGE_W-1:0] page_list_t;

  // tba_sched to tba_dma: a transmitted symbol that needs a descriptor
  typedef struct packed {
    logic            car;
    logic [SEQ_W-1:0] seq;
    logic [9:0]      sfn;
    logic [3:0]      subframe;
    logic [3:0]      symbol;
    logic            cp_ext;
    logic [RB_W-1:0] n_rb;
    cyc_t            t_start;
  } dma_sym_t;

  // tba_dma to tba_sched: descriptor outcome for one symbol of one carrier
  typedef struct packed {
    logic             car;
    logic [SEQ_W-1:0] seq;
    logic             ok;
    logic [RB_W-1:0]  first_rb;
    logic [RB_W-1:0]  rb_cnt;
  } desc_res_t;

  typedef enum logic [1:0] {
    ZERO_GRID_LATE  = 2'd0,
    ZERO_START_LATE = 2'd1,
    ZERO_ABORT      = 2'd2,
    ZERO_DESC       = 2'd3
  } zero_reason_e;

  // tba_sched to tba_dma: a job turned zero, so its grid fetch is dropped
  typedef struct packed {
    job_id_t      id;
    zero_reason_e reason;
  } job_zero_t;

  // tba_dma to tba_grid: one grid beat
  typedef struct packed {
    logic [STREAM_W-1:0]   slot;
    logic [RB_W-1:0]       rb;
    logic [1:0]            beat;
    logic [AXI_DATA_W-1:0] data;
  } grid_beat_t;

  // tba_sched to tba_grid, passed on to tba_fft with the first bin
  typedef struct packed {
    job_id_t         id;
    logic [RB_W-1:0] n_rb;
    logic [RB_W-1:0] first_rb;
    logic [RB_W-1:0] rb_cnt;
    logic [10:0]     fft_shift;
    page_list_t      pages;
  } ifft_job_t;

  // tba_sched to tba_cpw: a symbol ready to play
  typedef struct packed {
    job_id_t     id;
    cyc_t        t_start;
    logic [9:0]  cp_len;
    logic [11:0] gate_len;
    logic        last_tx;
    logic        zero;
    logic [6:0]  win_len;
    page_list_t  pages;
  } play_t;

  // BACK-END BEATS
  typedef struct packed {
    logic                valid;
    logic [STREAM_W-1:0] stream;
    logic                gate;
    logic                sof;
    cplx16_t             iq;
  } bb_beat_t;  // tba_cpw to tba_duc, stream s at output-time phase 2s

  typedef struct packed {
    logic                      valid;
    logic [1:0]                ant;
    logic [N_CAR-1:0]          gate;
    logic                      sof;
    logic [N_CAR-1:0][31:0]    iq;  // cplx16_t per carrier
  } duc_beat_t;  // tba_duc to tba_mix, antenna (cycle mod 4), both carriers

  typedef struct packed {
    logic       valid;
    logic [1:0] ant;
    logic       gate;
    logic       sof;
    cplx16_t    iq;
  } ant_beat_t;  // tba_mix to tba_cfr to tba_dac

  // EVENTS (one per unit and cycle, summed in tba_regs)
  typedef struct packed {
    logic sat_dac;
    logic sat_cfr;
    logic sat_mix;
    logic sat_duc;
    logic sat_fft;
    logic cfr_skip;
    logic pulse_err;
    logic late_sym;
    logic bus_err;
    logic grid_late;
    logic invalid_desc;
    logic late_desc;
    logic missing_desc;
  } evt_t;

  localparam int unsigned N_EVT = $bits(evt_t);
  localparam int unsigned N_EVT_SRC = 9;
  localparam int unsigned EVT_SRC_TIMER = 0;
  localparam int unsigned EVT_SRC_DMA = 1;
  localparam int unsigned EVT_SRC_SCHED = 2;
  localparam int unsigned EVT_SRC_FFT = 3;
  localparam int unsigned EVT_SRC_CPW = 4;
  localparam int unsigned EVT_SRC_DUC = 5;
  localparam int unsigned EVT_SRC_MIX = 6;
  localparam int unsigned EVT_SRC_CFR = 7;
  localparam int unsigned EVT_SRC_DAC = 8;

  // FRAME BANK (shadowed configuration)
  localparam int unsigned WIN_TAPS = 64;
  localparam int unsigned PULSE_TAPS = 64;

  typedef struct packed {
    logic [N_SUBFRAME-1:0][1:0]        tdd_pattern;   // sf_type_e per subframe
    logic [14:0]                       dwpts_norm;    // Ts, normal CP
    logic [14:0]                       dwpts_ext;     // Ts, extended CP
    logic [N_CAR-1:0]                  car_en;
    logic [N_CAR-1:0][RB_W-1:0]        n_rb;
    logic [N_CAR-1:0][N_SUBFRAME-1:0]  cp_ext_mask;
    logic [N_CAR-1:0][10:0]            fft_shift;
    logic [N_CAR-1:0][6:0]             win_len;
    logic [N_CAR-1:0][31:0]            nco_freq;
    logic [N_STREAM-1:0][15:0]         gain;          // u1.15 per stream
    logic [N_ANT-1:0][5:0]             ant_delay;     // 122.88 Msps samples
    logic [1:0]                        cfr_bypass;
    logic [1:0][15:0]                  cfr_thresh;    // amplitude, s2.13 units
    logic [6:0]                        cfr_pulse_len; // taps, 1 to 64
    logic [4:0]                        meter_log2;    // window of 2^k samples
    logic [15:0]                       clip_level;
  } cfg_t;

  // TABLE LOAD (tba_regs to tba_cpw and tba_cfr)
  // After every commit the register file sends the committed window and
  // pulse tables, one tap per cycle, into the units' pending banks.
  localparam int unsigned TAP_W = 6;

  typedef enum logic [1:0] {
    TBL_WIN0  = 2'd0,
    TBL_WIN1  = 2'd1,
    TBL_PULSE = 2'd2
  } tbl_id_e;

  typedef struct packed {
    logic             valid;
    tbl_id_e          id;
    logic [TAP_W-1:0] tap;
    logic             last;  // last tap of this table
    logic [31:0]      data;  // window: u1.15 in [15:0], pulse: cplx16_t s1.14
  } tbl_wr_t;

  // Immediate controls and status between tba_regs and the units
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [RING_IDX_W:0]   size;  // entries, 2 to 1024
  } ring_cfg_t;

  // REGISTER MAP (byte offsets)
  localparam logic [AXIL_ADDR_W-1:0] REG_ID           = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION      = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL         = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS       = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS   = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE   = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_ADVANCE      = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_DESC_LEAD    = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_SFN_INIT     = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_TIME         = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_FRAME_STATUS = 12'h028;

  localparam logic [AXIL_ADDR_W-1:0] REG_TDD_PATTERN  = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_DWPTS_NORM   = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_DWPTS_EXT    = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_CFR_CTRL     = 12'h04C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CFR_THRESH0  = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_CFR_THRESH1  = 12'h054;
  localparam logic [AXIL_ADDR_W-1:0] REG_CFR_PULSE_LEN = 12'h058;
  localparam logic [AXIL_ADDR_W-1:0] REG_METER_CTRL   = 12'h05C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ANT_DELAY    = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] REG_CLIP_LEVEL   = 12'h064;

  localparam logic [AXIL_ADDR_W-1:0] REG_CAR_BASE     = 12'h080;  // + 0x40 per carrier
  localparam logic [AXIL_ADDR_W-1:0] REG_CAR_STRIDE   = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] CAR_CTRL         = 12'h000;  // [0] enable, [14:8] RB count
  localparam logic [AXIL_ADDR_W-1:0] CAR_CP_MASK      = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] CAR_FFT_SHIFT    = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] CAR_WIN_LEN      = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] CAR_NCO_FREQ     = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] CAR_GAIN0        = 12'h014;  // + 4 per antenna

  localparam logic [AXIL_ADDR_W-1:0] REG_RING_BASE    = 12'h100;  // + 0x20 per carrier
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_STRIDE  = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] RING_BASE_LO     = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] RING_BASE_HI     = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] RING_SIZE        = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] RING_HEAD        = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] RING_TAIL        = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] RING_CTRL        = 12'h014;  // [0] enable, [1] abort
  localparam logic [AXIL_ADDR_W-1:0] RING_STATUS      = 12'h018;

  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_BASE     = 12'h180;  // + 4 per evt_t bit, LSB first
  localparam logic [AXIL_ADDR_W-1:0] REG_METER_BASE   = 12'h200;  // + 0x10 per antenna
  localparam logic [AXIL_ADDR_W-1:0] METER_POWER_LO   = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] METER_POWER_HI   = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] METER_PEAK       = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] METER_CLIP       = 12'h00C;

  localparam logic [AXIL_ADDR_W-1:0] REG_WIN_BASE     = 12'h400;  // + 0x100 per carrier
  localparam logic [AXIL_ADDR_W-1:0] REG_PULSE_BASE   = 12'h600;

  localparam logic [31:0] BLOCK_ID = 32'h5442_4131;
  localparam logic [31:0] BLOCK_VERSION = 32'h0001_0001;

  // Interrupt status bits above the event bits
  localparam int unsigned IRQ_COMMIT = N_EVT;
  localparam int unsigned IRQ_LOCKED = N_EVT + 1;
  localparam int unsigned IRQ_RING0_IDLE = N_EVT + 2;
  localparam int unsigned IRQ_RING1_IDLE = N_EVT + 3;
  localparam int unsigned N_IRQ = N_EVT + 4;

  // METERS (tba_dac to tba_regs)
  typedef struct packed {
    logic [47:0] power;  // sum of |x|^2 over the last complete window
    logic [31:0] peak;   // largest |x|^2 since the last clear
    logic [31:0] clip;   // samples with |I| or |Q| at or above the clip level
  } meter_t;

  // HELPERS
  // a is earlier than b, compared modulo 2^32
  function automatic logic time_before(cyc_t a, cyc_t b);
    return $signed(a - b) < 0;
  endfunction

endpackage
