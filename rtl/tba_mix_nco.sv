// Sine and cosine of a 32-bit phase from a quarter-wave table with first-order Taylor correction.
module tba_mix_nco
  import tba_pkg::*;
(
    input  logic               i_clk,
    input  logic        [31:0] i_phase,
    output logic signed [17:0] o_cos,    // s1.16
    output logic signed [17:0] o_sin     // s1.16
);

  localparam int unsigned TABLE_W = 17;
  localparam int unsigned TRIG_W = 18;
  localparam int unsigned DELTA_W = 14;
  localparam int unsigned DPI_W = 17;
  localparam int unsigned CORR_W = 36;
  localparam int unsigned EXT_SHIFT = 7;
  localparam logic [14:0] PI_Q12 = 15'd12868;  // pi in u3.12

  // PHASE SPLIT
  logic        [        1:0] quadrant;
  logic        [        8:0] index_sin;
  logic        [        8:0] index_cos;
  logic        [       21:0] delta_full;
  logic        [        1:0] quadrant1_r;
  logic        [        8:0] index_sin1_r;
  logic        [        8:0] index_cos1_r;
  logic signed [DELTA_W-1:0] delta1_r;

  assign quadrant   = i_phase[31:30];
  assign index_sin  = {1'b0, i_phase[29:22]} + 9'(i_phase[21]);
  assign index_cos  = 9'd256 - index_sin;
  assign delta_full = i_phase[21:0];

  always_ff @(posedge i_clk) begin
    quadrant1_r  <= quadrant;
    index_sin1_r <= index_sin;
    index_cos1_r <= index_cos;
    delta1_r     <= DELTA_W'($signed(delta_full) >>> 8);
  end

  // TABLE AND ANGLE SCALING
  logic        [TABLE_W-1:0] table_sin;
  logic        [TABLE_W-1:0] table_cos;
  logic        [TABLE_W-1:0] sin2_r;
  logic        [TABLE_W-1:0] cos2_r;
  logic        [TABLE_W-1:0] sin3_r;
  logic        [TABLE_W-1:0] cos3_r;
  logic        [        1:0] quadrant2_r;
  logic        [        1:0] quadrant3_r;
  logic signed [       29:0] delta_pi2_r;
  logic signed [       29:0] delta_pi3_r;
  logic signed [  DPI_W-1:0] delta_rad;

  tba_mix_sin_rom u_rom_sin (
      .i_index(index_sin1_r),
      .o_value(table_sin)
  );

  tba_mix_sin_rom u_rom_cos (
      .i_index(index_cos1_r),
      .o_value(table_cos)
  );

  always_ff @(posedge i_clk) begin
    sin2_r      <= table_sin;
    cos2_r      <= table_cos;
    quadrant2_r <= quadrant1_r;
    delta_pi2_r <= 30'(delta1_r * $signed({1'b0, PI_Q12}));
    sin3_r      <= sin2_r;
    cos3_r      <= cos2_r;
    quadrant3_r <= quadrant2_r;
    delta_pi3_r <= delta_pi2_r;
  end

  assign delta_rad = DPI_W'(delta_pi3_r >>> 12);

  // TAYLOR TERMS
  logic signed [ CORR_W-1:0] corr_sin4_r;
  logic signed [ CORR_W-1:0] corr_cos4_r;
  logic signed [ CORR_W-1:0] corr_sin5_r;
  logic signed [ CORR_W-1:0] corr_cos5_r;
  logic        [TABLE_W-1:0] sin4_r;
  logic        [TABLE_W-1:0] cos4_r;
  logic        [TABLE_W-1:0] sin5_r;
  logic        [TABLE_W-1:0] cos5_r;
  logic        [        1:0] quadrant4_r;
  logic        [        1:0] quadrant5_r;

  // sin(a + d) = sin a + d cos a, cos(a + d) = cos a - d sin a
  always_ff @(posedge i_clk) begin
    corr_sin4_r <= CORR_W'(delta_rad * $signed({1'b0, cos3_r}));
    corr_cos4_r <= CORR_W'(delta_rad * $signed({1'b0, sin3_r}));
    sin4_r      <= sin3_r;
    cos4_r      <= cos3_r;
    quadrant4_r <= quadrant3_r;
    corr_sin5_r <= corr_sin4_r;
    corr_cos5_r <= corr_cos4_r;
    sin5_r      <= sin4_r;
    cos5_r      <= cos4_r;
    quadrant5_r <= quadrant4_r;
  end

  // CORRECTED FIRST QUADRANT
  localparam int unsigned EXT_W = TABLE_W + EXT_SHIFT + 2;
  logic signed [ EXT_W-1:0] sin_ext;
  logic signed [ EXT_W-1:0] cos_ext;
  logic signed [TRIG_W-1:0] sin6_r;
  logic signed [TRIG_W-1:0] cos6_r;
  logic        [       1:0] quadrant6_r;

  // The half-LSB rounding constant sits in the zero bits of the shifted table value
  assign sin_ext = $signed({2'b00, sin5_r, 7'b100_0000}) + EXT_W'(corr_sin5_r >>> 16);
  assign cos_ext = $signed({2'b00, cos5_r, 7'b100_0000}) - EXT_W'(corr_cos5_r >>> 16);

  always_ff @(posedge i_clk) begin
    sin6_r      <= TRIG_W'(sin_ext >>> EXT_SHIFT);
    cos6_r      <= TRIG_W'(cos_ext >>> EXT_SHIFT);
    quadrant6_r <= quadrant5_r;
  end

  // QUADRANT
  logic signed [TRIG_W-1:0] cos7_r;
  logic signed [TRIG_W-1:0] sin7_r;

  always_ff @(posedge i_clk) begin
    unique case (quadrant6_r)
      2'd0: begin
        cos7_r <= cos6_r;
        sin7_r <= sin6_r;
      end
      2'd1: begin
        cos7_r <= -sin6_r;
        sin7_r <= cos6_r;
      end
      2'd2: begin
        cos7_r <= -cos6_r;
        sin7_r <= -sin6_r;
      end
      default: begin
        cos7_r <= sin6_r;
        sin7_r <= -cos6_r;
      end
    endcase
  end

  assign o_cos = cos7_r;
  assign o_sin = sin7_r;

endmodule
