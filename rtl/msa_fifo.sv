module msa_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               flush,
    input  logic               push,
    input  logic [  WIDTH-1:0] wdata,
    input  logic               pop,
    output logic [  WIDTH-1:0] rdata,
    output logic               empty,
    output logic               full,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_FLOPS = WIDTH * DEPTH <= FLOP_MAX_BITS;
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic [COUNT_W-1:0] count_q;

  // occupancy
  // A flush empties the queue in one clock, and a push or a pop in that clock is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (flush) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign count = count_q;
  assign full  = count_q == COUNT_W'(DEPTH);

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [PTR_W-1:0] write_ptr;
    logic [PTR_W-1:0] read_ptr;

    always_ff @(posedge clk) begin
      if (push && !flush) mem[write_ptr] <= wdata;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr <= '0;
      end else if (flush) begin
        write_ptr <= '0;
      end else if (push) begin
        write_ptr <= (write_ptr == LAST) ? '0 : write_ptr + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ptr <= '0;
      end else if (flush) begin
        read_ptr <= '0;
      end else if (pop) begin
        read_ptr <= (read_ptr == LAST) ? '0 : read_ptr + 1'b1;
      end
    end

    // pointer values past the last entry read as zero, so the read mux never indexes past its end
    logic [WIDTH-1:0] read_slots[2**PTR_W];

    for (genvar slot = 0; slot < 2 ** PTR_W; slot++) begin : g_slot
      if (slot < DEPTH) begin : g_entry
        assign read_slots[slot] = mem[slot];
      end else begin : g_spare
        assign read_slots[slot] = '0;
      end
    end

    assign rdata = read_slots[read_ptr];
    assign empty = count_q == '0;
  end else begin : g_ram
    // The RAM answers a clock after the read, so the oldest two entries wait in flops
    // and a read is issued whenever that pair has room, which keeps rdata ahead of pop.
    localparam int unsigned HEAD_DEPTH = 2;

    logic [PTR_W-1:0] ram_write_ptr;
    logic [PTR_W-1:0] ram_read_ptr;
    logic [COUNT_W-1:0] ram_count;
    logic ram_read;
    logic ram_write;
    logic [WIDTH-1:0] ram_rdata;
    logic read_pending;

    logic [1:0] head_count;
    logic [1:0] head_after_pop;
    logic [1:0] head_fill;
    logic [WIDTH-1:0] head_data[HEAD_DEPTH];
    logic bypass;

    // issue
    assign head_after_pop = head_count - {1'b0, pop};
    assign head_fill = head_after_pop + {1'b0, read_pending};
    assign bypass = ~flush & push & (ram_count == '0) & (head_fill < 2'(HEAD_DEPTH));
    assign ram_write = ~flush & push & ~bypass;
    assign ram_read = ~flush & (ram_count != '0) & (head_fill < 2'(HEAD_DEPTH));

    msa_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk  (clk),
        .sleep(1'b0),
        .re   (ram_read),
        .raddr(ram_read_ptr),
        .rdata(ram_rdata),
        .we   (ram_write),
        .waddr(ram_write_ptr),
        .wdata(wdata)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_write_ptr <= '0;
      end else if (flush) begin
        ram_write_ptr <= '0;
      end else if (ram_write) begin
        ram_write_ptr <= (ram_write_ptr == LAST) ? '0 : ram_write_ptr + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_read_ptr <= '0;
      end else if (flush) begin
        ram_read_ptr <= '0;
      end else if (ram_read) begin
        ram_read_ptr <= (ram_read_ptr == LAST) ? '0 : ram_read_ptr + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_count <= '0;
      end else if (flush) begin
        ram_count <= '0;
      end else if (ram_write != ram_read) begin
        ram_count <= ram_write ? ram_count + 1'b1 : ram_count - 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) read_pending <= 1'b0;
      else read_pending <= ram_read;
    end

    // head pair: the word read last clock lands first, then a bypassed push behind it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_count <= '0;
      end else if (flush) begin
        head_count <= '0;
      end else if (pop || read_pending || bypass) begin
        head_count <= head_fill + {1'b0, bypass};
      end
    end

    always_ff @(posedge clk) begin
      if (read_pending && head_after_pop == 2'd0) begin
        head_data[0] <= ram_rdata;
      end else if (bypass && head_after_pop == 2'd0) begin
        head_data[0] <= wdata;
      end else if (pop && head_count == 2'd2) begin
        head_data[0] <= head_data[1];
      end
    end

    always_ff @(posedge clk) begin
      if (read_pending && head_after_pop == 2'd1) begin
        head_data[1] <= ram_rdata;
      end else if (bypass && head_fill == 2'd1) begin
        head_data[1] <= wdata;
      end
    end

    assign rdata = head_data[0];
    assign empty = head_count == 2'd0;

    a_head_room :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(head_fill) + 32'(bypass) <= HEAD_DEPTH)
    else $error("%m: head pair overrun");

    // with words in the RAM, the head pair and the read in flight hold two
    a_head_primed :
    assert property (@(posedge clk) disable iff (!rst_n)
        ram_count != '0 |-> 32'(head_count) + 32'(read_pending) == HEAD_DEPTH)
    else $error("%m: head pair not primed");

    a_empty_exact :
    assert property (@(posedge clk) disable iff (!rst_n) empty == (count_q == '0))
    else $error("%m: empty flag disagrees with the count");
  end

  // assertions
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full))
  else $error("%m: push while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
  else $error("%m: pop while empty");

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= DEPTH)
  else $error("%m: count beyond depth");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({flush, push, pop}))
  else $error("%m: unknown flush, push or pop");

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> empty && count_q == '0)
  else $error("%m: not empty after a flush");

endmodule
