// Fixed delay of DEPTH enabled samples, in flops when small and in one-port SRAM otherwise.
module tba_delay_line #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_en,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  // After an enabled cycle o_data holds the sample pushed DEPTH enables
  // before it. The SRAM version stores sample pairs and alternates one read
  // and one write access, so it needs an odd depth; an even depth takes one
  // flop stage in front.
  localparam bit USE_RAM = (DEPTH * WIDTH > 4096);
  localparam bit PRE_STAGE = USE_RAM && (DEPTH % 2 == 0);
  localparam int unsigned RAM_DELAY = PRE_STAGE ? DEPTH - 1 : DEPTH;
  localparam int unsigned RAM_WORDS = (RAM_DELAY - 1) / 2;
  localparam int unsigned RAM_AW = $clog2(RAM_WORDS);

  if (!USE_RAM) begin : g_flops

    logic [DEPTH-1:0][WIDTH-1:0] shift_r;
    logic [WIDTH-1:0]            out_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        shift_r <= {shift_r[DEPTH-2:0], i_data};
        out_r   <= shift_r[DEPTH-1];
      end
    end

    assign o_data = out_r;

  end else begin : g_ram

    logic [WIDTH-1:0]   stage_in;
    logic               phase_r;
    logic [RAM_AW-1:0]  word_r;
    logic [WIDTH-1:0]   held_r;
    logic               rd_pending_r;
    logic [2*WIDTH-1:0] rd_pair_r;
    logic [2*WIDTH-1:0] ram_rdata;
    logic [2*WIDTH-1:0] pair_now;
    logic [WIDTH-1:0]   out_r;
    logic               ram_we;

    if (PRE_STAGE) begin : g_pre
      logic [WIDTH-1:0] pre_r;
      always_ff @(posedge i_clk) begin
        if (i_en) begin
          pre_r <= i_data;
        end
      end
      assign stage_in = pre_r;
    end else begin : g_direct
      assign stage_in = i_data;
    end

    // Phase 0 reads the oldest pair, phase 1 writes the new pair in its place
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        phase_r      <= 1'b0;
        word_r       <= '0;
        rd_pending_r <= 1'b0;
      end else begin
        rd_pending_r <= i_en && !phase_r;
        if (i_en) begin
          phase_r <= !phase_r;
          if (phase_r) begin
            word_r <= (32'(word_r) == RAM_WORDS - 1) ? '0 : word_r + 1'b1;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !phase_r) begin
        held_r <= stage_in;
      end
      if (rd_pending_r) begin
        rd_pair_r <= ram_rdata;
      end
    end

    assign ram_we = i_en && phase_r;
    assign pair_now = rd_pending_r ? ram_rdata : rd_pair_r;

    tba_ram_sp #(
        .DEPTH(RAM_WORDS),
        .WIDTH(2 * WIDTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (i_en),
        .i_we   (ram_we),
        .i_addr (word_r),
        .i_wdata({stage_in, held_r}),
        .o_rdata(ram_rdata)
    );

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        out_r <= phase_r ? pair_now[WIDTH-1:0] : pair_now[2*WIDTH-1:WIDTH];
      end
    end

    assign o_data = out_r;

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "tba_delay_line: depth %0d too small", DEPTH);
    assert (!USE_RAM || DEPTH >= 7)
    else $fatal(1, "tba_delay_line: depth %0d too small for SRAM", DEPTH);
  end
`endif

endmodule
