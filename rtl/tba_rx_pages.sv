// Page handling of a receive capture unit: spare pages per stream, page takes, drops and returns.
module tba_rx_pages
  import tba_pkg::*;
  import tba_rx_pkg::*;
#(
    parameter int unsigned PAGES = PAGES_PER_SYM  // pages of one capture
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_flush,
    // page takes
    output logic                                         o_take,
    input  logic                                         i_page_ready,
    input  logic          [               RX_PAGE_W-1:0] i_page,
    // page returns of dropped captures and of a flush
    output logic                                         o_ret_valid,
    output logic          [               RX_PAGE_W-1:0] o_ret_page,
    input  logic                                         i_ret_ready,
    // streams asking for the page of their next part
    input  logic          [                N_STREAM-1:0] i_want,
    // capture samples
    input  logic                                         i_valid,
    input  logic          [                STREAM_W-1:0] i_stream,
    input  logic          [$clog2(PAGES*PAGE_WORDS)-1:0] i_pos,
    output logic                                         o_write,
    output logic          [               RX_PAGE_W-1:0] o_write_page,
    output logic                                         o_drop,
    // finished captures hand their pages on
    input  logic                                         i_done,
    input  logic          [                STREAM_W-1:0] i_done_stream,
    input  logic                                         i_done_keep,
    output rx_page_list_t                                o_done_pages,
    output logic                                         o_busy
);

  localparam int unsigned ADDR_W = $clog2(PAGE_WORDS);
  localparam int unsigned SLOT_W = $clog2(PAGES);
  localparam int unsigned POS_W = SLOT_W + ADDR_W;
  localparam int unsigned N_SLOT = PAGES + 1;  // capture pages and the spare
  localparam int unsigned SPARE = PAGES;

  typedef logic [PAGES-1:0][RX_PAGE_W-1:0] slot_pages_t;

  // STREAM STATE
  logic        [N_STREAM-1:0]                lost_r;
  slot_pages_t [N_STREAM-1:0]                pages_r;
  logic        [N_STREAM-1:0][    PAGES-1:0] held_r;  // slots holding pages of the open capture
  logic        [N_STREAM-1:0][RX_PAGE_W-1:0] spare_r;
  logic        [N_STREAM-1:0]                spare_valid_r;
  logic        [N_STREAM-1:0]                want_r;
  logic        [N_STREAM-1:0][   N_SLOT-1:0] ret_r;  // slots owing a return

  logic        [N_STREAM-1:0]                lost_nxt;
  slot_pages_t [N_STREAM-1:0]                pages_nxt;
  logic        [N_STREAM-1:0][    PAGES-1:0] held_nxt;
  logic        [N_STREAM-1:0][RX_PAGE_W-1:0] spare_nxt;
  logic        [N_STREAM-1:0]                spare_valid_nxt;
  logic        [N_STREAM-1:0]                want_nxt;
  logic        [N_STREAM-1:0][   N_SLOT-1:0] ret_nxt;

  // PAGE TAKES
  // Round robin over the streams that want a page and have room for it.
  logic        [N_STREAM-1:0]                take_req;
  logic        [STREAM_W-1:0]                take_rr_r;
  logic        [STREAM_W-1:0]                take_stream;
  logic                                      take_any;
  logic                                      take;

  always_comb begin
    for (int s = 0; s < N_STREAM; s++) begin
      take_req[s] = want_r[s] && !spare_valid_r[s] && !ret_r[s][SPARE];
    end
    take_any    = 1'b0;
    take_stream = '0;
    for (int off = N_STREAM - 1; off >= 0; off--) begin
      if (take_req[STREAM_W'(32'(take_rr_r)+off)]) begin
        take_any    = 1'b1;
        take_stream = STREAM_W'(32'(take_rr_r) + off);
      end
    end
  end

  // No transfer is made while the unit is in reset
  assign take   = i_rst_n && i_page_ready && take_any && !i_flush;
  assign o_take = take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_rr_r <= '0;
    end else if (take) begin
      take_rr_r <= take_stream + 1'b1;
    end
  end

  // RETURN PICK
  // The lowest stream with a slot owing a return, and in it the lowest slot.
  logic [ N_STREAM-1:0]                stream_owes;
  logic [ N_STREAM-1:0][     SLOT_W:0] owed_slot;
  logic [ N_STREAM-1:0][RX_PAGE_W-1:0] owed_page;
  logic                                ret_any;
  logic [ STREAM_W-1:0]                ret_stream;
  logic                                ret_load;
  logic [ N_STREAM-1:0][   N_SLOT-1:0] ret_taken;
  logic                                ret_valid_r;
  logic [RX_PAGE_W-1:0]                ret_page_r;

  always_comb begin
    for (int s = 0; s < N_STREAM; s++) begin
      stream_owes[s] = ret_r[s] != '0;
      owed_slot[s]   = '0;
      for (int slot = N_SLOT - 1; slot >= 0; slot--) begin
        if (ret_r[s][slot]) owed_slot[s] = (SLOT_W + 1)'(slot);
      end
      owed_page[s] = owed_slot[s][SLOT_W] ? spare_r[s] : pages_r[s][owed_slot[s][SLOT_W-1:0]];
    end
    ret_any    = 1'b0;
    ret_stream = '0;
    for (int s = N_STREAM - 1; s >= 0; s--) begin
      if (stream_owes[s]) begin
        ret_any    = 1'b1;
        ret_stream = STREAM_W'(s);
      end
    end
    ret_load  = ret_any && (!ret_valid_r || i_ret_ready);
    ret_taken = '0;
    if (ret_load) ret_taken[ret_stream][owed_slot[ret_stream]] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else if (ret_load) begin
      ret_valid_r <= 1'b1;
    end else if (i_ret_ready) begin
      ret_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ret_load) begin
      ret_page_r <= owed_page[ret_stream];
    end
  end

  assign o_ret_valid = i_rst_n && ret_valid_r;
  assign o_ret_page  = ret_page_r;

  // SAMPLE
  logic [   SLOT_W-1:0] slot;
  logic                 part_start;
  logic                 first;
  logic                 take_here;
  logic [RX_PAGE_W-1:0] spare_now;
  logic                 spare_ok;
  logic                 lost_before;
  logic                 drop;
  logic                 lost_now;
  logic                 write;

  assign slot         = i_pos[POS_W-1:ADDR_W];
  assign part_start   = i_pos[ADDR_W-1:0] == '0;
  assign first        = i_pos == '0;
  assign take_here    = take && (take_stream == i_stream);

  // A page that arrives in the cycle it is needed is used at once
  assign spare_now    = take_here ? i_page : spare_r[i_stream];
  assign spare_ok     = (spare_valid_r[i_stream] || take_here) && !ret_r[i_stream][{1'b0, slot}];
  assign lost_before  = lost_r[i_stream] && !first;
  assign drop         = i_valid && part_start && !lost_before && !spare_ok;
  assign lost_now     = lost_before || drop;
  assign write        = i_valid && !lost_now;

  assign o_write      = write;
  assign o_write_page = part_start ? spare_now : pages_r[i_stream][slot];
  assign o_drop       = drop;

  // PAGE LIST
  always_comb begin
    o_done_pages = '0;
    if (i_done_keep) begin
      o_done_pages[PAGES-1:0] = pages_r[i_done_stream];
    end
  end

  // NEXT STATE
  // Requests are applied ahead of the sample, so a drop in the same cycle
  // cancels a request of its own stream.
  always_comb begin
    lost_nxt        = lost_r;
    pages_nxt       = pages_r;
    held_nxt        = held_r;
    spare_nxt       = spare_r;
    spare_valid_nxt = spare_valid_r;
    want_nxt        = want_r;
    ret_nxt         = ret_r & ~ret_taken;

    if (take) begin
      spare_nxt[take_stream]       = i_page;
      spare_valid_nxt[take_stream] = 1'b1;
      want_nxt[take_stream]        = 1'b0;
    end

    want_nxt = want_nxt | (i_want & ~spare_valid_nxt);

    if (i_valid) begin
      lost_nxt[i_stream] = lost_now;
      if (write && part_start) begin
        pages_nxt[i_stream][slot] = spare_now;
        held_nxt[i_stream][slot]  = 1'b1;
        spare_valid_nxt[i_stream] = 1'b0;
      end
      if (drop) begin
        ret_nxt[i_stream][PAGES-1:0] = ret_nxt[i_stream][PAGES-1:0] | held_r[i_stream];
        held_nxt[i_stream] = '0;
        want_nxt[i_stream] = 1'b0;
      end
    end

    if (i_done) begin
      lost_nxt[i_done_stream] = 1'b0;
      held_nxt[i_done_stream] = '0;
    end

    // A flush gives back every page the unit holds
    if (i_flush) begin
      for (int st = 0; st < N_STREAM; st++) begin
        ret_nxt[st] = ret_nxt[st] | {spare_valid_r[st], held_r[st]};
      end
      lost_nxt        = '0;
      held_nxt        = '0;
      spare_valid_nxt = '0;
      want_nxt        = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r        <= '0;
      held_r        <= '0;
      spare_valid_r <= '0;
      want_r        <= '0;
      ret_r         <= '0;
    end else begin
      lost_r        <= lost_nxt;
      held_r        <= held_nxt;
      spare_valid_r <= spare_valid_nxt;
      want_r        <= want_nxt;
      ret_r         <= ret_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pages_r <= pages_nxt;
    spare_r <= spare_nxt;
  end

  assign o_busy = (held_r != '0) || (spare_valid_r != '0) || (ret_r != '0) || ret_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_take |-> i_page_ready)
  else $error("tba_rx_pages: take without a ready page");

  a_ret_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ret_valid && !i_ret_ready) |=> (o_ret_valid && $stable(
      o_ret_page
  )))
  else $error("tba_rx_pages: return withdrawn before it was taken");

  a_first_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && first) |-> (held_r[i_stream] == '0))
  else $error("tba_rx_pages: stream %0d capture starts while the last one holds pages", i_stream);

  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (write && part_start) |-> !held_r[i_stream][slot] && !ret_r[i_stream][{1'b0, slot}])
  else
    $error("tba_rx_pages: stream %0d page slot %0d reused while it holds a page", i_stream, slot);

  a_done_pages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_done && i_done_keep) |-> (held_r[i_done_stream] == '1))
  else $error("tba_rx_pages: stream %0d capture finished without all its pages", i_done_stream);

  for (genvar st = 0; st < N_STREAM; st++) begin : g_spare_check
    a_spare_not_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(spare_valid_r[st] && ret_r[st][SPARE]))
    else $error("tba_rx_pages: stream %0d spare taken while its return is owed", st);
  end

  // Every page the unit holds sits in one place only: a spare, a capture
  // slot, a slot owing its return, or the return register.
  function automatic logic pages_distinct();
    logic [RX_N_PAGE-1:0] seen;
    seen = '0;
    for (int st = 0; st < N_STREAM; st++) begin
      for (int sl = 0; sl < N_SLOT; sl++) begin
        logic [RX_PAGE_W-1:0] page;
        logic                 has;
        has  = (sl == SPARE) ? (spare_valid_r[st] || ret_r[st][sl]) : (held_r[st][sl] || ret_r[st][sl]);
        page = (sl == SPARE) ? spare_r[st] : pages_r[st][sl];
        if (has) begin
          if (32'(page) >= RX_N_PAGE || seen[page]) return 1'b0;
          seen[page] = 1'b1;
        end
      end
    end
    if (ret_valid_r) begin
      if (32'(ret_page_r) >= RX_N_PAGE || seen[ret_page_r]) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic census_ok;
  always_comb census_ok = pages_distinct();

  a_unit_census :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) census_ok)
  else $error("tba_rx_pages: a page is held twice inside the unit");

  c_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) drop);
  c_take_at_need :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && part_start && take_here);
`endif

endmodule
