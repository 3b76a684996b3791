// ============================================================================
// agr_tsq.sv: two-step timestamp queue and its intake
// ============================================================================
module agr_tsq
  import agr_pkg::*;
#(
    parameter int NUM_PORTS = 4,
    parameter int TSQ_DEPTH = 32
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // queue registers, offsets 0x180 to 0x18C
    input  reg_req_t                       i_reg,
    output logic        [            31:0] o_reg_rdata,
    output logic                           o_reg_err,
    output logic                           o_push,
    output logic                           o_drop,
    // time at intake
    input  tod_t                           i_tod,
    input  corr_t                          i_res,
    input  epoch_t                         i_epoch,
    // egress entries
    input  logic        [   NUM_PORTS-1:0] i_tx_valid,
    input  frame_desc_t [   NUM_PORTS-1:0] i_tx_desc,
    input  tod_ns_t     [   NUM_PORTS-1:0] i_tx_tod,
    input  epoch_t      [   NUM_PORTS-1:0] i_tx_epoch,
    // ingress mailboxes, core side, entries inverted
    input  logic        [   NUM_PORTS-1:0] i_rx_valid,
    input  tsq_tag_t    [   NUM_PORTS-1:0] i_rx_tag_n,
    input  corr_t       [   NUM_PORTS-1:0] i_rx_corr_n,
    input  epoch_t      [   NUM_PORTS-1:0] i_rx_epoch_n,
    output logic        [   NUM_PORTS-1:0] o_rx_take,
    input  logic        [   NUM_PORTS-1:0] i_rx_drop,
    // event captures
    input  logic        [EVENT_INPUTS-1:0] i_event_valid,
    input  tsq_time_t   [EVENT_INPUTS-1:0] i_event_time,
    input  epoch_t      [EVENT_INPUTS-1:0] i_event_epoch
);

  // ==========================================================================
  // Sizes and entry layout
  // ==========================================================================
  localparam int PORT_W = $clog2(NUM_PORTS);
  localparam int EVENT_W = $clog2(EVENT_INPUTS);
  localparam int SOURCE_W = (PORT_W > EVENT_W) ? PORT_W : EVENT_W;
  localparam int TAG_PORT_W = (SOURCE_W > 0) ? SOURCE_W : 1;
  localparam int ADDR_W = (TSQ_DEPTH > 1) ? $clog2(TSQ_DEPTH) : 1;
  localparam int COUNT_W = $clog2(TSQ_DEPTH + 1);
  localparam int SOURCES = 2 * NUM_PORTS + EVENT_INPUTS;
  localparam int TX_FIRST = NUM_PORTS;
  localparam int EVENT_FIRST = 2 * NUM_PORTS;
  localparam int DROP_SOURCES = 2 * NUM_PORTS + EVENT_INPUTS + 1;
  localparam int DROPS_W = 32;

  // ingress arithmetic on residence bits 39:8, in 2^-8 ns
  localparam int OPERAND_LSB = 8;
  localparam int OPERAND_W = 32;
  localparam int SUB_NS_W = 8;
  localparam int ROUND_W = NSEC_W + 1;

  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(TSQ_DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(TSQ_DEPTH);

  localparam logic [1:0] WORD_STATUS = 2'd0;
  localparam logic [1:0] WORD_TAG = 2'd1;
  localparam logic [1:0] WORD_TIME = 2'd2;
  localparam logic [1:0] WORD_DROPS = 2'd3;

  // tag fields that travel from a source
  typedef struct packed {
    logic                  kind;
    logic [TAG_PORT_W-1:0] port;
    logic                  ingress;
    logic [1:0]            msg_type;
    logic [7:0]            domain;
    logic [15:0]           seq_id;
  } source_tag_t;

  typedef struct packed {
    logic        step;
    source_tag_t tag;
    tsq_time_t   time_word;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // entry after the intake: the rounded low nanoseconds, and the top bits
  // with their step of -1, 0 or +1 still to add
  localparam int LOW_NSEC_W = OPERAND_W - SUB_NS_W;
  localparam int TOP_W = NSEC_W - LOW_NSEC_W;
  localparam int HIGH_W = ROUND_W - LOW_NSEC_W;

  typedef struct packed {
    logic                  step;
    source_tag_t           tag;
    logic [1:0]            sec;
    logic [TOP_W-1:0]      top;
    logic [1:0]            step_up;
    logic [LOW_NSEC_W-1:0] low_nsec;
  } intake_t;

  // entry as offered: a time word, or the ingress operand bits 39:8
  typedef struct packed {
    source_tag_t          tag;
    epoch_t               epoch;
    logic [OPERAND_W-1:0] value;
  } offer_t;

  // tag fields of an egress entry
  typedef struct packed {
    logic [1:0]  msg_type;
    logic [7:0]  domain;
    logic [15:0] seq_id;
  } tx_tag_t;

  // time word and epoch of an egress or event entry
  typedef struct packed {
    tsq_time_t time_word;
    epoch_t    epoch;
  } stamp_t;

  // ==========================================================================
  // Egress and event holding registers
  // ==========================================================================
  logic    [     SOURCES-1:0] request;
  logic    [     SOURCES-1:0] grant;
  logic    [   NUM_PORTS-1:0] tx_grant;
  logic    [EVENT_INPUTS-1:0] event_grant;

  logic    [   NUM_PORTS-1:0] tx_pending_r;
  logic    [   NUM_PORTS-1:0] tx_pending_nxt;
  logic    [   NUM_PORTS-1:0] tx_load;
  logic    [   NUM_PORTS-1:0] tx_lost;
  tx_tag_t [   NUM_PORTS-1:0] tx_tag_r;
  stamp_t  [   NUM_PORTS-1:0] tx_stamp_in;
  stamp_t  [   NUM_PORTS-1:0] tx_stamp;

  logic    [EVENT_INPUTS-1:0] event_pending_r;
  logic    [EVENT_INPUTS-1:0] event_pending_nxt;
  logic    [EVENT_INPUTS-1:0] event_load;
  logic    [EVENT_INPUTS-1:0] event_lost;
  stamp_t  [EVENT_INPUTS-1:0] event_stamp_in;
  stamp_t  [EVENT_INPUTS-1:0] event_stamp;

  assign tx_grant    = grant[TX_FIRST+:NUM_PORTS];
  assign event_grant = grant[EVENT_FIRST+:EVENT_INPUTS];

  // A new entry while the previous one still waits is dropped, and the
  // waiting one keeps its place.
  assign tx_load = i_tx_valid & (~tx_pending_r | tx_grant);
  assign tx_lost = i_tx_valid & tx_pending_r & ~tx_grant;
  assign tx_pending_nxt = tx_load | (tx_pending_r & ~tx_grant);

  assign event_load = i_event_valid & (~event_pending_r | event_grant);
  assign event_lost = i_event_valid & event_pending_r & ~event_grant;
  assign event_pending_nxt = event_load | (event_pending_r & ~event_grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_pending_r    <= '0;
      event_pending_r <= '0;
    end else begin
      tx_pending_r    <= tx_pending_nxt;
      event_pending_r <= event_pending_nxt;
    end
  end

  // Held values are read only while pending. The path changes its time word
  // and epoch no earlier than two cycles after the valid, at the edge that
  // ends the next frame's sample cycle, so they go to latches. The tag can
  // follow the next frame in the cycle after the valid, when a start comes
  // in the word after the terminate, so it stays in a register bank.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_tx_hold
    assign tx_stamp_in[port] = '{
            time_word: '{sec: i_tx_tod[port].sec[1:0], nsec: i_tx_tod[port].nsec},
            epoch: i_tx_epoch[port]
        };

    agr_bank #(
        .WIDTH($bits(tx_tag_t))
    ) u_tag (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (tx_load[port]),
        .i_d    ({i_tx_desc[port].msg_type[1:0], i_tx_desc[port].domain, i_tx_desc[port].seq_id}),
        .o_q    (tx_tag_r[port])
    );

    agr_latch_bank #(
        .WIDTH($bits(stamp_t))
    ) u_stamp (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (tx_load[port]),
        .i_d    (tx_stamp_in[port]),
        .o_q    (tx_stamp[port])
    );
  end

  // agr_event keeps the word of an input until that input's next hit, at
  // least two cycles after the valid, so event entries go to latches too.
  for (genvar input_index = 0; input_index < EVENT_INPUTS; input_index++) begin : g_event_hold
    assign event_stamp_in[input_index] = '{
            time_word: i_event_time[input_index],
            epoch: i_event_epoch[input_index]
        };

    agr_latch_bank #(
        .WIDTH($bits(stamp_t))
    ) u_hold (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (event_load[input_index]),
        .i_d    (event_stamp_in[input_index]),
        .o_q    (event_stamp[input_index])
    );
  end

  // ==========================================================================
  // Intake arbiter
  // ==========================================================================
  // Fixed order: mailboxes by port, then egress by port, then events.
  offer_t [SOURCES-1:0] offer;
  offer_t               chosen;

  assign request = {event_pending_r, tx_pending_r, i_rx_valid};
  assign grant = request & ~(request - 1'b1);
  assign o_rx_take = grant[NUM_PORTS-1:0];

  always_comb begin
    offer = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      offer[port].tag.port = TAG_PORT_W'(port);
      offer[port].tag.ingress = 1'b1;
      offer[port].tag.msg_type = ~i_rx_tag_n[port].msg_type;
      offer[port].tag.domain = ~i_rx_tag_n[port].domain;
      offer[port].tag.seq_id = ~i_rx_tag_n[port].seq_id;
      offer[port].epoch = ~i_rx_epoch_n[port];
      offer[port].value = ~i_rx_corr_n[port][OPERAND_LSB+:OPERAND_W];

      offer[TX_FIRST+port].tag.port = TAG_PORT_W'(port);
      offer[TX_FIRST+port].tag.msg_type = tx_tag_r[port].msg_type;
      offer[TX_FIRST+port].tag.domain = tx_tag_r[port].domain;
      offer[TX_FIRST+port].tag.seq_id = tx_tag_r[port].seq_id;
      offer[TX_FIRST+port].epoch = tx_stamp[port].epoch;
      offer[TX_FIRST+port].value = tx_stamp[port].time_word;
    end
    for (int input_index = 0; input_index < EVENT_INPUTS; input_index++) begin
      offer[EVENT_FIRST+input_index].tag.kind = 1'b1;
      offer[EVENT_FIRST+input_index].tag.port = TAG_PORT_W'(input_index);
      offer[EVENT_FIRST+input_index].epoch = event_stamp[input_index].epoch;
      offer[EVENT_FIRST+input_index].value = event_stamp[input_index].time_word;
    end
  end

  always_comb begin
    chosen = '0;
    for (int source = 0; source < SOURCES; source++) begin
      chosen |= offer[source] & {$bits(offer_t) {grant[source]}};
    end
  end

  // ==========================================================================
  // Grant stage
  // ==========================================================================
  // Stage 0 holds the granted entry, which keeps the arbiter off the
  // intake arithmetic.
  logic   s0_valid_r;
  offer_t s0_offer_n_r;
  offer_t s0_offer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= |grant;
    end
  end

  // The library's flip-flops have an inverted output only. The grant
  // multiplexer gives the inverted entry at no cost, so stage 0 holds it
  // inverted. Stage 1 holds it true, which gives the inverted tag that the
  // write register of the array takes without an inverter.
  always_ff @(posedge i_clk) begin
    s0_offer_n_r <= ~chosen;
  end

  assign s0_offer = ~s0_offer_n_r;

  // ==========================================================================
  // Intake
  // ==========================================================================
  // The intake cycle takes the time of day, the residence counter and the
  // epoch. For an ingress entry it adds T, a, not R and the carry-in and
  // rounding constant in one carry-save sum, which gives the rounded low
  // bits of T + (a - R). A parallel subtract gives the carry and sign of
  // a - R, which set the step of the upper bits, added in the next cycle.
  // Any other entry takes its own time word, already whole.
  localparam int LOW_W = OPERAND_W + 2;
  localparam logic [LOW_W-1:0] ROUND_IN = LOW_W'(1 + (1 << (SUB_NS_W - 1)));

  tsq_time_t                 offer_time;
  logic      [OPERAND_W-1:0] residence_n;
  logic      [  OPERAND_W:0] since;
  logic      [OPERAND_W-1:0] tod_low;
  logic      [    LOW_W-1:0] low;
  logic      [          1:0] step_up;
  intake_t                   intake;

  assign offer_time  = s0_offer.value;
  assign residence_n = ~i_res[OPERAND_LSB+:OPERAND_W];
  assign since       = {1'b0, s0_offer.value} + {1'b0, residence_n} + 1'b1;
  assign tod_low     = {i_tod.nsec[OPERAND_W-SUB_NS_W-1:0], i_tod.frac[FRAC_W-1-:SUB_NS_W]};
  // The three terms meet in one carry-save level kept as built, so a single
  // carry chain follows it.
  (* keep *)logic [OPERAND_W-1:0] low_sum;
  (* keep *)logic [OPERAND_W-1:0] low_carry;

  assign low_sum = tod_low ^ s0_offer.value ^ residence_n;
  assign low_carry   = (tod_low & s0_offer.value) | (tod_low & residence_n) |
      (s0_offer.value & residence_n);
  assign low = LOW_W'(low_sum) + LOW_W'({low_carry, 1'b0}) + ROUND_IN;
  assign step_up = low[LOW_W-1:OPERAND_W] - 2'(since[OPERAND_W]) - 2'(since[OPERAND_W-1]);

  always_comb begin
    intake.step = s0_offer.epoch != i_epoch;
    intake.tag  = s0_offer.tag;
    if (s0_offer.tag.ingress) begin
      intake.sec      = i_tod.sec[1:0];
      intake.top      = i_tod.nsec[NSEC_W-1-:TOP_W];
      intake.step_up  = step_up;
      intake.low_nsec = low[OPERAND_W-1:SUB_NS_W];
    end else begin
      intake.sec      = offer_time.sec;
      intake.top      = offer_time.nsec[NSEC_W-1-:TOP_W];
      intake.step_up  = '0;
      intake.low_nsec = offer_time.nsec[LOW_NSEC_W-1:0];
    end
  end

  logic    s1_valid_r;
  intake_t s1_intake_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_intake_r <= intake;
  end

  // ==========================================================================
  // Fold
  // ==========================================================================
  // The whole nanoseconds are negative only when the top bits are zero and
  // step down, which picks the one wrap that can apply. The residence is a
  // signed 32-bit count of 2^-8 ns, so it lies within 2^23 ns. A wrap then
  // leaves at most one step above the second, and the wrap constant is
  // added to the low bits alone, with fixed upper bits.
  localparam int WRAP_HIGH = int'(NSEC_PER_SEC) >> LOW_NSEC_W;
  localparam logic [LOW_NSEC_W-1:0] WRAP_LOW = LOW_NSEC_W'(NSEC_PER_SEC);
  localparam logic [TOP_W-1:0] BORROW_HIGH = TOP_W'(WRAP_HIGH - 1);

  logic   [  HIGH_W-1:0] high;
  logic                  negative;
  logic   [LOW_NSEC_W:0] low_wrapped;
  logic                  carry;
  entry_t                entry;

  assign negative = s1_intake_r.top == '0 && s1_intake_r.step_up == 2'b11;
  assign high = HIGH_W'(s1_intake_r.top) + {{(HIGH_W - 2) {s1_intake_r.step_up[1]}}, s1_intake_r.step_up};
  assign low_wrapped = {1'b0, s1_intake_r.low_nsec} + {1'b0, negative ? WRAP_LOW : -WRAP_LOW};
  assign carry = ~negative & ((32'(high) > WRAP_HIGH) |
                              ((32'(high) == WRAP_HIGH) & low_wrapped[LOW_NSEC_W]));

  always_comb begin
    entry.step          = s1_intake_r.step;
    entry.tag           = s1_intake_r.tag;
    entry.time_word.sec = s1_intake_r.sec - 2'(negative) + 2'(carry);
    if (negative) begin
      entry.time_word.nsec = {
        BORROW_HIGH + TOP_W'(low_wrapped[LOW_NSEC_W]), low_wrapped[LOW_NSEC_W-1:0]
      };
    end else if (carry) begin
      entry.time_word.nsec = {{TOP_W{1'b0}}, low_wrapped[LOW_NSEC_W-1:0]};
    end else begin
      entry.time_word.nsec = {high[TOP_W-1:0], s1_intake_r.low_nsec};
    end
  end

  // ==========================================================================
  // Queue
  // ==========================================================================
  // The entry is written a cycle ahead of its push, when the fill that the
  // push cycle will start with is already known. A write then never lands on
  // an entry that is still in the queue, but it can land on the head in the
  // cycle that pops it, which the storage reads before it writes.
  logic   [ ADDR_W-1:0] head_r;
  logic   [ ADDR_W-1:0] head_nxt;
  logic   [ ADDR_W-1:0] tail_r;
  logic   [ ADDR_W-1:0] tail_nxt;
  logic   [COUNT_W-1:0] count_r;
  logic   [COUNT_W-1:0] count_nxt;
  logic                 push_r;
  logic                 refuse_r;
  logic                 write;
  logic                 empty;
  logic                 tag_read;
  logic                 pop;
  entry_t               head;

  assign empty     = count_r == '0;
  assign tag_read  = i_reg.rd & (i_reg.addr[3:2] == WORD_TAG);
  assign pop       = tag_read & ~empty;
  assign count_nxt = count_r + COUNT_W'(push_r) - COUNT_W'(pop);
  assign write     = s1_valid_r & (count_nxt != FULL_COUNT);

  assign head_nxt  = !pop ? head_r : (head_r == LAST_ADDR) ? '0 : head_r + 1'b1;
  assign tail_nxt  = !write ? tail_r : (tail_r == LAST_ADDR) ? '0 : tail_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r   <= '0;
      tail_r   <= '0;
      count_r  <= '0;
      push_r   <= 1'b0;
      refuse_r <= 1'b0;
    end else begin
      head_r   <= head_nxt;
      tail_r   <= tail_nxt;
      count_r  <= count_nxt;
      push_r   <= write;
      refuse_r <= s1_valid_r & ~write;
    end
  end

  agr_ram #(
      .WIDTH (ENTRY_W),
      .DEPTH (TSQ_DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (write),
      .i_wr_addr(tail_r),
      .i_wr_data(entry),
      .i_rd_addr(head_r),
      .o_rd_data(head)
  );

  // ==========================================================================
  // Drop count
  // ==========================================================================
  // The drops of a cycle arrive late, so they are added to the low bits
  // alone and only choose between the upper bits and their increment.
  localparam int LOST_W = $clog2(DROP_SOURCES + 1);
  localparam int DROPS_LOW_W = LOST_W + 1;
  localparam int DROPS_HIGH_W = DROPS_W - DROPS_LOW_W;

  // The count and the increment of the upper bits are kept as nets of their
  // own, because synthesis otherwise chains the increment behind the count
  // as a ripple and misses the clock there.
  logic [DROP_SOURCES-1:0] lost;
  (* keep *)
  logic [      LOST_W-1:0] lost_count;
  logic [     DROPS_W-1:0] drops_r;
  logic [   DROPS_LOW_W:0] drops_low;
  logic [DROPS_HIGH_W-1:0] drops_high;
  (* keep *)
  logic [DROPS_HIGH_W-1:0] drops_next_high;

  assign lost = {refuse_r, event_lost, tx_lost, i_rx_drop};
  assign lost_count = LOST_W'($countones(lost));
  assign drops_low = {1'b0, drops_r[DROPS_LOW_W-1:0]} + (DROPS_LOW_W + 1)'(lost_count);
  assign drops_high = drops_r[DROPS_W-1:DROPS_LOW_W];
  assign drops_next_high = drops_high + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drops_r <= '0;
    end else begin
      drops_r <= {
        drops_low[DROPS_LOW_W] ? drops_next_high : drops_high, drops_low[DROPS_LOW_W-1:0]
      };
    end
  end

  assign o_push = push_r;
  assign o_drop = |lost;

  // ==========================================================================
  // Registers
  // ==========================================================================
  tsq_time_t time_n_r;
  tsq_tag_t  head_tag;

  // TSQ_TIME reads zero after reset, so its bank takes a reset value. It
  // holds the word inverted, which the read multiplexer gives at no cost.
  agr_bank #(
      .WIDTH      ($bits(tsq_time_t)),
      .RESET      (1'b1),
      .RESET_VALUE('1)
  ) u_time (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (pop),
      .i_d    (~head.time_word),
      .o_q    (time_n_r)
  );

  always_comb begin
    head_tag          = '0;
    head_tag.step     = head.step;
    head_tag.kind     = head.tag.kind;
    head_tag.port     = 3'(head.tag.port);
    head_tag.ingress  = head.tag.ingress;
    head_tag.msg_type = head.tag.msg_type;
    head_tag.domain   = head.tag.domain;
    head_tag.seq_id   = head.tag.seq_id;
  end

  always_comb begin
    unique case (i_reg.addr[3:2])
      WORD_STATUS: o_reg_rdata = 32'(count_r);
      WORD_TAG:    o_reg_rdata = empty ? '0 : head_tag;
      WORD_TIME:   o_reg_rdata = ~time_n_r;
      WORD_DROPS:  o_reg_rdata = drops_r;
    endcase
  end

  assign o_reg_err = tag_read & empty;

  // Fields that the queue fills itself or never reads. The intake drops
  // the fraction once rounded, and the fold keeps the nanoseconds only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{i_reg, i_res, i_tx_desc, i_tx_tod, i_rx_tag_n, i_rx_corr_n, low[SUB_NS_W-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking check_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  logic [ ADDR_W:0] fill_distance;
  logic [COUNT_W:0] allocated;

  assign fill_distance = (tail_r >= head_r) ? (ADDR_W + 1)'(tail_r - head_r)
                                            : (ADDR_W + 1)'(TSQ_DEPTH) + tail_r - head_r;
  assign allocated = (COUNT_W + 1)'(count_r) + (COUNT_W + 1)'(push_r);

  a_write_room :
  assert property (write |-> count_nxt < FULL_COUNT);
  a_count_bound :
  assert property (allocated <= (COUNT_W + 1)'(TSQ_DEPTH));
  a_count_step :
  assert property (##1 count_r == $past(count_r) + COUNT_W'($past(push_r)) - COUNT_W'($past(pop)));
  a_count_pointers :
  assert property (32'(fill_distance) == ((32'(allocated) == TSQ_DEPTH) ? 0 : 32'(allocated)));
  a_push_follows_write :
  assert property (##1 push_r == $past(write));
  a_one_grant :
  assert property ($onehot0(grant));
  a_take_valid :
  assert property ((o_rx_take & ~i_rx_valid) == '0);
  a_pop_nonempty :
  assert property (pop |-> !empty);
  a_err_read :
  assert property (o_reg_err |-> tag_read && empty);
  a_nsec_range :
  assert property (s1_valid_r |-> entry.time_word.nsec < NSEC_PER_SEC);
  // the carry takes the wrap only up to one step above the second
  a_fold_range :
  assert property (s1_valid_r && !negative |-> 32'(high) <= WRAP_HIGH + 1);
  a_pipe_order :
  assert property (s0_valid_r |=> s1_valid_r ##1 (push_r || refuse_r));
`endif

  // The proofs read the latch banks as registers that load at the enable
  // edge, which holds only while each path and each event input keeps its
  // stamp through the next cycle.
`ifdef FORMAL
  logic   [   NUM_PORTS-1:0] tx_load_r = '0;
  stamp_t [   NUM_PORTS-1:0] tx_stamp_at_load_r;
  logic   [EVENT_INPUTS-1:0] event_load_r = '0;
  stamp_t [EVENT_INPUTS-1:0] event_stamp_at_load_r;

  always_ff @(posedge i_clk) begin
    tx_load_r             <= tx_load & {NUM_PORTS{i_rst_n}};
    tx_stamp_at_load_r    <= tx_stamp_in;
    event_load_r          <= event_load & {EVENT_INPUTS{i_rst_n}};
    event_stamp_at_load_r <= event_stamp_in;
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (tx_load_r[port]) assume (tx_stamp_in[port] == tx_stamp_at_load_r[port]);
    end
    for (int input_index = 0; input_index < EVENT_INPUTS; input_index++) begin
      if (event_load_r[input_index]) begin
        assume (event_stamp_in[input_index] == event_stamp_at_load_r[input_index]);
      end
    end
  end
`endif

endmodule
