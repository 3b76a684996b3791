// ============================================================================
// tb_agr_path.sv: path testbench with a reference of every edit
// ============================================================================
module tb_agr_path;
  import agr_pkg::*;

  // ==========================================================================
  // Reference constants
  // ==========================================================================
  localparam int KIND_L2 = 0;
  localparam int KIND_IPV4 = 1;
  localparam int KIND_IPV6 = 2;
  localparam int KIND_OTHER = 3;

  localparam longint unsigned RES_START = 64'h0000_0123_4567_8000;
  localparam longint unsigned RES_STEP = 64'd167772;
  localparam longint unsigned TOD_SEC_START = 64'h0000_5A5A_0001;
  localparam longint unsigned TOD_NSEC_START = 64'd999_996_000;
  localparam longint unsigned TOD_FRAC_START = 64'h0000_0000_7000_0000;
  localparam longint unsigned TOD_STEP = {30'd0, 2'd2, 32'h8F5C_28F6};
  localparam longint unsigned NS_PER_SEC = 64'd1_000_000_000;
  localparam int OUT_DELAY = 6;
  localparam int LINE_LAST = 2047;
  localparam int LONGEST_FRAME = 16383;

  typedef byte unsigned bytes_t[$];
  typedef bit ctrl_t[$];

  // ==========================================================================
  // Seeded generator
  // ==========================================================================
  int unsigned rnd_state;

  function automatic int unsigned rnd();
    rnd_state = rnd_state ^ (rnd_state << 13);
    rnd_state = rnd_state ^ (rnd_state >> 17);
    rnd_state = rnd_state ^ (rnd_state << 5);
    return rnd_state;
  endfunction

  function automatic int unsigned rnd_range(int unsigned low, int unsigned high);
    return low + (rnd() % (high - low + 1));
  endfunction

  // ==========================================================================
  // Reference arithmetic
  // ==========================================================================
  function automatic bit [31:0] crc32(bytes_t data);
    bit [31:0] value;
    value = 32'hFFFF_FFFF;
    foreach (data[index]) begin
      value = value ^ 32'(data[index]);
      repeat (8) value = value[0] ? ((value >> 1) ^ 32'hEDB8_8320) : (value >> 1);
    end
    return ~value;
  endfunction

  function automatic bit [31:0] ones_sum(bytes_t data, int first, int count, bit [31:0] start);
    bit [31:0] sum;
    sum = start;
    for (int index = 0; index < count; index += 2) begin
      sum += 32'({data[first+index], (index + 1 < count) ? data[first+index+1] : 8'h00});
    end
    return sum;
  endfunction

  function automatic bit [15:0] ones_fold(bit [31:0] sum);
    while (sum[31:16] != 0) sum = 32'(sum[15:0]) + 32'(sum[31:16]);
    return sum[15:0];
  endfunction

  // the step epoch changes every 29 cycles
  function automatic epoch_t epoch_at(int when);
    return epoch_t'(when / 29);
  endfunction

  function automatic corr_t res_at(int when);
    return RES_START + RES_STEP * longint'(when);
  endfunction

  function automatic tod_t tod_at(int when);
    longint unsigned total;
    longint unsigned nsec_total;
    tod_t            value;
    total      = TOD_FRAC_START + TOD_STEP * longint'(when);
    nsec_total = TOD_NSEC_START + (total >> 32);
    value.frac = total[31:0];
    value.nsec = NSEC_W'(nsec_total % NS_PER_SEC);
    value.sec  = SEC_W'(TOD_SEC_START + nsec_total / NS_PER_SEC);
    return value;
  endfunction

  function automatic tod_ns_t tod_round(tod_t time_of_day, longint unsigned offset);
    longint unsigned x;
    longint unsigned nsec;
    tod_ns_t         value;
    x    = longint'(time_of_day.frac) + (offset << 16) + 64'h8000_0000;
    nsec = longint'(time_of_day.nsec) + (x >> 32);
    value.sec = time_of_day.sec;
    if (nsec >= NS_PER_SEC) begin
      nsec -= NS_PER_SEC;
      value.sec = value.sec + 1;
    end
    value.nsec = NSEC_W'(nsec);
    return value;
  endfunction

  // ==========================================================================
  // Frame description
  // ==========================================================================
  typedef struct {
    int               kind;
    int               vlans;
    int               ihl;
    bit               lane4;
    int               msg_type;
    int               version;
    bit               two_step;
    byte unsigned     domain;
    shortint unsigned seq_id;
    longint unsigned  corr_old;
    bit [79:0]        origin_old;
    int               msg_len;
    int               carried;
    int               udp_extra;
    bit               csum_zero;
    int               min_len;
    int               error_at;
    byte unsigned     error_char;
    int               cut_len;
    bit               bad_fcs;
    int               gap;
    bit               no_term;
    hint_t            hint;
    int               lock_drop;
    int               set_drop;
  } frame_t;

  function automatic frame_t frame_default();
    frame_t frame;
    frame.kind       = KIND_L2;
    frame.vlans      = 0;
    frame.ihl        = 5;
    frame.lane4      = 1'b0;
    frame.msg_type   = 0;
    frame.version    = 2;
    frame.two_step   = 1'b0;
    frame.domain     = 8'(rnd());
    frame.seq_id     = 16'(rnd());
    frame.corr_old   = {rnd(), rnd()} & 64'h0000_00FF_FFFF_FFFF;
    frame.origin_old = '0;
    frame.msg_len    = PTP_MIN_LENGTH;
    frame.carried    = -1;
    frame.udp_extra  = 0;
    frame.csum_zero  = 1'b0;
    frame.min_len    = 64;
    frame.error_at   = -1;
    frame.error_char = CH_ERROR;
    frame.cut_len    = -1;
    frame.bad_fcs    = 1'b0;
    frame.gap        = 12;
    frame.no_term    = 1'b0;
    frame.hint       = hint_t'(rnd_range(1000, 3_000_000));
    frame.lock_drop  = -1;
    frame.set_drop   = -1;
    return frame;
  endfunction

  // ==========================================================================
  // Stream of one path with its expected output
  // ==========================================================================
  class path_stream;
    bit                            ingress;
    string                         name;
    gmii_word_t                    in_words           [$];
    gmii_word_t                    exp_words          [$];
    path_settings_t                set_words          [$];
    bit                            tvalid_words       [$];
    bit                            svalid_words       [$];
    hint_t                         hint_at[int];
    path_settings_t                settings;
    bit                            time_valid;
    bit                            settings_valid;
    path_events_t                  exp_events         [$];
    int                            exp_origin_nonzero;
    shortint unsigned              exp_ts_seq         [$];
    bit                            exp_ts_short       [$];
    tod_ns_t                       exp_ts_tod         [$];
    corr_t                         exp_ts_corr        [$];
    epoch_t                        exp_ts_epoch       [$];
    byte unsigned                  exp_ts_domain      [$];
    bit                            exp_ts_no_domain   [$];
    int                            exp_ts_type        [$];
    bit                            exp_event_ts       [$];
    int                            count_queued;
    int                            frames;
    int                            lost_next;
    int                            count_errored;
    int                            count_edited;
    int                            count_skipped;
    int                            count_forced;
    int                            count_lost;
    int                            count_cut;
    int                            count_rollover;
    int                            count_unterminated;
    int                            count_trailer;
    int                            count_trailer_cut;
    int                            count_trailer_high;
    int                            count_tag_ctrl;
    int                            count_lock_drop;
    int                            count_set_drop;
    int                            count_trailer_beyond;

    logic             [ LANES-1:0] lane_ctrl;
    logic             [DATA_W-1:0] lane_data;
    logic             [ LANES-1:0] exp_ctrl;
    logic             [DATA_W-1:0] exp_data;
    int                            lane;

    function new(bit is_ingress, string label);
      ingress            = is_ingress;
      name               = label;
      settings           = '0;
      time_valid         = 1'b1;
      settings_valid     = 1'b1;
      exp_origin_nonzero = 0;
      frames             = 0;
      lost_next          = 0;
      count_errored      = 0;
      count_edited       = 0;
      count_skipped      = 0;
      count_forced       = 0;
      count_lost         = 0;
      count_cut          = 0;
      count_rollover     = 0;
      count_unterminated = 0;
      count_trailer      = 0;
      count_trailer_cut  = 0;
      count_trailer_high   = 0;
      count_tag_ctrl       = 0;
      count_lock_drop      = 0;
      count_set_drop       = 0;
      count_trailer_beyond = 0;
      count_queued       = 0;
      lane               = 0;
    endfunction

    function int cycle();
      return in_words.size();
    endfunction

    function void put(bit ctrl, byte unsigned data, bit out_ctrl, byte unsigned out_data);
      lane_ctrl[lane]      = ctrl;
      lane_data[8*lane+:8] = data;
      exp_ctrl[lane]       = out_ctrl;
      exp_data[8*lane+:8]  = out_data;
      lane++;
      if (lane == LANES) begin
        in_words.push_back('{ctrl: lane_ctrl, data: lane_data});
        exp_words.push_back('{ctrl: exp_ctrl, data: exp_data});
        set_words.push_back(settings);
        tvalid_words.push_back(time_valid);
        svalid_words.push_back(settings_valid);
        lane = 0;
      end
    endfunction

    function void idle_byte();
      put(1'b1, CH_IDLE, 1'b1, CH_IDLE);
    endfunction

    function void idle_words(int count);
      while (lane != 0) idle_byte();
      repeat (count * LANES) idle_byte();
    endfunction

    // --------------------------------------------------------------------------
    // Frame bytes
    // --------------------------------------------------------------------------
    function void build(frame_t frame, output bytes_t data, output int ptp, output int udp);
      bytes_t ptp_bytes;
      int     ip_start;
      int     udp_len;
      data = {};
      udp  = -1;
      data = {8'h01, 8'h1B, 8'h19, 8'h00, 8'h00, 8'h00, 8'h02, 8'h00, 8'h5E, 8'h10, 8'h20, 8'h30};
      for (int tag = 0; tag < frame.vlans; tag++) begin
        data.push_back((tag == 0 && frame.vlans == 2) ? 8'h88 : 8'h81);
        data.push_back((tag == 0 && frame.vlans == 2) ? 8'hA8 : 8'h00);
        data.push_back(8'h00);
        data.push_back(8'(10 + tag));
      end
      case (frame.kind)
        KIND_L2: begin
          data.push_back(8'h88);
          data.push_back(8'hF7);
        end
        KIND_IPV4: begin
          data.push_back(8'h08);
          data.push_back(8'h00);
        end
        KIND_IPV6: begin
          data.push_back(8'h86);
          data.push_back(8'hDD);
        end
        default: begin
          data.push_back(8'h08);
          data.push_back(8'h06);
        end
      endcase

      // PTP message
      ptp_bytes = {};
      for (int index = 0; index < PTP_MIN_LENGTH || index < frame.msg_len; index++) begin
        ptp_bytes.push_back(8'(rnd()));
      end
      ptp_bytes[0] = 8'(frame.msg_type);
      ptp_bytes[1] = 8'(frame.version);
      ptp_bytes[2] = 8'(frame.msg_len >> 8);
      ptp_bytes[3] = 8'(frame.msg_len);
      ptp_bytes[4] = frame.domain;
      ptp_bytes[5] = 8'h00;
      ptp_bytes[6] = {6'(rnd()), frame.two_step, 1'(rnd())};
      for (int index = 0; index < 8; index++)
      ptp_bytes[8+index] = 8'(frame.corr_old >> (56 - 8 * index));
      ptp_bytes[30] = 8'(frame.seq_id >> 8);
      ptp_bytes[31] = 8'(frame.seq_id);
      for (int index = 0; index < 10; index++) begin
        ptp_bytes[34+index] = 8'(frame.origin_old >> (72 - 8 * index));
      end
      while (ptp_bytes.size() > frame.msg_len) void'(ptp_bytes.pop_back());
      if (frame.carried >= 0) begin
        while (ptp_bytes.size() > frame.carried) void'(ptp_bytes.pop_back());
      end
      udp_len = 8 + frame.msg_len + frame.udp_extra;

      case (frame.kind)
        KIND_IPV4: begin
          ip_start = data.size();
          data.push_back(8'(8'h40 | frame.ihl));
          data.push_back(8'h00);
          data.push_back(8'((4 * frame.ihl + udp_len) >> 8));
          data.push_back(8'(4 * frame.ihl + udp_len));
          data.push_back(8'h12);
          data.push_back(8'h34);
          data.push_back(8'h00);
          data.push_back(8'h00);
          data.push_back(8'h40);
          data.push_back(IP_PROTO_UDP);
          data.push_back(8'h00);
          data.push_back(8'h00);
          data = {data, 8'd10, 8'd1, 8'd2, 8'd3, 8'd10, 8'd1, 8'd2, 8'd4};
          repeat (4 * (frame.ihl - 5)) data.push_back(8'h01);
          begin
            bit [15:0] header;
            header = ~ones_fold(ones_sum(data, ip_start, 4 * frame.ihl, 0));
            data[ip_start+10] = header[15:8];
            data[ip_start+11] = header[7:0];
          end
        end
        KIND_IPV6: begin
          data = {
            data, 8'h60, 8'h00, 8'h00, 8'h00, 8'(udp_len >> 8), 8'(udp_len), IP_PROTO_UDP, 8'h40
          };
          for (int index = 0; index < 32; index++) data.push_back(8'(index + 1));
        end
        default: begin
        end
      endcase

      if (frame.kind == KIND_IPV4 || frame.kind == KIND_IPV6) begin
        udp  = data.size();
        data = {data, 8'h01, 8'h3F, 8'h01, 8'h3F, 8'(udp_len >> 8), 8'(udp_len), 8'h00, 8'h00};
      end
      ptp  = data.size();
      data = {data, ptp_bytes};
      if (udp >= 0) repeat (frame.udp_extra) data.push_back(8'(rnd()));
      if (udp >= 0) set_udp_csum(frame, data, udp, 0);
      while (data.size() + 4 < frame.min_len) data.push_back(8'h00);
    endfunction

    function bit [31:0] pseudo_sum(frame_t frame, bytes_t data, int udp);
      int        udp_len;
      bit [31:0] sum;
      udp_len = int'({data[udp+4], data[udp+5]});
      if (frame.kind == KIND_IPV4) begin
        sum = ones_sum(data, udp - 8, 8, 0);
      end else begin
        sum = ones_sum(data, udp - 32, 32, 0);
      end
      return sum + 32'(IP_PROTO_UDP) + 32'(udp_len);
    endfunction

    // full recomputation, with extra words that the checksum covers too
    function void set_udp_csum(frame_t frame, ref bytes_t data, input int udp,
                               input bit [31:0] extra);
      bit [31:0] sum;
      bit [15:0] value;
      int        udp_len;
      udp_len = int'({data[udp+4], data[udp+5]});
      data[udp+6] = 8'h00;
      data[udp+7] = 8'h00;
      if (frame.csum_zero) return;
      sum   = ones_sum(data, udp, udp_len, pseudo_sum(frame, data, udp)) + extra;
      value = ~ones_fold(sum);
      if (value == 16'h0000) value = 16'hFFFF;
      data[udp+6] = value[15:8];
      data[udp+7] = value[7:0];
    endfunction

    // --------------------------------------------------------------------------
    // Reference edit
    // --------------------------------------------------------------------------
    function void send(frame_t frame);
      bytes_t                 old_bytes;
      bytes_t                 new_bytes;
      ctrl_t                  is_ctrl;
      int                     ptp;
      int                     udp;
      int                     length;
      int                     start;
      int                     sample;
      bit                     cand;
      bit                     malformed;
      bit                     lost;
      action_t                action;
      op_e                    op;
      bit                     op_time;
      bit                     nonzero;
      bit                     refused;
      bit                     class_ok;
      bit                     corr_en;
      bit                     insert_en;
      bit                     long_frame;
      bit                     csum_lead;
      bit                     stop;
      bit                     wrote;
      bit                     corr_done;
      bit                     origin_done;
      bit                     flags_done;
      bit                     origin_nonzero;
      bit                     errored;
      bit                     force_error;
      longint unsigned        operand;
      longint unsigned        corr_new;
      tod_ns_t                tod_op;
      bit              [79:0] origin_new;
      bit              [31:0] fcs_delta;
      bit              [31:0] fcs_old;
      bytes_t                 body_old;
      bytes_t                 csum_source;
      bytes_t                 body_new;
      path_events_t           event_exp;
      bit                     set_ok;

      build(frame, old_bytes, ptp, udp);
      begin
        bit [31:0] fcs;
        fcs = crc32(old_bytes);
        if (frame.bad_fcs) fcs = fcs ^ 32'h0000_0100;
        for (int index = 0; index < 4; index++) old_bytes.push_back(8'(fcs >> (8 * index)));
      end
      if (frame.cut_len >= 0) begin
        while (old_bytes.size() > frame.cut_len) void'(old_bytes.pop_back());
      end
      length  = old_bytes.size();
      is_ctrl = {};
      foreach (old_bytes[index]) is_ctrl.push_back(1'b0);
      csum_source = old_bytes;
      if (frame.error_at >= 0 && frame.error_at < length) begin
        is_ctrl[frame.error_at]   = 1'b1;
        old_bytes[frame.error_at] = frame.error_char;
      end
      new_bytes = old_bytes;

      // start position
      if (frame.lane4) begin
        if (lane > 4) while (lane != 0) idle_byte();
        while (lane != 4) idle_byte();
      end else begin
        while (lane != 0) idle_byte();
      end
      start = cycle();
      if ($test$plusargs("verbose")) begin
        $display(
            "%s frame %0d start %0d kind %0d vlans %0d ihl %0d lane4 %0d type %0d len %0d err %0d cut %0d",
            name, frames, start, frame.kind, frame.vlans, frame.ihl, frame.lane4, frame.msg_type,
            length, frame.error_at, frame.cut_len);
      end
      sample = ingress ? start : start + OUT_DELAY;
      if (ingress) hint_at[start] = frame.hint;
      else hint_at[start+OUT_DELAY+1] = frame.hint;
      lost = (lost_next > 0);
      if (lost_next > 0) lost_next--;

      // classification
      // the parser needs bytes through ptp+3 as data
      cand = (frame.kind != KIND_OTHER) && (frame.version == 2) && (frame.msg_type < 4) &&
          (length > ptp + 3) && !(frame.error_at >= 0 && frame.error_at <= ptp + 3);
      malformed = (frame.msg_len < PTP_MIN_LENGTH);
      action = settings.actions[frame.msg_type%4];
      op = action.op;
      if (ingress && op == OP_INSERT) op = OP_PASS;
      op_time = (op == OP_SUB) || (op == OP_ADD);
      nonzero = (action != '0);
      // the time is valid only if the lock holds from the sample through s+6
      // the settings count only if they stay valid from the sample through s+6
      set_ok = settings_valid && !(frame.set_drop >= 1 && frame.set_drop <= 6);
      refused = !set_ok || malformed || ((op_time || action.enqueue) && (!time_valid ||
          (frame.lock_drop >= 1 && frame.lock_drop <= 6)));
      // a trailer byte past the saturating line offset counts as no trailer
      class_ok  = (frame.kind == KIND_L2) || (frame.kind == KIND_IPV4) ||
          (frame.kind == KIND_IPV6 && frame.udp_extra >= 2 &&
           udp + 6 + frame.msg_len + frame.udp_extra + (frame.lane4 ? 4 : 0) + 1 <= LINE_LAST);
      if (frame.kind == KIND_IPV6 && frame.udp_extra >= 2 && !class_ok) count_trailer_beyond++;
      corr_en = cand && !lost && class_ok && (op_time || action.asym) && !refused;
      insert_en = cand && !lost && class_ok && !ingress && (op == OP_INSERT) && !refused;
      long_frame = (length >= MIN_EDIT_FRAME) && !is_ctrl[MIN_EDIT_FRAME-1];

      // time operands
      if (ingress) begin
        operand = res_at(start) - longint'(settings.latency) - longint'(frame.hint);
      end else begin
        operand = res_at(sample) + longint'(settings.latency) + longint'(frame.hint);
      end
      corr_new = frame.corr_old;
      if (op == OP_ADD) corr_new += operand;
      if (op == OP_SUB) corr_new -= operand;
      if (action.asym) begin
        if (ingress) corr_new += longint'(settings.asym);
        else corr_new -= longint'(settings.asym);
      end
      tod_op         = tod_round(tod_at(sample), longint'(settings.latency) + longint'(frame.hint));
      origin_new     = {tod_op.sec, 2'b00, tod_op.nsec};

      // fields in the order they leave
      stop           = 1'b0;
      wrote          = 1'b0;
      corr_done      = 1'b0;
      origin_done    = 1'b0;
      flags_done     = 1'b0;
      origin_nonzero = 1'b0;
      // a non-zero UDP/IPv4 checksum reads the old flags and correctionField,
      // so their span with four bytes more decides every edit
      csum_lead      = (frame.kind == KIND_IPV4) && !frame.csum_zero;
      if (csum_lead && (corr_en || insert_en)) begin
        if (!span_ok(
                is_ctrl, length, long_frame, ptp + 6, ptp + 19
            ) || !span_ok(
                is_ctrl, length, long_frame, udp + 6, udp + 7
            )) begin
          stop = 1'b1;
        end
      end
      if (insert_en && !stop) begin
        if (!csum_lead && !span_ok(is_ctrl, length, long_frame, ptp + 6, ptp + 11)) begin
          stop = 1'b1;
        end else begin
          new_bytes[ptp+6] = new_bytes[ptp+6] & ~8'h02;
          flags_done = 1'b1;
        end
      end
      if (corr_en && !stop) begin
        if (!csum_lead && !span_ok(is_ctrl, length, long_frame, ptp + 8, ptp + 19)) begin
          stop = 1'b1;
        end else begin
          for (int index = 0; index < 8; index++)
          new_bytes[ptp+8+index] = 8'(corr_new >> (56 - 8 * index));
          corr_done = 1'b1;
        end
      end
      if (insert_en && !stop) begin
        if (!span_ok(is_ctrl, length, long_frame, ptp + 34, ptp + 47)) begin
          stop = 1'b1;
        end else begin
          for (int index = 0; index < 10; index++) begin
            new_bytes[ptp+34+index] = 8'(origin_new >> (72 - 8 * index));
          end
          origin_done    = 1'b1;
          origin_nonzero = (frame.kind == KIND_IPV4) && (frame.origin_old != '0);
        end
      end
      wrote = flags_done || corr_done || origin_done;

      // UDP/IPv6 trailer, the last field: trailer' = trailer + sum(m) - sum(m')
      // over the edited words, byte-swapped at an odd offset from the UDP header
      if (frame.kind == KIND_IPV6 && class_ok && (corr_en || insert_en) && !stop) begin
        int        trailer;
        int        place;
        bit [31:0] delta_sum;
        bit [15:0] inverse;
        bit [15:0] delta;
        bit [15:0] value;
        trailer = udp + 8 + frame.msg_len + frame.udp_extra - 2;
        if (!span_ok(is_ctrl, length, long_frame, trailer, trailer + 5)) begin
          stop = 1'b1;
          count_trailer_cut++;
        end else begin
          delta_sum = 0;
          for (int index = 0; index < 20; index += 2) begin
            bit take;
            take = (index < 2 && flags_done) || (index >= 2 && index < 10 && corr_done) ||
                (index >= 10 && origin_done);
            // 16-bit words, inverted before they widen
            place = ptp + 6 + index + ((index >= 10) ? 18 : 0);
            if (take) begin
              inverse = ~{old_bytes[place], old_bytes[place+1]};
              delta_sum += 32'(inverse);
              delta_sum += 32'({new_bytes[place], new_bytes[place+1]});
            end
          end
          delta = ones_fold(delta_sum);
          if ((trailer - udp) % 2 == 1) delta = {delta[7:0], delta[15:8]};
          inverse = ~{old_bytes[trailer], old_bytes[trailer+1]};
          value = ~ones_fold(32'(inverse) + 32'(delta));
          new_bytes[trailer] = value[15:8];
          new_bytes[trailer+1] = value[7:0];
          count_trailer++;
          if (trailer + (frame.lane4 ? 4 : 0) >= 2040) count_trailer_high++;
        end
      end

      // UDP/IPv4 checksum, with the old originTimestamp counted as zero
      if (frame.kind == KIND_IPV4 && wrote && !frame.csum_zero) begin
        bit [31:0] extra;
        bytes_t    csum_bytes;
        // the checksum leaves first, so it covers a planned insert even
        // when originTimestamp is cut later
        extra = 0;
        csum_bytes = new_bytes;
        if (frame.error_at >= 0 && frame.error_at < length) begin
          csum_bytes[frame.error_at] = csum_source[frame.error_at];
        end
        if (insert_en) begin
          extra = ones_sum(csum_source, ptp + 34, 10, 0);
          for (int index = 0; index < 10; index++) begin
            csum_bytes[ptp+34+index] = 8'(origin_new >> (72 - 8 * index));
          end
        end
        set_udp_csum(frame, csum_bytes, udp, extra);
        new_bytes[udp+6] = csum_bytes[udp+6];
        new_bytes[udp+7] = csum_bytes[udp+7];
      end

      // FCS delta over the bytes ahead of the last four
      fcs_delta = '0;
      if (length > 4) begin
        body_old  = old_bytes[0:length-5];
        body_new  = new_bytes[0:length-5];
        fcs_delta = crc32(body_old) ^ crc32(body_new);
      end
      for (int index = 0; index < 4 && length >= 4 && !frame.no_term; index++) begin
        if (!is_ctrl[length-4+index]) begin
          new_bytes[length-4+index] ^= 8'(fcs_delta >> (8 * index));
        end
      end

      // counting and the error character
      if (lost) begin
        errored     = cand;
        force_error = ingress && cand && !frame.no_term;
      end else begin
        errored = cand && (!set_ok || (nonzero && (refused || !long_frame || stop ||
            frame.no_term || (corr_en && !corr_done) || (insert_en && !origin_done) ||
            origin_nonzero)));
        force_error = ingress && cand && !frame.no_term && (!set_ok ||
            (op_time && !corr_done));
      end
      // the error character only replaces a data byte
      if (length >= 1 && is_ctrl[length-1]) force_error = 1'b0;
      event_exp = '0;
      if (errored) event_exp.errored = 1'b1;
      else if (cand && !lost && wrote) event_exp.edited = 1'b1;
      else if (cand && !lost && nonzero) event_exp.skipped = 1'b1;
      if (event_exp != '0) exp_events.push_back(event_exp);
      count_errored += event_exp.errored;
      count_edited += event_exp.edited;
      count_skipped += event_exp.skipped;
      count_forced += force_error;
      count_lost += lost;
      count_cut += stop && wrote;
      count_rollover += origin_done && (tod_op.sec != tod_at(sample).sec);
      count_unterminated += frame.no_term && (event_exp != '0);
      if (origin_nonzero) exp_origin_nonzero++;

      // Queue entries go with the counter event of an edited or skipped
      // frame whose action has QUEUE. The tag carries the data bits of
      // domainNumber and sequenceId as they enter, whatever their control
      // bits. The tag of a frame that ends ahead of sequenceId is not
      // specified.
      if (event_exp != '0) begin
        exp_event_ts.push_back((event_exp.edited || event_exp.skipped) && action.enqueue);
      end
      if ((event_exp.edited || event_exp.skipped) && action.enqueue) begin
        exp_ts_short.push_back(length <= ptp + 31);
        exp_ts_seq.push_back((length > ptp + 31) ? {old_bytes[ptp+30], old_bytes[ptp+31]} : 16'h0);
        exp_ts_tod.push_back(tod_op);
        exp_ts_corr.push_back(operand);
        exp_ts_epoch.push_back(epoch_at(sample));
        exp_ts_no_domain.push_back(length <= ptp + PTP_DOMAIN);
        exp_ts_domain.push_back((length > ptp + PTP_DOMAIN) ? old_bytes[ptp+PTP_DOMAIN] : 8'h00);
        if (frame.error_at == ptp + PTP_DOMAIN || frame.error_at == ptp + PTP_SEQ_ID ||
            frame.error_at == ptp + PTP_SEQ_ID + 1) begin
          count_tag_ctrl++;
        end
        exp_ts_type.push_back(frame.msg_type);
        count_queued++;
      end

      // line bytes
      put(1'b1, CH_START, 1'b1, CH_START);
      repeat (6) put(1'b0, PREAMBLE, 1'b0, PREAMBLE);
      put(1'b0, SFD, 1'b0, SFD);
      for (int index = 0; index < length; index++) begin
        if (force_error && index == length - 1) begin
          put(is_ctrl[index], old_bytes[index], 1'b1, CH_ERROR);
        end else begin
          put(is_ctrl[index], old_bytes[index], is_ctrl[index], new_bytes[index]);
        end
      end
      if (!frame.no_term) begin
        put(1'b1, CH_TERM, 1'b1, CH_TERM);
        repeat (frame.gap) idle_byte();
      end
      if (frame.lock_drop >= 0) begin
        for (int index = 0; index < 4; index++) tvalid_words[start+frame.lock_drop+index] = 1'b0;
        count_lock_drop += (frame.lock_drop <= 6) ? 1 : 0;
      end
      if (frame.set_drop >= 0) begin
        for (int index = 0; index < 4; index++) svalid_words[start+frame.set_drop+index] = 1'b0;
        count_set_drop += (frame.set_drop <= 6) ? 1 : 0;
      end
      frames++;
    endfunction

    function bit span_ok(ctrl_t is_ctrl, int length, bit long_frame, int first, int last);
      if (!long_frame || last >= length) return 1'b0;
      for (int index = first; index <= last; index++) if (is_ctrl[index]) return 1'b0;
      return 1'b1;
    endfunction

    // a start followed by another within four words loses its descriptor
    function void send_displaced(frame_t frame, frame_t next);
      lost_next = 1;
      send(frame);
      send(next);
    endfunction
  endclass

  // ==========================================================================
  // Devices under test
  // ==========================================================================
  logic           clk;
  logic           rst_n;
  int             cycle;

  gmii_word_t     tx_in;
  gmii_word_t     tx_out;
  hint_t          tx_hint;
  path_settings_t tx_settings;
  logic           tx_time_valid;
  logic           tx_settings_valid;
  path_events_t   tx_events;
  logic           tx_origin_nonzero;
  logic           tx_ts_valid;
  frame_desc_t    tx_ts_desc;
  tod_ns_t        tx_ts_tod;
  corr_t          tx_ts_corr;
  epoch_t         tx_ts_epoch;

  gmii_word_t     rx_in;
  gmii_word_t     rx_out;
  hint_t          rx_hint;
  path_settings_t rx_settings;
  logic           rx_time_valid;
  logic           rx_settings_valid;
  path_events_t   rx_events;
  logic           rx_origin_nonzero;
  logic           rx_ts_valid;
  frame_desc_t    rx_ts_desc;
  tod_ns_t        rx_ts_tod;
  corr_t          rx_ts_corr;
  epoch_t         rx_ts_epoch;

  corr_t          res_now;
  tod_t           tod_now;
  epoch_t         epoch_now;

  agr_path #(
      .INGRESS (1'b0),
      .MAX_VLAN(2)
  ) u_tx (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_word          (tx_in),
      .o_word          (tx_out),
      .i_hint          (tx_hint),
      .i_corr_time     (res_now),
      .i_tod           (tod_now),
      .i_epoch         (epoch_now),
      .i_time_valid    (tx_time_valid),
      .i_settings      (tx_settings),
      .i_settings_valid(tx_settings_valid),
      .o_events        (tx_events),
      .o_origin_nonzero(tx_origin_nonzero),
      .o_ts_valid      (tx_ts_valid),
      .o_ts_desc       (tx_ts_desc),
      .o_ts_tod        (tx_ts_tod),
      .o_ts_corr       (tx_ts_corr),
      .o_ts_epoch      (tx_ts_epoch)
  );

  agr_path #(
      .INGRESS (1'b1),
      .MAX_VLAN(2)
  ) u_rx (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_word          (rx_in),
      .o_word          (rx_out),
      .i_hint          (rx_hint),
      .i_corr_time     (res_now),
      .i_epoch         (epoch_now),
      .i_time_valid    (rx_time_valid),
      .i_settings      (rx_settings),
      .i_settings_valid(rx_settings_valid),
      .o_events        (rx_events),
      .o_origin_nonzero(rx_origin_nonzero),
      .o_ts_valid      (rx_ts_valid),
      .o_ts_desc       (rx_ts_desc),
      .o_ts_tod        (rx_ts_tod),
      .o_ts_corr       (rx_ts_corr),
      .o_ts_epoch      (rx_ts_epoch)
  );

  initial clk = 1'b0;
  always #2 clk = ~clk;

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  path_stream tx;
  path_stream rx;

  function automatic action_t act(bit enqueue, op_e op, bit asym);
    return '{enqueue: enqueue, op: op, asym: asym};
  endfunction

  function automatic path_settings_t make_settings(action_t a0, action_t a1, action_t a2,
                                                   action_t a3);
    path_settings_t value;
    value.latency = latency_t'(rnd_range(100, 2_000_000));
    value.asym    = asym_t'(int'(rnd_range(0, 2_000_000)) - 1_000_000);
    value.actions = {a3, a2, a1, a0};
    return value;
  endfunction

  // a frame with every option drawn from the seed
  function automatic frame_t random_frame(bit ingress);
    frame_t frame;
    frame = frame_default();
    frame.kind =
        int'(rnd_range(0, 9) < 5 ? KIND_L2 : (rnd_range(0, 5) == 0 ? KIND_OTHER : KIND_IPV4));
    frame.vlans = int'(rnd_range(0, 2));
    frame.ihl = int'(rnd_range(0, 3) == 0 ? rnd_range(6, 15) : 5);
    frame.lane4 = rnd() [0];
    frame.msg_type = int'(rnd_range(0, 4));
    frame.two_step = rnd() [0];
    frame.csum_zero = rnd_range(0, 7) == 0;
    frame.min_len = int'(rnd_range(0, 7) == 0 ? 60 : rnd_range(64, 140));
    frame.gap = int'(rnd_range(7, 30));
    frame.msg_len = int'(rnd_range(0, 9) == 0 ? 40 : PTP_MIN_LENGTH + rnd_range(0, 20));
    frame.bad_fcs = rnd_range(0, 9) == 0;
    frame.error_at = rnd_range(0, 5) == 0 ? int'(rnd_range(14, 120)) : -1;
    if (!ingress && frame.kind == KIND_IPV4 && rnd_range(0, 3) == 0) begin
      frame.origin_old = {rnd(), rnd(), 16'(rnd())};
    end
    return frame;
  endfunction

  // An IPv6 frame whose UDP length places the trailer past its own end,
  // followed in the next word by an 18-byte L2 candidate. The trailer is
  // cancelled and the next frame keeps its bytes.
  task automatic send_trailer_spill(path_stream stream, int extra, int cut, bit upper,
                                    bit next_upper);
    frame_t frame;
    int     term_lane;
    // the next start goes to the word after the terminate
    term_lane       = (cut + (upper ? 4 : 0)) % LANES;
    frame           = frame_default();
    frame.kind      = KIND_IPV6;
    frame.udp_extra = extra;
    frame.cut_len   = cut;
    frame.lane4     = upper;
    frame.gap       = (next_upper && term_lane < 3) ? 4 - term_lane : 1;
    stream.send(frame);
    // a correction action without QUEUE, since a runt pushes no entry
    frame          = frame_default();
    frame.msg_type = 2;
    frame.min_len  = 0;
    frame.cut_len  = 18;
    frame.lane4    = next_upper;
    stream.send(frame);
  endtask

  // UDP/IPv6 trailers that fit, at even and odd offsets
  task automatic send_trailers(path_stream stream, int msg_type);
    frame_t frame;
    for (int extra = 2; extra <= 5; extra++) begin
      frame           = frame_default();
      frame.kind      = KIND_IPV6;
      frame.udp_extra = extra;
      frame.msg_type  = msg_type;
      frame.two_step  = extra[0];
      frame.lane4     = extra[1];
      frame.vlans     = extra % 3;
      stream.send(frame);
    end
  endtask

  // trailer spills on one stream, type 0 having a correction action
  task automatic send_spills(path_stream stream);
    // trailer in the word after the terminate word, split over two words or not
    send_trailer_spill(stream, 7, 97, 1'b0, 1'b0);
    send_trailer_spill(stream, 8, 105, 1'b0, 1'b1);
    send_trailer_spill(stream, 7, 100, 1'b1, 1'b0);
    send_trailer_spill(stream, 8, 103, 1'b1, 1'b1);
    send_trailer_spill(stream, 8, 97, 1'b1, 1'b0);
    // trailer in the last words, the frame ending inside its guard bytes
    for (int cut = 107; cut <= 111; cut++) begin
      send_trailer_spill(stream, 2 + cut % 2, cut, cut[1], cut[2]);
    end
  endtask

  // UDP/IPv6 frames of 2,040 to 2,060 bytes and of the longest accepted
  // length, with the trailer in their last words, then an L2 frame of the
  // longest length. The trailer lies around the saturating line offset, so
  // it is written up to 2046 and counts as absent beyond.
  task automatic send_long_frames(path_stream stream, int msg_type);
    frame_t frame;
    for (int upper = 0; upper < 2; upper++) begin
      for (int length = 2040; length <= 2060; length++) begin
        frame           = frame_default();
        frame.kind      = KIND_IPV6;
        frame.msg_type  = msg_type;
        frame.lane4     = upper[0];
        frame.two_step  = length[0];
        frame.udp_extra = length - 110;
        stream.send(frame);
      end
      frame           = frame_default();
      frame.kind      = KIND_IPV6;
      frame.msg_type  = msg_type;
      frame.lane4     = upper[0];
      frame.udp_extra = LONGEST_FRAME - 110;
      stream.send(frame);
      frame          = frame_default();
      frame.msg_type = msg_type;
      frame.lane4    = upper[0];
      frame.min_len  = LONGEST_FRAME;
      stream.send(frame);
    end
  endtask

  // A control character on domainNumber or sequenceId of a queued frame
  // with a correction action, on L2 in both lanes and on UDP/IPv4. The frame
  // is edited and its tag carries the data bits of the line.
  task automatic send_tag_errors(path_stream stream);
    frame_t frame;
    int     offsets[3] = '{PTP_DOMAIN, PTP_SEQ_ID, PTP_SEQ_ID + 1};
    for (int index = 0; index < 6; index++) begin
      frame          = frame_default();
      frame.lane4    = index[0];
      frame.error_at = 14 + offsets[index/2];
      frame.error_char = index[1] ? CH_IDLE : CH_ERROR;
      stream.send(frame);
    end
    frame          = frame_default();
    frame.kind     = KIND_IPV4;
    frame.error_at = 42 + PTP_DOMAIN;
    stream.send(frame);
  endtask

  // The follower loses lock, or the ingress settings turn invalid as after
  // the late copy of a dropped commit, 1 to 7 cycles after the sample cycle,
  // for four cycles. Up to the sixth cycle the frame counts as sampled
  // without a valid time or without settings, and a drop in the seventh
  // cycle leaves it valid.
  task automatic send_drops(path_stream stream, bit settings);
    frame_t frame;
    for (int drop = 1; drop <= 7; drop++) begin
      for (int kind = 0; kind < 2; kind++) begin
        frame          = frame_default();
        frame.kind     = kind[0] ? KIND_IPV4 : KIND_L2;
        frame.lane4    = drop[0] ^ settings;
        frame.msg_type = (kind[0] ^ settings) ? 2 : 0;
        frame.gap      = 40;
        if (settings) frame.set_drop = drop;
        else frame.lock_drop = drop;
        stream.send(frame);
      end
    end
  endtask

  task automatic build_streams();
    frame_t frame;
    frame_t next;

    // egress add with asymmetry and queue on type 0, insert on type 1
    tx.settings = make_settings(act(1, OP_ADD, 1), act(0, OP_INSERT, 0), act(0, OP_SUB, 0),
                                act(1, OP_PASS, 0));
    tx.idle_words(12);

    // L2 in lane 0 without tags, the tightest schedule
    frame = frame_default();
    tx.send(frame);
    frame = frame_default();
    frame.lane4 = 1'b1;
    tx.send(frame);
    for (int tags = 1; tags <= 2; tags++) begin
      for (int upper = 0; upper < 2; upper++) begin
        frame          = frame_default();
        frame.vlans    = tags;
        frame.lane4    = upper[0];
        frame.msg_type = tags + upper;
        tx.send(frame);
      end
    end

    // insert with a two-step frame and a non-zero old value on L2
    frame            = frame_default();
    frame.msg_type   = 1;
    frame.two_step   = 1'b1;
    frame.origin_old = 80'h1234_5678_9ABC_DEF0_1122;
    tx.send(frame);

    // UDP/IPv4 add and insert, both start lanes, tags and options
    for (int index = 0; index < 8; index++) begin
      frame          = frame_default();
      frame.kind     = KIND_IPV4;
      frame.lane4    = index[0];
      frame.vlans    = index % 3;
      frame.ihl      = (index >= 4) ? 5 + index : 5;
      frame.msg_type = int'(index[1]);
      frame.two_step = index[2];
      tx.send(frame);
    end
    frame           = frame_default();
    frame.kind      = KIND_IPV4;
    frame.csum_zero = 1'b1;
    tx.send(frame);

    // UDP/IPv4 insert with a non-zero old originTimestamp, both lanes
    for (int upper = 0; upper < 2; upper++) begin
      frame            = frame_default();
      frame.kind       = KIND_IPV4;
      frame.msg_type   = 1;
      frame.lane4      = upper[0];
      frame.origin_old = 80'h0000_0000_0001_0000_0005;
      tx.send(frame);
    end

    // runts with PTP headers
    frame         = frame_default();
    frame.min_len = 0;
    tx.send(frame);
    frame          = frame_default();
    frame.min_len  = 0;
    frame.msg_type = 1;
    frame.lane4    = 1'b1;
    tx.send(frame);

    // control characters on the tag bytes, which cut nothing
    send_tag_errors(tx);

    // error character inside correctionField, both lanes
    for (int upper = 0; upper < 2; upper++) begin
      frame          = frame_default();
      frame.lane4    = upper[0];
      frame.error_at = 14 + 8 + 3;
      tx.send(frame);
    end

    // error character inside originTimestamp, with the flags still written
    frame          = frame_default();
    frame.msg_type = 1;
    frame.two_step = 1'b1;
    frame.error_at = 14 + 40;
    tx.send(frame);

    // error character in the four bytes after the flags of an insert, which
    // cancels the flags and every later field on L2 and UDP/IPv4
    frame          = frame_default();
    frame.msg_type = 1;
    frame.two_step = 1'b1;
    frame.error_at = 14 + 9;
    tx.send(frame);
    frame          = frame_default();
    frame.kind     = KIND_IPV4;
    frame.msg_type = 1;
    frame.two_step = 1'b1;
    frame.error_at = 42 + 12;
    tx.send(frame);

    // control character in the last guard byte after flagField of an insert,
    // both lanes
    for (int upper = 0; upper < 2; upper++) begin
      frame          = frame_default();
      frame.msg_type = 1;
      frame.two_step = 1'b1;
      frame.lane4    = upper[0];
      frame.error_at = 14 + 11;
      tx.send(frame);
    end

    // A UDP/IPv4 checksum reads the old flags and correctionField, so a
    // control character there or in the four bytes after cancels every edit.
    // A zero checksum leaves the fields to their own guards.
    for (int zero = 0; zero < 2; zero++) begin
      frame           = frame_default();
      frame.kind      = KIND_IPV4;
      frame.csum_zero = zero[0];
      frame.error_at  = 42 + 6;
      tx.send(frame);
      for (int offset = 11; offset <= 15; offset += 4) begin
        frame           = frame_default();
        frame.kind      = KIND_IPV4;
        frame.csum_zero = zero[0];
        frame.msg_type  = 1;
        frame.two_step  = 1'b1;
        frame.error_at  = 42 + offset;
        tx.send(frame);
      end
    end

    // queue-only runts are errored, a long one is skipped, and a zero action
    // is not counted even when a start ends the frame
    begin
      path_settings_t saved;
      saved = tx.settings;
      tx.idle_words(10);
      tx.settings = make_settings(act(1, OP_ADD, 1), act(1, OP_PASS, 0), act(0, OP_PASS, 0),
                                  act(1, OP_PASS, 0));
      tx.idle_words(10);
      frame          = frame_default();
      frame.msg_type = 1;
      frame.min_len  = 0;
      tx.send(frame);
      frame          = frame_default();
      frame.msg_type = 1;
      frame.min_len  = 0;
      frame.carried  = 36;
      tx.send(frame);
      frame          = frame_default();
      frame.msg_type = 1;
      frame.cut_len  = 40;
      tx.send(frame);
      frame          = frame_default();
      frame.msg_type = 1;
      frame.lane4    = 1'b1;
      frame.error_at = 63;
      tx.send(frame);
      frame          = frame_default();
      frame.msg_type = 1;
      tx.send(frame);
      frame          = frame_default();
      frame.msg_type = 2;
      frame.min_len  = 0;
      tx.send(frame);
      frame          = frame_default();
      frame.msg_type = 2;
      frame.no_term  = 1'b1;
      tx.send(frame);
      frame          = frame_default();
      frame.msg_type = 1;
      frame.no_term  = 1'b1;
      tx.send(frame);
      frame = frame_default();
      tx.send(frame);
      tx.idle_words(10);
      tx.settings = saved;
      tx.idle_words(10);
    end

    // terminate inside correctionField of a long frame
    frame         = frame_default();
    frame.kind    = KIND_IPV4;
    frame.ihl     = 15;
    frame.vlans   = 2;
    frame.cut_len = 22 + 60 + 8 + 8 + 4;
    tx.send(frame);

    // IPv6 trailers, and trailers past the frame end with a frame right after
    send_trailers(tx, 0);
    send_trailers(tx, 1);
    send_spills(tx);

    // bad incoming FCS stays bad, malformed header, IPv6 without trailer,
    // other traffic
    frame         = frame_default();
    frame.bad_fcs = 1'b1;
    tx.send(frame);
    frame         = frame_default();
    frame.msg_len = 40;
    tx.send(frame);
    frame      = frame_default();
    frame.kind = KIND_IPV6;
    tx.send(frame);
    frame      = frame_default();
    frame.kind = KIND_OTHER;
    tx.send(frame);
    frame          = frame_default();
    frame.msg_type = 3;
    tx.send(frame);

    // minimum gap back to back
    for (int index = 0; index < 6; index++) begin
      frame          = frame_default();
      frame.gap      = 7;
      frame.vlans    = index % 3;
      frame.kind     = (index >= 3) ? KIND_IPV4 : KIND_L2;
      frame.msg_type = int'(index[0]);
      tx.send(frame);
    end

    // a start that displaces a runt while the frame before still leaves
    frame     = frame_default();
    frame.gap = 3;
    tx.send(frame);
    frame         = frame_default();
    frame.min_len = 0;
    frame.msg_len = 4;
    frame.gap     = 1;
    next          = frame_default();
    next.kind     = KIND_OTHER;
    tx.send_displaced(frame, next);

    // a shorter displaced runt, so the frame before it still leaves for one
    // more cycle while the third start arrives, counted from its held
    // descriptor
    frame         = frame_default();
    frame.msg_len = 40;
    frame.gap     = 3;
    tx.send(frame);
    frame         = frame_default();
    frame.kind    = KIND_OTHER;
    frame.cut_len = 10;
    frame.gap     = 1;
    next          = frame_default();
    tx.send_displaced(frame, next);

    // a runt that brings the next start two cycles later, ahead of an insert
    frame         = frame_default();
    frame.kind    = KIND_OTHER;
    frame.cut_len = 2;
    frame.gap     = 1;
    next          = frame_default();
    next.msg_type = 1;
    tx.send_displaced(frame, next);

    // starts in consecutive words, a lane-4 start cut off inside its
    // preamble by the next start
    frame         = frame_default();
    frame.kind    = KIND_OTHER;
    frame.lane4   = 1'b1;
    frame.cut_len = 0;
    frame.no_term = 1'b1;
    next          = frame_default();
    next.lane4    = 1'b1;
    next.msg_type = 1;
    tx.send_displaced(frame, next);

    // a frame ended by the next start, with no terminate
    frame         = frame_default();
    frame.no_term = 1'b1;
    tx.send(frame);
    frame = frame_default();
    tx.send(frame);

    // a second rollover between the sample and the field
    begin
      int target;
      target = 0;
      for (int probe = tx.cycle(); probe < tx.cycle() + 20000; probe++) begin
        if (tod_round(
                tod_at(probe + OUT_DELAY), 64'(tx.settings.latency) + 64'd3_000_000
            ).sec != tod_at(
                probe + OUT_DELAY
            ).sec) begin
          target = probe;
          break;
        end
      end
      while (tx.cycle() + 2 < target) tx.idle_words(1);
      for (int index = 0; index < 4; index++) begin
        frame          = frame_default();
        frame.msg_type = 1;
        frame.gap      = 7;
        frame.hint     = 3_000_000;
        tx.send(frame);
      end
    end

    // long frames, after the rollover, which needs the early time of day
    tx.idle_words(4);
    send_long_frames(tx, 0);

    // random mixture
    tx.idle_words(10);
    tx.settings = make_settings(act(1, OP_ADD, 0), act(1, OP_INSERT, 1), act(0, OP_SUB, 1),
                                act(0, OP_PASS, 0));
    tx.idle_words(10);
    for (int index = 0; index < 60; index++) tx.send(random_frame(1'b0));
    tx.idle_words(20);

    // ingress subtract without follower lock takes the error character
    rx.settings = make_settings(act(1, OP_SUB, 1), act(0, OP_INSERT, 0), act(0, OP_ADD, 0),
                                act(1, OP_PASS, 0));
    rx.time_valid = 1'b0;
    rx.idle_words(12);
    for (int index = 0; index < 4; index++) begin
      frame          = frame_default();
      frame.msg_type = index;
      frame.kind     = index[1] ? KIND_IPV4 : KIND_L2;
      rx.send(frame);
    end

    // subtract and the arrival operand with the follower locked
    rx.idle_words(10);
    rx.time_valid = 1'b1;
    rx.idle_words(10);
    for (int index = 0; index < 8; index++) begin
      frame          = frame_default();
      frame.msg_type = index % 4;
      frame.lane4    = index[2];
      frame.vlans    = index % 3;
      frame.kind     = index[0] ? KIND_IPV4 : KIND_L2;
      rx.send(frame);
    end

    // control characters on the tag bytes, which cut nothing
    send_tag_errors(rx);

    // lock lost within and just after the time window of the sample
    send_drops(rx, 1'b0);

    // settings invalid within and just after the window of the sample
    send_drops(rx, 1'b1);

    // Close frames of 64 bytes with two tags, 80 bytes from start to start,
    // so the last correction word meets the next sample.
    for (int index = 0; index < 4; index++) begin
      frame         = frame_default();
      frame.vlans   = 2;
      frame.carried = 38;
      frame.gap     = 7;
      rx.send(frame);
    end

    // close frames whose lock, settings validity and actions differ, so the
    // frame still leaving keeps its own
    begin
      path_settings_t locked_settings;
      path_settings_t queue_settings;
      locked_settings = rx.settings;
      queue_settings = make_settings(act(1, OP_PASS, 0), act(0, OP_PASS, 0), act(0, OP_PASS, 0),
                                     act(0, OP_PASS, 0));
      for (int index = 0; index < 5; index++) begin
        frame = frame_default();
        frame.vlans = 2;
        frame.carried = 38;
        frame.gap = 7;
        frame.msg_type = (index == 2) ? 1 : 0;
        rx.time_valid = (index != 1);
        rx.settings_valid = (index != 2);
        rx.settings = (index == 3) ? queue_settings : locked_settings;
        rx.send(frame);
      end
      rx.time_valid     = 1'b1;
      rx.settings_valid = 1'b1;
      rx.settings       = locked_settings;
      rx.idle_words(4);
    end

    // ingress actions that need the time refuse while it is invalid, even
    // with asymmetry, and asymmetry alone is still written
    begin
      path_settings_t saved;
      saved = rx.settings;
      rx.idle_words(10);
      rx.settings = make_settings(act(1, OP_SUB, 1), act(0, OP_PASS, 1), act(0, OP_ADD, 1),
                                  act(1, OP_PASS, 1));
      rx.time_valid = 1'b0;
      rx.idle_words(10);
      for (int index = 0; index < 4; index++) begin
        frame          = frame_default();
        frame.msg_type = index;
        frame.lane4    = index[0];
        rx.send(frame);
      end
      rx.idle_words(10);
      rx.settings   = saved;
      rx.time_valid = 1'b1;
      rx.idle_words(10);
    end

    // UDP/IPv6 without a trailer is skipped and an add takes the error
    // character
    for (int index = 0; index < 2; index++) begin
      frame          = frame_default();
      frame.kind     = KIND_IPV6;
      frame.msg_type = 2 * index;
      rx.send(frame);
    end

    // cut field and runt on ingress take the error character
    frame          = frame_default();
    frame.error_at = 14 + 10;
    rx.send(frame);
    frame         = frame_default();
    frame.min_len = 0;
    rx.send(frame);

    // displaced runt on ingress
    frame     = frame_default();
    frame.gap = 3;
    rx.send(frame);
    frame         = frame_default();
    frame.min_len = 0;
    frame.msg_len = 4;
    frame.gap     = 1;
    next          = frame_default();
    next.kind     = KIND_OTHER;
    rx.send_displaced(frame, next);

    // Queued frames followed closely by a runt and a start that displaces it,
    // so two newer samples come before the queued frame's entry. A queued
    // frame ended by a start offers no entry, and the displaced runt above
    // is queued too.
    for (int index = 0; index < 2; index++) begin
      frame       = frame_default();
      frame.lane4 = index[0];
      frame.gap   = 1;
      rx.send(frame);
      frame         = frame_default();
      frame.cut_len = 6;
      frame.gap     = 1;
      next          = frame_default();
      next.msg_type = 3;
      rx.send_displaced(frame, next);
    end
    frame         = frame_default();
    frame.no_term = 1'b1;
    rx.send(frame);

    // IPv6 trailers, and trailers past the frame end with a frame right after
    send_trailers(rx, 0);
    send_spills(rx);
    send_long_frames(rx, 0);

    // every candidate takes the error character while settings are invalid
    rx.idle_words(10);
    rx.settings_valid = 1'b0;
    rx.idle_words(10);
    for (int index = 0; index < 3; index++) begin
      frame          = frame_default();
      frame.msg_type = index + 1;
      rx.send(frame);
    end
    frame      = frame_default();
    frame.kind = KIND_OTHER;
    rx.send(frame);

    // random mixture
    rx.idle_words(10);
    rx.settings_valid = 1'b1;
    rx.settings = make_settings(act(1, OP_SUB, 0), act(0, OP_INSERT, 1), act(1, OP_ADD, 1),
                                act(0, OP_PASS, 1));
    rx.idle_words(10);
    for (int index = 0; index < 60; index++) rx.send(random_frame(1'b1));
    rx.idle_words(20);

    // A broken stream with an idle in place of the last FCS byte of a frame
    // that needs the error character. The idle is kept. This disarms the
    // bound stream checks, so it comes last.
    rx.time_valid = 1'b0;
    rx.idle_words(10);
    frame            = frame_default();
    frame.error_at   = 63;
    frame.error_char = CH_IDLE;
    rx.send(frame);
    frame            = frame_default();
    frame.lane4      = 1'b1;
    frame.min_len    = 70;
    frame.error_at   = 69;
    frame.error_char = CH_IDLE;
    rx.send(frame);
    rx.idle_words(10);
    rx.time_valid = 1'b1;
    rx.idle_words(10);

    // equal lengths
    while (tx.cycle() < rx.cycle()) tx.idle_words(1);
    while (rx.cycle() < tx.cycle()) rx.idle_words(1);
  endtask

  // ==========================================================================
  // Drive and check
  // ==========================================================================
  int errors;
  int checked_words;

  task automatic check_word(path_stream stream, gmii_word_t seen);
    gmii_word_t expected;
    if (cycle < OUT_DELAY || cycle - OUT_DELAY >= stream.exp_words.size()) expected = GMII_IDLE;
    else expected = stream.exp_words[cycle-OUT_DELAY];
    checked_words++;
    if (seen !== expected) begin
      errors++;
      if (errors < 20) begin
        $display("ERROR: %s cycle %0d: word %h_%h expected %h_%h", stream.name, cycle, seen.ctrl,
                 seen.data, expected.ctrl, expected.data);
      end
    end
  endtask

  // A queue entry is offered exactly with the counter event of a frame that
  // expects one, and never without an event.
  task automatic check_events(path_stream stream, path_events_t seen, logic nonzero, logic ts_valid,
                              ref int origin_count);
    if (seen != '0) begin
      if (stream.exp_events.size() == 0) begin
        errors++;
        $display("ERROR: %s cycle %0d: unexpected event %b", stream.name, cycle, seen);
      end else begin
        path_events_t expected;
        bit           ts_expected;
        expected    = stream.exp_events.pop_front();
        ts_expected = stream.exp_event_ts.pop_front();
        if (seen != expected) begin
          errors++;
          $display("ERROR: %s cycle %0d: event %b expected %b", stream.name, cycle, seen, expected);
        end
        if (ts_valid !== ts_expected) begin
          errors++;
          $display("ERROR: %s cycle %0d: timestamp pulse %b with event %b, expected %b",
                   stream.name, cycle, ts_valid, seen, ts_expected);
        end
      end
    end else if (ts_valid !== 1'b0) begin
      errors++;
      $display("ERROR: %s cycle %0d: timestamp pulse %b without an event", stream.name, cycle,
               ts_valid);
    end
    if (nonzero) origin_count++;
  endtask

  task automatic check_ts(path_stream stream, logic valid, frame_desc_t desc, tod_ns_t tod,
                          corr_t corr, epoch_t epoch);
    if (!valid) return;
    if (stream.exp_ts_seq.size() == 0) begin
      errors++;
      $display("ERROR: %s cycle %0d: unexpected timestamp", stream.name, cycle);
      return;
    end
    begin
      shortint unsigned seq;
      bit               short_frame;
      tod_ns_t          tod_exp;
      corr_t            corr_exp;
      epoch_t           epoch_exp;
      byte unsigned     domain;
      int               msg_type;
      short_frame = stream.exp_ts_short.pop_front();
      seq         = stream.exp_ts_seq.pop_front();
      if (short_frame) seq = desc.seq_id;
      tod_exp   = stream.exp_ts_tod.pop_front();
      corr_exp  = stream.exp_ts_corr.pop_front();
      epoch_exp = stream.exp_ts_epoch.pop_front();
      domain    = stream.exp_ts_domain.pop_front();
      if (stream.exp_ts_no_domain.pop_front()) domain = desc.domain;
      msg_type = stream.exp_ts_type.pop_front();
      // ingress: only bits 39:8 of the operand are specified
      if (desc.seq_id != seq || desc.domain != domain || desc.msg_type[1:0] != 2'(msg_type) ||
          epoch != epoch_exp || (!stream.ingress && tod != tod_exp) ||
          (stream.ingress && corr[39:8] != corr_exp[39:8])) begin
        errors++;
        $display(
            "ERROR: %s cycle %0d: timestamp seq %h domain %h type %0d epoch %0d tod %h corr %h expected %h %h %0d %0d %h %h",
            stream.name, cycle, desc.seq_id, desc.domain, desc.msg_type, epoch, tod, corr, seq,
            domain, msg_type, epoch_exp, tod_exp, corr_exp);
      end
    end
  endtask

  task automatic drive(path_stream stream, output gmii_word_t word, output hint_t hint,
                       output path_settings_t settings, output logic time_valid,
                       output logic settings_valid);
    if (cycle < stream.in_words.size()) begin
      word           = stream.in_words[cycle];
      settings       = stream.set_words[cycle];
      time_valid     = stream.tvalid_words[cycle];
      settings_valid = stream.svalid_words[cycle];
    end else begin
      word           = GMII_IDLE;
      settings       = stream.settings;
      time_valid     = stream.time_valid;
      settings_valid = stream.settings_valid;
    end
    hint = stream.hint_at.exists(cycle) ? stream.hint_at[cycle] : hint_t'(rnd());
  endtask

  // schedule corners (egress add at e+2, ingress correction word meeting
  // the next sample)
  int tight_adds;
  int close_frames;
  int held_entries;

  always @(posedge clk) begin
    if (rst_n && u_tx.u_edit.o_corr_load && u_tx.u_tscalc.acc_step_r) tight_adds++;
    if (rst_n && u_rx.u_edit.o_corr_write && u_rx.u_edit.o_sample) close_frames++;
    if (rst_n && rx_ts_valid && u_rx.u_edit.o_ts_older) held_entries++;
  end

  task automatic expect_least(string what, int seen, int least);
    if (seen < least) begin
      errors++;
      $display("ERROR: %s occurred %0d times, at least %0d expected", what, seen, least);
    end
  endtask

  int seed;
  int tx_origin_count;
  int rx_origin_count;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rnd_state = 32'h9E37_79B9 ^ (seed * 32'h0101_0101) ^ 32'h5;
    if (rnd_state == 0) rnd_state = 1;
    errors          = 0;
    tight_adds      = 0;
    close_frames    = 0;
    held_entries    = 0;
    checked_words   = 0;
    tx_origin_count = 0;
    rx_origin_count = 0;
    tx              = new(1'b0, "egress");
    rx              = new(1'b1, "ingress");
    build_streams();

    // the path drives idles in reset and ignores its input
    rst_n = 1'b0;
    cycle = 0;
    tx_in = '{ctrl: 8'h01, data: 64'hD555_5555_5555_55FB};
    rx_in = tx_in;
    tx_hint = '0;
    rx_hint = '0;
    res_now = '0;
    tod_now = '0;
    epoch_now = '0;
    tx_settings = '0;
    rx_settings = '0;
    tx_time_valid = 1'b1;
    rx_time_valid = 1'b1;
    tx_settings_valid = 1'b1;
    rx_settings_valid = 1'b1;
    repeat (4) @(negedge clk);
    if (tx_out != GMII_IDLE || rx_out != GMII_IDLE) begin
      errors++;
      $display("ERROR: reset: output is not idle");
    end
    rst_n = 1'b1;

    // inputs change at the falling edge, combinational outputs are read
    // before the rising edge
    for (cycle = 0; cycle < tx.in_words.size() + 2 * OUT_DELAY; cycle++) begin
      res_now   = res_at(cycle);
      tod_now   = tod_at(cycle);
      epoch_now = epoch_at(cycle);
      drive(tx, tx_in, tx_hint, tx_settings, tx_time_valid, tx_settings_valid);
      drive(rx, rx_in, rx_hint, rx_settings, rx_time_valid, rx_settings_valid);
      #1;
      check_word(tx, tx_out);
      check_word(rx, rx_out);
      check_events(tx, tx_events, tx_origin_nonzero, tx_ts_valid, tx_origin_count);
      check_events(rx, rx_events, rx_origin_nonzero, rx_ts_valid, rx_origin_count);
      check_ts(tx, tx_ts_valid, tx_ts_desc, tx_ts_tod, tx_ts_corr, tx_ts_epoch);
      check_ts(rx, rx_ts_valid, rx_ts_desc, rx_ts_tod, rx_ts_corr, rx_ts_epoch);
      @(negedge clk);
    end

    if (tx.exp_events.size() != 0 || rx.exp_events.size() != 0) begin
      errors++;
      $display("ERROR: events missing: egress %0d ingress %0d", tx.exp_events.size(),
               rx.exp_events.size());
    end
    if (tx.exp_ts_seq.size() != 0 || rx.exp_ts_seq.size() != 0) begin
      errors++;
      $display("ERROR: timestamps missing: egress %0d ingress %0d", tx.exp_ts_seq.size(),
               rx.exp_ts_seq.size());
    end
    if (tx_origin_count != tx.exp_origin_nonzero || rx_origin_count != 0) begin
      errors++;
      $display("ERROR: origin pulses: egress %0d expected %0d, ingress %0d", tx_origin_count,
               tx.exp_origin_nonzero, rx_origin_count);
    end
    if (checked_words < 2 * tx.in_words.size()) begin
      errors++;
      $display("ERROR: only %0d words checked", checked_words);
    end

    // every directed case must have happened
    expect_least("egress edited", tx.count_edited, 20);
    expect_least("egress errored", tx.count_errored, 8);
    expect_least("egress skipped", tx.count_skipped, 2);
    expect_least("egress partial edit then cut", tx.count_cut, 1);
    expect_least("egress displaced runt", tx.count_lost, 1);
    expect_least("origin non-zero", tx.exp_origin_nonzero, 2);
    expect_least("second rollover in the insert", tx.count_rollover, 1);
    expect_least("frame ended by a start", tx.count_unterminated, 1);
    expect_least("ingress edited", rx.count_edited, 8);
    expect_least("ingress error character", rx.count_forced, 8);
    expect_least("ingress displaced runt", rx.count_lost, 1);
    expect_least("egress trailer", tx.count_trailer, 8);
    expect_least("egress trailer cut", tx.count_trailer_cut, 10);
    expect_least("ingress trailer", rx.count_trailer, 4);
    expect_least("ingress trailer cut", rx.count_trailer_cut, 10);
    expect_least("egress trailer at line offsets 2040 to 2046", tx.count_trailer_high, 14);
    expect_least("ingress trailer at line offsets 2040 to 2046", rx.count_trailer_high, 14);
    expect_least("egress trailer beyond line offset 2047", tx.count_trailer_beyond, 22);
    expect_least("ingress trailer beyond line offset 2047", rx.count_trailer_beyond, 22);
    expect_least("egress control character on a tag byte", tx.count_tag_ctrl, 7);
    expect_least("ingress control character on a tag byte", rx.count_tag_ctrl, 7);
    expect_least("ingress lock lost 1 to 6 cycles after the sample", rx.count_lock_drop, 12);
    expect_least("ingress settings invalid 1 to 6 cycles after the sample", rx.count_set_drop, 12);
    expect_least("egress add at e+2", tight_adds, 1);
    expect_least("ingress close frames", close_frames, 1);
    expect_least("egress queue entries", tx.count_queued, 10);
    expect_least("ingress queue entries", rx.count_queued, 10);
    expect_least("ingress entry from the operand kept aside", held_entries, 2);

    if (errors != 0) $fatal(1, "tb_agr_path: %0d errors", errors);
    $display("frames: egress %0d ingress %0d, words %0d", tx.frames, rx.frames, tx.in_words.size());
    $display(
        "egress: edited %0d skipped %0d errored %0d; ingress: edited %0d skipped %0d errored %0d forced %0d",
        tx.count_edited, tx.count_skipped, tx.count_errored, rx.count_edited, rx.count_skipped,
        rx.count_errored, rx.count_forced);
    $display("e+2 adds %0d, close ingress frames %0d", tight_adds, close_frames);
    $display("queue entries: egress %0d ingress %0d, %0d from the operand kept aside",
             tx.count_queued, rx.count_queued, held_entries);
    $display("TEST PASSED tb_agr_path");
    $finish;
  end

endmodule
