module tb_sync;

  localparam int unsigned WIDTH = 4;
  localparam int unsigned CHANGES = 20_000;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;
  localparam logic [WIDTH-1:0] RESET_VALUE = 4'b1010;

  logic             clk;
  logic             rst_n;
  logic [WIDTH-1:0] d;
  logic [WIDTH-1:0] q_two;
  logic [WIDTH-1:0] q_three;

  msa_sync #(
      .WIDTH      (WIDTH),
      .STAGES     (2),
      .RESET_VALUE(RESET_VALUE)
  ) dut_two (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q_two)
  );

  msa_sync #(
      .WIDTH (WIDTH),
      .STAGES(3)
  ) dut_three (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q_three)
  );

  int errors = 0;
  int checks = 0;
  int resets_checked = 0;
  int cycles = 0;
  logic [WIDTH-1:0] history[3];
  int valid_edges;
  bit checking = 1'b0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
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

  // the input sampled at the last edges, newest first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_edges = 0;
    end else begin
      history[2] = history[1];
      history[1] = history[0];
      history[0] = d;
      valid_edges++;
    end
  end

  always @(negedge clk) begin
    if (rst_n && checking) begin
      checks++;
      if (valid_edges >= 2 && q_two !== history[1]) begin
        fail($sformatf("two stages: q %h, expected %h", q_two, history[1]));
      end
      if (valid_edges >= 3 && q_three !== history[2]) begin
        fail($sformatf("three stages: q %h, expected %h", q_three, history[2]));
      end
      if (valid_edges == 1 && q_two !== RESET_VALUE) fail("two stages left reset too early");
      if (valid_edges < 3 && q_three !== '0) fail("three stages left reset too early");
    end
  end

  initial begin
    // start high so that the reset has an edge in every simulator
    rst_n = 1'b1;
    d = '0;
    #1;
    rst_n = 1'b0;
    #1;
    if (q_two !== RESET_VALUE || q_three !== '0) fail("reset values not applied");
    checking = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned change = 0; change < CHANGES; change++) begin
      @(negedge clk);
      d = WIDTH'($urandom);
      if ($urandom_range(0, 999) == 0) begin
        #2;
        rst_n = 1'b0;
        #1;
        resets_checked++;
        if (q_two !== RESET_VALUE || q_three !== '0) fail("asynchronous reset not applied");
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    $display("%0d checks, %0d resets, %0d errors", checks, resets_checked, errors);
    if (errors == 0 && checks > 0 && resets_checked > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
