// Earliest-deadline choice of the next IFFT job, pipelined over two stages.
module tba_sched_edf
  import tba_pkg::*;
#(
    parameter int unsigned TIME_W = $bits(cyc_t)
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic    [N_CAR-1:0][N_SEQ-1:0][ N_ANT-1:0] i_wait,        // job waits for its start
    input  logic    [N_CAR-1:0][SEQ_W-1:0]             i_next_seq,    // oldest table position
    input  logic    [N_CAR-1:0][N_SEQ-1:0][TIME_W-1:0] i_t_start,
    output logic                                       o_head_valid,
    output job_id_t                                    o_head
);

  localparam int unsigned ANT_W = $clog2(N_ANT);

  typedef logic [TIME_W-1:0] tm_t;

  function automatic logic tm_before(tm_t a, tm_t b);
    return $signed(a - b) < 0;
  endfunction

  // STAGE 1: oldest waiting symbol and lowest antenna per carrier
  logic [N_CAR-1:0]                       cand_valid;
  logic [N_CAR-1:0][SEQ_W-1:0]            cand_seq;
  logic [N_CAR-1:0][ANT_W-1:0]            cand_ant;
  logic [N_CAR-1:0]                       cand_valid_r;
  logic [N_CAR-1:0][ANT_W-1:0]            cand_ant_r;
  logic [N_CAR-1:0][SEQ_W-1:0]            cand_seq_r;
  tm_t  [N_CAR-1:0]                       cand_t_r;

  // Positions from the next write slot onwards go from oldest to newest
  logic [N_CAR-1:0][N_SEQ-1:0][SEQ_W-1:0] age_seq;

  always_comb begin
    for (int car = 0; car < N_CAR; car++) begin
      for (int age = 0; age < N_SEQ; age++) begin
        age_seq[car][age] = i_next_seq[car] + SEQ_W'(age);
      end
    end
  end

  always_comb begin
    for (int car = 0; car < N_CAR; car++) begin
      cand_valid[car] = 1'b0;
      cand_seq[car]   = '0;
      cand_ant[car]   = '0;
      for (int age = N_SEQ - 1; age >= 0; age--) begin
        if (|i_wait[car][age_seq[car][age]]) begin
          cand_valid[car] = 1'b1;
          cand_seq[car]   = age_seq[car][age];
          for (int ant = N_ANT - 1; ant >= 0; ant--) begin
            if (i_wait[car][age_seq[car][age]][ant]) begin
              cand_ant[car] = ANT_W'(ant);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= '0;
    end else begin
      cand_valid_r <= cand_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int car = 0; car < N_CAR; car++) begin
      cand_seq_r[car] <= cand_seq[car];
      cand_ant_r[car] <= cand_ant[car];
      cand_t_r[car]   <= i_t_start[car][cand_seq[car]];
    end
  end

  // STAGE 2: earlier start wins, a tie goes to the lower stream
  logic    pick_car1;
  logic    head_valid_r;
  job_id_t head_r;

  // Streams 2a and 2a'+1: carrier 0 has the lower number when a <= a'
  assign pick_car1 = cand_valid_r[1] && (!cand_valid_r[0] || tm_before(
      cand_t_r[1], cand_t_r[0]
  ) || ((cand_t_r[1] == cand_t_r[0]) && (cand_ant_r[1] < cand_ant_r[0])));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else begin
      head_valid_r <= |cand_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_car1) begin
      head_r.stream <= {cand_ant_r[1], 1'b1};
      head_r.seq    <= cand_seq_r[1];
    end else begin
      head_r.stream <= {cand_ant_r[0], 1'b0};
      head_r.seq    <= cand_seq_r[0];
    end
  end

  assign o_head_valid = head_valid_r;
  assign o_head = head_r;

  // ASSERTIONS
`ifndef SYNTHESIS
`ifndef FORMAL
  a_head_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_valid |-> !$isunknown(o_head))
  else $error("tba_sched_edf: head unknown");
`endif
`endif

endmodule
