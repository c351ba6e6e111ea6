module msa_refdma_checks
  import msa_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   frame_start,
    input logic         [     MSA_AXI_ADDR_W-1:0] ref_base,
    input logic         [     MSA_AXI_ADDR_W-1:0] ref_base_b,
    input logic                                   mc,
    input logic                                   tnr_en,
    input logic         [                   15:0] stride,
    input logic                                   comp,
    input logic                                   take,
    input logic                                   take_filter,
    input logic         [          MSA_COL_W-1:0] head_col,
    input logic                                   head_row_last,
    input msa_axi_req_t                           axi_req,
    input msa_axi_rsp_t                           axi_rsp,
    input logic                                   rd_grant,
    input logic                                   rd_demand,
    input logic                                   wr_grant,
    input logic         [MSA_TRACKER_ENTRIES-1:0] read_busy,
    input logic         [MSA_TRACKER_ENTRIES-1:0] write_busy
);

  localparam int unsigned ENTRIES = MSA_TRACKER_ENTRIES;
  localparam int unsigned BURSTS = MSA_REF_BURSTS_PER_ROW;
  localparam int unsigned KEYS = MSA_MAX_HEIGHT * BURSTS;

  // A compressed row is checked as a whole and an uncompressed one burst by burst, so the key of
  // a burst is its row, or its row and place in the row.
  typedef logic [$clog2(KEYS+1)-1:0] key_t;

  logic [23:0] base_q;
  logic        buffer_q;
  logic        mc_q;

  // A frame with MC reads one buffer and writes the other, so the in-place checks skip it. The
  // others run on the buffer that BUF names.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_q <= 1'b0;
      mc_q     <= 1'b0;
    end else if (frame_start) begin
      if (tnr_en && mc) buffer_q <= !buffer_q;
      mc_q <= tnr_en && mc;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_start) base_q <= buffer_q ? ref_base_b[31:8] : ref_base[31:8];
  end

  function automatic key_t key_of(logic [31:0] addr);
    int unsigned page;
    int unsigned row;
    int unsigned burst;
    page  = 32'(addr[31:8] - base_q);
    row   = (stride == '0) ? 0 : page / 32'(stride);
    burst = page - row * 32'(stride);
    if (row >= MSA_MAX_HEIGHT || burst >= BURSTS) return key_t'(KEYS);
    return key_t'(comp ? row * BURSTS : row * BURSTS + burst);
  endfunction

  // reads issued and returned per key, the first write of each key, and the keys whose first
  // pixel the head took while the frame filtered
  logic        [7:0] rd_issued  [ KEYS+1];
  logic        [7:0] rd_returned[ KEYS+1];
  logic              aw_seen    [ KEYS+1];
  logic              head_seen  [ KEYS+1];
  key_t              id_key     [ENTRIES];
  int unsigned       head_row_q;

  logic              ar_take;
  logic              aw_take;
  logic              r_end;
  key_t              ar_key;
  key_t              aw_key;
  key_t              r_key;
  key_t              head_key;
  logic              head_first;

  assign ar_take = axi_req.ar_valid & axi_rsp.ar_ready;
  assign aw_take = axi_req.aw_valid & axi_rsp.aw_ready;
  assign r_end = axi_rsp.r_valid & axi_req.r_ready & axi_rsp.r.last;
  assign ar_key = key_of(axi_req.ar.addr);
  assign aw_key = key_of(axi_req.aw.addr);
  assign r_key = id_key[axi_rsp.r.id];
  assign head_first = comp ? head_col == '0 : head_col[6:0] == '0;
  assign head_key = key_t'(comp ? head_row_q * BURSTS : head_row_q * BURSTS + 32'(head_col[11:7]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_row_q <= 0;
      for (int key = 0; key <= KEYS; key++) begin
        rd_issued[key]   <= '0;
        rd_returned[key] <= '0;
        aw_seen[key]     <= 1'b0;
        head_seen[key]   <= 1'b0;
      end
    end else if (frame_start) begin
      head_row_q <= 0;
      for (int key = 0; key <= KEYS; key++) begin
        rd_issued[key]   <= '0;
        rd_returned[key] <= '0;
        aw_seen[key]     <= 1'b0;
        head_seen[key]   <= 1'b0;
      end
    end else begin
      if (take && head_row_last) head_row_q <= head_row_q + 1;
      if (ar_take) begin
        rd_issued[ar_key]     <= rd_issued[ar_key] + 1'b1;
        id_key[axi_req.ar.id] <= ar_key;
      end
      if (r_end) rd_returned[r_key] <= rd_returned[r_key] + 1'b1;
      if (aw_take) aw_seen[aw_key] <= 1'b1;
      if (take_filter && head_first) head_seen[head_key] <= 1'b1;
    end
  end

  // entries free in the tracker
  int unsigned free_entries;

  assign free_entries = ENTRIES - $countones(read_busy | write_busy);

  // in-place order
  a_burst_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || mc_q)
      (ar_take |-> ar_key != key_t'(KEYS)) and (aw_take |-> aw_key != key_t'(KEYS)))
  else $error("%m: burst outside the frame's rows");

  a_read_before_write :
  assert property (@(posedge clk) disable iff (!rst_n || mc_q) ar_take |-> !aw_seen[ar_key])
  else $error("%m: read of %08h after its write", axi_req.ar.addr);

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || mc_q)
      aw_take && head_seen[aw_key] |-> rd_issued[aw_key] != '0 &&
      rd_returned[aw_key] == rd_issued[aw_key])
  else
    $error(
        "%m: write of %08h with %0d of %0d reads returned",
        axi_req.aw.addr,
        rd_returned[aw_key],
        rd_issued[aw_key]
    );

  // the reserved entry
  a_ahead_spare :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant && !rd_demand |-> free_entries >= 2)
  else $error("%m: look-ahead read takes the last free entry");

  a_write_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_grant |-> free_entries >= 2 + 32'(rd_grant))
  else $error("%m: write takes the last free entry");

endmodule

bind msa_refdma msa_refdma_checks u_refdma_checks (
    .clk          (clk),
    .rst_n        (rst_n),
    .frame_start  (frame_start),
    .ref_base     (cfg_pipe.ref_base),
    .ref_base_b   (cfg_pipe.ref_base_b),
    .mc           (cfg_pipe.mc),
    .tnr_en       (cfg_pipe.tnr_en),
    .stride       (stride_q),
    .comp         (comp_q),
    .take         (take),
    .take_filter  (take_filter),
    .head_col     (head_col),
    .head_row_last(head_row_last),
    .axi_req      (axi_req_o),
    .axi_rsp      (axi_rsp_i),
    .rd_grant     (rd_grant),
    .rd_demand    (rd_demand),
    .wr_grant     (wr_grant),
    .read_busy    (read_busy),
    .write_busy   (write_busy)
);
