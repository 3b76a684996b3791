// ============================================================================
// tb_agr_tsq.sv: timestamp queue and ingress mailboxes against a model
// ============================================================================
module tb_agr_tsq #(
    parameter int NUM_PORTS = 4,
    parameter int TSQ_DEPTH = 32
);
  import agr_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam longint CORE_HALF = 1280;
  localparam real RX_HALF_NOMINAL = 1280.0;
  localparam int SOURCES = 2 * NUM_PORTS + EVENT_INPUTS;
  localparam int MAX_REPORTS = 20;
  localparam int HISTORY = 256;

  localparam logic [11:0] A_STATUS = 12'h180;
  localparam logic [11:0] A_TAG = 12'h184;
  localparam logic [11:0] A_TIME = 12'h188;
  localparam logic [11:0] A_DROPS = 12'h18C;

  // 2.56 ns per core cycle in 2^-32 ns
  localparam logic [63:0] INCREMENT = 64'h2_8F5C_28F6;
  localparam logic [127:0] NS_PER_S = 128'd1_000_000_000;

  // Latency bounds of the testbench. The model takes one entry a cycle, a
  // taken mailbox or else the first waiting egress or event entry. An entry
  // is in the queue at most WRITE_SLACK cycles after its modelled intake,
  // entries taken up to ORDER_SLACK cycles apart may change places, and the
  // ingress time uses the time of one cycle from one before the take to
  // INTAKE_WINDOW after it.
  localparam int WRITE_SLACK = 6;
  localparam int ORDER_SLACK = 4;
  localparam int INTAKE_WINDOW = 6;
  localparam int QUIET = 2 * WRITE_SLACK + 16;
  localparam int MAILBOX_BUSY = 40;
  localparam int LINE_SPACING = 11;

  `include "agr_tb_random.svh"

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                                clk;
  logic                                rst_n;
  logic        [   NUM_PORTS-1:0]      rx_clk;
  logic        [   NUM_PORTS-1:0]      rx_free;
  logic                                rx_locked_to_core;
  logic        [   NUM_PORTS-1:0]      rx_rst_n;

  reg_req_t                            reg_req;
  logic        [              31:0]    rdata;
  logic                                err;
  logic                                push;
  logic                                drop;
  tod_t                                tod;
  corr_t                               res;
  epoch_t                              epoch;

  logic        [   NUM_PORTS-1:0]      tx_valid;
  frame_desc_t [   NUM_PORTS-1:0]      tx_desc;
  tod_ns_t     [   NUM_PORTS-1:0]      tx_tod;
  epoch_t      [   NUM_PORTS-1:0]      tx_epoch;

  logic        [   NUM_PORTS-1:0]      ts_valid;
  frame_desc_t [   NUM_PORTS-1:0]      ts_desc;
  corr_t       [   NUM_PORTS-1:0]      ts_corr;
  epoch_t      [   NUM_PORTS-1:0]      ts_epoch;

  logic        [   NUM_PORTS-1:0]      mb_valid;
  tsq_tag_t    [   NUM_PORTS-1:0]      mb_tag;
  corr_t       [   NUM_PORTS-1:0]      mb_corr;
  epoch_t      [   NUM_PORTS-1:0]      mb_epoch;
  logic        [   NUM_PORTS-1:0]      mb_take;
  logic        [   NUM_PORTS-1:0]      mb_drop;

  logic        [EVENT_INPUTS-1:0]      ev_valid;
  tsq_time_t   [EVENT_INPUTS-1:0]      ev_time;
  epoch_t      [EVENT_INPUTS-1:0]      ev_epoch;

  agr_tsq #(
      .NUM_PORTS(NUM_PORTS),
      .TSQ_DEPTH(TSQ_DEPTH)
  ) u_tsq (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_reg        (reg_req),
      .o_reg_rdata  (rdata),
      .o_reg_err    (err),
      .o_push       (push),
      .o_drop       (drop),
      .i_tod        (tod),
      .i_res        (res),
      .i_epoch      (epoch),
      .i_tx_valid   (tx_valid),
      .i_tx_desc    (tx_desc),
      .i_tx_tod     (tx_tod),
      .i_tx_epoch   (tx_epoch),
      .i_rx_valid   (mb_valid),
      .i_rx_tag     (mb_tag),
      .i_rx_corr    (mb_corr),
      .i_rx_epoch   (mb_epoch),
      .o_rx_take    (mb_take),
      .i_rx_drop    (mb_drop),
      .i_event_valid(ev_valid),
      .i_event_time (ev_time),
      .i_event_epoch(ev_epoch)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_mailbox
    agr_tsq_mailbox u_mailbox (
        .i_rx_clk  (rx_clk[p]),
        .i_rx_rst_n(rx_rst_n[p]),
        .i_ts_valid(ts_valid[p]),
        .i_ts_desc (ts_desc[p]),
        .i_ts_corr (ts_corr[p]),
        .i_ts_epoch(ts_epoch[p]),
        .i_clk     (clk),
        .i_rst_n   (rst_n),
        .o_valid   (mb_valid[p]),
        .o_tag     (mb_tag[p]),
        .o_corr    (mb_corr[p]),
        .o_epoch   (mb_epoch[p]),
        .i_take    (mb_take[p]),
        .o_drop    (mb_drop[p])
    );
  end

  // ==========================================================================
  // Reporting
  // ==========================================================================
  int    errors;
  string phase;

  function automatic void fail(input string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("FAIL at %0t (%s): %s", $time, phase, message);
  endfunction

  // ==========================================================================
  // Clocks
  // ==========================================================================
  // Free receive clocks run within 100 ppm of the core. For the tests that
  // need every mailbox in one core cycle they are the core clock itself.
  real rx_ppm[NUM_PORTS];

  task automatic core_clock_run();
    clk = 1'b0;
    forever begin
      #(CORE_HALF);
      clk = ~clk;
    end
  endtask

  task automatic rx_clock_run(input int port, input longint start);
    real    edge_at;
    longint delay;
    rx_free[port] = 1'b0;
    edge_at = real'(start);
    forever begin
      edge_at += RX_HALF_NOMINAL / (1.0 + rx_ppm[port] * 1.0e-6);
      delay = longint'(edge_at) - longint'($time);
      #(delay);
      rx_free[port] = ~rx_free[port];
    end
  endtask

  assign rx_clk = rx_locked_to_core ? {NUM_PORTS{clk}} : rx_free;

  // ==========================================================================
  // Time at intake
  // ==========================================================================
  // The time-of-day fraction and the residence counter share their low 24
  // bits of 2^-32 ns, so the time of day less the residence counter is
  // constant on bits 39:8 between steps.
  logic   [ 47:0] time_sec;
  logic   [ 29:0] time_nsec;
  logic   [ 31:0] time_frac;
  logic   [ 79:0] time_res;
  epoch_t         time_epoch;
  longint         cycle;
  tod_t           hist_tod  [HISTORY];
  corr_t          hist_res  [HISTORY];
  epoch_t         hist_epoch[HISTORY];
  bit             step_request;
  logic   [ 31:0] step_nsec;

  task automatic time_advance();
    logic [32:0] frac_sum;
    logic [30:0] nsec_sum;
    frac_sum = {1'b0, time_frac} + {1'b0, INCREMENT[31:0]};
    time_frac = frac_sum[31:0];
    nsec_sum = {1'b0, time_nsec} + 31'(INCREMENT[33:32]) + 31'(frac_sum[32]);
    if (step_request) begin
      nsec_sum += 31'(step_nsec);
      time_epoch++;
      step_request = 1'b0;
    end
    if (nsec_sum >= 31'(NS_PER_S)) begin
      nsec_sum -= 31'(NS_PER_S);
      time_sec++;
    end
    time_nsec = nsec_sum[29:0];
    time_res += {16'd0, INCREMENT};
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================
  typedef struct {
    int        source;
    longint    sampled;
    longint    arrival;
    tsq_tag_t  tag;
    bit        ingress;
    corr_t     corr;
    epoch_t    epoch;
    tsq_time_t time_word;
    bit        near_full;
  } entry_t;

  typedef struct {
    frame_desc_t desc;
    corr_t       corr;
    epoch_t      epoch;
    longint      offered;
    bit          optional;
  } offer_t;

  entry_t    queue_model   [$];
  entry_t    waiting       [SOURCES][$];
  bit        strict_order;
  offer_t    offers        [NUM_PORTS][$];
  longint    last_take     [NUM_PORTS];
  int        overruns      [NUM_PORTS];
  int        model_overrun_drops;
  longint    all_drops;
  int        drop_pulses   [NUM_PORTS];
  int        model_drops;
  int        n_reset_lost;
  int        n_reset_kept;
  tsq_time_t model_time;
  bit        model_time_known;
  tsq_time_t model_time_choices[$];
  longint    last_activity;
  longint    n_pushes;
  longint    n_drop_pulses;
  longint    n_pops;
  longint    n_offers;
  int        n_empty_reads;
  int        n_step_set;
  int        n_step_clear;
  int        n_overruns;
  int        n_same_cycle;
  int        n_full_drops;
  int        pops_by_source[SOURCES];

  function automatic tsq_tag_t egress_tag(input int port, input frame_desc_t desc);
    tsq_tag_t tag;
    tag = '0;
    tag.port = 3'(port);
    tag.msg_type = desc.msg_type[1:0];
    tag.domain = desc.domain;
    tag.seq_id = desc.seq_id;
    return tag;
  endfunction

  // Ingress time T - (R - a) on bits 39:8, rounded to the nanosecond. Only
  // bits 39:8 of the operand cross the mailbox.
  function automatic tsq_time_t ingress_time(input tod_t at_tod, input corr_t at_res,
                                             input corr_t operand);
    logic [ 31:0] distance;
    logic [127:0] now8;
    logic [127:0] result8;
    logic [127:0] whole_ns;
    distance = at_res[39:8] - operand[39:8];
    now8 = ({80'd0, at_tod.sec} * NS_PER_S + {98'd0, at_tod.nsec}) * 128'd256 +
        {120'd0, at_tod.frac[31:24]};
    result8 = now8 - {96'd0, distance};
    whole_ns = (result8 + 128'd128) >> 8;
    return '{sec: 2'(whole_ns / NS_PER_S), nsec: 30'(whole_ns % NS_PER_S)};
  endfunction

  function automatic bit entry_step_possible(input entry_t entry, input bit step);
    longint from;
    longint to;
    from = entry.arrival - 1;
    to = entry.arrival + (entry.ingress ? INTAKE_WINDOW : ORDER_SLACK);
    if (to > cycle) to = cycle;
    for (longint at = from; at <= to; at++) begin
      if ((hist_epoch[at%HISTORY] != entry.epoch) == step) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void entry_times(input entry_t entry, ref tsq_time_t choices[$]);
    choices.delete();
    if (!entry.ingress) begin
      choices.push_back(entry.time_word);
      return;
    end
    for (longint at = entry.arrival - 1; at <= entry.arrival + INTAKE_WINDOW; at++) begin
      if (at <= cycle) begin
        choices.push_back(ingress_time(hist_tod[at%HISTORY], hist_res[at%HISTORY], entry.corr));
      end
    end
  endfunction

  function automatic void add_entry(input entry_t entry);
    entry.near_full = queue_model.size() >= TSQ_DEPTH - SOURCES - 2;
    queue_model.push_back(entry);
    last_activity = cycle;
  endfunction

  // a popped tag must be the oldest entry within the latency slack
  function automatic void model_pop(input logic [31:0] value, input longint at);
    tsq_tag_t tag;
    int found;
    tag = value;
    found = -1;
    foreach (queue_model[index]) begin
      tsq_tag_t expected;
      expected = queue_model[index].tag;
      if (found < 0 && {1'b0, tag[30:0]} == {1'b0, expected[30:0]}) found = index;
    end
    if (found < 0) begin
      fail($sformatf("popped tag %08h matches no entry", value));
      return;
    end
    if (queue_model[found].sampled >= at) fail($sformatf("tag %08h popped before it arrived", value));
    if (strict_order && found != 0) begin
      fail($sformatf("tag %08h popped ahead of %08h", value, queue_model[0].tag));
    end

    // older entries must have gone first, unless refused when full
    for (int index = found - 1; index >= 0; index--) begin
      entry_t older;
      older = queue_model[index];
      if (older.arrival + ORDER_SLACK >= queue_model[found].arrival &&
          older.source != queue_model[found].source && !strict_order) begin
        continue;
      end
      if (older.near_full) begin
        model_drops++;
        all_drops++;
      end else begin
        fail($sformatf("entry %08h of source %0d from cycle %0d skipped by the pop of %08h from cycle %0d at %0d",
                       older.tag, older.source, older.arrival, value, queue_model[found].arrival, at));
      end
      queue_model.delete(index);
      found--;
    end

    if (!entry_step_possible(queue_model[found], tag.step)) begin
      fail($sformatf("STEP %0d in tag %08h", tag.step, value));
    end
    if (tag.step) n_step_set++;
    else n_step_clear++;
    entry_times(queue_model[found], model_time_choices);
    model_time_known = 1'b1;
    pops_by_source[queue_model[found].source]++;
    queue_model.delete(found);
    n_pops++;
    last_activity = cycle;
  endfunction

  function automatic int written_entries(input longint at);
    int count;
    count = 0;
    foreach (queue_model[index]) begin
      if (queue_model[index].arrival + WRITE_SLACK < at && !queue_model[index].near_full) count++;
    end
    return count;
  endfunction

  function automatic void model_reset();
    queue_model.delete();
    model_overrun_drops = 0;
    foreach (waiting[source]) waiting[source].delete();
    model_drops = 0;
    model_time = '0;
    model_time_known = 1'b1;
    model_time_choices.delete();
    model_time_choices.push_back('0);
  endfunction

  // ==========================================================================
  // Model step at every core edge, from the values of the ending cycle
  // ==========================================================================
  bit core_reset_edge;
  int quiet_count_checks;

  always @(posedge clk) begin : model_step
    logic [11:0] offset;
    cycle++;

    hist_tod[cycle%HISTORY] = tod;
    hist_res[cycle%HISTORY] = res;
    hist_epoch[cycle%HISTORY] = epoch;

    if (!rst_n) begin
      model_reset();
      last_activity = cycle;
    end else begin
      // register answers of this cycle
      offset = {reg_req.addr[11:2], 2'b00};
      if (reg_req.rd) begin
        case (offset)
          A_STATUS: begin
            if (rdata[31:7] != '0) fail($sformatf("TSQ_STATUS %08h has bits above COUNT", rdata));
            if (cycle - last_activity > QUIET) begin
              quiet_count_checks++;
              if (rdata[6:0] != 7'(queue_model.size())) begin
                fail($sformatf("TSQ_STATUS.COUNT %0d, model %0d", rdata[6:0], queue_model.size()));
              end
            end else if (int'(rdata[6:0]) > queue_model.size() ||
                         int'(rdata[6:0]) < written_entries(cycle)) begin
              fail($sformatf("TSQ_STATUS.COUNT %0d outside the model's range", rdata[6:0]));
            end
            if (int'(rdata[6:0]) > TSQ_DEPTH) fail($sformatf("TSQ_STATUS.COUNT %0d", rdata[6:0]));
            if (err) fail("error on a TSQ_STATUS read");
          end
          A_TAG: begin
            if (err) begin
              n_empty_reads++;
              if (rdata != '0) fail($sformatf("empty TSQ_TAG read returned %08h", rdata));
              if (written_entries(cycle) != 0) fail("TSQ_TAG read error with entries in the queue");
            end else begin
              model_pop(rdata, cycle);
            end
          end
          A_TIME: begin
            bit matched;
            if (err) fail("error on a TSQ_TIME read");
            matched = 1'b0;
            foreach (model_time_choices[index]) begin
              if (rdata == 32'(model_time_choices[index])) matched = 1'b1;
            end
            if (!matched) begin
              fail($sformatf("TSQ_TIME %08h, model %08h", rdata, 32'(model_time_choices[0])));
            end
          end
          A_DROPS: begin
            if (err) fail("error on a TSQ_DROPS read");
            if (cycle - last_activity > QUIET) begin
              resolve_offers();
              if (rdata != 32'(model_drops + model_overrun_drops)) begin
                fail($sformatf("TSQ_DROPS %0d, model %0d", rdata, model_drops + model_overrun_drops));
              end
            end
          end
          default: ;
        endcase
      end
      if (reg_req.wr && err) fail("error on a write");

      // arrivals of this cycle, after the read
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (mb_take[port]) begin
          if (!mb_valid[port]) fail($sformatf("take of an empty mailbox %0d", port));
          else mailbox_take(port);
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (tx_valid[port]) begin
          entry_t entry;
          entry = '{
              source: NUM_PORTS + port,
              sampled: cycle,
              arrival: cycle,
              tag: egress_tag(port, tx_desc[port]),
              ingress: 1'b0,
              corr: '0,
              epoch: tx_epoch[port],
              time_word: '{sec: tx_tod[port].sec[1:0], nsec: tx_tod[port].nsec},
              near_full: 1'b0
          };
          waiting[entry.source].push_back(entry);
          last_activity = cycle;
        end
      end
      for (int input_index = 0; input_index < EVENT_INPUTS; input_index++) begin
        if (ev_valid[input_index]) begin
          entry_t entry;
          entry = '{
              source: 2 * NUM_PORTS + input_index,
              sampled: cycle,
              arrival: cycle,
              tag: '0,
              ingress: 1'b0,
              corr: '0,
              epoch: ev_epoch[input_index],
              time_word: ev_time[input_index],
              near_full: 1'b0
          };
          entry.tag.kind = 1'b1;
          entry.tag.port = 3'(input_index);
          waiting[entry.source].push_back(entry);
          last_activity = cycle;
        end
      end

      // without a mailbox, the first waiting entry is taken
      if (mb_take == '0) begin
        for (int source = NUM_PORTS; source < SOURCES; source++) begin
          if (waiting[source].size() != 0) begin
            entry_t entry;
            entry = waiting[source].pop_front();
            entry.arrival = cycle;
            add_entry(entry);
            break;
          end
        end
      end

      // pulses
      if (push) n_pushes++;
      if (drop) n_drop_pulses++;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (mb_drop[port]) begin
          drop_pulses[port]++;
          last_activity = cycle;
        end
      end
    end

    if (core_reset_edge) begin
      if (push || drop) fail("push or drop pulse after a reset edge");
      if (mb_take != '0) fail("take after a reset edge");
    end
    core_reset_edge = !rst_n;
  end

  function automatic void count_overrun(input int port);
    overruns[port]++;
    model_overrun_drops++;
    all_drops++;
    n_overruns++;
  endfunction

  // At a quiet point a mailbox holds at most its oldest offer, and every
  // later one was dropped.
  function automatic void resolve_offers();
    for (int port = 0; port < NUM_PORTS; port++) begin
      int keep;
      keep = mb_valid[port] ? 1 : 0;
      while (offers[port].size() > keep) begin
        offer_t offer;
        offer = offers[port].pop_back();
        if (offer.optional) n_reset_lost++;
        else count_overrun(port);
      end
    end
  endfunction

  // the mailbox hands over the oldest offer, having dropped any it had no room for
  function automatic void mailbox_take(input int port);
    entry_t entry;
    bit matched;
    matched = 1'b0;
    while (offers[port].size() != 0 && !matched) begin
      offer_t offer;
      offer = offers[port].pop_front();
      if (offer.desc.seq_id == mb_tag[port].seq_id && offer.corr[39:8] == mb_corr[port][39:8] &&
          offer.epoch == mb_epoch[port]) begin
        matched = 1'b1;
        if (offer.optional) n_reset_kept++;
        entry = '{
            source: port,
            sampled: cycle,
            arrival: cycle,
            tag: egress_tag(port, offer.desc),
            ingress: 1'b1,
            corr: offer.corr,
            epoch: offer.epoch,
            time_word: '0,
            near_full: 1'b0
        };
        entry.tag.ingress = 1'b1;
        if (mb_tag[port].domain != offer.desc.domain ||
            mb_tag[port].msg_type != offer.desc.msg_type[1:0]) begin
          fail($sformatf("mailbox %0d tag %08h differs from the frame", port, mb_tag[port]));
        end
        add_entry(entry);
      end else if (offer.optional) begin
        n_reset_lost++;
      end else begin
        count_overrun(port);
      end
    end
    if (!matched) begin
      fail($sformatf("mailbox %0d delivered tag %08h, operand %016h, epoch %0d, never offered",
                     port, mb_tag[port], mb_corr[port], mb_epoch[port]));
    end
    last_take[port] = cycle;
  endfunction

  // ==========================================================================
  // Concurrent checks
  // ==========================================================================
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mb_take))
  else fail("more than one mailbox taken in a cycle");

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (mb_take & ~mb_valid) == '0)
  else fail("take without a valid mailbox");

  // a mailbox entry stays until it is taken
  a_mailbox_holds :
  assert property (@(posedge clk) disable iff (!rst_n) (mb_valid & ~mb_take) != '0 |=>
      ($past(mb_valid & ~mb_take) & ~mb_valid) == '0)
  else fail("mailbox entry withdrawn");

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int serial;

  function automatic frame_desc_t random_desc();
    frame_desc_t desc;
    desc = frame_desc_t'({next_random(), next_random(), next_random()});
    desc.msg_type = 4'(pick(0, 15));
    desc.seq_id = 16'(serial);
    serial++;
    return desc;
  endfunction

  // drives for one core cycle from the next edge
  task automatic egress_pulse(input logic [NUM_PORTS-1:0] ports, input bit old_epoch);
    for (int port = 0; port < NUM_PORTS; port++) begin
      tx_desc[port] <= random_desc();
      tx_tod[port] <= '{sec: 48'({next_random(), next_random()}), nsec: 30'(pick(0, 999_999_999))};
      tx_epoch[port] <= old_epoch ? time_epoch - 2'd1 : time_epoch;
    end
    tx_valid <= ports;
  endtask

  task automatic event_pulse(input logic [EVENT_INPUTS-1:0] inputs, input bit old_epoch);
    for (int input_index = 0; input_index < EVENT_INPUTS; input_index++) begin
      ev_time[input_index] <= '{sec: 2'(pick(0, 3)), nsec: 30'(pick(0, 999_999_999))};
      ev_epoch[input_index] <= old_epoch ? time_epoch - 2'd1 : time_epoch;
    end
    ev_valid <= inputs;
  endtask

  // one ingress frame offered in the receive domain of a port
  task automatic offer(input int port, input bit old_epoch);
    offer_start(port, old_epoch);
    @(posedge rx_clk[port]);
    offer_end(port);
  endtask

  task automatic offer_start(input int port, input bit old_epoch);
    offer_t entry;
    entry.desc = random_desc();
    entry.corr = time_res[79:16] - 64'(pick(0, 3_000_000)) * 64'd65536 / 64'd1000 -
        64'(pick(0, 65535));
    entry.epoch = old_epoch ? time_epoch - 2'd1 : time_epoch;
    entry.offered = $time;
    entry.optional = 1'b0;
    last_activity = cycle;
    offers[port].push_back(entry);
    n_offers++;
    ts_valid[port] <= 1'b1;
    ts_desc[port] <= entry.desc;
    ts_corr[port] <= entry.corr;
    ts_epoch[port] <= entry.epoch;
  endtask

  task automatic offer_end(input int port);
    ts_valid[port] <= 1'b0;
    ts_desc[port] <= random_desc();
    ts_corr[port] <= {next_random(), next_random()};
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      tx_valid <= '0;
      ev_valid <= '0;
      reg_req <= '0;
    end
  endtask

  task automatic access(input bit write, input logic [11:0] addr);
    reg_req <= '{wr: write, rd: !write, addr: addr, wdata: {next_random()}};
  endtask

  // one cycle with a register access and nothing else
  task automatic read_reg(input logic [11:0] addr);
    @(posedge clk);
    tx_valid <= '0;
    ev_valid <= '0;
    access(1'b0, addr);
  endtask

  task automatic wait_quiet();
    idle(QUIET + 2);
  endtask

  // count and drops at a quiet point, then every entry popped
  task automatic drain();
    int guard;
    wait_quiet();
    read_reg(A_STATUS);
    read_reg(A_DROPS);
    guard = 0;
    while (queue_model.size() != 0 && guard < 4 * TSQ_DEPTH + 10) begin
      read_reg(A_TAG);
      read_reg(A_TIME);
      guard++;
    end
    read_reg(A_TAG);
    idle(2);
    if (queue_model.size() != 0) fail($sformatf("%0d entries left after the drain", queue_model.size()));
  endtask

  task automatic core_reset(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    tx_valid <= '0;
    ev_valid <= '0;
    reg_req <= '0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_reset_values();
    phase = "reset values";
    read_reg(A_STATUS);
    read_reg(A_TAG);
    read_reg(A_TIME);
    read_reg(A_DROPS);
    @(posedge clk);
    access(1'b1, A_TAG);
    @(posedge clk);
    access(1'b1, A_DROPS);
    read_reg(A_DROPS);
    idle(2);
  endtask

  // latency from an offer to the mailbox at the queue, with locked clocks
  int mailbox_latency;

  task automatic measure_mailbox_latency();
    @(posedge clk);
    offer_start(0, 1'b0);
    @(posedge clk);
    offer_end(0);
    mailbox_latency = 0;
    while (mb_valid[0] !== 1'b1) begin
      @(posedge clk);
      mailbox_latency++;
    end
    $display("  mailbox latency %0d core cycles", mailbox_latency);
    wait_quiet();
    drain();
  endtask

  // every source in one cycle: mailboxes first, then egress ports, then events
  task automatic test_all_sources();
    phase = "every source at once";
    rx_locked_to_core = 1'b1;
    idle(4);
    measure_mailbox_latency();
    for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
      @(posedge clk);
      for (int port = 0; port < NUM_PORTS; port++) offer_start(port, repeat_index == 1);
      @(posedge clk);
      for (int port = 0; port < NUM_PORTS; port++) offer_end(port);
      repeat (mailbox_latency - 1) @(posedge clk);
      egress_pulse('1, repeat_index == 2);
      event_pulse('1, repeat_index == 2);
      n_same_cycle++;
      wait_quiet();
      strict_order = 1'b1;
      drain();
      strict_order = 1'b0;
    end
    rx_locked_to_core = 1'b0;
    idle(4);
  endtask

  // a full queue refuses and counts every further entry
  task automatic test_full();
    int extra;
    phase = "full queue";
    for (int index = 0; index < TSQ_DEPTH; index++) begin
      @(posedge clk);
      egress_pulse(NUM_PORTS'(1) << (index % NUM_PORTS), 1'b0);
      idle(2);
    end
    wait_quiet();
    read_reg(A_STATUS);
    extra = pick(1, 5);
    for (int index = 0; index < extra; index++) begin
      @(posedge clk);
      if (index % 2 == 0) egress_pulse('1, 1'b0);
      else event_pulse('1, 1'b0);
      idle(WRITE_SLACK);
    end
    for (int index = 0; index < extra; index++) begin
      fork
        offer(index % NUM_PORTS, 1'b0);
      join
      idle(MAILBOX_BUSY);
    end
    idle(QUIET);
    // every entry after the fill was refused
    while (queue_model.size() > TSQ_DEPTH) begin
      void'(queue_model.pop_back());
      model_drops++;
      all_drops++;
      n_full_drops++;
    end
    last_activity = cycle - QUIET - 1;
    read_reg(A_STATUS);
    read_reg(A_DROPS);
    drain();
  endtask

  // reads in every cycle while entries arrive, from empty, partly full and full
  task automatic test_push_and_pop();
    phase = "push and pop in one cycle";
    for (int round = 0; round < 6; round++) begin
      int fill;
      fill = (round < 2) ? 0 : (round < 4 ? pick(1, TSQ_DEPTH - 1) : TSQ_DEPTH);
      for (int index = 0; index < fill; index++) begin
        @(posedge clk);
        egress_pulse(NUM_PORTS'(1) << (index % NUM_PORTS), 1'b0);
        idle(2);
      end
      wait_quiet();
      for (int index = 0; index < 3 * WRITE_SLACK; index++) begin
        @(posedge clk);
        access(1'b0, A_TAG);
        if (index % 3 == round % 3) egress_pulse(NUM_PORTS'(1) << pick(0, NUM_PORTS - 1), 1'b0);
        else if (index % 5 == 0) event_pulse(EVENT_INPUTS'(1) << pick(0, EVENT_INPUTS - 1), 1'b0);
        else begin
          tx_valid <= '0;
          ev_valid <= '0;
        end
      end
      idle(1);
      drain();
    end
  endtask

  // STEP from the epochs of egress, event and ingress entries
  task automatic test_step();
    phase = "step flag";
    @(posedge clk);
    egress_pulse('1, 1'b1);
    event_pulse('1, 1'b0);
    idle(SOURCES + 2);
    egress_pulse('1, 1'b0);
    event_pulse('1, 1'b1);
    idle(SOURCES + 2);
    for (int port = 0; port < NUM_PORTS; port++) offer(port, 1'b1);
    idle(MAILBOX_BUSY);
    // a step between the ingress sample and the intake
    for (int port = 0; port < NUM_PORTS; port++) begin
      offer(port, 1'b0);
      step_nsec = 32'(pick(1, 1000));
      step_request = 1'b1;
      idle(MAILBOX_BUSY);
    end
    drain();
  endtask

  // a reset of either side with an entry in a mailbox
  task automatic test_mailbox_resets();
    int port;
    phase = "receive reset with an entry in a mailbox";
    port = pick(0, NUM_PORTS - 1);
    offer(port, 1'b0);
    offers[port][$].optional = 1'b1;
    rx_rst_n[port] <= 1'b0;
    repeat (5 + pick(0, 3)) @(posedge rx_clk[port]);
    rx_rst_n[port] <= 1'b1;
    @(posedge rx_clk[port]);
    offer(port, 1'b0);
    idle(MAILBOX_BUSY);
    drain();

    phase = "core reset with an entry in a mailbox";
    port = pick(0, NUM_PORTS - 1);
    offer(port, 1'b0);
    offers[port][$].optional = 1'b1;
    core_reset(4);
    // first cycle after the reset: a read, an egress entry and an offer
    @(posedge clk);
    access(1'b0, A_TAG);
    egress_pulse(NUM_PORTS'(1), 1'b0);
    offer(port, 1'b0);
    idle(MAILBOX_BUSY);
    drain();
  endtask

  // two frames closer than the mailbox can cross them
  task automatic test_overrun();
    phase = "mailbox overrun";
    for (int port = 0; port < NUM_PORTS; port++) begin
      offer(port, 1'b0);
      offer(port, 1'b0);
      repeat (pick(0, 3)) @(posedge rx_clk[port]);
      offer(port, 1'b0);
      idle(MAILBOX_BUSY);
    end
    drain();
  endtask

  // random traffic: sources at line rate or slower, reads and resets
  int active_traffic;

  task automatic ingress_traffic(input int port, input int cycles, input int spacing);
    for (int index = 0; index < cycles; index++) begin
      @(posedge rx_clk[port]);
      if (pick(0, spacing) == 0) begin
        offer(port, pick(0, 7) == 0);
        repeat (LINE_SPACING) @(posedge rx_clk[port]);
      end
    end
    active_traffic--;
  endtask

  task automatic test_random(input int cycles);
    int spacing;
    int tx_gap[NUM_PORTS];
    int ev_gap[EVENT_INPUTS];
    phase = "random traffic";
    spacing = 4 * SOURCES;
    active_traffic = NUM_PORTS;
    fork
      for (int port = 0; port < NUM_PORTS; port++) begin
        automatic int each = port;
        fork
          ingress_traffic(each, cycles, spacing);
        join_none
      end
    join_none
    foreach (tx_gap[port]) tx_gap[port] = 0;
    foreach (ev_gap[index]) ev_gap[index] = 0;
    for (int index = 0; index < cycles; index++) begin
      logic [NUM_PORTS-1:0] ports;
      logic [EVENT_INPUTS-1:0] inputs;
      @(posedge clk);
      ports = '0;
      inputs = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (tx_gap[port] > 0) tx_gap[port]--;
        else if (pick(0, spacing) == 0) begin
          ports[port] = 1'b1;
          tx_gap[port] = 2 * SOURCES;
        end
      end
      for (int input_index = 0; input_index < EVENT_INPUTS; input_index++) begin
        if (ev_gap[input_index] > 0) ev_gap[input_index]--;
        else if (pick(0, spacing) == 0) begin
          inputs[input_index] = 1'b1;
          ev_gap[input_index] = 2 * SOURCES;
        end
      end
      egress_pulse(ports, pick(0, 7) == 0);
      event_pulse(inputs, pick(0, 7) == 0);
      case (pick(0, 9))
        0, 1, 2: access(1'b0, A_TAG);
        3: access(1'b0, A_TIME);
        4: access(1'b0, A_STATUS);
        5: access(1'b0, A_DROPS);
        6: access(1'b1, 12'h180 + 12'(4 * pick(0, 3)));
        default: reg_req <= '0;
      endcase
      if (pick(0, 2000) == 0) begin
        step_nsec = 32'(pick(1, 1_000_000));
        step_request = 1'b1;
      end
    end
    idle(MAILBOX_BUSY * 2);
    while (active_traffic != 0) idle(1);
    idle(MAILBOX_BUSY * 2);
    drain();
  endtask

  // ==========================================================================
  // Time drive
  // ==========================================================================
  always @(posedge clk) begin : time_drive
    time_advance();
    tod <= '{sec: time_sec, nsec: time_nsec, frac: time_frac};
    res <= time_res[79:16];
    epoch <= time_epoch;
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    seed_random();
    errors = 0;
    phase = "start";
    cycle = 0;
    serial = 0;
    n_pushes = 0;
    n_drop_pulses = 0;
    n_pops = 0;
    n_offers = 0;
    n_empty_reads = 0;
    n_step_set = 0;
    n_step_clear = 0;
    n_overruns = 0;
    n_same_cycle = 0;
    n_full_drops = 0;
    n_reset_lost = 0;
    n_reset_kept = 0;
    all_drops = 0;
    quiet_count_checks = 0;
    step_request = 1'b0;
    strict_order = 1'b0;
    foreach (pops_by_source[index]) pops_by_source[index] = 0;
    foreach (overruns[port]) overruns[port] = 0;
    foreach (drop_pulses[port]) drop_pulses[port] = 0;
    foreach (last_take[port]) last_take[port] = 0;
    model_reset();
    last_activity = 0;

    time_sec = {next_random(), next_random()};
    time_nsec = 30'(pick(0, 999_999_999));
    time_frac = next_random();
    time_res = {next_random(), 8'(next_random()), time_frac[23:0]};
    time_epoch = epoch_t'(pick(0, 3));

    rst_n = 1'b0;
    rx_rst_n = '0;
    rx_locked_to_core = 1'b0;
    reg_req = '0;
    tx_valid = '0;
    tx_desc = '0;
    tx_tod = '0;
    tx_epoch = '0;
    ts_valid = '0;
    ts_desc = '0;
    ts_corr = '0;
    ts_epoch = '0;
    ev_valid = '0;
    ev_time = '0;
    ev_epoch = '0;
    foreach (rx_ppm[port]) rx_ppm[port] = real'(pick(-100, 100));

    fork
      core_clock_run();
    join_none
    for (int port = 0; port < NUM_PORTS; port++) begin
      automatic int each = port;
      automatic longint start = longint'(pick(0, 2559));
      fork
        rx_clock_run(each, start);
      join_none
    end

    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    rx_rst_n <= '1;
    idle(8);

    test_reset_values();
    test_all_sources();
    test_full();
    test_push_and_pop();
    test_step();
    test_overrun();
    test_mailbox_resets();
    test_random(20000);

    phase = "end";
    read_reg(A_DROPS);
    idle(2);
    resolve_offers();
    if (n_drop_pulses != all_drops) begin
      fail($sformatf("%0d drop pulses, %0d drops in the model", n_drop_pulses, all_drops));
    end
    if (n_pushes != n_pops) fail($sformatf("%0d push pulses, %0d pops", n_pushes, n_pops));
    foreach (drop_pulses[port]) begin
      if (drop_pulses[port] != overruns[port]) begin
        fail($sformatf("mailbox %0d: %0d drop pulses, %0d overruns", port, drop_pulses[port],
                       overruns[port]));
      end
    end
    foreach (offers[port]) begin
      if (offers[port].size() != 0) fail($sformatf("mailbox %0d kept %0d offers", port, offers[port].size()));
    end
    foreach (pops_by_source[index]) begin
      if (pops_by_source[index] == 0) fail($sformatf("no entry popped from source %0d", index));
    end
    if (n_empty_reads == 0) fail("no read on an empty queue");
    if (n_step_set == 0 || n_step_clear == 0) fail("STEP not seen both ways");
    if (n_full_drops == 0) fail("no entry refused by a full queue");
    if (n_overruns == 0) fail("no mailbox overrun");
    if (quiet_count_checks == 0) fail("no COUNT checked at a quiet point");
    $display("tb_agr_tsq: entries in a mailbox at a reset: %0d delivered, %0d lost", n_reset_kept,
             n_reset_lost);
    $display("tb_agr_tsq: NUM_PORTS %0d, TSQ_DEPTH %0d: %0d pops, %0d offers, %0d full drops, %0d overruns, %0d empty reads, STEP %0d set %0d clear",
             NUM_PORTS, TSQ_DEPTH, n_pops, n_offers, n_full_drops, n_overruns, n_empty_reads,
             n_step_set, n_step_clear);
    if (errors != 0) $fatal(1, "tb_agr_tsq: %0d errors", errors);
    $display("TEST PASSED tb_agr_tsq");
    $finish;
  end

endmodule
