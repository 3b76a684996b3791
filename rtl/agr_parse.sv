// ============================================================================
// agr_parse.sv: streaming PTP header parser
// ============================================================================
module agr_parse
  import agr_pkg::*;
#(
    parameter int MAX_VLAN = 2
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  gmii_word_t              i_word,
    input  logic                    i_sof,
    input  logic                    i_sof_lane4,
    input  logic                    i_data,
    input  widx_t                   i_widx,
    input  logic        [LANES-1:0] i_ctrl_lanes,
    output frame_desc_t             o_desc,
    output logic                    o_hdr_valid,
    output logic                    o_tag_valid
);

  // ==========================================================================
  // Header layout
  // ==========================================================================
  // Every header after the 14-byte Ethernet header is a multiple of four
  // bytes long, so the pointer always sits in lane 2 or 6. Only its bits 7:2
  // are stored, and bits 1:0 of ptp_off read as 2'b10.
  localparam int POINTER_LSB = 2;
  localparam logic [1:0] POINTER_LOW = 2'b10;

  // pointer at a start, in 4-byte units (byte 14 and byte 18)
  localparam logic [7:POINTER_LSB] POINTER_LANE0 = 6'd3;
  localparam logic [7:POINTER_LSB] POINTER_LANE4 = 6'd4;

  // byte offsets from the pointer
  localparam int TYPE_OFFSET = -2;
  localparam int NEXT_TYPE_OFFSET = 2;
  localparam int IPV4_FRAG_OFFSET = 6;
  localparam int IPV4_PROTO_OFFSET = 9;
  localparam int IPV6_NEXT_OFFSET = 6;
  localparam int EXT_NEXT_OFFSET = 0;
  localparam int EXT_LENGTH_OFFSET = 1;
  localparam int UDP_PORT_OFFSET = -6;
  localparam int UDP_LENGTH_OFFSET = -4;
  localparam int UDP_CSUM_OFFSET = -2;

  // pointer steps in 4-byte units
  localparam logic [7:POINTER_LSB] STEP_VLAN = 6'd1;
  localparam logic [7:POINTER_LSB] STEP_UDP = 6'd2;
  localparam logic [7:POINTER_LSB] STEP_IPV6 = 6'd10;
  localparam logic [7:POINTER_LSB] STEP_EXT = 6'd2;

  // field values
  localparam logic [3:0] IPV4_VERSION = 4'd4;
  localparam logic [3:0] IPV4_IHL_MIN = 4'd5;
  localparam logic [7:0] IPV4_FRAG_MASK = 8'h3F;
  localparam logic [7:0] EXT_LENGTH_MAX = 8'd7;
  localparam logic [3:0] PTP_VERSION_2 = 4'd2;
  localparam logic [1:0] EVENT_TYPE_HIGH = 2'b00;

  // length checks, in 17 bits so that no sum wraps
  localparam int SUM_W = 17;
  localparam logic [SUM_W-1:0] PTP_LENGTH_MIN = SUM_W'(PTP_MIN_LENGTH);
  localparam logic [SUM_W-1:0] UDP_HEADER_BYTES = SUM_W'(8);
  localparam logic [SUM_W-1:0] TRAILER_SPAN = SUM_W'(10);
  // POINTER_LOW less TRAILER_SPAN, in 4-byte units
  localparam logic [7:POINTER_LSB] TRAILER_POINTER = 6'd2;

  // Words from one before to six after the pointer's word are decoded. The
  // pointer lane is counted one word up, so negative offsets stay positive.
  localparam int HITS = 8;
  localparam int HEADROOM_LANE2 = 10;
  localparam int HEADROOM_LANE6 = 14;

  // ==========================================================================
  // States
  // ==========================================================================
  // TAG and DONE differ only in bit 0, so hdr_valid decodes from three bits.
  typedef enum logic [3:0] {
    ST_IDLE = 4'd0,
    ST_ETH0 = 4'd1,
    ST_ETH1 = 4'd2,
    ST_ETH2 = 4'd3,
    ST_IPV4 = 4'd4,
    ST_IPV6 = 4'd5,
    ST_HOP  = 4'd6,
    ST_DEST = 4'd7,
    ST_UDP4 = 4'd8,
    ST_UDP6 = 4'd9,
    ST_L2   = 4'd10,
    ST_TAG  = 4'd14,
    ST_DONE = 4'd15
  } state_e;

  state_e                      state_r;
  state_e                      state_nxt;

  // ==========================================================================
  // Descriptor registers
  // ==========================================================================
  // Two fields hold a value of their own until the PTP header arrives:
  // msg_type keeps the IPv4 IHL and seq_id keeps the UDP length.
  class_e                      cls_r;
  class_e                      cls_nxt;
  logic   [          3:0]      msg_type_r;
  logic   [          3:0]      msg_type_nxt;
  logic   [          7:0]      domain_r;
  logic   [          7:0]      domain_nxt;
  logic                        two_step_r;
  logic                        two_step_nxt;
  logic   [         15:0]      seq_id_r;
  logic   [         15:0]      seq_id_nxt;
  logic   [7:POINTER_LSB]      pointer_r;
  logic   [7:POINTER_LSB]      pointer_nxt;
  loff_t                       csum_off_r;
  loff_t                       csum_off_nxt;
  logic                        csum_zero_r;
  logic                        csum_zero_nxt;
  logic                        trailer_r;
  logic                        trailer_nxt;
  logic                        malformed_r;
  logic                        malformed_nxt;
  logic                        type_load;
  logic                        domain_load;
  logic                        seq_load;
  logic                        offsets_load;

  // ==========================================================================
  // Word decode
  // ==========================================================================
  logic   [     WIDX_W:0]      distance;
  logic   [     HITS-1:0]      hits;
  logic                        upper;
  logic   [    LANES-1:0][7:0] lanes;
  logic   [    LANES-1:0][7:0] window;
  logic   [    LANES-1:0][7:0] ptp_view;
  logic                        ptp_upper;

  logic                        in_eth;
  int                          vlans;
  logic   [         15:0]      type_first;
  logic   [         15:0]      type_second;
  logic                        type_first_here;
  logic                        type_second_here;
  logic                        tag_first;
  logic                        tag_second;
  logic                        eth_final;
  logic   [         15:0]      ether_type;

  logic                        frag_here;
  logic   [          7:0]      frag_high;
  logic   [          7:0]      frag_low;
  logic                        frag_set;
  logic                        proto_here;
  logic   [          7:0]      proto_field;
  logic                        ipv6_next_here;
  logic   [          7:0]      ipv6_next_field;
  logic                        ext_here;
  logic   [          7:0]      ext_next_field;
  logic   [          7:0]      ext_length_field;

  logic                        udp_state;
  logic                        port_here;
  logic                        length_here;
  logic                        csum_here;
  logic   [         15:0]      udp_port_field;
  logic   [         15:0]      udp_length_field;
  logic   [         15:0]      udp_csum_field;
  logic   [         15:0]      udp_length;

  logic                        ptp_state;
  logic                        tag_state;
  logic                        first_here;
  logic                        first_bad;
  logic                        decide;
  logic   [         15:0]      msg_length;
  logic                        seq_here;
  logic   [         15:0]      seq_field;
  logic   [    SUM_W-1:0]      trailer_off;
  logic                        trailer_fits;
  logic   [         15:0]      udp_msg_length;
  logic   [    SUM_W-1:0]      udp_room;
  logic                        udp_short;
  logic                        trailer_room_ok;
  logic   [    LANES-1:0]      ctrl_mask;
  logic                        parsing;
  logic                        reject;
  logic   [7:POINTER_LSB]      step;

  // byte OFFSET from the pointer is in this word
  function automatic logic in_word(input logic [HITS-1:0] hit_map, input logic lane6,
                                   input int offset);
    logic [2:0] slot;
    slot = 3'((offset + (lane6 ? HEADROOM_LANE6 : HEADROOM_LANE2)) >> 3);
    return hit_map[slot];
  endfunction

  // byte OFFSET from the pointer's lane
  function automatic logic [7:0] pick(input logic [LANES-1:0][7:0] view, input int offset);
    return view[offset&7];
  endfunction

  function automatic logic is_tag(input logic [15:0] value);
    return (value == ETH_VLAN) || (value == ETH_QINQ);
  endfunction

  function automatic state_e eth_state(input int count);
    case (count)
      0: return ST_ETH0;
      1: return ST_ETH1;
      default: return ST_ETH2;
    endcase
  endfunction

  // word index of i_word minus that of the pointer, plus one
  assign distance = {1'b0, i_widx} - {4'b0, pointer_r[7:3]} + 1'b1;

  always_comb begin
    hits = '0;
    if (distance[WIDX_W:3] == '0) begin
      hits[distance[2:0]] = 1'b1;
    end
  end

  // window[n] is the byte n places after the pointer's lane
  assign upper = pointer_r[2];
  assign lanes = i_word.data;

  always_comb begin
    for (int index = 0; index < LANES; index++) begin
      window[index] = upper ? lanes[(index+6)&7] : lanes[(index+2)&7];
    end
  end

  // ==========================================================================
  // Ethernet type chain
  // ==========================================================================
  // Two type fields can share a word (a tag in lane 0, the next type in lane
  // 4), so the second one is decoded beside the first.
  always_comb begin
    case (state_r)
      ST_ETH0: vlans = 0;
      ST_ETH1: vlans = 1;
      default: vlans = 2;
    endcase
  end

  assign in_eth = (state_r == ST_ETH0) || (state_r == ST_ETH1) || (state_r == ST_ETH2);
  assign type_first = {pick(window, TYPE_OFFSET), pick(window, TYPE_OFFSET + 1)};
  assign type_second = {pick(window, NEXT_TYPE_OFFSET), pick(window, NEXT_TYPE_OFFSET + 1)};
  assign type_first_here = in_eth && in_word(hits, upper, TYPE_OFFSET);
  assign type_second_here = in_word(hits, upper, NEXT_TYPE_OFFSET);
  assign tag_first = is_tag(type_first) && (vlans < MAX_VLAN);
  assign tag_second = is_tag(type_second) && (vlans + 1 < MAX_VLAN);
  assign eth_final = type_first_here && (!tag_first || (type_second_here && !tag_second));
  assign ether_type = tag_first ? type_second : type_first;

  // After a tag in lane 0 the next header starts in lane 6 of the same word.
  // Only its first two bytes can be read in that word, so the view takes the
  // tag into account for them alone.
  assign ptp_upper = upper || (in_eth && tag_first);

  always_comb begin
    ptp_view = window;
    for (int index = PTP_TYPE; index <= PTP_VERSION; index++) begin
      ptp_view[index] = ptp_upper ? lanes[index+6] : lanes[index+2];
    end
  end

  // ==========================================================================
  // IP fields
  // ==========================================================================
  assign frag_here = in_word(hits, upper, IPV4_FRAG_OFFSET);
  assign frag_high = pick(window, IPV4_FRAG_OFFSET);
  assign frag_low = pick(window, IPV4_FRAG_OFFSET + 1);
  assign frag_set = ((frag_high & IPV4_FRAG_MASK) != '0) || (frag_low != '0);
  assign proto_here = in_word(hits, upper, IPV4_PROTO_OFFSET);
  assign proto_field = pick(window, IPV4_PROTO_OFFSET);
  assign ipv6_next_here = in_word(hits, upper, IPV6_NEXT_OFFSET);
  assign ipv6_next_field = pick(window, IPV6_NEXT_OFFSET);
  assign ext_here = in_word(hits, upper, EXT_NEXT_OFFSET);
  assign ext_next_field = pick(window, EXT_NEXT_OFFSET);
  assign ext_length_field = pick(window, EXT_LENGTH_OFFSET);

  // ==========================================================================
  // UDP and PTP fields
  // ==========================================================================
  assign udp_state = (state_r == ST_UDP4) || (state_r == ST_UDP6);
  assign port_here = udp_state && in_word(hits, upper, UDP_PORT_OFFSET);
  assign length_here = udp_state && in_word(hits, upper, UDP_LENGTH_OFFSET);
  assign csum_here = udp_state && in_word(hits, upper, UDP_CSUM_OFFSET);
  assign udp_port_field = {pick(window, UDP_PORT_OFFSET), pick(window, UDP_PORT_OFFSET + 1)};
  assign udp_length_field = {pick(window, UDP_LENGTH_OFFSET), pick(window, UDP_LENGTH_OFFSET + 1)};
  assign udp_csum_field = {pick(window, UDP_CSUM_OFFSET), pick(window, UDP_CSUM_OFFSET + 1)};
  // The length word always comes ahead of the deciding word, since the
  // pointer sits in lane 2 or 6, so the decision reads the kept length.
  assign udp_length = seq_id_r;

  assign ptp_state = udp_state || (state_r == ST_L2) || (eth_final && (ether_type == ETH_PTP));
  assign tag_state = (ptp_state || (state_r == ST_TAG)) && i_data;
  assign first_here = ptp_state && in_word(hits, ptp_upper, PTP_TYPE);
  assign first_bad = (ptp_view[PTP_TYPE][3:2] != EVENT_TYPE_HIGH) ||
      (ptp_view[PTP_VERSION][3:0] != PTP_VERSION_2);
  assign decide = ptp_state && in_word(hits, ptp_upper, PTP_LENGTH);
  assign msg_length = {ptp_view[PTP_LENGTH], ptp_view[PTP_LENGTH+1]};
  assign udp_msg_length = {pick(window, PTP_LENGTH), pick(window, PTP_LENGTH + 1)};
  assign seq_here = in_word(hits, upper, PTP_SEQ_ID);
  assign seq_field = {pick(window, PTP_SEQ_ID), pick(window, PTP_SEQ_ID + 1)};

  // trailer offset = UDP header offset + UDP length - 2
  assign trailer_off = SUM_W'(udp_length) +
      {(SUM_W - POINTER_LSB)'(pointer_r) - (SUM_W - POINTER_LSB)'(TRAILER_POINTER), 2'b00};
  // both trailer bytes inside the saturating position range
  assign trailer_fits = (trailer_off[SUM_W-1:LOFF_W] == '0) && !(&trailer_off[LOFF_W-1:0]);

  // Both UDP length checks share one difference of the kept length and
  // messageLength. In the UDP states no tag is in view, and the lanes are
  // read without the tag shift.
  assign udp_room = SUM_W'(udp_length) - SUM_W'(udp_msg_length);
  assign udp_short = udp_room[SUM_W-1] || (udp_room[SUM_W-2:0] < (SUM_W - 1)'(UDP_HEADER_BYTES));
  assign trailer_room_ok = !udp_room[SUM_W-1] && (udp_room[SUM_W-2:0] >= (SUM_W-1)'(TRAILER_SPAN));

  // Only bytes up to ptp_off+3 decide the class, so in the deciding word the
  // lanes after it may hold the terminate or an error.
  always_comb begin
    ctrl_mask = '1;
    if (decide) begin
      ctrl_mask = ptp_upper ? 8'b0000_0011 : 8'b0011_1111;
    end
  end

  assign parsing = in_eth || udp_state || (state_r == ST_L2) || (state_r == ST_IPV4) ||
      (state_r == ST_IPV6) || (state_r == ST_HOP) || (state_r == ST_DEST);

  // ==========================================================================
  // Next state
  // ==========================================================================
  always_comb begin
    state_nxt     = state_r;
    cls_nxt       = cls_r;
    msg_type_nxt  = '0;
    domain_nxt    = '0;
    two_step_nxt  = two_step_r;
    seq_id_nxt    = '0;
    csum_off_nxt  = '0;
    csum_zero_nxt = csum_zero_r;
    trailer_nxt   = 1'b0;
    malformed_nxt = 1'b0;
    type_load     = 1'b0;
    domain_load   = 1'b0;
    seq_load      = 1'b0;
    offsets_load  = 1'b0;
    step          = '0;
    reject        = 1'b0;

    // header chain
    case (state_r)
      ST_ETH0, ST_ETH1, ST_ETH2: begin
        if (type_first_here) begin
          if (tag_first && !type_second_here) begin
            state_nxt = eth_state(vlans + 1);
            step      = STEP_VLAN;
          end else if (tag_first && tag_second) begin
            state_nxt = eth_state(vlans + 2);
            step      = STEP_VLAN + STEP_VLAN;
          end else begin
            step = tag_first ? STEP_VLAN : '0;
            case (ether_type)
              ETH_PTP: begin
                state_nxt = ST_L2;
              end
              ETH_IPV4: begin
                state_nxt = ST_IPV4;
                msg_type_nxt = ptp_view[0][3:0];
                type_load = 1'b1;
                reject = (ptp_view[0][7:4] != IPV4_VERSION) || (ptp_view[0][3:0] < IPV4_IHL_MIN);
              end
              ETH_IPV6: begin
                state_nxt = ST_IPV6;
              end
              default: begin
                reject = 1'b1;
              end
            endcase
          end
        end
      end

      ST_IPV4: begin
        if (frag_here && frag_set) begin
          reject = 1'b1;
        end
        if (proto_here) begin
          state_nxt = ST_UDP4;
          step      = {2'b00, msg_type_r} + STEP_UDP;
          if (proto_field != IP_PROTO_UDP) begin
            reject = 1'b1;
          end
        end
      end

      ST_IPV6: begin
        if (ipv6_next_here) begin
          case (ipv6_next_field)
            IP_PROTO_UDP: begin
              state_nxt = ST_UDP6;
              step      = STEP_IPV6 + STEP_UDP;
            end
            IP6_HOP_BY_HOP: begin
              state_nxt = ST_HOP;
              step      = STEP_IPV6;
            end
            IP6_DEST_OPTS: begin
              state_nxt = ST_DEST;
              step      = STEP_IPV6;
            end
            default: begin
              reject = 1'b1;
            end
          endcase
        end
      end

      ST_HOP, ST_DEST: begin
        if (ext_here) begin
          step = {2'b00, ext_length_field[2:0], 1'b0} + STEP_EXT;
          if (ext_length_field > EXT_LENGTH_MAX) begin
            reject = 1'b1;
          end
          if (ext_next_field == IP_PROTO_UDP) begin
            state_nxt = ST_UDP6;
            step      = step + STEP_UDP;
          end else if ((ext_next_field == IP6_DEST_OPTS) && (state_r == ST_HOP)) begin
            state_nxt = ST_DEST;
          end else begin
            reject = 1'b1;
          end
        end
      end

      ST_UDP4, ST_UDP6: begin
        if (port_here && (udp_port_field != UDP_PTP_EVENT)) begin
          reject = 1'b1;
        end
        if (length_here) begin
          seq_id_nxt = udp_length_field;
          seq_load   = 1'b1;
        end
        if (csum_here && (state_r == ST_UDP4)) begin
          csum_zero_nxt = (udp_csum_field == '0);
        end
      end

      ST_TAG: begin
        if (!i_data) begin
          state_nxt = ST_DONE;
        end else if (seq_here) begin
          state_nxt  = ST_DONE;
          seq_id_nxt = seq_field;
          seq_load   = 1'b1;
        end
      end

      default: begin
      end
    endcase

    // messageType and versionPTP
    if (first_here) begin
      msg_type_nxt = ptp_view[PTP_TYPE][3:0];
      type_load    = 1'b1;
      if (first_bad) begin
        reject = 1'b1;
      end
    end

    // messageLength decides the class
    if (decide) begin
      state_nxt = ST_TAG;
      seq_id_nxt = '0;
      seq_load = 1'b1;
      offsets_load = 1'b1;
      malformed_nxt = (SUM_W'(msg_length) < PTP_LENGTH_MIN) || (udp_state && udp_short);
      trailer_nxt = (state_r == ST_UDP6) && trailer_fits && trailer_room_ok;
      csum_off_nxt = '0;
      case (state_r)
        ST_UDP4: begin
          cls_nxt      = CLASS_IPV4;
          csum_off_nxt = LOFF_W'({pointer_r, 2'b00});
        end
        ST_UDP6: begin
          cls_nxt = CLASS_IPV6;
          if (trailer_nxt) begin
            csum_off_nxt = trailer_off[LOFF_W-1:0];
          end
        end
        default: begin
          cls_nxt = CLASS_L2;
        end
      endcase
    end

    // domainNumber and twoStepFlag can share the deciding word
    if (tag_state && in_word(hits, ptp_upper, PTP_DOMAIN)) begin
      domain_nxt  = ptp_view[PTP_DOMAIN];
      domain_load = 1'b1;
    end
    if (tag_state && in_word(hits, ptp_upper, PTP_FLAGS)) begin
      two_step_nxt = ptp_view[PTP_FLAGS][TWO_STEP_BIT];
    end

    // a control character or the frame end ahead of the decision
    if (parsing && (!i_data || ((i_ctrl_lanes & ctrl_mask) != '0))) begin
      reject = 1'b1;
    end

    if (reject) begin
      state_nxt = ST_DONE;
      cls_nxt   = CLASS_NONE;
    end

    pointer_nxt = pointer_r + step;

    // new frame
    if (i_sof) begin
      state_nxt     = ST_ETH0;
      cls_nxt       = CLASS_NONE;
      msg_type_nxt  = '0;
      domain_nxt    = '0;
      two_step_nxt  = 1'b0;
      seq_id_nxt    = '0;
      pointer_nxt   = i_sof_lane4 ? POINTER_LANE4 : POINTER_LANE0;
      csum_off_nxt  = '0;
      csum_zero_nxt = 1'b0;
      trailer_nxt   = 1'b0;
      malformed_nxt = 1'b0;
      type_load     = 1'b1;
      domain_load   = 1'b1;
      seq_load      = 1'b1;
      offsets_load  = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      cls_r       <= CLASS_NONE;
      two_step_r  <= 1'b0;
      pointer_r   <= POINTER_LANE0;
      csum_zero_r <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      cls_r       <= cls_nxt;
      two_step_r  <= two_step_nxt;
      pointer_r   <= pointer_nxt;
      csum_zero_r <= csum_zero_nxt;
    end
  end

  // Descriptor fields are data banks. Every one of them is loaded at the
  // start of a frame, and the class and state, which reset clears, tell
  // whether they are valid.
  agr_bank #(
      .WIDTH(4)
  ) u_type_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (type_load),
      .i_d    (msg_type_nxt),
      .o_q    (msg_type_r)
  );

  agr_bank #(
      .WIDTH(8)
  ) u_domain_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (domain_load),
      .i_d    (domain_nxt),
      .o_q    (domain_r)
  );

  agr_bank #(
      .WIDTH(16)
  ) u_seq_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (seq_load),
      .i_d    (seq_id_nxt),
      .o_q    (seq_id_r)
  );

  agr_bank #(
      .WIDTH(LOFF_W + 2)
  ) u_offsets_bank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (offsets_load),
      .i_d    ({csum_off_nxt, trailer_nxt, malformed_nxt}),
      .o_q    ({csum_off_r, trailer_r, malformed_r})
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    o_desc           = '0;
    o_desc.cls       = cls_r;
    o_desc.msg_type  = msg_type_r;
    o_desc.domain    = domain_r;
    o_desc.two_step  = two_step_r;
    o_desc.seq_id    = seq_id_r;
    o_desc.ptp_off   = {pointer_r, POINTER_LOW};
    o_desc.csum_off  = csum_off_r;
    o_desc.csum_zero = csum_zero_r;
    o_desc.trailer   = trailer_r;
    o_desc.malformed = malformed_r;
  end

  assign o_hdr_valid = (state_r == ST_TAG) || (state_r == ST_DONE);
  assign o_tag_valid = (state_r == ST_DONE);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  if ((MAX_VLAN < 0) || (MAX_VLAN > 2)) begin : g_max_vlan_check
    $error("agr_parse supports MAX_VLAN from 0 to 2");
  end

  a_sof_not_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_sof && i_data));

  a_ctrl_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ctrl_lanes & ~i_word.ctrl) == '0);

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r <= ST_L2) || (state_r == ST_TAG) || (state_r == ST_DONE));

  a_tag_after_hdr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tag_valid |-> o_hdr_valid);

  a_class_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_desc.cls != CLASS_NONE) |-> o_hdr_valid);

  a_start_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_sof |=> (!o_hdr_valid && !o_tag_valid && (o_desc.cls == CLASS_NONE)));

  a_hdr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_hdr_valid && !i_sof) |=> (o_hdr_valid && $stable(
      {o_desc.cls, o_desc.msg_type, o_desc.ptp_off, o_desc.csum_off,
                        o_desc.csum_zero, o_desc.trailer, o_desc.malformed}
  )));

  a_tag_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_tag_valid && !i_sof) |=> (o_tag_valid && $stable(
      {o_desc.domain, o_desc.two_step, o_desc.seq_id}
  )));

  // the first byte of the next header always shares the final type's word
  a_l3_in_type_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eth_final |-> in_word(
      hits, ptp_upper, 0
  ));

  // the UDP length is kept before the deciding word
  a_length_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(length_here && decide));

  // the decision needs messageType in the same or an earlier word
  a_decide_after_type :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (decide && !first_here) |-> (state_r != ST_ETH0) && (state_r != ST_ETH1) &&
                   (state_r != ST_ETH2));
`endif

endmodule
