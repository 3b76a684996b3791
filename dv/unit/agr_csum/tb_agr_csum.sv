// ============================================================================
// tb_agr_csum.sv: UDP PTP frames against a full checksum
// ============================================================================
module tb_agr_csum;
  import agr_pkg::*;

  localparam int FRAMES = 1200;
  localparam int PREAMBLE_BYTES = 7;
  localparam int FCS_BYTES = 4;
  localparam int ETH_HEADER = 14;
  localparam int VLAN_BYTES = 4;
  localparam int UDP_HEADER = 8;
  localparam int UDP_CSUM = 6;
  localparam int PAD_MAX = 20;
  localparam int MAX_REPORTS = 10;
  localparam int WIDX_LAST = 255;
  localparam int IPV6_HEADER = 40;
  localparam int IPV6_ADDRESSES = 8;
  localparam int IPV6_ADDRESS_BYTES = 32;
  localparam int EXT_UNITS_MAX = 7;
  localparam int MESSAGE_EXTRA_MAX = 20;
  localparam int GAP_MAX = 9;
  localparam int ETH_PAD_MAX = 10;

  typedef byte unsigned bytes_t[$];

  typedef enum int {
    CASE_NORMAL,
    CASE_RX_ZERO,
    CASE_RESULT_ZERO,
    CASE_NOT_IPV4,
    CASE_IPV6,
    CASE_NO_TRAILER
  } case_e;

  typedef struct {
    int          start_word;
    int          start_lane;
    logic        ipv6;
    int          ip_offset;
    int          udp_offset;
    int          trailer_offset;
    frame_desc_t desc;
    logic        cancel;
    tod_ns_t     origin_new;
    int          ready_word;
    corr_t       corr_old;
    // per direction, egress first
    logic        corr_en      [2];
    logic        flags_clr    [2];
    logic        origin_en    [2];
    logic        add_plus     [2];
    logic        add_sub      [2];
    logic        add_asym     [2];
    corr_t       operand      [2];
    asym_t       asym         [2];
    logic [1:0]  wraps        [2];
    corr_t       corr_new     [2];
    bytes_t      edits        [2];
    logic        expect_write [2];
    logic [15:0] expect_value [2];
    logic [15:0] seen         [2];
    int          writes       [2];
  } frame_t;

  // ==========================================================================
  // Unit
  // ==========================================================================
  logic               clk;
  logic               rst_n;
  gmii_word_t  [ 5:1] line;
  widx_t              out_widx;
  logic               out_data;
  logic               out_sof;
  frame_desc_t        desc;
  logic               cancel;
  tod_ns_t            origin_new;
  logic               corr_en      [2];
  logic               flags_clr    [2];
  logic               origin_en    [2];
  corr_t              operand      [2];
  asym_t              asym         [2];
  logic               add_plus     [2];
  logic               add_sub      [2];
  logic               add_asym     [2];
  logic        [ 1:0] corr_wraps   [2];
  logic               corr_old_ones[2];
  corr_t              corr_new     [2];
  logic               csum_write   [2];
  logic        [15:0] csum_value   [2];

  for (genvar unit = 0; unit < 2; unit++) begin : g_unit
    agr_csum #(
        .INGRESS(unit == 1)
    ) dut (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_r3_inverted  (~line[3].data),
        .i_out_widx     (out_widx),
        .i_out_data     (out_data),
        .i_out_sof      (out_sof),
        .i_out_sof_r    (out_sof),
        .i_desc         (desc),
        .i_corr_en      (corr_en[unit]),
        .i_flags_clr    (flags_clr[unit]),
        .i_origin_en    (origin_en[unit]),
        .i_cancel       (cancel),
        .i_operand      (operand[unit]),
        .i_asym_term    (unit == 1 ? asym[unit] : ~asym[unit]),
        .i_add_plus     (add_plus[unit]),
        .i_add_sub      (add_sub[unit]),
        .i_add_asym     (add_asym[unit]),
        .i_corr_wraps   (corr_wraps[unit]),
        .i_corr_old_ones(corr_old_ones[unit]),
        .i_corr_new     (corr_new[unit]),
        .i_origin_new   (origin_new),
        .o_csum_write   (csum_write[unit]),
        .o_csum_value   (csum_value[unit])
    );
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  `include "agr_tb_random.svh"

  // ==========================================================================
  // Reference checksum
  // ==========================================================================
  function automatic logic [15:0] ones_sum(bytes_t data);
    logic [31:0] total;
    total = 0;
    for (int index = 0; index < data.size(); index += 2) begin
      total += 32'({data[index], index + 1 < data.size() ? data[index+1] : 8'h00});
    end
    while (total[31:16] != 0) total = 32'(total[15:0]) + 32'(total[31:16]);
    return total[15:0];
  endfunction

  // pseudo-header, UDP header with the checksum field cleared, payload
  function automatic logic [15:0] udp_sum(bytes_t frame, int ip_offset, int udp_offset);
    bytes_t data;
    int     udp_length;
    udp_length = int'({frame[udp_offset+4], frame[udp_offset+5]});
    for (int index = 12; index < 20; index++) data.push_back(frame[ip_offset+index]);
    data.push_back(8'h00);
    data.push_back(IP_PROTO_UDP);
    data.push_back(frame[udp_offset+4]);
    data.push_back(frame[udp_offset+5]);
    for (int index = 0; index < udp_length; index++) begin
      data.push_back(index inside {UDP_CSUM, UDP_CSUM + 1} ? 8'h00 : frame[udp_offset+index]);
    end
    return ones_sum(data);
  endfunction

  function automatic logic [15:0] udp_checksum(bytes_t frame, int ip_offset, int udp_offset);
    logic [15:0] value;
    value = ~udp_sum(frame, ip_offset, udp_offset);
    return value == 16'h0000 ? 16'hFFFF : value;
  endfunction

  // ==========================================================================
  // Byte stream
  // ==========================================================================
  byte unsigned stream_data         [$];
  bit           stream_ctrl         [$];
  frame_t       frames              [$];

  // coverage
  int           csum_lanes          [8];
  int           vlan_seen           [3];
  int           start_seen          [2];
  int           case_seen           [6];
  int           option_frames;
  int           trailer_lanes       [8];
  int           vlan6_seen          [3];
  int           ext_seen            [4];
  int           trailer_fcs_word;
  int           trailer_origin_word;
  int           trailer_padded;
  int           trailer_beyond;
  int           trailer_kept;

  function automatic void push_byte(bit ctrl, byte unsigned value);
    stream_ctrl.push_back(ctrl);
    stream_data.push_back(value);
  endfunction

  function automatic void push_frame();
    if (pick(0, 1) == 0) push_frame_ipv4();
    else push_frame_ipv6();
  endfunction

  function automatic void push_frame_ipv4();
    frame_t        frame;
    bytes_t        data;
    case_e         kind;
    int            vlans;
    int            ihl;
    int            ip_offset;
    int            udp_offset;
    int            ptp_offset;
    int            pad;
    int            udp_length;
    int            ip_length;
    int            line_base;
    logic   [15:0] csum_old;
    logic   [15:0] fill;

    // gap, then a start in lane 0 or lane 4
    while (stream_ctrl.size() % 4 != 0) push_byte(1'b1, CH_IDLE);
    for (int group = pick(1, 4); group > 0; group--) repeat (4) push_byte(1'b1, CH_IDLE);
    frame.start_lane = stream_ctrl.size() % 8;
    frame.start_word = stream_ctrl.size() / 8;

    if (pick(0, 9) < 6) kind = CASE_NORMAL;
    else kind = case_e'(pick(1, 3));
    vlans = pick(0, 2);
    if (pick(0, 2) == 0) ihl = pick(6, 15);
    else ihl = 5;
    if (kind == CASE_RESULT_ZERO) pad = 2 * pick(1, PAD_MAX / 2);
    else pad = pick(0, PAD_MAX);
    ip_offset  = ETH_HEADER + VLAN_BYTES * vlans;
    udp_offset = ip_offset + 4 * ihl;
    ptp_offset = udp_offset + UDP_HEADER;
    udp_length = UDP_HEADER + PTP_MIN_LENGTH + pad;
    ip_length  = 4 * ihl + udp_length;

    // Ethernet and VLAN tags
    repeat (12) data.push_back(8'(next_random()));
    for (int tag = 0; tag < vlans; tag++) begin
      data.push_back(tag == 0 && vlans == 2 ? ETH_QINQ[15:8] : ETH_VLAN[15:8]);
      data.push_back(tag == 0 && vlans == 2 ? ETH_QINQ[7:0] : ETH_VLAN[7:0]);
      repeat (2) data.push_back(8'(next_random()));
    end
    data.push_back(ETH_IPV4[15:8]);
    data.push_back(ETH_IPV4[7:0]);

    // IPv4 header with options
    data.push_back(8'h40 | 8'(ihl));
    data.push_back(8'(next_random()));
    data.push_back(8'(ip_length >> 8));
    data.push_back(8'(ip_length));
    repeat (2) data.push_back(8'(next_random()));
    repeat (2) data.push_back(8'h00);
    data.push_back(8'(pick(1, 255)));
    data.push_back(IP_PROTO_UDP);
    repeat (2) data.push_back(8'h00);
    repeat (8 + 4 * (ihl - 5)) data.push_back(8'(next_random()));

    // UDP header
    repeat (2) data.push_back(8'(next_random()));
    data.push_back(UDP_PTP_EVENT[15:8]);
    data.push_back(UDP_PTP_EVENT[7:0]);
    data.push_back(8'(udp_length >> 8));
    data.push_back(8'(udp_length));
    repeat (2) data.push_back(8'h00);

    // PTP header, old originTimestamp zero when it is inserted, and now and
    // then a correctionField of all ones
    frame.origin_en[0] = pick(0, 1) == 1;
    frame.flags_clr[1] = 1'b0;
    frame.origin_en[1] = 1'b0;
    frame.cancel       = pick(0, 9) == 0;
    data.push_back(8'(pick(0, 3)));
    data.push_back(8'h02);
    data.push_back(8'(PTP_MIN_LENGTH >> 8));
    data.push_back(8'(PTP_MIN_LENGTH));
    repeat (PTP_ORIGIN - PTP_DOMAIN) data.push_back(8'(next_random()));
    if (pick(0, 7) == 0) begin
      for (int index = 0; index < PTP_CORR_BYTES; index++) data[ptp_offset+PTP_CORR+index] = 8'hFF;
    end
    for (int index = 0; index < PTP_ORIGIN_BYTES; index++) begin
      if (frame.origin_en[0]) data.push_back(8'h00);
      else data.push_back(8'(next_random()));
    end
    repeat (pad) data.push_back(8'(next_random()));

    // new field values
    // an insert clears twoStepFlag, which the editor reports when it is set
    frame.flags_clr[0] = frame.origin_en[0] && data[ptp_offset+PTP_FLAGS][TWO_STEP_BIT];
    frame.corr_old = get_corr(data, ptp_offset);
    for (int unit = 0; unit < 2; unit++) plan_add(frame, unit, !frame.origin_en[unit] && pick(0, 15) == 0);
    frame.origin_new.sec = {16'(next_random()), next_random()};
    frame.origin_new.nsec = nsec_t'(next_random() % 32'(NSEC_PER_SEC));

    // a fill word after the PTP header steers the new checksum to zero
    if (kind == CASE_RESULT_ZERO) begin
      bytes_t edited;
      data[ptp_offset+PTP_MIN_LENGTH] = 8'h00;
      data[ptp_offset+PTP_MIN_LENGTH+1] = 8'h00;
      edited = apply_edits(data, frame, 0, ptp_offset);
      fill = ~udp_sum(edited, ip_offset, udp_offset);
      data[ptp_offset+PTP_MIN_LENGTH] = fill[15:8];
      data[ptp_offset+PTP_MIN_LENGTH+1] = fill[7:0];
    end

    csum_old = kind == CASE_RX_ZERO ? 16'h0000 : udp_checksum(data, ip_offset, udp_offset);
    data[udp_offset+UDP_CSUM] = csum_old[15:8];
    data[udp_offset+UDP_CSUM+1] = csum_old[7:0];

    // descriptor as the parser gives it
    line_base = frame.start_lane == 4 ? 4 : 0;
    frame.desc = '0;
    frame.desc.cls = kind == CASE_NOT_IPV4 ? class_e'(pick(0, 1)) : CLASS_IPV4;
    frame.desc.msg_type = 4'(data[ptp_offset] & 8'h0F);
    frame.desc.ptp_off = 8'(ptp_offset + line_base);
    frame.desc.csum_off = loff_t'(udp_offset + UDP_CSUM + line_base);
    frame.desc.csum_zero = csum_old == 16'h0000;

    // new values are ready from the cycle after the last correction byte is in R1
    frame.ready_word = frame.start_word + 1 + (ptp_offset + PTP_CORR + PTP_CORR_BYTES - 1 + line_base) / 8 - 3;

    for (int unit = 0; unit < 2; unit++) begin
      frame.expect_write[unit] = frame.desc.cls == CLASS_IPV4 && !frame.desc.csum_zero &&
          !frame.cancel && (frame.corr_en[unit] || frame.flags_clr[unit] || frame.origin_en[unit]);
      frame.edits[unit] = apply_edits(data, frame, unit, ptp_offset);
      frame.expect_value[unit] = udp_checksum(frame.edits[unit], ip_offset, udp_offset);
      frame.writes[unit] = 0;
    end
    if (kind == CASE_RESULT_ZERO && frame.expect_value[0] != 16'hFFFF) begin
      $fatal(1, "fill word did not steer the checksum to zero");
    end
    frame.ipv6 = 1'b0;
    frames.push_back(frame);

    if (frame.expect_write[0]) csum_lanes[frame.desc.csum_off[2:0]]++;
    vlan_seen[vlans]++;
    start_seen[frame.start_lane/4]++;
    case_seen[kind]++;
    option_frames += ihl > 5 ? 1 : 0;

    // start, preamble, frame, FCS, terminate
    push_byte(1'b1, CH_START);
    repeat (PREAMBLE_BYTES - 1) push_byte(1'b0, PREAMBLE);
    push_byte(1'b0, SFD);
    foreach (data[index]) push_byte(1'b0, data[index]);
    repeat (FCS_BYTES) push_byte(1'b0, 8'(next_random()));
    push_byte(1'b1, CH_TERM);
  endfunction

  // ==========================================================================
  // Correction add
  // ==========================================================================
  // Action and operands of one direction. The new correctionField and the
  // wraps past 2^64 follow from the terms that the editor adds: the operand
  // (on egress with its hint) or its complement, the asymmetry or its
  // complement on egress, and one carry for each complement.
  function automatic void plan_add(ref frame_t frame, input int unit, input bit zero_after);
    logic [127:0] total;
    logic [127:0] others;
    corr_t        time_term;
    corr_t        asym_term;
    int           op;
    // an insert is an action of its own, which writes correctionField only
    // for the asymmetry
    frame.corr_en[unit]  = zero_after || pick(0, 3) != 0;
    op = zero_after ? pick(1, 2) : frame.origin_en[unit] ? 0 : pick(0, 2);
    frame.add_plus[unit] = frame.corr_en[unit] && op == 2;
    frame.add_sub[unit]  = frame.corr_en[unit] && op == 1;
    frame.add_asym[unit] = frame.corr_en[unit] && (op == 0 || pick(0, 1) == 1);
    frame.operand[unit]  = pick(0, 15) == 0 ? '0 : {next_random(), next_random()};
    frame.asym[unit]     = asym_t'(next_random());

    asym_term = '0;
    if (frame.add_asym[unit]) begin
      asym_term = corr_t'(longint'(frame.asym[unit]));
      if (unit == 0) asym_term = ~asym_term;
    end
    others = 128'(frame.corr_old) + 128'(asym_term) + 128'(frame.add_sub[unit]) +
        128'(unit == 0 && frame.add_asym[unit]);

    // an operand that takes the sum to a multiple of 2^64
    if (zero_after) begin
      frame.operand[unit] = frame.add_plus[unit] ? corr_t'(-others) : corr_t'(others - 1);
    end

    time_term = frame.add_sub[unit] ? ~frame.operand[unit] :
        frame.add_plus[unit] ? frame.operand[unit] : '0;
    total = others + 128'(time_term);
    frame.corr_new[unit] = total[63:0];
    frame.wraps[unit] = total[65:64];
    if (zero_after && frame.corr_new[unit] != '0) $fatal(1, "operand did not clear correctionField");
  endfunction

  function automatic bytes_t apply_edits(bytes_t data, frame_t frame, int unit, int ptp_offset);
    bytes_t edited;
    logic [79:0] origin;
    edited = data;
    origin = {frame.origin_new.sec, 2'b00, frame.origin_new.nsec};
    if (frame.flags_clr[unit]) edited[ptp_offset+PTP_FLAGS] &= ~(8'(1) << TWO_STEP_BIT);
    if (frame.corr_en[unit]) begin
      for (int index = 0; index < PTP_CORR_BYTES; index++) begin
        edited[ptp_offset+PTP_CORR+index] = frame.corr_new[unit][63-8*index-:8];
      end
    end
    if (frame.origin_en[unit]) begin
      for (int index = 0; index < PTP_ORIGIN_BYTES; index++) begin
        edited[ptp_offset+PTP_ORIGIN+index] = origin[79-8*index-:8];
      end
    end
    return edited;
  endfunction

  // ==========================================================================
  // UDP/IPv6 frames
  // ==========================================================================
  // pseudo-header of RFC 8200, UDP header with the checksum field cleared, payload
  function automatic logic [15:0] udp6_sum(bytes_t frame, int ip_offset, int udp_offset);
    bytes_t data;
    int     udp_length;
    udp_length = int'({frame[udp_offset+4], frame[udp_offset+5]});
    for (int index = 0; index < IPV6_ADDRESS_BYTES; index++) begin
      data.push_back(frame[ip_offset+IPV6_ADDRESSES+index]);
    end
    repeat (2) data.push_back(8'h00);
    data.push_back(frame[udp_offset+4]);
    data.push_back(frame[udp_offset+5]);
    repeat (3) data.push_back(8'h00);
    data.push_back(IP_PROTO_UDP);
    for (int index = 0; index < udp_length; index++) begin
      data.push_back(index inside {UDP_CSUM, UDP_CSUM + 1} ? 8'h00 : frame[udp_offset+index]);
    end
    return ones_sum(data);
  endfunction

  function automatic logic [15:0] udp6_checksum(bytes_t frame, int ip_offset, int udp_offset);
    logic [15:0] value;
    value = ~udp6_sum(frame, ip_offset, udp_offset);
    return value == 16'h0000 ? 16'hFFFF : value;
  endfunction

  function automatic logic [15:0] get_word(bytes_t data, int offset);
    return {data[offset], data[offset+1]};
  endfunction

  function automatic corr_t get_corr(bytes_t data, int ptp_offset);
    corr_t value;
    for (int index = 0; index < PTP_CORR_BYTES; index++) begin
      value = {value[55:0], data[ptp_offset+PTP_CORR+index]};
    end
    return value;
  endfunction

  // Trailer from the field words: ~(~trailer + sum(~old) + sum(new)), each field word swapped at
  // an odd trailer offset. The sum is zero only when every term is zero, otherwise 1 to 0xFFFF.
  function automatic void field_terms(ref logic [15:0] terms[$], input bytes_t data,
                                      input bytes_t edited, input int offset, input int bytes,
                                      input bit odd);
    logic [15:0] term;
    for (int index = 0; index < bytes; index += 2) begin
      term = ~get_word(data, offset + index);
      terms.push_back(odd ? {term[7:0], term[15:8]} : term);
      term = get_word(edited, offset + index);
      terms.push_back(odd ? {term[7:0], term[15:8]} : term);
    end
  endfunction

  function automatic logic [15:0] trailer_reference(bytes_t data, bytes_t edited, frame_t frame,
                                                    int unit, int ptp_offset);
    logic [15:0] terms [$];
    logic [63:0] total;
    bit          odd;
    odd = ((frame.trailer_offset - frame.udp_offset) % 2) != 0;
    terms.push_back(~get_word(data, frame.trailer_offset));
    if (frame.flags_clr[unit] || frame.origin_en[unit]) begin
      field_terms(terms, data, edited, ptp_offset + PTP_FLAGS, 2, odd);
    end
    if (frame.corr_en[unit]) begin
      field_terms(terms, data, edited, ptp_offset + PTP_CORR, PTP_CORR_BYTES, odd);
    end
    if (frame.origin_en[unit]) begin
      field_terms(terms, data, edited, ptp_offset + PTP_ORIGIN, PTP_ORIGIN_BYTES, odd);
    end
    total = 0;
    foreach (terms[index]) total += 64'(terms[index]);
    if (total == 0) return 16'hFFFF;
    total = total % 64'hFFFF;
    return total == 0 ? 16'h0000 : ~total[15:0];
  endfunction

  function automatic void push_frame_ipv6();
    frame_t        frame;
    bytes_t        data;
    case_e         kind;
    int            vlans;
    int            hop_units;
    int            dest_units;
    int            ptp_offset;
    int            message_length;
    int            gap;
    int            eth_pad;
    int            udp_length;
    int            ext_length;
    int            line_base;
    int            trailer_loff;
    int            origin_last_loff;
    int            fcs_loff;
    logic   [15:0] csum_old;
    logic   [ 7:0] next_header;
    logic          beyond;
    logic          zero_pair;
    int            keep;

    // gap, then a start in lane 0 or lane 4
    while (stream_ctrl.size() % 4 != 0) push_byte(1'b1, CH_IDLE);
    for (int group = pick(1, 4); group > 0; group--) repeat (4) push_byte(1'b1, CH_IDLE);
    frame.start_lane = stream_ctrl.size() % 8;
    frame.start_word = stream_ctrl.size() / 8;
    line_base = frame.start_lane == 4 ? 4 : 0;

    kind = pick(0, 9) == 0 ? CASE_NO_TRAILER : CASE_IPV6;
    vlans = pick(0, 2);
    hop_units = pick(0, 1) == 0 ? -1 : pick(0, EXT_UNITS_MAX);
    dest_units = pick(0, 1) == 0 ? -1 : pick(0, EXT_UNITS_MAX);
    message_length = PTP_MIN_LENGTH + (pick(0, 1) == 0 ? 0 : pick(1, MESSAGE_EXTRA_MAX));
    gap = pick(0, 2) == 0 ? 0 : pick(1, GAP_MAX);
    eth_pad = pick(0, 3) == 0 ? pick(1, ETH_PAD_MAX) : 0;
    if (kind == CASE_NO_TRAILER) udp_length = UDP_HEADER + message_length + pick(0, 9);
    else udp_length = UDP_HEADER + message_length + gap + 2;
    ext_length = 8 * (hop_units + 1) + 8 * (dest_units + 1);

    frame.ip_offset = ETH_HEADER + VLAN_BYTES * vlans;
    frame.udp_offset = frame.ip_offset + IPV6_HEADER + ext_length;
    ptp_offset = frame.udp_offset + UDP_HEADER;
    frame.trailer_offset = frame.udp_offset + udp_length - 2;

    // Ethernet and VLAN tags
    repeat (12) data.push_back(8'(next_random()));
    for (int tag = 0; tag < vlans; tag++) begin
      data.push_back(tag == 0 && vlans == 2 ? ETH_QINQ[15:8] : ETH_VLAN[15:8]);
      data.push_back(tag == 0 && vlans == 2 ? ETH_QINQ[7:0] : ETH_VLAN[7:0]);
      repeat (2) data.push_back(8'(next_random()));
    end
    data.push_back(ETH_IPV6[15:8]);
    data.push_back(ETH_IPV6[7:0]);

    // fixed header, then hop-by-hop and destination options
    if (hop_units >= 0) next_header = IP6_HOP_BY_HOP;
    else if (dest_units >= 0) next_header = IP6_DEST_OPTS;
    else next_header = IP_PROTO_UDP;
    data.push_back(8'h60 | 8'(next_random() % 16));
    repeat (3) data.push_back(8'(next_random()));
    data.push_back(8'((ext_length + udp_length) >> 8));
    data.push_back(8'(ext_length + udp_length));
    data.push_back(next_header);
    data.push_back(8'(pick(1, 255)));
    repeat (IPV6_ADDRESS_BYTES) data.push_back(8'(next_random()));
    if (hop_units >= 0) begin
      data.push_back(dest_units >= 0 ? IP6_DEST_OPTS : IP_PROTO_UDP);
      data.push_back(8'(hop_units));
      repeat (8 * hop_units + 6) data.push_back(8'(next_random()));
    end
    if (dest_units >= 0) begin
      data.push_back(IP_PROTO_UDP);
      data.push_back(8'(dest_units));
      repeat (8 * dest_units + 6) data.push_back(8'(next_random()));
    end

    // UDP header
    repeat (2) data.push_back(8'(next_random()));
    data.push_back(UDP_PTP_EVENT[15:8]);
    data.push_back(UDP_PTP_EVENT[7:0]);
    data.push_back(8'(udp_length >> 8));
    data.push_back(8'(udp_length));
    repeat (2) data.push_back(8'h00);

    // PTP message with a real old originTimestamp, gap, trailer, Ethernet
    // padding. Some frames take a correctionField of all ones to zero with a
    // trailer of 0xFFFF and no insert, the one case in which the reference
    // keeps the trailer at 0xFFFF.
    zero_pair = kind == CASE_IPV6 && pick(0, 7) == 0;
    frame.origin_en[0] = !zero_pair && pick(0, 1) == 1;
    frame.flags_clr[1] = 1'b0;
    frame.origin_en[1] = 1'b0;
    frame.cancel       = pick(0, 9) == 0;
    data.push_back(8'(pick(0, 3)));
    data.push_back(8'h02);
    data.push_back(8'(message_length >> 8));
    data.push_back(8'(message_length));
    repeat (message_length - PTP_DOMAIN) data.push_back(8'(next_random()));
    repeat (udp_length - UDP_HEADER - message_length) data.push_back(8'(next_random()));
    repeat (eth_pad) data.push_back(8'(next_random()));
    if (zero_pair) begin
      for (int index = 0; index < PTP_CORR_BYTES; index++) data[ptp_offset+PTP_CORR+index] = 8'hFF;
      data[frame.trailer_offset]   = 8'hFF;
      data[frame.trailer_offset+1] = 8'hFF;
    end

    // an insert clears twoStepFlag, which the editor reports when it is set
    frame.flags_clr[0] = frame.origin_en[0] && data[ptp_offset+PTP_FLAGS][TWO_STEP_BIT];
    frame.corr_old = get_corr(data, ptp_offset);
    for (int unit = 0; unit < 2; unit++) plan_add(frame, unit, zero_pair);
    frame.origin_new.sec = {16'(next_random()), next_random()};
    frame.origin_new.nsec = nsec_t'(next_random() % 32'(NSEC_PER_SEC));

    csum_old = udp6_checksum(data, frame.ip_offset, frame.udp_offset);
    data[frame.udp_offset+UDP_CSUM] = csum_old[15:8];
    data[frame.udp_offset+UDP_CSUM+1] = csum_old[7:0];

    // descriptor as the parser gives it
    frame.ipv6 = 1'b1;
    frame.desc = '0;
    frame.desc.cls = CLASS_IPV6;
    frame.desc.msg_type = 4'(data[ptp_offset] & 8'h0F);
    frame.desc.ptp_off = 8'(ptp_offset + line_base);
    frame.desc.trailer = kind == CASE_IPV6;
    if (frame.desc.trailer) frame.desc.csum_off = loff_t'(frame.trailer_offset + line_base);
    frame.ready_word = frame.start_word + 1 + (ptp_offset + PTP_CORR + PTP_CORR_BYTES - 1 + line_base) / 8 - 3;

    // Some frames end in the word before their trailer word, though the UDP
    // length says otherwise. Nothing is written, in this frame or the next.
    beyond = kind == CASE_IPV6 && pick(0, 7) == 0;

    for (int unit = 0; unit < 2; unit++) begin
      frame.expect_write[unit] = frame.desc.trailer && !frame.cancel && !beyond &&
          (frame.corr_en[unit] || frame.flags_clr[unit] || frame.origin_en[unit]);
      frame.edits[unit] = apply_edits(data, frame, unit, ptp_offset);
      frame.expect_value[unit] = trailer_reference(data, frame.edits[unit], frame, unit, ptp_offset);
      frame.seen[unit] = get_word(data, frame.trailer_offset);
      frame.writes[unit] = 0;
      if (zero_pair && frame.expect_write[unit] && frame.expect_value[unit] == 16'hFFFF) begin
        trailer_kept++;
      end
    end
    frames.push_back(frame);

    if (beyond) begin
      keep = 8 * ((frame.trailer_offset + line_base) / 8 - 1) + pick(0, 7) - FCS_BYTES - line_base;
      while (data.size() > keep) void'(data.pop_back());
      if (frame.corr_en[0] || frame.flags_clr[0] || frame.origin_en[0]) trailer_beyond++;
    end

    // coverage
    trailer_loff = frame.trailer_offset + line_base;
    origin_last_loff = ptp_offset + PTP_ORIGIN + PTP_ORIGIN_BYTES - 1 + line_base;
    fcs_loff = data.size() + line_base;
    if (frame.expect_write[0]) begin
      trailer_lanes[trailer_loff%8]++;
      vlan6_seen[vlans]++;
      ext_seen[2*int'(hop_units>=0)+int'(dest_units>=0)]++;
      if ((trailer_loff + 1) / 8 == fcs_loff / 8) trailer_fcs_word++;
      if (trailer_loff / 8 == origin_last_loff / 8 && frame.origin_en[0]) trailer_origin_word++;
      if (eth_pad > 0) trailer_padded++;
    end
    start_seen[frame.start_lane/4]++;
    case_seen[kind]++;

    // start, preamble, frame, FCS, terminate
    push_byte(1'b1, CH_START);
    repeat (PREAMBLE_BYTES - 1) push_byte(1'b0, PREAMBLE);
    push_byte(1'b0, SFD);
    foreach (data[index]) push_byte(1'b0, data[index]);
    repeat (FCS_BYTES) push_byte(1'b0, 8'(next_random()));
    push_byte(1'b1, CH_TERM);
  endfunction

  // ==========================================================================
  // Words
  // ==========================================================================
  function automatic gmii_word_t stream_word(int word);
    gmii_word_t result;
    result = GMII_IDLE;
    if (8 * word + 7 < stream_ctrl.size()) begin
      for (int lane = 0; lane < LANES; lane++) begin
        result.ctrl[lane] = stream_ctrl[8*word+lane];
        result.data[8*lane+:8] = stream_data[8*word+lane];
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================
  int         words;
  int         errors;
  int         current;
  int         term_word;
  int         trailer_first;
  int         trailer_second;
  int         expect_writes;
  int         fold_word;
  int         ipv6_checked;
  gmii_word_t word_now;

  initial begin
    seed_random();
    errors = 0;
    option_frames = 0;
    trailer_fcs_word = 0;
    trailer_origin_word = 0;
    trailer_padded = 0;
    trailer_beyond = 0;
    trailer_kept = 0;
    ipv6_checked = 0;

    // reference self-check on the example of RFC 1071
    if (ones_sum('{8'h00, 8'h01, 8'hF2, 8'h03, 8'hF4, 8'hF5, 8'hF6, 8'hF7}) != 16'hDDF2) begin
      $fatal(1, "reference ones' complement sum is wrong");
    end

    repeat (16) push_byte(1'b1, CH_IDLE);
    for (int frame = 0; frame < FRAMES; frame++) push_frame();
    while (stream_ctrl.size() % 8 != 0) push_byte(1'b1, CH_IDLE);
    repeat (64) push_byte(1'b1, CH_IDLE);
    words      = stream_ctrl.size() / 8;

    rst_n      = 1'b0;
    line       = {5{GMII_IDLE}};
    out_widx   = '0;
    out_data   = 1'b0;
    out_sof    = 1'b0;
    desc       = '0;
    origin_new = '0;
    cancel     = 1'b0;
    for (int unit = 0; unit < 2; unit++) begin
      corr_en[unit]       = 1'b0;
      flags_clr[unit]     = 1'b0;
      origin_en[unit]     = 1'b0;
      operand[unit]       = '0;
      asym[unit]          = '0;
      add_plus[unit]      = 1'b0;
      add_sub[unit]       = 1'b0;
      add_asym[unit]      = 1'b0;
      corr_wraps[unit]    = '0;
      corr_old_ones[unit] = 1'b0;
      corr_new[unit]      = '0;
    end
    current    = -1;
    term_word  = -1;
    repeat (4) @(posedge clk);

    for (int word = 0; word < words; word++) begin
      @(negedge clk);
      rst_n = 1'b1;
      for (int stage = 1; stage <= 5; stage++) line[stage] = stream_word(word + 5 - stage);
      word_now = line[5];

      // R5 tracking: start, data words, index
      out_sof = (word_now.ctrl[0] && word_now.data[7:0] == CH_START) ||
          (word_now.ctrl[4] && word_now.data[39:32] == CH_START);
      out_data = current >= 0 && word > frames[current].start_word && word <= term_word;
      if (current >= 0 && out_data) begin
        out_widx = widx_t'(word - frames[current].start_word - 1 > WIDX_LAST ? WIDX_LAST :
                           word - frames[current].start_word - 1);
      end
      if (out_sof) begin
        current++;
        term_word = words;
        out_widx  = '0;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (current >= 0 && word_now.ctrl[lane] && word_now.data[8*lane+:8] == CH_TERM &&
            word > frames[current].start_word) begin
          term_word = word;
          out_data  = 1'b1;
        end
      end

      // Leaving frame: descriptor and enables, the operand in its fold cycle
      // (start in R8 on egress, R5 on ingress), the results of the add in its
      // cycle, the new originTimestamp from that cycle and the new
      // correctionField once ready. Every other cycle sees random values.
      for (int unit = 0; unit < 2; unit++) begin
        operand[unit]       = {next_random(), next_random()};
        corr_wraps[unit]    = 2'(next_random());
        corr_old_ones[unit] = 1'(next_random());
        corr_new[unit]      = {next_random(), next_random()};
      end
      origin_new = tod_ns_t'({next_random(), next_random(), next_random()});
      if (current >= 0) begin
        desc   = frames[current].desc;
        cancel = frames[current].cancel;
        for (int unit = 0; unit < 2; unit++) begin
          fold_word = frames[current].start_word + (unit == 0 ? 3 : 0);
          corr_en[unit]   = frames[current].corr_en[unit];
          flags_clr[unit] = frames[current].flags_clr[unit];
          origin_en[unit] = frames[current].origin_en[unit];
          add_plus[unit]  = frames[current].add_plus[unit];
          add_sub[unit]   = frames[current].add_sub[unit];
          add_asym[unit]  = frames[current].add_asym[unit];
          asym[unit]      = frames[current].asym[unit];
          if (word == fold_word) operand[unit] = frames[current].operand[unit];
          if (word == frames[current].ready_word - 1) begin
            corr_wraps[unit]    = frames[current].wraps[unit];
            corr_old_ones[unit] = frames[current].corr_old == '1;
          end
          if (word >= frames[current].ready_word) corr_new[unit] = frames[current].corr_new[unit];
        end
        if (word >= frames[current].ready_word - 1) origin_new = frames[current].origin_new;
      end

      #2;
      for (int unit = 0; unit < 2; unit++) begin
        if (csum_write[unit]) begin
          if (current < 0 || !frames[current].expect_write[unit]) begin
            if (errors < MAX_REPORTS)
              $error("unit %0d word %0d: checksum written in a frame without edits", unit, word);
            errors++;
          end else if (frames[current].ipv6) begin
            // the trailer may span two words, its first byte in the first
            trailer_first  = int'(frames[current].desc.csum_off[LOFF_W-1:3]);
            trailer_second = (int'(frames[current].desc.csum_off) + 1) / 8;
            frames[current].writes[unit]++;
            if (out_data && int'(out_widx) == trailer_first) begin
              frames[current].seen[unit][15:8] = csum_value[unit][15:8];
            end
            if (out_data && int'(out_widx) == trailer_second) begin
              frames[current].seen[unit][7:0] = csum_value[unit][7:0];
            end
            if (!out_data || !(int'(out_widx) inside {trailer_first, trailer_second}) ||
                csum_value[unit] != frames[current].expect_value[unit]) begin
              if (errors < MAX_REPORTS) begin
                $error("unit %0d frame %0d: trailer %04x at word index %0d, expected %04x at %0d",
                       unit, current, csum_value[unit], out_widx,
                       frames[current].expect_value[unit], trailer_first);
              end
              errors++;
            end
          end else begin
            frames[current].writes[unit]++;
            if (!out_data || int'(out_widx) != int'(frames[current].desc.csum_off[LOFF_W-1:3]) ||
                csum_value[unit] != frames[current].expect_value[unit]) begin
              if (errors < MAX_REPORTS) begin
                $error("unit %0d frame %0d: checksum %04x at word index %0d, expected %04x at %0d",
                       unit, current, csum_value[unit], out_widx,
                       frames[current].expect_value[unit], frames[current].desc.csum_off >> 3);
              end
              errors++;
            end
          end
        end
      end
    end

    foreach (frames[index]) begin
      for (int unit = 0; unit < 2; unit++) begin
        expect_writes = int'(frames[index].expect_write[unit]);
        if (frames[index].ipv6 && frames[index].desc.csum_off[2:0] == 3'd7) expect_writes *= 2;
        if (frames[index].writes[unit] != expect_writes) begin
          if (errors < MAX_REPORTS) begin
            $error("unit %0d frame %0d: %0d checksum writes, expected %0d", unit, index,
                   frames[index].writes[unit], expect_writes);
          end
          errors++;
        end
      end
    end

    // every IPv6 frame with a written trailer checks against the checksum it carries
    foreach (frames[index]) begin
      for (int unit = 0; unit < 2; unit++) begin
        if (frames[index].ipv6 && frames[index].expect_write[unit]) begin
          bytes_t        final_data;
          logic   [15:0] carried;
          logic   [15:0] computed;
          final_data = frames[index].edits[unit];
          final_data[frames[index].trailer_offset] = frames[index].seen[unit][15:8];
          final_data[frames[index].trailer_offset+1] = frames[index].seen[unit][7:0];
          carried = get_word(final_data, frames[index].udp_offset + UDP_CSUM);
          computed = udp6_checksum(final_data, frames[index].ip_offset, frames[index].udp_offset);
          ipv6_checked++;
          if (computed != carried) begin
            if (errors < MAX_REPORTS) begin
              $error("unit %0d frame %0d: UDP/IPv6 checksum %04x after the edit, the frame carries %04x",
                     unit, index, computed, carried);
            end
            errors++;
          end
        end
      end
    end

    // coverage of the layouts and cases
    // every header is a multiple of four bytes, so the checksum starts in lane 0 or 4
    for (int lane = 0; lane < LANES; lane += 4) begin
      if (csum_lanes[lane] == 0) begin
        $error("no checksum written in lane %0d", lane);
        errors++;
      end
    end
    foreach (vlan_seen[index]) if (vlan_seen[index] == 0) errors++;
    foreach (start_seen[index]) if (start_seen[index] == 0) errors++;
    foreach (case_seen[index]) if (case_seen[index] == 0) errors++;
    if (option_frames == 0) errors++;
    foreach (trailer_lanes[lane]) begin
      if (trailer_lanes[lane] == 0) begin
        $error("no trailer written from lane %0d", lane);
        errors++;
      end
    end
    foreach (vlan6_seen[index]) if (vlan6_seen[index] == 0) errors++;
    foreach (ext_seen[index]) if (ext_seen[index] == 0) errors++;
    if (trailer_fcs_word == 0 || trailer_origin_word == 0 || trailer_padded == 0) begin
      $error("trailer layouts missed: %0d in the FCS word, %0d with originTimestamp, %0d padded",
             trailer_fcs_word, trailer_origin_word, trailer_padded);
      errors++;
    end
    if (ipv6_checked == 0) errors++;
    if (trailer_beyond == 0) begin
      $error("no frame ended ahead of its trailer");
      errors++;
    end
    if (trailer_kept == 0) begin
      $error("no trailer kept at 0xFFFF");
      errors++;
    end

    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED tb_agr_csum");
    $finish;
  end

endmodule
