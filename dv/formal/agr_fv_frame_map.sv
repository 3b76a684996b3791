// ============================================================================
// agr_fv_frame_map.sv: reference frame positions and declared fields
// ============================================================================
module agr_fv_frame_map
  import agr_pkg::*;
#(
    parameter int MAX_VLAN = 2,
    parameter bit FIELDS   = 1'b1,
    parameter int MIN_GAP  = -1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  gmii_word_t             i_word,
    output logic                   o_legal,
    output logic       [LANES-1:0] o_frame_lanes,
    output logic       [LANES-1:0] o_term_lanes,
    output logic       [LANES-1:0] o_late_lanes,
    output logic       [LANES-1:0] o_field_lanes,
    output logic       [LANES-1:0] o_csum_lanes,
    output logic                   o_csum_accept
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int POS_W = 12;
  localparam int WIDE_W = 17;
  localparam int BYTE_W = 8;
  localparam logic [POS_W-1:0] ETH_TYPE_POS = POS_W'(12);
  localparam logic [POS_W-1:0] FIRST_FIELD = POS_W'(14 + PTP_FLAGS);
  localparam logic [POS_W-1:0] LOFF_LAST = POS_W'(2047);

  typedef logic [POS_W-1:0] pos_t;

  typedef enum logic [2:0] {
    S_ETH  = 3'd0,
    S_IPV4 = 3'd1,
    S_IPV6 = 3'd2,
    S_EXT  = 3'd3,
    S_UDP  = 3'd4,
    S_PTP  = 3'd5,
    S_DONE = 3'd6,
    S_FAIL = 3'd7
  } stage_e;

  typedef enum logic [1:0] {
    KIND_L2   = 2'd0,
    KIND_IPV4 = 2'd1,
    KIND_IPV6 = 2'd2
  } kind_e;

  typedef struct packed {
    stage_e      stage;
    kind_e       kind;
    logic [1:0]  tags;
    pos_t        eth_pos;
    pos_t        ip_pos;
    pos_t        ext_pos;
    logic [7:0]  next_header;
    logic        dest_ok;
    pos_t        udp_pos;
    logic [15:0] udp_length;
    pos_t        hdr_pos;
    logic [15:0] msg_length;
    logic        bad;
    logic [7:0]  prev;
  } parse_t;

  // ==========================================================================
  // Byte parser, written from the recognized layouts
  // ==========================================================================
  function automatic parse_t parse_byte(parse_t state, pos_t index, logic [7:0] value,
                                        logic is_ctrl);
    parse_t        next;
    logic   [15:0] pair;
    pos_t          ext_end;
    next      = state;
    next.prev = value;
    pair      = {state.prev, value};
    ext_end   = state.ext_pos + pos_t'({value[2:0], 3'b000}) + pos_t'(8);
    // any control character up to the end of messageLength disqualifies
    if (is_ctrl && state.stage != S_DONE) next.bad = 1'b1;
    unique case (state.stage)
      S_ETH: begin
        if (index == state.eth_pos + pos_t'(1)) begin
          if ((int'(state.tags) < MAX_VLAN) && (pair == ETH_VLAN || pair == ETH_QINQ)) begin
            next.tags    = state.tags + 2'd1;
            next.eth_pos = state.eth_pos + pos_t'(4);
          end else if (pair == ETH_PTP) begin
            next.kind    = KIND_L2;
            next.hdr_pos = index + pos_t'(1);
            next.stage   = S_PTP;
          end else if (pair == ETH_IPV4) begin
            next.kind   = KIND_IPV4;
            next.ip_pos = index + pos_t'(1);
            next.stage  = S_IPV4;
          end else if (pair == ETH_IPV6) begin
            next.kind   = KIND_IPV6;
            next.ip_pos = index + pos_t'(1);
            next.stage  = S_IPV6;
          end else begin
            next.stage = S_FAIL;
          end
        end
      end
      S_IPV4: begin
        if (index == state.ip_pos) begin
          if (value[7:4] != 4'd4 || value[3:0] < 4'd5) next.stage = S_FAIL;
          next.udp_pos = state.ip_pos + pos_t'({value[3:0], 2'b00});
        end
        if (index == state.ip_pos + pos_t'(6) && (value & 8'h3F) != 8'h00) next.stage = S_FAIL;
        if (index == state.ip_pos + pos_t'(7) && value != 8'h00) next.stage = S_FAIL;
        if (index == state.ip_pos + pos_t'(9)) begin
          next.stage = (value == IP_PROTO_UDP) ? S_UDP : S_FAIL;
        end
      end
      S_IPV6: begin
        if (index == state.ip_pos + pos_t'(6)) begin
          next.ext_pos = state.ip_pos + pos_t'(40);
          next.udp_pos = state.ip_pos + pos_t'(40);
          if (value == IP_PROTO_UDP) begin
            next.stage = S_UDP;
          end else if (value == IP6_HOP_BY_HOP) begin
            next.dest_ok = 1'b1;
            next.stage   = S_EXT;
          end else if (value == IP6_DEST_OPTS) begin
            next.dest_ok = 1'b0;
            next.stage   = S_EXT;
          end else begin
            next.stage = S_FAIL;
          end
        end
      end
      S_EXT: begin
        if (index == state.ext_pos) next.next_header = value;
        if (index == state.ext_pos + pos_t'(1)) begin
          next.ext_pos = ext_end;
          next.udp_pos = ext_end;
          if (value > 8'd7) begin
            next.stage = S_FAIL;
          end else if (state.next_header == IP_PROTO_UDP) begin
            next.stage = S_UDP;
          end else if (state.next_header == IP6_DEST_OPTS && state.dest_ok) begin
            next.dest_ok = 1'b0;
          end else begin
            next.stage = S_FAIL;
          end
        end
      end
      S_UDP: begin
        if (index == state.udp_pos + pos_t'(3) && pair != UDP_PTP_EVENT) next.stage = S_FAIL;
        if (index == state.udp_pos + pos_t'(5)) next.udp_length = pair;
        if (index == state.udp_pos + pos_t'(7)) begin
          next.hdr_pos = state.udp_pos + pos_t'(8);
          next.stage   = S_PTP;
        end
      end
      S_PTP: begin
        if (index == state.hdr_pos && value[3:0] > 4'd3) next.stage = S_FAIL;
        if (index == state.hdr_pos + pos_t'(1) && value[3:0] != 4'd2) next.stage = S_FAIL;
        if (index == state.hdr_pos + pos_t'(3)) begin
          next.msg_length = pair;
          next.stage      = S_DONE;
        end
      end
      default: ;
    endcase
    return next;
  endfunction

  function automatic logic accepted(parse_t state);
    return state.stage == S_DONE && !state.bad;
  endfunction

  // declared fields of an accepted header
  function automatic logic in_field(parse_t state, pos_t index, logic lane4);
    logic [WIDE_W-1:0] trailer;
    logic [WIDE_W-1:0] needed;
    logic              trailer_ok;
    logic              hit;
    trailer = WIDE_W'(state.udp_pos) + WIDE_W'(state.udp_length) - WIDE_W'(2);
    needed = WIDE_W'(state.msg_length) + WIDE_W'(10);
    trailer_ok = state.kind == KIND_IPV6 && WIDE_W'(state.udp_length) >= needed &&
        trailer + WIDE_W'(1) + WIDE_W'({lane4, 2'b00}) <= WIDE_W'(LOFF_LAST);
    hit = index >= state.hdr_pos + pos_t'(PTP_FLAGS) &&
        index <= state.hdr_pos + pos_t'(PTP_CORR + PTP_CORR_BYTES - 1);
    hit = hit || (index >= state.hdr_pos + pos_t'(PTP_ORIGIN) &&
                  index <= state.hdr_pos + pos_t'(PTP_ORIGIN + PTP_ORIGIN_BYTES - 1));
    hit = hit || (trailer_ok && (WIDE_W'(index) == trailer ||
                                 WIDE_W'(index) == trailer + WIDE_W'(1)));
    return accepted(state) && hit;
  endfunction

  // The UDP/IPv4 checksum precedes the PTP header, so it is flagged here and
  // confirmed one word later, when the header through messageLength is in.
  function automatic logic in_csum(parse_t state, pos_t index);
    return state.kind == KIND_IPV4 && !state.bad &&
        (state.stage == S_UDP || state.stage == S_PTP || state.stage == S_DONE) &&
        (index == state.udp_pos + pos_t'(6) || index == state.udp_pos + pos_t'(7));
  endfunction

  function automatic parse_t parse_reset();
    parse_t state;
    state         = '0;
    state.stage   = S_ETH;
    state.eth_pos = ETH_TYPE_POS;
    return state;
  endfunction

  // ==========================================================================
  // Word decode
  // ==========================================================================
  logic               open_r;
  logic               lane4_r;
  widx_t              widx_r;
  logic               over_r;
  parse_t             parse_r;
  parse_t             parse_nxt;

  logic   [LANES-1:0] start_lanes;
  logic   [LANES-1:0] term_chars;
  logic               sof;
  logic               sof_lane4;
  logic               data_word;
  logic   [LANES-1:0] region;
  logic               term_seen;
  pos_t               index       [LANES];
  logic               first_lanes;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      start_lanes[lane] = i_word.ctrl[lane] && i_word.data[BYTE_W*lane+:BYTE_W] == CH_START;
      term_chars[lane]  = i_word.ctrl[lane] && i_word.data[BYTE_W*lane+:BYTE_W] == CH_TERM;
    end
  end

  assign sof         = start_lanes[0] || start_lanes[4];
  assign sof_lane4   = start_lanes[4];
  assign data_word   = open_r && !sof;
  assign first_lanes = lane4_r && widx_r == '0;

  // frame bytes up to the terminate
  always_comb begin
    region        = '0;
    o_term_lanes  = '0;
    o_frame_lanes = '0;
    o_late_lanes  = '0;
    term_seen     = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      index[lane]  = pos_t'({widx_r, 3'(lane)}) - pos_t'({lane4_r, 2'b00});
      region[lane] = data_word && !(first_lanes && lane < 4);
      if (region[lane] && !term_seen) begin
        if (term_chars[lane]) begin
          o_term_lanes[lane] = 1'b1;
          term_seen          = 1'b1;
        end else begin
          o_frame_lanes[lane] = 1'b1;
          o_late_lanes[lane]  = over_r || index[lane] >= FIRST_FIELD;
        end
      end
    end
  end

  // ==========================================================================
  // Fields
  // ==========================================================================
  always_comb begin
    parse_nxt     = parse_r;
    o_field_lanes = '0;
    o_csum_lanes  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (o_frame_lanes[lane] && !over_r) begin
        parse_nxt =
            parse_byte(parse_nxt, index[lane], i_word.data[BYTE_W*lane+:BYTE_W], i_word.ctrl[lane]);
        o_field_lanes[lane] = FIELDS && in_field(parse_nxt, index[lane], lane4_r);
        o_csum_lanes[lane] = FIELDS && in_csum(parse_nxt, index[lane]);
      end
    end
    if (sof) parse_nxt = parse_reset();
  end

  // checksum of the frame in the previous word, with this word's header bytes
  assign o_csum_accept = sof ? accepted(parse_r) : accepted(parse_nxt);

  // ==========================================================================
  // Legal 25GMII
  // ==========================================================================
  logic             after_lane4_r;
  logic [      1:0] gap_r;
  logic [LANES-1:0] seq_data;
  logic [LANES-1:0] data_lanes;

  // lanes that may carry data: preamble, frame bytes and ordered-set data
  always_comb begin
    seq_data = '0;
    if (i_word.ctrl[0] && i_word.data[7:0] == CH_SEQ) seq_data[3:1] = '1;
    if (i_word.ctrl[4] && i_word.data[39:32] == CH_SEQ) seq_data[7:5] = '1;
    data_lanes = o_frame_lanes;
    if (start_lanes[0]) data_lanes[7:1] = '1;
    if (start_lanes[4]) data_lanes[7:5] = '1;
    if (first_lanes && data_word) data_lanes[3:0] = '1;
  end

  always_comb begin
    o_legal = 1'b1;
    // starts in lane 0 or 4 only, one per word
    if ((start_lanes & 8'hEE) != '0 || (start_lanes[0] && start_lanes[4])) o_legal = 1'b0;
    // preamble and SFD are data
    if (start_lanes[0] && i_word.ctrl[7:1] != '0) o_legal = 1'b0;
    if (start_lanes[4] && i_word.ctrl[7:5] != '0) o_legal = 1'b0;
    if (after_lane4_r && i_word.ctrl[3:0] != '0) o_legal = 1'b0;
    // a start word holds no terminate (interframe gap of five or more)
    if (sof && term_chars != '0) o_legal = 1'b0;
    // A negative MIN_GAP admits a start that cuts an open frame. Otherwise
    // every frame ends in a terminate, and MIN_GAP idle words follow it.
    if (MIN_GAP >= 0 && sof && open_r) o_legal = 1'b0;
    if (MIN_GAP > 0 && sof && int'(gap_r) < MIN_GAP) o_legal = 1'b0;
    // outside frames only control characters and ordered-set data
    if ((i_word.ctrl | seq_data | data_lanes) != '1) o_legal = 1'b0;
    // a terminate only ends a frame
    if ((term_chars & ~o_term_lanes) != '0) o_legal = 1'b0;
    // defined control characters only, and only errors inside a frame
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_word.ctrl[lane]) begin
        unique case (i_word.data[BYTE_W*lane+:BYTE_W])
          CH_IDLE, CH_SEQ, CH_START, CH_TERM, CH_ERROR: ;
          default: o_legal = 1'b0;
        endcase
        if (o_frame_lanes[lane] && i_word.data[BYTE_W*lane+:BYTE_W] != CH_ERROR) o_legal = 1'b0;
      end
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r        <= 1'b0;
      lane4_r       <= 1'b0;
      widx_r        <= '0;
      over_r        <= 1'b0;
      after_lane4_r <= 1'b0;
      gap_r         <= '1;
      parse_r       <= parse_reset();
    end else begin
      after_lane4_r <= sof_lane4;
      parse_r       <= parse_nxt;
      if (sof || open_r) gap_r <= '0;
      else if (gap_r != '1) gap_r <= gap_r + 2'd1;
      if (sof) begin
        open_r  <= 1'b1;
        lane4_r <= sof_lane4;
        widx_r  <= '0;
        over_r  <= 1'b0;
      end else if (data_word) begin
        if (term_seen) open_r <= 1'b0;
        if (widx_r == '1) over_r <= 1'b1;
        else widx_r <= widx_r + 1'b1;
      end
    end
  end

endmodule
