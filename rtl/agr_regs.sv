// ============================================================================
// agr_regs.sv: APB4 register file, settings commit and counters
// ============================================================================
module agr_regs
  import agr_pkg::*;
#(
    parameter int NUM_PORTS = 4,
    parameter int MAX_VLAN  = 2,
    parameter int TSQ_DEPTH = 32
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_psel,
    input  logic                                 i_penable,
    input  logic                                 i_pwrite,
    input  logic           [REG_ADDR_W-1:0]      i_paddr,
    input  logic           [          31:0]      i_pwdata,
    input  logic           [           3:0]      i_pstrb,
    input  logic           [           2:0]      i_pprot,
    output logic                                 o_pready,
    output logic           [          31:0]      o_prdata,
    output logic                                 o_pslverr,
    output reg_req_t                             o_phc_reg,
    input  logic           [          31:0]      i_phc_rdata,
    input  logic                                 i_phc_err,
    output path_settings_t [ NUM_PORTS-1:0]      o_tx_settings,
    output logic           [ NUM_PORTS-1:0]      o_rx_cfg_req,
    output logic           [ NUM_PORTS-1:0]      o_rx_cfg_invalid,
    output path_settings_t                       o_rx_cfg_data,
    input  logic           [ NUM_PORTS-1:0]      i_rx_cfg_ack,
    input  logic           [ NUM_PORTS-1:0]      i_rx_ready,
    input  path_events_t   [ NUM_PORTS-1:0]      i_tx_events,
    input  logic           [ NUM_PORTS-1:0][2:0] i_rx_event_toggles,
    input  logic           [ NUM_PORTS-1:0]      i_origin_nonzero,
    input  logic                                 i_step_pulse,
    output tf_cfg_t                              o_tf_cfg,
    input  logic           [ NUM_PORTS-1:0]      i_rx_locked,
    input  logic           [ NUM_PORTS-1:0]      i_lock_lost,
    output reg_req_t                             o_tsq_reg,
    input  logic           [          31:0]      i_tsq_rdata,
    input  logic                                 i_tsq_err,
    input  logic                                 i_tsq_push,
    input  logic                                 i_tsq_drop,
    output reg_req_t                             o_event_reg,
    input  logic           [          31:0]      i_event_rdata,
    input  logic                                 i_event_err,
    input  logic                                 i_pps_irq,
    input  logic                                 i_strobe_disarm,
    input  logic                                 i_event_irq,
    output logic                                 o_irq
);

  // ==========================================================================
  // Register offsets
  // ==========================================================================
  typedef logic [REG_ADDR_W-1:0] addr_t;

  localparam addr_t ADDR_ID = 12'h000;
  localparam addr_t ADDR_CONFIG = 12'h004;
  localparam addr_t ADDR_IRQ_STATUS = 12'h008;
  localparam addr_t ADDR_IRQ_ENABLE = 12'h00C;
  localparam addr_t ADDR_PORT_STATUS = 12'h010;
  localparam addr_t ADDR_RX_DROPPED = 12'h014;
  localparam addr_t ADDR_SET_PORT = 12'h020;
  localparam addr_t ADDR_SET_TX_LATENCY = 12'h024;
  localparam addr_t ADDR_SET_RX_LATENCY = 12'h028;
  localparam addr_t ADDR_SET_ASYMMETRY = 12'h02C;
  localparam addr_t ADDR_SET_TX_ACTIONS = 12'h030;
  localparam addr_t ADDR_SET_RX_ACTIONS = 12'h034;
  localparam addr_t ADDR_SET_COMMIT = 12'h038;
  localparam addr_t ADDR_PHC_FIRST = 12'h100;
  localparam addr_t ADDR_PHC_LAST = 12'h128;
  localparam addr_t ADDR_TF_GAIN = 12'h140;
  localparam addr_t ADDR_TF_LOCK_BOUND = 12'h144;
  localparam addr_t ADDR_TF_LOCK_COUNT = 12'h148;
  localparam addr_t ADDR_TSQ_FIRST = 12'h180;
  localparam addr_t ADDR_TSQ_LAST = 12'h18C;
  localparam addr_t ADDR_EVENT_FIRST = 12'h1C0;
  localparam addr_t ADDR_EVENT_LAST = 12'h1D4;
  localparam addr_t ADDR_COUNTER_BASE = 12'h400;

  // ==========================================================================
  // Constants and field widths
  // ==========================================================================
  localparam logic [31:0] ID_VALUE = 32'h4147_5231;

  localparam int PORT_W = 3;
  localparam int ACTIONS_W = EVENT_TYPES * $bits(action_t);
  localparam int IRQ_W = 9;
  localparam int TIMER_W = 8;
  localparam int ACK_STAGES = 2;
  localparam int READY_STAGES = 2;
  localparam int TOGGLE_STAGES = 2;
  localparam int SETTLE_W = TOGGLE_STAGES + 1;
  localparam int COUNTER_W = 32;
  localparam int COUNTER_KINDS = 3;
  localparam int COUNTER_ROWS = COUNTER_KINDS * NUM_PORTS;
  localparam int ROW_W = $clog2(COUNTER_ROWS);
  // events of both directions in the longest gap between two visits of a row
  localparam int PENDING_W = $clog2(4 * NUM_PORTS + 2);
  localparam int STATUS_PORTS_W = 8;

  // interrupt causes
  localparam int IRQ_COMMIT_DROP = 0;
  localparam int IRQ_ORIGIN_NONZERO = 1;
  localparam int IRQ_STEP_DONE = 2;
  localparam int IRQ_TSQ_PUSH = 3;
  localparam int IRQ_TSQ_DROP = 4;
  localparam int IRQ_STROBE_DISARM = 5;
  localparam int IRQ_LOCK_LOST = 6;
  localparam int IRQ_PPS = 7;
  localparam int IRQ_EVENT = 8;

  // follower register fields
  localparam int KP_LSB = 0;
  localparam int KI_LSB = 8;
  localparam int SHIFT_W = 5;
  localparam int LOCK_W = 16;

  // counter kinds in register order
  localparam int KIND_EDITED = 0;
  localparam int KIND_SKIPPED = 1;
  localparam int KIND_ERRORED = 2;

  // ==========================================================================
  // Access decode
  // ==========================================================================
  addr_t addr;
  logic  access;
  logic  read_access;
  logic  write_access;
  logic  strobe_ok;

  // byte lanes and protection type are ignored
  logic  unused_inputs;
  assign unused_inputs = ^{i_paddr[1:0], i_pprot};

  assign addr          = {i_paddr[REG_ADDR_W-1:2], 2'b00};
  assign access        = i_rst_n & i_psel & i_penable;
  assign read_access   = access & ~i_pwrite;
  assign write_access  = access & i_pwrite;
  assign strobe_ok     = (i_pstrb == 4'hF);

  logic sel_irq_status;
  logic sel_irq_enable;
  logic sel_rx_dropped;
  logic sel_set_port;
  logic sel_set_tx_latency;
  logic sel_set_rx_latency;
  logic sel_set_asymmetry;
  logic sel_set_tx_actions;
  logic sel_set_rx_actions;
  logic sel_set_commit;
  logic sel_shadow;
  logic sel_phc;
  logic sel_tf_gain;
  logic sel_tf_lock_bound;
  logic sel_tf_lock_count;
  logic sel_tsq;
  logic sel_event;

  assign sel_irq_status = (addr == ADDR_IRQ_STATUS);
  assign sel_irq_enable = (addr == ADDR_IRQ_ENABLE);
  assign sel_rx_dropped = (addr == ADDR_RX_DROPPED);
  assign sel_set_port = (addr == ADDR_SET_PORT);
  assign sel_set_tx_latency = (addr == ADDR_SET_TX_LATENCY);
  assign sel_set_rx_latency = (addr == ADDR_SET_RX_LATENCY);
  assign sel_set_asymmetry = (addr == ADDR_SET_ASYMMETRY);
  assign sel_set_tx_actions = (addr == ADDR_SET_TX_ACTIONS);
  assign sel_set_rx_actions = (addr == ADDR_SET_RX_ACTIONS);
  assign sel_set_commit = (addr == ADDR_SET_COMMIT);
  assign sel_phc = (addr >= ADDR_PHC_FIRST) && (addr <= ADDR_PHC_LAST);
  assign sel_tf_gain = (addr == ADDR_TF_GAIN);
  assign sel_tf_lock_bound = (addr == ADDR_TF_LOCK_BOUND);
  assign sel_tf_lock_count = (addr == ADDR_TF_LOCK_COUNT);
  assign sel_tsq = (addr >= ADDR_TSQ_FIRST) && (addr <= ADDR_TSQ_LAST);
  assign sel_event = (addr >= ADDR_EVENT_FIRST) && (addr <= ADDR_EVENT_LAST);

  // the follower settings travel with each commit, so they lock with the shadow
  assign sel_shadow = sel_set_port | sel_set_tx_latency | sel_set_rx_latency |
                      sel_set_asymmetry | sel_set_tx_actions | sel_set_rx_actions |
                      sel_tf_gain | sel_tf_lock_bound | sel_tf_lock_count;

  // counter window, port in bits 6:4 and kind in bits 3:2
  localparam int COUNTER_WINDOW_LSB = 7;

  logic              sel_counter_window;
  logic [PORT_W-1:0] counter_port;
  logic [       1:0] counter_kind;
  logic              sel_counter;
  logic [ ROW_W-1:0] counter_row;

  assign sel_counter_window = (addr[REG_ADDR_W-1:COUNTER_WINDOW_LSB] ==
                               ADDR_COUNTER_BASE[REG_ADDR_W-1:COUNTER_WINDOW_LSB]);
  assign counter_port = addr[COUNTER_WINDOW_LSB-1:4];
  assign counter_kind = addr[3:2];
  assign sel_counter        = sel_counter_window && (32'(counter_port) < NUM_PORTS) &&
                              (32'(counter_kind) < COUNTER_KINDS);
  assign counter_row = ROW_W'(32'(counter_kind) * NUM_PORTS + 32'(counter_port));

  // ==========================================================================
  // Registers
  // ==========================================================================
  typedef logic [COUNTER_W-1:0] counter_t;

  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_REQUEST,
    COMMIT_RELEASE
  } commit_state_e;

  // settings shadow
  logic           [     PORT_W-1:0]      set_port_r;
  latency_t                              set_tx_latency_r;
  latency_t                              set_rx_latency_r;
  asym_t                                 set_asym_r;
  action_t        [EVENT_TYPES-1:0]      set_tx_actions_r;
  action_t        [EVENT_TYPES-1:0]      set_rx_actions_r;

  // commit
  commit_state_e                         commit_state_r;
  commit_state_e                         commit_state_nxt;
  logic           [    TIMER_W-1:0]      timer_r;
  logic                                  ack_low_seen_r;
  logic                                  ack_low_seen_nxt;
  logic           [  NUM_PORTS-1:0]      req_r;
  logic           [  NUM_PORTS-1:0]      req_nxt;
  logic           [  NUM_PORTS-1:0]      invalid_r;
  logic           [  NUM_PORTS-1:0]      invalid_nxt;
  logic           [  NUM_PORTS-1:0]      rx_valid_r;
  logic           [  NUM_PORTS-1:0]      rx_valid_nxt;
  path_settings_t [  NUM_PORTS-1:0]      tx_settings_r;

  // status and interrupts
  logic           [  NUM_PORTS-1:0]      dropped_r;
  logic           [  NUM_PORTS-1:0]      dropped_nxt;
  logic           [      IRQ_W-1:0]      irq_status_r;
  logic           [      IRQ_W-1:0]      irq_status_nxt;
  logic           [      IRQ_W-1:0]      irq_enable_r;

  // follower settings
  tf_cfg_t                               tf_cfg_r;

  // crossings
  logic           [  NUM_PORTS-1:0]      ack_sync;
  logic           [  NUM_PORTS-1:0]      ready_sync;
  logic           [  NUM_PORTS-1:0]      ready_prev_r;
  logic           [  NUM_PORTS-1:0][2:0] toggle_sync;
  logic           [  NUM_PORTS-1:0][2:0] toggle_prev_r;
  logic           [   SETTLE_W-1:0]      settle_r;

  // counters, row kind * NUM_PORTS + port
  typedef logic [PENDING_W-1:0] pending_t;
  typedef logic [ROW_W-1:0] row_t;

  pending_t [COUNTER_ROWS-1:0] pending_r;
  row_t                        visit_row_r;
  logic                        clearing_r;
  counter_t                    row_value;

  logic                        busy;
  assign busy = (commit_state_r != COMMIT_IDLE);

  // ==========================================================================
  // Refusals and write enable
  // ==========================================================================
  logic [NUM_PORTS-1:0] port_mask;
  logic                 port_ok;
  logic                 mapped;
  logic                 refused;
  logic                 write_en;
  logic [         31:0] read_data;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_mask[p] = (set_port_r == PORT_W'(p));
    end
  end
  assign port_ok = |port_mask;

  assign refused = (i_pwrite & ~strobe_ok) |
                   (i_pwrite & (sel_shadow | sel_set_commit) & busy) |
                   (i_pwrite & sel_set_commit & i_pwdata[0] & ~port_ok);

  assign write_en = write_access & ~refused;

  // ==========================================================================
  // Read mux
  // ==========================================================================
  // One AND-OR term per register. The offsets and windows never overlap, so
  // at most one term is selected, and an unmapped offset reads as zero.
  logic        sel_id;
  logic        sel_config;
  logic        sel_port_status;
  logic [31:0] config_word;
  logic [31:0] port_status_word;
  logic [31:0] gain_word;

  assign sel_id          = (addr == ADDR_ID);
  assign sel_config      = (addr == ADDR_CONFIG);
  assign sel_port_status = (addr == ADDR_PORT_STATUS);

  always_comb begin
    config_word                                   = '0;
    config_word[3:0]                              = 4'(NUM_PORTS);
    config_word[5:4]                              = 2'(MAX_VLAN);
    config_word[14:8]                             = 7'(TSQ_DEPTH);

    port_status_word                              = '0;
    port_status_word[NUM_PORTS-1:0]               = ready_sync;
    port_status_word[STATUS_PORTS_W+:NUM_PORTS]   = i_rx_locked;
    port_status_word[2*STATUS_PORTS_W+:NUM_PORTS] = rx_valid_r;

    gain_word                                     = '0;
    gain_word[KP_LSB+:SHIFT_W]                    = tf_cfg_r.kp_shift;
    gain_word[KI_LSB+:SHIFT_W]                    = tf_cfg_r.ki_shift;
  end

  assign read_data = ({32{sel_id}} & ID_VALUE) |
                     ({32{sel_config}} & config_word) |
                     ({32{sel_irq_status}} & 32'(irq_status_r)) |
                     ({32{sel_irq_enable}} & 32'(irq_enable_r)) |
                     ({32{sel_port_status}} & port_status_word) |
                     ({32{sel_rx_dropped}} & 32'(dropped_r)) |
                     ({32{sel_set_port}} & 32'(set_port_r)) |
                     ({32{sel_set_tx_latency}} & 32'(set_tx_latency_r)) |
                     ({32{sel_set_rx_latency}} & 32'(set_rx_latency_r)) |
                     ({32{sel_set_asymmetry}} & 32'(set_asym_r)) |
                     ({32{sel_set_tx_actions}} & 32'(set_tx_actions_r)) |
                     ({32{sel_set_rx_actions}} & 32'(set_rx_actions_r)) |
                     ({32{sel_set_commit}} & 32'(busy)) |
                     ({32{sel_tf_gain}} & gain_word) |
                     ({32{sel_tf_lock_bound}} & 32'(tf_cfg_r.lock_bound)) |
                     ({32{sel_tf_lock_count}} & 32'(tf_cfg_r.lock_count)) |
                     ({32{sel_phc}} & i_phc_rdata) |
                     ({32{sel_tsq}} & i_tsq_rdata) |
                     ({32{sel_event}} & i_event_rdata) |
                     ({32{sel_counter}} & row_value);

  assign mapped = sel_id | sel_config | sel_irq_status | sel_irq_enable | sel_port_status |
                  sel_rx_dropped | sel_shadow | sel_set_commit | sel_phc | sel_tsq | sel_event |
                  sel_counter;

  assign o_pready = i_rst_n;
  // Read data is valid only in the access phase of a read, so it is not
  // gated by the access. Unmapped offsets read as zero through the mux.
  assign o_prdata = read_data;
  assign o_pslverr = access & (~mapped | refused | (sel_phc & i_phc_err) |
                               (sel_tsq & i_tsq_err) | (sel_event & i_event_err));

  // Write word
  // Latch banks open in the cycle after their write, when PWDATA may already
  // carry the next transfer, so they take the data from this bank. Writes
  // are at least two cycles apart, so it holds through that cycle.
  logic [31:0] wdata_held;

  agr_bank #(
      .WIDTH(32)
  ) u_wdata_held (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_access),
      .i_d    (i_pwdata),
      .o_q    (wdata_held)
  );

  // sub-block requests
  always_comb begin
    o_phc_reg              = '0;
    o_phc_reg.wr           = write_access & strobe_ok & sel_phc;
    o_phc_reg.rd           = read_access & sel_phc;
    o_phc_reg.addr         = addr;
    o_phc_reg.wdata        = i_pwdata;
    o_phc_reg.wdata_held   = wdata_held;

    o_tsq_reg              = '0;
    o_tsq_reg.wr           = write_access & strobe_ok & sel_tsq;
    o_tsq_reg.rd           = read_access & sel_tsq;
    o_tsq_reg.addr         = addr;
    o_tsq_reg.wdata        = i_pwdata;
    o_tsq_reg.wdata_held   = wdata_held;

    o_event_reg            = '0;
    o_event_reg.wr         = write_access & strobe_ok & sel_event;
    o_event_reg.rd         = read_access & sel_event;
    o_event_reg.addr       = addr;
    o_event_reg.wdata      = i_pwdata;
    o_event_reg.wdata_held = wdata_held;
  end

  // ==========================================================================
  // Settings shadow and configuration
  // ==========================================================================
  // One latch bank per register, cleared by the core reset. A bank opens in
  // the cycle after its write and takes the word from wdata_held, which
  // holds it through that cycle because writes are two cycles apart. The
  // bank's own hold check compares the enable cycle with the next one, so it
  // is off here and a_write_word_held below checks the write word instead.
  agr_latch_bank #(
      .WIDTH     (PORT_W),
      .CHECK_HOLD(1'b0),
      .RESET     (1'b1)
  ) u_set_port (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_en & sel_set_port),
      .i_d    (wdata_held[PORT_W-1:0]),
      .o_q    (set_port_r)
  );

  agr_latch_bank #(
      .WIDTH     (LAT_W),
      .CHECK_HOLD(1'b0),
      .RESET     (1'b1)
  ) u_set_tx_latency (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_en & sel_set_tx_latency),
      .i_d    (wdata_held[LAT_W-1:0]),
      .o_q    (set_tx_latency_r)
  );

  agr_latch_bank #(
      .WIDTH     (LAT_W),
      .CHECK_HOLD(1'b0),
      .RESET     (1'b1)
  ) u_set_rx_latency (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_en & sel_set_rx_latency),
      .i_d    (wdata_held[LAT_W-1:0]),
      .o_q    (set_rx_latency_r)
  );

  agr_latch_bank #(
      .WIDTH     (ASYM_W),
      .CHECK_HOLD(1'b0),
      .RESET     (1'b1)
  ) u_set_asym (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_en & sel_set_asymmetry),
      .i_d    (wdata_held[ASYM_W-1:0]),
      .o_q    (set_asym_r)
  );

  agr_latch_bank #(
      .WIDTH     (ACTIONS_W),
      .CHECK_HOLD(1'b0),
      .RESET     (1'b1)
  ) u_set_tx_actions (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_en & sel_set_tx_actions),
      .i_d    (wdata_held[ACTIONS_W-1:0]),
      .o_q    (set_tx_actions_r)
  );

  agr_latch_bank #(
      .WIDTH     (ACTIONS_W),
      .CHECK_HOLD(1'b0),
      .RESET     (1'b1)
  ) u_set_rx_actions (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_en & sel_set_rx_actions),
      .i_d    (wdata_held[ACTIONS_W-1:0]),
      .o_q    (set_rx_actions_r)
  );

  agr_latch_bank #(
      .WIDTH     (IRQ_W),
      .CHECK_HOLD(1'b0),
      .RESET     (1'b1)
  ) u_irq_enable (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_en & sel_irq_enable),
      .i_d    (wdata_held[IRQ_W-1:0]),
      .o_q    (irq_enable_r)
  );

  // follower settings
  agr_latch_bank #(
      .WIDTH      (2 * SHIFT_W),
      .CHECK_HOLD (1'b0),
      .RESET      (1'b1),
      .RESET_VALUE({TF_CFG_RESET.kp_shift, TF_CFG_RESET.ki_shift})
  ) u_tf_gain (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_en & sel_tf_gain),
      .i_d    ({wdata_held[KP_LSB+:SHIFT_W], wdata_held[KI_LSB+:SHIFT_W]}),
      .o_q    ({tf_cfg_r.kp_shift, tf_cfg_r.ki_shift})
  );

  agr_latch_bank #(
      .WIDTH      (LOCK_W),
      .CHECK_HOLD (1'b0),
      .RESET      (1'b1),
      .RESET_VALUE(TF_CFG_RESET.lock_bound)
  ) u_tf_lock_bound (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_en & sel_tf_lock_bound),
      .i_d    (wdata_held[LOCK_W-1:0]),
      .o_q    (tf_cfg_r.lock_bound)
  );

  agr_latch_bank #(
      .WIDTH      (LOCK_W),
      .CHECK_HOLD (1'b0),
      .RESET      (1'b1),
      .RESET_VALUE(TF_CFG_RESET.lock_count)
  ) u_tf_lock_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (write_en & sel_tf_lock_count),
      .i_d    (wdata_held[LOCK_W-1:0]),
      .o_q    (tf_cfg_r.lock_count)
  );

  assign o_tf_cfg = tf_cfg_r;

  // ==========================================================================
  // Commit handshake
  // ==========================================================================
  logic                 go;
  logic                 ack_port;
  logic                 ready_port;
  logic                 timer_expired;
  logic                 accept;
  logic                 drop;
  logic [NUM_PORTS-1:0] accept_mask;
  logic [NUM_PORTS-1:0] drop_mask;
  logic [NUM_PORTS-1:0] ready_fall;

  assign go            = write_en & sel_set_commit & i_pwdata[0];
  assign ack_port      = |(ack_sync & port_mask);
  assign ready_port    = |(ready_sync & port_mask);
  assign timer_expired = (timer_r == '1);

  // Acknowledge counts only after the synchronized level has been seen low
  // during this request, because a late acknowledge of an earlier timed out
  // request can still be high when the next commit starts.
  always_comb begin
    commit_state_nxt = commit_state_r;
    ack_low_seen_nxt = ack_low_seen_r;
    req_nxt          = req_r;
    accept           = 1'b0;
    drop             = 1'b0;

    unique case (commit_state_r)
      COMMIT_IDLE: begin
        if (go) begin
          if (ready_port) begin
            commit_state_nxt = COMMIT_REQUEST;
            req_nxt          = port_mask;
            ack_low_seen_nxt = 1'b0;
          end else begin
            drop = 1'b1;
          end
        end
      end
      COMMIT_REQUEST: begin
        if (!ack_port) begin
          ack_low_seen_nxt = 1'b1;
        end
        if (ack_port && ack_low_seen_r) begin
          accept           = 1'b1;
          req_nxt          = '0;
          commit_state_nxt = COMMIT_RELEASE;
        end else if (!ready_port || timer_expired) begin
          drop = 1'b1;
        end
      end
      COMMIT_RELEASE: begin
        if (!ack_port || !ready_port) begin
          commit_state_nxt = COMMIT_IDLE;
        end else if (timer_expired) begin
          drop = 1'b1;
        end
      end
      default: commit_state_nxt = COMMIT_IDLE;
    endcase

    if (drop) begin
      req_nxt          = '0;
      commit_state_nxt = COMMIT_IDLE;
    end
  end

  assign accept_mask  = port_mask & {NUM_PORTS{accept}};
  assign drop_mask    = port_mask & {NUM_PORTS{drop}};
  assign ready_fall   = ready_prev_r & ~ready_sync;
  assign invalid_nxt  = (invalid_r & ~accept_mask) | drop_mask;
  assign rx_valid_nxt = (rx_valid_r | accept_mask) & ~drop_mask & ready_sync;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_state_r <= COMMIT_IDLE;
      ack_low_seen_r <= 1'b0;
      req_r          <= '0;
      invalid_r      <= '0;
      rx_valid_r     <= '0;
    end else begin
      commit_state_r <= commit_state_nxt;
      ack_low_seen_r <= ack_low_seen_nxt;
      req_r          <= req_nxt;
      invalid_r      <= invalid_nxt;
      rx_valid_r     <= rx_valid_nxt;
    end
  end

  // The timer counts the cycles of a commit from zero and is held at zero
  // while idle, which the core reset forces, so it needs no reset of its own.
  always_ff @(posedge i_clk) begin
    timer_r <= busy ? timer_r + 1'b1 : '0;
  end

  // The synchronizer holds the ready levels low through the core reset, which
  // lasts at least five cycles, so the previous levels need no reset of their
  // own and no fall is seen as the reset ends.
  always_ff @(posedge i_clk) begin
    ready_prev_r <= ready_sync;
  end

  // Egress sets
  // The latches take the shadow in the cycle after the GO write. Only an APB
  // write changes the shadow, and writes are two cycles apart, so it is held
  // through that cycle. Only the actions are cleared by the core reset:
  // latency and asymmetry are read only under an action that a commit loaded
  // with them, so they keep no reset.
  path_settings_t tx_shadow;

  assign tx_shadow = '{latency: set_tx_latency_r, asym: set_asym_r, actions: set_tx_actions_r};

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_tx_settings
    logic             load;
    logic [LAT_W-1:0] latency_n;

    assign load = go & port_mask[p];

    agr_latch_bank #(
        .WIDTH(ACTIONS_W),
        .RESET(1'b1)
    ) u_actions (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (load),
        .i_d    (tx_shadow.actions),
        .o_q    (tx_settings_r[p].actions)
    );

    agr_latch_bank #(
        .WIDTH(ASYM_W)
    ) u_asym (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (load),
        .i_d    (tx_shadow.asym),
        .o_q    (tx_settings_r[p].asym)
    );

    // The latency feeds the sample adders of the path, which need the whole
    // cycle, so it stays in flip-flops, loaded at the GO edge. A frame sampled
    // in the cycle after GO then reads the new latency from them and the new
    // actions and asymmetry through the open latches, so it never sees a
    // mixture. The flip-flops hold the inverse, so their outputs need no
    // inverter.
    agr_bank #(
        .WIDTH(LAT_W)
    ) u_latency (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (load),
        .i_d    (~tx_shadow.latency),
        .o_q    (latency_n)
    );

    assign tx_settings_r[p].latency = ~latency_n;
  end

  assign o_tx_settings = tx_settings_r;
  assign o_rx_cfg_req = req_r;
  assign o_rx_cfg_invalid = invalid_r;
  assign o_rx_cfg_data = '{
          latency: set_rx_latency_r,
          asym: set_asym_r,
          actions: set_rx_actions_r
      };

  // ==========================================================================
  // Crossings from the receive domains
  // ==========================================================================
  agr_sync #(
      .WIDTH (NUM_PORTS),
      .STAGES(ACK_STAGES)
  ) u_ack_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_rx_cfg_ack),
      .o_q    (ack_sync)
  );

  agr_sync #(
      .WIDTH (NUM_PORTS),
      .STAGES(READY_STAGES)
  ) u_ready_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_rx_ready),
      .o_q    (ready_sync)
  );

  agr_sync #(
      .WIDTH (NUM_PORTS * 3),
      .STAGES(TOGGLE_STAGES)
  ) u_toggle_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_rx_event_toggles),
      .o_q    (toggle_sync)
  );

  // ==========================================================================
  // Counters
  // ==========================================================================
  // The toggle baseline is retaken while the chains refill after a core
  // reset. The settle delay masks every change until then, so the previous
  // toggles need no reset. The receive side clears its toggles by its fourth
  // edge into a core reset, which a reset of five cycles puts ahead of the
  // first sample here, so only toggles left by a stopped receive clock can
  // differ from the reset value of the chains.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else begin
      settle_r <= {settle_r[SETTLE_W-2:0], 1'b1};
    end
  end

  always_ff @(posedge i_clk) begin
    toggle_prev_r <= toggle_sync;
  end

  logic [NUM_PORTS-1:0][COUNTER_KINDS-1:0] tx_hit;
  logic [NUM_PORTS-1:0][COUNTER_KINDS-1:0] rx_hit;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_hits
    logic [2:0] rx_change;

    // The toggles hold through a receive reset, so every change is an event.
    assign rx_change = (toggle_sync[p] ^ toggle_prev_r[p]) & {3{settle_r[SETTLE_W-1]}};

    // toggle bits follow the path_events_t packing
    assign tx_hit[p][KIND_EDITED] = i_tx_events[p].edited;
    assign tx_hit[p][KIND_SKIPPED] = i_tx_events[p].skipped;
    assign tx_hit[p][KIND_ERRORED] = i_tx_events[p].errored;
    assign rx_hit[p][KIND_EDITED] = rx_change[2];
    assign rx_hit[p][KIND_SKIPPED] = rx_change[1];
    assign rx_hit[p][KIND_ERRORED] = rx_change[0];
  end

  // The counters sit in a latch array. Every cycle a pointer visits one row:
  // it reads the row, adds the row's pending count and writes the sum back.
  // A counter read takes the read port in its access cycle, and the visit
  // waits for that cycle.
  localparam int BYTE_W = 8;
  localparam int UPPER_W = COUNTER_W - PENDING_W;
  localparam int UPPER_BYTES = (UPPER_W + BYTE_W - 1) / BYTE_W;

  logic                        counter_read;
  logic                        read_next;
  logic                        read_next_r;
  row_t                        read_row;
  logic                        visit;
  logic                        visit_last;
  logic                        unswept;
  counter_t                    row_word;
  pending_t                    visit_pending;
  logic     [     PENDING_W:0] low_sum;
  (* keep *)logic     [     UPPER_W-1:0] upper_ones;
  (* keep *)logic     [ UPPER_BYTES-1:0] byte_ones;
  logic     [     UPPER_W-1:0] upper_carry;
  counter_t                    visit_sum;
  pending_t [COUNTER_ROWS-1:0] pending_nxt;
  logic     [COUNTER_ROWS-1:0] pending_over;

  // The access cycle of a counter read is known from its setup phase, so
  // the choice between the read and the visit comes from a register, which
  // keeps the access decode off the path through the array and the adder.
  // The register follows the bus in reset as well, so an access held
  // through the reset reads its counter in the first cycle after it.
  assign read_next    = i_psel & ~i_pwrite & sel_counter & ~(i_penable & i_rst_n);
  assign counter_read = read_next_r;
  assign visit        = i_rst_n & ~counter_read;
  assign visit_last   = (32'(visit_row_r) == COUNTER_ROWS - 1);
  assign read_row     = counter_read ? counter_row : visit_row_r;

  always_ff @(posedge i_clk) begin
    read_next_r <= read_next;
  end

  // The array has no reset. The first pass after a core reset clears it: a
  // row that the pass has not reached reads as zero, and its visit adds the
  // pending count to zero, so events count from the first cycle.
  assign unswept   = clearing_r && (read_row >= visit_row_r);
  assign row_value = unswept ? '0 : row_word;

  // The pending count enters the low bits, and their carry reaches the upper
  // bits through a lookahead over bytes, so the sum fits the half cycle left
  // after a row's latches open. The byte terms are kept as built, because
  // synthesis otherwise chains them into one ripple.
  assign low_sum   = {1'b0, row_value[PENDING_W-1:0]} + {1'b0, visit_pending};

  always_comb begin
    for (int i = 0; i < UPPER_W; i++) begin
      // ones below bit i within its byte
      upper_ones[i] = 1'b1;
      for (int j = (i / BYTE_W) * BYTE_W; j < i; j++) begin
        upper_ones[i] = upper_ones[i] & row_value[PENDING_W+j];
      end
    end
    for (int b = 0; b < UPPER_BYTES; b++) begin
      byte_ones[b] = 1'b1;
      for (int j = b * BYTE_W; j < (b + 1) * BYTE_W && j < UPPER_W; j++) begin
        byte_ones[b] = byte_ones[b] & row_value[PENDING_W+j];
      end
    end
    for (int i = 0; i < UPPER_W; i++) begin
      logic carry;
      carry = low_sum[PENDING_W] & upper_ones[i];
      for (int b = 0; b < i / BYTE_W; b++) begin
        carry = carry & byte_ones[b];
      end
      upper_carry[i] = carry;
    end
  end

  assign visit_sum = {row_value[COUNTER_W-1:PENDING_W] ^ upper_carry, low_sum[PENDING_W-1:0]};

  // storage
  agr_ram #(
      .WIDTH(COUNTER_W),
      .DEPTH(COUNTER_ROWS)
  ) u_counters (
      .i_clk    (i_clk),
      .i_wr_en  (visit),
      .i_wr_addr(visit_row_r),
      .i_wr_data(visit_sum),
      .i_rd_addr(read_row),
      .o_rd_data(row_word)
  );

  // pending counts, cleared by their visit
  always_comb begin
    visit_pending = '0;
    for (int row = 0; row < COUNTER_ROWS; row++) begin
      if (32'(visit_row_r) == row) begin
        visit_pending = pending_r[row];
      end
    end
    for (int k = 0; k < COUNTER_KINDS; k++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [PENDING_W:0] count;
        int                 row;
        row               = k * NUM_PORTS + p;
        count             = (visit && 32'(visit_row_r) == row) ? '0 : {1'b0, pending_r[row]};
        count             = count + (PENDING_W + 1)'(tx_hit[p][k]) + (PENDING_W + 1)'(rx_hit[p][k]);
        pending_nxt[row]  = count[PENDING_W-1:0];
        pending_over[row] = count[PENDING_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visit_row_r <= '0;
      clearing_r  <= 1'b1;
      pending_r   <= '0;
    end else begin
      pending_r <= pending_nxt;
      if (visit) begin
        visit_row_r <= visit_last ? '0 : visit_row_r + 1'b1;
        clearing_r  <= clearing_r & ~visit_last;
      end
    end
  end

  // ==========================================================================
  // Status and interrupts
  // ==========================================================================
  logic [    IRQ_W-1:0] irq_set;
  logic [    IRQ_W-1:0] irq_clear;
  logic [NUM_PORTS-1:0] dropped_clear;

  always_comb begin
    irq_set                     = '0;
    irq_set[IRQ_COMMIT_DROP]    = drop | (|ready_fall);
    irq_set[IRQ_ORIGIN_NONZERO] = |i_origin_nonzero;
    irq_set[IRQ_STEP_DONE]      = i_step_pulse;
    irq_set[IRQ_TSQ_PUSH]       = i_tsq_push;
    irq_set[IRQ_TSQ_DROP]       = i_tsq_drop;
    irq_set[IRQ_STROBE_DISARM]  = i_strobe_disarm;
    irq_set[IRQ_LOCK_LOST]      = |i_lock_lost;
    irq_set[IRQ_PPS]            = i_pps_irq;
    irq_set[IRQ_EVENT]          = i_event_irq;
  end

  // a cause that fires in the cycle of its clear stays set
  assign irq_clear      = {IRQ_W{write_en & sel_irq_status}} & i_pwdata[IRQ_W-1:0];
  assign dropped_clear  = {NUM_PORTS{write_en & sel_rx_dropped}} & i_pwdata[NUM_PORTS-1:0];
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
  assign dropped_nxt    = (dropped_r & ~dropped_clear) | drop_mask | ready_fall;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      dropped_r    <= '0;
    end else begin
      irq_status_r <= irq_status_nxt;
      dropped_r    <= dropped_nxt;
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_pready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);

  // the write word holds through the cycle after each write
  a_write_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_access |=> !write_access);

  // A register bank opens in the cycle after its write and closes at the
  // edge that ends it. The write word carries the new value in that cycle
  // and does not change at the closing edge.
  a_write_word_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_en |=> wdata_held == $past(
      i_pwdata
  ));

  a_write_word_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_en |=> ##1 $stable(wdata_held));

  // the previous ready levels leave the reset low, as they would with a reset
  a_ready_prev_reset :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> ready_prev_r == '0);

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(req_r));

  a_request_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |req_r |=> $stable(o_rx_cfg_data));

  a_shadow_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy |=> $stable(
      {set_port_r, o_rx_cfg_data, set_tx_latency_r, set_tx_actions_r, tf_cfg_r}
  ));

  a_refused_no_effect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_access && refused |=> $stable(
      {set_port_r, o_rx_cfg_data, set_tx_latency_r, set_tx_actions_r, irq_enable_r, tx_settings_r}
  ));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    a_request_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_r[p] && !ack_sync[p] && !drop_mask[p] |=> req_r[p]);

    a_request_ends :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_r[p] && !req_nxt[p] |-> accept_mask[p] || drop_mask[p]);

    a_invalid_rise :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !invalid_r[p] && invalid_nxt[p] |-> drop_mask[p]);

    // the whole egress set is taken from the shadow of one cycle
    a_tx_settings_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        go && port_mask[p] |=> ##1 tx_settings_r[p] == $past(
        tx_shadow
    ));

    a_dropped_w1c :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dropped_r[p] && !dropped_clear[p] |=> dropped_r[p]);
  end

  // events of one path at least three cycles apart never fill a pending count
  a_pending_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_over == '0);

  a_visit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(visit_row_r) < COUNTER_ROWS);

  // a counter read never meets another in the next cycle, so a visit waits
  // at most one cycle in two
  a_read_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counter_read |=> visit);

  for (genvar i = 0; i < IRQ_W; i++) begin : g_irq_checks
    a_irq_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        irq_status_r[i] && !irq_clear[i] |=> irq_status_r[i]);

    a_irq_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        irq_clear[i] && !irq_set[i] |=> !irq_status_r[i]);

    a_irq_set :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) irq_set[i] |=> irq_status_r[i]);
  end
`endif

endmodule
