// Constants, records and register map of the receive block tba_rx_top.
package tba_rx_pkg;

  import tba_pkg::*;

  // ADC PORT AND TIME BASE
  localparam int unsigned ADC_PER_FRAME = FRAME_CYC / CYC_PER_DAC;  // 1,228,800 ADC samples
  localparam int unsigned ADC_IDX_W = 21;
  localparam int unsigned TS_IDX_W = 19;  // 30.72 Msps sample index in a frame
  localparam int unsigned RX_ADVANCE_W = 23;
  localparam int unsigned RX_ADVANCE_MAX = FRAME_CYC - 8192;  // first frame starts 8,192 cycles or more after the lock
  localparam int unsigned FFT_ADV_W = 7;
  localparam int unsigned RX_FLUSH_DRAIN = 1024;  // cycles of a relock before the next pulse can lock
  localparam logic [10:0] RX_FFT_SHIFT_DEFAULT = 11'h352;

  // RECEIVE POOL
  localparam int unsigned RX_N_PAGE = 113;
  localparam int unsigned RX_PAGE_W = 7;
  localparam int unsigned PRACH_PAGES = 4;
  localparam int unsigned RX_POOL_PORTS = 2;
  localparam int unsigned RX_POOL_PORT_FFT = 0;  // write: bins, read: FFT input
  localparam int unsigned RX_POOL_PORT_WIN = 1;  // write: windows and captures, read: packer
  localparam int unsigned RX_PRACH_HOLD = 264;  // last window samples in which no PRACH job starts

  // JOB QUEUES
  localparam int unsigned RX_SYM_QUEUE = 16;
  localparam int unsigned RX_PRACH_QUEUE = 16;

  // SLOT FORMAT (bytes)
  localparam int unsigned HDR_BYTES = 64;
  localparam int unsigned RB_BYTES_COMP = 28;
  localparam int unsigned RB_BYTES_IQ = 48;
  localparam int unsigned PRACH_BINS_LONG = 839;  // formats 0 to 3, bins -419 to 419
  localparam int unsigned PRACH_BINS_SHORT = 139;  // format 4, bins -69 to 69
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned STRIDE_W = 20;  // byte strides, multiples of 64
  localparam int unsigned RX_RING_IDX_W = 10;  // 2 to 1,024 slots
  localparam int unsigned RX_MAX_WRITES = 8;  // bursts in flight
  localparam logic [AXI_ID_W-1:0] AXI_ID_RX = '0;

  // Strides that hold every setting of a ring
  localparam int unsigned SYM_BLOCK_STRIDE_MIN = 4800;  // 100 RBs uncompressed, whole beats
  localparam int unsigned SYM_SLOT_STRIDE_MIN = HDR_BYTES + 4 * SYM_BLOCK_STRIDE_MIN;  // 19,264
  localparam int unsigned PRACH_BLOCK_STRIDE_MIN = 3392;  // 839 bins of 4 bytes (3,360), rounded up to 64
  localparam int unsigned PRACH_SLOT_STRIDE_MIN = 13632;  // 64 + 3 x 3,392 + 3,360, rounded up to 64

  // Rings: r = 2 kind + c, kind 0 for symbols and 1 for PRACH
  localparam int unsigned N_RING = 4;
  localparam int unsigned RING_W = 2;

  typedef enum logic [1:0] {
    RXR_STOPPED  = 2'd0,
    RXR_RUNNING  = 2'd1,
    RXR_STOPPING = 2'd2,
    RXR_ERROR    = 2'd3
  } rx_ring_state_e;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  base;          // 64-byte aligned
    logic [RX_RING_IDX_W:0] slots;         // 2 to 1,024
    logic [STRIDE_W-1:0]    slot_stride;   // bytes, multiple of 64
    logic [STRIDE_W-1:0]    block_stride;  // bytes, multiple of 64
  } rx_ring_cfg_t;

  // Per-antenna slot status, one byte each in the header
  localparam int unsigned ST_LOST = 0;
  localparam int unsigned ST_SAT = 1;
  localparam int unsigned ST_BUS_ERR = 2;

  // PRACH SETTINGS
  typedef struct packed {
    logic                  en;
    logic [2:0]            format;     // 0 to 4
    logic                  even_only;  // occasions in even SFNs only
    logic [N_SUBFRAME-1:0] sf_mask;
    logic [31:0]           nco_freq;
    logic [10:0]           fft_shift;
  } prach_cfg_t;

  // FRAME BANK (shadowed, committed at an uplink frame start)
  typedef struct packed {
    logic [N_SUBFRAME-1:0][1:0]       tdd_pattern;  // sf_type_e per subframe, FDD is all SF_UL
    logic [1:0]                       uppts_sym;    // uplink symbols at the end of an S subframe, 0 to 2
    logic [N_CAR-1:0]                 car_en;
    logic [N_CAR-1:0][RB_W-1:0]       n_rb;
    logic [N_CAR-1:0]                 comp;         // RBs leave compressed
    logic [N_CAR-1:0][N_SUBFRAME-1:0] cp_ext_mask;
    logic [N_CAR-1:0][10:0]           fft_shift;
    logic [N_CAR-1:0][FFT_ADV_W-1:0]  fft_adv;
    logic [N_CAR-1:0][31:0]           nco_freq;
    logic [N_STREAM-1:0][15:0]        gain;         // u1.15 per stream
    logic [4:0]                       meter_log2;
    logic [15:0]                      clip_level;
    prach_cfg_t [N_CAR-1:0]           prach;
  } rx_cfg_t;

  // ADC TICKS (tba_rx_timer to tba_adc)
  typedef struct packed {
    logic                 slot;  // ADC sample slot, every fourth cycle
    logic                 sof;   // first ADC sample of an uplink frame
    logic                 aligned;  // idx is valid: locked, counted from the frame start
    logic [ADC_IDX_W-1:0] idx;   // ADC sample index in the frame
  } adc_tick_t;

  // ADC BEAT (tba_adc to tba_ddc and tba_prach)
  typedef struct packed {
    logic                   valid;
    logic                   sof;
    logic                   aligned;
    logic [ADC_IDX_W-1:0]   idx;
    logic [N_ANT-1:0][31:0] iq;  // cplx16_t per antenna
  } adc_beat_t;

  // 30.72 MSPS BEAT (tba_ddc to tba_rxwin and tba_prach)
  typedef struct packed {
    logic                valid;
    logic [STREAM_W-1:0] stream;
    logic                sof;      // sample 0 of an uplink frame
    logic                aligned;  // sample counted from a frame start since the lock
    cplx16_t             iq;
  } rx_beat_t;

  // UPLINK SYMBOL RECORD (tba_rx_timer to tba_rxwin)
  typedef struct packed {
    logic                car;
    logic [9:0]          sfn;
    logic [3:0]          subframe;
    logic [3:0]          symbol;
    logic                cp_ext;
    logic [TS_IDX_W-1:0] win_start;  // 30.72 Msps index in the frame of the window's first sample
    logic [RB_W-1:0]     n_rb;
    logic                comp;
    logic [10:0]         fft_shift;
    logic                last_of_sf;  // last uplink symbol of its subframe
  } rx_rec_t;

  // PRACH OCCASION RECORD (tba_rx_timer to tba_prach)
  typedef struct packed {
    logic                car;
    logic [9:0]          sfn;
    logic [3:0]          subframe;
    prach_cfg_t          cfg;        // every setting the occasion uses, kept to its end
    logic [TS_IDX_W-1:0] seq_start;  // 30.72 Msps index in the frame of the first sequence sample
  } prach_rec_t;

  // JOB (tba_rxwin or tba_prach to tba_rxsched, tba_rxfft, tba_rxpack and tba_rxdma)
  typedef logic [PAGES_PER_SYM-1:0][RX_PAGE_W-1:0] rx_page_list_t;

  typedef struct packed {
    logic                prach;       // PRACH sequence, else uplink symbol
    logic                lost;        // window or capture dropped, no pages
    logic                sat;         // FFT or packer saturated on this job
    logic [STREAM_W-1:0] stream;
    logic [9:0]          sfn;
    logic [3:0]          subframe;
    logic [3:0]          symbol;      // PRACH: repetition
    logic                cp_ext;
    logic [RB_W-1:0]     n_rb;        // PRACH: format in [2:0]
    logic                comp;
    logic [10:0]         fft_shift;
    logic                last_of_sf;
    rx_page_list_t       pages;
  } rx_job_t;

  // Antenna block announced by tba_rxpack ahead of its data beats
  typedef struct packed {
    rx_job_t          job;
    logic [12:0]      beats;  // data beats that follow, 0 for a lost antenna
  } rx_blk_t;

  // EVENTS (one per unit and cycle, summed in tba_rx_regs)
  typedef struct packed {
    logic prach_skip;
    logic bus_err;
    logic slot_size;
    logic ring_full;
    logic overrun;
    logic sat_pack;
    logic sat_fft;
    logic sat_prach;
    logic sat_ddc;
    logic cadence;
    logic pulse_err;
  } rx_evt_t;

  localparam int unsigned N_RX_EVT = $bits(rx_evt_t);
  localparam int unsigned N_RX_EVT_SRC = 8;
  localparam int unsigned RX_SRC_TIMER = 0;
  localparam int unsigned RX_SRC_ADC = 1;
  localparam int unsigned RX_SRC_DDC = 2;
  localparam int unsigned RX_SRC_PRACH = 3;
  localparam int unsigned RX_SRC_WIN = 4;
  localparam int unsigned RX_SRC_FFT = 5;
  localparam int unsigned RX_SRC_PACK = 6;
  localparam int unsigned RX_SRC_DMA = 7;

  // Slot events of tba_rxdma that raise interrupts
  typedef struct packed {
    logic             prach_slot;  // a PRACH slot produced
    logic [N_CAR-1:0] sf_done;     // the slot of a subframe's last uplink symbol produced
    logic [N_RING-1:0] ring_err;   // header write error stopped the ring
  } rx_slot_evt_t;

  // INTERRUPT STATUS BITS above the event bits
  localparam int unsigned RX_IRQ_SF_DONE0 = N_RX_EVT;
  localparam int unsigned RX_IRQ_SF_DONE1 = N_RX_EVT + 1;
  localparam int unsigned RX_IRQ_PRACH = N_RX_EVT + 2;
  localparam int unsigned RX_IRQ_COMMIT = N_RX_EVT + 3;
  localparam int unsigned RX_IRQ_LOCKED = N_RX_EVT + 4;
  localparam int unsigned N_RX_IRQ = N_RX_EVT + 5;

  // REGISTER MAP (byte offsets)
  localparam logic [AXIL_ADDR_W-1:0] RX_REG_ID           = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] RX_REG_VERSION      = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] RX_REG_CTRL         = 12'h008;  // [0] commit request, [1] relock
  localparam logic [AXIL_ADDR_W-1:0] RX_REG_STATUS       = 12'h00C;  // [0] locked, [1] commit pending, [2] flush busy
  localparam logic [AXIL_ADDR_W-1:0] RX_REG_IRQ_STATUS   = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] RX_REG_IRQ_ENABLE   = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] RX_REG_ADVANCE      = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] RX_REG_SFN_INIT     = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] RX_REG_FRAME_STATUS = 12'h020;  // [9:0] SFN, [13:10] subframe
  localparam logic [AXIL_ADDR_W-1:0] RX_REG_POOL_STATUS  = 12'h024;  // [7:0] free pages, [23:16] fewest free

  localparam logic [AXIL_ADDR_W-1:0] RX_REG_TDD_PATTERN  = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] RX_REG_UPPTS        = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] RX_REG_METER_CTRL   = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] RX_REG_CLIP_LEVEL   = 12'h04C;

  localparam logic [AXIL_ADDR_W-1:0] RX_REG_CAR_BASE     = 12'h080;  // + 0x40 per carrier
  localparam logic [AXIL_ADDR_W-1:0] RX_REG_CAR_STRIDE   = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] RX_CAR_CTRL         = 12'h000;  // [0] enable, [14:8] RB count, [16] compressed
  localparam logic [AXIL_ADDR_W-1:0] RX_CAR_CP_MASK      = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] RX_CAR_FFT_SHIFT    = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] RX_CAR_FFT_ADV      = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] RX_CAR_NCO_FREQ     = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] RX_CAR_GAIN0        = 12'h014;  // + 4 per antenna
  localparam logic [AXIL_ADDR_W-1:0] RX_CAR_PRACH_CTRL   = 12'h024;  // [0] enable, [3:1] format, [4] even only, [25:16] subframes
  localparam logic [AXIL_ADDR_W-1:0] RX_CAR_PRACH_NCO    = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] RX_CAR_PRACH_SHIFT  = 12'h02C;

  localparam logic [AXIL_ADDR_W-1:0] RX_REG_RING_BASE    = 12'h100;  // + 0x40 per ring
  localparam logic [AXIL_ADDR_W-1:0] RX_REG_RING_STRIDE  = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] RXR_BASE_LO         = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] RXR_BASE_HI         = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] RXR_SLOTS           = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] RXR_SLOT_STRIDE     = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] RXR_BLOCK_STRIDE    = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] RXR_PROD            = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] RXR_CONS            = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] RXR_CTRL            = 12'h01C;  // [0] run, [1] clear indices
  localparam logic [AXIL_ADDR_W-1:0] RXR_STATUS          = 12'h020;  // [1:0] rx_ring_state_e
  localparam logic [AXIL_ADDR_W-1:0] RXR_ERR_SLOT        = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] RXR_SEQ             = 12'h028;

  localparam logic [AXIL_ADDR_W-1:0] RX_REG_CNT_BASE     = 12'h200;  // + 4 per rx_evt_t bit, LSB first
  localparam logic [AXIL_ADDR_W-1:0] RX_REG_METER_BASE   = 12'h280;  // + 0x10 per antenna, as the DAC meters

  localparam logic [31:0] RX_BLOCK_ID = 32'h5442_5258;
  localparam logic [31:0] RX_BLOCK_VERSION = 32'h0001_0001;

  // HELPERS
  // A rounded value of up to SAT_IN_W bits, sign-extended by the caller, out
  // of the s2.13 range and its saturated 16-bit value
  localparam int unsigned SAT_IN_W = 48;

  function automatic logic out_of_s16(logic signed [SAT_IN_W-1:0] value);
    return value != SAT_IN_W'($signed(value[15:0]));
  endfunction

  function automatic logic signed [15:0] sat_s16(logic signed [SAT_IN_W-1:0] value);
    return out_of_s16(value) ? {value[SAT_IN_W-1], {15{!value[SAT_IN_W-1]}}} : value[15:0];
  endfunction

  // Antenna and carrier of stream s = 2a + c
  function automatic logic [1:0] stream_ant(logic [STREAM_W-1:0] s);
    return s[2:1];
  endfunction

  function automatic logic stream_car(logic [STREAM_W-1:0] s);
    return s[0];
  endfunction

endpackage
