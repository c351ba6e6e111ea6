module tb_reset_sync;

  localparam longint unsigned PERIOD = 10;
  localparam int unsigned PULSES = 2_000;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;
  localparam int unsigned EARLY_EDGES = 2;
  localparam int unsigned ASSERT_EDGES = 3;
  localparam int unsigned RELEASE_EDGES = 2;

  logic clk;
  logic rst_pin_n;
  logic rst_n;
  logic rst_early_n;

  msa_reset_sync dut (
      .clk        (clk),
      .rst_pin_n  (rst_pin_n),
      .rst_n      (rst_n),
      .rst_early_n(rst_early_n)
  );

  int errors = 0;
  int assertions_checked = 0;
  int releases_checked = 0;
  int cycles = 0;
  int edges = 0;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    edges++;
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("%s", what);
  endtask

  // edges from a pin change until the output first shows the given value
  task automatic edges_until(input bit watch_early, input logic value, output int count);
    int start;
    start = edges;
    count = -1;
    repeat (8) begin
      @(posedge clk);
      #1;
      if ((watch_early ? rst_early_n : rst_n) === value) begin
        count = edges - start;
        break;
      end
    end
  endtask

  // pin change at a random point between two edges
  task automatic move_pin(input logic value);
    @(posedge clk);
    #($urandom_range(1, PERIOD - 1));
    rst_pin_n = value;
  endtask

  initial begin
    int early_edges;
    int reset_edges;
    int release_edges;
    int start;

    // power up with the pin low
    rst_pin_n = 1'b0;
    repeat (ASSERT_EDGES) @(posedge clk);
    #1;
    if (rst_n !== 1'b0 || rst_early_n !== 1'b0) begin
      fail($sformatf("after power-up reset rst_n %b rst_early_n %b", rst_n, rst_early_n));
    end

    for (int unsigned pulse = 0; pulse < PULSES; pulse++) begin
      // release
      move_pin(1'b1);
      start = edges;
      edges_until(1'b0, 1'b1, release_edges);
      releases_checked++;
      if (release_edges != RELEASE_EDGES) begin
        fail($sformatf("rst_n released after %0d edges", release_edges));
      end
      if (rst_early_n !== 1'b1) fail("rst_early_n still low when rst_n released");

      // run for a while
      repeat ($urandom_range(0, 6)) @(posedge clk);

      // assertion: early copy first, then the reset itself
      move_pin(1'b0);
      start = edges;
      fork
        edges_until(1'b1, 1'b0, early_edges);
        edges_until(1'b0, 1'b0, reset_edges);
      join
      assertions_checked++;
      if (early_edges != EARLY_EDGES) begin
        fail($sformatf("rst_early_n asserted after %0d edges", early_edges));
      end
      if (reset_edges != ASSERT_EDGES) begin
        fail($sformatf("rst_n asserted after %0d edges", reset_edges));
      end

      // the shortest legal reset, or longer
      repeat ($urandom_range(4, 10) - ASSERT_EDGES) @(posedge clk);
      if (rst_n !== 1'b0 || rst_early_n !== 1'b0) fail("reset not held while the pin is low");
    end

    $display("%0d assertions and %0d releases checked, %0d errors", assertions_checked,
             releases_checked, errors);
    if (errors == 0 && assertions_checked == PULSES && releases_checked == PULSES) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

  // outputs change only at rising edges
  always @(rst_n or rst_early_n) begin
    if ($time > 0 && $time % PERIOD != PERIOD / 2) begin
      fail("reset output changed away from a rising edge");
    end
  end

endmodule
