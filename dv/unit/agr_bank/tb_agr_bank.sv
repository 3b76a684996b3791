// ============================================================================
// tb_agr_bank.sv: gated banks against enabled flip-flop models
// ============================================================================
module tb_agr_bank;

  localparam int CYCLES = 5000;
  localparam int HALF_PERIOD = 5;
  localparam int WIDTH = 16;
  localparam int MAX_REPORTS = 10;
  localparam logic [WIDTH-1:0] RESET_WORD = 16'hA5C3;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  `include "agr_tb_random.svh"

  initial seed_random();

  // ==========================================================================
  // Stimulus registers
  // ==========================================================================
  // Enables and data come from registers of the ungated clock, as in the
  // design, and change in the same time step as the gated clocks rise.
  logic             en_first;
  logic             en_chain;
  logic             en_reset;
  logic [WIDTH-1:0] data_first;
  logic [WIDTH-1:0] data_reset;
  logic             en_first_nxt;
  logic             en_chain_nxt;
  logic             en_reset_nxt;
  logic [WIDTH-1:0] data_first_nxt;
  logic [WIDTH-1:0] data_reset_nxt;
  logic             rst_n_nxt;

  always_ff @(posedge clk) begin
    en_first   <= en_first_nxt;
    en_chain   <= en_chain_nxt;
    en_reset   <= en_reset_nxt;
    data_first <= data_first_nxt;
    data_reset <= data_reset_nxt;
    rst_n      <= rst_n_nxt;
  end

  // ==========================================================================
  // Banks
  // ==========================================================================
  logic [WIDTH-1:0] bank_first;
  logic [WIDTH-1:0] bank_chain;
  logic [WIDTH-1:0] bank_reset;
  logic [WIDTH-1:0] plain_copy;

  agr_bank #(
      .WIDTH(WIDTH)
  ) u_first (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_en   (en_first),
      .i_d    (data_first),
      .o_q    (bank_first)
  );

  // a bank loaded from another gated bank
  agr_bank #(
      .WIDTH(WIDTH)
  ) u_chain (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_en   (en_chain),
      .i_d    (bank_first ^ 16'h00FF),
      .o_q    (bank_chain)
  );

  agr_bank #(
      .WIDTH      (WIDTH),
      .RESET      (1'b1),
      .RESET_VALUE(RESET_WORD)
  ) u_reset (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_en   (en_reset),
      .i_d    (data_reset),
      .o_q    (bank_reset)
  );

  // an ungated register that reads a gated bank
  always_ff @(posedge clk) plain_copy <= bank_chain;

  // ==========================================================================
  // Models
  // ==========================================================================
  logic [WIDTH-1:0] model_first;
  logic [WIDTH-1:0] model_chain;
  logic [WIDTH-1:0] model_reset;
  logic [WIDTH-1:0] model_copy;
  bit               known_first = 1'b0;
  bit               known_chain = 1'b0;
  bit               known_reset = 1'b0;
  bit               known_copy = 1'b0;

  always_ff @(posedge clk) begin
    if (en_first) begin
      model_first <= data_first;
      known_first <= 1'b1;
    end
    if (en_chain) begin
      model_chain <= model_first ^ 16'h00FF;
      known_chain <= known_first;
    end
    if (!rst_n) begin
      model_reset <= RESET_WORD;
      known_reset <= 1'b1;
    end else if (en_reset) begin
      model_reset <= data_reset;
      known_reset <= 1'b1;
    end
    model_copy <= model_chain;
    known_copy <= known_chain;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  int errors;
  int checks;
  int loads;

  task automatic check_word(logic [WIDTH-1:0] seen, logic [WIDTH-1:0] expected, string name);
    checks++;
    if (seen !== expected) begin
      if (errors < MAX_REPORTS) begin
        $error("%s at %0t: bank holds %h, model %h", name, $time, seen, expected);
      end
      errors++;
    end
  endtask

  // every check is made mid-cycle, after all edges of the step have settled
  always @(negedge clk) begin
    if (known_first) check_word(bank_first, model_first, "first bank");
    if (known_chain) check_word(bank_chain, model_chain, "chained bank");
    if (known_reset) check_word(bank_reset, model_reset, "reset bank");
    if (known_copy) check_word(plain_copy, model_copy, "ungated copy");
  end

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    en_first_nxt   = 1'b0;
    en_chain_nxt   = 1'b0;
    en_reset_nxt   = 1'b0;
    data_first_nxt = '0;
    data_reset_nxt = '0;
    rst_n_nxt      = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      en_first_nxt   = pick(0, 2) == 0;
      en_chain_nxt   = pick(0, 2) == 0;
      en_reset_nxt   = pick(0, 3) == 0;
      data_first_nxt = WIDTH'(next_random());
      data_reset_nxt = WIDTH'(next_random());

      // reset in a few short bursts, one of them with the enable set
      rst_n_nxt      = !(cycle < 3 || (cycle % 997 < 4));
      if (en_first) loads++;
    end

    if (checks < 3 * CYCLES) $error("only %0d checks", checks);
    if (loads < CYCLES / 5) $error("only %0d loads", loads);
    if (errors != 0 || checks < 3 * CYCLES || loads < CYCLES / 5) begin
      $fatal(1, "TEST FAILED tb_agr_bank: %0d errors in %0d checks", errors, checks);
    end
    $display("TEST PASSED tb_agr_bank");
    $finish;
  end

endmodule
