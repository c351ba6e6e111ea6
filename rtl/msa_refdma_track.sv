module msa_refdma_track #(
    parameter  int unsigned ENTRIES = 16,
    localparam int unsigned ID_W    = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input  logic               clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [        3:0] la_max,
    input  logic [        3:0] wr_max,
    // read request
    input  logic               rd_want,
    input  logic               rd_demand,
    input  logic               rd_room,
    output logic               rd_grant,
    output logic [   ID_W-1:0] rd_id,
    // write request
    input  logic               wr_want,
    input  logic               wr_room,
    output logic               wr_grant,
    output logic [   ID_W-1:0] wr_id,
    // completion
    input  logic               rd_release,
    input  logic [   ID_W-1:0] rd_release_id,
    input  logic               wr_release,
    input  logic [   ID_W-1:0] wr_release_id,
    // state
    output logic [ENTRIES-1:0] read_busy,
    output logic [ENTRIES-1:0] write_busy,
    output logic               empty
);

  typedef logic [ENTRIES-1:0] mask_t;
  typedef logic [COUNT_W-1:0] count_t;

  mask_t busy_q;
  mask_t write_q;
  mask_t ahead_q;
  count_t free_q;
  count_t ahead_count_q;
  count_t demand_count_q;
  count_t write_count_q;

  // limits, where zero acts as one
  logic [4:0] ahead_limit;
  logic [4:0] write_limit;

  assign ahead_limit = (la_max == '0) ? 5'd1 : {1'b0, la_max};
  assign write_limit = (wr_max == '0) ? 5'd1 : {1'b0, wr_max};

  // candidates: reads take the lowest free entry and writes the highest
  logic [ID_W-1:0] low_free;
  logic [ID_W-1:0] high_free;

  always_comb begin
    low_free = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (!busy_q[entry]) low_free = ID_W'(entry);
    end
  end

  always_comb begin
    high_free = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (!busy_q[entry]) high_free = ID_W'(entry);
    end
  end

  // admission, in the order demand read, write, look-ahead read
  // A look-ahead read or a write needs two free entries, so the last one always stays for the
  // demand read, and each counts the grant of higher rank in the same clock.
  logic demand_grant;
  logic rd_ok;
  logic wr_ok;

  assign demand_grant = rd_want & rd_room & rd_demand & (free_q != '0);
  assign wr_ok = (32'(free_q) >= 32'd2 + 32'(demand_grant)) &&
      (32'(write_count_q) < 32'(write_limit));
  assign wr_grant = wr_want & wr_room & wr_ok;
  assign rd_ok = rd_demand ? free_q != '0 :
      (32'(free_q) >= 32'd2 + 32'(wr_grant)) && (32'(ahead_count_q) < 32'(ahead_limit));
  assign rd_grant = rd_want & rd_room & rd_ok;
  assign rd_id = low_free;
  assign wr_id = high_free;

  // entries
  mask_t alloc_mask;
  mask_t release_mask;

  always_comb begin
    alloc_mask   = '0;
    release_mask = '0;
    if (rd_grant) alloc_mask[rd_id] = 1'b1;
    if (wr_grant) alloc_mask[wr_id] = 1'b1;
    if (rd_release) release_mask[rd_release_id] = 1'b1;
    if (wr_release) release_mask[wr_release_id] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= '0;
      write_q <= '0;
      ahead_q <= '0;
    end else if (rd_grant || wr_grant || rd_release || wr_release) begin
      busy_q <= (busy_q & ~release_mask) | alloc_mask;
      if (rd_grant) begin
        write_q[rd_id] <= 1'b0;
        ahead_q[rd_id] <= ~rd_demand;
      end
      if (wr_grant) begin
        write_q[wr_id] <= 1'b1;
        ahead_q[wr_id] <= 1'b0;
      end
    end
  end

  // counts
  logic rd_grant_ahead;
  logic rd_grant_demand;
  logic rd_release_ahead;
  logic rd_release_demand;

  assign rd_grant_ahead    = rd_grant & ~rd_demand;
  assign rd_grant_demand   = rd_grant & rd_demand;
  assign rd_release_ahead  = rd_release & ahead_q[rd_release_id];
  assign rd_release_demand = rd_release & ~ahead_q[rd_release_id];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q         <= count_t'(ENTRIES);
      ahead_count_q  <= '0;
      demand_count_q <= '0;
      write_count_q  <= '0;
    end else if (rd_grant || wr_grant || rd_release || wr_release) begin
      free_q <= free_q + count_t'(rd_release) + count_t'(wr_release) - count_t'(rd_grant) -
          count_t'(wr_grant);
      ahead_count_q <= ahead_count_q + count_t'(rd_grant_ahead) - count_t'(rd_release_ahead);
      demand_count_q <= demand_count_q + count_t'(rd_grant_demand) - count_t'(rd_release_demand);
      write_count_q <= write_count_q + count_t'(wr_grant) - count_t'(wr_release);
    end
  end

  assign read_busy  = busy_q & ~write_q;
  assign write_busy = busy_q & write_q;
  assign empty      = free_q == count_t'(ENTRIES);

  // assertions
`ifndef SYNTHESIS
  function automatic int ones(mask_t mask);
    int total;
    total = 0;
    for (int entry = 0; entry < ENTRIES; entry++) total += int'(mask[entry]);
    return total;
  endfunction

  a_read_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> !busy_q[rd_id])
  else $error("%m: read takes busy entry %0d", rd_id);

  a_write_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_grant |-> !busy_q[wr_id])
  else $error("%m: write takes busy entry %0d", wr_id);

  a_alloc_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant && wr_grant |-> rd_id != wr_id)
  else $error("%m: one entry allocated twice in a clock");

  a_read_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_release |-> busy_q[rd_release_id] && !write_q[rd_release_id])
  else $error("%m: read completion for id %0d, which holds no read", rd_release_id);

  a_write_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_release |-> busy_q[wr_release_id] && write_q[wr_release_id])
  else $error("%m: write response for id %0d, which holds no write", wr_release_id);

  a_release_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_release && wr_release |-> rd_release_id != wr_release_id)
  else $error("%m: one entry released twice in a clock");

  a_no_reuse_on_release :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_mask & release_mask) == '0)
  else $error("%m: entry released and allocated in one clock");

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_q) == ENTRIES - ones(busy_q))
  else $error("%m: free count %0d disagrees with the busy entries", free_q);

  a_kind_counts :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(write_count_q) == ones(
      busy_q & write_q
  ) && 32'(ahead_count_q) == ones(
      busy_q & ahead_q & ~write_q
  ) && 32'(demand_count_q) == ones(
      busy_q & ~ahead_q & ~write_q
  ))
  else $error("%m: kind counts disagree with the entries");

  // the reserved entry: look-ahead reads and writes never hold the last one
  a_reserved_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(ahead_count_q) + 32'(write_count_q) <= ENTRIES - 1)
  else $error("%m: look-ahead reads and writes hold every entry");

  // grant order at the ports
  // The writes outstanding are counted from the grants and responses and the cap is taken from
  // wr_max, so that a fault in the tracker's own counts or limits cannot hide a passed write.
  count_t writes_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) writes_seen_q <= '0;
    else writes_seen_q <= writes_seen_q + count_t'(wr_grant) - count_t'(wr_release);
  end

  a_write_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_grant && !rd_demand && wr_want && wr_room &&
      32'(writes_seen_q) < ((wr_max == '0) ? 32'd1 : 32'(wr_max)) |-> wr_grant)
  else $error("%m: look-ahead read granted while a write within WR_MAX waits");

  a_one_demand :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(demand_count_q) <= 1)
  else $error("%m: more than one demand read outstanding");

  a_demand_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_want && rd_demand && rd_room && demand_count_q == '0 |-> rd_grant)
  else $error("%m: demand read refused");

  a_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(ahead_count_q) <= 32'(ahead_limit) && 32'(write_count_q) <= 32'(write_limit))
  else $error("%m: outstanding count beyond its limit");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rd_want, rd_grant, wr_want, wr_grant, rd_release, wr_release}
  ))
  else $error("%m: unknown request or completion");
`endif

endmodule
