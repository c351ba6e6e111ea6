module fifo_harness #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned OPS     = 20_000,
    parameter  string       NAME    = "fifo",
    parameter  int unsigned SEED    = 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic clk,
    output int   errors,
    output int   pops_checked,
    output int   fulls_seen,
    output int   resets_done,
    output int   flushes_done,
    output logic done
);

  logic               rst_n;
  logic               flush;
  logic               push;
  logic [  WIDTH-1:0] wdata;
  logic               pop;
  logic [  WIDTH-1:0] rdata;
  logic               empty;
  logic               full;
  logic [COUNT_W-1:0] count;

  msa_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .push (push),
      .wdata(wdata),
      .pop  (pop),
      .rdata(rdata),
      .empty(empty),
      .full (full),
      .count(count)
  );

  logic [WIDTH-1:0] model[$];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      value = (value << 32) | WIDTH'($urandom);
    end
    return value;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $error("%s: %s", NAME, what);
  endtask

  // flags, count and head against the model, before this clock's request
  task automatic check_state();
    if (empty !== (model.size() == 0)) begin
      fail($sformatf("empty %b with %0d entries", empty, model.size()));
    end
    if (full !== (model.size() == DEPTH)) begin
      fail($sformatf("full %b with %0d entries", full, model.size()));
    end
    if (count !== COUNT_W'(model.size())) begin
      fail($sformatf("count %0d with %0d entries", count, model.size()));
    end
    if (model.size() != 0 && rdata !== model[0]) begin
      fail($sformatf("head %h, expected %h", rdata, model[0]));
    end
  endtask

  initial begin
    int unsigned push_weight;
    int unsigned pop_weight;
    void'($urandom(SEED + $urandom));
    errors = 0;
    pops_checked = 0;
    fulls_seen = 0;
    resets_done = 0;
    flushes_done = 0;
    done = 1'b0;
    rst_n = 1'b0;
    flush = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    wdata = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    push_weight = 50;
    pop_weight = 50;
    for (int unsigned op = 0; op < OPS; op++) begin
      // phases that fill, drain or balance
      if (op % 500 == 0) begin
        case ($urandom_range(
            0, 3
        ))
          0: begin
            push_weight = 90;
            pop_weight  = 20;
          end
          1: begin
            push_weight = 20;
            pop_weight  = 90;
          end
          2: begin
            push_weight = 100;
            pop_weight  = 100;
          end
          default: begin
            push_weight = 50;
            pop_weight  = 50;
          end
        endcase
      end

      // reset in mid-traffic
      if ($urandom_range(0, 2999) == 0) begin
        push  = 1'b0;
        pop   = 1'b0;
        rst_n = 1'b0;
        repeat ($urandom_range(1, 3)) @(negedge clk);
        rst_n = 1'b1;
        model.delete();
        resets_done++;
      end

      check_state();
      if (full) fulls_seen++;
      push  = !full && $urandom_range(1, 100) <= push_weight;
      pop   = !empty && $urandom_range(1, 100) <= pop_weight;
      wdata = push ? random_word() : 'x;
      // a flush drops the push and the pop of its own clock
      flush = $urandom_range(0, 399) == 0;
      if (flush) begin
        model.delete();
        flushes_done++;
      end else begin
        if (pop) begin
          pops_checked++;
          void'(model.pop_front());
        end
        if (push) model.push_back(wdata);
      end
      @(negedge clk);
    end

    flush = 1'b0;
    push  = 1'b0;
    pop   = 1'b0;
    check_state();

    // drain
    while (model.size() != 0) begin
      pop = 1'b1;
      pops_checked++;
      void'(model.pop_front());
      @(negedge clk);
      pop = 1'b0;
      check_state();
    end
    done = 1'b1;
  end

endmodule
