module tb_clk_gate;

  localparam int unsigned PERIOD = 10;
  localparam int unsigned CYCLES = 20_000;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  logic clk;
  logic en;
  logic test_en;
  logic gclk;

  msa_clk_gate dut (
      .clk    (clk),
      .en     (en),
      .test_en(test_en),
      .gclk   (gclk)
  );

  int   errors = 0;
  int   cycles = 0;
  int   pulses_expected = 0;
  int   pulses_seen = 0;
  int   high_checks = 0;
  logic enabled_at_edge;

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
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

  // the enable seen just before each rising edge decides the whole pulse
  always @(posedge clk) begin
    enabled_at_edge = en | test_en;
    if (enabled_at_edge) pulses_expected++;
  end

  always @(posedge gclk) pulses_seen++;

  // gclk follows the clock while enabled and never rises or falls on its own
  always @(gclk) begin
    if (gclk === 1'b1 && (clk !== 1'b1 || $time % PERIOD != PERIOD / 2)) begin
      fail("gclk rose away from a clock edge");
    end
    if (gclk === 1'b0 && $time % PERIOD != 0) fail("gclk fell away from a falling clock edge");
  end

  initial begin
    en = 1'b0;
    test_en = 1'b0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // change the enables at random points of both phases
      @(negedge clk);
      #($urandom_range(1, PERIOD / 2 - 1));
      en = 1'($urandom);
      test_en = ($urandom_range(0, 7) == 0);
      @(posedge clk);
      #1;
      high_checks++;
      if (gclk !== enabled_at_edge) fail($sformatf("gclk %b, expected %b", gclk, enabled_at_edge));
      #1;
      en = 1'($urandom);
      test_en = 1'($urandom);
      #1;
      if (gclk !== enabled_at_edge) fail("gclk changed with the enable during the high phase");
    end
    @(negedge clk);
    #1;
    $display("%0d pulses expected, %0d seen, %0d errors", pulses_expected, pulses_seen, errors);
    if (pulses_seen != pulses_expected) fail("pulse count differs");
    if (errors == 0 && high_checks == CYCLES && pulses_seen > 0 && pulses_seen < CYCLES) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
