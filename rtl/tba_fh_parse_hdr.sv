// Frame header of the first four beats: fields, the eAxC match and the checks of steps 5 to 10.
module tba_fh_parse_hdr
  import tba_pkg::*;
  import tba_fh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_take,   // a beat of the frame is taken
    input logic                    i_head,   // it is one of the first four
    input logic    [          1:0] i_index,  // its index, with i_head
    input logic    [FH_DATA_W-1:0] i_data,
    // the enable and compression settings are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input fh_cfg_t                 i_cfg,    // settings of the frame
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                   o_tagged,
    output logic    [        15:0] o_payload,      // P, as the third beat is taken
    output logic    [        16:0] o_msg_end,      // E + 4 + P
    output logic    [STREAM_W-1:0] o_stream,
    output logic    [         7:0] o_seq_id,
    output logic                   o_filtered,     // step 5
    output logic                   o_bad_ecpri,    // step 6
    output logic                   o_bad_payload,  // step 7: P below 12
    output logic                   o_bad_iq,       // step 8
    output logic                   o_unknown,      // step 9
    output logic                   o_format,       // step 10
    output logic                   o_query_ok,     // fourth beat: steps 5 to 10 pass
    output fh_hdr_t                o_hdr           // fourth beat: the query
);

  localparam logic [7:0] IQ_BYTE = 8'h80;  // E bit set, subsequence 0
  localparam logic [7:0] DIR_BYTE = {1'b1, ORAN_PAYLOAD_VERSION, 4'd0};

  logic [7:0] lane[FH_KEEP_W];

  always_comb begin
    for (int k = 0; k < FH_KEEP_W; k++) lane[k] = i_data[8*k+:8];
  end

  // bits [3:1] of the first eCPRI byte are ignored
  function automatic logic ecpri_bad(input logic [3:0] revision, input logic c_bit,
                                     input logic [7:0] msg_type);
    return (revision != ECPRI_REVISION) || c_bit || (msg_type != ECPRI_MSG_IQ);
  endfunction

  // APPLICATION HEADER FIELDS OF THE FOURTH BEAT
  logic [           15:0] sf_slot_sym;
  logic [            3:0] subframe;
  logic [            5:0] slot;
  logic [SYMBOL_ID_W-1:0] symbol;
  logic                   beat3_format;
  logic                   beat3_iq;
  logic [            7:0] beat3_seq;
  logic [ FRAME_ID_W-1:0] beat3_frame_id;

  logic                   tagged_r;
  logic [           16:0] msg_end_r;
  logic [   STREAM_W-1:0] stream_r;
  logic [            7:0] seq_id_r;
  logic [ FRAME_ID_W-1:0] frame_id_r;
  logic                   filtered_r;
  logic                   bad_ecpri_r;
  logic                   bad_payload_r;
  logic                   bad_iq_r;
  logic                   unknown_r;
  logic                   format_r;

  always_comb begin
    if (tagged_r) begin
      sf_slot_sym    = {lane[4], lane[5]};
      beat3_seq      = lane[0];
      beat3_iq       = (lane[1] != IQ_BYTE);
      beat3_format   = (lane[2] != DIR_BYTE);
      beat3_frame_id = lane[3];
    end else begin
      sf_slot_sym    = {lane[0], lane[1]};
      beat3_seq      = seq_id_r;
      beat3_iq       = 1'b0;
      beat3_format   = 1'b0;
      beat3_frame_id = frame_id_r;
    end
    subframe = sf_slot_sym[15:12];
    slot     = sf_slot_sym[11:6];
    symbol   = sf_slot_sym[5:0];
    if ((subframe >= 4'(N_SUBFRAME)) || (slot != '0) || (symbol >= SYMBOL_ID_W'(SYM_PER_SF_NORM))) begin
      beat3_format = 1'b1;
    end
  end

  // EAXC MATCH, lowest stream first
  logic [  EAXC_W-1:0] pc_id;
  logic [N_STREAM-1:0] eaxc_hit;
  logic [STREAM_W-1:0] hit_stream;

  always_comb begin
    pc_id = tagged_r ? {lane[6], lane[7]} : {lane[2], lane[3]};
    for (int s = 0; s < N_STREAM; s++) begin
      eaxc_hit[s] = i_cfg.eaxc_valid[s] && (((pc_id ^ i_cfg.eaxc[s]) & i_cfg.eaxc_mask) == '0);
    end
    hit_stream = '0;
    for (int s = N_STREAM - 1; s >= 0; s--) begin
      if (eaxc_hit[s]) hit_stream = STREAM_W'(s);
    end
  end

  // FIELD CAPTURE
  logic                  tagged_nxt;
  logic [          15:0] payload_nxt;
  logic [          16:0] msg_end_nxt;
  logic [  STREAM_W-1:0] stream_nxt;
  logic [           7:0] seq_id_nxt;
  logic [FRAME_ID_W-1:0] frame_id_nxt;
  logic                  filtered_nxt;
  logic                  bad_ecpri_nxt;
  logic                  bad_payload_nxt;
  logic                  bad_iq_nxt;
  logic                  unknown_nxt;
  logic                  format_nxt;
  logic [          15:0] ether_type;

  always_comb begin
    tagged_nxt      = tagged_r;
    payload_nxt     = '0;
    msg_end_nxt     = msg_end_r;
    stream_nxt      = stream_r;
    seq_id_nxt      = seq_id_r;
    frame_id_nxt    = frame_id_r;
    filtered_nxt    = filtered_r;
    bad_ecpri_nxt   = bad_ecpri_r;
    bad_payload_nxt = bad_payload_r;
    bad_iq_nxt      = bad_iq_r;
    unknown_nxt     = unknown_r;
    format_nxt      = format_r;
    ether_type      = {lane[4], lane[5]};
    if (i_take && i_head) begin
      case (i_index)
        2'd0: begin
          tagged_nxt = 1'b0;
          filtered_nxt    = i_cfg.mac_check &&
                            ({lane[0], lane[1], lane[2], lane[3], lane[4], lane[5]} != i_cfg.mac);
          bad_ecpri_nxt = 1'b0;
          bad_payload_nxt = 1'b0;
          bad_iq_nxt = 1'b0;
          unknown_nxt = 1'b0;
          format_nxt = 1'b0;
          msg_end_nxt = '0;
        end
        2'd1: begin
          tagged_nxt = (ether_type == ETH_TYPE_VLAN);
          if (ether_type == ETH_TYPE_VLAN) begin
            if (i_cfg.vlan_check && ({lane[6][3:0], lane[7]} != i_cfg.vlan_id)) filtered_nxt = 1'b1;
          end else begin
            if ((ether_type != ETH_TYPE_ECPRI) || i_cfg.vlan_check) filtered_nxt = 1'b1;
            bad_ecpri_nxt = ecpri_bad(lane[6][7:4], lane[6][0], lane[7]);
          end
        end
        2'd2: begin
          if (tagged_r) begin
            if ({lane[0], lane[1]} != ETH_TYPE_ECPRI) filtered_nxt = 1'b1;
            bad_ecpri_nxt = ecpri_bad(lane[2][7:4], lane[2][0], lane[3]);
            payload_nxt   = {lane[4], lane[5]};
          end else begin
            payload_nxt  = {lane[0], lane[1]};
            seq_id_nxt   = lane[4];
            bad_iq_nxt   = (lane[5] != IQ_BYTE);
            format_nxt   = (lane[6] != DIR_BYTE);
            frame_id_nxt = lane[7];
          end
          msg_end_nxt = 17'(payload_nxt) + (tagged_r ? 17'(ETH_HDR_BYTES + VLAN_TAG_BYTES + ECPRI_HDR_BYTES) :
                                                        17'(ETH_HDR_BYTES + ECPRI_HDR_BYTES));
          bad_payload_nxt = (payload_nxt < 16'(MIN_PAYLOAD_BYTES));
          unknown_nxt = (eaxc_hit == '0);
          stream_nxt = hit_stream;
        end
        default: begin
          seq_id_nxt   = beat3_seq;
          frame_id_nxt = beat3_frame_id;
          if (beat3_iq) bad_iq_nxt = 1'b1;
          if (beat3_format) format_nxt = 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tagged_r      <= 1'b0;
      filtered_r    <= 1'b0;
      bad_ecpri_r   <= 1'b0;
      bad_payload_r <= 1'b0;
      bad_iq_r      <= 1'b0;
      unknown_r     <= 1'b0;
      format_r      <= 1'b0;
    end else begin
      tagged_r      <= tagged_nxt;
      filtered_r    <= filtered_nxt;
      bad_ecpri_r   <= bad_ecpri_nxt;
      bad_payload_r <= bad_payload_nxt;
      bad_iq_r      <= bad_iq_nxt;
      unknown_r     <= unknown_nxt;
      format_r      <= format_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    msg_end_r  <= msg_end_nxt;
    stream_r   <= stream_nxt;
    seq_id_r   <= seq_id_nxt;
    frame_id_r <= frame_id_nxt;
  end

  // QUERY OF THE FOURTH BEAT
  assign o_query_ok = !(filtered_r || bad_ecpri_r || bad_payload_r || bad_iq_r || unknown_r ||
                        format_r || beat3_iq || beat3_format);

  always_comb begin
    o_hdr              = '0;
    o_hdr.stream       = stream_r;
    o_hdr.tag.frame_id = beat3_frame_id;
    o_hdr.tag.subframe = subframe;
    o_hdr.tag.symbol   = symbol;
  end

  assign o_tagged      = tagged_r;
  assign o_payload     = payload_nxt;
  assign o_msg_end     = msg_end_r;
  assign o_stream      = stream_r;
  assign o_seq_id      = seq_id_r;
  assign o_filtered    = filtered_r;
  assign o_bad_ecpri   = bad_ecpri_r;
  assign o_bad_payload = bad_payload_r;
  assign o_bad_iq      = bad_iq_r;
  assign o_unknown     = unknown_r;
  assign o_format      = format_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_index_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_take && i_head) |-> !$isunknown(
      i_index
  ))
  else $error("tba_fh_parse_hdr: header beat with an unknown index");

  a_msg_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_take && i_head && (i_index == 2'd2)) |=>
                   (o_msg_end == 17'($past(
      o_payload
  )) + (o_tagged ? 17'd22 : 17'd18)))
  else $error("tba_fh_parse_hdr: message end out of step with the payload size");
`endif

endmodule
