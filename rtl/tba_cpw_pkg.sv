// Types and constants shared by the tba_cpw modules.
package tba_cpw_pkg;

  import tba_pkg::*;

  localparam int unsigned CPW_ENTRIES = 3;  // one playing and two waiting per stream
  localparam int unsigned CPW_ENTRY_W = 2;
  localparam int unsigned CPW_BANKS = 2;  // window banks per carrier
  localparam int unsigned CPW_TABLE_W = 2;  // {carrier, bank}
  localparam int unsigned CPW_COEF_W = 16;  // u1.15
  localparam int unsigned CPW_GAIN_W = CPW_COEF_W + 1;
  localparam int unsigned CPW_PAGE_IDX_W = $clog2(PAGES_PER_SYM);

  // Play record kept per queue entry
  typedef struct packed {
    cyc_t        t_start;
    logic [9:0]  cp_len;
    logic [11:0] gate_len;
    logic        last_tx;
    logic        zero;      // zero or late: gate only, data zero
    logic [6:0]  win_len;
    page_list_t  pages;
  } cpw_sym_t;

endpackage
