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

  localparam logic [11:0] A_STATUS = 12'h180;
  localparam logic [11:0] A_TAG = 12'h184;
  localparam logic [11:0] A_TIME = 12'h188;
  localparam logic [11:0] A_DROPS = 12'h18C;

  // 2.56 ns per core cycle in 2^-32 ns
  localparam logic [63:0] INCREMENT = 64'h2_8F5C_28F6;
  localparam logic [127:0] NS_PER_S = 128'd1_000_000_000;

  // Cycles for every entry in flight to reach the queue, for a mailbox to be
  // free again, and between two frames of one port at line rate. After a
  // core reset a mailbox may lose an entry without counting it for
  // CORE_RESET_WINDOW cycles, and after a receive reset the receive side
  // takes no entry for RX_RESET_BLIND cycles.
  localparam int QUIET = 2 * SOURCES + 12;
  localparam int MAILBOX_BUSY = 40;
  localparam int LINE_SPACING = 11;
  localparam int CORE_RESET_WINDOW = 20;
  localparam int RX_RESET_BLIND = 4;

  // With locked clocks a mailbox is free again 4 core and 3 receive cycles
  // after its capture edge.
  localparam int MAILBOX_FREE = 7;

  `include "agr_tb_random.svh"

  // ==========================================================================
  // Design under test
  // ==========================================================================
  logic                           clk;
  logic                           rst_n;
  logic        [   NUM_PORTS-1:0] rx_clk;
  logic        [   NUM_PORTS-1:0] rx_free;
  logic                           rx_locked_to_core;
  logic        [   NUM_PORTS-1:0] rx_rst_n;

  reg_req_t                       reg_req;
  logic        [            31:0] rdata;
  logic                           err;
  logic                           push;
  logic                           drop;
  tod_t                           tod;
  corr_t                          res;
  epoch_t                         epoch;

  logic        [   NUM_PORTS-1:0] tx_valid;
  frame_desc_t [   NUM_PORTS-1:0] tx_desc;
  tod_ns_t     [   NUM_PORTS-1:0] tx_tod;
  epoch_t      [   NUM_PORTS-1:0] tx_epoch;

  logic        [   NUM_PORTS-1:0] ts_valid;
  frame_desc_t [   NUM_PORTS-1:0] ts_desc;
  corr_t       [   NUM_PORTS-1:0] ts_corr;
  epoch_t      [   NUM_PORTS-1:0] ts_epoch;

  logic        [   NUM_PORTS-1:0] mb_valid;
  tsq_tag_t    [   NUM_PORTS-1:0] mb_tag_n;
  corr_t       [   NUM_PORTS-1:0] mb_corr_n;
  epoch_t      [   NUM_PORTS-1:0] mb_epoch_n;
  tsq_tag_t    [   NUM_PORTS-1:0] mb_tag;
  corr_t       [   NUM_PORTS-1:0] mb_corr;
  epoch_t      [   NUM_PORTS-1:0] mb_epoch;
  logic        [   NUM_PORTS-1:0] mb_take;
  logic        [   NUM_PORTS-1:0] mb_drop;

  logic        [EVENT_INPUTS-1:0] ev_valid;
  tsq_time_t   [EVENT_INPUTS-1:0] ev_time;
  epoch_t      [EVENT_INPUTS-1:0] ev_epoch;

  // the mailboxes pass their entries inverted
  assign mb_tag   = ~mb_tag_n;
  assign mb_corr  = ~mb_corr_n;
  assign mb_epoch = ~mb_epoch_n;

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
      .i_rx_tag_n   (mb_tag_n),
      .i_rx_corr_n  (mb_corr_n),
      .i_rx_epoch_n (mb_epoch_n),
      .o_rx_take    (mb_take),
      .i_rx_drop    (mb_drop),
      .i_event_valid(ev_valid),
      .i_event_time (ev_time),
      .i_event_epoch(ev_epoch)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_mailbox
    logic rx_core_rst_n;

    // the core reset level as the port's settings crossing passes it on
    agr_sync #(
        .WIDTH      (1),
        .STAGES     (2),
        .RESET_VALUE(1'b0)
    ) u_core_rst_sync (
        .i_clk  (rx_clk[p]),
        .i_rst_n(rx_rst_n[p]),
        .i_d    (rst_n),
        .o_q    (rx_core_rst_n)
    );

    agr_tsq_mailbox u_mailbox (
        .i_rx_clk       (rx_clk[p]),
        .i_rx_rst_n     (rx_rst_n[p]),
        .i_rx_core_rst_n(rx_core_rst_n),
        .i_ts_valid     (ts_valid[p]),
        .i_ts_desc      (ts_desc[p]),
        .i_ts_corr      (ts_corr[p]),
        .i_ts_epoch     (ts_epoch[p]),
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .o_valid        (mb_valid[p]),
        .o_tag_n        (mb_tag_n[p]),
        .o_corr_n       (mb_corr_n[p]),
        .o_epoch_n      (mb_epoch_n[p]),
        .i_take         (mb_take[p]),
        .o_drop         (mb_drop[p])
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
  logic   [47:0] time_sec;
  logic   [29:0] time_nsec;
  logic   [31:0] time_frac;
  logic   [79:0] time_res;
  epoch_t        time_epoch;
  longint        cycle;
  bit            step_request;
  logic   [31:0] step_nsec;

  task automatic time_advance();
    logic [32:0] frac_sum;
    logic [30:0] nsec_sum;
    frac_sum  = {1'b0, time_frac} + {1'b0, INCREMENT[31:0]};
    time_frac = frac_sum[31:0];
    nsec_sum  = {1'b0, time_nsec} + 31'(INCREMENT[33:32]) + 31'(frac_sum[32]);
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
    longint    granted;
    tsq_tag_t  tag;
    bit        ingress;
    corr_t     corr;
    epoch_t    epoch;
    tsq_time_t time_word;
  } entry_t;

  // Cycles from the grant to the write, 3 in the specification, with the
  // intake two cycles before the write. +write_delay changes both for a
  // diagnostic run only.
  int write_delay;

  typedef enum int {
    OFFER_NORMAL,
    OFFER_OPTIONAL,
    OFFER_REFUSED
  } offer_kind_e;

  typedef struct {
    frame_desc_t desc;
    corr_t       corr;
    epoch_t      epoch;
    offer_kind_e kind;
    int          rx_cycle;
  } offer_t;

  entry_t                    queue_model          [        $];
  entry_t                    pipeline             [        $];
  entry_t                    holding              [  SOURCES];
  bit                        holding_full         [  SOURCES];
  logic      [         31:0] model_drops;
  int                        drops_last_cycle;
  tsq_time_t                 model_time;
  longint                    drop_cycles          [        $];
  logic      [NUM_PORTS-1:0] take_last;

  offer_t                    offers               [NUM_PORTS] [$];
  offer_t                    sent                 [NUM_PORTS] [$];
  offer_t                    delivered            [NUM_PORTS] [$];
  int                        overruns             [NUM_PORTS];
  int                        drop_pulses          [NUM_PORTS];
  longint                    core_window_end;

  // coverage of the cases the test must reach
  longint                    n_pushes;
  longint                    n_pops;
  longint                    n_offers;
  int                        n_empty_reads;
  int                        n_step_set;
  int                        n_step_clear;
  int                        n_overruns;
  int                        n_full_drops;
  int                        n_holding_drops;
  int                        n_read_at_write;
  int                        n_full_read_at_write;
  int                        n_reset_lost;
  int                        n_reset_kept;
  int                        n_refused_offers;
  int                        n_borrow;
  int                        n_carry;
  int                        n_held_behind;
  int                        pops_by_source       [  SOURCES];

  function automatic tsq_tag_t frame_tag(input int port, input bit ingress,
                                         input logic [1:0] msg_type, input logic [7:0] domain,
                                         input logic [15:0] seq_id);
    tsq_tag_t tag;
    tag = '0;
    tag.port = 3'(port);
    tag.ingress = ingress;
    tag.msg_type = msg_type;
    tag.domain = domain;
    tag.seq_id = seq_id;
    return tag;
  endfunction

  // time word fold: nanoseconds from 2^-8 ns less a signed residence
  function automatic tsq_time_t fold_time(input logic [1:0] sec, input logic [29:0] nsec,
                                          input logic [7:0] fine, input logic signed [31:0] d);
    longint       fine_time;
    longint       whole;
    logic   [1:0] seconds;
    fine_time = longint'(nsec) * 256 + longint'(fine) - longint'(d);
    whole = (fine_time + 128) >>> 8;
    seconds = sec;
    if (whole < 0) begin
      whole += 1_000_000_000;
      seconds -= 2'd1;
      n_borrow++;
    end else if (whole >= 1_000_000_000) begin
      whole -= 1_000_000_000;
      seconds += 2'd1;
      n_carry++;
    end
    return '{sec: seconds, nsec: 30'(whole)};
  endfunction

  // intake: STEP and the ingress time from this cycle's time and epoch
  function automatic entry_t intake(input entry_t entry);
    logic signed [31:0] residence;
    entry.tag.step = entry.epoch != epoch;
    if (entry.ingress) begin
      residence = signed'(res[39:8] - entry.corr[39:8]);
      entry.time_word = fold_time(tod.sec[1:0], tod.nsec, tod.frac[31:24], residence);
    end
    return entry;
  endfunction

  function automatic void model_reset();
    queue_model.delete();
    pipeline.delete();
    foreach (holding_full[source]) holding_full[source] = 1'b0;
    model_drops = '0;
    drops_last_cycle = 0;
    model_time = '0;
    drop_cycles.delete();
    take_last = '0;
  endfunction

  function automatic void count_overrun(input int port);
    overruns[port]++;
    n_overruns++;
  endfunction

  // the mailbox hands over its oldest offer, having dropped those it had no
  // room for
  function automatic entry_t mailbox_entry(input int port);
    entry_t entry;
    bit matched;
    entry = '{
        source: port,
        granted: cycle,
        tag:
        frame_tag
        (
            port, 1'b1, mb_tag[port].msg_type, mb_tag[port].domain, mb_tag[port].seq_id
        ),
        ingress: 1'b1,
        corr: mb_corr[port],
        epoch: mb_epoch[port],
        time_word: '0
    };
    matched = 1'b0;
    while (offers[port].size() != 0 && !matched) begin
      offer_t offer;
      offer = offers[port].pop_front();
      if (offer.desc.seq_id == mb_tag[port].seq_id && offer.corr[39:8] == mb_corr[port][39:8] &&
          offer.epoch == mb_epoch[port] && offer.desc.domain == mb_tag[port].domain &&
          offer.desc.msg_type[1:0] == mb_tag[port].msg_type) begin
        matched = 1'b1;
        delivered[port].push_back(offer);
        if (offers[port].size() != 0 && offers[port][0].kind != OFFER_REFUSED) n_held_behind++;
        if (offer.kind == OFFER_REFUSED) begin
          fail($sformatf(
               "mailbox %0d took an entry offered in receive cycle %0d after its reset",
               port,
               offer.rx_cycle
               ));
        end
        if (offer.kind == OFFER_OPTIONAL) n_reset_kept++;
      end else if (offer.kind == OFFER_NORMAL) begin
        count_overrun(port);
      end else begin
        n_reset_lost++;
      end
    end
    if (!matched) begin
      fail($sformatf(
           "mailbox %0d delivered tag %08h, operand %016h, epoch %0d, never offered",
           port,
           mb_tag[port],
           mb_corr[port],
           mb_epoch[port]
           ));
    end
    return entry;
  endfunction

  // at the end every offer not delivered was dropped by its mailbox
  function automatic void resolve_offers();
    for (int port = 0; port < NUM_PORTS; port++) begin
      while (offers[port].size() != 0) begin
        offer_t offer;
        offer = offers[port].pop_front();
        if (offer.kind == OFFER_NORMAL) count_overrun(port);
        else n_reset_lost++;
      end
    end
  endfunction

  // ==========================================================================
  // Model step at every core edge, from the values of the ending cycle
  // ==========================================================================
  bit core_reset_edge;

  always @(posedge clk) begin : model_step
    logic   [         11:0] offset;
    int                     start_count;
    int                     drops_now;
    bit                     write_now;
    logic   [NUM_PORTS-1:0] take_expected;
    entry_t                 entry;
    cycle++;

    if (!rst_n) begin
      model_reset();
    end else begin
      start_count = queue_model.size();
      drops_now = 0;
      write_now = 1'b0;

      // register answers from the queue at the start of the cycle
      offset = {reg_req.addr[11:2], 2'b00};
      if (reg_req.rd) begin
        case (offset)
          A_STATUS: begin
            if (rdata !== 32'(start_count)) begin
              fail($sformatf("TSQ_STATUS %08h, model COUNT %0d", rdata, start_count));
            end
            if (err !== 1'b0) fail("error on a TSQ_STATUS read");
          end
          A_TAG: begin
            if (start_count == 0) begin
              n_empty_reads++;
              if (err !== 1'b1 || rdata !== '0) begin
                fail($sformatf("TSQ_TAG read on an empty queue gave %08h, error %b", rdata, err));
              end
            end else begin
              entry = queue_model.pop_front();
              if (err !== 1'b0 || rdata !== 32'(entry.tag)) begin
                fail($sformatf(
                     "TSQ_TAG %08h error %b, model %08h from source %0d",
                     rdata,
                     err,
                     32'(entry.tag),
                     entry.source
                     ));
              end
              model_time = entry.time_word;
              pops_by_source[entry.source]++;
              if (entry.tag.step) n_step_set++;
              else n_step_clear++;
              n_pops++;
            end
            if (pipeline.size() != 0 && pipeline[0].granted == cycle - write_delay) begin
              n_read_at_write++;
              if (start_count == TSQ_DEPTH) n_full_read_at_write++;
            end
          end
          A_TIME: begin
            if (err !== 1'b0 || rdata !== 32'(model_time)) begin
              fail($sformatf("TSQ_TIME %08h error %b, model %08h", rdata, err, 32'(model_time)));
            end
          end
          A_DROPS: begin
            if (err !== 1'b0) fail("error on a TSQ_DROPS read");
            if (rdata !== model_drops && rdata !== model_drops - 32'(drops_last_cycle)) begin
              fail($sformatf("TSQ_DROPS %0d, model %0d", rdata, model_drops));
            end
          end
          default: ;
        endcase
      end
      if (reg_req.wr && err !== 1'b0) fail("error on a write to a read-only queue register");

      // write, or refusal by a queue full at the start of the write cycle
      if (pipeline.size() != 0 && pipeline[0].granted == cycle - write_delay) begin
        entry = pipeline.pop_front();
        if (start_count == TSQ_DEPTH) begin
          drops_now++;
          n_full_drops++;
        end else begin
          queue_model.push_back(entry);
          write_now = 1'b1;
          n_pushes++;
        end
      end


      // grant: mailboxes in port order, then holding registers in order
      take_expected = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (mb_valid[port] === 1'b1) begin
          take_expected[port] = 1'b1;
          break;
        end
      end
      if (mb_take !== take_expected) begin
        fail($sformatf("take %b with mailboxes %b, model %b", mb_take, mb_valid, take_expected));
      end
      if (take_expected != '0) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (take_expected[port]) pipeline.push_back(mailbox_entry(port));
        end
      end else begin
        for (int source = NUM_PORTS; source < SOURCES; source++) begin
          if (holding_full[source]) begin
            entry = holding[source];
            entry.granted = cycle;
            pipeline.push_back(entry);
            holding_full[source] = 1'b0;
            break;
          end
        end
      end

      // intake one cycle after the grant, after this cycle's grant
      foreach (pipeline[index]) begin
        if (pipeline[index].granted == cycle - (write_delay - 2))
          pipeline[index] = intake(pipeline[index]);
      end

      // pulses of this cycle load the holding registers from the next
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (tx_valid[port]) begin
          entry = '{
              source: NUM_PORTS + port,
              granted: 0,
              tag:
              frame_tag
              (
                port, 1'b0, tx_desc[port].msg_type[1:0], tx_desc[port].domain, tx_desc[port].seq_id
              ),
              ingress: 1'b0,
              corr: '0,
              epoch: tx_epoch[port],
              time_word: fold_time(tx_tod[port].sec[1:0], tx_tod[port].nsec, 8'd0, 32'sd0)
          };
          if (holding_full[entry.source]) begin
            drops_now++;
            n_holding_drops++;
          end else begin
            holding[entry.source] = entry;
          end
          holding_full[entry.source] = 1'b1;
        end
      end
      for (int input_index = 0; input_index < EVENT_INPUTS; input_index++) begin
        if (ev_valid[input_index]) begin
          entry = '{
              source: 2 * NUM_PORTS + input_index,
              granted: 0,
              tag: '0,
              ingress: 1'b0,
              corr: '0,
              epoch: ev_epoch[input_index],
              time_word:
              fold_time
              (
                ev_time[input_index].sec, ev_time[input_index].nsec, 8'd0, 32'sd0
              )
          };
          entry.tag.kind = 1'b1;
          entry.tag.port = 3'(input_index);
          if (holding_full[entry.source]) begin
            drops_now++;
            n_holding_drops++;
          end else begin
            holding[entry.source] = entry;
          end
          holding_full[entry.source] = 1'b1;
        end
      end

      // mailbox drops, counted when the queue sees them
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (mb_drop[port] === 1'b1) begin
          drops_now++;
          drop_pulses[port]++;
        end
        if (take_last[port] && mb_valid[port] === 1'b1) begin
          fail($sformatf("mailbox %0d still valid in the cycle after its take", port));
        end
      end
      take_last = mb_take;

      // TSQ_PUSH in the write cycle, TSQ_DROP in the drop cycle or the next
      if (push !== write_now) fail($sformatf("push %b, model %b", push, write_now));
      if (drops_now != 0) drop_cycles.push_back(cycle);
      if (drop === 1'b1) begin
        if (drop_cycles.size() != 0 && drop_cycles[0] >= cycle - 1) void'(drop_cycles.pop_front());
        else fail("drop pulse without a drop");
      end
      while (drop_cycles.size() != 0 && drop_cycles[0] < cycle - 1) begin
        fail("drop without a drop pulse");
        void'(drop_cycles.pop_front());
      end
      model_drops += 32'(drops_now);
      drops_last_cycle = drops_now;
    end

    if (core_reset_edge) begin
      if (push !== 1'b0 || drop !== 1'b0) fail("push or drop pulse after a reset edge");
      if (mb_take !== '0) fail("take after a reset edge");
    end
    core_reset_edge = !rst_n;
  end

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
  assert property (@(posedge clk) disable iff (!rst_n) (mb_valid & ~mb_take) != '0 |=> ($past(
      mb_valid & ~mb_take
  ) & ~mb_valid) == '0)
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

  // Drives for one core cycle from the next edge. As the path does, a port
  // keeps its time word and epoch through the cycle after its valid, while
  // its descriptor may already change.
  task automatic egress_pulse(input logic [NUM_PORTS-1:0] ports, input bit old_epoch);
    for (int port = 0; port < NUM_PORTS; port++) begin
      tx_desc[port] <= random_desc();
      if (!tx_valid[port]) begin
        tx_tod[port] <= '{
            sec: 48'({next_random(), next_random()}),
            nsec: 30'(pick(0, 999_999_999))
        };
        tx_epoch[port] <= old_epoch ? time_epoch - 2'd1 : time_epoch;
      end
    end
    tx_valid <= ports;
  endtask

  // As agr_event does, an input keeps its time word and epoch through the
  // cycle after its valid.
  task automatic event_pulse(input logic [EVENT_INPUTS-1:0] inputs, input bit old_epoch);
    for (int input_index = 0; input_index < EVENT_INPUTS; input_index++) begin
      if (!ev_valid[input_index]) begin
        ev_time[input_index]  <= '{sec: 2'(pick(0, 3)), nsec: 30'(pick(0, 999_999_999))};
        ev_epoch[input_index] <= old_epoch ? time_epoch - 2'd1 : time_epoch;
      end
    end
    ev_valid <= inputs;
  endtask

  // ==========================================================================
  // Receive-side stimulus
  // ==========================================================================
  // Each port plays its own list of receive cycles, so that no edge control
  // depends on a variable index. A cycle may hold an offer, a reset or both.
  typedef struct {
    bit          offer;
    bit          reset;
    bit          old_epoch;
    offer_kind_e kind;
    bit          residence_set;
    longint      residence;
  } rx_item_t;

  rx_item_t rx_items     [NUM_PORTS] [$];
  int       rx_high_edges[NUM_PORTS];

  function automatic rx_item_t rx_cycle(input bit offer, input bit reset);
    return
    '{
        offer: offer,
        reset: reset,
        old_epoch: 1'b0,
        kind: OFFER_NORMAL,
        residence_set: 1'b0,
        residence: 0
    }
    ;
  endfunction

  function automatic void rx_offer(input int port, input bit old_epoch);
    rx_item_t item;
    item = rx_cycle(1'b1, 1'b0);
    item.old_epoch = old_epoch;
    rx_items[port].push_back(item);
  endfunction

  function automatic void rx_idle(input int port, input int cycles);
    repeat (cycles) rx_items[port].push_back(rx_cycle(1'b0, 1'b0));
  endfunction

  function automatic void rx_reset(input int port, input int cycles);
    repeat (cycles) rx_items[port].push_back(rx_cycle(1'b0, 1'b1));
  endfunction

  function automatic bit rx_busy();
    foreach (rx_items[port]) if (rx_items[port].size() != 0) return 1'b1;
    return ts_valid != '0;
  endfunction

  task automatic rx_wait();
    while (rx_busy()) idle(1);
    idle(1);
  endtask

  // An offer is classified when it is driven. Offers in a receive reset or
  // in the blind cycles after it are refused, and offers around a core
  // reset may be lost without a count.
  function automatic offer_t rx_entry(input int port, input rx_item_t item);
    offer_t entry;
    entry.desc = random_desc();
    if (item.residence_set) begin
      entry.corr = time_res[79:16] - 64'(item.residence);
    end else begin
      entry.corr = time_res[79:16] - 64'(pick(0, 3_000_000)) * 64'd65536 / 64'd1000 -
          64'(pick(0, 65535));
      if (pick(0, 7) == 0) entry.corr = time_res[79:16] + 64'(pick(0, 65535));
    end
    entry.epoch = item.old_epoch ? time_epoch - 2'd1 : time_epoch;
    entry.kind = item.kind;
    entry.rx_cycle = item.reset ? 0 : rx_high_edges[port];
    if (item.reset || rx_high_edges[port] <= RX_RESET_BLIND) begin
      entry.kind = OFFER_REFUSED;
      n_refused_offers++;
    end else if (entry.kind == OFFER_NORMAL && (!rst_n || cycle < core_window_end)) begin
      entry.kind = OFFER_OPTIONAL;
    end
    n_offers++;
    return entry;
  endfunction

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rx_drive
    always @(posedge rx_clk[p]) begin
      rx_item_t item;
      offer_t   entry;
      if (rx_rst_n[p]) begin
        if (rx_high_edges[p] < 1000) rx_high_edges[p]++;
      end else begin
        rx_high_edges[p] = 0;
      end
      item = rx_cycle(1'b0, 1'b0);
      if (rx_items[p].size() != 0) item = rx_items[p].pop_front();
      rx_rst_n[p] <= !item.reset;
      if (item.offer) begin
        entry = rx_entry(p, item);
        offers[p].push_back(entry);
        sent[p].push_back(entry);
        ts_valid[p] <= 1'b1;
        ts_desc[p]  <= entry.desc;
        ts_corr[p]  <= entry.corr;
        ts_epoch[p] <= entry.epoch;
      end else begin
        ts_valid[p] <= 1'b0;
        ts_desc[p]  <= random_desc();
        ts_corr[p]  <= {next_random(), next_random()};
      end
    end
  end

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      tx_valid <= '0;
      ev_valid <= '0;
      reg_req  <= '0;
    end
  endtask

  task automatic access (input bit write, input logic [11:0] addr);
    reg_req <= '{
        wr: write,
        rd: !write,
        addr: addr,
        wdata: {next_random()},
        wdata_held: reg_req.wdata
    };
  endtask

  // one cycle with a register access and nothing else
  task automatic read_reg(input logic [11:0] addr);
    @(posedge clk);
    tx_valid <= '0;
    ev_valid <= '0;
    access (1'b0, addr);
  endtask

  function automatic bit model_busy();
    if (queue_model.size() != 0 || pipeline.size() != 0) return 1'b1;
    foreach (holding_full[source]) if (holding_full[source]) return 1'b1;
    return 1'b0;
  endfunction

  // every entry popped, then a read of the empty queue
  task automatic drain();
    int guard;
    idle(QUIET);
    read_reg(A_STATUS);
    read_reg(A_DROPS);
    guard = 0;
    while (model_busy() && guard < 4 * TSQ_DEPTH + 4 * SOURCES) begin
      read_reg(A_TAG);
      read_reg(A_TIME);
      guard++;
    end
    read_reg(A_TAG);
    read_reg(A_TIME);
    read_reg(A_STATUS);
    idle(2);
    if (model_busy()) fail("entries left after the drain");
  endtask

  task automatic core_reset(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    tx_valid <= '0;
    ev_valid <= '0;
    reg_req <= '0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    core_window_end = cycle + CORE_RESET_WINDOW;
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
    access (1'b1, A_TAG);
    @(posedge clk);
    access (1'b1, A_DROPS);
    read_reg(A_DROPS);
    read_reg(A_STATUS);
    idle(2);
  endtask

  // latency from an offer to the mailbox at the queue, with locked clocks
  int mailbox_latency;

  task automatic measure_mailbox_latency();
    rx_offer(0, 1'b0);
    do @(posedge clk); while (ts_valid[0] !== 1'b1);
    mailbox_latency = 0;
    while (mb_valid[0] !== 1'b1) begin
      @(posedge clk);
      mailbox_latency++;
    end
    drain();
  endtask

  // every mailbox, every egress port and both event inputs in one cycle
  task automatic test_all_sources();
    phase = "every source at once";
    rx_locked_to_core = 1'b1;
    idle(8);
    measure_mailbox_latency();
    for (int round = 0; round < 3; round++) begin
      @(posedge clk);
      for (int port = 0; port < NUM_PORTS; port++) rx_offer(port, round == 1);
      do @(posedge clk); while (ts_valid[0] !== 1'b1);
      repeat (mailbox_latency - 1) @(posedge clk);
      egress_pulse('1, round == 2);
      event_pulse('1, round == 2);
      @(posedge clk);
      if (mb_valid !== '1) fail("mailboxes not all shown in one cycle");
      drain();
    end
    rx_locked_to_core = 1'b0;
    idle(8);
  endtask

  // A mailbox must hand over, in order, every offer that it was bound to
  // take since the watch began, may hand over an optional one, and must
  // hand over nothing else.
  function automatic void watch_start(input int port);
    sent[port].delete();
    delivered[port].delete();
  endfunction

  function automatic void watch_check(input int port);
    int next;
    next = 0;
    foreach (sent[port][index]) begin
      offer_t offer;
      offer = sent[port][index];
      if (next < delivered[port].size() && delivered[port][next].desc.seq_id == offer.desc.seq_id)
        next++;
      else if (offer.kind == OFFER_NORMAL)
        fail($sformatf("mailbox %0d lost the entry with SEQ_ID %0d", port, offer.desc.seq_id));
    end
    if (next != delivered[port].size()) begin
      fail($sformatf(
           "mailbox %0d handed over %0d entries, %0d of them in order",
           port,
           delivered[port].size(),
           next
           ));
    end
  endfunction

  // the last mailbox waits behind every other while its receive side takes
  // the next entry
  task automatic test_waiting_entry();
    int last;
    int held;
    last = NUM_PORTS - 1;
    rx_locked_to_core = 1'b1;
    idle(8);

    phase = "next entry behind a waiting mailbox";
    held  = n_held_behind;
    for (int gap = MAILBOX_FREE; gap <= MAILBOX_FREE + 2; gap++) begin
      watch_start(last);
      for (int port = 0; port < NUM_PORTS; port++) rx_offer(port, 1'b0);
      rx_idle(last, gap - 1);
      rx_offer(last, 1'b0);
      rx_wait();
      idle(MAILBOX_BUSY);
      drain();
      watch_check(last);
    end
    $display("tb_agr_tsq: %0d next entries held behind a waiting mailbox", n_held_behind - held);
    if (NUM_PORTS == 8 && n_held_behind == held)
      fail("no next entry held while the last mailbox waited");

    // The reset comes once the core side shows the entry, so the entry is
    // queued. Offers in the reset and the blind cycles are refused.
    phase = "receive reset behind a waiting mailbox";
    for (int length = 2; length <= 4; length++) begin
      watch_start(last);
      for (int port = 0; port < NUM_PORTS; port++) rx_offer(port, 1'b0);
      for (int wait_cycles = 0; mb_valid[last] !== 1'b1; wait_cycles++) begin
        if (wait_cycles == MAILBOX_BUSY) begin
          fail($sformatf("mailbox %0d never showed its entry", last));
          break;
        end
        @(posedge clk);
      end
      rx_items[last].push_back(rx_cycle(1'b1, 1'b1));
      rx_reset(last, length - 1);
      rx_idle(last, 1);
      rx_offer(last, 1'b0);
      rx_idle(last, RX_RESET_BLIND - 2);
      rx_offer(last, 1'b0);
      rx_offer(last, 1'b0);
      rx_wait();
      idle(MAILBOX_BUSY);
      drain();
      watch_check(last);
    end

    // The next entry is captured but may or may not reach the core side
    // before the reset does.
    phase = "receive reset with the next entry held";
    for (int gap = MAILBOX_FREE; gap <= MAILBOX_FREE + 2; gap++) begin
      rx_item_t item;
      watch_start(last);
      for (int port = 0; port < NUM_PORTS; port++) rx_offer(port, 1'b0);
      rx_idle(last, gap - 1);
      item = rx_cycle(1'b1, 1'b0);
      item.kind = OFFER_OPTIONAL;
      rx_items[last].push_back(item);
      rx_reset(last, 2);
      rx_idle(last, RX_RESET_BLIND + 1);
      rx_offer(last, 1'b0);
      rx_wait();
      idle(MAILBOX_BUSY);
      drain();
      watch_check(last);
    end

    rx_locked_to_core = 1'b0;
    idle(8);
  endtask

  // a full queue refuses every further entry, also with a read in the
  // write cycle
  task automatic test_full();
    phase = "full queue";
    for (int round = 0; round < 2; round++) begin
      for (int index = 0; index < TSQ_DEPTH; index++) begin
        @(posedge clk);
        egress_pulse(NUM_PORTS'(1) << (index % NUM_PORTS), 1'b0);
        idle(1);
      end
      idle(QUIET);
      read_reg(A_STATUS);
      for (int index = 0; index < pick(1, 4); index++) begin
        @(posedge clk);
        if (index % 2 == 0) egress_pulse('1, 1'b0);
        else event_pulse('1, 1'b0);
        idle(SOURCES);
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        rx_offer(port, 1'b0);
        idle(MAILBOX_BUSY);
      end
      read_reg(A_DROPS);
      // reads in every cycle while entries arrive
      if (round == 1) begin
        for (int index = 0; index < 12; index++) begin
          @(posedge clk);
          access (1'b0, A_TAG);
          if (index % 2 == 0) egress_pulse(NUM_PORTS'(1) << pick(0, NUM_PORTS - 1), 1'b0);
          else tx_valid <= '0;
        end
      end
      drain();
    end
  endtask

  // reads in every cycle while entries arrive, from empty and partly full
  task automatic test_push_and_pop();
    phase = "push and pop in one cycle";
    for (int round = 0; round < 6; round++) begin
      int fill;
      fill = (round < 3) ? 0 : pick(1, TSQ_DEPTH - 1);
      for (int index = 0; index < fill; index++) begin
        @(posedge clk);
        egress_pulse(NUM_PORTS'(1) << (index % NUM_PORTS), 1'b0);
        idle(1);
      end
      idle(QUIET);
      for (int index = 0; index < 24; index++) begin
        @(posedge clk);
        access (1'b0, A_TAG);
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

  // a second pulse at a waiting holding register, and one in its grant cycle
  task automatic test_holding();
    phase = "holding registers";
    for (int gap = 1; gap <= NUM_PORTS + 3; gap++) begin
      rx_offer(0, 1'b0);
      @(posedge clk);
      egress_pulse('1, 1'b0);
      event_pulse('1, 1'b0);
      repeat (gap) @(posedge clk);
      egress_pulse('1, 1'b0);
      event_pulse('1, 1'b0);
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
    for (int port = 0; port < NUM_PORTS; port++) rx_offer(port, 1'b1);
    idle(MAILBOX_BUSY);
    // a step between the ingress sample and the intake
    for (int port = 0; port < NUM_PORTS; port++) begin
      rx_offer(port, 1'b0);
      rx_wait();
      step_nsec = 32'(pick(1, 1000));
      step_request = 1'b1;
      idle(MAILBOX_BUSY);
    end
    drain();
  endtask

  // ingress times that borrow from or carry into the seconds
  task automatic test_second_boundary();
    phase = "ingress time at a second boundary";
    for (int round = 0; round < 4; round++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        rx_item_t item;
        idle(QUIET);
        item = rx_cycle(1'b1, 1'b0);
        item.residence_set = 1'b1;
        if (round % 2 == 0) begin
          // arrival before the second, intake after it
          time_nsec = 30'd999_999_990 - 30'(pick(0, 8));
          item.residence = longint'(pick(20, 2000)) * 65536;
        end else begin
          // Arrival in the future by up to 100 ns, intake just before the
          // second. The first such round is at least 61 ns ahead, so it
          // carries whatever the intake wait.
          time_nsec = 30'd999_999_950 - 30'(pick(0, 10));
          item.residence = -longint'(pick((round == 1) ? 61 : 40, 100)) * 65536 -
              longint'(pick(0, 65535));
        end
        rx_items[port].push_back(item);
        rx_wait();
      end
    end
    drain();
  endtask

  // a reset of either side with an entry in a mailbox
  task automatic test_mailbox_resets();
    int port;
    phase = "receive reset with an entry in a mailbox";
    port  = pick(0, NUM_PORTS - 1);
    begin
      rx_item_t item;
      item = rx_cycle(1'b1, 1'b0);
      item.kind = OFFER_OPTIONAL;
      rx_items[port].push_back(item);
      rx_reset(port, 2);
      rx_items[port].push_back(rx_cycle(1'b1, 1'b1));
      rx_reset(port, 2 + pick(0, 3));
      // the release cycle and blind cycles 1 to 4, then cycle 5
      rx_idle(port, 1);
      rx_offer(port, 1'b0);
      rx_idle(port, RX_RESET_BLIND - 2);
      rx_offer(port, 1'b0);
      rx_offer(port, 1'b0);
    end
    rx_wait();
    idle(MAILBOX_BUSY);
    drain();

    phase = "core reset with an entry in a mailbox";
    port  = pick(0, NUM_PORTS - 1);
    @(posedge clk);
    egress_pulse('1, 1'b0);
    event_pulse('1, 1'b0);
    begin
      rx_item_t item;
      item = rx_cycle(1'b1, 1'b0);
      item.kind = OFFER_OPTIONAL;
      rx_items[port].push_back(item);
    end
    while (ts_valid[port] !== 1'b1) @(posedge clk);
    core_reset(5);
    // first cycle after the reset: a read, egress and event entries and an offer
    @(posedge clk);
    access (1'b0, A_TAG);
    egress_pulse('1, 1'b0);
    event_pulse(EVENT_INPUTS'(1), 1'b0);
    rx_offer(port, 1'b0);
    idle(CORE_RESET_WINDOW + MAILBOX_BUSY);
    rx_offer(port, 1'b0);
    idle(MAILBOX_BUSY);
    drain();

    phase = "core reset in traffic";
    for (int index = 0; index < 8; index++) begin
      @(posedge clk);
      egress_pulse(NUM_PORTS'(pick(0, (1 << NUM_PORTS) - 1)), 1'b0);
      access (1'b0, A_TAG);
      @(posedge clk);
      tx_valid <= '0;
    end
    core_reset(5);
    @(posedge clk);
    access (1'b0, A_STATUS);
    @(posedge clk);
    access (1'b0, A_DROPS);
    @(posedge clk);
    access (1'b0, A_TIME);
    drain();
  endtask

  // frames closer than the mailbox can cross them
  task automatic test_overrun();
    phase = "mailbox overrun";
    for (int port = 0; port < NUM_PORTS; port++) begin
      rx_offer(port, 1'b0);
      rx_offer(port, 1'b0);
      rx_idle(port, pick(1, 3));
      rx_offer(port, 1'b0);
      rx_wait();
      idle(MAILBOX_BUSY);
    end
    drain();
  endtask

  // random traffic: every source, reads, steps and the odd holding drop
  task automatic test_random(input int cycles);
    int spacing;
    phase   = "random traffic";
    spacing = 2 * SOURCES;
    for (int port = 0; port < NUM_PORTS; port++) begin
      int played;
      played = 0;
      while (played < cycles) begin
        if (pick(0, spacing) == 0) begin
          rx_offer(port, pick(0, 7) == 0);
          rx_idle(port, LINE_SPACING);
          played += LINE_SPACING + 1;
        end else begin
          rx_idle(port, 1);
          played++;
        end
      end
    end
    for (int index = 0; index < cycles || rx_busy(); index++) begin
      logic [NUM_PORTS-1:0] ports;
      logic [EVENT_INPUTS-1:0] inputs;
      @(posedge clk);
      ports  = '0;
      inputs = '0;
      if (index < cycles) begin
        for (int port = 0; port < NUM_PORTS; port++) ports[port] = pick(0, spacing) == 0;
        for (int input_index = 0; input_index < EVENT_INPUTS; input_index++) begin
          inputs[input_index] = pick(0, 2 * spacing) == 0;
        end
      end
      egress_pulse(ports, pick(0, 7) == 0);
      event_pulse(inputs, pick(0, 7) == 0);
      case (pick(
          0, 11
      ))
        0, 1, 2: access (1'b0, A_TAG);
        3: access (1'b0, A_TIME);
        4: access (1'b0, A_STATUS);
        5: access (1'b0, A_DROPS);
        6: access (1'b1, 12'h180 + 12'(4 * pick(0, 3)) + 12'(pick(0, 3)));
        default: reg_req <= '0;
      endcase
      if (pick(0, 2000) == 0) begin
        step_nsec = 32'(pick(1, 1_000_000));
        step_request = 1'b1;
      end
    end
    idle(MAILBOX_BUSY);
    drain();
  endtask

  // ==========================================================================
  // Time drive
  // ==========================================================================
  always @(posedge clk) begin : time_drive
    time_advance();
    tod   <= '{sec: time_sec, nsec: time_nsec, frac: time_frac};
    res   <= time_res[79:16];
    epoch <= time_epoch;
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    seed_random();
    if (!$value$plusargs("write_delay=%d", write_delay)) write_delay = 3;
    errors = 0;
    phase = "start";
    cycle = 0;
    serial = 0;
    n_pushes = 0;
    n_pops = 0;
    n_offers = 0;
    n_empty_reads = 0;
    n_step_set = 0;
    n_step_clear = 0;
    n_overruns = 0;
    n_full_drops = 0;
    n_holding_drops = 0;
    n_read_at_write = 0;
    n_full_read_at_write = 0;
    n_reset_lost = 0;
    n_reset_kept = 0;
    n_refused_offers = 0;
    n_borrow = 0;
    n_carry = 0;
    n_held_behind = 0;
    step_request = 1'b0;
    core_window_end = 0;
    foreach (pops_by_source[index]) pops_by_source[index] = 0;
    foreach (overruns[port]) overruns[port] = 0;
    foreach (drop_pulses[port]) drop_pulses[port] = 0;
    foreach (rx_high_edges[port]) rx_high_edges[port] = 0;
    model_reset();

    time_sec = {next_random(), next_random()};
    time_nsec = 30'(pick(0, 999_999_999));
    time_frac = next_random();
    time_res = {16'd0, next_random(), 8'(next_random()), time_frac[23:0]};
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

    for (int port = 0; port < NUM_PORTS; port++) rx_reset(port, 6);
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
    idle(16);

    test_reset_values();
    test_all_sources();
    test_waiting_entry();
    test_full();
    test_push_and_pop();
    test_holding();
    test_step();
    test_second_boundary();
    test_overrun();
    test_mailbox_resets();
    test_random(20000);

    phase = "end";
    read_reg(A_DROPS);
    idle(4);
    resolve_offers();
    foreach (drop_pulses[port]) begin
      if (drop_pulses[port] != overruns[port]) begin
        fail($sformatf(
             "mailbox %0d: %0d drop pulses, %0d entries dropped",
             port,
             drop_pulses[port],
             overruns[port]
             ));
      end
    end
    foreach (pops_by_source[index]) begin
      if (pops_by_source[index] == 0) fail($sformatf("no entry popped from source %0d", index));
    end
    if (n_empty_reads == 0) fail("no read on an empty queue");
    if (n_step_set == 0 || n_step_clear == 0) fail("STEP not seen both ways");
    if (n_full_drops == 0) fail("no entry refused by a full queue");
    if (n_holding_drops == 0) fail("no entry dropped at a holding register");
    if (n_overruns == 0) fail("no mailbox overrun");
    if (n_read_at_write == 0 || n_full_read_at_write == 0)
      fail("no read in a write cycle, empty and full");
    if (n_refused_offers == 0) fail("no offer in a receive reset window");
    if (n_borrow == 0 || n_carry == 0) fail("no ingress time borrowed or carried a second");
    $display("tb_agr_tsq: NUM_PORTS %0d, TSQ_DEPTH %0d, mailbox latency %0d", NUM_PORTS, TSQ_DEPTH,
             mailbox_latency);
    $display(
        "tb_agr_tsq: %0d pushes, %0d pops, %0d offers, %0d refused when full, %0d at holding registers, %0d mailbox overruns",
        n_pushes, n_pops, n_offers, n_full_drops, n_holding_drops, n_overruns);
    $display(
        "tb_agr_tsq: %0d empty reads, %0d reads in a write cycle (%0d full), STEP %0d set %0d clear, %0d borrows, %0d carries",
        n_empty_reads, n_read_at_write, n_full_read_at_write, n_step_set, n_step_clear, n_borrow,
        n_carry);
    $display("tb_agr_tsq: around resets %0d entries kept, %0d lost, %0d offers refused",
             n_reset_kept, n_reset_lost, n_refused_offers);
    if (errors != 0) $fatal(1, "tb_agr_tsq: %0d errors", errors);
    $display("TEST PASSED tb_agr_tsq");
    $finish;
  end

endmodule
