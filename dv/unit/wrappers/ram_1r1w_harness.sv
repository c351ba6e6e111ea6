module ram_1r1w_harness #(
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
    output int   collisions_checked,
    output int   holds_checked,
    output logic done
);

  logic              sleep;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  msa_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk  (clk),
      .sleep(sleep),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  logic [WIDTH-1:0] model               [DEPTH];
  bit               written             [DEPTH];
  logic [WIDTH-1:0] last_read;
  bit               last_known;
  bit               read_issued;
  bit               read_collides;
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

  function automatic logic [ADDR_W-1:0] random_address(input int unsigned hot_base);
    if ($urandom_range(0, 1) == 0) return ADDR_W'((hot_base + $urandom_range(0, 7)) % DEPTH);
    return ADDR_W'($urandom_range(0, DEPTH - 1));
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $error("%s: %s", NAME, what);
  endtask

  // the request of each clock, as sampled by the wrapper
  bit               response_due;
  bit               response_collides;
  logic [WIDTH-1:0] response_expected;
  bit               response_known;

  always @(posedge clk) begin
    response_due      <= read_issued;
    response_collides <= read_collides;
    response_expected <= read_expected;
    response_known    <= read_expected_known;
  end

  // response check, one clock after each read
  always @(negedge clk) begin
    if (response_due) begin
      if (response_known) begin
        reads_checked++;
        if (response_collides) collisions_checked++;
        if (rdata !== response_expected) begin
          fail($sformatf(
               "read data %h, expected %h%s",
               rdata,
               response_expected,
               response_collides ? " (write to the same address)" : ""
               ));
        end
      end
      last_read  = rdata;
      last_known = response_known;
    end else if (last_known) begin
      holds_checked++;
      if (rdata !== last_read) fail($sformatf("read data %h changed without a read", rdata));
    end
  end

  // The read is resolved against the model before this clock's write lands, because a read
  // that meets a write of the same address returns the stored word.
  task automatic drive(input bit read, input bit write, input logic [ADDR_W-1:0] read_address,
                       input logic [ADDR_W-1:0] write_address);
    re            = read;
    raddr         = read ? read_address : 'x;
    we            = write;
    waddr         = write ? write_address : 'x;
    wdata         = write ? random_word() : 'x;
    read_issued   = read;
    read_collides = read && write && read_address == write_address;
    if (read) begin
      read_expected       = model[read_address];
      read_expected_known = written[read_address];
      accesses++;
    end
    if (write) begin
      model[write_address]   = wdata;
      written[write_address] = 1'b1;
      accesses++;
    end
  endtask

  initial begin
    int unsigned hot_base;
    logic [ADDR_W-1:0] address;
    void'($urandom(SEED + $urandom));
    errors = 0;
    reads_checked = 0;
    collisions_checked = 0;
    holds_checked = 0;
    done = 1'b0;
    accesses = 0;
    last_known = 1'b0;
    foreach (written[index]) written[index] = 1'b0;
    sleep = 1'b0;
    drive(1'b0, 1'b0, '0, '0);

    // every word once, then read back while the next pass writes
    @(negedge clk);
    for (int unsigned word = 0; word < DEPTH; word++) begin
      drive(1'b0, 1'b1, '0, ADDR_W'(word));
      @(negedge clk);
    end
    for (int unsigned word = 0; word < DEPTH; word++) begin
      drive(1'b1, 1'b1, ADDR_W'(word), ADDR_W'((word + DEPTH / 2) % DEPTH));
      @(negedge clk);
    end

    // random traffic: independent ports, forced collisions, idle clocks and sleep
    hot_base = 0;
    for (int unsigned op = 0; op < OPS; op++) begin
      if ($urandom_range(0, 255) == 0) hot_base = $urandom_range(0, DEPTH - 1);
      case ($urandom_range(
          0, 19
      ))
        0, 1: drive(1'b0, 1'b0, '0, '0);
        2: begin
          drive(1'b0, 1'b0, '0, '0);
          sleep = 1'b1;
          repeat ($urandom_range(1, 8)) @(negedge clk);
          sleep = 1'b0;
        end
        3, 4, 5: begin
          address = random_address(hot_base);
          drive(1'b1, 1'b1, address, address);
        end
        default: begin
          drive(1'($urandom), 1'($urandom), random_address(hot_base), random_address(hot_base));
        end
      endcase
      @(negedge clk);
    end
    drive(1'b0, 1'b0, '0, '0);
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
      if (sleep && (dut.g_macros.tile_re !== '0 || dut.g_macros.tile_we !== '0)) begin
        fail("macro enabled while asleep");
      end
    end
  end

endmodule
