module msa_refdma_checks
  import msa_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   frame_start,
    input logic         [     MSA_AXI_ADDR_W-1:0] ref_base,
    input logic         [     MSA_AXI_ADDR_W-1:0] ref_base_b,
    input logic         [          MSA_COL_W-1:0] width,
    input logic         [          MSA_ROW_W-1:0] height,
    input logic         [                   23:0] ref_stride,
    input logic                                   mc,
    input logic signed  [        MSA_MC_DX_W-1:0] mc_dx,
    input logic signed  [        MSA_MC_DY_W-1:0] mc_dy,
    input logic                                   ref_buffer,
    input logic         [                   15:0] stride,
    input logic                                   comp,
    input logic                                   filtering,
    input logic         [          MSA_COL_W-1:0] width_last,
    input logic         [          MSA_ROW_W-1:0] height_last,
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
    input logic         [MSA_TRACKER_ENTRIES-1:0] write_busy,
    input logic         [                    1:0] bank_ce,
    input logic                                   table_write
);

  localparam int unsigned ENTRIES = MSA_TRACKER_ENTRIES;
  localparam int unsigned BURSTS = MSA_REF_BURSTS_PER_ROW;
  localparam int unsigned KEYS = MSA_MAX_HEIGHT * BURSTS;

  // A compressed row is checked as a whole and an uncompressed one burst by burst, so the key of
  // a burst is its row, or its row and place in the row.
  typedef logic [$clog2(KEYS+1)-1:0] key_t;

  // buffers and vector of the frame, fixed at its start
  logic                          mc_q;
  logic signed [MSA_MC_DX_W-1:0] dx_q;
  logic signed [MSA_MC_DY_W-1:0] dy_q;
  logic                          rd_buffer_q;
  logic                          wr_buffer_q;
  logic        [           23:0] rd_base_q;
  logic        [           23:0] wr_base_q;
  logic                          buffer_seen_q;
  logic                          buffer_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mc_q          <= 1'b0;
      rd_buffer_q   <= 1'b0;
      wr_buffer_q   <= 1'b0;
      buffer_seen_q <= 1'b0;
      buffer_next_q <= 1'b0;
    end else begin
      if (frame_start) begin
        mc_q        <= mc;
        rd_buffer_q <= ref_buffer;
        wr_buffer_q <= ref_buffer ^ mc;
      end
      buffer_seen_q <= 1'b1;
      buffer_next_q <= ref_buffer ^ (frame_start & mc);
    end
  end

  always_ff @(posedge clk) begin
    if (frame_start) begin
      dx_q      <= mc_dx;
      dy_q      <= mc_dy;
      rd_base_q <= ref_buffer ? ref_base_b[31:8] : ref_base[31:8];
      wr_base_q <= (ref_buffer ^ mc) ? ref_base_b[31:8] : ref_base[31:8];
    end
  end

  function automatic key_t key_of(logic [31:0] addr, logic [23:0] base);
    int unsigned page;
    int unsigned row;
    int unsigned burst;
    page  = 32'(addr[31:8] - base);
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
  assign ar_key = key_of(axi_req.ar.addr, rd_base_q);
  assign aw_key = key_of(axi_req.aw.addr, wr_base_q);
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

  // geometry and buffers of the frame, from its configuration at the start
  longint row_pages_q;
  longint row_bursts_q;
  longint frame_rows_q;
  longint buffer_pages_q;
  logic [23:0] buffer_base_q[2];

  always_ff @(posedge clk) begin
    if (frame_start) begin
      row_pages_q      <= longint'(ref_stride[23:8]);
      row_bursts_q     <= (longint'(width) + 127) / 128;
      frame_rows_q     <= longint'(height);
      buffer_pages_q   <= longint'(height) * longint'(ref_stride[23:8]);
      buffer_base_q[0] <= ref_base[31:8];
      buffer_base_q[1] <= ref_base_b[31:8];
    end
  end

  function automatic logic in_rows(logic [31:0] addr, logic [23:0] base);
    longint page;
    page = longint'(addr[31:8]) - longint'(base);
    return addr[7:0] == '0 && row_pages_q != 0 && page >= 0 &&
        page / row_pages_q < frame_rows_q && page % row_pages_q < row_bursts_q;
  endfunction

  // A buffer is told by address alone, so an address in two overlapping buffers names both.
  function automatic logic [1:0] buffers_of(logic [31:0] addr);
    logic [1:0] hits;
    for (int buffer = 0; buffer < 2; buffer++) begin
      hits[buffer] = longint'(addr[31:8]) >= longint'(buffer_base_q[buffer]) &&
          longint'(addr[31:8]) - longint'(buffer_base_q[buffer]) < buffer_pages_q;
    end
    return hits;
  endfunction

  // buffers that the frame's reads and writes can lie in, and those the frame before wrote
  logic [1:0] read_buffers_q;
  logic [1:0] write_buffers_q;
  logic [1:0] written_buffers_q;
  logic [1:0] read_buffers;
  logic [1:0] write_buffers;
  logic       read_any_q;
  logic       write_any_q;
  logic       written_any_q;
  logic       read_any;
  logic       write_any;

  assign read_buffers  = read_buffers_q & (ar_take ? buffers_of(axi_req.ar.addr) : 2'b11);
  assign write_buffers = write_buffers_q & (aw_take ? buffers_of(axi_req.aw.addr) : 2'b11);
  assign read_any      = read_any_q | ar_take;
  assign write_any     = write_any_q | aw_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_buffers_q    <= 2'b11;
      write_buffers_q   <= 2'b11;
      written_buffers_q <= 2'b11;
      read_any_q        <= 1'b0;
      write_any_q       <= 1'b0;
      written_any_q     <= 1'b0;
    end else if (frame_start) begin
      read_buffers_q    <= 2'b11;
      write_buffers_q   <= 2'b11;
      written_buffers_q <= write_buffers_q;
      read_any_q        <= 1'b0;
      write_any_q       <= 1'b0;
      written_any_q     <= write_any_q;
    end else begin
      read_buffers_q  <= read_buffers;
      write_buffers_q <= write_buffers;
      read_any_q      <= read_any;
      write_any_q     <= write_any;
    end
  end

  // buffers
  // Reads stay in the rows of the buffer named by BUF at the frame start and writes in those of
  // the buffer the frame writes. Each table bank serves its buffer.
  a_burst_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ar_take |-> in_rows(axi_req.ar.addr, rd_base_q)) and
      (aw_take |-> in_rows(axi_req.aw.addr, wr_base_q)))
  else $error("%m: burst outside the rows of its buffer");

  a_buffer_toggle :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_seen_q |-> ref_buffer == buffer_next_q)
  else $error("%m: BUF did not follow the frame starts with MC");

  // These three take the buffers from the addresses on the bus and never from BUF. A frame whose
  // predecessor wrote nothing, such as the first after a reset, has no read check.
  a_read_written_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_take && written_any_q |-> (read_buffers & written_buffers_q) != '0)
  else $error("%m: read at %08h outside the buffer that the frame before wrote", axi_req.ar.addr);

  a_in_place_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ar_take || aw_take) && !mc_q && read_any && write_any |->
      (read_buffers & write_buffers) != '0)
  else $error("%m: frame without MC reads and writes different buffers");

  a_mc_buffers_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ar_take || aw_take) && mc_q && read_any && write_any |->
      (read_buffers[0] && write_buffers[1]) || (read_buffers[1] && write_buffers[0]))
  else $error("%m: frame with MC reads and writes one buffer");

  a_table_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_ce[0] |-> (table_write ? !wr_buffer_q : !rd_buffer_q)) and
      (bank_ce[1] |-> (table_write ? wr_buffer_q : rd_buffer_q)))
  else $error("%m: length table bank %b accessed outside its buffer", bank_ce);

  // in-place order, for frames without MC
  // A read that AR still holds when the frame stops filtering can follow its burst's write,
  // because the head no longer waits for it, and its data is dropped.
  a_read_before_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_take && !mc_q && filtering |-> !aw_seen[ar_key])
  else $error("%m: read of %08h after its write", axi_req.ar.addr);

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_take && !mc_q && head_seen[aw_key] |-> rd_issued[aw_key] != '0 &&
      rd_returned[aw_key] == rd_issued[aw_key])
  else
    $error(
        "%m: write of %08h with %0d of %0d reads returned",
        axi_req.aw.addr,
        rd_returned[aw_key],
        rd_issued[aw_key]
    );

  // reference position of the head's next pixel in frames with MC
  int   ref_col;
  int   ref_row;
  logic head_has_ref;
  key_t ref_key;

  assign ref_col = int'(head_col) + 2 * int'(dx_q);
  assign ref_row = int'(head_row_q) + 2 * int'(dy_q);
  assign head_has_ref = ref_col >= 0 && ref_col <= int'(width_last) && ref_row >= 0 &&
      ref_row <= int'(height_last);
  assign ref_key = !head_has_ref ? key_t'(KEYS) :
      key_t'(comp ? ref_row * BURSTS : ref_row * BURSTS + ref_col / 128);

  a_mc_filtered_has_ref :
  assert property (@(posedge clk) disable iff (!rst_n) take_filter && mc_q |-> head_has_ref)
  else
    $error(
        "%m: pixel at column %0d of output row %0d filtered without a reference",
        head_col,
        head_row_q
    );

  a_mc_reference_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_filter && mc_q && !comp |-> rd_issued[ref_key] != '0 &&
      rd_returned[ref_key] == rd_issued[ref_key])
  else $error("%m: pixel filtered before its reference burst at row %0d returned", ref_row);

  a_mc_filtered_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && mc_q && filtering && head_has_ref |-> take_filter)
  else $error("%m: pixel at column %0d of output row %0d taken unfiltered", head_col, head_row_q);

  // Reads go in raster order, each burst once, and stay inside the window, whole rows when
  // compressed. A read of reference row r waits until the head is at most two rows before
  // output row r - 2 DY.
  int   window_col_first;
  int   window_col_last;
  int   window_row_first;
  int   window_row_last;
  int   ar_row;
  int   ar_burst;
  key_t ar_key_last_q;
  logic ar_any_q;

  assign window_col_first = dx_q > 0 ? 2 * int'(dx_q) : 0;
  assign window_col_last = int'(width_last) + (dx_q < 0 ? 2 * int'(dx_q) : 0);
  assign window_row_first = dy_q > 0 ? 2 * int'(dy_q) : 0;
  assign window_row_last = int'(height_last) + (dy_q < 0 ? 2 * int'(dy_q) : 0);
  assign ar_row = int'(ar_key) / BURSTS;
  assign ar_burst = int'(ar_key) % BURSTS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_any_q <= 1'b0;
    end else if (frame_start) begin
      ar_any_q <= 1'b0;
    end else if (ar_take) begin
      ar_any_q      <= 1'b1;
      ar_key_last_q <= ar_key;
    end
  end

  a_mc_read_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_take && mc_q |-> comp ? !ar_any_q || ar_key >= ar_key_last_q :
      rd_issued[ar_key] == '0 && (!ar_any_q || ar_key > ar_key_last_q))
  else $error("%m: burst at %08h read twice or out of order", axi_req.ar.addr);

  a_mc_read_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_take && mc_q |-> window_col_first <= window_col_last &&
      window_row_first <= window_row_last && ar_row >= window_row_first &&
      ar_row <= window_row_last && (comp || (ar_burst >= window_col_first / 128 &&
      ar_burst <= window_col_last / 128)))
  else $error("%m: read at %08h outside the window", axi_req.ar.addr);

  a_mc_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_take && mc_q |-> ar_row - 2 * int'(dy_q) <= int'(head_row_q) + 2)
  else
    $error("%m: read of reference row %0d while the head is at output row %0d", ar_row, head_row_q);

  // The uncompressed demand read of a frame with MC is the burst of the head's next reference,
  // which goes out in the clock after its grant.
  logic demand_sent_q;
  key_t demand_key_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demand_sent_q <= 1'b0;
    end else begin
      demand_sent_q <= rd_grant && rd_demand && mc_q && !comp && !frame_start;
      demand_key_q  <= ref_key;
    end
  end

  a_mc_demand_needed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_grant && rd_demand && mc_q && !comp |-> head_has_ref && rd_issued[ref_key] == '0)
  else $error("%m: demand read while the head's next pixel needs no burst");

  a_mc_demand_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      demand_sent_q |-> axi_req.ar_valid && ar_key == demand_key_q)
  else $error("%m: demand read to %08h is not the burst of the head's reference", axi_req.ar.addr);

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
    .width        (cfg_pipe.width),
    .height       (cfg_pipe.height),
    .ref_stride   (cfg_pipe.ref_stride),
    .mc           (cfg_pipe.mc),
    .mc_dx        (cfg_pipe.mc_dx),
    .mc_dy        (cfg_pipe.mc_dy),
    .ref_buffer   (ref_buffer_q),
    .stride       (stride_q),
    .comp         (comp_q),
    .filtering    (filtering),
    .width_last   (width_last_q),
    .height_last  (height_last_q),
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
    .write_busy   (write_busy),
    .bank_ce      (bank_ce),
    .table_write  (table_write)
);
