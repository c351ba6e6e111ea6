module msa_stats_hist #(
    parameter  int unsigned BINS    = 256,
    parameter  int unsigned COUNT_W = 24,
    localparam int unsigned BIN_W   = $clog2(BINS),
    localparam int unsigned BANKS   = 2
) (
    input  logic               clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               sleep,
    input  logic               hit_valid,
    input  logic               hit_bank,
    input  logic [  BIN_W-1:0] hit_bin,
    input  logic               clear,
    input  logic               clear_bank,
    input  logic               read_valid,
    input  logic               read_bank,
    input  logic [  BIN_W-1:0] read_bin,
    output logic [COUNT_W-1:0] read_count,
    output logic [  BANKS-1:0] pending
);

  typedef logic [BIN_W-1:0] bin_t;
  typedef logic [COUNT_W-1:0] count_t;

  function automatic count_t saturating_increment(input count_t count);
    return (count == '1) ? count : count + count_t'(1);
  endfunction

  // per-bin written flags: a bin not yet written in the bank's frame reads as zero
  logic   [BANKS-1:0][BINS-1:0] present_q;

  logic                         hit_present;
  logic                         read_present;

  // ram ports
  logic   [BANKS-1:0]           ram_re;
  bin_t   [BANKS-1:0]           ram_raddr;
  count_t [BANKS-1:0]           ram_rdata;
  logic   [BANKS-1:0]           ram_we;

  // stage 1: read data back
  logic                         s1_valid;
  logic                         s1_bank;
  bin_t                         s1_bin;
  logic                         s1_present;
  logic                         s1_from_s2;
  logic                         s1_from_written;
  count_t                       s1_base;

  // stage 2: increment and write
  logic                         s2_valid;
  logic                         s2_bank;
  bin_t                         s2_bin;
  count_t                       s2_old;
  count_t                       s2_new;

  // last write, for the read issued as it was written
  logic                         written_valid;
  logic                         written_bank;
  bin_t                         written_bin;
  count_t                       written_count;

  // window read
  logic                         window_bank;
  logic                         window_present;

  assign hit_present  = present_q[hit_bank][hit_bin];
  assign read_present = present_q[read_bank][read_bin];

  // Each bank is its own RAM, so a window read of the finished bank never competes with an
  // update of the running one for the single read port.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    always_comb begin
      ram_re[bank]    = 1'b0;
      ram_raddr[bank] = hit_bin;
      if (hit_valid && hit_bank == 1'(bank)) begin
        ram_re[bank] = hit_present;
      end else if (read_valid && read_bank == 1'(bank)) begin
        ram_re[bank]    = read_present;
        ram_raddr[bank] = read_bin;
      end
    end

    assign ram_we[bank] = s2_valid && s2_bank == 1'(bank);

    msa_ram_1r1w #(
        .WIDTH(COUNT_W),
        .DEPTH(BINS)
    ) u_ram (
        .clk  (clk),
        .sleep(sleep),
        .re   (ram_re[bank]),
        .raddr(ram_raddr[bank]),
        .rdata(ram_rdata[bank]),
        .we   (ram_we[bank]),
        .waddr(s2_bin),
        .wdata(s2_new)
    );
  end

  // valid pipe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid      <= 1'b0;
      s2_valid      <= 1'b0;
      written_valid <= 1'b0;
    end else begin
      s1_valid      <= hit_valid;
      s2_valid      <= s1_valid;
      written_valid <= s2_valid;
    end
  end

  // stage 1
  always_ff @(posedge clk) begin
    if (hit_valid) begin
      s1_bank    <= hit_bank;
      s1_bin     <= hit_bin;
      s1_present <= hit_present;
    end
  end

  // The read missed the writes of the two updates ahead of it. The newer of them wins, then the
  // older one, then the RAM, and a bin not yet written this frame starts from zero.
  assign s1_from_s2 = s2_valid && s2_bank == s1_bank && s2_bin == s1_bin;
  assign s1_from_written = written_valid && written_bank == s1_bank && written_bin == s1_bin;

  always_comb begin
    if (s1_from_s2) begin
      s1_base = s2_new;
    end else if (s1_from_written) begin
      s1_base = written_count;
    end else if (s1_present) begin
      s1_base = ram_rdata[s1_bank];
    end else begin
      s1_base = '0;
    end
  end

  // stage 2
  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_bank <= s1_bank;
      s2_bin  <= s1_bin;
      s2_old  <= s1_base;
    end
  end

  assign s2_new = saturating_increment(s2_old);

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      written_bank  <= s2_bank;
      written_bin   <= s2_bin;
      written_count <= s2_new;
    end
  end

  // written flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      present_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (clear && clear_bank == 1'(bank)) begin
          present_q[bank] <= '0;
        end else if (s2_valid && s2_bank == 1'(bank)) begin
          present_q[bank][s2_bin] <= 1'b1;
        end
      end
    end
  end

  // window read data, one clock after read_valid
  always_ff @(posedge clk) begin
    if (read_valid) begin
      window_bank    <= read_bank;
      window_present <= read_present;
    end
  end

  assign read_count = window_present ? ram_rdata[window_bank] : '0;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      pending[bank] = (s1_valid && s1_bank == 1'(bank)) || (s2_valid && s2_bank == 1'(bank));
    end
  end

  // assertions
  a_no_update_asleep :
  assert property (@(posedge clk) disable iff (!rst_n) !(sleep && (hit_valid || s1_valid || s2_valid)))
  else $error("msa_stats_hist: update while sleep is high");

  a_no_read_asleep :
  assert property (@(posedge clk) disable iff (!rst_n) !(sleep && read_valid))
  else $error("msa_stats_hist: window read while sleep is high");

  a_read_apart_from_updates :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid |-> !(hit_valid && hit_bank == read_bank) && !pending[read_bank])
  else $error("msa_stats_hist: window read of a bank with updates in flight");

  a_clear_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear |-> !(hit_valid && hit_bank == clear_bank) && !pending[clear_bank])
  else $error("msa_stats_hist: clear of a bank with updates in flight");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({hit_valid, clear, read_valid}))
  else $error("msa_stats_hist: unknown control");

  a_known_write :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> !$isunknown(
      {s2_bank, s2_bin, s2_new}
  ))
  else $error("msa_stats_hist: unknown update");

endmodule
