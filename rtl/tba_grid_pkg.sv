// Grid store addressing and the block-floating-point rule shared with the receive packer.
package tba_grid_pkg;

  import tba_pkg::*;

  localparam int unsigned SLOT_WORDS = MAX_RB;
  localparam int unsigned GRID_DEPTH = N_STREAM * SLOT_WORDS;  // 800 words
  localparam int unsigned SLOT_ADDR_W = $clog2(GRID_DEPTH);

  // slot * 100 as shifts and adds
  function automatic logic [SLOT_ADDR_W-1:0] slot_base(logic [STREAM_W-1:0] slot);
    logic [SLOT_ADDR_W-1:0] s;
    s = SLOT_ADDR_W'(slot);
    return (s << 6) + (s << 5) + (s << 2);
  endfunction

  // BLOCK-FLOATING-POINT RULE
  localparam int unsigned N_EXP = 8;
  localparam int unsigned BEAT_VALS = AXI_DATA_W / 16;  // I and Q of four REs

  typedef logic signed [15:0] comp_val_t;
  typedef logic signed [16:0] comp_sum_t;

  // Bounds of v for which (v + 2^(e-1)) >>> e lies in [-256, 255]
  function automatic logic fits(comp_val_t v, int unsigned e);
    int lo;
    int hi;
    int rnd;
    rnd = (e == 0) ? 0 : (1 << (e - 1));
    lo  = -(256 << e) - rnd;
    hi  = (256 << e) - 1 - rnd;
    return (int'(v) >= lo) && (int'(v) <= hi);
  endfunction

  // Bit e is set when v fits exponent e
  function automatic logic [N_EXP-1:0] fit_mask(comp_val_t v);
    logic [N_EXP-1:0] mask;
    for (int unsigned e = 0; e < N_EXP; e++) begin
      mask[e] = fits(v, e);
    end
    return mask;
  endfunction

  function automatic logic [N_EXP-1:0] beat_fit_mask(logic [AXI_DATA_W-1:0] data);
    logic [N_EXP-1:0] mask;
    mask = '1;
    for (int unsigned j = 0; j < BEAT_VALS; j++) begin
      mask = mask & fit_mask(comp_val_t'(data[16*j+:16]));
    end
    return mask;
  endfunction

  // Smallest exponent that every value fits, else the largest. The largest
  // with its mask bit clear means some mantissa saturates.
  function automatic logic [EXP_W-1:0] pick_exp(logic [N_EXP-1:0] mask);
    logic [EXP_W-1:0] e;
    e = EXP_W'(N_EXP - 1);
    for (int unsigned k = 0; k < N_EXP; k++) begin
      if (mask[N_EXP-1-k]) e = EXP_W'(N_EXP - 1 - k);
    end
    return e;
  endfunction

  function automatic comp_sum_t round_bias(logic [EXP_W-1:0] e);
    return (e == '0) ? comp_sum_t'(0) : (comp_sum_t'(1) <<< (e - EXP_W'(1'b1)));
  endfunction

  // Mantissa of a rounded value
  function automatic logic [MANT_W-1:0] mant_of(comp_sum_t sum, logic [EXP_W-1:0] e);
    comp_sum_t shifted;
    shifted = sum >>> e;
    // Only the upper bound can be passed: -32768 still fits exponent 7 as -256.
    if (shifted > comp_sum_t'(255)) return MANT_W'(255);
    return unsigned'(shifted[MANT_W-1:0]);
  endfunction

endpackage
