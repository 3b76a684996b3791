// ============================================================================
// tb_agr_phc.sv: agr_phc testbench against an exact time model
// ============================================================================
module tb_agr_phc;
  import agr_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int CLOCK_HALF = 5;
  localparam int RANDOM_CYCLES = 60000;
  localparam int SNAP_PORTS = 4;
  localparam int SNAP_RANDOM_CYCLES = 6000;

  localparam logic [11:0] A_CMD = 12'h100;
  localparam logic [11:0] A_STATUS = 12'h104;
  localparam logic [11:0] A_INCR_FRAC = 12'h108;
  localparam logic [11:0] A_INCR_NS = 12'h10C;
  localparam logic [11:0] A_SEC_HI = 12'h110;
  localparam logic [11:0] A_SEC_LO = 12'h114;
  localparam logic [11:0] A_NSEC = 12'h118;
  localparam logic [11:0] A_RES_HI = 12'h11C;
  localparam logic [11:0] A_RES_LO = 12'h120;
  localparam logic [11:0] A_SLEW_TOTAL = 12'h124;
  localparam logic [11:0] A_SLEW_RATE = 12'h128;

  localparam logic [11:0] A_PPS_WIDTH = 12'h1C0;
  localparam logic [11:0] A_STROBE_SEC = 12'h1C4;
  localparam logic [11:0] A_STROBE_NSEC = 12'h1C8;
  localparam logic [11:0] A_STROBE_PERIOD = 12'h1CC;
  localparam logic [11:0] A_STROBE_CTRL = 12'h1D0;
  localparam logic [11:0] A_EVENT_CTRL = 12'h1D4;

  localparam logic [31:0] C_CAPTURE = 32'h1;
  localparam logic [31:0] C_LOAD = 32'h2;
  localparam logic [31:0] C_STEP = 32'h4;
  localparam logic [31:0] C_SLEW = 32'h8;

  // time of day as one count of 2^-32 ns, modulo 2^48 seconds
  localparam logic [127:0] NS_PER_S = 128'd1_000_000_000;
  localparam logic [127:0] UNITS_PER_NS = 128'd1 << 32;
  localparam logic [127:0] UNITS_PER_S = NS_PER_S * UNITS_PER_NS;
  localparam logic [127:0] TIME_MODULUS = UNITS_PER_S << 48;

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                      clk;
  logic                      rst_n;
  reg_req_t                  req;
  logic     [          31:0] rdata;
  logic                      err;
  tod_t                      tod;
  corr_t                     res;
  logic     [          11:0] res_gray;
  logic     [           1:0] epoch_gray;
  logic                      step_pulse;
  logic     [SNAP_PORTS-1:0] snap_req;
  logic     [SNAP_PORTS-1:0] snap_ack;
  corr_t                     snap;
  incr_t                     incr;

  // Held write word
  // The register block keeps the data of the last write from the cycle after
  // it, and APB writes are at least two cycles apart.
  logic     [          31:0] held_word_r;
  reg_req_t                  ev_req;
  reg_req_t                  req_port;
  reg_req_t                  ev_req_port;

  always_ff @(posedge clk) begin
    if (req.wr) begin
      held_word_r <= req.wdata;
    end else if (ev_req.wr) begin
      held_word_r <= ev_req.wdata;
    end
  end

  always_comb begin
    req_port               = req;
    req_port.wdata_held    = held_word_r;
    ev_req_port            = ev_req;
    ev_req_port.wdata_held = held_word_r;
  end

  agr_phc #(
      .NUM_PORTS(SNAP_PORTS)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_reg       (req_port),
      .o_reg_rdata (rdata),
      .o_reg_err   (err),
      .o_tod       (tod),
      .o_incr      (incr),
      .o_res       (res),
      .o_res_gray  (res_gray),
      .o_epoch_gray(epoch_gray),
      .o_step_pulse(step_pulse),
      .i_snap_req  (snap_req),
      .o_snap_ack  (snap_ack),
      .o_snap      (snap)
  );

  // event unit on the same time of day
  logic      [            31:0] ev_rdata;
  logic                         ev_err;
  epoch_t                       ev_epoch;
  logic      [EVENT_INPUTS-1:0] ev_in;
  logic                         ev_pps;
  logic                         ev_strobe;
  logic      [EVENT_INPUTS-1:0] ev_capture_valid;
  tsq_time_t [EVENT_INPUTS-1:0] ev_capture_time;
  epoch_t    [EVENT_INPUTS-1:0] ev_capture_epoch;
  logic                         ev_pps_irq;
  logic                         ev_disarm;
  logic                         ev_irq;

  assign ev_epoch = {epoch_gray[1], ^epoch_gray};

  agr_event event_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_reg          (ev_req_port),
      .o_reg_rdata    (ev_rdata),
      .o_reg_err      (ev_err),
      .i_tod          (tod),
      .i_incr         (incr),
      .i_epoch        (ev_epoch),
      .i_step_pulse   (step_pulse),
      .i_event        (ev_in),
      .o_pps          (ev_pps),
      .o_strobe       (ev_strobe),
      .o_capture_valid(ev_capture_valid),
      .o_capture_time (ev_capture_time),
      .o_capture_epoch(ev_capture_epoch),
      .o_pps_irq      (ev_pps_irq),
      .o_strobe_disarm(ev_disarm),
      .o_event_irq    (ev_irq)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = ~clk;
  end

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  longint unsigned rng_state;

  function automatic longint unsigned rnd64();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int unsigned rnd(input int unsigned limit);
    return int'(rnd64() % longint'(limit));
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  logic [127:0] m_time;
  logic [79:0] m_res;
  logic [1:0] m_incr_ns;
  logic [31:0] m_incr_frac;
  logic [31:0] m_stage_frac;
  logic [47:0] m_sh_sec;
  logic [29:0] m_sh_nsec;
  logic [63:0] m_sh_res;
  logic [31:0] m_slew_total;
  logic [30:0] m_slew_rate;
  logic signed [127:0] m_remaining;
  bit m_pending;
  bit m_pending_load;
  longint m_fire_edge;
  longint m_last_fire;
  longint m_edge;
  logic [1:0] m_epoch;
  bit m_pulse;
  logic [SNAP_PORTS-1:0] m_snap_ack;
  logic [SNAP_PORTS-1:0] m_snap_fell;
  logic [63:0] m_snap;

  // coverage of the cases the test must reach
  int n_roll_up;
  int n_roll_down;
  int n_step_cross;
  int n_step_back;
  int n_sec_wrap;
  int n_waited;
  int n_loads;
  int n_steps;
  int n_captures;
  int n_slews;
  int n_refuse_several;
  int n_refuse_jump_pending;
  int n_refuse_capture_pending;
  int n_refuse_shadow_pending;
  int n_refuse_nsec;
  int n_refuse_incr_zero;
  int n_refuse_unmapped;
  int n_res_top_carry;
  int n_snap_captures;
  int n_snap_contended;
  int n_snap_regrant;
  int n_snap_held;
  int n_snap_abandoned;
  int n_snap_reset_busy;
  int n_snap_port[SNAP_PORTS];

  function automatic logic [47:0] m_sec();
    return 48'((m_time >> 32) / NS_PER_S);
  endfunction

  function automatic logic [29:0] m_nsec();
    return 30'((m_time >> 32) % NS_PER_S);
  endfunction

  function automatic logic [31:0] m_frac();
    return m_time[31:0];
  endfunction

  function automatic logic [127:0] m_incr();
    return {94'd0, m_incr_ns, m_incr_frac};
  endfunction

  function automatic logic [11:0] gray_of(input logic [11:0] value);
    logic [11:0] gray;
    for (int bit_index = 0; bit_index < 12; bit_index++) begin
      gray[bit_index] = (bit_index == 11) ? value[11] : value[bit_index] ^ value[bit_index+1];
    end
    return gray;
  endfunction

  function automatic logic [1:0] epoch_gray_of(input logic [1:0] value);
    case (value)
      2'd0: return 2'b00;
      2'd1: return 2'b01;
      2'd2: return 2'b11;
      default: return 2'b10;
    endcase
  endfunction

  task automatic m_reset();
    m_time = '0;
    m_res = '0;
    m_incr_ns = 2'd2;
    m_incr_frac = 32'h8F5C_28F6;
    m_stage_frac = 32'h8F5C_28F6;
    m_sh_sec = '0;
    m_sh_nsec = '0;
    m_sh_res = '0;
    m_slew_total = '0;
    m_slew_rate = '0;
    m_remaining = '0;
    m_pending = 0;
    m_pending_load = 0;
    m_fire_edge = 0;
    m_last_fire = -1000;
    m_edge = 0;
    m_epoch = '0;
    m_pulse = 0;
    m_snap_ack = '0;
    m_snap_fell = '0;
    m_snap = '0;
  endtask

  function automatic logic [SNAP_PORTS-1:0] lowest_port(input logic [SNAP_PORTS-1:0] requests);
    for (int port = 0; port < SNAP_PORTS; port++) begin
      if (requests[port]) return SNAP_PORTS'(1) << port;
    end
    return '0;
  endfunction

  // snapshot handshake at one edge, from the counter before the edge
  task automatic m_snap_step(input logic [79:0] res_before, input logic [79:0] res_after);
    logic [SNAP_PORTS-1:0] fell;
    fell = '0;
    if (m_snap_ack != '0) begin
      fell = m_snap_ack & ~snap_req;
      if (fell == '0 && res_before[79:16] != res_after[79:16]) n_snap_held++;
      m_snap_ack = m_snap_ack & snap_req;
    end else if (snap_req != '0) begin
      m_snap_ack = lowest_port(snap_req);
      m_snap = res_before[79:16];
      n_snap_captures++;
      if ((snap_req & ~m_snap_ack) != '0) n_snap_contended++;
      if ((m_snap_ack & m_snap_fell) != '0) n_snap_regrant++;
      for (int port = 0; port < SNAP_PORTS; port++) begin
        if (m_snap_ack[port]) n_snap_port[port]++;
      end
    end
    m_snap_fell = fell;
  endtask

  function automatic logic signed [127:0] m_slew_amount();
    logic signed [127:0] magnitude;
    logic signed [127:0] rate;
    magnitude = (m_remaining < 0) ? -m_remaining : m_remaining;
    rate = {97'd0, m_slew_rate};
    if (magnitude > rate) magnitude = rate;
    return (m_remaining < 0) ? -magnitude : magnitude;
  endfunction

  // refusal of one access, counted when the access is real
  function automatic bit m_refused(input bit write, input logic [11:0] addr,
                                   input logic [31:0] wdata, input bit count);
    logic [11:0] offset;
    logic [ 3:0] command;
    offset  = {addr[11:2], 2'b00};
    command = wdata[3:0];
    if (offset > A_SLEW_RATE) begin
      if (count) n_refuse_unmapped++;
      return 1;
    end
    if (!write) return 0;
    if (offset == A_CMD) begin
      if ($countones(command) > 1) begin
        if (count) n_refuse_several++;
        return 1;
      end
      if ((command[1] || command[2]) && m_pending) begin
        if (count) n_refuse_jump_pending++;
        return 1;
      end
      if ((command[1] || command[2]) && m_sh_nsec >= 30'd1_000_000_000) begin
        if (count) n_refuse_nsec++;
        return 1;
      end
      if (command[0] && m_pending) begin
        if (count) n_refuse_capture_pending++;
        return 1;
      end
      return 0;
    end
    if (offset == A_SEC_HI || offset == A_SEC_LO || offset == A_NSEC) begin
      if (m_pending && count) n_refuse_shadow_pending++;
      return m_pending;
    end
    if (offset == A_INCR_NS && wdata[1:0] == 2'd0) begin
      if (count) n_refuse_incr_zero++;
      return 1;
    end
    return 0;
  endfunction

  function automatic logic [31:0] m_read(input logic [11:0] addr);
    case ({
      addr[11:2], 2'b00
    })
      A_STATUS:     return {26'd0, m_epoch, 2'd0, m_remaining != 0, m_pending};
      A_INCR_FRAC:  return m_stage_frac;
      A_INCR_NS:    return {30'd0, m_incr_ns};
      A_SEC_HI:     return {16'd0, m_sh_sec[47:32]};
      A_SEC_LO:     return m_sh_sec[31:0];
      A_NSEC:       return {2'd0, m_sh_nsec};
      A_RES_HI:     return m_sh_res[63:32];
      A_RES_LO:     return m_sh_res[31:0];
      A_SLEW_TOTAL: return m_slew_total;
      A_SLEW_RATE:  return {1'b0, m_slew_rate};
      default:      return '0;
    endcase
  endfunction

  // one clock edge with the access of the cycle before it
  task automatic m_edge_step(input bit write, input bit read, input logic [11:0] addr,
                             input logic [31:0] wdata);
    logic signed [127:0] amount;
    logic signed [127:0] next_time;
    logic [127:0] step_value;
    logic [47:0] sec_before;
    logic [29:0] nsec_before;
    logic [79:0] res_before;
    logic [11:0] offset;
    bit fire;
    bit refused;
    longint edge_now;

    edge_now = m_edge + 1;
    sec_before = m_sec();
    nsec_before = m_nsec();
    res_before = m_res;
    offset = {addr[11:2], 2'b00};
    refused = (write || read) ? m_refused(write, addr, wdata, 1) : 0;

    // time of day and residence counter
    amount = m_slew_amount();
    fire = m_pending && (m_fire_edge == edge_now);
    step_value = {80'd0, m_sh_sec} * UNITS_PER_S + {98'd0, m_sh_nsec} * UNITS_PER_NS;
    if (fire && m_pending_load) begin
      next_time = step_value;
      n_loads++;
    end else begin
      next_time = m_time + m_incr() + amount;
      if (fire) begin
        next_time = next_time + step_value;
        n_steps++;
      end
      while (next_time < 0) next_time = next_time + TIME_MODULUS;
      while (next_time >= TIME_MODULUS) next_time = next_time - TIME_MODULUS;
    end
    m_time = next_time;
    m_remaining = m_remaining - amount;
    m_res = m_res + m_incr() [79:0];
    if (m_res[79:74] != res_before[79:74]) n_res_top_carry++;
    m_snap_step(res_before, m_res);

    // coverage of second changes
    if (!fire) begin
      if (m_sec() == sec_before + 48'd1) n_roll_up++;
      if (sec_before == '1 && m_sec() == '0) n_sec_wrap++;
      if (sec_before == '0 && m_sec() == '1) n_sec_wrap++;
    end else if (!m_pending_load) begin
      if (m_sec() != sec_before + m_sh_sec) n_step_cross++;
      if (m_sh_nsec >= 30'd999_999_744 && m_sec() == sec_before + m_sh_sec) n_roll_down++;
      if (m_sh_sec[47]) n_step_back++;
      if (m_sec() < sec_before && !m_sh_sec[47]) n_sec_wrap++;
    end
    if (fire) begin
      m_pending = 0;
      m_last_fire = edge_now;
      m_epoch = m_epoch + 2'd1;
    end
    m_pulse = fire;

    // register effects
    if (write && !refused) begin
      case (offset)
        A_CMD: begin
          if (wdata[0]) begin
            m_sh_sec  = sec_before;
            m_sh_nsec = nsec_before;
            m_sh_res  = res_before[79:16];
            n_captures++;
          end
          if (wdata[1] || wdata[2]) begin
            m_pending = 1;
            m_pending_load = wdata[1];
            m_fire_edge = edge_now + 2;
            if (m_last_fire + 64 > m_fire_edge) begin
              m_fire_edge = m_last_fire + 64;
              n_waited++;
            end
          end
          if (wdata[3]) begin
            m_remaining = {{96{m_slew_total[31]}}, m_slew_total} <<< 32;
            n_slews++;
          end
        end
        A_INCR_FRAC: m_stage_frac = wdata;
        A_INCR_NS: begin
          m_incr_ns   = wdata[1:0];
          m_incr_frac = m_stage_frac;
        end
        A_SEC_HI: m_sh_sec[47:32] = wdata[15:0];
        A_SEC_LO: m_sh_sec[31:0] = wdata;
        A_NSEC: m_sh_nsec = wdata[29:0];
        A_SLEW_TOTAL: m_slew_total = wdata;
        A_SLEW_RATE: m_slew_rate = wdata[30:0];
        default: ;
      endcase
    end
    m_edge = edge_now;
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  int cycle_count;
  string phase;

  // ==========================================================================
  // Event unit rules
  // ==========================================================================
  // While ev_watch is set, the 1PPS, strobe and capture outputs of the event
  // unit are checked against the rules of the specification, evaluated on
  // the model time of day in 2^-8 ns.
  localparam logic [127:0] FINE_PER_S = NS_PER_S << 8;

  typedef struct {
    int           input_index;
    int           cycle;
    logic [127:0] tau10;
    logic [1:0]   epoch;
    logic [127:0] value;
    bit           tie;
  } ev_capture_t;

  bit ev_watch;
  bit ev_ahead_valid;
  bit ev_ahead_prev;
  bit ev_armed;
  logic [127:0] ev_target;
  logic [127:0] ev_period;
  int ev_pps_due[$];
  logic [127:0] ev_pps_second[$];
  int ev_strobe_due[$];
  logic [127:0] ev_strobe_target[$];
  ev_capture_t ev_changes[$];
  ev_capture_t ev_captures[$];
  logic [EVENT_INPUTS-1:0] ev_valid_prev;
  logic [$bits(tsq_time_t)+$bits(epoch_t)-1:0] ev_word_prev[EVENT_INPUTS];

  int n_ev_pps;
  int n_ev_strobe;
  int n_ev_capture;
  int n_ev_capture_borrow;
  int n_ev_capture_tie;
  int n_ev_capture_other_next;

  function automatic logic [127:0] m_incr_fine();
    return {118'd0, m_incr_ns, m_incr_frac[31:24]};
  endfunction

  function automatic logic [127:0] m_lead_fine();
    return 2 * m_incr_fine() + m_incr_fine() / 2;
  endfunction

  // pulse edge error against its target, within -I/2 and I/2 + 1/64 ns
  task automatic check_edge(input string what, input logic [127:0] target);
    logic signed [127:0] error;
    logic signed [127:0] incr;
    logic signed [127:0] late_bound;
    error = m_time - target;
    incr = m_incr();
    late_bound = incr / 2 + (128'sd1 <<< 26);
    if (2 * error < -incr || error >= late_bound) begin
      fail($sformatf("%s edge %0d units from its target at increment %0h", what, error, incr));
    end
  endtask

  task automatic event_monitor();
    logic [127:0] fine;
    logic [127:0] half_fine;
    bit ahead;
    bit due;
    logic [EVENT_INPUTS-1:0] capture_due;
    ev_capture_t change;
    if (!ev_watch) return;

    // pulses and captures due in this cycle
    due = ev_pps_due.size() != 0 && ev_pps_due[0] == cycle_count;
    if (ev_pps !== due) fail($sformatf("o_pps %b expected %b", ev_pps, due));
    if (due) begin
      check_edge("1PPS", ev_pps_second[0]);
      void'(ev_pps_due.pop_front());
      void'(ev_pps_second.pop_front());
      n_ev_pps++;
    end
    due = ev_strobe_due.size() != 0 && ev_strobe_due[0] == cycle_count;
    if (ev_strobe !== due) fail($sformatf("o_strobe %b expected %b", ev_strobe, due));
    if (due) begin
      check_edge("strobe", ev_strobe_target[0]);
      void'(ev_strobe_due.pop_front());
      void'(ev_strobe_target.pop_front());
      n_ev_strobe++;
    end
    capture_due = '0;
    foreach (ev_captures[index]) begin
      if (ev_captures[index].cycle == cycle_count)
        capture_due[ev_captures[index].input_index] = 1'b1;
    end
    if (ev_capture_valid !== capture_due) begin
      fail($sformatf("capture valid %b expected %b", ev_capture_valid, capture_due));
    end
    while (ev_captures.size() != 0 && ev_captures[0].cycle == cycle_count) begin
      check_capture(ev_captures.pop_front());
      n_ev_capture++;
    end

    // The queue latches a word in the cycle after its valid, so each word
    // must hold through that cycle, also when the other input is captured.
    for (int input_index = 0; input_index < EVENT_INPUTS; input_index++) begin
      if (ev_valid_prev[input_index]
          && {ev_capture_time[input_index], ev_capture_epoch[input_index]}
          !== ev_word_prev[input_index]) begin
        fail($sformatf("input %0d word moved in the cycle after its valid", input_index));
      end
      if (ev_valid_prev[input_index] && (capture_due & ~(EVENT_INPUTS'(1) << input_index)) != '0) begin
        n_ev_capture_other_next++;
      end
      ev_word_prev[input_index] = {ev_capture_time[input_index], ev_capture_epoch[input_index]};
    end
    ev_valid_prev = capture_due;

    // 1PPS decision on this cycle's time
    fine = (m_time >> 24) % FINE_PER_S;
    ahead = fine + m_lead_fine() >= FINE_PER_S;
    if (ev_ahead_valid && ahead && !ev_ahead_prev && !m_pulse) begin
      ev_pps_due.push_back(cycle_count + 2);
      ev_pps_second.push_back((128'(m_sec()) + 128'd1) * UNITS_PER_S);
    end
    ev_ahead_prev  = ahead;
    ev_ahead_valid = 1'b1;

    // strobe decision
    if (ev_armed && (m_time >> 24) + m_lead_fine() >= (ev_target >> 24)) begin
      ev_strobe_due.push_back(cycle_count + 2);
      ev_strobe_target.push_back(ev_target);
      ev_target = ev_target + ev_period;
      if (ev_period == '0) ev_armed = 1'b0;
    end

    // an input change two cycles back is captured on this cycle's time
    while (ev_changes.size() != 0 && ev_changes[0].cycle + 2 == cycle_count) begin
      change = ev_changes.pop_front();
      half_fine = 2 * (m_time >> 24) - 3 * m_incr_fine() + 128'd256;
      change.value = half_fine / 512;
      change.tie = half_fine % 512 == 0;
      change.epoch = m_epoch;
      change.cycle = cycle_count + 1;
      if (change.value / NS_PER_S < 128'(m_sec())) n_ev_capture_borrow++;
      ev_captures.push_back(change);
    end
  endtask

  // C = T - 1.5 I rounded to the nanosecond, a tie either way, and within
  // I/2 + 0.5 ns + 1/128 ns of the change
  task automatic check_capture(input ev_capture_t expected);
    logic [127:0] value;
    logic signed [127:0] error10;
    logic signed [127:0] bound10;
    bit match;
    tsq_time_t word;
    epoch_t epoch;
    word  = ev_capture_time[expected.input_index];
    epoch = ev_capture_epoch[expected.input_index];
    match = 0;
    for (int option = 0; option < 2; option++) begin
      value = expected.value - 128'(option);
      if (option == 1 && !expected.tie) continue;
      if (word.nsec == 30'(value % NS_PER_S) && word.sec == 2'(value / NS_PER_S)) begin
        match = 1;
        if (option == 1) n_ev_capture_tie++;
        break;
      end
    end
    if (!match) begin
      fail($sformatf(
           "input %0d capture %0d.%09d expected %0d ns",
           expected.input_index,
           word.sec,
           word.nsec,
           expected.value
           ));
    end
    if (epoch !== expected.epoch) begin
      fail($sformatf(
           "input %0d capture epoch %0d expected %0d", expected.input_index, epoch, expected.epoch
           ));
    end
    error10 = value * UNITS_PER_NS * 10 - expected.tau10;
    if (error10 < 0) error10 = -error10;
    bound10 = 10 * (m_incr() / 2 + (128'd1 << 31) + (128'd1 << 25));
    if (error10 > bound10) begin
      fail($sformatf("capture %0d ns off the change by %0d tenth units", value, error10));
    end
  endtask

  task automatic fail(input string what);
    $display("tb_agr_phc: %s, cycle %0d: %s", phase, cycle_count, what);
    $fatal(1, "tb_agr_phc: mismatch");
  endtask

  task automatic check_outputs();
    if (tod.sec !== m_sec() || tod.nsec !== m_nsec() || tod.frac !== m_frac()) begin
      fail($sformatf(
           "tod %0d.%09d+%08h expected %0d.%09d+%08h",
           tod.sec,
           tod.nsec,
           tod.frac,
           m_sec(),
           m_nsec(),
           m_frac()
           ));
    end
    if (res !== m_res[79:16]) fail($sformatf("res %016h expected %016h", res, m_res[79:16]));
    if (res_gray !== gray_of(m_res[45:34])) begin
      fail($sformatf("res gray %03h expected %03h", res_gray, gray_of(m_res[45:34])));
    end
    if (epoch_gray !== epoch_gray_of(m_epoch)) begin
      fail($sformatf("epoch gray %02b expected %02b", epoch_gray, epoch_gray_of(m_epoch)));
    end
    if (step_pulse !== m_pulse) fail($sformatf("step pulse %b expected %b", step_pulse, m_pulse));
    if (snap_ack !== m_snap_ack) begin
      fail($sformatf("snapshot acknowledge %b expected %b", snap_ack, m_snap_ack));
    end
    if (m_snap_ack != '0 && snap !== m_snap) begin
      fail($sformatf("snapshot %016h expected %016h", snap, m_snap));
    end
  endtask

  // one cycle, with or without an access
  // Requests change one time unit after the rising edge, never with it, so
  // the clock gates of the banks cannot race their data.
  bit last_write;

  // An APB access takes a setup cycle, so an access that follows a write
  // gets one idle cycle first.
  task automatic write_gap();
    reg_req_t event_request;
    event_request = ev_req;
    req = '0;
    ev_req = '0;
    m_edge_step(0, 0, 12'h100, '0);
    @(posedge clk);
    #1;
    cycle_count++;
    check_outputs();
    event_monitor();
    ev_req = event_request;
  endtask

  task automatic run_cycle(input bit write, input bit read, input logic [11:0] addr,
                           input logic [31:0] wdata);
    bit expect_err;
    if ((write || read || ev_req.wr || ev_req.rd) && last_write) write_gap();
    req.wr = write;
    req.rd = read;
    req.addr = addr;
    req.wdata = wdata;
    #1;
    expect_err = (write || read) ? m_refused(write, addr, wdata, 0) : 0;
    if (err !== expect_err) begin
      fail($sformatf(
           "err %b expected %b for %s %03h data %08h",
           err,
           expect_err,
           write ? "write" : (read ? "read" : "idle"),
           addr,
           wdata
           ));
    end
    if (read && !expect_err && rdata !== m_read(addr)) begin
      fail($sformatf("read %03h gave %08h expected %08h", addr, rdata, m_read(addr)));
    end
    if (ev_req.wr && ev_err !== 1'b0) fail($sformatf("event write %03h refused", ev_req.addr));
    m_edge_step(write, read, addr, wdata);
    last_write = write || ev_req.wr;
    @(posedge clk);
    #1;
    req = '0;
    ev_req = '0;
    cycle_count++;
    check_outputs();
    event_monitor();
  endtask

  // One process runs every cycle, so that its checks exist once however many
  // tasks ask for a cycle.
  bit cycle_request;
  bit cycle_write;
  bit cycle_read;
  logic [11:0] cycle_addr;
  logic [31:0] cycle_wdata;

  always begin
    wait (cycle_request);
    run_cycle(cycle_write, cycle_read, cycle_addr, cycle_wdata);
    cycle_request = 1'b0;
  end

  task automatic cycle(input bit write, input bit read, input logic [11:0] addr,
                       input logic [31:0] wdata);
    cycle_write = write;
    cycle_read = read;
    cycle_addr = addr;
    cycle_wdata = wdata;
    cycle_request = 1'b1;
    wait (!cycle_request);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) cycle(0, 0, 12'h100, '0);
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] wdata);
    cycle(1, 0, addr, wdata);
  endtask

  task automatic read_reg(input logic [11:0] addr);
    cycle(0, 1, addr, '0);
  endtask

  // write expecting acceptance, so a directed sequence cannot drift
  task automatic write_ok(input logic [11:0] addr, input logic [31:0] wdata);
    if (m_refused(1, addr, wdata, 0)) fail($sformatf("directed write %03h refused", addr));
    write_reg(addr, wdata);
  endtask

  task automatic write_refused(input logic [11:0] addr, input logic [31:0] wdata);
    if (!m_refused(1, addr, wdata, 0)) fail($sformatf("directed write %03h accepted", addr));
    write_reg(addr, wdata);
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (m_pending) begin
      idle(1);
      guard++;
      if (guard > 200) fail("load or step never took effect");
    end
  endtask

  task automatic set_shadow(input logic [47:0] sec, input logic [29:0] nsec);
    write_ok(A_SEC_HI, {16'd0, sec[47:32]});
    write_ok(A_SEC_LO, sec[31:0]);
    write_ok(A_NSEC, {2'd0, nsec});
  endtask

  task automatic set_incr(input logic [1:0] nsec, input logic [31:0] frac);
    write_ok(A_INCR_FRAC, frac);
    write_ok(A_INCR_NS, {30'd0, nsec});
  endtask

  task automatic load_time(input logic [47:0] sec, input logic [29:0] nsec);
    wait_idle();
    set_shadow(sec, nsec);
    write_ok(A_CMD, C_LOAD);
    wait_idle();
  endtask

  task automatic step_time(input logic [47:0] sec, input logic [29:0] nsec);
    wait_idle();
    set_shadow(sec, nsec);
    write_ok(A_CMD, C_STEP);
    wait_idle();
  endtask

  task automatic read_all();
    for (int word = 0; word < 16; word++) read_reg(12'h100 + 12'(word * 4));
  endtask

  task automatic apply_reset(input int cycles);
    rst_n  = 1'b0;
    req    = '0;
    ev_req = '0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    last_write = 0;
    m_reset();
    check_outputs();
  endtask

  // Gray code of the residence counter moves one bit a cycle at most
  a_gray_one_bit :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(res_gray ^ $past(res_gray)) <= 1)
  else $fatal(1, "tb_agr_phc: residence Gray code moved more than one bit");

  // ==========================================================================
  // Directed sequences
  // ==========================================================================
  task automatic test_reset_values();
    read_all();
    idle(20);
  endtask

  task automatic test_rollover_adjust();
    // largest increment across a boundary
    load_time(48'd5, 30'd999_999_980);
    set_incr(2'd3, 32'hFFFF_FFFF);
    idle(12);
    // increment changes in the cycles around the boundary
    load_time(48'd6, 30'd999_999_990);
    set_incr(2'd1, 32'h0000_0001);
    write_ok(A_INCR_FRAC, 32'hFFFF_FFFF);
    for (int index = 0; index < 6; index++) begin
      write_reg(A_INCR_NS, 32'(index % 4));
    end
    idle(8);
    // smallest increment
    set_incr(2'd1, 32'h0);
    idle(5);
    set_incr(2'd2, 32'h8F5C_28F6);
    idle(5);
  endtask

  // Load so that the time in the cycle before the step edge is the target
  // plus just under 1 ns, at the largest increment.
  task automatic step_from(input logic [47:0] sec, input logic [29:0] nsec,
                           input logic [47:0] step_sec, input logic [29:0] step_nsec);
    logic [127:0] load_at;
    load_at = {80'd0, sec} * UNITS_PER_S + {98'd0, nsec} * UNITS_PER_NS;
    load_at = (load_at + TIME_MODULUS - 128'd251 * UNITS_PER_NS) % TIME_MODULUS;
    load_time(48'((load_at >> 32) / NS_PER_S), 30'((load_at >> 32) % NS_PER_S));
    set_shadow(step_sec, step_nsec);
    write_ok(A_CMD, C_STEP);
    wait_idle();
  endtask

  task automatic test_steps();
    logic [29:0] step_nsec[18] = '{
        30'd0,
        30'd1,
        30'd255,
        30'd256,
        30'd500_000_000,
        30'd999_999_000,
        30'd999_999_400,
        30'd999_999_488,
        30'd999_999_743,
        30'd999_999_744,
        30'd999_999_745,
        30'd999_999_990,
        30'd999_999_995,
        30'd999_999_996,
        30'd999_999_997,
        30'd999_999_998,
        30'd999_999_999,
        30'd123_456_789
    };
    logic [29:0] start_nsec[5] = '{30'd0, 30'd3, 30'd500_000_000, 30'd999_999_990, 30'd999_999_999};
    set_incr(2'd3, 32'hFFFF_FFFF);
    foreach (start_nsec[start]) begin
      foreach (step_nsec[step]) begin
        step_from(48'd100, start_nsec[start], 48'd0, step_nsec[step]);
        step_from(48'd100, start_nsec[start], 48'hFFFF_FFFF_FFFF, step_nsec[step]);
        step_from(48'd100, start_nsec[start], 48'd3, step_nsec[step]);
      end
    end
    // a negative step of 0.3 s across a boundary
    set_incr(2'd2, 32'h8F5C_28F6);
    load_time(48'd10, 30'd100_000_000);
    step_time(48'hFFFF_FFFF_FFFF, 30'd700_000_000);
    idle(4);
  endtask

  task automatic test_slew_rollover();
    // the largest negative slew at the smallest increment, over a second
    set_incr(2'd1, 32'h0);
    load_time(48'd20, 30'd999_999_990);
    write_ok(A_SLEW_RATE, 32'h7FFF_FFFF);
    write_ok(A_SLEW_TOTAL, 32'hFFFF_FFF0);
    write_ok(A_CMD, C_SLEW);
    idle(24);
    // folded steps that land below zero under that slew
    write_ok(A_SLEW_TOTAL, 32'hFFFF_FF00);
    write_ok(A_CMD, C_SLEW);
    load_time(48'd30, 30'd100);
    set_shadow(48'd2, 30'd999_999_800);
    write_ok(A_CMD, C_STEP);
    wait_idle();
    set_shadow(48'd2, 30'd0);
    write_ok(A_CMD, C_STEP);
    wait_idle();
    load_time(48'd31, 30'd10);
    set_shadow(48'd2, 30'd999_999_999);
    write_ok(A_CMD, C_STEP);
    wait_idle();
    load_time(48'd32, 30'd0);
    set_shadow(48'hFFFF_FFFF_FFFF, 30'd999_999_800);
    write_ok(A_CMD, C_STEP);
    wait_idle();
    idle(10);
    // smallest increment under a larger negative slew
    set_incr(2'd1, 32'h0000_0001);
    idle(10);
    // positive slew, replaced while it runs, rate changed while it runs
    set_incr(2'd2, 32'h8F5C_28F6);
    load_time(48'd40, 30'd999_999_900);
    write_ok(A_SLEW_RATE, 32'h4000_0000);
    write_ok(A_SLEW_TOTAL, 32'd100);
    write_ok(A_CMD, C_SLEW);
    idle(30);
    write_ok(A_SLEW_TOTAL, 32'hFFFF_FFF0);
    write_ok(A_CMD, C_SLEW);
    idle(5);
    write_ok(A_SLEW_RATE, 32'h0000_1234);
    idle(3);
    write_ok(A_SLEW_RATE, 32'h7FFF_FFFF);
    idle(3);
    write_ok(A_SLEW_RATE, 32'h0);
    idle(3);
    write_ok(A_SLEW_RATE, 32'h7FFF_FFFF);
    idle(40);
    read_reg(A_STATUS);
    // a short slew that ends on a partial amount
    write_ok(A_SLEW_RATE, 32'h6000_0000);
    write_ok(A_SLEW_TOTAL, 32'd1);
    write_ok(A_CMD, C_SLEW);
    read_reg(A_STATUS);
    idle(4);
    read_reg(A_STATUS);
    // a remainder of one fraction unit still counts as active
    write_ok(A_SLEW_RATE, 32'h5555_5555);
    write_ok(A_CMD, C_SLEW);
    repeat (5) read_reg(A_STATUS);
    // the largest total, then a cancel
    write_ok(A_SLEW_TOTAL, 32'h8000_0000);
    write_ok(A_CMD, C_SLEW);
    idle(6);
    read_reg(A_STATUS);
    write_ok(A_SLEW_TOTAL, 32'd0);
    write_ok(A_CMD, C_SLEW);
    read_reg(A_STATUS);
    write_ok(A_SLEW_RATE, 32'h0);
    write_ok(A_CMD, C_SLEW);
    read_reg(A_STATUS);
    idle(3);
  endtask

  task automatic test_second_wrap();
    set_incr(2'd3, 32'hFFFF_FFFF);
    load_time(48'hFFFF_FFFF_FFFF, 30'd999_999_990);
    idle(6);
    load_time(48'd0, 30'd5);
    step_time(48'hFFFF_FFFF_FFFF, 30'd0);
    step_time(48'd1, 30'd999_999_999);
    step_time(48'hFFFF_FFFF_FFFF, 30'd999_999_990);
    load_time(48'hFFFF_FFFF_FFFE, 30'd999_999_999);
    step_time(48'd1, 30'd999_999_999);
    idle(4);
  endtask

  task automatic test_capture_load();
    set_incr(2'd2, 32'h8F5C_28F6);
    load_time(48'h1234_5678_9ABC, 30'd999_999_995);
    // captures on each cycle around the boundary
    for (int index = 0; index < 4; index++) begin
      write_ok(A_CMD, C_CAPTURE);
      read_reg(A_SEC_HI);
      read_reg(A_SEC_LO);
      read_reg(A_NSEC);
      read_reg(A_RES_HI);
      read_reg(A_RES_LO);
    end
    // capture then load of the captured value
    write_ok(A_CMD, C_CAPTURE);
    write_ok(A_CMD, C_LOAD);
    read_reg(A_STATUS);
    idle(3);
    read_reg(A_STATUS);
    // back-to-back captures
    wait_idle();
    write_ok(A_CMD, C_CAPTURE);
    write_ok(A_CMD, C_CAPTURE);
    read_all();
  endtask

  task automatic test_spacing();
    set_incr(2'd2, 32'h8F5C_28F6);
    // a sooner command waits for the 64-cycle spacing
    for (int gap = 60; gap < 67; gap++) begin
      load_time(48'd50, 30'd0);
      idle(gap - 4);
      set_shadow(48'd0, 30'd1000);
      write_ok(A_CMD, C_STEP);
      read_reg(A_STATUS);
      wait_idle();
    end
    // refusals while a command waits
    load_time(48'd60, 30'd0);
    set_shadow(48'd0, 30'd77);
    write_ok(A_CMD, C_STEP);
    write_refused(A_CMD, C_STEP);
    write_refused(A_CMD, C_LOAD);
    write_refused(A_CMD, C_CAPTURE);
    write_refused(A_SEC_HI, 32'h1);
    write_refused(A_SEC_LO, 32'h1);
    write_refused(A_NSEC, 32'h1);
    read_reg(A_STATUS);
    read_reg(A_SEC_LO);
    read_reg(A_NSEC);
    write_ok(A_INCR_FRAC, 32'h1234_5678);
    write_ok(A_SLEW_TOTAL, 32'h5);
    write_ok(A_SLEW_RATE, 32'h100);
    write_ok(A_CMD, C_SLEW);
    read_reg(A_STATUS);
    wait_idle();
    idle(2);
  endtask

  task automatic test_refusals();
    // more than one command bit
    for (int bits = 0; bits < 16; bits++) begin
      if ($countones(bits) > 1) write_refused(A_CMD, 32'(bits));
    end
    write_ok(A_CMD, 32'h0);
    write_ok(A_CMD, 32'hFFFF_FFF0);
    // load or step with the shadow nanoseconds out of range
    wait_idle();
    write_ok(A_NSEC, 32'd1_000_000_000);
    write_refused(A_CMD, C_LOAD);
    write_refused(A_CMD, C_STEP);
    write_ok(A_CMD, C_CAPTURE);
    write_ok(A_NSEC, 32'h3FFF_FFFF);
    write_refused(A_CMD, C_STEP);
    write_ok(A_NSEC, 32'hFFFF_FFFF);
    write_refused(A_CMD, C_LOAD);
    read_reg(A_NSEC);
    write_ok(A_NSEC, 32'd999_999_999);
    write_ok(A_CMD, C_STEP);
    wait_idle();
    // unmapped words, with the low address bits set
    for (int word = 11; word < 16; word++) begin
      write_reg(12'h100 + 12'(word * 4), 32'hFFFF_FFFF);
      read_reg(12'h100 + 12'(word * 4) + 12'd3);
    end
    // read-only words ignore writes
    write_ok(A_STATUS, 32'hFFFF_FFFF);
    write_ok(A_RES_HI, 32'hFFFF_FFFF);
    write_ok(A_RES_LO, 32'hFFFF_FFFF);
    read_all();
  endtask

  task automatic test_largest_increment();
    set_incr(2'd3, 32'hFFFF_FFFF);
    idle(3000);
    set_incr(2'd2, 32'h8F5C_28F6);
  endtask

  // Carries into the upper residence bits take some 2^40 cycles from reset,
  // so the counter is preset by force over a reset edge, which also keeps the
  // Gray checks quiet. The design's Gray register is preset with it.
  logic [79:0] preset_res;
  logic [11:0] preset_gray;

  task automatic preset_residence(input logic [79:0] value);
    preset_res = value;
    preset_gray = gray_of(value[45:34]);
    rst_n = 1'b0;
    req = '0;
    force dut.res_r = preset_res;
    force dut.res_gray_r = preset_gray;
    @(posedge clk);
    #1;
    release dut.res_r;
    release dut.res_gray_r;
    rst_n = 1'b1;
    m_reset();
    m_res = value;
    check_outputs();
  endtask

  task automatic test_residence_carries();
    logic [45:0] high;
    for (int group = 1; group <= 6; group++) begin
      high = (group == 6) ? '1 : (46'd1 << (group * 8)) - 46'd1;
      for (int below = 0; below < 3; below++) begin
        preset_residence({high - 46'(below), 34'h3_FFFF_FFF0 - 34'(rnd(64))});
        set_incr(2'd3, 32'hFFFF_FFFF);
        idle(6);
      end
    end
    for (int index = 0; index < 20; index++) begin
      preset_residence({16'(rnd64()), rnd64()});
      idle(4);
    end
  endtask

  task automatic test_reset_in_traffic();
    set_incr(2'd3, 32'h1);
    write_ok(A_SLEW_RATE, 32'h100);
    write_ok(A_SLEW_TOTAL, 32'h1000);
    write_ok(A_CMD, C_SLEW);
    set_shadow(48'd7, 30'd7);
    write_ok(A_CMD, C_STEP);
    apply_reset(3);
    // accesses in the first cycles after reset
    read_reg(A_INCR_FRAC);
    write_ok(A_CMD, C_CAPTURE);
    read_all();
    set_shadow(48'd9, 30'd9);
    write_ok(A_CMD, C_LOAD);
    wait_idle();
    apply_reset(4);
    write_ok(A_CMD, C_LOAD);
    wait_idle();
    idle(3);
  endtask

  // Settings in latch banks: a write in the first cycle after reset, writes
  // two cycles apart, each read in the first access after its write, and
  // the slew and the increment started from them at once.
  task automatic test_latch_settings();
    apply_reset(5);
    write_ok(A_SLEW_RATE, 32'h0001_0000);
    read_reg(A_SLEW_RATE);
    write_ok(A_SLEW_TOTAL, 32'hFFFF_FFF0);
    write_ok(A_CMD, C_SLEW);
    write_ok(A_SLEW_RATE, 32'h7FFF_FFFF);
    read_reg(A_SLEW_RATE);
    write_ok(A_SLEW_TOTAL, 32'h0000_0003);
    read_reg(A_SLEW_TOTAL);
    write_ok(A_INCR_FRAC, 32'h1234_5678);
    write_ok(A_INCR_NS, 32'h1);
    read_reg(A_INCR_FRAC);
    write_ok(A_CMD, C_SLEW);
    write_ok(A_SLEW_RATE, 32'h0000_0100);
    idle(20);
    write_ok(A_SLEW_RATE, 32'h7FFF_FFFF);
    idle(20);
    read_all();
    event_write(A_PPS_WIDTH, 32'h0000_00FF);
    event_write(A_STROBE_PERIOD, 32'd1000);
    event_read_check(A_PPS_WIDTH, 32'h0000_00FF);
    event_read_check(A_STROBE_PERIOD, 32'd1000);
    apply_reset(5);
    event_read_check(A_PPS_WIDTH, 32'h0);
    event_read_check(A_STROBE_PERIOD, 32'h0);
    read_all();
    idle(3);
  endtask

  // ==========================================================================
  // Acquisition snapshot
  // ==========================================================================
  task automatic expect_ack(input logic [SNAP_PORTS-1:0] ack);
    if (snap_ack !== ack) fail($sformatf("snapshot acknowledge %b, directed %b", snap_ack, ack));
  endtask

  // Each port follows the four-phase protocol, and at times gives up a
  // request before it is served or drops it for a single cycle.
  task automatic snap_random_drive();
    for (int port = 0; port < SNAP_PORTS; port++) begin
      if (!snap_req[port]) begin
        if (rnd(6) == 0) snap_req[port] = 1'b1;
      end else if (m_snap_ack[port]) begin
        if (rnd(5) == 0) snap_req[port] = 1'b0;
      end else if (rnd(30) == 0) begin
        snap_req[port] = 1'b0;
        n_snap_abandoned++;
      end
    end
  endtask

  task automatic test_snapshot();
    preset_residence({16'(rnd64()), rnd64()});

    // one port at a time
    for (int port = 0; port < SNAP_PORTS; port++) begin
      snap_req[port] = 1'b1;
      idle(1);
      expect_ack(SNAP_PORTS'(1) << port);
      idle(1 + rnd(6));
      snap_req[port] = 1'b0;
      idle(1);
      expect_ack('0);
      idle(1);
    end

    // all at once, served lowest first
    snap_req = '1;
    idle(1);
    for (int port = 0; port < SNAP_PORTS; port++) begin
      expect_ack(SNAP_PORTS'(1) << port);
      idle(1 + rnd(4));
      snap_req[port] = 1'b0;
      idle(1);
      expect_ack('0);
      idle(1);
    end
    idle(2);

    // a lower port arriving later waits for the handshake in progress
    snap_req = 4'b1000;
    idle(2);
    snap_req[0] = 1'b1;
    idle(3);
    expect_ack(4'b1000);
    snap_req[3] = 1'b0;
    idle(2);
    expect_ack(4'b0001);
    snap_req[2] = 1'b1;
    idle(2);
    snap_req[0] = 1'b0;
    idle(2);
    expect_ack(4'b0100);
    snap_req[2] = 1'b0;
    idle(2);

    // dropped for one cycle and raised again
    snap_req = 4'b0100;
    idle(3);
    snap_req = '0;
    idle(1);
    snap_req = 4'b0100;
    idle(1);
    expect_ack(4'b0100);
    idle(3);
    snap_req = 4'b0110;
    idle(1);
    snap_req = 4'b0010;
    idle(1);
    expect_ack('0);
    idle(1);
    expect_ack(4'b0010);
    snap_req = '0;
    idle(2);

    // given up before it is served
    snap_req = 4'b0011;
    idle(1);
    expect_ack(4'b0001);
    snap_req[1] = 1'b0;
    n_snap_abandoned++;
    idle(2);
    snap_req[0] = 1'b0;
    idle(3);
    expect_ack('0);

    // core reset in the middle of a handshake, the request held through it
    snap_req = 4'b0010;
    idle(4);
    expect_ack(4'b0010);
    n_snap_reset_busy++;
    apply_reset(3);
    expect_ack('0);
    idle(1);
    expect_ack(4'b0010);
    idle(6);
    snap_req = '0;
    idle(1);
    snap_req = 4'b1010;
    idle(4);
    snap_req = '0;
    idle(2);

    // random handshakes among register traffic and resets
    for (int index = 0; index < SNAP_RANDOM_CYCLES; index++) begin
      snap_random_drive();
      if (rnd(800) == 0) begin
        if (m_snap_ack != '0) n_snap_reset_busy++;
        apply_reset(3 + rnd(3));
      end else if (rnd(4) == 0) begin
        random_access();
      end else begin
        idle(1);
      end
    end
    snap_req = '0;
    idle(2);
    wait_idle();
  endtask

  // ==========================================================================
  // Increment bounds
  // ==========================================================================
  function automatic logic [127:0] tod_units(input tod_t value);
    return 128'(value.sec) * UNITS_PER_S + 128'(value.nsec) * UNITS_PER_NS + 128'(value.frac);
  endfunction

  // the time of day advances by each given increment at one edge
  task automatic expect_advance(input logic [127:0] start_time, input logic [33:0] increment);
    logic [127:0] advance;
    advance = tod_units(tod) - start_time;
    if (advance != 128'(increment)) begin
      fail($sformatf("time of day advanced by %0h, written increment %0h", advance, increment));
    end
  endtask

  // A write at edge E is added first at E+1, the edge before adds the old one.
  task automatic apply_incr(input logic [1:0] nsec, input logic [31:0] frac);
    logic [127:0] start_time;
    logic [ 33:0] old_incr;
    old_incr = {incr.nsec, incr.frac};
    write_ok(A_INCR_FRAC, frac);
    idle(1);
    start_time = tod_units(tod);
    write_ok(A_INCR_NS, {30'd0, nsec});
    expect_advance(start_time, old_incr);
    for (int index = 0; index < 3; index++) begin
      start_time = tod_units(tod);
      idle(1);
      expect_advance(start_time, {nsec, frac});
    end
  endtask

  task automatic test_increment_bounds();
    logic [127:0] start_time;
    apply_reset(3);
    load_time(48'd3, 30'd999_999_950);
    apply_incr(2'd1, 32'h0);
    apply_incr(2'd3, 32'hFFFF_FFFF);
    apply_incr(2'd1, 32'h0);
    apply_incr(2'd3, 32'hFFFF_FFFF);

    // NS = 0 is refused, whatever the upper bits and the staged fraction
    write_ok(A_INCR_FRAC, 32'h0);
    idle(1);
    for (int index = 0; index < 3; index++) begin
      start_time = tod_units(tod);
      write_refused(A_INCR_NS, (index == 0) ? 32'h0 : ((index == 1) ? 32'hFFFF_FFFC : 32'h4));
      expect_advance(start_time, 34'h3_FFFF_FFFF);
      read_reg(A_INCR_NS);
      read_reg(A_INCR_FRAC);
    end
    for (int index = 0; index < 4; index++) begin
      start_time = tod_units(tod);
      idle(1);
      expect_advance(start_time, 34'h3_FFFF_FFFF);
    end
    apply_incr(2'd1, 32'h0);
    write_refused(A_INCR_NS, 32'h0);
    for (int index = 0; index < 4; index++) begin
      start_time = tod_units(tod);
      idle(1);
      expect_advance(start_time, 34'h1_0000_0000);
    end
    set_incr(2'd2, 32'h8F5C_28F6);
  endtask

  // ==========================================================================
  // Event unit at both ends of the increment
  // ==========================================================================
  task automatic event_write(input logic [11:0] addr, input logic [31:0] wdata);
    ev_req.wr = 1'b1;
    ev_req.rd = 1'b0;
    ev_req.addr = addr;
    ev_req.wdata = wdata;
    idle(1);
  endtask

  // read of an event register in the access cycle
  task automatic event_read_check(input logic [11:0] addr, input logic [31:0] expected);
    if (last_write) idle(1);
    ev_req.wr = 1'b0;
    ev_req.rd = 1'b1;
    ev_req.addr = addr;
    ev_req.wdata = '0;
    #1;
    if (ev_err !== 1'b0 || ev_rdata !== expected) begin
      fail($sformatf(
           "event read %03h gave %08h err %b, expected %08h", addr, ev_rdata, ev_err, expected));
    end
    idle(1);
  endtask

  // The event unit's first and last words read back what was written, so
  // the shared decode serves both ends of its word range.
  task automatic test_event_read_back();
    event_write(12'h1C0, 32'h0000_1234);
    event_read_check(12'h1C0, 32'h0000_1234);
    event_write(12'h1C4, 32'h89AB_CDEF);
    event_read_check(12'h1C4, 32'h89AB_CDEF);
    event_write(12'h1C0, 32'h0000_0000);
    event_read_check(12'h1C0, 32'h0000_0000);
    event_write(12'h1C4, 32'h0000_0000);
  endtask

  // An input change at a point within the current cycle, 2 to 9 tenths of
  // the clock period after its edge.
  task automatic event_change(input int input_index, input int tenths);
    ev_capture_t change;
    logic level;
    level = ~ev_in[input_index];
    change.input_index = input_index;
    change.cycle = cycle_count;
    change.tau10 = m_time * 10 + m_incr() * 128'(tenths);
    if (level) ev_changes.push_back(change);
    fork
      begin
        automatic logic held = level;
        automatic int   wait_time = tenths - 1;
        #(wait_time);
        ev_in[input_index] = held;
      end
    join_none
  endtask

  task automatic event_arm(input logic [31:0] sec, input logic [29:0] nsec,
                           input logic [29:0] period);
    event_write(A_STROBE_SEC, sec);
    event_write(A_STROBE_NSEC, {2'd0, nsec});
    event_write(A_STROBE_PERIOD, {2'd0, period});
    ev_target = 128'(sec) * UNITS_PER_S + 128'(nsec) * UNITS_PER_NS;
    ev_period = 128'(period) * UNITS_PER_NS;
    if ((m_time >> 24) + m_lead_fine() >= (ev_target >> 24)) fail("strobe start already reached");
    ev_armed = 1'b1;
    event_write(A_STROBE_CTRL, 32'h1);
  endtask

  task automatic event_disarm();
    int edge_cycle;
    edge_cycle = cycle_count + 1;
    ev_armed   = 1'b0;
    while (ev_strobe_due.size() != 0 && ev_strobe_due[$] >= edge_cycle) begin
      void'(ev_strobe_due.pop_back());
      void'(ev_strobe_target.pop_back());
    end
    event_write(A_STROBE_CTRL, 32'h0);
  endtask

  // target a whole number of nanoseconds after the current time of day
  task automatic event_arm_after(input int nanoseconds, input logic [29:0] period);
    logic [127:0] target;
    target = m_time / UNITS_PER_NS + 128'(nanoseconds);
    event_arm(32'(target / NS_PER_S), 30'(target % NS_PER_S), period);
  endtask

  task automatic event_run(input logic [1:0] nsec, input logic [31:0] frac);
    set_incr(nsec, frac);
    load_time(48'd10, 30'd999_999_700);
    ev_ahead_valid = 1'b0;
    ev_valid_prev = '0;
    ev_watch = 1'b1;
    idle(2);

    // 1PPS and a strobe across a second, captures at every tenth of a cycle
    // Input 1 changes with input 0 or in the next cycle, so that rising
    // edges of the two come in one cycle and in adjacent cycles.
    event_arm(32'd10, 30'd999_999_800, 30'd37);
    for (int index = 0; index < 120; index++) begin
      event_change(0, 2 + index % 8);
      if ((index / 2) % 2 == 0) event_change(1, 2 + rnd(8));
      idle(1);
      if ((index / 2) % 2 == 1) event_change(1, 2 + rnd(8));
      idle(3 + rnd(3));
    end
    event_disarm();

    // a single pulse
    event_arm_after(100, 30'd0);
    idle(110);

    // captures close around the next second
    load_time(48'd11, 30'd999_999_900);
    for (int index = 0; index < 60; index++) begin
      event_change(0, 2 + rnd(8));
      idle(3);
    end
    idle(4);
    if (ev_armed || ev_pps_due.size() != 0 || ev_strobe_due.size() != 0
        || ev_changes.size() != 0 || ev_captures.size() != 0) begin
      fail("event unit outputs still outstanding");
    end
    ev_watch = 1'b0;
  endtask

  task automatic test_event_ends();
    apply_reset(3);
    event_write(A_PPS_WIDTH, 32'd1);
    event_write(A_EVENT_CTRL, 32'h3);
    idle(4);
    event_run(2'd1, 32'h0);
    event_run(2'd3, 32'hFFFF_FFFF);
    event_run(2'd2, 32'h8F5C_28F6);
    apply_reset(3);
  endtask

  // ==========================================================================
  // Random sequences
  // ==========================================================================
  function automatic logic [29:0] random_nsec();
    case (rnd(
        6
    ))
      0: return 30'(rnd(300));
      1: return 30'd999_999_999 - 30'(rnd(300));
      2: return 30'd999_999_744 - 30'(rnd(4)) + 30'(rnd(4));
      3: return 30'(1_000_000_000 + rnd(4));
      default: return 30'(rnd(1_000_000_000));
    endcase
  endfunction

  function automatic logic [47:0] random_sec();
    case (rnd(
        5
    ))
      0: return 48'(rnd(4));
      1: return 48'hFFFF_FFFF_FFFF - 48'(rnd(4));
      2: return 48'(rnd64());
      default: return (rnd(2) != 0) ? 48'(rnd(1000)) : -48'(rnd(1000));
    endcase
  endfunction

  task automatic random_access();
    logic [31:0] data;
    case (rnd(
        20
    ))
      0, 1: read_reg(12'h100 + 12'(rnd(16) * 4) + 12'(rnd(4)));
      2: write_reg(A_INCR_FRAC, (rnd(2) != 0) ? 32'(rnd64()) : 32'hFFFF_FFFF - 32'(rnd(3)));
      3: write_reg(A_INCR_NS, 32'(rnd64()));
      4: write_reg(A_SEC_HI, 32'(random_sec() >> 32) | (32'(rnd(2)) << 16));
      5: write_reg(A_SEC_LO, 32'(random_sec()));
      6, 7: write_reg(A_NSEC, {2'(rnd(4) == 0 ? rnd(4) : 0), random_nsec()});
      8: begin
        case (rnd(
            4
        ))
          0: data = 32'(rnd(1 << 31));
          1: data = 32'(rnd(64)) - 32'd32;
          default: data = (rnd(2) != 0) ? 32'(rnd(4)) : -32'(rnd(4));
        endcase
        write_reg(A_SLEW_TOTAL, data);
      end
      9: write_reg(A_SLEW_RATE, (rnd(2) != 0) ? 32'(rnd64()) : 32'(rnd(1 << 20)));
      10, 11, 12, 13: write_reg(A_CMD, 32'(1 << rnd(4)));
      14: write_reg(A_CMD, 32'(rnd64()));
      15: write_reg(12'h100 + 12'(rnd(16) * 4), 32'(rnd64()));
      default: idle(1);
    endcase
  endtask

  task automatic test_random();
    for (int index = 0; index < RANDOM_CYCLES; index++) begin
      if (rnd(3) == 0) random_access();
      else idle(1);
    end
    wait_idle();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  task automatic require(input int count, input string what);
    if (count == 0) fail($sformatf("case never reached: %s", what));
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    if (rng_state == 0) rng_state = 1;
    cycle_count = 0;
    last_write = 0;
    req = '0;
    snap_req = '0;
    m_reset();
    n_roll_up = 0;
    n_roll_down = 0;
    n_step_cross = 0;
    n_step_back = 0;
    n_sec_wrap = 0;
    n_waited = 0;
    n_loads = 0;
    n_steps = 0;
    n_captures = 0;
    n_slews = 0;
    n_refuse_several = 0;
    n_refuse_jump_pending = 0;
    n_refuse_capture_pending = 0;
    n_refuse_shadow_pending = 0;
    n_refuse_nsec = 0;
    n_refuse_incr_zero = 0;
    n_refuse_unmapped = 0;
    n_res_top_carry = 0;
    n_snap_captures = 0;
    n_snap_contended = 0;
    n_snap_regrant = 0;
    n_snap_held = 0;
    n_snap_abandoned = 0;
    n_snap_reset_busy = 0;
    foreach (n_snap_port[port]) n_snap_port[port] = 0;
    n_ev_pps = 0;
    n_ev_strobe = 0;
    n_ev_capture = 0;
    n_ev_capture_borrow = 0;
    n_ev_capture_tie = 0;
    n_ev_capture_other_next = 0;
    ev_valid_prev = '0;
    ev_watch = 0;
    ev_armed = 0;
    ev_req = '0;
    ev_in = '0;

    apply_reset(5);
    phase = "reset_values";
    test_reset_values();
    phase = "rollover_adjust";
    test_rollover_adjust();
    phase = "steps";
    test_steps();
    phase = "slew_rollover";
    test_slew_rollover();
    phase = "second_wrap";
    test_second_wrap();
    phase = "capture_load";
    test_capture_load();
    phase = "spacing";
    test_spacing();
    phase = "refusals";
    test_refusals();
    phase = "largest_increment";
    test_largest_increment();
    phase = "increment_bounds";
    test_increment_bounds();
    phase = "event_ends";
    test_event_ends();
    test_event_read_back();
    phase = "residence_carries";
    test_residence_carries();
    phase = "reset_in_traffic";
    test_reset_in_traffic();
    phase = "latch_settings";
    test_latch_settings();
    phase = "snapshot";
    test_snapshot();
    phase = "random";
    test_random();

    require(n_roll_up, "second rollover forward");
    require(n_roll_down, "folded step that stays within its second");
    require(n_step_cross, "step across a second boundary");
    require(n_step_back, "negative step");
    require(n_sec_wrap, "seconds wrap");
    require(n_waited, "command waiting for the spacing");
    require(n_loads, "load");
    require(n_steps, "step");
    require(n_captures, "capture");
    require(n_slews, "slew");
    require(n_refuse_several, "refusal: several command bits");
    require(n_refuse_jump_pending, "refusal: load or step pending");
    require(n_refuse_capture_pending, "refusal: capture while pending");
    require(n_refuse_shadow_pending, "refusal: shadow write while pending");
    require(n_refuse_nsec, "refusal: shadow nanoseconds out of range");
    require(n_refuse_incr_zero, "refusal: increment nanoseconds zero");
    require(n_refuse_unmapped, "refusal: unmapped word");
    require(n_res_top_carry, "residence carry into the top group");
    require(n_snap_captures, "snapshot capture");
    require(n_snap_contended, "snapshot with several requests");
    require(n_snap_regrant, "snapshot request dropped and raised again");
    require(n_snap_held, "snapshot held while the counter moves");
    require(n_snap_abandoned, "snapshot request given up");
    require(n_snap_reset_busy, "core reset during a snapshot handshake");
    foreach (n_snap_port[port]) require(n_snap_port[port], $sformatf("snapshot on port %0d", port));
    require(n_ev_pps, "1PPS pulse");
    require(n_ev_strobe, "strobe pulse");
    require(n_ev_capture, "event capture");
    require(n_ev_capture_borrow, "event capture borrowing from the seconds");
    require(n_ev_capture_other_next, "event capture in the cycle after the other input's");
    $display("TEST PASSED agr_phc");
    $finish;
  end

endmodule
