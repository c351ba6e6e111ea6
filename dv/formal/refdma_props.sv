module track_props #(
    parameter  int unsigned ENTRIES = 16,
    parameter  int unsigned ROOM_WAIT = 4,
    localparam int unsigned ID_W    = $clog2(ENTRIES),
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input logic            clk,
    input logic [     3:0] la_max,
    input logic [     3:0] wr_max,
    input logic            rd_want,
    input logic            rd_demand,
    input logic            rd_room,
    input logic            wr_want,
    input logic            wr_room,
    input logic            rd_release,
    input logic [ID_W-1:0] rd_release_id,
    input logic            wr_release,
    input logic [ID_W-1:0] wr_release_id
);

  typedef logic [ENTRIES-1:0] mask_t;
  typedef logic [COUNT_W-1:0] count_t;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic             rd_grant;
  logic  [ID_W-1:0] rd_id;
  logic             wr_grant;
  logic  [ID_W-1:0] wr_id;
  mask_t            read_busy;
  mask_t            write_busy;
  logic             empty;

  msa_refdma_track #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .la_max       (la_max),
      .wr_max       (wr_max),
      .rd_want      (rd_want),
      .rd_demand    (rd_demand),
      .rd_room      (rd_room),
      .rd_grant     (rd_grant),
      .rd_id        (rd_id),
      .wr_want      (wr_want),
      .wr_room      (wr_room),
      .wr_grant     (wr_grant),
      .wr_id        (wr_id),
      .rd_release   (rd_release),
      .rd_release_id(rd_release_id),
      .wr_release   (wr_release),
      .wr_release_id(wr_release_id),
      .read_busy    (read_busy),
      .write_busy   (write_busy),
      .empty        (empty)
  );

  // outstanding bursts as the bus sees them
  mask_t ahead_q;
  mask_t demand_q;
  mask_t write_q;
  mask_t held;

  assign held = ahead_q | demand_q | write_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_q  <= '0;
      demand_q <= '0;
      write_q  <= '0;
    end else begin
      if (rd_release) begin
        ahead_q[rd_release_id]  <= 1'b0;
        demand_q[rd_release_id] <= 1'b0;
      end
      if (wr_release) write_q[wr_release_id] <= 1'b0;
      if (rd_grant && rd_demand) demand_q[rd_id] <= 1'b1;
      if (rd_grant && !rd_demand) ahead_q[rd_id] <= 1'b1;
      if (wr_grant) write_q[wr_id] <= 1'b1;
    end
  end

  function automatic count_t ones(mask_t mask);
    count_t total;
    total = '0;
    for (int entry = 0; entry < ENTRIES; entry++) total += count_t'(mask[entry]);
    return total;
  endfunction

  count_t held_count;
  count_t free_count;
  count_t ahead_count;
  count_t demand_count;
  count_t write_count;
  logic [4:0] ahead_limit;
  logic [4:0] write_limit;

  assign ahead_count  = ones(ahead_q);
  assign demand_count = ones(demand_q);
  assign write_count  = ones(write_q);
  assign held_count   = ahead_count + demand_count + write_count;
  assign free_count   = count_t'(ENTRIES) - held_count;
  assign ahead_limit  = (la_max == '0) ? 5'd1 : {1'b0, la_max};
  assign write_limit  = (wr_max == '0) ? 5'd1 : {1'b0, wr_max};

  // environment
  // The limits change only while the tracker is empty, as they are loaded at a frame start.
  // The read side asks for a demand read only while none is outstanding, which refdma_props
  // checks on msa_refdma_rd to a bounded depth.
  logic [3:0] la_max_q;
  logic [3:0] wr_max_q;

  always_ff @(posedge clk) begin
    la_max_q <= la_max;
    wr_max_q <= wr_max;
  end

  always_comb begin
    if (rst_n) begin
      if (held != '0) assume (la_max == la_max_q && wr_max == wr_max_q);
      if (rd_release) assume (ahead_q[rd_release_id] || demand_q[rd_release_id]);
      if (wr_release) assume (write_q[wr_release_id]);
      if (rd_want && rd_demand) assume (demand_q == '0);
    end
  end

  // entries and IDs
  always_comb begin
    if (rst_n) begin
      a_read_id_free : assert (!rd_grant || !held[rd_id]);
      a_write_id_free : assert (!wr_grant || !held[wr_id]);
      a_ids_differ : assert (!(rd_grant && wr_grant) || rd_id != wr_id);
      a_busy_match : assert (read_busy == (ahead_q | demand_q) && write_busy == write_q);
      a_free_count : assert (u_dut.free_q == free_count && empty == (held == '0));
      a_limits : assert (5'(ahead_count) <= ahead_limit && 5'(write_count) <= write_limit);
      a_one_demand : assert (demand_count <= count_t'(1));
    end
  end

  // tracker state agrees with the bus
  always_comb begin
    if (rst_n) begin
      a_state_kinds : assert ((ahead_q & demand_q) == '0 && ((ahead_q | demand_q) & write_q) == '0);
      a_state_busy : assert (u_dut.busy_q == held && (u_dut.write_q & held) == write_q);
      a_state_ahead : assert ((u_dut.ahead_q & (ahead_q | demand_q)) == ahead_q);
      a_state_counts :
      assert (u_dut.ahead_count_q == ahead_count && u_dut.demand_count_q == demand_count &&
          u_dut.write_count_q == write_count);
    end
  end

  // the reserved entry
  always_comb begin
    if (rst_n) begin
      a_ahead_spare :
      assert (!(rd_grant && !rd_demand) || free_count - count_t'(wr_grant) >= count_t'(2));
      a_write_spare :
      assert (!wr_grant || free_count - count_t'(rd_grant && rd_demand) >= count_t'(2));
      a_write_first :
      assert (!(rd_grant && !rd_demand && wr_want && wr_room && 5'(write_count) < write_limit) ||
          wr_grant);
      a_reserved : assert (32'(ahead_count) + 32'(write_count) <= ENTRIES - 1);
      a_demand_free : assert (!(rd_want && rd_demand) || free_count != '0);
      a_demand_served : assert (!(rd_want && rd_demand && rd_room) || rd_grant);
    end
  end

  // progress
  // rd_room stays low for fewer than ROOM_WAIT clocks in a row, and the read side holds a demand
  // request until it is granted, as msa_refdma_rd does while the frame filters.
  logic [3:0] room_wait_q;
  logic [3:0] demand_wait_q;
  logic       demand_asked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room_wait_q    <= '0;
      demand_wait_q  <= '0;
      demand_asked_q <= 1'b0;
    end else begin
      room_wait_q    <= rd_room ? '0 : room_wait_q + 1'b1;
      demand_wait_q  <= rd_want && rd_demand && !rd_grant ? demand_wait_q + 1'b1 : '0;
      demand_asked_q <= rd_want && rd_demand && !rd_grant;
    end
  end

`ifdef PROGRESS
  always_comb begin
    if (rst_n) begin
      assume (32'(room_wait_q) < ROOM_WAIT);
      if (demand_asked_q) assume (rd_want && rd_demand);
      a_demand_bound : assert (32'(demand_wait_q) < ROOM_WAIT);
    end
  end
`endif

  // reachability
  always_comb begin
    if (rst_n) begin
      c_demand_last : cover (rd_grant && rd_demand && 32'(held_count) == ENTRIES - 1);
      c_ahead_refused :
      cover (rd_want && !rd_demand && rd_room && !rd_grant && free_count == count_t'(1) &&
          5'(ahead_count) < ahead_limit);
      c_write_refused :
      cover (wr_want && wr_room && !wr_grant && !rd_grant && free_count == count_t'(1) &&
          5'(write_count) < write_limit);
      c_demand_wait : cover (rd_grant && rd_demand && 32'(demand_wait_q) == ROOM_WAIT - 1);
      c_ahead_yields :
      cover (rd_want && !rd_demand && rd_room && !rd_grant && wr_grant &&
          free_count == count_t'(2) && 5'(ahead_count) < ahead_limit);
      c_write_yields :
      cover (wr_want && wr_room && !wr_grant && rd_grant && rd_demand &&
          free_count == count_t'(2) && 5'(write_count) < write_limit);
    end
  end

endmodule

`ifdef REFDMA
module refdma_props
  import msa_pkg::*;
#(
    parameter int unsigned COMP         = 0,
    parameter int unsigned MC           = 0,
    parameter int unsigned WRITE_ONLY   = 0,
    parameter int unsigned HEIGHT_MAX   = 3,
    parameter int unsigned POP_DELAY    = 8,
    parameter int unsigned AR_WAIT      = 4,
    parameter int unsigned DEMAND_BOUND = 8
) (
    input logic                              clk,
    input logic                              frame_start,
    input logic                              frame_filters,
    input logic                              frame_wide,
    input logic                              frame_end,
    input logic         [               1:0] frame_height,
    input logic                              frame_mc,
    input logic signed  [               4:0] frame_dx,
    input logic signed  [               2:0] frame_dy,
    input logic                              frame_swap,
    input logic         [               3:0] la_max,
    input logic         [               3:0] wr_max,
    input logic                              take,
    input logic         [MSA_REF_CODE_W-1:0] wr_code,
    input msa_ref_len_t                      table_entry,
    input logic                              ar_ready,
    input logic                              aw_ready,
    input logic                              w_ready,
    input logic                              r_valid,
    input logic         [  MSA_AXI_ID_W-1:0] r_id,
    input logic         [               1:0] r_resp,
    input logic                              b_valid,
    input logic         [  MSA_AXI_ID_W-1:0] b_id,
    input logic         [               1:0] b_resp
);

  localparam int unsigned ENTRIES = MSA_TRACKER_ENTRIES;
  localparam int unsigned ROWS = 4;
  localparam logic COMPRESSED = COMP != 0;
  localparam logic MOTION = MC != 0;
  localparam logic [31:0] BUFFER_SPAN = 32'h400;

  typedef logic [ENTRIES-1:0] mask_t;
  typedef logic [4:0] count_t;
  typedef logic [1:0] row_t;
  typedef logic signed [7:0] pos_t;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  msa_cfg_t                          cfg;
  msa_axi_req_t                      axi_req;
  msa_axi_rsp_t                      axi_rsp;
  logic                              frame_done;
  logic                              filter;
  logic                              ref_ready;
  logic                              wr_ready;
  logic                              take_filter;
  logic                              ref_pop;
  logic         [MSA_REF_CODE_W-1:0] ref_code;
  logic                              wr_valid;
  logic                              wr_row_end;
  logic                              rd_error;
  logic                              wr_error;
  logic                              fmt_error;
  logic                              drained;
  logic                              busy;
  logic                              ref_buffer;

  // Rows are one page apart from address 0, so address bits 9:8 give the row. With MC the two
  // buffers are 0x400 apart, in either order.
  always_comb begin
    cfg            = '0;
    cfg.width      = frame_wide ? MSA_COL_W'(16) : MSA_COL_W'(8);
    cfg.height     = MSA_ROW_W'(frame_height);
    cfg.ref_stride = 24'h100;
    cfg.la_max     = la_max;
    cfg.wr_max     = wr_max;
    cfg.ref_comp   = COMPRESSED;
    if (MOTION) begin
      cfg.mc         = frame_mc;
      cfg.mc_dx      = MSA_MC_DX_W'(frame_dx);
      cfg.mc_dy      = MSA_MC_DY_W'(frame_dy);
      cfg.ref_base   = frame_swap ? BUFFER_SPAN : '0;
      cfg.ref_base_b = frame_swap ? '0 : BUFFER_SPAN;
    end
  end

  msa_refdma u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_pipe     (cfg),
      .frame_start  (frame_start),
      .frame_filters(frame_filters),
      .frame_bad    (1'b0),
      .frame_end    (frame_end),
      .frame_done   (frame_done),
      .head_end     (1'b0),
      .filter       (filter),
      .ref_ready    (ref_ready),
      .wr_ready     (wr_ready),
      .take         (take),
      .take_filter  (take_filter),
      .enc_run      (COMPRESSED),
      .dec_run      (COMPRESSED),
      .ref_pop      (ref_pop),
      .ref_code     (ref_code),
      .wr_valid     (wr_valid),
      .wr_code      (wr_code),
      .wr_row_end   (wr_row_end),
      .axi_req_o    (axi_req),
      .axi_rsp_i    (axi_rsp),
      .rd_error     (rd_error),
      .wr_error     (wr_error),
      .fmt_error    (fmt_error),
      .drained      (drained),
      .busy         (busy),
      .ref_buffer   (ref_buffer)
  );

  // frame and head
  logic [3:0] width_last_q;
  logic       wide_q;
  logic [1:0] height_q;
  logic       active_q;
  logic       ended_q;
  logic [3:0] col_q;
  row_t       row_q;
  logic       row_end;
  logic       rows_done;

  assign take_filter = take & filter & ref_ready;
  assign row_end     = col_q == width_last_q;
  assign rows_done   = row_q == height_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      ended_q  <= 1'b0;
      col_q    <= '0;
      row_q    <= '0;
    end else begin
      if (frame_start) begin
        active_q     <= 1'b1;
        ended_q      <= 1'b0;
        width_last_q <= frame_wide ? 4'd15 : 4'd7;
        wide_q       <= frame_wide;
        height_q     <= frame_height;
        col_q        <= '0;
        row_q        <= '0;
      end else begin
        if (frame_done) active_q <= 1'b0;
        if (frame_end) ended_q <= 1'b1;
        if (take) begin
          col_q <= row_end ? '0 : col_q + 1'b1;
          if (row_end) row_q <= row_q + 1'b1;
        end
      end
    end
  end

  // motion compensation
  // The harness keeps its own BUF, the buffers of each frame, and the reference position of the
  // head's next pixel, all worked out from the vector as the specification gives them.
  logic               buf_q;
  logic               mc_q;
  logic signed [ 4:0] dx_q;
  logic signed [ 2:0] dy_q;
  logic               rd_buffer_q;
  logic               wr_buffer_q;
  logic        [31:0] rd_base_q;
  logic        [31:0] wr_base_q;
  pos_t               ref_col;
  pos_t               ref_row;
  pos_t               col_first;
  pos_t               col_last;
  pos_t               row_first;
  pos_t               row_last;
  pos_t               col_shift;
  pos_t               row_shift;
  logic               has_ref;
  logic               window_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_q       <= 1'b0;
      mc_q        <= 1'b0;
      dx_q        <= '0;
      dy_q        <= '0;
      rd_buffer_q <= 1'b0;
      wr_buffer_q <= 1'b0;
      rd_base_q   <= '0;
      wr_base_q   <= '0;
    end else if (frame_start) begin
      buf_q       <= buf_q ^ cfg.mc;
      mc_q        <= cfg.mc;
      dx_q        <= frame_dx;
      dy_q        <= frame_dy;
      rd_buffer_q <= buf_q;
      wr_buffer_q <= buf_q ^ cfg.mc;
      rd_base_q   <= buf_q ? cfg.ref_base_b : cfg.ref_base;
      wr_base_q   <= (buf_q ^ cfg.mc) ? cfg.ref_base_b : cfg.ref_base;
    end
  end

  always_comb begin
    col_shift = mc_q ? pos_t'(dx_q) <<< 1 : pos_t'(0);
    row_shift = mc_q ? pos_t'(dy_q) <<< 1 : pos_t'(0);
    ref_col = pos_t'({1'b0, col_q}) + col_shift;
    ref_row = pos_t'({1'b0, row_q}) + row_shift;
    has_ref      = ref_col >= 0 && ref_col <= pos_t'({1'b0, width_last_q}) && ref_row >= 0 &&
        ref_row < pos_t'({1'b0, height_q});
    col_first = col_shift > 0 ? col_shift : pos_t'(0);
    col_last = pos_t'({1'b0, width_last_q}) + (col_shift < 0 ? col_shift : pos_t'(0));
    row_first = row_shift > 0 ? row_shift : pos_t'(0);
    row_last = pos_t'({1'b0, height_q}) - 1 + (row_shift < 0 ? row_shift : pos_t'(0));
    window_empty = col_last < col_first || row_last < row_first;
  end

  // filter pipeline of fixed latency
  logic [POP_DELAY-1:0] pipe_filter_q;
  logic [POP_DELAY-1:0] pipe_take_q;
  logic [POP_DELAY-1:0] pipe_row_end_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_filter_q  <= '0;
      pipe_take_q    <= '0;
      pipe_row_end_q <= '0;
    end else begin
      pipe_filter_q  <= {pipe_filter_q[POP_DELAY-2:0], take_filter};
      pipe_take_q    <= {pipe_take_q[POP_DELAY-2:0], take};
      pipe_row_end_q <= {pipe_row_end_q[POP_DELAY-2:0], take & row_end};
    end
  end

  assign ref_pop    = pipe_filter_q[POP_DELAY-1];
  assign wr_valid   = pipe_take_q[POP_DELAY-1];
  assign wr_row_end = pipe_row_end_q[POP_DELAY-1];

  // memory
  // Beats of one read burst may interleave with other IDs, and a write response may come any
  // time after its address, which is more than AXI allows. Rows of at most 16 pixels are one or
  // two beats, so the beat count of a burst is one bit.
  logic [ENTRIES-1:0] rd_out_q;
  logic [ENTRIES-1:0] wr_out_q;
  logic [ENTRIES-1:0] rd_two_q;
  logic [ENTRIES-1:0] rd_second_q;
  logic [        3:0] ar_wait_q;
  logic               r_last;
  logic               ar_take;
  logic               aw_take;
  logic               r_take;
  logic               r_end;

  assign r_last  = rd_second_q[r_id] == rd_two_q[r_id];
  assign ar_take = axi_req.ar_valid & ar_ready;
  assign aw_take = axi_req.aw_valid & aw_ready;
  assign r_take  = r_valid & axi_req.r_ready;
  assign r_end   = r_take & r_last;

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.ar_ready = ar_ready;
    axi_rsp.aw_ready = aw_ready;
    axi_rsp.w_ready  = w_ready;
    axi_rsp.r_valid  = r_valid;
    axi_rsp.r.id     = r_id;
    axi_rsp.r.resp   = r_resp;
    axi_rsp.r.last   = r_last;
    axi_rsp.b_valid  = b_valid;
    axi_rsp.b.id     = b_id;
    axi_rsp.b.resp   = b_resp;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_out_q  <= '0;
      wr_out_q  <= '0;
      ar_wait_q <= '0;
    end else begin
      ar_wait_q <= axi_req.ar_valid && !ar_ready ? ar_wait_q + 1'b1 : '0;
      if (r_take) begin
        rd_second_q[r_id] <= 1'b1;
        if (r_last) rd_out_q[r_id] <= 1'b0;
      end
      if (ar_take) begin
        rd_out_q[axi_req.ar.id]    <= 1'b1;
        rd_two_q[axi_req.ar.id]    <= axi_req.ar.len[0];
        rd_second_q[axi_req.ar.id] <= 1'b0;
      end
      if (b_valid && axi_req.b_ready) wr_out_q[b_id] <= 1'b0;
      if (aw_take) wr_out_q[axi_req.aw.id] <= 1'b1;
    end
  end

  // environment
  logic [MSA_REF_BEATS_W-1:0] blocks;

  assign blocks = wide_q ? MSA_REF_BEATS_W'(2) : MSA_REF_BEATS_W'(1);

  always_comb begin
    if (rst_n) begin
      if (frame_start) assume (!busy && drained && !active_q);
      if (frame_start) assume (frame_height != '0 && 32'(frame_height) <= HEIGHT_MAX);
      // the clamp range scaled to frames of 16 pixels by 3 rows, so that both edges of an empty
      // window are reachable
      if (frame_start) assume (frame_dx >= -5'sd8 && frame_dx <= 5'sd8);
      if (frame_start) assume (frame_dy >= -3'sd2 && frame_dy <= 3'sd2);
      if (frame_end) assume (active_q && !ended_q && rows_done && pipe_take_q == '0);
      if (take) begin
        assume (active_q && !frame_start && !rows_done && wr_ready);
        assume (!filter || ref_ready);
      end
      if (r_valid) assume (rd_out_q[r_id]);
      if (b_valid) assume (wr_out_q[b_id]);
      assume (32'(ar_wait_q) < AR_WAIT);
      if (WRITE_ONLY != 0) assume (!frame_filters);
      // the stored frame's table holds entries that pass the range checks
      assume (table_entry.beats != '0 && table_entry.beats <= blocks);
      assume (table_entry.raw_start <= blocks);
    end
  end

  // entries held from grant to release, as in track_props
  mask_t  ahead_q;
  mask_t  demand_q;
  mask_t  write_q;
  count_t held_count;
  count_t free_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_q  <= '0;
      demand_q <= '0;
      write_q  <= '0;
    end else begin
      if (u_dut.rd_release) begin
        ahead_q[u_dut.rd_release_id]  <= 1'b0;
        demand_q[u_dut.rd_release_id] <= 1'b0;
      end
      if (u_dut.wr_release) write_q[u_dut.wr_release_id] <= 1'b0;
      if (u_dut.rd_grant && u_dut.rd_demand) demand_q[u_dut.rd_id] <= 1'b1;
      if (u_dut.rd_grant && !u_dut.rd_demand) ahead_q[u_dut.rd_id] <= 1'b1;
      if (u_dut.wr_grant) write_q[u_dut.wr_id] <= 1'b1;
    end
  end

  function automatic count_t ones(mask_t mask);
    count_t total;
    total = '0;
    for (int entry = 0; entry < ENTRIES; entry++) total += count_t'(mask[entry]);
    return total;
  endfunction

  assign held_count = ones(ahead_q | demand_q | write_q);
  assign free_count = count_t'(ENTRIES) - held_count;

  // the demand read
  // The head needs the burst of its reference row until that burst is granted. Every row is one
  // burst at these widths, and the frame reads its needed rows in order from the window's first
  // row, so the grants since the frame start number the bursts from there.
  logic [1:0] granted_q;
  logic       need;
  logic       waiting;
  logic [4:0] demand_wait_q;

  logic       pixel_filters;

  // A frame with MC reads nothing before its descriptor is ready, which the specification lets
  // the first pixel wait for, so its need starts there and follows the harness's reference
  // position.
  assign pixel_filters = mc_q ? u_dut.mc_ready && u_dut.filtering && has_ref : filter;
  assign need = active_q && !frame_start && pixel_filters && !rows_done &&
      pos_t'({1'b0, granted_q}) == ref_row - row_first;
  assign waiting = active_q && !frame_start && pixel_filters && !rows_done && !ref_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_q     <= '0;
      demand_wait_q <= '0;
    end else begin
      if (frame_start) granted_q <= '0;
      else if (u_dut.rd_grant) granted_q <= granted_q + 1'b1;
      demand_wait_q <= need && !u_dut.rd_grant ? demand_wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_need_demand : assert (!need || !u_dut.rd_want || u_dut.rd_demand);
      a_demand_bound : assert (32'(demand_wait_q) < DEMAND_BOUND);
      a_ahead_spare :
      assert (!(u_dut.rd_grant && !u_dut.rd_demand) || free_count - 5'(u_dut.wr_grant) >= 5'd2);
      a_write_spare :
      assert (!u_dut.wr_grant || free_count - 5'(u_dut.rd_grant && u_dut.rd_demand) >= 5'd2);
      a_one_demand : assert ((demand_q & (demand_q - 1'b1)) == '0);
      a_one_demand_request : assert (!(u_dut.rd_want && u_dut.rd_demand) || demand_q == '0);
    end
  end

  // packed beats waiting for W, against the room charged by the head
  logic [6:0] ring_beats_q;

  always_ff @(posedge clk) begin
    if (!rst_n) ring_beats_q <= '0;
    else ring_beats_q <= ring_beats_q + 7'(u_dut.u_wr.enc_beat_valid) - 7'(u_dut.u_wr.beat_sent);
  end

  if (COMPRESSED) begin : g_comp_demand
    always_comb begin
      if (rst_n) begin
        a_demand_oldest : assert (!(waiting && demand_q == '0 && u_dut.rd_want) || u_dut.rd_demand);
        a_demand_waits : assert (!(u_dut.rd_grant && u_dut.rd_demand) || waiting);
        a_code_ready : assert (!ref_pop || u_dut.u_rd.u_codes.head_valid_q);
        a_packed_within_room : assert (ring_beats_q <= 7'(u_dut.u_wr.room_q));
      end
    end
  end else begin : g_plain_demand
    always_comb begin
      if (rst_n) begin
        a_demand_needed : assert (!(u_dut.rd_grant && u_dut.rd_demand) || need);
        a_pop_ready : assert (!ref_pop || u_dut.u_rd.cur_valid_q);
        a_no_format_error : assert (!fmt_error);
      end
    end
  end

  // in-place order
  // A row counts its read bursts issued and returned and whether its writes have begun. Its
  // writes are checked when the head took its first pixel while the frame filtered.
  logic [     1:0] rd_issued_q    [   ROWS];
  logic [     1:0] rd_returned_q  [   ROWS];
  logic [ROWS-1:0] aw_seen_q;
  logic [ROWS-1:0] row_filtered_q;
  logic [ROWS-1:0] row_taken_q;
  row_t            id_row_q       [ENTRIES];
  logic [     3:0] row_len_q      [   ROWS];
  logic [     1:0] ar_count_q;
  row_t            ar_row;
  row_t            aw_row;
  row_t            r_row;

  assign ar_row = axi_req.ar.addr[9:8];
  assign aw_row = axi_req.aw.addr[9:8];
  assign r_row  = id_row_q[r_id];

  always_ff @(posedge clk) begin
    if (!rst_n || frame_start) begin
      for (int row = 0; row < ROWS; row++) begin
        rd_issued_q[row]   <= '0;
        rd_returned_q[row] <= '0;
      end
      aw_seen_q      <= '0;
      row_filtered_q <= '0;
      row_taken_q    <= '0;
      ar_count_q     <= '0;
    end else begin
      if (ar_take) begin
        rd_issued_q[ar_row] <= rd_issued_q[ar_row] + 1'b1;
        row_len_q[ar_row] <= axi_req.ar.len[3:0];
        id_row_q[axi_req.ar.id] <= ar_row;
        ar_count_q <= ar_count_q + 1'b1;
      end
      if (r_end) rd_returned_q[r_row] <= rd_returned_q[r_row] + 1'b1;
      if (aw_take) aw_seen_q[aw_row] <= 1'b1;
      if (take_filter && col_q == '0) row_filtered_q[row_q] <= 1'b1;
      if (take && col_q == '0) row_taken_q[row_q] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_burst_beats :
      assert (!(ar_take && 32'(axi_req.ar.len) >= 32'(blocks)) &&
          !(aw_take && 32'(axi_req.aw.len) >= 32'(blocks)));
      a_read_in_order :
      assert (!ar_take || mc_q || (ar_row == ar_count_q && rd_issued_q[ar_row] == '0));
      a_read_before_take : assert (!ar_take || mc_q || !row_filtered_q[ar_row]);
      a_read_before_write : assert (!ar_take || mc_q || !u_dut.filtering || !aw_seen_q[ar_row]);
      a_row_start_read :
      assert (!(take_filter && col_q == '0) || mc_q ||
          (rd_issued_q[row_q] != '0 && rd_returned_q[row_q] == rd_issued_q[row_q]));
      a_write_after_take : assert (!aw_take || row_taken_q[aw_row]);
      a_write_after_read :
      assert (!aw_take || mc_q || !row_filtered_q[aw_row] ||
          (rd_issued_q[aw_row] != '0 && rd_returned_q[aw_row] == rd_issued_q[aw_row]));
    end
  end

  // buffers
  // Every frame reads the buffer named by BUF at its start. A frame with MC writes the other
  // buffer and toggles BUF, and a frame without MC updates its buffer in place.
  logic [31:0] buffer_bytes;

  assign buffer_bytes = 32'(height_q) * 32'h100;

  always_comb begin
    if (rst_n && MOTION) begin
      a_buffer_state : assert (ref_buffer == (buf_q ^ (frame_start & cfg.mc)));
      a_read_buffer :
      assert (!ar_take || (axi_req.ar.addr >= rd_base_q &&
          axi_req.ar.addr - rd_base_q < buffer_bytes));
      a_write_buffer :
      assert (!aw_take || (axi_req.aw.addr >= wr_base_q &&
          axi_req.aw.addr - wr_base_q < buffer_bytes));
      a_frame_buffers :
      assert (!frame_start || (u_dut.rd_start_addr == (buf_q ? cfg.ref_base_b : cfg.ref_base) >> 8 &&
          u_dut.wr_start_addr == ((buf_q ^ cfg.mc) ? cfg.ref_base_b : cfg.ref_base) >> 8));
      a_table_bank_0 :
      assert (!u_dut.u_length_table.ce || (u_dut.u_length_table.we ? !wr_buffer_q : !rd_buffer_q));
      a_table_bank_1 :
      assert (!u_dut.u_length_table_b.ce ||
          (u_dut.u_length_table_b.we ? wr_buffer_q : rd_buffer_q));
    end
  end

  // reads and head of frames with MC
  // A pixel is filtered exactly when the frame filters and the pixel has a reference position.
  // The frame reads its needed rows in order, each once, no further than two rows ahead of the
  // head in output rows, and reads nothing when its window is empty.
  always_comb begin
    if (rst_n && MOTION) begin
      a_mc_filter : assert (!(take && mc_q) || filter == (u_dut.filtering && has_ref));
      a_mc_read_rows :
      assert (!(ar_take && mc_q) || (!window_empty &&
          pos_t'({1'b0, ar_row}) == row_first + pos_t'({1'b0, ar_count_q}) &&
          pos_t'({1'b0, ar_row}) <= row_last && rd_issued_q[ar_row] == '0));
      a_mc_read_ahead :
      assert (!(u_dut.rd_grant && mc_q) ||
          row_first + pos_t'({1'b0, granted_q}) - row_shift <= pos_t'({1'b0, row_q}) + 2);
    end
  end

  if (MOTION && !COMPRESSED) begin : g_plain_reference
    always_comb begin
      if (rst_n) begin
        a_mc_reference_returned :
        assert (!(take_filter && mc_q) || (rd_issued_q[row_t'(ref_row)] != '0 &&
            rd_returned_q[row_t'(ref_row)] == rd_issued_q[row_t'(ref_row)]));
      end
    end
  end

  // reachability
  // An uncompressed MC frame reaches its last pixel after it filtered at least one pixel, for each
  // sign of each field of the vector, and a second MC frame reads buffer 1. Compressed MC frames
  // are too deep for their last pixel and cover a filtered pixel of each sign.
  logic filtered_q;
  logic last_take;

  assign last_take = take && row_end && int'(row_q) == int'(height_q) - 1;

  always_ff @(posedge clk) begin
    if (!rst_n || frame_start) filtered_q <= 1'b0;
    else if (take_filter) filtered_q <= 1'b1;
  end

  if (MOTION && !COMPRESSED) begin : g_mc_cover
    always_comb begin
      if (rst_n) begin
        c_mc_last_dx_neg : cover (last_take && mc_q && dx_q < 0 && filtered_q);
        c_mc_last_dx_pos : cover (last_take && mc_q && dx_q > 0 && filtered_q);
        c_mc_last_dy_neg : cover (last_take && mc_q && dy_q < 0 && filtered_q);
        c_mc_last_dy_pos : cover (last_take && mc_q && dy_q > 0 && filtered_q);
        c_mc_last_empty : cover (last_take && mc_q && window_empty && u_dut.filtering);
        c_mc_demand : cover (u_dut.rd_grant && u_dut.rd_demand && mc_q && dy_q != 0);
        c_mc_buffer_1 : cover (ar_take && mc_q && rd_buffer_q);
        c_mc_write : cover (aw_take && mc_q);
      end
    end
  end else if (MOTION) begin : g_mc_comp_cover
    always_comb begin
      if (rst_n) begin
        c_mc_comp_dx_neg : cover (take_filter && mc_q && dx_q < 0);
        c_mc_comp_dx_pos : cover (take_filter && mc_q && dx_q > 0);
        c_mc_comp_dy_neg : cover (take_filter && mc_q && dy_q < 0);
        c_mc_comp_dy_pos : cover (take_filter && mc_q && dy_q > 0);
        c_mc_comp_demand : cover (u_dut.rd_grant && u_dut.rd_demand && mc_q && dy_q != 0);
      end
    end
  end

  if (!COMPRESSED) begin : g_plain_cover
    always_comb begin
      if (rst_n) begin
        c_demand_row2 : cover (u_dut.rd_grant && u_dut.rd_demand && row_q == 2'd2);
        c_write_filtered : cover (aw_take && row_filtered_q[aw_row]);
      end
    end
  end else if (WRITE_ONLY == 0) begin : g_comp_cover
    always_comb begin
      if (rst_n) begin
        c_demand_row1 : cover (u_dut.rd_grant && u_dut.rd_demand && granted_q == 2'd1);
        c_row_start_wait :
        cover (waiting && col_q == '0 && row_q != '0 && rd_issued_q[row_q] != '0 &&
            rd_returned_q[row_q] == '0);
        c_read_one_beat : cover (ar_take && wide_q && axi_req.ar.len == '0);
        c_format_error : cover (fmt_error);
      end
    end
  end else begin : g_write_cover
    always_comb begin
      if (rst_n) begin
        c_write_one_beat : cover (aw_take && wide_q && axi_req.aw.len == '0);
        c_write_two_beats : cover (aw_take && axi_req.aw.len == 8'd1);
        c_write_row1 : cover (aw_take && aw_row == 2'd1);
      end
    end
  end

endmodule

module msa_ram_sp #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              sleep,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);
  // The length table answers the harness's free entry, and the read buffer reads zero. A net
  // left undriven here would not be the one that the harness sees through u_dut.
  if (WIDTH == msa_pkg::MSA_REF_LEN_W) begin : g_table
    assign rdata = refdma_props.table_entry;
  end else begin : g_buffer
    assign rdata = '0;
  end
endmodule

module msa_ram_1r1w #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              sleep,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);
  assign rdata = '0;
endmodule
`endif

`ifdef CODEC
module codec_props
  import msa_pkg::*;
#(
    parameter int unsigned ROWS = 2,
    parameter int unsigned WIDE = 1,
    parameter int unsigned STEADY = 0
) (
    input logic                      clk,
    input logic                      wide,
    input logic                      in_valid,
    input logic [MSA_REF_CODE_W-1:0] in_code,
    input logic                      beat_go,
    input logic                      entry_go,
    input logic                      code_ready
);

  localparam int unsigned BEATS = 2 * ROWS;

  typedef logic [MSA_REF_CODE_W-1:0] code_t;
  typedef logic [$clog2(ROWS+1)-1:0] row_count_t;
  typedef logic [$clog2(BEATS+1)-1:0] beat_count_t;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // one frame, started in the first clock after reset
  logic                       started_q;
  logic                       start;
  logic                       dec_start_q;
  logic                       wide_q;
  logic [MSA_REF_BEATS_W-1:0] blocks;

  assign start  = rst_n & ~started_q;
  assign blocks = wide_q ? MSA_REF_BEATS_W'(2) : MSA_REF_BEATS_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q   <= 1'b0;
      dec_start_q <= 1'b0;
    end else begin
      started_q   <= 1'b1;
      dec_start_q <= start;
    end
    if (start) wide_q <= wide & (WIDE != 0);
  end

  // codes given to the encoder
  code_t      code_q     [ROWS][16];
  logic [3:0] in_col_q;
  row_count_t in_row_q;
  logic       enc_valid;
  logic       enc_row_end;

  assign enc_valid   = in_valid & started_q & (32'(in_row_q) < ROWS);
  assign enc_row_end = in_col_q == (wide_q ? 4'd15 : 4'd7);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_col_q <= '0;
      in_row_q <= '0;
    end else if (enc_valid) begin
      code_q[in_row_q][in_col_q] <= in_code;
      in_col_q <= enc_row_end ? '0 : in_col_q + 1'b1;
      if (enc_row_end) in_row_q <= in_row_q + 1'b1;
    end
  end

  // encoder, on its gate as in the write side
  logic                              enc_clk;
  logic                              enc_beat_valid;
  logic         [MSA_AXI_DATA_W-1:0] enc_beat_data;
  logic                              enc_beat_row_end;
  logic                              enc_give_back;
  logic                              enc_entry_valid;
  msa_ref_len_t                      enc_entry;
  logic                              enc_busy;

  msa_clk_gate u_enc_gate (
      .clk    (clk),
      .en     (start | enc_valid | enc_busy),
      .test_en(1'b0),
      .gclk   (enc_clk)
  );

  msa_refdma_enc u_enc (
      .clk         (enc_clk),
      .rst_n       (rst_n),
      .start       (start),
      .blocks      (blocks),
      .in_valid    (enc_valid),
      .in_code     (in_code),
      .in_row_end  (enc_row_end),
      .beat_valid  (enc_beat_valid),
      .beat_data   (enc_beat_data),
      .beat_row_end(enc_beat_row_end),
      .give_back   (enc_give_back),
      .entry_valid (enc_entry_valid),
      .entry       (enc_entry),
      .busy        (enc_busy)
  );

  // packed rows, as memory and the length table would hold them
  logic         [MSA_AXI_DATA_W-1:0] beat_q       [BEATS];
  msa_ref_len_t                      entry_q      [ROWS];
  beat_count_t                       packed_q;
  row_count_t                        entries_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packed_q  <= '0;
      entries_q <= '0;
    end else begin
      if (enc_beat_valid) begin
        beat_q[packed_q] <= enc_beat_data;
        packed_q <= packed_q + 1'b1;
      end
      if (enc_entry_valid) begin
        entry_q[entries_q] <= enc_entry;
        entries_q <= entries_q + 1'b1;
      end
    end
  end

  // decoder, on its gate as in the read side
  logic                      dec_clk;
  logic                      dec_en;
  logic                      dec_live;
  logic                      dec_entry_valid;
  logic                      dec_entry_ready;
  logic                      dec_beat_valid;
  logic                      dec_beat_ready;
  logic                      dec_code_valid;
  logic [MSA_REF_CODE_W-1:0] dec_code;
  logic                      dec_fmt_error;
  logic                      dec_busy;
  row_count_t                fed_entries_q;
  beat_count_t               fed_beats_q;
  logic                      entry_take;
  logic                      beat_take;
  logic                      code_take;

  assign dec_entry_valid = entry_go & (fed_entries_q != entries_q);
  assign dec_beat_valid  = beat_go & (fed_beats_q != packed_q);
  assign dec_en          = dec_start_q | dec_entry_valid | dec_beat_valid | dec_busy;
  assign dec_live        = dec_en & ~dec_start_q;
  assign entry_take      = dec_entry_valid & dec_entry_ready & dec_live;
  assign beat_take       = dec_beat_valid & dec_beat_ready & dec_live;
  assign code_take       = dec_code_valid & code_ready & dec_live;

  msa_clk_gate u_dec_gate (
      .clk    (clk),
      .en     (dec_en),
      .test_en(1'b0),
      .gclk   (dec_clk)
  );

  msa_refdma_dec u_dec (
      .clk        (dec_clk),
      .rst_n      (rst_n),
      .start      (dec_start_q),
      .blocks     (blocks),
      .stop       (1'b0),
      .entry_valid(dec_entry_valid),
      .entry      (entry_q[fed_entries_q]),
      .entry_ready(dec_entry_ready),
      .beat_valid (dec_beat_valid),
      .beat_data  (beat_q[fed_beats_q]),
      .beat_ready (dec_beat_ready),
      .code_valid (dec_code_valid),
      .code       (dec_code),
      .code_ready (code_ready),
      .fmt_error  (dec_fmt_error),
      .busy       (dec_busy)
  );

  // decoded codes against the codes given
  logic [3:0] out_col_q;
  row_count_t out_row_q;
  logic       out_row_end;

  assign out_row_end = out_col_q == (wide_q ? 4'd15 : 4'd7);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fed_entries_q <= '0;
      fed_beats_q   <= '0;
      out_col_q     <= '0;
      out_row_q     <= '0;
    end else begin
      if (entry_take) fed_entries_q <= fed_entries_q + 1'b1;
      if (beat_take) fed_beats_q <= fed_beats_q + 1'b1;
      if (code_take) begin
        out_col_q <= out_row_end ? '0 : out_col_q + 1'b1;
        if (out_row_end) out_row_q <= out_row_q + 1'b1;
      end
    end
  end

  // a steady stream leaves only the codes free
  always_comb begin
    if (rst_n && STEADY != 0) assume (in_valid && beat_go && entry_go && code_ready);
  end

  always_comb begin
    if (rst_n) begin
      a_codec_no_format_error : assert (!(dec_fmt_error && dec_live));
      a_codec_entry :
      assert (!enc_entry_valid ||
          (enc_entry.beats != '0 && enc_entry.beats <= blocks && enc_entry.raw_start <= blocks));
      a_codec_code :
      assert (!code_take || (32'(out_row_q) < ROWS && (out_row_q < in_row_q ||
          (out_row_q == in_row_q && out_col_q < in_col_q)) &&
          dec_code == code_q[out_row_q][out_col_q]));
      a_codec_beats : assert (32'(packed_q) <= BEATS);
    end
  end

  always_comb begin
    if (rst_n) begin
      c_codec_last : cover (code_take && out_row_end && 32'(out_row_q) == ROWS - 1);
      c_codec_plain : cover (code_take && out_row_end && entry_q[out_row_q].raw_start == '0);
      c_codec_coded : cover (code_take && out_row_end && entry_q[out_row_q].raw_start != '0);
    end
  end

endmodule
`endif
