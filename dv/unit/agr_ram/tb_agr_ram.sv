// ============================================================================
// tb_agr_ram.sv: random writes and reads against an array model
// ============================================================================
module tb_agr_ram;

  localparam int UNITS = 2;
  localparam int CYCLES = 4000;
  localparam int MAX_REPORTS = 10;
  localparam int HALF_PERIOD = 5;

  // the queue's shape, and a depth short of a power of two
  localparam int WIDTHS[UNITS] = '{63, 9};
  localparam int DEPTHS[UNITS] = '{32, 6};

  logic clk;

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  `include "agr_tb_random.svh"

  initial seed_random();

  // ==========================================================================
  // Units
  // ==========================================================================
  int errors[UNITS];
  int checks[UNITS];
  int same_cycle_reads[UNITS];
  int next_cycle_reads[UNITS];
  bit done[UNITS];

  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    localparam int WIDTH = WIDTHS[unit];
    localparam int DEPTH = DEPTHS[unit];
    localparam int ADDR_W = $clog2(DEPTH);

    logic              wr_en;
    logic [ADDR_W-1:0] wr_addr;
    logic [ WIDTH-1:0] wr_data;
    logic [ADDR_W-1:0] rd_addr;
    logic [ WIDTH-1:0] rd_data;

    agr_ram #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W)
    ) dut (
        .i_clk    (clk),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_data),
        .i_rd_addr(rd_addr),
        .o_rd_data(rd_data)
    );

    // model: written at the rising edge, read at once
    logic [WIDTH-1:0] model  [DEPTH];
    bit               written[DEPTH];

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word;
      word = '0;
      for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        word = (word << 32) | WIDTH'(next_random());
      end
      return word;
    endfunction

    // a register that reads the word at the edge
    logic [WIDTH-1:0] edge_word;

    always_ff @(posedge clk) edge_word <= rd_data;

    // inputs change just after the edge, as register outputs do
    initial begin
      bit               edge_check;
      logic [WIDTH-1:0] edge_expect;
      bit               last_write;
      logic [ADDR_W-1:0] last_addr;
      bit               last_known;
      logic [WIDTH-1:0] last_old;
      wr_en   = 1'b0;
      wr_addr = '0;
      wr_data = '0;
      rd_addr = '0;
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        edge_check  = written[rd_addr];
        edge_expect = model[rd_addr];
        @(posedge clk);
        last_write = wr_en;
        last_addr  = wr_addr;
        last_known = written[wr_addr];
        last_old   = model[wr_addr];
        if (wr_en) begin
          model[wr_addr]   = wr_data;
          written[wr_addr] = 1'b1;
        end
        wr_en   <= pick(0, 1) == 1;
        wr_addr <= ADDR_W'(pick(0, DEPTH - 1));
        wr_data <= random_word();
        rd_addr <= ADDR_W'(pick(0, DEPTH - 1));

        #1;
        if (edge_check) check_word(edge_word, edge_expect, "at the edge");

        // A read of the row being written in a quarter of the cycles, and of
        // the row written at the last edge in another quarter. That row opens
        // at the falling edge, so it still shows its old word before it.
        case (pick(0, 3))
          0: rd_addr = wr_addr;
          1: begin
            if (last_write) begin
              rd_addr = last_addr;
              #1;
              if (last_known) check_word(rd_data, last_old, "before the row opens");
              next_cycle_reads[unit]++;
            end
          end
          default: ;
        endcase

        // after the falling edge and just before the next rising edge
        @(negedge clk);
        #1;
        if (written[rd_addr]) check_word(rd_data, model[rd_addr], "mid-cycle");
        #(HALF_PERIOD - 2);
        if (written[rd_addr]) check_word(rd_data, model[rd_addr], "before the edge");
        if (wr_en && wr_addr == rd_addr && written[rd_addr]) same_cycle_reads[unit]++;
      end
      done[unit] = 1'b1;
    end

    task automatic check_word(logic [WIDTH-1:0] seen, logic [WIDTH-1:0] expected, string when);
      checks[unit]++;
      if (seen !== expected) begin
        if (errors[unit] < MAX_REPORTS) begin
          $error("unit %0d at %0t, %s: read %h, model holds %h", unit, $time, when, seen, expected);
        end
        errors[unit]++;
      end
    endtask
  end

  // ==========================================================================
  // Run
  // ==========================================================================
  initial begin
    int total;
    wait (done[0] && done[1]);
    total = 0;
    for (int unit = 0; unit < UNITS; unit++) begin
      $display("unit %0d: %0d reads checked, %0d of the row being written, %0d of the row written",
               unit, checks[unit], same_cycle_reads[unit], next_cycle_reads[unit]);
      if (next_cycle_reads[unit] == 0) begin
        $error("unit %0d: no read of a row in the cycle after its write", unit);
        total++;
      end
      if (checks[unit] < CYCLES) begin
        $error("unit %0d: only %0d reads checked", unit, checks[unit]);
        total++;
      end
      if (same_cycle_reads[unit] == 0) begin
        $error("unit %0d: no read of a written row in the cycle that rewrites it", unit);
        total++;
      end
      total += errors[unit];
    end
    if (total != 0) $fatal(1, "%0d mismatches", total);
    $display("TEST PASSED tb_agr_ram");
    $finish;
  end

endmodule
