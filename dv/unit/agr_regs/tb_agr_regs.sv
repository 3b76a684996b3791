// ============================================================================
// tb_agr_regs.sv: register file, commit and counter testbench
// ============================================================================
module tb_agr_regs #(
    parameter int NUM_PORTS = 4
);
  import agr_pkg::*;

  localparam int MAX_VLAN = 2;
  localparam int TSQ_DEPTH = 32;

  localparam int CORE_HALF = 1280;
  localparam int RX_HALF_SLOW = 1535;
  localparam int COMMIT_LIMIT = 256;
  localparam int RX_RESET_MIN = 5;
  // events of one path at least three cycles of its clock apart
  localparam int EVENT_GAP = 2;

  // ==========================================================================
  // Register map as the testbench knows it
  // ==========================================================================
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CONFIG = 12'h004;
  localparam logic [11:0] IRQ_STATUS = 12'h008;
  localparam logic [11:0] IRQ_ENABLE = 12'h00C;
  localparam logic [11:0] PORT_STATUS = 12'h010;
  localparam logic [11:0] RX_DROPPED = 12'h014;
  localparam logic [11:0] SET_PORT = 12'h020;
  localparam logic [11:0] SET_TX_LATENCY = 12'h024;
  localparam logic [11:0] SET_RX_LATENCY = 12'h028;
  localparam logic [11:0] SET_ASYMMETRY = 12'h02C;
  localparam logic [11:0] SET_TX_ACTIONS = 12'h030;
  localparam logic [11:0] SET_RX_ACTIONS = 12'h034;
  localparam logic [11:0] SET_COMMIT = 12'h038;
  localparam logic [11:0] PHC_CMD = 12'h100;
  localparam logic [11:0] PHC_INCR_FRAC = 12'h108;
  localparam logic [11:0] TF_GAIN = 12'h140;
  localparam logic [11:0] TF_LOCK_BOUND = 12'h144;
  localparam logic [11:0] TF_LOCK_COUNT = 12'h148;
  localparam logic [11:0] TSQ_TAG = 12'h184;
  localparam logic [11:0] CNT_BASE = 12'h400;

  localparam logic [31:0] ALL_READY = 32'((1 << NUM_PORTS) - 1);

  localparam int IRQ_COMMIT_DROP = 0;
  localparam int IRQ_ORIGIN_NONZERO = 1;
  localparam int IRQ_STEP_DONE = 2;

  typedef enum int {
    KIND_RO,
    KIND_RW,
    KIND_W1C,
    KIND_WO,
    KIND_STUB,
    KIND_POP,
    KIND_COMMIT,
    KIND_ASYM
  } access_e;

  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset;
    access_e     kind;
    logic [31:0] mask;
  } reg_entry_t;

  reg_entry_t                           reg_table         [$];
  int                                   seed;

  // ==========================================================================
  // Clocks, resets and the design
  // ==========================================================================
  logic                                 clk;
  logic                                 rst_n;
  logic                                 rx_clk_base;
  logic           [ NUM_PORTS-1:0]      rx_clk_en;
  logic           [ NUM_PORTS-1:0]      rx_clk;
  logic           [ NUM_PORTS-1:0]      rx_rst_n;

  logic                                 psel;
  logic                                 penable;
  logic                                 pwrite;
  logic           [REG_ADDR_W-1:0]      paddr;
  logic           [          31:0]      pwdata;
  logic           [           3:0]      pstrb;
  logic                                 pready;
  logic           [          31:0]      prdata;
  logic                                 pslverr;

  reg_req_t                             phc_reg;
  logic           [          31:0]      phc_rdata;
  logic                                 phc_err;

  path_settings_t [ NUM_PORTS-1:0]      tx_settings;
  logic           [ NUM_PORTS-1:0]      cfg_req;
  logic           [ NUM_PORTS-1:0]      cfg_invalid;
  path_settings_t                       cfg_data;
  logic           [ NUM_PORTS-1:0]      cfg_ack;
  logic           [ NUM_PORTS-1:0]      rx_ready;
  path_events_t   [ NUM_PORTS-1:0]      tx_events;
  path_events_t   [ NUM_PORTS-1:0]      rx_events;
  logic           [ NUM_PORTS-1:0][2:0] rx_toggles;
  logic           [ NUM_PORTS-1:0]      origin_nonzero;
  logic                                 step_pulse;
  logic                                 irq;
  path_settings_t [ NUM_PORTS-1:0]      rx_settings;
  logic           [ NUM_PORTS-1:0]      rx_settings_valid;
  tf_cfg_t        [ NUM_PORTS-1:0]      rx_tf_cfg;
  logic           [ NUM_PORTS-1:0]      rx_core_rst_n;
  logic           [ NUM_PORTS-1:0]      rx_ready_late;
  logic           [ NUM_PORTS-1:0][2:0] rx_toggles_late;

  initial begin
    clk = 1'b0;
    forever #(CORE_HALF) clk = ~clk;
  end

  // Odd seeds run the receive clocks 20 % slower than the core. Even seeds
  // run them within 0.1 % of the core, where the crossings have the least
  // margin, with a start phase that depends on the seed.
  // The reset sweep runs them at the nominal rate with an offset in ppm,
  // carried as a fraction of a time unit per half period, and moves their
  // phase by stretching one low phase.
  localparam int PPM_SCALE = 1_000_000;

  int   rx_half;
  logic rx_sweep;
  int   rx_ppm;
  int   rx_stretch;

  initial begin
    int clock_seed;
    int drift;
    int delay;
    if (!$value$plusargs("seed=%d", clock_seed)) clock_seed = 1;
    rx_clk_base = 1'b0;
    rx_sweep    = 1'b0;
    rx_ppm      = 0;
    rx_stretch  = 0;
    drift       = 0;
    if (clock_seed % 2 == 1) begin
      rx_half = RX_HALF_SLOW;
    end else begin
      rx_half = CORE_HALF - 1 + clock_seed % 3;
      #((clock_seed * 397) % (2 * CORE_HALF));
    end
    forever begin
      delay = rx_half;
      if (rx_sweep) begin
        delay = CORE_HALF;
        drift += rx_ppm * CORE_HALF;
        while (drift >= PPM_SCALE) begin
          delay++;
          drift -= PPM_SCALE;
        end
        while (drift <= -PPM_SCALE) begin
          delay--;
          drift += PPM_SCALE;
        end
        if (rx_clk_base == 1'b0 && rx_stretch != 0) begin
          delay += rx_stretch;
          rx_stretch = 0;
        end
      end
      #(delay) rx_clk_base = ~rx_clk_base;
    end
  end

  // enables change only while the base clock is low, so no clock glitches
  assign rx_clk = {NUM_PORTS{rx_clk_base}} & rx_clk_en;

  // queue and event stand-ins: an empty queue, and registers that read zero
  tf_cfg_t  tf_cfg;
  reg_req_t tsq_reg;
  reg_req_t event_reg;
  logic     tsq_empty_read;

  assign tsq_empty_read = tsq_reg.rd && (tsq_reg.addr == TSQ_TAG);

  agr_regs #(
      .NUM_PORTS(NUM_PORTS),
      .MAX_VLAN (MAX_VLAN),
      .TSQ_DEPTH(TSQ_DEPTH)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_psel            (psel),
      .i_penable         (penable),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .i_pstrb           (pstrb),
      .i_pprot           (3'b000),
      .o_pready          (pready),
      .o_prdata          (prdata),
      .o_pslverr         (pslverr),
      .o_phc_reg         (phc_reg),
      .i_phc_rdata       (phc_rdata),
      .i_phc_err         (phc_err),
      .o_tx_settings     (tx_settings),
      .o_rx_cfg_req      (cfg_req),
      .o_rx_cfg_invalid  (cfg_invalid),
      .o_rx_cfg_data     (cfg_data),
      .i_rx_cfg_ack      (cfg_ack),
      .i_rx_ready        (rx_ready_late),
      .i_tx_events       (tx_events),
      .i_rx_event_toggles(rx_toggles_late),
      .i_origin_nonzero  (origin_nonzero),
      .i_step_pulse      (step_pulse),
      .o_tf_cfg          (tf_cfg),
      .i_rx_locked       ('0),
      .i_lock_lost       ('0),
      .o_tsq_reg         (tsq_reg),
      .i_tsq_rdata       ('0),
      .i_tsq_err         (tsq_empty_read),
      .i_tsq_push        (1'b0),
      .i_tsq_drop        (1'b0),
      .o_event_reg       (event_reg),
      .i_event_rdata     ('0),
      .i_event_err       (1'b0),
      .i_pps_irq         (1'b0),
      .i_strobe_disarm   (1'b0),
      .i_event_irq       (1'b0),
      .o_irq             (irq)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rx
    agr_rxcfg u_rxcfg (
        .i_clk           (rx_clk[p]),
        .i_rst_n         (rx_rst_n[p]),
        .i_core_rst_n    (rst_n),
        .i_cfg_req       (cfg_req[p]),
        .i_cfg_invalid   (cfg_invalid[p]),
        .i_cfg_data      (cfg_data),
        .i_tf_cfg        (tf_cfg),
        .o_cfg_ack       (cfg_ack[p]),
        .o_ready         (rx_ready[p]),
        .o_core_rst_n    (rx_core_rst_n[p]),
        .o_settings      (rx_settings[p]),
        .o_settings_valid(rx_settings_valid[p]),
        .o_tf_cfg        (rx_tf_cfg[p]),
        .o_kp_copy       (),
        .i_events        (rx_events[p]),
        .o_event_toggles (rx_toggles[p])
    );
  end

  // ==========================================================================
  // PHC register stand-in
  // ==========================================================================
  logic [31:0] phc_incr_frac;
  logic [ 1:0] phc_incr_ns;
  logic [15:0] phc_sec_hi;
  logic [31:0] phc_sec_lo;
  logic [29:0] phc_nsec;
  logic [31:0] phc_slew_total;
  logic [30:0] phc_slew_rate;
  int          phc_write_count;
  int          phc_read_count;

  always_comb begin
    phc_rdata = '0;
    phc_err   = 1'b0;
    case (phc_reg.addr)
      12'h108: phc_rdata = phc_incr_frac;
      12'h10C: phc_rdata = 32'(phc_incr_ns);
      12'h110: phc_rdata = 32'(phc_sec_hi);
      12'h114: phc_rdata = phc_sec_lo;
      12'h118: phc_rdata = 32'(phc_nsec);
      12'h124: phc_rdata = phc_slew_total;
      12'h128: phc_rdata = 32'(phc_slew_rate);
      default: phc_rdata = '0;
    endcase
    // more than one command bit is refused
    if (phc_reg.wr && phc_reg.addr == PHC_CMD && !$onehot0(phc_reg.wdata[3:0])) begin
      phc_err = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phc_incr_frac   <= 32'h8F5C_28F6;
      phc_incr_ns     <= 2'd2;
      phc_sec_hi      <= '0;
      phc_sec_lo      <= '0;
      phc_nsec        <= '0;
      phc_slew_total  <= '0;
      phc_slew_rate   <= '0;
      phc_write_count <= 0;
      phc_read_count  <= 0;
    end else begin
      if (phc_reg.rd) begin
        phc_read_count <= phc_read_count + 1;
      end
      if (phc_reg.wr && !phc_err) begin
        phc_write_count <= phc_write_count + 1;
        case (phc_reg.addr)
          12'h108: phc_incr_frac <= phc_reg.wdata;
          12'h10C: phc_incr_ns <= phc_reg.wdata[1:0];
          12'h110: phc_sec_hi <= phc_reg.wdata[15:0];
          12'h114: phc_sec_lo <= phc_reg.wdata;
          12'h118: phc_nsec <= phc_reg.wdata[29:0];
          12'h124: phc_slew_total <= phc_reg.wdata;
          12'h128: phc_slew_rate <= phc_reg.wdata[30:0];
          default: ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  int unsigned rand_state;

  function automatic logic [31:0] random32();
    rand_state = rand_state ^ (rand_state << 13);
    rand_state = rand_state ^ (rand_state >> 17);
    rand_state = rand_state ^ (rand_state << 5);
    return rand_state;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return random32() % limit;
  endfunction

  // ==========================================================================
  // Crossing uncertainty
  // ==========================================================================
  // Every bit of the ready level and the toggles reaches the core after its
  // own random delay below one core cycle, so its first synchronizer stage
  // can take it one edge later than a bit that changed with it. The limit
  // stays below the shortest receive period to keep the changes in order.
  localparam int CROSS_DELAY_MAX = 2 * CORE_HALF - 8;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_cross
    always @(rx_ready[p]) begin
      #(random_below(CROSS_DELAY_MAX)) rx_ready_late[p] <= rx_ready[p];
    end

    for (genvar b = 0; b < 3; b++) begin : g_bit
      always @(rx_toggles[p][b]) begin
        #(random_below(CROSS_DELAY_MAX)) rx_toggles_late[p][b] <= rx_toggles[p][b];
      end
    end
  end

  // ==========================================================================
  // Bus functional tasks
  // ==========================================================================
  // core cycle n follows the n-th rising edge
  int unsigned core_cycle;
  int unsigned access_cycle;

  initial core_cycle = 0;
  always @(posedge clk) core_cycle <= core_cycle + 1;

  task automatic fail(input string message);
    $fatal(1, "FAIL at %0t: %s", $time, message);
  endtask

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strobe, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strobe : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (!pready) begin
      if (rst_n) fail("PREADY low outside core reset");
      @(negedge clk);
      #1;
    end
    rdata        = prdata;
    err          = pslverr;
    access_cycle = core_cycle;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic        err;
    apb(1'b1, addr, data, 4'hF, rdata, err);
    if (err) fail($sformatf("write 0x%03x = 0x%08x refused", addr, data));
  endtask

  task automatic write_refused(input logic [11:0] addr, input logic [31:0] data,
                               input logic [3:0] strobe);
    logic [31:0] rdata;
    logic        err;
    apb(1'b1, addr, data, strobe, rdata, err);
    if (!err) fail($sformatf("write 0x%03x = 0x%08x not refused", addr, data));
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err) fail($sformatf("read 0x%03x refused", addr));
  endtask

  task automatic read_check(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    read(addr, data);
    if (data !== expected) begin
      fail($sformatf("read 0x%03x = 0x%08x, expected 0x%08x", addr, data, expected));
    end
  endtask

  task automatic read_refused(input logic [11:0] addr);
    logic [31:0] data;
    logic        err;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
    if (!err) fail($sformatf("read 0x%03x not refused", addr));
    if (data !== 32'h0) fail($sformatf("refused read 0x%03x returned 0x%08x", addr, data));
  endtask

  // ==========================================================================
  // Settings model
  // ==========================================================================
  typedef struct packed {
    latency_t tx_latency;
    latency_t rx_latency;
    asym_t    asym;
    logic [15:0] tx_actions;
    logic [15:0] rx_actions;
  } shadow_t;

  shadow_t        shadow;
  path_settings_t expected_tx [NUM_PORTS];
  logic           tx_loaded   [NUM_PORTS];
  path_settings_t confirmed_rx[NUM_PORTS];
  path_settings_t pending_rx  [NUM_PORTS];
  logic           confirmed_ok[NUM_PORTS];
  logic           pending_ok  [NUM_PORTS];

  // follower settings: the registers as written, and as each commit carries
  // them, with bits 7:0 of the bound and count dropped and the shifts raised
  // to their minimum of 3 and 10
  tf_cfg_t        tf_model;
  tf_cfg_t        confirmed_tf[NUM_PORTS];
  tf_cfg_t        pending_tf  [NUM_PORTS];

  function automatic tf_cfg_t tf_used(input tf_cfg_t value);
    tf_cfg_t result;
    result = value;
    result.lock_bound[7:0] = '0;
    result.lock_count[7:0] = '0;
    if (result.kp_shift < 5'd3) result.kp_shift = 5'd3;
    if (result.ki_shift < 5'd10) result.ki_shift = 5'd10;
    return result;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tf_model = TF_CFG_RESET;
    end else if (psel && penable && pready && pwrite && !pslverr && pstrb == 4'hF) begin
      if (paddr == TF_GAIN) begin
        tf_model.kp_shift = pwdata[4:0];
        tf_model.ki_shift = pwdata[12:8];
      end
      if (paddr == TF_LOCK_BOUND) tf_model.lock_bound = pwdata[15:0];
      if (paddr == TF_LOCK_COUNT) tf_model.lock_count = pwdata[15:0];
    end
  end

  function automatic path_settings_t tx_part(input shadow_t value);
    path_settings_t result;
    result.latency = value.tx_latency;
    result.asym    = value.asym;
    result.actions = value.tx_actions;
    return result;
  endfunction

  function automatic path_settings_t rx_part(input shadow_t value);
    path_settings_t result;
    result.latency = value.rx_latency;
    result.asym    = value.asym;
    result.actions = value.rx_actions;
    return result;
  endfunction

  function automatic shadow_t random_shadow();
    shadow_t value;
    value.tx_latency = LAT_W'(random32());
    value.rx_latency = LAT_W'(random32());
    value.asym       = ASYM_W'(random32());
    value.tx_actions = 16'(random32());
    value.rx_actions = 16'(random32());
    return value;
  endfunction

  task automatic write_shadow(input int port, input shadow_t value);
    write_ok(SET_PORT, 32'(port));
    write_ok(SET_TX_LATENCY, 32'(value.tx_latency));
    write_ok(SET_RX_LATENCY, 32'(value.rx_latency));
    write_ok(SET_ASYMMETRY, {4'hA, value.asym});
    write_ok(SET_TX_ACTIONS, {16'h5A5A, value.tx_actions});
    write_ok(SET_RX_ACTIONS, {16'hA5A5, value.rx_actions});
    shadow = value;
  endtask

  task automatic start_commit(input int port);
    pending_rx[port] = rx_part(shadow);
    pending_tf[port] = tf_used(tf_model);
    pending_ok[port] = 1'b1;
    write_ok(SET_COMMIT, 32'h1);
    expected_tx[port] = tx_part(shadow);
    tx_loaded[port]   = 1'b1;
  endtask

  task automatic wait_idle(output int reads);
    logic [31:0] data;
    reads = 0;
    do begin
      read(SET_COMMIT, data);
      reads++;
      if (reads > 400) fail("commit never finished");
    end while (data[0]);
  endtask

  task automatic rx_cycles(input int count);
    repeat (count) @(posedge rx_clk_base);
  endtask

  // expected state after a core reset
  task automatic core_reset_model();
    for (int p = 0; p < NUM_PORTS; p++) begin
      expected_tx[p]  = SETTINGS_RESET;
      tx_loaded[p]    = 1'b0;
      confirmed_ok[p] = 1'b0;
      pending_ok[p]   = 1'b0;
    end
  endtask

  // The core reset clears the egress actions. Latency and asymmetry are
  // known only after a commit to the port.
  task automatic check_tx_sets();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (tx_settings[p].actions !== expected_tx[p].actions ||
          (tx_loaded[p] && tx_settings[p] !== expected_tx[p])) begin
        fail($sformatf("egress set %0d is %h, expected %h", p, tx_settings[p], expected_tx[p]));
      end
    end
  endtask

  task automatic check_rx_valid(input int port, input logic valid);
    if (rx_settings_valid[port] !== valid) begin
      fail($sformatf(
           "port %0d ingress valid is %b, expected %b", port, rx_settings_valid[port], valid));
    end
    if (valid && rx_settings[port] !== confirmed_rx[port]) begin
      fail($sformatf(
           "port %0d ingress set %h, expected %h", port, rx_settings[port], confirmed_rx[port]));
    end
  endtask

  // commit that must complete on a live port
  task automatic commit_live(input int port, input shadow_t value);
    logic [31:0] data;
    int          reads;
    write_shadow(port, value);
    start_commit(port);
    wait_idle(reads);
    confirmed_rx[port] = pending_rx[port];
    confirmed_tf[port] = pending_tf[port];
    confirmed_ok[port] = 1'b1;
    read(RX_DROPPED, data);
    if (data[port]) fail($sformatf("live commit to port %0d dropped", port));
    rx_cycles(6);
    check_tx_sets();
    check_rx_valid(port, 1'b1);
    if (cfg_invalid[port]) fail("invalid level still set after a completed commit");
  endtask

  // length of the last completed request per port
  int request_count[NUM_PORTS];
  int request_run  [NUM_PORTS];

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (cfg_req[p] === 1'b1) begin
        request_count[p]++;
      end else if (request_count[p] != 0) begin
        request_run[p]   = request_count[p];
        request_count[p] = 0;
      end
    end
  end

  // Any valid ingress set must be one the testbench committed, with the
  // follower settings of the same commit. While the set is not valid the
  // follower runs on the reset values.
  // The core reset reaches a receive domain through its synchronizer, so the
  // settings of before the reset may show valid for four receive cycles.
  localparam int CORE_RESET_CROSSING = 4;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rx_monitor
    logic [CORE_RESET_CROSSING-1:0] core_rst_seen = '0;

    always @(posedge rx_clk[p]) begin
      core_rst_seen <= {core_rst_seen[CORE_RESET_CROSSING-2:0], rst_n === 1'b1};
      if (rx_settings_valid[p] === 1'b1 && rx_rst_n[p] === 1'b1 && &core_rst_seen) begin
        if (!((confirmed_ok[p] && rx_settings[p] === confirmed_rx[p] &&
               rx_tf_cfg[p] === confirmed_tf[p]) ||
              (pending_ok[p] && rx_settings[p] === pending_rx[p] &&
               rx_tf_cfg[p] === pending_tf[p]))) begin
          fail($sformatf("port %0d valid with uncommitted settings %h, follower %h", p,
                         rx_settings[p], rx_tf_cfg[p]));
        end
      end
      if (rx_settings_valid[p] === 1'b0 && rx_rst_n[p] === 1'b1 &&
          rx_tf_cfg[p] !== tf_used(TF_CFG_RESET)) begin
        fail($sformatf("port %0d follower settings %h without valid settings", p, rx_tf_cfg[p]));
      end
    end
  end

  // ==========================================================================
  // Event traffic and counter model
  // ==========================================================================
  logic                        tx_traffic;
  logic        [NUM_PORTS-1:0] rx_traffic;
  logic                        rx_burst;
  logic        [NUM_PORTS-1:0] rx_counted;
  logic        [NUM_PORTS-1:0] rx_forced;
  logic        [NUM_PORTS-1:0] rx_forced_done;
  int unsigned                 expected_count [NUM_PORTS][3];

  // register order: edited, skipped, errored
  function automatic logic [2:0] event_bits(input path_events_t value);
    return {value.errored, value.skipped, value.edited};
  endfunction

  function automatic path_events_t kind_event(input int kind);
    path_events_t value;
    value.edited  = (kind == 0);
    value.skipped = (kind == 1);
    value.errored = (kind == 2);
    return value;
  endfunction

  // An egress path gives at most one event per frame. In a burst every kind
  // of every port fires at once, at the shortest spacing, so that every
  // counter meets events from both directions in the same cycles.
  logic tx_burst;
  logic tx_single;
  int   tx_single_port;
  int   tx_single_kind;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_tx_traffic
    int gap;

    always @(negedge clk) begin
      if (tx_single && tx_single_port == p) begin
        tx_events[p] <= kind_event(tx_single_kind);
      end else if (gap > 0) begin
        gap <= gap - 1;
        tx_events[p] <= '0;
      end else if (tx_burst) begin
        gap <= EVENT_GAP;
        tx_events[p] <= '1;
      end else if (tx_traffic && random_below(2) == 0) begin
        gap <= EVENT_GAP + random_below(3);
        tx_events[p] <= path_events_t'(3'b001 << random_below(3));
      end else begin
        tx_events[p] <= '0;
      end
    end
  end

  // model counts at each rising edge, kept for the bounds of reads in traffic
  localparam int HISTORY = 256;

  int unsigned count_history[HISTORY][NUM_PORTS][3];
  int unsigned reset_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int k = 0; k < 3; k++) expected_count[p][k] = 0;
      end
      reset_cycle = core_cycle;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [2:0] bits;
        bits = event_bits(tx_events[p]);
        for (int k = 0; k < 3; k++) expected_count[p][k] += 32'(bits[k]);
      end
    end
    count_history[(core_cycle+1)%HISTORY] = expected_count;
  end

  // An ingress path gives at most one event per frame, so events of one port
  // are kept at least a minimum frame apart. A forced event comes at the
  // first cycle that spacing allows. Like a path, the stand-in gives no event
  // from the first edge that samples its receive reset low until an edge
  // samples it high, while the event of the cycle that this first edge ends
  // belongs to a frame that left whole and is counted.
  logic [NUM_PORTS-1:0] rx_in_reset;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rx_traffic
    int gap;

    always @(posedge rx_clk[p]) begin
      rx_in_reset[p] <= !rx_rst_n[p];
    end

    always @(negedge rx_clk_base) begin
      if (rx_in_reset[p] !== 1'b0) begin
        gap <= 0;
        rx_events[p] <= '0;
      end else if (gap > 0) begin
        gap <= gap - 1;
        rx_events[p] <= '0;
      end else if (rx_burst) begin
        gap <= EVENT_GAP;
        rx_events[p] <= '1;
      end else if (rx_forced[p] || (rx_traffic[p] && random_below(3) == 0)) begin
        gap <= EVENT_GAP;
        rx_events[p] <= path_events_t'(3'b001 << random_below(3));
        rx_forced_done[p] <= rx_forced[p];
      end else begin
        rx_events[p] <= '0;
      end
    end

    always @(posedge rx_clk[p]) begin
      if (rx_counted[p]) begin
        logic [2:0] bits;
        bits = event_bits(rx_events[p]);
        for (int k = 0; k < 3; k++) expected_count[p][k] += 32'(bits[k]);
      end
    end
  end

  // An egress event shows in a counter read whose access cycle starts
  // 3 * NUM_PORTS + 1 cycles after the event when no counter read comes in
  // between, and 6 * NUM_PORTS + 1 cycles after it in every case. An ingress
  // event first needs up to five core cycles to cross.
  localparam int COUNT_DELAY_IDLE = 3 * NUM_PORTS + 1;
  localparam int COUNT_DELAY = 6 * NUM_PORTS + 1;
  localparam int CROSS_CYCLES = 5;

  function automatic logic [11:0] counter_addr(input int port, input int kind);
    return CNT_BASE + 12'(16 * port + 4 * kind);
  endfunction

  task automatic check_counters();
    repeat (COUNT_DELAY + CROSS_CYCLES) @(negedge clk);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < 3; k++) begin
        read_check(counter_addr(p, k), expected_count[p][k]);
      end
    end
  endtask

  // A read in traffic returns at least the model count of COUNT_DELAY cycles
  // and a crossing before its access cycle, and never more than the count at
  // its access cycle. Counts from before the last core reset are not kept.
  task automatic read_counter_in_traffic(input int port, input int kind);
    logic [31:0] value;
    int unsigned lag;
    int unsigned low;
    int unsigned high;
    read(counter_addr(port, kind), value);
    high = count_history[access_cycle%HISTORY][port][kind];
    lag  = COUNT_DELAY + CROSS_CYCLES;
    low  = 0;
    if (access_cycle >= reset_cycle + lag + 1) begin
      low = count_history[(access_cycle-lag)%HISTORY][port][kind];
    end
    if (value < low || value > high) begin
      fail($sformatf(
           "counter 0x%03x read %0d in cycle %0d, expected %0d to %0d",
           counter_addr(
               port, kind
           ),
           value,
           access_cycle,
           low,
           high
           ));
    end
  endtask

  // ==========================================================================
  // Register table
  // ==========================================================================
  function automatic logic [31:0] config_value();
    return 32'(NUM_PORTS) | (32'(MAX_VLAN) << 4) | (32'(TSQ_DEPTH) << 8);
  endfunction

  task automatic add_reg(input logic [11:0] addr, input logic [31:0] reset, input access_e kind,
                         input logic [31:0] mask);
    reg_entry_t entry;
    entry.addr  = addr;
    entry.reset = reset;
    entry.kind  = kind;
    entry.mask  = mask;
    reg_table.push_back(entry);
  endtask

  task automatic build_table();
    add_reg(ID, 32'h4147_5231, KIND_RO, '0);
    add_reg(CONFIG, config_value(), KIND_RO, '0);
    add_reg(IRQ_STATUS, '0, KIND_W1C, '0);
    add_reg(IRQ_ENABLE, '0, KIND_RW, 32'h0000_01FF);
    add_reg(PORT_STATUS, 32'(rx_rst_n), KIND_RO, '0);
    add_reg(RX_DROPPED, '0, KIND_W1C, '0);
    add_reg(SET_PORT, '0, KIND_RW, 32'h0000_0007);
    add_reg(SET_TX_LATENCY, '0, KIND_RW, 32'h00FF_FFFF);
    add_reg(SET_RX_LATENCY, '0, KIND_RW, 32'h00FF_FFFF);
    add_reg(SET_ASYMMETRY, '0, KIND_ASYM, 32'h0FFF_FFFF);
    add_reg(SET_TX_ACTIONS, '0, KIND_RW, 32'h0000_FFFF);
    add_reg(SET_RX_ACTIONS, '0, KIND_RW, 32'h0000_FFFF);
    add_reg(SET_COMMIT, '0, KIND_COMMIT, '0);
    // PHC block through the stand-in
    add_reg(12'h100, '0, KIND_WO, '0);
    add_reg(12'h104, '0, KIND_RO, '0);
    add_reg(12'h108, 32'h8F5C_28F6, KIND_RW, 32'hFFFF_FFFF);
    add_reg(12'h10C, 32'h0000_0002, KIND_RW, 32'h0000_0003);
    add_reg(12'h110, '0, KIND_RW, 32'h0000_FFFF);
    add_reg(12'h114, '0, KIND_RW, 32'hFFFF_FFFF);
    add_reg(12'h118, '0, KIND_RW, 32'h3FFF_FFFF);
    add_reg(12'h11C, '0, KIND_RO, '0);
    add_reg(12'h120, '0, KIND_RO, '0);
    add_reg(12'h124, '0, KIND_RW, 32'hFFFF_FFFF);
    add_reg(12'h128, '0, KIND_RW, 32'h7FFF_FFFF);
    // follower settings
    add_reg(12'h140, 32'h0000_0E06, KIND_RW, 32'h0000_1F1F);
    add_reg(12'h144, 32'h0000_8000, KIND_RW, 32'h0000_FFFF);
    add_reg(12'h148, 32'h0000_1000, KIND_RW, 32'h0000_FFFF);
    // queue and event blocks through their stand-ins
    add_reg(12'h180, '0, KIND_STUB, '0);
    add_reg(TSQ_TAG, '0, KIND_POP, '0);
    add_reg(12'h188, '0, KIND_STUB, '0);
    add_reg(12'h18C, '0, KIND_STUB, '0);
    add_reg(12'h1C0, '0, KIND_STUB, '0);
    add_reg(12'h1C4, '0, KIND_STUB, '0);
    add_reg(12'h1C8, '0, KIND_STUB, '0);
    add_reg(12'h1CC, '0, KIND_STUB, '0);
    add_reg(12'h1D0, '0, KIND_STUB, '0);
    add_reg(12'h1D4, '0, KIND_STUB, '0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < 3; k++) add_reg(CNT_BASE + 12'(16 * p + 4 * k), '0, KIND_RO, '0);
    end
  endtask

  task automatic check_reset_values();
    foreach (reg_table[i]) begin
      if (reg_table[i].kind == KIND_POP) begin
        read_refused(reg_table[i].addr);
      end else begin
        read_check(reg_table[i].addr, reg_table[i].reset);
      end
    end
  endtask

  task automatic check_access_types();
    logic [31:0] value;
    logic [31:0] old_value;
    foreach (reg_table[i]) begin
      value = random32();
      case (reg_table[i].kind)
        KIND_RW: begin
          write_ok(reg_table[i].addr, value);
          read_check(reg_table[i].addr, value & reg_table[i].mask);
          write_ok(reg_table[i].addr, ~value);
          read_check(reg_table[i].addr, ~value & reg_table[i].mask);
        end
        KIND_ASYM: begin
          write_ok(reg_table[i].addr, value);
          read_check(reg_table[i].addr, {{4{value[27]}}, value[27:0]});
          write_ok(reg_table[i].addr, value ^ 32'h0800_0000);
          read_check(reg_table[i].addr, {{4{~value[27]}}, value[27:0] ^ 28'h800_0000});
        end
        KIND_RO: begin
          read(reg_table[i].addr, old_value);
          write_ok(reg_table[i].addr, value);
          read_check(reg_table[i].addr, old_value);
        end
        KIND_STUB: begin
          write_ok(reg_table[i].addr, value);
          read_check(reg_table[i].addr, reg_table[i].reset);
          write_ok(reg_table[i].addr, ~value);
          read_check(reg_table[i].addr, reg_table[i].reset);
        end
        KIND_WO: begin
          write_ok(reg_table[i].addr, 32'h0);
          read_check(reg_table[i].addr, 32'h0);
        end
        KIND_W1C: begin
          write_ok(reg_table[i].addr, 32'hFFFF_FFFF);
          read_check(reg_table[i].addr, 32'h0);
        end
        KIND_POP: begin
          write_ok(reg_table[i].addr, value);
          read_refused(reg_table[i].addr);
        end
        KIND_COMMIT: begin
          write_ok(reg_table[i].addr, 32'hFFFF_FFFE);
          read_check(reg_table[i].addr, 32'h0);
        end
        default: fail("bad table entry");
      endcase
    end
  endtask

  // ==========================================================================
  // Test phases
  // ==========================================================================
  task automatic test_reset_access();
    logic [31:0] rdata;
    logic        err;
    time         release_time;
    time         done_time;
    // access phase pending across the end of the core reset
    fork
      begin
        apb(1'b1, SET_TX_LATENCY, 32'h0012_3456, 4'hF, rdata, err);
        done_time = $time;
      end
      begin
        repeat (6) @(negedge clk);
        if (pready !== 1'b0) fail("PREADY high during core reset");
        if (phc_reg.wr !== 1'b0) fail("PHC strobe during core reset");
        rst_n = 1'b1;
        release_time = $time;
      end
    join
    if (err) fail("access after core reset refused");
    if (done_time - release_time != 64'(CORE_HALF + 1))
      fail("access did not end in the first cycle");
    read_check(SET_TX_LATENCY, 32'h0012_3456);
    write_ok(SET_TX_LATENCY, 32'h0);
  endtask

  task automatic test_refusals();
    logic [31:0] data;
    int          writes;
    // unmapped addresses
    read_refused(12'h018);
    read_refused(12'h01C);
    read_refused(12'h040);
    read_refused(12'h0FC);
    read_refused(12'h17C);
    read_refused(12'h3FC);
    read_refused(12'h03C);
    read_refused(12'h12C);
    read_refused(12'h13C);
    read_refused(12'h14C);
    read_refused(12'h190);
    read_refused(12'h1D8);
    read_refused(12'h40C);
    read_refused(12'h47C);
    read_refused(12'h480);
    read_refused(12'hFFC);
    write_refused(12'h018, 32'hFFFF_FFFF, 4'hF);
    if (NUM_PORTS < 8) begin
      read_refused(CNT_BASE + 12'(16 * NUM_PORTS));
      write_refused(CNT_BASE + 12'(16 * NUM_PORTS), 32'hFFFF_FFFF, 4'hF);
    end
    write_refused(12'h12C, 32'hFFFF_FFFF, 4'hF);

    // address bits 1:0 are ignored
    read_check(12'h003, 32'h4147_5231);
    write_ok(SET_RX_LATENCY | 12'h2, 32'h00AB_CDEF);
    read_check(SET_RX_LATENCY, 32'h00AB_CDEF);

    // partial strobes
    write_refused(SET_RX_LATENCY, 32'h0011_1111, 4'h7);
    write_refused(SET_RX_LATENCY, 32'h0011_1111, 4'h0);
    read_check(SET_RX_LATENCY, 32'h00AB_CDEF);
    write_ok(IRQ_ENABLE, 32'h0);
    write_refused(IRQ_ENABLE, 32'h1FF, 4'hE);
    read_check(IRQ_ENABLE, 32'h0);
    writes = phc_write_count;
    read(PHC_INCR_FRAC, data);
    write_refused(PHC_INCR_FRAC, ~data, 4'h3);
    read_check(PHC_INCR_FRAC, data);
    if (phc_write_count != writes) fail("refused write reached the PHC block");

    // PHC refusal passes through
    write_refused(PHC_CMD, 32'h3, 4'hF);
    if (phc_write_count != writes) fail("refused PHC command took effect");

    // empty queue
    read_refused(TSQ_TAG);

    // port numbers beyond the build
    if (NUM_PORTS < 8) begin
      write_ok(SET_PORT, 32'(NUM_PORTS));
      read_check(SET_PORT, 32'(NUM_PORTS));
      write_refused(SET_COMMIT, 32'h1, 4'hF);
      read_check(SET_COMMIT, 32'h0);
      write_ok(SET_PORT, 32'h7);
      write_refused(SET_COMMIT, 32'h1, 4'hF);
      read_check(SET_COMMIT, 32'h0);
    end
    check_tx_sets();
    read_check(RX_DROPPED, 32'h0);
  endtask

  // Each shadow register, and GO, is written in the bus cycle right after a
  // commit to a live port, while the handshake is still running.
  task automatic test_locked_shadow();
    logic    [11:0] targets[11];
    shadow_t        value;
    int             reads;
    targets = '{
        SET_PORT,
        SET_TX_LATENCY,
        SET_RX_LATENCY,
        SET_ASYMMETRY,
        SET_TX_ACTIONS,
        SET_RX_ACTIONS,
        SET_COMMIT,
        SET_COMMIT,
        TF_GAIN,
        TF_LOCK_BOUND,
        TF_LOCK_COUNT
    };
    foreach (targets[i]) begin
      value = random_shadow();
      write_shadow(0, value);
      // new follower settings for the commit, which are locked with the shadow
      if (i >= 8) begin
        write_ok(TF_GAIN, random32() & 32'h0000_1F1F);
        write_ok(TF_LOCK_BOUND, random32() & 32'h0000_FFFF);
        write_ok(TF_LOCK_COUNT, random32() & 32'h0000_FFFF);
      end
      start_commit(0);
      // case 7 writes SET_COMMIT without GO
      write_refused(targets[i], (i == 7) ? 32'h0 : 32'h1, 4'hF);
      read_check(SET_COMMIT, 32'h1);
      wait_idle(reads);
      confirmed_rx[0] = pending_rx[0];
      confirmed_tf[0] = pending_tf[0];
      confirmed_ok[0] = 1'b1;
      read_check(SET_PORT, 32'h0);
      read_check(SET_TX_LATENCY, 32'(value.tx_latency));
      read_check(SET_RX_LATENCY, 32'(value.rx_latency));
      read_check(SET_ASYMMETRY, 32'(value.asym));
      read_check(SET_TX_ACTIONS, 32'(value.tx_actions));
      read_check(SET_RX_ACTIONS, 32'(value.rx_actions));
      read_check(TF_GAIN, {19'h0, tf_model.ki_shift, 3'h0, tf_model.kp_shift});
      read_check(TF_LOCK_BOUND, 32'(tf_model.lock_bound));
      read_check(TF_LOCK_COUNT, 32'(tf_model.lock_count));
      rx_cycles(6);
      check_tx_sets();
      check_rx_valid(0, 1'b1);
    end
    read_check(RX_DROPPED, 32'h0);
  endtask

  task automatic test_commit_in_reset();
    shadow_t        value;
    int             reads;
    logic    [31:0] data;
    logic           err;
    // port 1 goes into receive reset
    write_ok(IRQ_ENABLE, 32'h1);
    @(negedge rx_clk_base);
    rx_rst_n[1] = 1'b0;
    rx_cycles(6);
    check_rx_valid(1, 1'b0);
    if (rx_tf_cfg[1] !== tf_used(TF_CFG_RESET)) fail("receive reset left follower settings");
    read_check(RX_DROPPED, 32'h2);
    read_check(IRQ_STATUS, 32'h1 << IRQ_COMMIT_DROP);
    if (!irq) fail("interrupt not raised for the receive reset");
    write_ok(RX_DROPPED, 32'h2);
    write_ok(IRQ_STATUS, 32'h1);
    read_check(RX_DROPPED, 32'h0);
    if (irq) fail("interrupt still raised after the clear");

    // commit while in reset: egress set at once, ingress part dropped
    value = random_shadow();
    write_shadow(1, value);
    start_commit(1);
    pending_ok[1] = 1'b0;
    wait_idle(reads);
    if (reads != 1) fail("commit to a port in reset did not end at once");
    check_tx_sets();
    read_check(RX_DROPPED, 32'h2);
    read_check(IRQ_STATUS, 32'h1);
    if (!cfg_invalid[1]) fail("invalid level not set by a dropped commit");
    if (cfg_req[1]) fail("request raised for a port in reset");
    write_ok(RX_DROPPED, 32'h2);
    write_ok(IRQ_STATUS, 32'h1);

    // Commit whose access phase holds the end of the receive reset. The ready
    // level still needs two core cycles, so this commit is dropped as well.
    value = random_shadow();
    write_shadow(1, value);
    fork
      apb(1'b1, SET_COMMIT, 32'h1, 4'hF, data, err);
      begin
        @(negedge clk);
        @(negedge clk);
        #2;
        rx_rst_n[1] = 1'b1;
      end
    join
    if (err) fail("commit after the receive reset refused");
    // Registers that sample the egress set take the new one from the edge that
    // ends the cycle after the write: the latency from its flip-flops, the
    // rest through the latches that open in that cycle.
    expected_tx[1] = tx_part(shadow);
    tx_loaded[1]   = 1'b1;
    @(posedge clk);
    #1;
    check_tx_sets();
    read_check(SET_COMMIT, 32'h0);
    read_check(RX_DROPPED, 32'h2);
    write_ok(RX_DROPPED, 32'h2);
    write_ok(IRQ_STATUS, 32'h1);
    rx_cycles(4);
    check_rx_valid(1, 1'b0);

    // a later commit releases the invalid level
    commit_live(1, random_shadow());
    read_check(PORT_STATUS, 32'h0003_0000 | ALL_READY);
    write_ok(IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_stopped_clock();
    shadow_t value;
    shadow_t late;
    int      reads;
    commit_live(2, random_shadow());

    // request reaches the first synchronizer stage, then the clock stops
    value = random_shadow();
    write_shadow(2, value);
    fork
      start_commit(2);
      begin
        wait (cfg_req[2] === 1'b1);
        @(posedge rx_clk_base);
        @(negedge rx_clk_base);
        rx_clk_en[2] = 1'b0;
      end
    join
    if (g_rx[2].u_rxcfg.u_req_sync.stage_r !== 2'b01)
      fail("stopped clock case not reached");
    wait (cfg_req[2] === 1'b0);
    @(posedge clk);
    #1;
    if (request_run[2] != COMMIT_LIMIT) begin
      fail($sformatf("request held %0d cycles", request_run[2]));
    end
    wait_idle(reads);
    check_tx_sets();
    read_check(RX_DROPPED, 32'h4);
    read_check(IRQ_STATUS, 32'h1);
    read_check(PORT_STATUS, 32'h0003_0000 | ALL_READY);
    if (!cfg_invalid[2]) fail("time limit did not set the invalid level");

    // new shadow contents, then the clock comes back with the stale request
    late = random_shadow();
    write_shadow(2, late);
    pending_ok[2] = 1'b0;
    @(negedge rx_clk_base);
    rx_clk_en[2] = 1'b1;
    rx_cycles(12);
    check_rx_valid(2, 1'b0);
    if (rx_settings[2] !== rx_part(late)) fail("stale request was not copied");
    write_ok(RX_DROPPED, 32'h4);
    write_ok(IRQ_STATUS, 32'h1);

    // the next commit to the port is acknowledged again
    commit_live(2, random_shadow());
    read_check(PORT_STATUS, 32'h0007_0000 | ALL_READY);
  endtask

  task automatic test_irq_causes();
    logic [31:0] data;
    logic        err;
    write_ok(IRQ_ENABLE, 32'h0);
    @(negedge clk);
    origin_nonzero[3] = 1'b1;
    @(negedge clk);
    origin_nonzero[3] = 1'b0;
    step_pulse        = 1'b1;
    @(negedge clk);
    step_pulse = 1'b0;
    read_check(IRQ_STATUS, 32'h6);
    if (irq) fail("interrupt raised while disabled");
    // o_irq follows the enable from the edge that ends the cycle after the
    // write
    write_ok(IRQ_ENABLE, 32'h4);
    if (irq) fail("interrupt raised in the cycle after the enabling write");
    @(posedge clk);
    #1;
    if (!irq) fail("interrupt not raised when enabled");
    write_ok(IRQ_STATUS, 32'h2);
    read_check(IRQ_STATUS, 32'h4);
    write_ok(IRQ_STATUS, 32'h0);
    read_check(IRQ_STATUS, 32'h4);

    // a cause that fires in the clearing cycle stays set
    fork
      apb(1'b1, IRQ_STATUS, 32'h4, 4'hF, data, err);
      begin
        @(negedge clk);
        @(negedge clk);
        step_pulse = 1'b1;
        @(negedge clk);
        step_pulse = 1'b0;
      end
    join
    read_check(IRQ_STATUS, 32'h4);
    write_ok(IRQ_STATUS, 32'h4);
    read_check(IRQ_STATUS, 32'h0);
    #1;
    if (irq) fail("interrupt raised with no cause");
    write_ok(IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_counters();
    // traffic everywhere, then a receive reset of port 0 alone
    tx_traffic = 1'b1;
    rx_counted = '1;
    rx_traffic = '1;
    rx_cycles(200 + seed % 17);

    // An event in the cycle before the one that the first reset edge ends,
    // with a reset of the shortest length allowed.
    rx_forced[0] = 1'b1;
    wait (rx_forced_done[0] === 1'b1);
    @(negedge rx_clk_base);
    rx_forced[0]      = 1'b0;
    rx_forced_done[0] = 1'b0;
    rx_rst_n[0]       = 1'b0;
    rx_cycles(RX_RESET_MIN);
    @(negedge rx_clk_base);
    rx_rst_n[0]   = 1'b1;
    rx_traffic[0] = 1'b1;
    rx_cycles(200);
    tx_traffic = 1'b0;
    rx_traffic = '0;
    rx_cycles(10);
    check_counters();
    read_check(RX_DROPPED, 32'h1);
    read_check(PORT_STATUS, 32'h0006_0000 | ALL_READY);
    confirmed_ok[0] = 1'b0;
    check_rx_valid(0, 1'b0);
    write_ok(RX_DROPPED, 32'h1);
    write_ok(IRQ_STATUS, 32'h1);

    // core reset alone while traffic runs on both sides
    tx_traffic = 1'b1;
    rx_traffic = '1;
    rx_cycles(100);
    @(negedge clk);
    rst_n = 1'b0;
    rx_counted = '0;
    repeat (8) @(negedge clk);
    rx_traffic = '0;
    rx_cycles(4);
    test_core_release();
    repeat (10) @(negedge clk);
    rx_counted = '1;
    rx_traffic = '1;
    rx_cycles(200);
    tx_traffic = 1'b0;
    rx_traffic = '0;
    rx_cycles(10);
    check_counters();
  endtask

  // Every counter meets events from both directions in the same cycles, at
  // the shortest spacing, then the bursts mix with random traffic.
  task automatic test_counter_burst();
    rx_counted = '1;
    tx_burst   = 1'b1;
    rx_burst   = 1'b1;
    rx_cycles(300 + seed % 7);
    tx_burst = 1'b0;
    rx_burst = 1'b0;
    check_counters();

    tx_traffic = 1'b1;
    rx_traffic = '1;
    repeat (4) begin
      rx_cycles(40 + random_below(40));
      tx_burst = 1'b1;
      rx_burst = 1'b1;
      rx_cycles(20 + random_below(20));
      tx_burst = 1'b0;
      rx_burst = 1'b0;
    end
    tx_traffic = 1'b0;
    rx_traffic = '0;
    check_counters();
  endtask

  // A lone egress event shows in a read whose access cycle starts
  // COUNT_DELAY_IDLE cycles after the event cycle when no counter read comes
  // in between. When counter reads run back to back from the event cycle on,
  // it shows in the read whose access cycle starts COUNT_DELAY cycles after
  // it. Each case runs at many phases of the pointer.
  task automatic test_counter_delay();
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] data;
    logic [11:0] addr;
    for (int round = 0; round < 6 * NUM_PORTS + 2; round++) begin
      tx_single_port = random_below(NUM_PORTS);
      tx_single_kind = random_below(3);
      addr = counter_addr(tx_single_port, tx_single_kind);
      read(addr, old_value);
      repeat (round / 2) @(negedge clk);
      if (round % 2 == 0) begin
        tx_single = 1'b1;
        do @(posedge clk); while (tx_events[tx_single_port] == '0);
        #1;
        tx_single = 1'b0;
        repeat (COUNT_DELAY_IDLE - 2) @(negedge clk);
      end else begin
        // the event and the setup phase of the first read share a cycle
        @(posedge clk);
        #1;
        tx_single = 1'b1;
        fork
          begin
            do @(posedge clk); while (tx_events[tx_single_port] == '0);
            #1;
            tx_single = 1'b0;
          end
          for (int count = 0; count < 3 * NUM_PORTS; count++) begin
            read(counter_addr(random_below(NUM_PORTS), random_below(3)), data);
          end
        join
      end
      read(addr, new_value);
      if (new_value !== old_value + 32'd1) begin
        fail($sformatf("counter 0x%03x read %0d, expected %0d", addr, new_value, old_value + 32'd1
             ));
      end
    end
    check_counters();
  endtask

  // Every path sends events at the shortest spacing while counter reads run
  // back to back, so a row can wait for its visit in every second cycle.
  task automatic test_read_load();
    tx_burst   = 1'b1;
    rx_burst   = 1'b1;
    rx_counted = '1;
    repeat (20 * NUM_PORTS) begin
      read_counter_in_traffic(random_below(NUM_PORTS), random_below(3));
    end
    tx_burst = 1'b0;
    rx_burst = 1'b0;
    rx_cycles(10);
    check_counters();
  endtask

  // Core reset of the shortest length, five cycles of the slowest clock,
  // while every egress path sends events at the shortest spacing. A counter
  // read waits through the reset and ends in the first cycle after it, and
  // reads of ID, of every register with a reset value and of every counter
  // follow back to back. Ingress events pause across the reset and resume
  // once the receive domains have seen its end, and the final counts must be
  // exact. Settings written before the reset must be gone.
  task automatic test_short_reset();
    logic [31:0] rdata;
    logic        err;
    time         release_time;
    time         done_time;
    int          port;
    int          kind;
    int          length;
    length = (5 * (rx_half > CORE_HALF ? rx_half : CORE_HALF) + CORE_HALF - 1) / CORE_HALF;
    commit_live(0, random_shadow());
    write_shadow(1, random_shadow());
    write_ok(IRQ_ENABLE, 32'h0000_01FF);
    write_ok(12'h140, 32'h0000_0A03);
    write_ok(12'h144, 32'h0000_1234);
    write_ok(12'h148, 32'h0000_FF00);
    tx_burst   = 1'b1;
    rx_burst   = 1'b1;
    rx_counted = '1;
    rx_cycles(60 + seed % 11);
    port = random_below(NUM_PORTS);
    kind = random_below(3);
    fork
      begin
        apb(1'b0, counter_addr(port, kind), 32'h0, 4'h0, rdata, err);
        done_time = $time;
      end
      begin
        @(negedge clk);
        rst_n      = 1'b0;
        rx_burst   = 1'b0;
        rx_counted = '0;
        repeat (length) @(negedge clk);
        rst_n        = 1'b1;
        release_time = $time;
        rx_cycles(CORE_RESET_CROSSING);
        rx_counted = '1;
        rx_burst   = 1'b1;
      end
    join
    if (err) fail("counter read after core reset refused");
    if (done_time - release_time != 64'(CORE_HALF + 1))
      fail("access did not end in the first cycle");
    if (rdata > count_history[access_cycle%HISTORY][port][kind])
      fail($sformatf("counter read %0d in the first cycle after core reset", rdata));
    core_reset_model();

    read_check(ID, 32'h4147_5231);
    foreach (reg_table[i]) begin
      if (reg_table[i].kind inside {KIND_RW, KIND_ASYM, KIND_COMMIT}) begin
        read_check(reg_table[i].addr, reg_table[i].reset);
      end
    end
    check_tx_sets();
    repeat (2) begin
      read_check(ID, 32'h4147_5231);
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int k = 0; k < 3; k++) read_counter_in_traffic(p, k);
      end
    end
    tx_burst = 1'b0;
    rx_burst = 1'b0;
    rx_cycles(10);
    check_counters();
    check_tx_sets();
  endtask

  // a counter read is pending when the core reset ends
  task automatic test_core_release();
    logic [31:0] rdata;
    logic        err;
    time         release_time;
    time         done_time;
    fork
      begin
        apb(1'b0, CNT_BASE + 12'h014, 32'h0, 4'h0, rdata, err);
        done_time = $time;
      end
      begin
        repeat (3) @(negedge clk);
        if (pready !== 1'b0) fail("PREADY high during core reset");
        rst_n = 1'b1;
        release_time = $time;
      end
    join
    if (err || rdata !== 32'h0) fail("counter read after core reset");
    if (done_time - release_time != 64'(CORE_HALF + 1))
      fail("access did not end in the first cycle");
    core_reset_model();
    check_tx_sets();
    rx_cycles(4);
    for (int p = 0; p < NUM_PORTS; p++) begin
      check_rx_valid(p, 1'b0);
      if (rx_tf_cfg[p] !== tf_used(TF_CFG_RESET)) fail("core reset left follower settings");
    end
    read_check(RX_DROPPED, 32'h0);
    read_check(PORT_STATUS, ALL_READY);
  endtask

  // Receive resets at random phases
  // Each run moves the receive phase, sets an offset within 100 ppm, and
  // resets one port for 5 to 8 cycles. One event is in the cycle that the
  // first reset edge ends and one in the first cycle after the reset, while
  // the other ports send random traffic. Every counter must then match the
  // model, which counts both events once and nothing during the reset. A run
  // that misses is counted and the model is retaken from the counters.
  localparam int SWEEP_RUNS = 64;
  localparam int PPM_MAX = 100;

  int sweep_misses;

  task automatic sweep_clock();
    rx_ppm = int'(random_below(2 * PPM_MAX + 1)) - PPM_MAX;
    @(negedge rx_clk_base);
    rx_stretch = random_below(2 * CORE_HALF);
  endtask

  task automatic force_rx_event(input int port);
    rx_forced[port] = 1'b1;
    wait (rx_forced_done[port] === 1'b1);
    rx_forced[port]      = 1'b0;
    rx_forced_done[port] = 1'b0;
  endtask

  task automatic compare_counters(input string label);
    logic [31:0] value;
    logic        miss;
    repeat (COUNT_DELAY + CROSS_CYCLES) @(negedge clk);
    miss = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < 3; k++) begin
        read(counter_addr(p, k), value);
        if (value != expected_count[p][k]) begin
          $display("%s, %0d ppm: counter 0x%03x read %0d, expected %0d at %0t", label, rx_ppm,
                   counter_addr(p, k), value, expected_count[p][k], $time);
          expected_count[p][k] = value;
          miss = 1'b1;
        end
      end
    end
    if (miss) sweep_misses++;
  endtask

  task automatic test_rx_reset_sweep();
    int port;
    int length;
    sweep_misses = 0;
    rx_sweep     = 1'b1;
    tx_traffic   = 1'b0;
    rx_counted   = '1;
    for (int run = 0; run < SWEEP_RUNS; run++) begin
      port       = run % NUM_PORTS;
      length     = RX_RESET_MIN + random_below(4);
      rx_traffic = ~(NUM_PORTS'(1) << port);
      sweep_clock();
      rx_cycles(4 + random_below(8));

      force_rx_event(port);
      rx_rst_n[port] = 1'b0;
      rx_cycles(length);
      @(negedge rx_clk_base);
      rx_rst_n[port] = 1'b1;
      force_rx_event(port);

      rx_traffic = '0;
      rx_cycles(4);
      compare_counters($sformatf("receive reset run %0d, port %0d, %0d cycles", run, port, length));
    end
    for (int p = 0; p < NUM_PORTS; p++) confirmed_ok[p] = 1'b0;
    write_ok(RX_DROPPED, ALL_READY);
    write_ok(IRQ_STATUS, 32'h1);
    if (sweep_misses != 0) begin
      fail($sformatf("%0d of %0d receive reset runs miscounted", sweep_misses, SWEEP_RUNS));
    end
  endtask

  // Core reset in traffic
  // Traffic of both directions runs into a core reset of five to eight
  // cycles of the slowest clock and stops two cycles before its end. The
  // reset clears the counters and no event follows it, so every counter must
  // read zero. Traffic then resumes and must be counted exactly.
  localparam int CORE_RUNS = 16;

  task automatic test_core_reset_sweep();
    int length;
    sweep_misses = 0;
    rx_sweep     = 1'b1;
    for (int run = 0; run < CORE_RUNS; run++) begin
      sweep_clock();
      length     = (rx_ppm > 0 ? RX_RESET_MIN + 1 : RX_RESET_MIN) + random_below(4);
      tx_traffic = 1'b1;
      rx_traffic = '1;
      rx_counted = '1;
      rx_cycles(30 + random_below(30));
      @(negedge clk);
      rst_n      = 1'b0;
      tx_traffic = 1'b0;
      rx_counted = '0;
      fork
        begin
          repeat (length) @(negedge clk);
          rst_n = 1'b1;
        end
        begin
          repeat (length - 3) @(negedge clk);
          @(negedge rx_clk_base);
          rx_traffic = '0;
        end
      join
      core_reset_model();
      compare_counters($sformatf("core reset run %0d, %0d cycles", run, length));

      rx_counted = '1;
      rx_traffic = '1;
      tx_traffic = 1'b1;
      rx_cycles(40 + random_below(20));
      tx_traffic = 1'b0;
      rx_traffic = '0;
      rx_cycles(4);
      compare_counters($sformatf("traffic after core reset run %0d", run));
    end
    rx_sweep = 1'b0;
    if (sweep_misses != 0) begin
      fail($sformatf("%0d of %0d core reset runs miscounted", sweep_misses, 2 * CORE_RUNS));
    end
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rand_state = 32'h9E37_79B9 ^ seed;
    if (rand_state == 0) rand_state = 1;

    rst_n          = 1'b0;
    rx_rst_n       = '0;
    rx_clk_en      = '1;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    origin_nonzero = '0;
    step_pulse     = 1'b0;
    tx_traffic     = 1'b0;
    tx_burst       = 1'b0;
    tx_single      = 1'b0;
    tx_single_port = 0;
    tx_single_kind = 0;
    rx_burst       = 1'b0;
    rx_traffic     = '0;
    rx_counted     = '0;
    rx_forced      = '0;
    rx_forced_done = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      expected_tx[p]  = SETTINGS_RESET;
      tx_loaded[p]    = 1'b0;
      confirmed_rx[p] = SETTINGS_RESET;
      pending_rx[p]   = SETTINGS_RESET;
      confirmed_tf[p] = TF_CFG_RESET;
      pending_tf[p]   = TF_CFG_RESET;
      confirmed_ok[p] = 1'b0;
      pending_ok[p]   = 1'b0;
    end

    test_reset_access();
    rx_cycles(2);
    @(negedge rx_clk_base);
    rx_rst_n = '1;
    rx_cycles(6);
    build_table();
    check_reset_values();
    check_access_types();
    test_refusals();
    test_locked_shadow();
    test_commit_in_reset();
    test_stopped_clock();
    test_irq_causes();
    test_counters();
    test_counter_burst();
    test_counter_delay();
    test_read_load();
    test_short_reset();
    test_rx_reset_sweep();
    test_core_reset_sweep();
    commit_live(3, random_shadow());

    $display("TEST PASSED tb_agr_regs");
    $finish;
  end

  initial begin
    #(400_000_000);
    fail("timeout");
  end

endmodule
