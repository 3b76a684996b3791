// ============================================================================
// tb_gate_x.sv: control outputs known after reset from X
// ============================================================================
`timescale 1ns / 1ps

module tb_gate_x;

  localparam int  NUM_PORTS    = 4;
  localparam int  DATA_W       = 64;
  localparam int  CTRL_W       = 8;
  localparam int  HINT_W       = 32;
  localparam real PERIOD       = 2.56;
  localparam int  RESET_CYCLES = 16;
  localparam int  CHECK_CYCLES = 256;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic [NUM_PORTS-1:0] rx_clk = '0;
  logic [NUM_PORTS-1:0] rx_rst_n = '0;

  always #(PERIOD / 2) clk = ~clk;

  // each receive clock at its own phase
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_rx_clock
    initial begin
      #(0.37 + 0.61 * port);
      forever #(PERIOD / 2) rx_clk[port] = ~rx_clk[port];
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  wire [NUM_PORTS*DATA_W-1:0] tx_pcs_data;
  wire [NUM_PORTS*CTRL_W-1:0] tx_pcs_ctrl;
  wire [NUM_PORTS*DATA_W-1:0] rx_mac_data;
  wire [NUM_PORTS*CTRL_W-1:0] rx_mac_ctrl;
  wire                        pready;
  wire [              31:0]   prdata;
  wire                        pslverr;
  wire                        irq;
  wire                        pps;
  wire                        strobe;

  // idle lines: every lane a control character (0x07)
  localparam logic [DATA_W-1:0] IDLE_DATA = {8{8'h07}};

  agr_top dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_rx_clk     (rx_clk),
      .i_rx_rst_n   (rx_rst_n),
      .i_tx_mac_data({NUM_PORTS{IDLE_DATA}}),
      .i_tx_mac_ctrl({NUM_PORTS * CTRL_W{1'b1}}),
      .o_tx_pcs_data(tx_pcs_data),
      .o_tx_pcs_ctrl(tx_pcs_ctrl),
      .i_tx_pcs_hint('0),
      .i_rx_pcs_data({NUM_PORTS{IDLE_DATA}}),
      .i_rx_pcs_ctrl({NUM_PORTS * CTRL_W{1'b1}}),
      .i_rx_pcs_hint('0),
      .o_rx_mac_data(rx_mac_data),
      .o_rx_mac_ctrl(rx_mac_ctrl),
      .i_psel       (1'b0),
      .i_penable    (1'b0),
      .i_pwrite     (1'b0),
      .i_paddr      ('0),
      .i_pwdata     ('0),
      .i_pstrb      ('0),
      .i_pprot      ('0),
      .o_pready     (pready),
      .o_prdata     (prdata),
      .o_pslverr    (pslverr),
      .o_irq        (irq),
      .o_pps        (pps),
      .o_strobe     (strobe),
      .i_event      ('0)
  );

  // ==========================================================================
  // Check
  // ==========================================================================
  wire [4 + 2 * NUM_PORTS * CTRL_W:0] controls = {
    irq, pps, strobe, pready, pslverr, tx_pcs_ctrl, rx_mac_ctrl
  };

  int unknown_cycles = 0;

  task automatic show_unknowns(string when);
    $display("%s: o_irq %b o_pps %b o_strobe %b o_pready %b o_pslverr %b", when, irq, pps, strobe,
             pready, pslverr);
    for (int port = 0; port < NUM_PORTS; port++) begin
      $display("%s: port %0d o_tx_pcs_ctrl %b o_rx_mac_ctrl %b", when, port,
               tx_pcs_ctrl[port*CTRL_W+:CTRL_W], rx_mac_ctrl[port*CTRL_W+:CTRL_W]);
    end
  endtask

  initial begin
    // Every register and latch of the netlist starts unknown. The check is
    // void if the outputs were known before the first edge, so that fails.
    #0.1;
    if (!$isunknown(controls)) begin
      $error("FAIL: control outputs known before the first clock edge, so the start was not X");
      $finish;
    end
    show_unknowns("start");

    repeat (RESET_CYCLES) @(posedge clk);
    rx_rst_n = '1;
    #0.4 rst_n = 1'b1;

    // the first edges that sample the resets high, then every cycle after
    @(posedge clk);
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      if ($isunknown(controls)) begin
        if (unknown_cycles == 0) show_unknowns($sformatf("%0t", $realtime));
        unknown_cycles++;
      end
    end

    if (unknown_cycles != 0) begin
      $error("FAIL: control outputs unknown in %0d of %0d cycles after reset", unknown_cycles,
             CHECK_CYCLES);
    end else begin
      show_unknowns("after reset");
      $display("PASS: every control output known for %0d cycles after reset", CHECK_CYCLES);
    end
    $finish;
  end

endmodule
