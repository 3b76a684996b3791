// ============================================================================
// tb_agr_parse.sv: frame tracker and header parser testbench
// ============================================================================
module tb_agr_parse;
  import agr_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int VARIANTS = 3;  // parsers built with MAX_VLAN 0, 1 and 2
  localparam int RESET_CYCLES = 4;
  localparam int RANDOM_FRAMES = 3000;
  localparam int LINE_MAX = 4096;
  localparam int MIN_FRAME = 64;
  localparam int JUMBO_FRAME = 2100;
  localparam int TAIL_WORDS = 40;

  localparam int KIND_L2 = 0;
  localparam int KIND_IPV4 = 1;
  localparam int KIND_IPV6 = 2;
  localparam int KIND_OTHER = 3;

  localparam int PTP_HEADER_BYTES = 34;
  localparam int LINE_LIMIT = 2047;

  // ==========================================================================
  // Types
  // ==========================================================================
  // one frame as the generator lays it out
  typedef struct {
    bit          lane4;
    int          vlans;
    logic [15:0] tpid[3];
    int          kind;
    logic [15:0] other_type;
    logic [3:0]  ip_version;
    int          ihl;
    logic [7:0]  frag_high;
    logic [7:0]  frag_low;
    logic [7:0]  protocol;
    int          exts;
    logic [7:0]  ext_type[2];
    logic [7:0]  ext_length[2];
    logic [15:0] udp_port;
    int          udp_extra;
    logic [15:0] udp_csum;
    logic [7:0]  ptp_first;
    logic [7:0]  ptp_version;
    logic [15:0] msg_length;
    int          body;
    logic [7:0]  domain;
    logic [7:0]  flags;
    logic [15:0] seq;
    int          cut;
    int          error_at;
    logic [7:0]  error_char;
    int          gap;
    bit          cut_by_start;
    int          min_size;
  } spec_t;

  typedef struct packed {
    logic       sof;
    logic       sof_lane4;
    logic       lane4;
    logic       data;
    widx_t      widx;
    logic       term;
    logic [2:0] term_lane;
    logic [7:0] ctrl_lanes;
  } gmii_expect_t;

  typedef struct packed {
    frame_desc_t desc;
    logic [15:0] hdr_word;
    logic [15:0] tag_word;
  } expect_t;

  typedef expect_t [VARIANTS-1:0] expect_set_t;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                       clk;
  logic                       rst_n;
  gmii_word_t                 word;

  logic                       sof;
  logic                       sof_lane4;
  logic                       lane4;
  logic                       data;
  widx_t                      widx;
  logic                       term;
  logic        [         2:0] term_lane;
  logic        [   LANES-1:0] ctrl_lanes;
  frame_desc_t [VARIANTS-1:0] desc;
  logic        [VARIANTS-1:0] hdr_valid;
  logic        [VARIANTS-1:0] tag_valid;

  agr_gmii u_gmii (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_word      (word),
      .o_sof       (sof),
      .o_sof_lane4 (sof_lane4),
      .o_lane4     (lane4),
      .o_data      (data),
      .o_widx      (widx),
      .o_term      (term),
      .o_term_lane (term_lane),
      .o_ctrl_lanes(ctrl_lanes)
  );

  for (genvar variant = 0; variant < VARIANTS; variant++) begin : g_parse
    agr_parse #(
        .MAX_VLAN(variant)
    ) u_parse (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_word      (word),
        .i_sof       (sof),
        .i_sof_lane4 (sof_lane4),
        .i_data      (data),
        .i_widx      (widx),
        .i_ctrl_lanes(ctrl_lanes),
        .o_desc      (desc[variant]),
        .o_hdr_valid (hdr_valid[variant]),
        .o_tag_valid (tag_valid[variant])
    );
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Stimulus and expectations
  // ==========================================================================
  gmii_word_t         stream_q        [       $];
  gmii_expect_t       gmii_q          [       $];
  int                 start_q         [       $];
  expect_set_t        expect_q        [       $];

  logic         [7:0] frame_q         [       $];
  logic               frame_ctrl_q    [       $];

  logic         [7:0] line_data       [LINE_MAX];
  logic               line_ctrl       [LINE_MAX];
  int                 line_words;

  bit                 model_open;
  bit                 model_lane4;
  int                 model_widx;

  int                 frame_index;
  int                 class_count     [VARIANTS] [4];
  int                 malformed_count;
  int                 trailer_count;
  int                 csum_zero_count;
  int                 tag_cut_count;

  // ==========================================================================
  // Frame generator
  // ==========================================================================
  task automatic push_value(input logic [63:0] value, input int bytes);
    for (int index = bytes - 1; index >= 0; index--) begin
      frame_q.push_back(value[8*index+:8]);
      frame_ctrl_q.push_back(1'b0);
    end
  endtask

  task automatic push_random(input int bytes);
    for (int index = 0; index < bytes; index++) begin
      frame_q.push_back(8'($urandom));
      frame_ctrl_q.push_back(1'b0);
    end
  endtask

  function automatic spec_t base_spec(input int kind, input bit lane4);
    spec_t spec;
    spec.lane4         = lane4;
    spec.vlans         = 0;
    spec.tpid[0]       = ETH_QINQ;
    spec.tpid[1]       = ETH_VLAN;
    spec.tpid[2]       = ETH_VLAN;
    spec.kind          = kind;
    spec.other_type    = 16'h0806;
    spec.ip_version    = (kind == KIND_IPV6) ? 4'd6 : 4'd4;
    spec.ihl           = 5;
    spec.frag_high     = 8'h40;
    spec.frag_low      = 8'h00;
    spec.protocol      = IP_PROTO_UDP;
    spec.exts          = 0;
    spec.ext_type[0]   = IP6_HOP_BY_HOP;
    spec.ext_type[1]   = IP6_DEST_OPTS;
    spec.ext_length[0] = 8'd0;
    spec.ext_length[1] = 8'd0;
    spec.udp_port      = UDP_PTP_EVENT;
    spec.udp_extra     = 0;
    spec.udp_csum      = 16'h1234 | 16'($urandom);
    spec.ptp_first     = 8'h10;
    spec.ptp_version   = 8'h02;
    spec.msg_length    = 16'd44;
    spec.body          = 44;
    spec.domain        = 8'($urandom);
    spec.flags         = 8'($urandom);
    spec.seq           = 16'($urandom);
    spec.cut           = -1;
    spec.error_at      = -1;
    spec.error_char    = CH_ERROR;
    spec.gap           = 2;
    spec.cut_by_start  = 1'b0;
    spec.min_size      = MIN_FRAME;
    return spec;
  endfunction

  // frame bytes with FCS into frame_q
  task automatic build_frame(input spec_t spec);
    int udp_length;
    int ip_payload;
    frame_q.delete();
    frame_ctrl_q.delete();
    udp_length = 8 + int'(spec.msg_length) + spec.udp_extra;
    ip_payload = udp_length;

    // Ethernet and tags
    push_value(64'h0000_011B_1900_0000, 6);
    push_random(6);
    for (int tag = 0; tag < spec.vlans; tag++) begin
      push_value(64'(spec.tpid[tag]), 2);
      push_random(2);
    end
    case (spec.kind)
      KIND_L2:   push_value(64'(ETH_PTP), 2);
      KIND_IPV4: push_value(64'(ETH_IPV4), 2);
      KIND_IPV6: push_value(64'(ETH_IPV6), 2);
      default:   push_value(64'(spec.other_type), 2);
    endcase

    // IP header
    if (spec.kind == KIND_IPV4) begin
      push_value(64'({spec.ip_version, 4'(spec.ihl)}), 1);
      push_random(1);
      push_value(64'(4 * spec.ihl + ip_payload), 2);
      push_random(2);
      push_value(64'(spec.frag_high), 1);
      push_value(64'(spec.frag_low), 1);
      push_random(1);
      push_value(64'(spec.protocol), 1);
      push_random(10);
      if (spec.ihl > 5) begin
        push_random(4 * (spec.ihl - 5));
      end
    end else if (spec.kind == KIND_IPV6) begin
      push_value(64'({spec.ip_version, 4'h0}), 1);
      push_random(3);
      push_value(64'(ip_payload), 2);
      push_value(64'((spec.exts > 0) ? spec.ext_type[0] : spec.protocol), 1);
      push_random(33);
      for (int ext = 0; ext < spec.exts; ext++) begin
        push_value(64'((ext + 1 < spec.exts) ? spec.ext_type[ext+1] : spec.protocol), 1);
        push_value(64'(spec.ext_length[ext]), 1);
        push_random(6 + 8 * int'(spec.ext_length[ext]));
      end
    end

    // UDP header
    if ((spec.kind == KIND_IPV4) || (spec.kind == KIND_IPV6)) begin
      push_random(2);
      push_value(64'(spec.udp_port), 2);
      push_value(64'(udp_length), 2);
      push_value(64'(spec.udp_csum), 2);
    end

    // PTP header and body
    push_value(64'(spec.ptp_first), 1);
    push_value(64'(spec.ptp_version), 1);
    push_value(64'(spec.msg_length), 2);
    push_value(64'(spec.domain), 1);
    push_random(1);
    push_value(64'(spec.flags), 1);
    push_random(23);
    push_value(64'(spec.seq), 2);
    push_random(2);
    push_random(spec.body - PTP_HEADER_BYTES);
    if ((spec.kind == KIND_IPV6) && (spec.udp_extra > 0) && (spec.udp_extra < 64)) begin
      push_random(spec.udp_extra);
    end

    // padding and FCS
    while (frame_q.size() < spec.min_size - 4) begin
      push_value(64'h0, 1);
    end
    push_random(4);

    // faults
    if ((spec.cut >= 0) && (spec.cut < frame_q.size())) begin
      while (frame_q.size() > spec.cut) begin
        void'(frame_q.pop_back());
        void'(frame_ctrl_q.pop_back());
      end
    end
    if ((spec.error_at >= 0) && (spec.error_at < frame_q.size())) begin
      frame_q[spec.error_at]      = spec.error_char;
      frame_ctrl_q[spec.error_at] = 1'b1;
    end
  endtask

  // gap, start, preamble, frame, terminate and idle fill as 25GMII words
  task automatic append_frame(input spec_t spec);
    logic       [7:0] lane_data   [$];
    logic             lane_ctrl   [$];
    gmii_word_t       packed_word;

    build_frame(spec);
    for (int index = 0; index < spec.gap; index++) begin
      stream_q.push_back(GMII_IDLE);
    end

    if (spec.lane4) begin
      for (int index = 0; index < 4; index++) begin
        lane_data.push_back(CH_IDLE);
        lane_ctrl.push_back(1'b1);
      end
    end
    lane_data.push_back(CH_START);
    lane_ctrl.push_back(1'b1);
    for (int index = 0; index < 6; index++) begin
      lane_data.push_back(PREAMBLE);
      lane_ctrl.push_back(1'b0);
    end
    lane_data.push_back(SFD);
    lane_ctrl.push_back(1'b0);

    foreach (frame_q[index]) begin
      lane_data.push_back(frame_q[index]);
      lane_ctrl.push_back(frame_ctrl_q[index]);
    end
    if (!spec.cut_by_start) begin
      lane_data.push_back(CH_TERM);
      lane_ctrl.push_back(1'b1);
    end
    while ((lane_data.size() % LANES) != 0) begin
      lane_data.push_back(spec.cut_by_start ? 8'hAA : CH_IDLE);
      lane_ctrl.push_back(!spec.cut_by_start);
    end

    for (int base = 0; base < lane_data.size(); base += LANES) begin
      for (int lane = 0; lane < LANES; lane++) begin
        packed_word.data[8*lane+:8] = lane_data[base+lane];
        packed_word.ctrl[lane]      = lane_ctrl[base+lane];
      end
      stream_q.push_back(packed_word);
    end
  endtask

  function automatic spec_t random_spec();
    spec_t spec;
    int    draw;
    draw = $urandom_range(99);
    spec = base_spec(
        (draw < 30) ? KIND_L2 : (draw < 65) ? KIND_IPV4 : (draw < 95) ? KIND_IPV6 : KIND_OTHER,
        1'($urandom)
    );

    // tags
    draw = $urandom_range(99);
    spec.vlans = (draw < 50) ? 0 : (draw < 75) ? 1 : (draw < 95) ? 2 : 3;
    for (int tag = 0; tag < 3; tag++) begin
      draw = $urandom_range(99);
      spec.tpid[tag] = (draw < 50) ? ETH_VLAN : (draw < 95) ? ETH_QINQ : 16'h9100;
    end

    // IPv4
    draw = $urandom_range(99);
    if (draw < 3) begin
      spec.ip_version = 4'($urandom);
    end
    spec.ihl = ($urandom_range(99) < 4) ? $urandom_range(4) : $urandom_range(15, 5);
    draw = $urandom_range(99);
    if (draw < 4) begin
      spec.frag_high = 8'h20;
    end else if (draw < 7) begin
      spec.frag_low = 8'($urandom_range(255, 1));
    end else if (draw < 9) begin
      spec.frag_high = 8'h01;
    end else if (draw < 30) begin
      spec.frag_high = 8'h80;
    end
    if ($urandom_range(99) < 4) begin
      spec.protocol = 8'd6;
    end

    // IPv6 extension headers
    draw = $urandom_range(99);
    if (draw < 30) begin
      spec.exts = 0;
    end else if (draw < 50) begin
      spec.exts = 1;
      spec.ext_type[0] = IP6_HOP_BY_HOP;
    end else if (draw < 70) begin
      spec.exts = 1;
      spec.ext_type[0] = IP6_DEST_OPTS;
    end else if (draw < 90) begin
      spec.exts = 2;
    end else begin
      spec.exts = 2;
      spec.ext_type[0] = ($urandom_range(1) == 0) ? IP6_DEST_OPTS : IP6_HOP_BY_HOP;
      spec.ext_type[1] = ($urandom_range(1) == 0) ? IP6_HOP_BY_HOP : 8'd43;
    end
    for (int ext = 0; ext < 2; ext++) begin
      spec.ext_length[ext] = ($urandom_range(99) < 5) ? 8'($urandom_range(10, 8)) :
          8'($urandom_range(7));
    end

    // UDP
    if ($urandom_range(99) < 5) begin
      spec.udp_port = ($urandom_range(1) == 0) ? 16'd320 : 16'h3F01;
    end
    draw = $urandom_range(99);
    spec.udp_extra = (draw < 40) ? 0 : (draw < 80) ?
        $urandom_range(20, 1) : (draw < 90) ? -$urandom_range(10, 1) : $urandom_range(2100, 1800);
    if ($urandom_range(99) < 10) begin
      spec.udp_csum = 16'h0000;
    end

    // PTP
    draw = $urandom_range(99);
    spec.ptp_first = {
      4'($urandom),
      (draw < 80) ? 4'($urandom_range(
          3
      )) : (draw < 95) ? 4'($urandom_range(
          15, 8
      )) : 4'($urandom_range(
          7, 4
      ))
    };
    spec.ptp_version = {4'($urandom), ($urandom_range(99) < 90) ? 4'd2 : 4'($urandom_range(1))};
    draw = $urandom_range(99);
    spec.msg_length = (draw < 50) ? 16'd44 : (draw < 80) ? 16'd54 : 16'($urandom_range(100));
    spec.body = 44 + 10 * $urandom_range(2);

    // faults and spacing
    if ($urandom_range(99) < 15) begin
      spec.cut = $urandom_range(120, 1);
    end
    if ($urandom_range(99) < 10) begin
      spec.error_at = $urandom_range(110);
      draw = $urandom_range(3);
      spec.error_char = (draw == 0) ? CH_IDLE : (draw == 1) ? CH_TERM : CH_ERROR;
    end
    spec.gap = ($urandom_range(99) < 40) ? 0 : $urandom_range(3, 1);
    spec.cut_by_start = ($urandom_range(99) < 3);
    if ($urandom_range(99) < 2) begin
      spec.min_size = JUMBO_FRAME;
    end
    return spec;
  endfunction

  // ==========================================================================
  // Reference of the frame tracker, one lane at a time
  // ==========================================================================
  function automatic gmii_expect_t gmii_model(input gmii_word_t in_word);
    gmii_expect_t expect_word;
    logic         start0;
    logic         start4;

    start0 = in_word.ctrl[0] && (in_word.data[7:0] == CH_START);
    start4 = in_word.ctrl[4] && (in_word.data[39:32] == CH_START);
    expect_word = '0;
    expect_word.sof = start0 || start4;
    expect_word.sof_lane4 = start4;
    expect_word.data = model_open && !expect_word.sof;
    expect_word.lane4 = model_lane4;
    expect_word.widx = widx_t'(model_widx);

    if (expect_word.data) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (!(model_lane4 && (model_widx == 0) && (lane < 4)) && in_word.ctrl[lane]) begin
          expect_word.ctrl_lanes[lane] = 1'b1;
          if ((in_word.data[8*lane+:8] == CH_TERM) && !expect_word.term) begin
            expect_word.term = 1'b1;
            expect_word.term_lane = 3'(lane);
          end
        end
      end
      if (expect_word.term) begin
        model_open = 1'b0;
      end
      if (model_widx < 255) begin
        model_widx++;
      end
    end

    if (expect_word.sof) begin
      model_open  = 1'b1;
      model_lane4 = start4;
      model_widx  = 0;
    end
    return expect_word;
  endfunction

  // ==========================================================================
  // Reference parser, one byte at a time
  // ==========================================================================
  // first line offset in FIRST..LAST that is no data byte of the frame, or -1
  function automatic int blocked(input int first, input int last);
    for (int offset = first; offset <= last; offset++) begin
      if ((offset >= LANES * line_words) || line_ctrl[offset]) begin
        return offset;
      end
    end
    return -1;
  endfunction

  function automatic logic [7:0] line_byte(input int offset);
    return (offset < LANES * line_words) ? line_data[offset] : 8'h00;
  endfunction

  function automatic expect_t rejected(input int offset);
    expect_t result;
    result = '0;
    result.hdr_word = 16'(offset / LANES);
    result.tag_word = 16'(offset / LANES);
    return result;
  endfunction

  function automatic expect_t walk(input int max_vlan, input int base);
    expect_t        result;
    int             scan;
    int             stop;
    int             type_at;
    int             vlans;
    int             l3;
    int             udp;
    int             ptp;
    int             ext;
    int             trailer_at;
    bit             more;
    logic    [15:0] ether;
    logic    [ 7:0] next;
    logic    [ 7:0] ext_length;
    logic    [ 7:0] flags;
    int             udp_length;
    int             msg_length;
    class_e         cls;

    result     = '0;
    scan       = base;
    type_at    = base + 12;
    vlans      = 0;
    udp        = 0;
    udp_length = 0;
    more       = 1'b1;

    // EtherType and tags
    while (more) begin
      stop = blocked(scan, type_at + 1);
      if (stop >= 0) return rejected(stop);
      scan  = type_at + 2;
      ether = {line_data[type_at], line_data[type_at+1]};
      if (((ether == ETH_VLAN) || (ether == ETH_QINQ)) && (vlans < max_vlan)) begin
        vlans++;
        type_at += 4;
      end else begin
        more = 1'b0;
      end
    end
    l3 = type_at + 2;

    if (ether == ETH_PTP) begin
      cls = CLASS_L2;
      ptp = l3;
    end else if (ether == ETH_IPV4) begin
      cls  = CLASS_IPV4;
      stop = blocked(scan, l3);
      if (stop >= 0) return rejected(stop);
      scan = l3 + 1;
      if ((line_data[l3][7:4] != 4'd4) || (line_data[l3][3:0] < 4'd5)) return rejected(l3);
      stop = blocked(scan, l3 + 7);
      if (stop >= 0) return rejected(stop);
      scan = l3 + 8;
      if ((line_data[l3+6][5:0] != 0) || (line_data[l3+7] != 0)) return rejected(l3 + 7);
      stop = blocked(scan, l3 + 9);
      if (stop >= 0) return rejected(stop);
      scan = l3 + 10;
      if (line_data[l3+9] != IP_PROTO_UDP) return rejected(l3 + 9);
      udp = l3 + 4 * int'(line_data[l3][3:0]);
    end else if (ether == ETH_IPV6) begin
      cls  = CLASS_IPV6;
      stop = blocked(scan, l3 + 6);
      if (stop >= 0) return rejected(stop);
      scan = l3 + 7;
      next = line_data[l3+6];
      if ((next != IP6_HOP_BY_HOP) && (next != IP6_DEST_OPTS) && (next != IP_PROTO_UDP)) begin
        return rejected(l3 + 6);
      end
      ext = l3 + 40;
      if (next == IP6_HOP_BY_HOP) begin
        stop = blocked(scan, ext + 1);
        if (stop >= 0) return rejected(stop);
        scan       = ext + 2;
        next       = line_data[ext];
        ext_length = line_data[ext+1];
        if ((ext_length > 7) || ((next != IP6_DEST_OPTS) && (next != IP_PROTO_UDP))) begin
          return rejected(ext + 1);
        end
        ext += 8 * (int'(ext_length) + 1);
      end
      if (next == IP6_DEST_OPTS) begin
        stop = blocked(scan, ext + 1);
        if (stop >= 0) return rejected(stop);
        scan       = ext + 2;
        next       = line_data[ext];
        ext_length = line_data[ext+1];
        if ((ext_length > 7) || (next != IP_PROTO_UDP)) return rejected(ext + 1);
        ext += 8 * (int'(ext_length) + 1);
      end
      udp = ext;
    end else begin
      return rejected(type_at + 1);
    end

    // UDP header
    if (cls != CLASS_L2) begin
      stop = blocked(scan, udp + 3);
      if (stop >= 0) return rejected(stop);
      scan = udp + 4;
      if ({line_data[udp+2], line_data[udp+3]} != UDP_PTP_EVENT) return rejected(udp + 3);
      stop = blocked(scan, udp + 7);
      if (stop >= 0) return rejected(stop);
      scan = udp + 8;
      udp_length = int'({line_data[udp+4], line_data[udp+5]});
      ptp = udp + 8;
      result.desc.csum_zero = (cls == CLASS_IPV4) &&
          ({line_data[udp+6], line_data[udp+7]} == 16'h0000);
    end

    // PTP header
    stop = blocked(scan, ptp + 1);
    if (stop >= 0) return rejected(stop);
    scan = ptp + 2;
    if ((line_data[ptp][3:0] > 4'd3) || (line_data[ptp+1][3:0] != 4'd2)) return rejected(ptp + 1);
    stop = blocked(scan, ptp + 3);
    if (stop >= 0) return rejected(stop);
    msg_length = int'({line_data[ptp+2], line_data[ptp+3]});

    result.desc.cls = cls;
    result.desc.msg_type = line_data[ptp][3:0];
    result.desc.ptp_off = 8'(ptp);
    result.desc.malformed = (msg_length < PTP_MIN_LENGTH) ||
        ((cls != CLASS_L2) && (udp_length < msg_length + 8));
    trailer_at = udp + udp_length - 2;
    result.desc.trailer = (cls == CLASS_IPV6) && (udp_length >= msg_length + 10) &&
        (trailer_at + 1 <= LINE_LIMIT);
    if (cls == CLASS_IPV4) begin
      result.desc.csum_off = loff_t'(udp + 6);
    end else if (result.desc.trailer) begin
      result.desc.csum_off = loff_t'(trailer_at);
    end
    result.hdr_word = 16'((ptp + 3) / LANES);

    // tag fields arrive whole words at a time, control characters included
    result.desc.domain = line_byte(ptp + PTP_DOMAIN);
    flags = line_byte(ptp + PTP_FLAGS);
    result.desc.two_step = flags[TWO_STEP_BIT];
    result.desc.seq_id = {line_byte(ptp + PTP_SEQ_ID), line_byte(ptp + PTP_SEQ_ID + 1)};
    result.tag_word = 16'((ptp + PTP_SEQ_ID + 1) / LANES);
    if (line_words < int'(result.tag_word)) begin
      result.tag_word = 16'(line_words);
    end
    return result;
  endfunction

  // expected tracker outputs for every word, then a walk of every frame
  task automatic compute_expectations();
    expect_set_t expect_set;
    model_open  = 1'b0;
    model_lane4 = 1'b0;
    model_widx  = 0;
    foreach (stream_q[index]) begin
      gmii_q.push_back(gmii_model(stream_q[index]));
    end

    foreach (stream_q[index]) begin
      if (gmii_q[index].sof) begin
        line_words = 0;
        for (int next = index + 1; next < stream_q.size(); next++) begin
          if (!gmii_q[next].data || (line_words * LANES >= LINE_MAX)) break;
          for (int lane = 0; lane < LANES; lane++) begin
            line_data[LANES*line_words+lane] = stream_q[next].data[8*lane+:8];
            line_ctrl[LANES*line_words+lane] = stream_q[next].ctrl[lane];
          end
          line_words++;
          if (gmii_q[next].term) break;
        end
        for (int variant = 0; variant < VARIANTS; variant++) begin
          expect_set[variant] = walk(variant, gmii_q[index].sof_lane4 ? 4 : 0);
        end
        start_q.push_back(index);
        expect_q.push_back(expect_set);
      end
    end
  endtask

  // ==========================================================================
  // Directed frames
  // ==========================================================================
  task automatic directed_frames();
    spec_t spec;
    int    start;

    // every class behind zero to three tags, both start lanes
    for (int lane4 = 0; lane4 < 2; lane4++) begin
      for (int vlans = 0; vlans < 4; vlans++) begin
        for (int kind = KIND_L2; kind <= KIND_OTHER; kind++) begin
          spec = base_spec(kind, 1'(lane4));
          spec.vlans = vlans;
          append_frame(spec);
        end
      end
    end

    // messageType 0 to 15 and versionPTP
    for (int lane4 = 0; lane4 < 2; lane4++) begin
      for (int kind = KIND_L2; kind <= KIND_IPV6; kind++) begin
        for (int msg_type = 0; msg_type < 16; msg_type++) begin
          spec = base_spec(kind, 1'(lane4));
          spec.ptp_first = {4'($urandom), 4'(msg_type)};
          append_frame(spec);
        end
        for (int version = 0; version < 3; version++) begin
          spec = base_spec(kind, 1'(lane4));
          spec.ptp_version = (version == 0) ? 8'h01 : (version == 1) ? 8'h03 : 8'h12;
          append_frame(spec);
        end
      end
    end

    // IHL 4 to 15, fragments, version and protocol
    for (int lane4 = 0; lane4 < 2; lane4++) begin
      for (int ihl = 4; ihl < 16; ihl++) begin
        spec = base_spec(KIND_IPV4, 1'(lane4));
        spec.ihl = ihl;
        append_frame(spec);
      end
      for (int fault = 0; fault < 6; fault++) begin
        spec = base_spec(KIND_IPV4, 1'(lane4));
        case (fault)
          0: spec.frag_high = 8'h20;
          1: spec.frag_low = 8'h01;
          2: spec.frag_high = 8'h01;
          3: spec.frag_high = 8'hC0;
          4: spec.ip_version = 4'd6;
          default: spec.protocol = 8'd6;
        endcase
        append_frame(spec);
      end
    end

    // UDP port, lengths and checksum
    for (int lane4 = 0; lane4 < 2; lane4++) begin
      for (int kind = KIND_IPV4; kind <= KIND_IPV6; kind++) begin
        for (int fault = 0; fault < 12; fault++) begin
          spec = base_spec(kind, 1'(lane4));
          case (fault)
            0: spec.udp_port = 16'd320;
            1: spec.udp_port = 16'h3F01;
            2: spec.msg_length = 16'd43;
            3: spec.msg_length = 16'd0;
            4: spec.msg_length = 16'hFFFF;
            5: spec.udp_extra = -1;
            6: spec.udp_extra = -52;
            7: spec.udp_csum = 16'h0000;
            8: spec.udp_extra = 1;
            9: spec.udp_extra = 2;
            10: spec.udp_extra = 10;
            default: spec.udp_extra = 2000;
          endcase
          append_frame(spec);
        end
      end
    end

    // IPv6 extension headers
    for (int lane4 = 0; lane4 < 2; lane4++) begin
      for (int chain = 0; chain < 8; chain++) begin
        for (int length = 0; length < 9; length += 4) begin
          spec = base_spec(KIND_IPV6, 1'(lane4));
          spec.vlans = chain % 3;
          spec.udp_extra = 2;
          spec.ext_length[0] = 8'(length);
          spec.ext_length[1] = 8'(7 - length % 8);
          case (chain)
            0: spec.exts = 0;
            1: spec.exts = 1;
            2: begin
              spec.exts = 1;
              spec.ext_type[0] = IP6_DEST_OPTS;
            end
            3: spec.exts = 2;
            4: begin
              spec.exts = 2;
              spec.ext_type[0] = IP6_DEST_OPTS;
              spec.ext_type[1] = IP6_HOP_BY_HOP;
            end
            5: begin
              spec.exts = 2;
              spec.ext_type[1] = IP6_HOP_BY_HOP;
            end
            6: begin
              spec.exts = 1;
              spec.ext_type[0] = 8'd43;
            end
            default: begin
              spec.exts = 2;
              spec.ext_type[0] = IP6_DEST_OPTS;
              spec.ext_type[1] = IP6_DEST_OPTS;
            end
          endcase
          append_frame(spec);
        end
      end
    end

    // runts ending inside the header and error characters in it
    for (int lane4 = 0; lane4 < 2; lane4++) begin
      for (int kind = KIND_L2; kind <= KIND_IPV6; kind++) begin
        for (int vlans = 0; vlans < 2; vlans++) begin
          for (int position = 0; position < 110; position++) begin
            spec = base_spec(kind, 1'(lane4));
            spec.vlans = vlans;
            spec.cut = position + 1;
            spec.gap = position % 3;
            append_frame(spec);
            spec = base_spec(kind, 1'(lane4));
            spec.vlans = vlans;
            spec.error_at = position;
            spec.error_char = (position % 4 == 0) ? CH_IDLE : CH_ERROR;
            append_frame(spec);
          end
        end
      end
    end

    // back to back at the smallest gap, every terminate lane
    for (int size = MIN_FRAME; size < MIN_FRAME + 16; size++) begin
      for (int kind = KIND_L2; kind <= KIND_IPV6; kind++) begin
        spec = base_spec(kind, 1'(size % 2));
        spec.min_size = size;
        spec.gap = 0;
        append_frame(spec);
      end
    end

    // frames cut by the next start, and a frame past the 2 KB index limit
    for (int position = 8; position < 90; position += 9) begin
      spec = base_spec(KIND_IPV4, 1'(position % 2));
      spec.cut = position;
      spec.cut_by_start = 1'b1;
      append_frame(spec);
      spec = base_spec(KIND_L2, 1'(position % 2));
      spec.gap = 0;
      append_frame(spec);
    end
    spec = base_spec(KIND_L2, 1'b0);
    spec.min_size = JUMBO_FRAME;
    append_frame(spec);
    spec = base_spec(KIND_IPV4, 1'b1);
    spec.min_size = JUMBO_FRAME;
    append_frame(spec);

    // control characters among the preamble lanes after a lane-4 start,
    // and a start in lane 0 beside the one in lane 4
    for (int lane = 0; lane < 4; lane++) begin
      for (int kind = KIND_L2; kind <= KIND_IPV6; kind++) begin
        spec  = base_spec(kind, 1'b1);
        start = stream_q.size() + spec.gap;
        append_frame(spec);
        stream_q[start+1].data[8*lane+:8] = (kind == KIND_IPV4) ? CH_ERROR : CH_TERM;
        stream_q[start+1].ctrl[lane] = 1'b1;
        if (kind == KIND_IPV6) begin
          stream_q[start].data[7:0] = CH_START;
          stream_q[start].ctrl[0]   = 1'b1;
        end
      end
    end
  endtask

  // ==========================================================================
  // Checker
  // ==========================================================================
  task automatic fail(input string message);
    $fatal(1, "tb_agr_parse: %s", message);
  endtask

  task automatic check_cycle(input int cycle);
    gmii_expect_t expect_word;
    expect_t      expected;
    int           start;
    bit           hdr_expected;
    bit           tag_expected;

    // frame tracker
    expect_word = gmii_q[cycle];
    if ((sof !== expect_word.sof) || (sof_lane4 !== expect_word.sof_lane4) ||
        (data !== expect_word.data) || (term !== expect_word.term) ||
        (ctrl_lanes !== expect_word.ctrl_lanes)) begin
      fail($sformatf(
           "cycle %0d: tracker sof %b/%b data %b term %b ctrl %h, expected %b/%b %b %b %h",
           cycle,
           sof,
           sof_lane4,
           data,
           term,
           ctrl_lanes,
           expect_word.sof,
           expect_word.sof_lane4,
           expect_word.data,
           expect_word.term,
           expect_word.ctrl_lanes
           ));
    end
    if (expect_word.data && ((widx !== expect_word.widx) || (lane4 !== expect_word.lane4))) begin
      fail($sformatf(
           "cycle %0d: tracker widx %0d lane4 %b, expected %0d %b",
           cycle,
           widx,
           lane4,
           expect_word.widx,
           expect_word.lane4
           ));
    end
    if (expect_word.term && (term_lane !== expect_word.term_lane)) begin
      fail($sformatf(
           "cycle %0d: terminate lane %0d, expected %0d", cycle, term_lane, expect_word.term_lane));
    end

    // parser flags and descriptor
    while ((frame_index < start_q.size()) && (start_q[frame_index] < cycle)) begin
      frame_index++;
    end
    for (int variant = 0; variant < VARIANTS; variant++) begin
      hdr_expected = 1'b0;
      tag_expected = 1'b0;
      expected = '0;
      start = 0;
      if (frame_index > 0) begin
        start = start_q[frame_index-1];
        expected = expect_q[frame_index-1][variant];
        hdr_expected = (cycle >= start + 2 + int'(expected.hdr_word));
        tag_expected = (cycle >= start + 2 + int'(expected.tag_word));
      end
      if ((hdr_valid[variant] !== hdr_expected) || (tag_valid[variant] !== tag_expected)) begin
        fail($sformatf(
             "cycle %0d frame %0d MAX_VLAN %0d: hdr/tag valid %b/%b, expected %b/%b",
             cycle,
             frame_index - 1,
             variant,
             hdr_valid[variant],
             tag_valid[variant],
             hdr_expected,
             tag_expected
             ));
      end
      if (hdr_expected && (desc[variant].cls !== expected.desc.cls)) begin
        fail($sformatf(
             "cycle %0d frame %0d MAX_VLAN %0d: class %0d, expected %0d",
             cycle,
             frame_index - 1,
             variant,
             desc[variant].cls,
             expected.desc.cls
             ));
      end
      if (hdr_expected && (expected.desc.cls != CLASS_NONE) &&
          ((desc[variant].msg_type !== expected.desc.msg_type) ||
           (desc[variant].ptp_off !== expected.desc.ptp_off) ||
           (desc[variant].csum_off !== expected.desc.csum_off) ||
           (desc[variant].csum_zero !== expected.desc.csum_zero) ||
           (desc[variant].trailer !== expected.desc.trailer) ||
           (desc[variant].malformed !== expected.desc.malformed))) begin
        fail($sformatf(
             "cycle %0d frame %0d MAX_VLAN %0d: header %p, expected %p",
             cycle,
             frame_index - 1,
             variant,
             desc[variant],
             expected.desc
             ));
      end
      if (tag_expected && (expected.desc.cls != CLASS_NONE) &&
          ((desc[variant].domain !== expected.desc.domain) ||
           (desc[variant].two_step !== expected.desc.two_step) ||
           (desc[variant].seq_id !== expected.desc.seq_id))) begin
        fail($sformatf(
             "cycle %0d frame %0d MAX_VLAN %0d: tag %p, expected %p",
             cycle,
             frame_index - 1,
             variant,
             desc[variant],
             expected.desc
             ));
      end

      // what the run reached, counted at the first valid cycle
      if ((frame_index > 0) && (cycle == start + 2 + int'(expected.hdr_word))) begin
        class_count[variant][expected.desc.cls]++;
        if (variant == VARIANTS - 1) begin
          malformed_count += int'(expected.desc.malformed);
          trailer_count += int'(expected.desc.trailer);
          csum_zero_count += int'(expected.desc.csum_zero);
        end
      end
      if ((frame_index > 0) && (variant == VARIANTS - 1) && (expected.desc.cls != CLASS_NONE) &&
          (cycle == start + 2 + int'(expected.tag_word)) &&
          (int'(expected.tag_word) < (int'(expected.desc.ptp_off) + PTP_SEQ_ID + 1) / LANES)) begin
        tag_cut_count++;
      end
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    word  = GMII_IDLE;
    rst_n = 1'b0;
    for (int index = 0; index < RESET_CYCLES + 4; index++) begin
      stream_q.push_back(GMII_IDLE);
    end
    directed_frames();
    for (int index = 0; index < RANDOM_FRAMES; index++) begin
      append_frame(random_spec());
    end
    for (int index = 0; index < TAIL_WORDS; index++) begin
      stream_q.push_back(GMII_IDLE);
    end
    compute_expectations();

    frame_index = 0;
    foreach (stream_q[cycle]) begin
      word  <= stream_q[cycle];
      rst_n <= (cycle >= RESET_CYCLES);
      @(negedge clk);
      if (cycle >= RESET_CYCLES) begin
        check_cycle(cycle);
      end
      @(posedge clk);
    end

    // the run must have reached every class and flag
    for (int variant = 0; variant < VARIANTS; variant++) begin
      if ((class_count[variant][CLASS_L2] == 0) || (class_count[variant][CLASS_IPV4] == 0) ||
          (class_count[variant][CLASS_IPV6] == 0) || (class_count[variant][CLASS_NONE] == 0)) begin
        fail($sformatf("MAX_VLAN %0d: a class was never decided", variant));
      end
    end
    if ((malformed_count == 0) || (trailer_count == 0) || (csum_zero_count == 0) ||
        (tag_cut_count == 0)) begin
      fail("malformed, trailer, zero checksum or cut tag never seen");
    end
    $display("TEST PASSED agr_parse");
    $finish;
  end

endmodule
