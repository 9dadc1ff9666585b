// Pipelined CORDIC that turns a peak sample into its excess over the threshold at the peak phase.
module tba_cfr_cordic
  import tba_pkg::*;
#(
    parameter int unsigned ITER = 12
) (
    input  logic               i_clk,
    input  cplx16_t            i_x,
    input  logic        [21:0] i_ka,        // K A, four times s2.13 units, at the excess stage
    output logic signed [19:0] o_cancel_i,  // (|x| - A) e^(j phase), 2^-15 units
    output logic signed [19:0] o_cancel_q
);

  localparam int unsigned W = 22;
  localparam int unsigned GUARD = 2;
  localparam logic [15:0] INV_K2_Q16 = 16'd24166;  // 1 / K^2 for K = 1.64676
  localparam int unsigned SCALE_PART_W = W + 8;

  // Vectoring rotates x onto the positive real axis and keeps the direction
  // of every micro-rotation; rotating (|x| - A, 0) back through the same
  // directions restores the phase, so no angle is ever formed.

  // PRE-ROTATION
  logic signed [   W-1:0] vec_i_r[ITER+1];
  logic signed [   W-1:0] vec_q_r[ITER+1];
  logic        [  ITER:0] flip_r;
  logic        [ITER-1:0] dir_r  [ITER+1];

  always_ff @(posedge i_clk) begin
    logic signed [W-1:0] in_i;
    logic signed [W-1:0] in_q;
    in_i = W'(i_x.i) <<< GUARD;
    in_q = W'(i_x.q) <<< GUARD;
    flip_r[0]  <= in_i < 0;
    vec_i_r[0] <= (in_i < 0) ? -in_i : in_i;
    vec_q_r[0] <= (in_i < 0) ? -in_q : in_q;
    dir_r[0]   <= '0;
  end

  // VECTORING
  for (genvar k = 0; k < ITER; k++) begin : g_vec
    always_ff @(posedge i_clk) begin
      logic up;
      up = vec_q_r[k] >= 0;
      vec_i_r[k+1] <= up ? vec_i_r[k] + (vec_q_r[k] >>> k) : vec_i_r[k] - (vec_q_r[k] >>> k);
      vec_q_r[k+1] <= up ? vec_q_r[k] - (vec_i_r[k] >>> k) : vec_q_r[k] + (vec_i_r[k] >>> k);
      flip_r[k+1] <= flip_r[k];
      dir_r[k+1] <= dir_r[k];
      dir_r[k+1][k] <= up;
    end
  end

  // EXCESS AND GAIN CORRECTION
  // The gain product is split by the bytes of 1 / K^2 over two cycles
  logic signed [           W-1:0] excess_r;
  logic        [SCALE_PART_W-1:0] scaled_hi_r;
  logic        [SCALE_PART_W-1:0] scaled_lo_r;
  logic        [          W+15:0] scaled2_r;
  logic        [        ITER-1:0] dir_e_r     [3];
  logic        [             2:0] flip_e_r;

  always_ff @(posedge i_clk) begin
    logic signed [W:0] diff;
    diff = {vec_i_r[ITER][W-1], vec_i_r[ITER]} - $signed({1'b0, i_ka});
    excess_r    <= (diff < 0) ? '0 : W'(diff);
    scaled_hi_r <= SCALE_PART_W'(excess_r) * SCALE_PART_W'(INV_K2_Q16[15:8]);
    scaled_lo_r <= SCALE_PART_W'(excess_r) * SCALE_PART_W'(INV_K2_Q16[7:0]);
    scaled2_r   <= ((W + 16)'(scaled_hi_r) << 8) + (W + 16)'(scaled_lo_r);
    dir_e_r[0]  <= dir_r[ITER];
    dir_e_r[1]  <= dir_e_r[0];
    dir_e_r[2]  <= dir_e_r[1];
    flip_e_r[0] <= flip_r[ITER];
    flip_e_r[1] <= flip_e_r[0];
    flip_e_r[2] <= flip_e_r[1];
  end

  // ROTATION
  logic signed [   W-1:0] rot_i_r    [ITER+1];
  logic signed [   W-1:0] rot_q_r    [ITER+1];
  logic        [  ITER:0] rot_flip_r;
  logic        [ITER-1:0] rot_dir_r  [ITER+1];

  assign rot_i_r[0] = W'(scaled2_r >> 16);
  assign rot_q_r[0] = '0;
  assign rot_flip_r[0] = flip_e_r[2];
  assign rot_dir_r[0] = dir_e_r[2];

  for (genvar k = 0; k < ITER; k++) begin : g_rot
    always_ff @(posedge i_clk) begin
      logic up;
      up = rot_dir_r[k][k];
      rot_i_r[k+1]    <= up ? rot_i_r[k] - (rot_q_r[k] >>> k) : rot_i_r[k] + (rot_q_r[k] >>> k);
      rot_q_r[k+1]    <= up ? rot_q_r[k] + (rot_i_r[k] >>> k) : rot_q_r[k] - (rot_i_r[k] >>> k);
      rot_flip_r[k+1] <= rot_flip_r[k];
      rot_dir_r[k+1]  <= rot_dir_r[k];
    end
  end

  // POST-ROTATION
  logic signed [19:0] out_i_r;
  logic signed [19:0] out_q_r;

  always_ff @(posedge i_clk) begin
    out_i_r <= 20'(rot_flip_r[ITER] ? -rot_i_r[ITER] : rot_i_r[ITER]);
    out_q_r <= 20'(rot_flip_r[ITER] ? -rot_q_r[ITER] : rot_q_r[ITER]);
  end

  assign o_cancel_i = out_i_r;
  assign o_cancel_q = out_q_r;

endmodule
