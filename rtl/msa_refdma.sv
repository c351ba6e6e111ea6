module msa_refdma
  import msa_pkg::*;
#(
    parameter type axi_req_t = msa_axi_req_t,
    parameter type axi_rsp_t = msa_axi_rsp_t
) (
    input  logic                          clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  msa_cfg_t                      cfg_pipe,
    // frame
    input  logic                          frame_start,
    input  logic                          frame_filters,
    input  logic                          frame_bad,
    input  logic                          frame_end,
    output logic                          frame_done,
    input  logic                          head_end,
    // head
    output logic                          filter,
    output logic                          ref_ready,
    output logic                          wr_ready,
    input  logic                          take,
    input  logic                          take_filter,
    // reference codec run enables
    input  logic                          enc_run,
    input  logic                          dec_run,
    // filter
    input  logic                          ref_pop,
    output logic     [MSA_REF_CODE_W-1:0] ref_code,
    input  logic                          wr_valid,
    input  logic     [MSA_REF_CODE_W-1:0] wr_code,
    input  logic                          wr_row_end,
    // axi master
    output axi_req_t                      axi_req_o,
    input  axi_rsp_t                      axi_rsp_i,
    // status
    output logic                          rd_error,
    output logic                          wr_error,
    output logic                          fmt_error,
    output logic                          drained,
    output logic                          busy,
    output logic                          ref_buffer
);

  localparam int unsigned ENTRIES = MSA_TRACKER_ENTRIES;
  localparam int unsigned SLOTS = MSA_REF_RD_SLOTS;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned ID_W = $clog2(ENTRIES);

  // frame geometry
  logic [      MSA_COL_W-1:0] width_last_q;
  logic [      MSA_COL_W-1:0] width_less2_q;
  logic [      MSA_ROW_W-1:0] height_last_q;
  logic [                4:0] last_bcol_q;
  logic [                3:0] last_len_q;
  logic [         SLOT_W-1:0] slot_last_q;
  logic [               15:0] stride_q;
  logic [                3:0] la_max_q;
  logic [                3:0] wr_max_q;
  logic                       comp_q;
  logic [MSA_REF_BEATS_W-1:0] blocks_q;
  logic [      MSA_COL_W-1:0] width_last;
  logic [               23:0] rd_start_addr;
  logic [               23:0] wr_start_addr;
  logic                       start_row_end;

  assign width_last    = cfg_pipe.width - 1'b1;
  assign start_row_end = width_last[11:7] == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      width_last_q  <= '0;
      width_less2_q <= '0;
      height_last_q <= '0;
      last_bcol_q   <= '0;
      last_len_q    <= '0;
      slot_last_q   <= '0;
      stride_q      <= '0;
      la_max_q      <= '0;
      wr_max_q      <= '0;
      comp_q        <= 1'b0;
      blocks_q      <= '0;
    end else if (frame_start) begin
      width_last_q  <= width_last;
      width_less2_q <= cfg_pipe.width - MSA_COL_W'(2);
      height_last_q <= cfg_pipe.height - 1'b1;
      last_bcol_q   <= width_last[11:7];
      last_len_q    <= width_last[6:3];
      slot_last_q   <= {width_last[11:7], 1'b1};
      stride_q      <= cfg_pipe.ref_stride[23:8];
      la_max_q      <= cfg_pipe.la_max;
      wr_max_q      <= cfg_pipe.wr_max;
      comp_q        <= cfg_pipe.ref_comp;
      blocks_q      <= MSA_REF_BEATS_W'(cfg_pipe.width[MSA_COL_W-1:3]);
    end
  end

  // frame state
  // A bad frame that stops between rows gets no frame_end and ends with head_end instead. The
  // head_end that follows the frame_done of any other frame finds the frame already over.
  logic frame_on_q;
  logic filter_q;
  logic end_seen_q;
  logic filtering;
  logic read_error;
  logic write_error;
  logic format_error;
  logic table_idle;
  logic done_now;
  logic track_empty;
  logic rd_idle;
  logic wr_empty;

  assign filtering = filter_q & ~frame_bad;
  assign drained   = track_empty & rd_idle & wr_empty & table_idle;
  // The frame ends in the clock that finds it drained, so the clock gate closes right after it.
  // The last output beat counts in its own clock, so that the head goes idle in the next one.
  assign done_now  = frame_on_q & (end_seen_q | frame_end) & drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_on_q <= 1'b0;
      filter_q   <= 1'b0;
      end_seen_q <= 1'b0;
    end else begin
      if (frame_start) begin
        frame_on_q <= 1'b1;
        filter_q   <= frame_filters & ~frame_bad;
        end_seen_q <= 1'b0;
      end else begin
        if (done_now || head_end) frame_on_q <= 1'b0;
        if (read_error || write_error || format_error || frame_bad || done_now || head_end) begin
          filter_q <= 1'b0;
        end
        if (done_now) end_seen_q <= 1'b0;
        else if (frame_end) end_seen_q <= 1'b1;
      end
    end
  end

  // buffer that holds the reference
  // A frame with MC reads the buffer that the frame before it wrote and writes the other one.
  logic ref_buffer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_buffer_q <= 1'b0;
    else if (frame_start && cfg_pipe.mc) ref_buffer_q <= ~ref_buffer_q;
  end

  // STATUS shows the new value from the frame's first clock in the pipeline, as HEAD_ACTIVE does.
  assign ref_buffer = ref_buffer_q ^ (frame_start & cfg_pipe.mc);

  // buffers and table banks of the frame, fixed at its start
  logic rd_bank_q;
  logic wr_bank_q;
  logic wr_bank;

  assign wr_bank       = ref_buffer_q ^ cfg_pipe.mc;
  assign rd_start_addr = ref_buffer_q ? cfg_pipe.ref_base_b[31:8] : cfg_pipe.ref_base[31:8];
  assign wr_start_addr = wr_bank ? cfg_pipe.ref_base_b[31:8] : cfg_pipe.ref_base[31:8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_q <= 1'b0;
      wr_bank_q <= 1'b0;
    end else if (frame_start) begin
      rd_bank_q <= ref_buffer_q;
      wr_bank_q <= wr_bank;
    end
  end

  assign frame_done = done_now;
  assign busy       = frame_on_q | rd_error | wr_error | format_error;
  assign fmt_error  = format_error;

  // head position, with the flags of the pixel after it ready for a take
  logic [MSA_COL_W-1:0] head_col;
  logic                 head_first_q;
  logic                 head_burst_last;
  logic                 head_row_last;
  logic                 head_word_first;
  logic                 head_word_last;

  msa_refdma_walk u_head (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (frame_start),
      .step           (take),
      .col_first      ('0),
      .col_before_last(width_less2_q),
      .col            (head_col),
      .burst_last     (head_burst_last),
      .row_last       (head_row_last)
  );

  assign head_word_first = head_col[2:0] == 3'h0;
  assign head_word_last  = head_col[2:0] == 3'h7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_first_q <= 1'b1;
    else if (frame_start) head_first_q <= 1'b1;
    else if (take) head_first_q <= head_burst_last;
  end

  // motion compensation descriptor and the head's reference position
  logic                 mc;
  logic                 mc_ready;
  logic                 mc_empty;
  logic [MSA_ROW_W-1:0] mc_row_first;
  logic [MSA_ROW_W-1:0] mc_row_last;
  logic [MSA_COL_W-1:0] mc_col_first;
  logic [MSA_COL_W-1:0] mc_col_last;
  logic [         23:0] mc_rd_addr;
  logic [          6:0] mc_lead;
  logic                 head_ref;
  logic                 head_ref_burst_last;
  logic                 head_ref_word_first;
  // lint_off: read by the power checks of the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 vector_en;
  /* verilator lint_on UNUSEDSIGNAL */

  msa_refdma_mc u_mc (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_pipe           (cfg_pipe),
      .start              (frame_start),
      .stop               (frame_on_q & (done_now | head_end)),
      .rd_base            (rd_start_addr),
      .take               (take),
      .head_col           (head_col),
      .head_row_last      (head_row_last),
      .mc                 (mc),
      .ready              (mc_ready),
      .empty              (mc_empty),
      .row_first          (mc_row_first),
      .row_last           (mc_row_last),
      .col_first          (mc_col_first),
      .col_last           (mc_col_last),
      .rd_addr            (mc_rd_addr),
      .lead               (mc_lead),
      .head_ref           (head_ref),
      .head_ref_burst_last(head_ref_burst_last),
      .head_ref_word_first(head_ref_word_first),
      .vector_en          (vector_en)
  );

  // A pixel without a reference position is never filtered and never waits for reference data.
  assign filter = filtering & (~mc | head_ref);

  // tracker
  logic               rd_want;
  logic               rd_demand;
  logic               rd_room;
  logic               rd_grant;
  logic [   ID_W-1:0] rd_id;
  logic               wr_want;
  logic               wr_room;
  logic               wr_grant;
  logic [   ID_W-1:0] wr_id;
  logic               rd_release;
  logic [   ID_W-1:0] rd_release_id;
  logic               wr_release;
  logic [   ID_W-1:0] wr_release_id;
  logic [ENTRIES-1:0] read_busy;
  logic [ENTRIES-1:0] write_busy;

  msa_refdma_track #(
      .ENTRIES(ENTRIES)
  ) u_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .la_max       (la_max_q),
      .wr_max       (wr_max_q),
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
      .empty        (track_empty)
  );

  // length table
  // A look-up answers in the next clock, so it always has the port. An entry written in the same
  // clock waits in a two-entry queue and goes in at the next clock without a look-up.
  localparam int unsigned HOLD_DEPTH = 2;
  localparam int unsigned HOLD_W = $clog2(HOLD_DEPTH + 1);

  typedef struct packed {
    logic [MSA_ROW_W-1:0] row;
    msa_ref_len_t         entry;
  } table_write_t;

  logic                         table_on;
  logic                         len_req;
  logic         [MSA_ROW_W-1:0] len_row;
  msa_ref_len_t                 len_entry;
  logic                         len_wr;
  logic         [MSA_ROW_W-1:0] len_wr_row;
  msa_ref_len_t                 len_wr_entry;
  table_write_t                 write_new;
  table_write_t                 write_next;
  table_write_t                 held_q       [HOLD_DEPTH];
  logic         [   HOLD_W-1:0] held_count_q;
  logic                         held_any;
  logic                         held_push;
  logic                         held_pop;
  logic                         table_write;
  logic                         table_ce;
  logic         [MSA_ROW_W-1:0] table_addr;

  assign table_on    = frame_on_q & comp_q;
  assign held_any    = held_count_q != '0;
  assign write_new   = '{row: len_wr_row, entry: len_wr_entry};
  assign write_next  = held_any ? held_q[0] : write_new;
  assign table_write = ~len_req & (held_any | len_wr);
  assign held_pop    = table_write & held_any;
  assign held_push   = len_wr & (held_any | len_req);
  assign table_idle  = ~held_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count_q <= '0;
    end else if (held_push != held_pop) begin
      held_count_q <= held_push ? held_count_q + 1'b1 : held_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < HOLD_DEPTH; slot++) begin
      if (held_push && 32'(held_count_q) - 32'(held_pop) == slot) held_q[slot] <= write_new;
      else if (held_pop && slot + 1 < HOLD_DEPTH) held_q[slot] <= held_q[slot+1];
    end
  end

  assign table_ce   = len_req | table_write;
  assign table_addr = len_req ? len_row : write_next.row;

  // one bank per buffer, a look-up in the read bank and a write in the write bank
  // The read bank wakes only in a frame that starts filtering, and stays awake to the frame's end
  // because a look-up can be in flight when filtering stops.
  logic table_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) table_read_q <= 1'b0;
    else if (frame_start) table_read_q <= frame_filters & ~frame_bad;
  end

  logic               table_bank;
  logic         [1:0] bank_on;
  logic         [1:0] bank_ce;
  msa_ref_len_t       bank_entry [2];

  assign table_bank = len_req ? rd_bank_q : wr_bank_q;
  assign bank_on[0] = table_on & ((table_read_q & ~rd_bank_q) | ~wr_bank_q);
  assign bank_on[1] = table_on & ((table_read_q & rd_bank_q) | wr_bank_q);
  assign bank_ce[0] = table_ce & ~table_bank;
  assign bank_ce[1] = table_ce & table_bank;
  assign len_entry  = rd_bank_q ? bank_entry[1] : bank_entry[0];

  msa_ram_sp #(
      .WIDTH(MSA_REF_LEN_W),
      .DEPTH(MSA_REF_TABLE_DEPTH)
  ) u_length_table (
      .clk  (clk),
      .sleep(~bank_on[0]),
      .ce   (bank_ce[0]),
      .we   (table_write & ~wr_bank_q),
      .addr (table_addr),
      .wdata(write_next.entry),
      .rdata(bank_entry[0])
  );

  msa_ram_sp #(
      .WIDTH(MSA_REF_LEN_W),
      .DEPTH(MSA_REF_TABLE_DEPTH)
  ) u_length_table_b (
      .clk  (clk),
      .sleep(~bank_on[1]),
      .ce   (bank_ce[1]),
      .we   (table_write & wr_bank_q),
      .addr (table_addr),
      .wdata(write_next.entry),
      .rdata(bank_entry[1])
  );

  // read side
  msa_axi_ax_t ar;
  logic        ar_valid;
  logic        r_ready;

  msa_refdma_rd #(
      .SLOTS(SLOTS)
  ) u_rd (
      .clk                (clk),
      .rst_n              (rst_n),
      .frame_on           (frame_on_q),
      .start              (frame_start),
      .filtering          (filtering),
      .last_word          (width_last_q[MSA_COL_W-1:3]),
      .width_less2        (width_less2_q),
      .last_bcol          (last_bcol_q),
      .last_len           (last_len_q),
      .slot_last          (slot_last_q),
      .height_last        (height_last_q),
      .start_addr         (rd_start_addr),
      .start_row_end      (start_row_end),
      .stride             (stride_q),
      .mc                 (mc),
      .mc_ready           (mc_ready),
      .mc_empty           (mc_empty),
      .mc_row_first       (mc_row_first),
      .mc_row_last        (mc_row_last),
      .mc_col_first       (mc_col_first),
      .mc_col_last        (mc_col_last),
      .mc_rd_addr         (mc_rd_addr),
      .mc_lead            (mc_lead),
      .head_ref           (head_ref),
      .head_ref_burst_last(head_ref_burst_last),
      .head_ref_word_first(head_ref_word_first),
      .take               (take),
      .take_filter        (take_filter),
      .head_word_first    (head_word_first),
      .head_burst_last    (head_burst_last),
      .comp               (comp_q),
      .blocks             (blocks_q),
      .dec_run            (dec_run),
      .head_row_last      (head_row_last),
      .len_req            (len_req),
      .len_row            (len_row),
      .len_entry          (len_entry),
      .fmt_error          (format_error),
      .ref_ready          (ref_ready),
      .ref_pop            (ref_pop),
      .ref_code           (ref_code),
      .rd_want            (rd_want),
      .rd_demand          (rd_demand),
      .rd_room            (rd_room),
      .rd_grant           (rd_grant),
      .rd_id              (rd_id),
      .read_busy          (read_busy),
      .rd_release         (rd_release),
      .rd_release_id      (rd_release_id),
      .ar                 (ar),
      .ar_valid           (ar_valid),
      .ar_ready           (axi_rsp_i.ar_ready),
      .r                  (axi_rsp_i.r),
      .r_valid            (axi_rsp_i.r_valid),
      .r_ready            (r_ready),
      .read_error         (read_error),
      .rd_error           (rd_error),
      .idle               (rd_idle)
  );

  // write side
  // The head of a frame with MC waits for its descriptor, a few clocks after the frame start.
  logic wr_side_ready;

  assign wr_ready = wr_side_ready & (~mc | mc_ready);

  msa_axi_ax_t aw;
  logic        aw_valid;
  msa_axi_w_t  w;
  logic        w_valid;
  logic        b_ready;

  msa_refdma_wr u_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_on       (frame_on_q),
      .start          (frame_start),
      .last_bcol      (last_bcol_q),
      .last_len       (last_len_q),
      .start_addr     (wr_start_addr),
      .start_row_end  (start_row_end),
      .stride         (stride_q),
      .take           (take),
      .head_first     (head_first_q),
      .head_burst_last(head_burst_last),
      .comp           (comp_q),
      .blocks         (blocks_q),
      .enc_run        (enc_run),
      .head_word_first(head_word_first),
      .head_word_last (head_word_last),
      .len_wr         (len_wr),
      .len_wr_row     (len_wr_row),
      .len_wr_entry   (len_wr_entry),
      .wr_ready       (wr_side_ready),
      .wr_valid       (wr_valid),
      .wr_code        (wr_code),
      .wr_row_end     (wr_row_end),
      .wr_want        (wr_want),
      .wr_room        (wr_room),
      .wr_grant       (wr_grant),
      .wr_id          (wr_id),
      .write_busy     (write_busy),
      .wr_release     (wr_release),
      .wr_release_id  (wr_release_id),
      .aw             (aw),
      .aw_valid       (aw_valid),
      .aw_ready       (axi_rsp_i.aw_ready),
      .w              (w),
      .w_valid        (w_valid),
      .w_ready        (axi_rsp_i.w_ready),
      .b              (axi_rsp_i.b),
      .b_valid        (axi_rsp_i.b_valid),
      .b_ready        (b_ready),
      .write_error    (write_error),
      .wr_error       (wr_error),
      .empty          (wr_empty)
  );

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = r_ready;
    axi_req_o.aw       = aw;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w        = w;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = b_ready;
  end

  logic unused_cfg;
  assign unused_cfg = ^cfg_pipe;

  // assertions
