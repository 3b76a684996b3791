// ============================================================================
// tb_agr_latch_bank.sv: latch bank reads around each write
// ============================================================================
module tb_agr_latch_bank;

  localparam int WIDTH = 24;
  localparam int CYCLES = 6000;
  localparam int MAX_REPORTS = 10;
  localparam int HALF_PERIOD = 50;
  localparam int FAR_HALF_PERIOD = 63;
  localparam int SETTLE = 5;
  localparam logic [WIDTH-1:0] RESET_VALUE = 24'h5A_C3E1;

  logic clk;
  logic far_clk;

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  initial far_clk = 1'b0;
  always #FAR_HALF_PERIOD far_clk = ~far_clk;

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  `include "agr_tb_random.svh"

  initial seed_random();

  // ==========================================================================
  // Bank and readers
  // ==========================================================================
  logic             rst_n;
  logic             en;
  logic [WIDTH-1:0] data;
  logic [WIDTH-1:0] bank_q;
  logic [WIDTH-1:0] near_q;
  logic [WIDTH-1:0] far_q;

  agr_latch_bank #(
      .WIDTH(WIDTH)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_en   (en),
      .i_d    (data),
      .o_q    (bank_q)
  );

  // one register in the bank's domain and one in a second domain
  always_ff @(posedge clk) near_q <= bank_q;
  always_ff @(posedge far_clk) far_q <= bank_q;

  // the same writes into a bank with a reset value
  logic [WIDTH-1:0] reset_bank_q;
  logic [WIDTH-1:0] reset_near_q;

  agr_latch_bank #(
      .WIDTH      (WIDTH),
      .RESET      (1'b1),
      .RESET_VALUE(RESET_VALUE)
  ) dut_reset (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_en   (en),
      .i_d    (data),
      .o_q    (reset_bank_q)
  );

  always_ff @(posedge clk) reset_near_q <= reset_bank_q;

  // ==========================================================================
  // Model
  // ==========================================================================
  // Each write is kept with the time at which its latches open, the falling
  // edge in the cycle after the enable.
  typedef struct {
    time              open_time;
    int               cycle;
    logic [WIDTH-1:0] value;
  } write_t;

  write_t writes      [$];
  write_t reset_writes[$];
  int     reset_reads;
  int     cycle;
  int     errors;
  int     same_reads  [3];
  int     far_reads   [3];
  int     half_reads  [2];

  function automatic int last_write_before(time when);
    for (int index = writes.size() - 1; index >= 0; index--) begin
      if (writes[index].open_time < when) return index;
    end
    return -1;
  endfunction

  function automatic int last_reset_write_before(time when);
    for (int index = reset_writes.size() - 1; index >= 0; index--) begin
      if (reset_writes[index].open_time < when) return index;
    end
    return -1;
  endfunction

  task automatic check(logic [WIDTH-1:0] seen, logic [WIDTH-1:0] expected, string when);
    if (seen !== expected) begin
      if (errors < MAX_REPORTS) begin
        $error("at %0t, %s: read %h, expected %h", $time, when, seen, expected);
      end
      errors++;
    end
  endtask

  // ==========================================================================
  // Writer
  // ==========================================================================
  // The data of an enabled cycle stays through the next one. A write while
  // the reset is low is dropped.
  logic             en_taken;
  logic             reset_taken;
  logic [WIDTH-1:0] data_taken;

  initial begin
    rst_n       = 1'b0;
    en          = 1'b0;
    data        = '0;
    en_taken    = 1'b0;
    reset_taken = 1'b0;
    data_taken  = '0;
    cycle       = 0;
    for (int step = 0; step < CYCLES; step++) begin
      @(posedge clk);
      cycle++;
      en_taken = en && rst_n;
      reset_taken = !rst_n;
      data_taken = data;

      #SETTLE;
      if (pick(0, 199) == 0) rst_n = 1'b0;
      else if (!rst_n && pick(0, 3) == 0) rst_n = 1'b1;
      if (!en) data = WIDTH'({next_random(), next_random()});
      en = pick(0, 2) == 0;
    end
    $display("register reads in the enable cycle %0d, the next %0d, the one after %0d",
             same_reads[0], same_reads[1], same_reads[2]);
    $display("combinational reads before the falling edge %0d, after it %0d", half_reads[0],
             half_reads[1]);
    $display("second-domain reads in the enable cycle %0d, the next %0d, later %0d", far_reads[0],
             far_reads[1], far_reads[2]);
    for (int kind = 0; kind < 3; kind++) begin
      if (same_reads[kind] == 0 || far_reads[kind] == 0) begin
        $error("no read of kind %0d", kind);
        errors++;
      end
    end
    $display("reads of the reset value %0d", reset_reads);
    if (reset_reads == 0) begin
      $error("no read of the reset value");
      errors++;
    end
    if (half_reads[0] == 0 || half_reads[1] == 0) begin
      $error("no combinational read in one half of a cycle");
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED tb_agr_latch_bank");
    $finish;
  end

  // the falling edge after an enabled cycle opens the latches, and in the
  // bank with a reset also the one after a reset cycle
  always @(negedge clk) begin
    if (en_taken) writes.push_back('{open_time: $time, cycle: cycle - 1, value: data_taken});
    if (reset_taken) begin
      reset_writes.push_back('{open_time: $time, cycle: cycle - 1, value: RESET_VALUE});
    end else if (en_taken) begin
      reset_writes.push_back('{open_time: $time, cycle: cycle - 1, value: data_taken});
    end
  end

  // the bank with a reset, read by a register of its domain
  always @(posedge clk) begin
    int index;
    #SETTLE;
    index = last_reset_write_before($time - SETTLE);
    if (index >= 0) begin
      check(reset_near_q, reset_writes[index].value, "register behind the bank with a reset");
      if (reset_writes[index].value === RESET_VALUE && rst_n) reset_reads++;
    end
  end

  // ==========================================================================
  // Same-domain reads
  // ==========================================================================
  // The register at the edge that ends the enable cycle keeps the old word,
  // and from the edge after it takes the new one. Combinationally the new
  // word shows from the falling edge in between.
  always @(posedge clk) begin
    int index;
    int age;
    #SETTLE;
    index = last_write_before($time - SETTLE);
    if (index >= 0) begin
      check(near_q, writes[index].value, "register in the bank's domain");
      age = cycle - 1 - writes[index].cycle;
      if (en_taken) same_reads[0]++;
      else if (age == 1) same_reads[1]++;
      else if (age == 2) same_reads[2]++;

      // first half of the cycle
      index = last_write_before($time);
      check(bank_q, writes[index].value, "first half of the cycle");
      if (en_taken) half_reads[0]++;
    end
  end

  always @(negedge clk) begin
    int index;
    #SETTLE;
    index = last_write_before($time);
    if (index >= 0) begin
      check(bank_q, writes[index].value, "second half of the cycle");
      if (writes[index].open_time == $time - SETTLE) half_reads[1]++;
    end
  end

  // ==========================================================================
  // Second-domain reads
  // ==========================================================================
  // A register of the other clock sees the old word before the latches open
  // and the new one after. An edge that meets the opening exactly may show
  // either.
  always @(posedge far_clk) begin
    time edge_time;
    int  index;
    int  age;
    edge_time = $time;
    #SETTLE;
    index = last_write_before(edge_time);
    if (index >= 0) begin
      if (index + 1 < writes.size() && writes[index+1].open_time == edge_time) begin
        if (far_q !== writes[index+1].value) check(far_q, writes[index].value, "second domain");
      end else begin
        check(far_q, writes[index].value, "second domain");
      end
      age = int'((edge_time - writes[index].open_time) / (2 * HALF_PERIOD));
      if (index + 1 < writes.size() || en_taken) far_reads[0]++;
      else if (age == 0) far_reads[1]++;
      else far_reads[2]++;
    end
  end

endmodule
