// Single-port RAM wrapper that maps large arrays onto the ASAP7 SRAM macros.
module tba_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [WIDTH-1:0]         i_wdata,
    output logic [WIDTH-1:0]         o_rdata
);

  // MACRO CHOICE
  localparam int unsigned KIND_FLOPS = 0;
  localparam int unsigned KIND_256X32 = 1;
  localparam int unsigned KIND_256X34 = 2;
  localparam int unsigned KIND_2048X39 = 3;
  localparam int unsigned KIND_128X64 = 4;
  localparam int unsigned KIND_256X256 = 5;
  localparam int unsigned KIND_64X256 = 6;

  // SHAPE CHOICE
  // These functions run at elaboration only, so their lines are kept out of
  // the coverage count.
  /*verilator coverage_off*/
  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      KIND_256X32:  return 32;
      KIND_256X34:  return 34;
      KIND_2048X39: return 39;
      KIND_128X64:  return 64;
      default:      return 256;
    endcase
  endfunction

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      KIND_2048X39: return 2048;
      KIND_128X64:  return 128;
      KIND_64X256:  return 64;
      default:      return 256;
    endcase
  endfunction

  // The macro shape with the least capacity wins, then the one with fewer macros
  function automatic int unsigned pick_kind();
    int unsigned best_kind;
    longint unsigned best_bits;
    int unsigned best_count;
    if (DEPTH * WIDTH <= 4096) return KIND_FLOPS;
    best_kind = KIND_256X256;
    best_bits = '1;
    best_count = '1;
    for (int unsigned kind = KIND_256X32; kind <= KIND_64X256; kind++) begin
      int unsigned cols;
      int unsigned rows;
      longint unsigned bits;
      cols = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
      rows = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
      bits = longint'(cols) * rows * macro_width(kind) * macro_depth(kind);
      if (bits < best_bits || (bits == best_bits && cols * rows < best_count)) begin
        best_kind = kind;
        best_bits = bits;
        best_count = cols * rows;
      end
    end
    return best_kind;
  endfunction
  /*verilator coverage_on*/

  localparam int unsigned KIND = pick_kind();
  localparam int unsigned MACRO_W = macro_width(KIND);
  localparam int unsigned MACRO_D = macro_depth(KIND);
  localparam int unsigned MACRO_AW = $clog2(MACRO_D);
  localparam int unsigned N_COL = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned N_ROW = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned ROW_W = (N_ROW > 1) ? $clog2(N_ROW) : 1;
  localparam int unsigned PAD_W = N_COL * MACRO_W;
  localparam int unsigned PAD_ROWS_W = (1 << ROW_W) * PAD_W;

  if (KIND == KIND_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macro

    logic [N_ROW-1:0][PAD_W-1:0] row_rdata;
    logic [PAD_W-1:0]            wdata_pad;
    logic [ROW_W-1:0]            row_sel;
    logic [MACRO_AW-1:0]         macro_addr;

    assign wdata_pad = PAD_W'(i_wdata);
    assign macro_addr = i_addr[MACRO_AW-1:0];

    if (N_ROW > 1) begin : g_rows
      assign row_sel = ROW_W'(i_addr >> MACRO_AW);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    for (genvar row = 0; row < N_ROW; row++) begin : g_row
      logic row_ce;
      assign row_ce = i_en && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < N_COL; col++) begin : g_col
        logic [MACRO_W-1:0] col_rdata;
        logic [MACRO_W-1:0] col_wdata;

        assign col_wdata = wdata_pad[col*MACRO_W+:MACRO_W];
        assign row_rdata[row][col*MACRO_W+:MACRO_W] = col_rdata;

        if (KIND == KIND_256X32) begin : g_m
          fakeram7_256x32 u_macro (
              .rd_out (col_rdata),
              .addr_in(macro_addr),
              .we_in  (i_we),
              .wd_in  (col_wdata),
              .clk    (i_clk),
              .ce_in  (row_ce)
          );
        end else if (KIND == KIND_256X34) begin : g_m
          fakeram7_256x34 u_macro (
              .rd_out (col_rdata),
              .addr_in(macro_addr),
              .we_in  (i_we),
              .wd_in  (col_wdata),
              .clk    (i_clk),
              .ce_in  (row_ce)
          );
        end else if (KIND == KIND_2048X39) begin : g_m
          fakeram7_2048x39 u_macro (
              .rd_out (col_rdata),
              .addr_in(macro_addr),
              .we_in  (i_we),
              .wd_in  (col_wdata),
              .clk    (i_clk),
              .ce_in  (row_ce)
          );
        end else if (KIND == KIND_128X64) begin : g_m
          fakeram7_128x64 u_macro (
              .rd_out (col_rdata),
              .addr_in(macro_addr),
              .we_in  (i_we),
              .wd_in  (col_wdata),
              .clk    (i_clk),
              .ce_in  (row_ce)
          );
        end else if (KIND == KIND_64X256) begin : g_m
          fakeram7_64x256 u_macro (
              .rd_out (col_rdata),
              .addr_in(macro_addr),
              .we_in  (i_we),
              .wd_in  (col_wdata),
              .clk    (i_clk),
              .ce_in  (row_ce)
          );
        end else begin : g_m
          fakeram7_256x256 u_macro (
              .rd_out (col_rdata),
              .addr_in(macro_addr),
              .we_in  (i_we),
              .wd_in  (col_wdata),
              .clk    (i_clk),
              .ce_in  (row_ce)
          );
        end
      end
    end

    if (N_ROW > 1) begin : g_row_mux
      logic [(1<<ROW_W)-1:0][PAD_W-1:0] row_rdata_pad;
      logic [ROW_W-1:0]                 row_sel_r;

      // Row select follows the read data by one cycle
      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          row_sel_r <= row_sel;
        end
      end

      assign row_rdata_pad = PAD_ROWS_W'(row_rdata);
      assign o_rdata = row_rdata_pad[row_sel_r][WIDTH-1:0];
    end else begin : g_row_direct
      assign o_rdata = row_rdata[0][WIDTH-1:0];
    end

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && WIDTH >= 1)
    else $fatal(1, "tba_ram_sp: bad shape %0d x %0d", DEPTH, WIDTH);
  end

  // The wrapper has no reset, so the first edge, before any reset has taken
  // effect in the enabling logic, is not checked. The flag exists only in
  // simulation.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  a_addr_range :
  assert property (@(posedge i_clk) (started_r && i_en) |-> (32'(i_addr) < DEPTH))
  else $error("tba_ram_sp: address %0d beyond depth %0d", i_addr, DEPTH);
`endif

endmodule
