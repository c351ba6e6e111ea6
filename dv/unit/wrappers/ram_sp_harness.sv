module ram_sp_harness #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned OPS    = 20_000,
    parameter  string       NAME   = "ram",
    parameter  int unsigned SEED   = 1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    output int   errors,
    output int   reads_checked,
    output int   holds_checked,
    output logic done
);

  logic              sleep;
  logic              ce;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  msa_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk  (clk),
      .sleep(sleep),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model               [DEPTH];
  bit               written             [DEPTH];
  logic [WIDTH-1:0] last_read;
  bit               last_known;
  bit               read_issued;
  logic [WIDTH-1:0] read_expected;
  bit               read_expected_known;
  int               accesses;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      value = (value << 32) | WIDTH'($urandom);
    end
    return value;
  endfunction

  // a small window of hot addresses makes reads hit recent writes
  function automatic logic [ADDR_W-1:0] random_address(input int unsigned hot_base);
    if ($urandom_range(0, 1) == 0) return ADDR_W'((hot_base + $urandom_range(0, 15)) % DEPTH);
    return ADDR_W'($urandom_range(0, DEPTH - 1));
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $error("%s: %s", NAME, what);
  endtask

  // the request of each clock, as sampled by the wrapper
  bit               response_due;
  logic [WIDTH-1:0] response_expected;
  bit               response_known;

  always @(posedge clk) begin
    response_due      <= read_issued && !sleep;
    response_expected <= read_expected;
    response_known    <= read_expected_known;
  end

  // response check, one clock after each read
  always @(negedge clk) begin
    if (response_due) begin
      if (response_known) begin
        reads_checked++;
        if (rdata !== response_expected) begin
          fail($sformatf("read data %h, expected %h", rdata, response_expected));
        end
      end
      last_read  = rdata;
      last_known = response_known;
    end else if (last_known) begin
      holds_checked++;
      if (rdata !== last_read) fail($sformatf("read data %h changed without a read", rdata));
    end
  end

  task automatic issue(input logic write, input logic [ADDR_W-1:0] address);
    ce    = 1'b1;
    we    = write;
    addr  = address;
    wdata = random_word();
    accesses++;
    read_issued = 1'b0;
    if (write) begin
      model[address]   = wdata;
      written[address] = 1'b1;
    end else begin
      read_issued         = 1'b1;
      read_expected       = model[address];
      read_expected_known = written[address];
    end
  endtask

  task automatic idle();
    read_issued = 1'b0;
    ce    = 1'b0;
    we    = 1'bx;
    addr  = 'x;
    wdata = 'x;
  endtask

  initial begin
    int unsigned hot_base;
    void'($urandom(SEED + $urandom));
    errors = 0;
    reads_checked = 0;
    holds_checked = 0;
    done = 1'b0;
    accesses = 0;
    last_known = 1'b0;
    read_issued = 1'b0;
    foreach (written[index]) written[index] = 1'b0;
    sleep = 1'b0;
    idle();

    // one word in every tile row and at both ends
    @(negedge clk);
    for (int unsigned address = 0; address < DEPTH; address += (DEPTH + 63) / 64) begin
      issue(1'b1, ADDR_W'(address));
      @(negedge clk);
    end
    issue(1'b1, ADDR_W'(DEPTH - 1));
    @(negedge clk);
    for (int unsigned address = 0; address < DEPTH; address += (DEPTH + 63) / 64) begin
      issue(1'b0, ADDR_W'(address));
      @(negedge clk);
    end
    issue(1'b0, ADDR_W'(DEPTH - 1));
    @(negedge clk);

    // random traffic with idle clocks and sleep periods
    hot_base = 0;
    for (int unsigned op = 0; op < OPS; op++) begin
      if ($urandom_range(0, 255) == 0) hot_base = $urandom_range(0, DEPTH - 1);
      case ($urandom_range(
          0, 19
      ))
        0, 1, 2: idle();
        3: begin
          idle();
          sleep = 1'b1;
          repeat ($urandom_range(1, 8)) @(negedge clk);
          sleep = 1'b0;
        end
        4, 5, 6, 7, 8, 9, 10: issue(1'b1, random_address(hot_base));
        default: issue(1'b0, random_address(hot_base));
      endcase
      @(negedge clk);
    end
    idle();
    @(negedge clk);
    @(negedge clk);

    // counters kept by the wrapper for the power checks
    if (dut.access_count != accesses) begin
      fail($sformatf("access_count %0d, expected %0d", dut.access_count, accesses));
    end
    if (dut.sleep_access_count != 0) begin
      fail($sformatf("sleep_access_count %0d", dut.sleep_access_count));
    end
    done = 1'b1;
  end

  // no macro enable while the wrapper sleeps
  if (WIDTH * DEPTH > 4096) begin : g_sleep_check
    always @(negedge clk) begin
      if (sleep && dut.g_macros.tile_ce !== '0) fail("macro enabled while asleep");
    end
  end

endmodule