`ifndef SYNTHESIS
  a_start_drained :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> drained)
  else $error("%m: frame start while the previous frame is still outstanding");

  a_no_take_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> !take)
  else $error("%m: pixel taken in the frame start clock");

  a_head_end_drained :
  assert property (@(posedge clk) disable iff (!rst_n) head_end && frame_on_q |-> drained)
  else $error("%m: head ended its frame with bursts outstanding");

  a_take_filter :
  assert property (@(posedge clk) disable iff (!rst_n) take_filter |-> take && filter && ref_ready)
  else $error("%m: filtered take without filter and ref_ready");

  a_take_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> frame_on_q)
  else $error("%m: pixel taken outside a frame");

  a_head_in_row :
  assert property (@(posedge clk) disable iff (!rst_n) frame_on_q |-> head_col <= width_last_q)
  else $error("%m: head column %0d beyond the row", head_col);

  // The two checks over two clocks start from registered antecedents, which the reset clears,
  // because the gated clock can stop across a reset, and a simulator that samples disable iff
  // only at the clock would keep an attempt from before the reset.
  logic filter_off_q;
  logic done_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_off_q <= 1'b0;
      done_seen_q  <= 1'b0;
    end else begin
      filter_off_q <= !filter_q && !frame_start;
      done_seen_q  <= frame_done;
    end
  end

  a_filter_stays_off :
  assert property (@(posedge clk) disable iff (!rst_n) filter_off_q |-> !filter_q)
  else $error("%m: filtering resumed inside a frame");

  a_rready_bad :
  assert property (@(posedge clk) disable iff (!rst_n) frame_on_q && frame_bad && $past(
      frame_bad
  ) |-> axi_req_o.r_ready)
  else $error("%m: RREADY low while a bad frame drains");

  a_requests_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req_o.ar_valid || axi_req_o.aw_valid || axi_req_o.w_valid |-> frame_on_q)
  else $error("%m: AXI request outside a frame");

  a_no_read_unfiltered :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> filtering)
  else $error("%m: read issued while the frame does not filter");

  a_drained_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      drained |-> !axi_req_o.ar_valid && !axi_req_o.aw_valid && !axi_req_o.w_valid)
  else $error("%m: drained with a request on the bus");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {frame_start, frame_end, head_end, frame_bad, take, take_filter, ref_pop, wr_valid}
  ))
  else $error("%m: unknown frame or pixel control");

  a_pulses :
  assert property (@(posedge clk) disable iff (!rst_n) done_seen_q |-> !frame_done)
  else $error("%m: frame_done longer than a clock");

  a_table_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_push && !held_pop |-> 32'(held_count_q) < HOLD_DEPTH)
  else $error("%m: length table write queue overrun");

  a_table_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) table_ce |-> table_on)
  else $error("%m: length table accessed outside a compressed frame");

  a_table_look_up_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      len_req && rd_bank_q == wr_bank_q |->
      !(held_count_q >= 1 && held_q[0].row == len_row) &&
      !(held_count_q >= 2 && held_q[1].row == len_row))
  else $error("%m: look-up of row %0d, whose new entry is still queued", len_row);

  // buffers of the frame, from an own copy of BUF
  logic        check_buffer_q;
  logic [23:0] read_base_q;
  logic [23:0] write_base_q;
  logic [31:0] buffer_pages_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) check_buffer_q <= 1'b0;
    else if (frame_start && cfg_pipe.mc) check_buffer_q <= ~check_buffer_q;
  end

  always_ff @(posedge clk) begin
    if (frame_start) begin
      read_base_q    <= check_buffer_q ? cfg_pipe.ref_base_b[31:8] : cfg_pipe.ref_base[31:8];
      write_base_q   <= (check_buffer_q ^ cfg_pipe.mc) ? cfg_pipe.ref_base_b[31:8] :
          cfg_pipe.ref_base[31:8];
      buffer_pages_q <= 32'(cfg_pipe.height) * 32'(cfg_pipe.ref_stride[23:8]);
    end
  end

  a_read_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req_o.ar_valid && axi_rsp_i.ar_ready |->
      32'(axi_req_o.ar.addr[31:8] - read_base_q) < buffer_pages_q)
  else $error("%m: read at %08h outside the rows of its buffer", axi_req_o.ar.addr);

  a_write_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req_o.aw_valid && axi_rsp_i.aw_ready |->
      32'(axi_req_o.aw.addr[31:8] - write_base_q) < buffer_pages_q)
  else $error("%m: write at %08h outside the rows of its buffer", axi_req_o.aw.addr);

  a_table_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!len_req || len_row <= height_last_q) && (!len_wr || len_wr_row <= height_last_q))
  else $error("%m: length table row beyond the frame");

  a_codec_compressed :
  assert property (@(posedge clk) disable iff (!rst_n)
      len_req || len_wr || format_error |-> comp_q && frame_on_q)
  else $error("%m: length table or format error in a frame without REF_COMP");

  // at most one format error is counted per frame
  logic format_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) format_seen_q <= 1'b0;
    else if (frame_start) format_seen_q <= 1'b0;
    else if (format_error) format_seen_q <= 1'b1;
  end

  a_format_error_once :
  assert property (@(posedge clk) disable iff (!rst_n) format_error |-> !format_seen_q)
  else $error("%m: second format error in one frame");

  a_codec_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {len_req, len_wr, format_error, enc_run, dec_run}
  ))
  else $error("%m: unknown length table or codec control");
`endif

endmodule
