// ============================================================================
// agr_top.sv: four-port PTP timestamping engine top level
// ============================================================================
module agr_top
  import agr_pkg::*;
#(
    parameter int NUM_PORTS = 4,
    parameter int MAX_VLAN  = 2,
    parameter int TSQ_DEPTH = 32
) (
    // core and transmit clock
    input logic i_clk,
    input logic i_rst_n,

    // recovered receive clocks
    input logic [NUM_PORTS-1:0] i_rx_clk,
    input logic [NUM_PORTS-1:0] i_rx_rst_n,

    // egress, MAC side
    input logic [NUM_PORTS-1:0][DATA_W-1:0] i_tx_mac_data,
    input logic [NUM_PORTS-1:0][CTRL_W-1:0] i_tx_mac_ctrl,

    // egress, PCS side
    output logic [NUM_PORTS-1:0][DATA_W-1:0] o_tx_pcs_data,
    output logic [NUM_PORTS-1:0][CTRL_W-1:0] o_tx_pcs_ctrl,
    input  logic [NUM_PORTS-1:0][HINT_W-1:0] i_tx_pcs_hint,

    // ingress, PCS side
    input logic [NUM_PORTS-1:0][DATA_W-1:0] i_rx_pcs_data,
    input logic [NUM_PORTS-1:0][CTRL_W-1:0] i_rx_pcs_ctrl,
    input logic [NUM_PORTS-1:0][HINT_W-1:0] i_rx_pcs_hint,

    // ingress, MAC side
    output logic [NUM_PORTS-1:0][DATA_W-1:0] o_rx_mac_data,
    output logic [NUM_PORTS-1:0][CTRL_W-1:0] o_rx_mac_ctrl,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [REG_ADDR_W-1:0] i_paddr,
    input  logic [          31:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [          31:0] o_prdata,
    output logic                  o_pslverr,

    // interrupt, time outputs and event inputs
    output logic                    o_irq,
    output logic                    o_pps,
    output logic                    o_strobe,
    input  logic [EVENT_INPUTS-1:0] i_event
);

  // ==========================================================================
  // Time of day
  // ==========================================================================
  reg_req_t                  phc_reg;
  logic      [         31:0] phc_rdata;
  logic                      phc_err;
  tod_t                      tod;
  incr_t                     incr;
  corr_t                     res;
  res_gray_t                 res_gray;
  logic      [          1:0] epoch_gray;
  logic                      step_pulse;
  logic      [NUM_PORTS-1:0] snap_req;
  logic      [NUM_PORTS-1:0] snap_ack;
  corr_t                     snap;

  agr_phc #(
      .NUM_PORTS(NUM_PORTS)
  ) u_phc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_reg       (phc_reg),
      .o_reg_rdata (phc_rdata),
      .o_reg_err   (phc_err),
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

  // step epoch in binary for the core-domain users
  epoch_t epoch;

  assign epoch = {epoch_gray[1], ^epoch_gray};

  // ==========================================================================
  // Register file
  // ==========================================================================
  path_settings_t [NUM_PORTS-1:0]      tx_settings;
  logic           [NUM_PORTS-1:0]      rx_cfg_req;
  logic           [NUM_PORTS-1:0]      rx_cfg_invalid;
  path_settings_t                      rx_cfg_data;
  logic           [NUM_PORTS-1:0]      rx_cfg_ack;
  logic           [NUM_PORTS-1:0]      rx_ready;
  path_events_t   [NUM_PORTS-1:0]      tx_events;
  logic           [NUM_PORTS-1:0][2:0] rx_event_toggles;
  logic           [NUM_PORTS-1:0]      origin_nonzero;
  tf_cfg_t                             tf_cfg;
  logic           [NUM_PORTS-1:0]      rx_locked;
  logic           [NUM_PORTS-1:0]      lock_lost;
  reg_req_t                            tsq_reg;
  logic           [         31:0]      tsq_rdata;
  logic                                tsq_err;
  logic                                tsq_push;
  logic                                tsq_drop;
  reg_req_t                            event_reg;
  logic           [         31:0]      event_rdata;
  logic                                event_err;
  logic                                pps_irq;
  logic                                strobe_disarm;
  logic                                event_irq;

  agr_regs #(
      .NUM_PORTS(NUM_PORTS),
      .MAX_VLAN (MAX_VLAN),
      .TSQ_DEPTH(TSQ_DEPTH)
  ) u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (i_pprot),
      .o_pready          (o_pready),
      .o_prdata          (o_prdata),
      .o_pslverr         (o_pslverr),
      .o_phc_reg         (phc_reg),
      .i_phc_rdata       (phc_rdata),
      .i_phc_err         (phc_err),
      .o_tx_settings     (tx_settings),
      .o_rx_cfg_req      (rx_cfg_req),
      .o_rx_cfg_invalid  (rx_cfg_invalid),
      .o_rx_cfg_data     (rx_cfg_data),
      .i_rx_cfg_ack      (rx_cfg_ack),
      .i_rx_ready        (rx_ready),
      .i_tx_events       (tx_events),
      .i_rx_event_toggles(rx_event_toggles),
      .i_origin_nonzero  (origin_nonzero),
      .i_step_pulse      (step_pulse),
      .o_tf_cfg          (tf_cfg),
      .i_rx_locked       (rx_locked),
      .i_lock_lost       (lock_lost),
      .o_tsq_reg         (tsq_reg),
      .i_tsq_rdata       (tsq_rdata),
      .i_tsq_err         (tsq_err),
      .i_tsq_push        (tsq_push),
      .i_tsq_drop        (tsq_drop),
      .o_event_reg       (event_reg),
      .i_event_rdata     (event_rdata),
      .i_event_err       (event_err),
      .i_pps_irq         (pps_irq),
      .i_strobe_disarm   (strobe_disarm),
      .i_event_irq       (event_irq),
      .o_irq             (o_irq)
  );

  // ==========================================================================
  // Per-port paths
  // ==========================================================================
  logic        [NUM_PORTS-1:0] tsq_tx_valid;
  frame_desc_t [NUM_PORTS-1:0] tsq_tx_desc;
  tod_ns_t     [NUM_PORTS-1:0] tsq_tx_tod;
  epoch_t      [NUM_PORTS-1:0] tsq_tx_epoch;
  logic        [NUM_PORTS-1:0] tsq_rx_valid;
  tsq_tag_t    [NUM_PORTS-1:0] tsq_rx_tag_n;
  corr_t       [NUM_PORTS-1:0] tsq_rx_corr_n;
  epoch_t      [NUM_PORTS-1:0] tsq_rx_epoch_n;
  logic        [NUM_PORTS-1:0] tsq_rx_take;
  logic        [NUM_PORTS-1:0] tsq_rx_drop;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    gmii_word_t                   tx_in;
    gmii_word_t                   tx_out;
    gmii_word_t                   rx_in;
    gmii_word_t                   rx_out;
    path_settings_t               rx_settings;
    logic                         rx_settings_valid;
    tf_cfg_t                      rx_tf_cfg;
    logic           [        4:0] rx_kp_copy;
    logic                         rx_core_rst_n;
    path_events_t                 rx_events;
    corr_t                        rx_time;
    logic                         rx_time_valid;
    logic                         rx_snap_req;
    logic                         rx_heartbeat;
    logic                         hold;

    logic                         rx_ts_valid;
    frame_desc_t                  rx_ts_desc;
    corr_t                        rx_ts_corr;
    epoch_t                       rx_ts_epoch;
    logic           [EPOCH_W-1:0] rx_epoch_gray;
    epoch_t                       rx_epoch;

    // The egress time operand and the ingress time of day are not queued,
    // and the ingress path never flags an old originTimestamp.
    /* verilator lint_off UNUSEDSIGNAL */
    corr_t                        tx_ts_corr;
    tod_ns_t                      rx_ts_tod;
    logic                         rx_origin_nonzero;
    /* verilator lint_on UNUSEDSIGNAL */

    assign tx_in.data          = i_tx_mac_data[port];
    assign tx_in.ctrl          = i_tx_mac_ctrl[port];
    assign o_tx_pcs_data[port] = tx_out.data;
    assign o_tx_pcs_ctrl[port] = tx_out.ctrl;

    assign rx_in.data          = i_rx_pcs_data[port];
    assign rx_in.ctrl          = i_rx_pcs_ctrl[port];
    assign o_rx_mac_data[port] = rx_out.data;
    assign o_rx_mac_ctrl[port] = rx_out.ctrl;

    // egress, core clock
    agr_path #(
        .INGRESS (1'b0),
        .MAX_VLAN(MAX_VLAN)
    ) u_tx_path (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_word          (tx_in),
        .o_word          (tx_out),
        .i_hint          (i_tx_pcs_hint[port]),
        .i_corr_time     (res),
        .i_tod           (tod),
        .i_epoch         (epoch),
        .i_time_valid    (1'b1),
        .i_settings      (tx_settings[port]),
        .i_settings_valid(1'b1),
        .o_events        (tx_events[port]),
        .o_origin_nonzero(origin_nonzero[port]),
        .o_ts_valid      (tsq_tx_valid[port]),
        .o_ts_desc       (tsq_tx_desc[port]),
        .o_ts_tod        (tsq_tx_tod[port]),
        .o_ts_corr       (tx_ts_corr),
        .o_ts_epoch      (tsq_tx_epoch[port])
    );

    // ingress settings and counter crossing, receive clock
    agr_rxcfg u_rxcfg (
        .i_clk           (i_rx_clk[port]),
        .i_rst_n         (i_rx_rst_n[port]),
        .i_core_rst_n    (i_rst_n),
        .i_cfg_req       (rx_cfg_req[port]),
        .i_cfg_invalid   (rx_cfg_invalid[port]),
        .i_cfg_data      (rx_cfg_data),
        .i_tf_cfg        (tf_cfg),
        .o_cfg_ack       (rx_cfg_ack[port]),
        .o_ready         (rx_ready[port]),
        .o_core_rst_n    (rx_core_rst_n),
        .o_settings      (rx_settings),
        .o_settings_valid(rx_settings_valid),
        .o_tf_cfg        (rx_tf_cfg),
        .o_kp_copy       (rx_kp_copy),
        .i_events        (rx_events),
        .o_event_toggles (rx_event_toggles[port])
    );

    // time follower, receive clock
    agr_tfollow u_tfollow (
        .i_clk       (i_rx_clk[port]),
        .i_rst_n     (i_rx_rst_n[port]),
        .i_core_rst_n(rx_core_rst_n),
        .i_res_gray  (res_gray),
        .i_cfg       (rx_tf_cfg),
        .i_cfg_valid (rx_settings_valid),
        .i_kp_copy   (rx_kp_copy),
        .i_hold      (hold),
        .o_snap_req  (rx_snap_req),
        .i_snap_ack  (snap_ack[port]),
        .i_snap      (snap),
        .o_heartbeat (rx_heartbeat),
        .o_time      (rx_time),
        .o_locked    (rx_time_valid)
    );

    // its watch and lock status, core clock
    agr_tfwatch u_tfwatch (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_heartbeat(rx_heartbeat),
        .i_locked   (rx_time_valid),
        .i_snap_req (rx_snap_req),
        .o_snap_req (snap_req[port]),
        .i_snap_ack (snap_ack[port]),
        .o_hold     (hold),
        .o_locked   (rx_locked[port]),
        .o_lock_lost(lock_lost[port])
    );

    // ingress, receive clock
    agr_path #(
        .INGRESS (1'b1),
        .MAX_VLAN(MAX_VLAN)
    ) u_rx_path (
        .i_clk           (i_rx_clk[port]),
        .i_rst_n         (i_rx_rst_n[port]),
        .i_word          (rx_in),
        .o_word          (rx_out),
        .i_hint          (i_rx_pcs_hint[port]),
        .i_corr_time     (rx_time),
        .i_epoch         (rx_epoch),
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

    // step epoch in the receive domain
    agr_sync #(
        .WIDTH      (EPOCH_W),
        .STAGES     (2),
        .RESET_VALUE('0)
    ) u_epoch_sync (
        .i_clk  (i_rx_clk[port]),
        .i_rst_n(i_rx_rst_n[port]),
        .i_d    (epoch_gray),
        .o_q    (rx_epoch_gray)
    );

    assign rx_epoch = {rx_epoch_gray[1], ^rx_epoch_gray};

    agr_tsq_mailbox u_tsq_mailbox (
        .i_rx_clk       (i_rx_clk[port]),
        .i_rx_rst_n     (i_rx_rst_n[port]),
        .i_rx_core_rst_n(rx_core_rst_n),
        .i_ts_valid     (rx_ts_valid),
        .i_ts_desc      (rx_ts_desc),
        .i_ts_corr      (rx_ts_corr),
        .i_ts_epoch     (rx_ts_epoch),
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .o_valid        (tsq_rx_valid[port]),
        .o_tag_n        (tsq_rx_tag_n[port]),
        .o_corr_n       (tsq_rx_corr_n[port]),
        .o_epoch_n      (tsq_rx_epoch_n[port]),
        .i_take         (tsq_rx_take[port]),
        .o_drop         (tsq_rx_drop[port])
    );
  end

  // ==========================================================================
  // 1PPS, strobe and event inputs
  // ==========================================================================
  logic      [EVENT_INPUTS-1:0] event_capture_valid;
  tsq_time_t [EVENT_INPUTS-1:0] event_capture_time;
  epoch_t    [EVENT_INPUTS-1:0] event_capture_epoch;

  agr_event u_event (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reg          (event_reg),
      .o_reg_rdata    (event_rdata),
      .o_reg_err      (event_err),
      .i_tod          (tod),
      .i_incr         (incr),
      .i_epoch        (epoch),
      .i_step_pulse   (step_pulse),
      .i_event        (i_event),
      .o_pps          (o_pps),
      .o_strobe       (o_strobe),
      .o_capture_valid(event_capture_valid),
      .o_capture_time (event_capture_time),
      .o_capture_epoch(event_capture_epoch),
      .o_pps_irq      (pps_irq),
      .o_strobe_disarm(strobe_disarm),
      .o_event_irq    (event_irq)
  );

  // ==========================================================================
  // Two-step queue
  // ==========================================================================
  agr_tsq #(
      .NUM_PORTS(NUM_PORTS),
      .TSQ_DEPTH(TSQ_DEPTH)
  ) u_tsq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_reg        (tsq_reg),
      .o_reg_rdata  (tsq_rdata),
      .o_reg_err    (tsq_err),
      .o_push       (tsq_push),
      .o_drop       (tsq_drop),
      .i_tod        (tod),
      .i_res        (res),
      .i_epoch      (epoch),
      .i_tx_valid   (tsq_tx_valid),
      .i_tx_desc    (tsq_tx_desc),
      .i_tx_tod     (tsq_tx_tod),
      .i_tx_epoch   (tsq_tx_epoch),
      .i_rx_valid   (tsq_rx_valid),
      .i_rx_tag_n   (tsq_rx_tag_n),
      .i_rx_corr_n  (tsq_rx_corr_n),
      .i_rx_epoch_n (tsq_rx_epoch_n),
      .o_rx_take    (tsq_rx_take),
      .i_rx_drop    (tsq_rx_drop),
      .i_event_valid(event_capture_valid),
      .i_event_time (event_capture_time),
      .i_event_epoch(event_capture_epoch)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // five core cycles, so the receive sides clear a mailbox request before the
  // core side samples it again
  a_core_reset_length :
  assert property (@(posedge i_clk) $fell(i_rst_n) |=> !i_rst_n [* 4]);
`endif

endmodule
