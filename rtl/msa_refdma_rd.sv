module msa_refdma_rd
  import msa_pkg::*;
#(
    parameter  int unsigned SLOTS  = MSA_REF_RD_SLOTS,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input  logic                                   clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                   rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // frame
    input  logic                                   frame_on,
    input  logic                                   start,
    input  logic                                   filtering,
    input  logic                                   comp,
    input  logic         [    MSA_REF_BEATS_W-1:0] blocks,
    input  logic                                   dec_run,
    input  logic         [          MSA_COL_W-4:0] last_word,
    input  logic         [          MSA_COL_W-1:0] width_less2,
    input  logic         [                    4:0] last_bcol,
    input  logic         [                    3:0] last_len,
    input  logic         [             SLOT_W-1:0] slot_last,
    input  logic         [          MSA_ROW_W-1:0] height_last,
    input  logic         [                   23:0] start_addr,
    input  logic                                   start_row_end,
    input  logic         [                   15:0] stride,
    // motion compensation
    // lint_off: taken up by the read sequence of frames with MC
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                   mc,
    input  logic                                   mc_ready,
    input  logic                                   mc_empty,
    input  logic         [          MSA_ROW_W-1:0] mc_row_first,
    input  logic         [          MSA_ROW_W-1:0] mc_row_last,
    input  logic         [          MSA_COL_W-1:0] mc_col_first,
    input  logic         [          MSA_COL_W-1:0] mc_col_last,
    input  logic         [                   23:0] mc_rd_addr,
    input  logic         [                    6:0] mc_lead,
    input  logic                                   head_ref,
    input  logic                                   head_ref_burst_last,
    input  logic                                   head_ref_word_first,
    /* verilator lint_on UNUSEDSIGNAL */
    // head
    input  logic                                   take,
    input  logic                                   take_filter,
    input  logic                                   head_word_first,
    input  logic                                   head_burst_last,
    input  logic                                   head_row_last,
    output logic                                   ref_ready,
    // filter
    input  logic                                   ref_pop,
    output logic         [     MSA_REF_CODE_W-1:0] ref_code,
    // length table
    output logic                                   len_req,
    output logic         [          MSA_ROW_W-1:0] len_row,
    input  msa_ref_len_t                           len_entry,
    // tracker
    output logic                                   rd_want,
    output logic                                   rd_demand,
    output logic                                   rd_room,
    input  logic                                   rd_grant,
    input  logic         [       MSA_AXI_ID_W-1:0] rd_id,
    input  logic         [MSA_TRACKER_ENTRIES-1:0] read_busy,
    output logic                                   rd_release,
    output logic         [       MSA_AXI_ID_W-1:0] rd_release_id,
    // axi read channels
    output msa_axi_ax_t                            ar,
    output logic                                   ar_valid,
    input  logic                                   ar_ready,
    input  msa_axi_r_t                             r,
    input  logic                                   r_valid,
    output logic                                   r_ready,
    // status
    output logic                                   read_error,
    output logic                                   rd_error,
    output logic                                   fmt_error,
    output logic                                   idle
);

  localparam int unsigned WORDS = MSA_BURST_BEATS;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned ADDR_W = $clog2(SLOTS * WORDS);
  localparam int unsigned AVAIL_W = 7;
  localparam int unsigned AHEAD_W = SLOT_W + 1;
  localparam int unsigned FETCH_DEPTH = 4;
  localparam int unsigned FILL_W = $clog2(FETCH_DEPTH + 1);
  localparam int unsigned WORD_COL_W = MSA_COL_W - 3;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [SLOTS-1:0] slot_mask_t;
  typedef logic [2**SLOT_W-1:0] slot_index_mask_t;

  function automatic slot_t next_slot(slot_t slot, slot_t last);
    return (slot == last) ? '0 : slot + 1'b1;
  endfunction

  // read pointer
  logic             [         23:0] rd_addr_q;
  logic             [         23:0] rd_base_q;
  logic             [         23:0] rd_base_next;
  logic             [          4:0] rd_bcol_q;
  logic             [MSA_ROW_W-1:0] rd_row_q;
  slot_t                            rd_slot_q;
  logic                             rd_row_end_q;
  logic                             rd_done_q;
  slot_mask_t                       slot_busy_q;
  slot_mask_t                       slot_ready_q;
  slot_index_mask_t                 busy_view;
  slot_index_mask_t                 ready_view;
  logic             [  AHEAD_W-1:0] ahead_q;
  logic                             pass;
  logic                             row_end;
  logic             [          3:0] burst_len;
  logic                             row_go;
  logic             [          4:0] comp_last_bcol;
  logic             [          3:0] comp_last_len;
  logic                             demand_wait;

  // slot indices past the last slot read as zero, so the slot muxes never index past their end
  assign busy_view    = slot_index_mask_t'(slot_busy_q);
  assign ready_view   = slot_index_mask_t'(slot_ready_q);
  assign pass         = take & head_burst_last;
  assign rd_want      = filtering & ~start & ~rd_done_q & ~busy_view[rd_slot_q] & (~comp | row_go);
  assign rd_demand    = comp ? demand_wait : ahead_q == '0;

  // a compressed row ends at the burst that its table entry gives
  assign row_end      = comp ? rd_bcol_q == comp_last_bcol : rd_row_end_q;
  assign burst_len    = row_end ? (comp ? comp_last_len : last_len) : 4'hF;

  // row base by accumulation
  assign rd_base_next = rd_base_q + 24'(stride);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_addr_q    <= '0;
      rd_base_q    <= '0;
      rd_bcol_q    <= '0;
      rd_row_q     <= '0;
      rd_slot_q    <= '0;
      rd_row_end_q <= 1'b0;
      rd_done_q    <= 1'b1;
    end else if (start) begin
      rd_addr_q    <= start_addr;
      rd_base_q    <= start_addr;
      rd_bcol_q    <= '0;
      rd_row_q     <= '0;
      rd_slot_q    <= '0;
      rd_row_end_q <= start_row_end;
      rd_done_q    <= 1'b0;
    end else if (rd_grant) begin
      rd_slot_q <= next_slot(rd_slot_q, slot_last);
      if (row_end) begin
        rd_addr_q    <= rd_base_next;
        rd_base_q    <= rd_base_next;
        rd_bcol_q    <= '0;
        rd_row_q     <= rd_row_q + 1'b1;
        rd_row_end_q <= last_bcol == '0;
        rd_done_q    <= rd_row_q == height_last;
      end else begin
        rd_addr_q    <= rd_addr_q + 1'b1;
        rd_bcol_q    <= rd_bcol_q + 1'b1;
        rd_row_end_q <= rd_bcol_q + 1'b1 == last_bcol;
      end
    end
  end

  // bursts requested ahead of the head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
    end else if (start) begin
      ahead_q <= '0;
    end else if (!comp && (rd_grant || (pass && ahead_q != '0))) begin
      ahead_q <= ahead_q + AHEAD_W'(rd_grant) - AHEAD_W'(pass && ahead_q != '0);
    end
  end

  // address request
  logic ar_valid_q;
  msa_axi_ax_t ar_q;

  // A new request waits for the previous handshake, so that the port's ready reaches no more
  // than its own valid register. One request per two clocks is far above the burst rate.
  assign rd_room = ~ar_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ar_valid_q <= 1'b0;
    else if (rd_grant) ar_valid_q <= 1'b1;
    else if (ar_ready) ar_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (rd_grant) begin
      ar_q       <= '0;
      ar_q.id    <= rd_id;
      ar_q.addr  <= {rd_addr_q, 8'h00};
      ar_q.len   <= {4'h0, burst_len};
      ar_q.size  <= MSA_AXI_SIZE_16;
      ar_q.burst <= MSA_AXI_BURST_INCR;
    end
  end

  assign ar       = ar_q;
  assign ar_valid = ar_valid_q;

  // entries
  slot_t                           ent_slot_q   [MSA_TRACKER_ENTRIES];
  word_t                           ent_beat_q   [MSA_TRACKER_ENTRIES];
  logic  [MSA_TRACKER_ENTRIES-1:0] ent_err_q;

  // read data, registered once before it is steered
  logic                            r_ready_q;
  logic                            r_take;
  logic                            beat_valid_q;
  logic  [       MSA_AXI_ID_W-1:0] beat_id_q;
  logic  [     MSA_AXI_DATA_W-1:0] beat_data_q;
  logic                            beat_err_q;
  logic                            beat_last_q;

  assign r_take  = r_valid & r_ready_q;
  assign r_ready = r_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_valid_q <= 1'b0;
    else beat_valid_q <= r_take;
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      beat_id_q   <= r.id;
      beat_data_q <= r.data;
      beat_err_q  <= r.resp[1];
      beat_last_q <= r.last;
    end
  end

  slot_t beat_slot;
  word_t beat_index;
  logic  beat_err_any;
  logic  beat_write;

  assign beat_slot    = ent_slot_q[beat_id_q];
  assign beat_index   = ent_beat_q[beat_id_q];
  assign beat_err_any = ent_err_q[beat_id_q] | beat_err_q;
  assign beat_write   = beat_valid_q & filtering & ~beat_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_err_q <= '0;
    end else begin
      if (beat_valid_q) ent_err_q[beat_id_q] <= beat_err_any & ~beat_last_q;
      if (rd_grant) ent_err_q[rd_id] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_q) ent_beat_q[beat_id_q] <= beat_last_q ? '0 : beat_index + 1'b1;
    if (rd_grant) begin
      ent_slot_q[rd_id] <= rd_slot_q;
      ent_beat_q[rd_id] <= '0;
    end
  end

  assign rd_release    = beat_valid_q & beat_last_q;
  assign rd_release_id = beat_id_q;
  assign read_error    = r_take & r.resp[1];

  logic rd_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_error_q <= 1'b0;
    else rd_error_q <= rd_release & beat_err_any;
  end

  assign rd_error = rd_error_q;

  // head position in the buffer
  slot_t head_slot_q;
  slot_t head_slot_next_q;
  logic  ref_ready_q;
  logic  row_wait_next;
  logic  row_wait_q;
  logic  row_wait;
  logic  code_next_ok;
  logic  code_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_slot_q      <= '0;
      head_slot_next_q <= '0;
      ref_ready_q      <= 1'b0;
    end else if (start) begin
      // every frame has at least two slots
      head_slot_q      <= '0;
      head_slot_next_q <= slot_t'(1);
      ref_ready_q      <= 1'b0;
    end else begin
      if (comp) ref_ready_q <= ~(filtering & (row_wait_next | ~code_next_ok));
      else ref_ready_q <= pass ? ready_view[head_slot_next_q] : ready_view[head_slot_q];
      if (pass) begin
        head_slot_q      <= head_slot_next_q;
        head_slot_next_q <= next_slot(head_slot_next_q, slot_last);
      end
    end
  end

  // Compressed frames hold the head at a row start until the row's reads have returned, and at
  // every pixel until its decoded code is queued, but not once the frame stops filtering. The two
  // conditions are also kept apart, for the demand read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_wait_q  <= 1'b0;
      code_wait_q <= 1'b1;
    end else if (start) begin
      row_wait_q  <= 1'b0;
      code_wait_q <= 1'b1;
    end else begin
      row_wait_q  <= comp & filtering & row_wait_next;
      code_wait_q <= comp & filtering & ~code_next_ok;
    end
  end

  assign ref_ready = ref_ready_q;
  assign row_wait  = row_wait_q;

  // the demand read of a compressed frame, one at a time while the head waits
  logic                    demand_out_q;
  logic [MSA_AXI_ID_W-1:0] demand_id_q;

  assign demand_wait = (row_wait | code_wait_q) & ~demand_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demand_out_q <= 1'b0;
      demand_id_q  <= '0;
    end else if (start) begin
      demand_out_q <= 1'b0;
    end else if (comp && rd_grant && rd_demand) begin
      demand_out_q <= 1'b1;
      demand_id_q  <= rd_id;
    end else if (rd_release && rd_release_id == demand_id_q) begin
      demand_out_q <= 1'b0;
    end
  end

  // filter position
  // lint_off: the filter side reads only the pixel's place in its word
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [MSA_COL_W-1:0] pop_col;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t                 pop_slot_q;
  logic                  pop_burst_last;
  logic                  pop_word_last;
  logic                  pop_free;

  msa_refdma_walk u_pop (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .step       (ref_pop),
      .width_less2(width_less2),
      .col        (pop_col),
      .burst_last (pop_burst_last),
      // lint_off: the filter side only needs the burst end
      /* verilator lint_off PINCONNECTEMPTY */
      .row_last   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign pop_word_last = pop_col[2:0] == 3'h7;
  assign pop_free      = ref_pop & pop_burst_last & ~comp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pop_slot_q <= '0;
    else if (start) pop_slot_q <= '0;
    else if (pop_free) pop_slot_q <= next_slot(pop_slot_q, slot_last);
  end

  // slot state
  // A compressed burst is done with its place once the decoder has taken its last beat, and with
  // its ready flag once the prefetch has planned that beat.
  logic  slot_free;
  slot_t free_slot;
  logic  slot_used;
  slot_t used_slot;
  logic  beat_free;
  slot_t beat_free_slot;
  logic  plan;
  logic  fetch_burst_last;
  slot_t fetch_slot_q;

  assign slot_free = comp ? beat_free : pop_free;
  assign free_slot = comp ? beat_free_slot : pop_slot_q;
  assign slot_used = comp ? plan & fetch_burst_last : pass;
  assign used_slot = comp ? fetch_slot_q : head_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q  <= '0;
      slot_ready_q <= '0;
    end else if (start) begin
      slot_busy_q  <= '0;
      slot_ready_q <= '0;
    end else begin
      if (rd_grant) slot_busy_q[rd_slot_q] <= 1'b1;
      if (slot_free) slot_busy_q[free_slot] <= 1'b0;
      if (rd_release && !beat_err_any && filtering) slot_ready_q[beat_slot] <= 1'b1;
      if (slot_used) slot_ready_q[used_slot] <= 1'b0;
    end
  end

  // prefetch toward the filter
  // A word is planned two clocks before its buffer read, so that RREADY can drop in the clock
  // whose beat would have been written in the read clock.
  logic  [       AVAIL_W-1:0] avail_q;
  word_t                      fetch_word_q;
  logic  [    WORD_COL_W-1:0] fetch_col_q;
  logic                       fetch_row_last;
  logic                       fetch_ready;
  logic                       fetch_room;
  logic                       plan_q;
  logic                       read_q;
  logic                       read_done_q;
  logic  [        ADDR_W-1:0] plan_addr_q;
  logic  [        ADDR_W-1:0] read_addr_q;
  logic  [        FILL_W-1:0] queue_count;
  logic                       queue_empty;
  logic                       queue_full;
  logic  [MSA_AXI_DATA_W-1:0] queue_word;
  logic  [MSA_AXI_DATA_W-1:0] ram_rdata;
  logic                       avail_add;

  // burst lengths of the places, for compressed rows
  logic  [        WORD_W-1:0] slot_len_q     [    SLOTS];
  word_t                      slot_len_view  [2**SLOT_W];

  for (genvar slot = 0; slot < 2 ** SLOT_W; slot++) begin : g_slot_len
    if (slot < SLOTS) begin : g_place
      assign slot_len_view[slot] = slot_len_q[slot];
    end else begin : g_spare
      assign slot_len_view[slot] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_grant && comp) slot_len_q[rd_slot_q] <= burst_len;
  end

  // An uncompressed frame fetches the words that the head has taken, and a compressed frame the
  // beats of every burst that has returned, for the decoder.
  assign avail_add = take_filter & head_word_first & ~comp;
  assign fetch_row_last = fetch_col_q == last_word;
  assign fetch_ready = comp ? filtering & ready_view[fetch_slot_q] : avail_q != '0;
  assign fetch_room = 32'(queue_count) + 32'(plan_q) + 32'(read_q) + 32'(read_done_q) < FETCH_DEPTH;
  assign plan = frame_on & ~start & fetch_ready & fetch_room;

  always_comb begin
    if (comp) fetch_burst_last = fetch_word_q == slot_len_view[fetch_slot_q];
    else fetch_burst_last = fetch_row_last | (fetch_word_q == word_t'(WORDS - 1));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q <= '0;
    end else if (start) begin
      avail_q <= '0;
    end else if (avail_add != plan) begin
      avail_q <= avail_add ? avail_q + 1'b1 : avail_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_slot_q <= '0;
      fetch_word_q <= '0;
      fetch_col_q  <= '0;
    end else if (start) begin
      fetch_slot_q <= '0;
      fetch_word_q <= '0;
      fetch_col_q  <= '0;
    end else if (plan) begin
      fetch_col_q  <= fetch_row_last ? '0 : fetch_col_q + 1'b1;
      fetch_word_q <= fetch_burst_last ? '0 : fetch_word_q + 1'b1;
      if (fetch_burst_last) fetch_slot_q <= next_slot(fetch_slot_q, slot_last);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_q      <= 1'b0;
      read_q      <= 1'b0;
      read_done_q <= 1'b0;
      r_ready_q   <= 1'b0;
    end else begin
      plan_q      <= plan;
      read_q      <= plan_q;
      read_done_q <= read_q;
      r_ready_q   <= ~(plan & filtering);
    end
  end

  always_ff @(posedge clk) begin
    if (plan) plan_addr_q <= {fetch_slot_q, fetch_word_q};
    if (plan_q) read_addr_q <= plan_addr_q;
  end

  // the place of each beat for the decoder, and whether it ends its burst
  typedef struct packed {
    logic  last;
    slot_t slot;
  } beat_tag_t;

  beat_tag_t plan_tag_q;
  beat_tag_t read_tag_q;
  beat_tag_t done_tag_q;

  always_ff @(posedge clk) begin
    if (plan && comp) plan_tag_q <= '{last: fetch_burst_last, slot: fetch_slot_q};
    if (plan_q && comp) read_tag_q <= plan_tag_q;
    if (read_q && comp) done_tag_q <= read_tag_q;
  end

  // read buffer
  logic              ram_ce;
  logic [ADDR_W-1:0] ram_addr;

  assign ram_ce   = read_q | beat_write;
  assign ram_addr = read_q ? read_addr_q : {beat_slot, beat_index};

  msa_ram_sp #(
      .WIDTH(MSA_AXI_DATA_W),
      .DEPTH(SLOTS * WORDS)
  ) u_buffer (
      .clk  (clk),
      .sleep(~frame_on),
      .ce   (ram_ce),
      .we   (beat_write),
      .addr (ram_addr),
      .wdata(beat_data_q),
      .rdata(ram_rdata)
  );

  // words waiting for the filter, or beats for the decoder
  logic                      word_load;
  logic                      beat_take;
  logic                      queue_pop;
  logic                      cur_valid_q;
  logic [MSA_AXI_DATA_W-1:0] cur_word_q;

  assign word_load = ~comp & ~queue_empty & (~cur_valid_q | (ref_pop & pop_word_last));
  assign queue_pop = word_load | beat_take;

  // A frame that stops filtering inside a word leaves that word queued, so the queue is
  // flushed at the next frame start. The tag of a word matters only in compressed frames.
  beat_tag_t queue_tag;

  msa_fifo #(
      .WIDTH($bits(beat_tag_t) + MSA_AXI_DATA_W),
      .DEPTH(FETCH_DEPTH)
  ) u_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(start),
      .push (read_done_q),
      .wdata({done_tag_q, ram_rdata}),
      .pop  (queue_pop),
      .rdata({queue_tag, queue_word}),
      .empty(queue_empty),
      .full (queue_full),
      .count(queue_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cur_valid_q <= 1'b0;
    else if (start) cur_valid_q <= 1'b0;
    else if (word_load) cur_valid_q <= 1'b1;
    else if (ref_pop && pop_word_last) cur_valid_q <= 1'b0;
  end

  // the code of the next pixel always sits in the low lane
  always_ff @(posedge clk) begin
    if (word_load) cur_word_q <= queue_word;
    else if (ref_pop) cur_word_q <= cur_word_q >> MSA_REF_CODE_W;
  end

  // length table look-ups and row completion of compressed frames
  logic         rows_entry_valid;
  msa_ref_len_t rows_entry;
  logic         entry_take;
  logic         entry_error;

  msa_refdma_rd_rows u_rows (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .comp         (comp),
      .filtering    (filtering),
      .blocks       (blocks),
      .rd_row       (rd_row_q),
      .rd_done      (rd_done_q),
      .rd_grant     (rd_grant),
      .rd_row_end   (row_end),
      .rd_id        (rd_id),
      .rd_release   (rd_release),
      .rd_release_id(rd_release_id),
      .row_go       (row_go),
      .last_bcol    (comp_last_bcol),
      .last_len     (comp_last_len),
      .len_req      (len_req),
      .len_row      (len_row),
      .len_entry    (len_entry),
      .entry_valid  (rows_entry_valid),
      .entry        (rows_entry),
      .entry_take   (entry_take),
      .entry_error  (entry_error),
      .take         (take),
      .head_row_last(head_row_last),
      .row_wait_next(row_wait_next)
  );

  // decoder on its own clock
  // The decoder is cleared in the clock after frame start, when comp and filtering hold the new
  // frame's values. A decoder stopped by its gate keeps its state until then, so its handshakes
  // count only while it runs and not in that clock.
  logic                      dec_clk;
  logic                      dec_en;
  logic                      dec_live;
  logic                      dec_start_q;
  logic                      dec_entry_ready;
  logic                      dec_beat_valid;
  logic                      dec_beat_ready;
  logic                      dec_code_valid;
  logic [MSA_REF_CODE_W-1:0] dec_code;
  logic                      dec_fmt_error;
  logic                      dec_busy;
  logic                      code_ready;
  logic                      code_push;
  logic [MSA_REF_CODE_W-1:0] queued_code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dec_start_q <= 1'b0;
    else dec_start_q <= start;
  end

  assign dec_beat_valid = comp & filtering & ~queue_empty;
  assign dec_en = dec_run & comp & filtering & (dec_start_q | (rows_entry_valid & dec_entry_ready) |
      (dec_beat_valid & dec_beat_ready) | dec_busy);
  assign dec_live = dec_en & ~dec_start_q;
  assign entry_take = rows_entry_valid & dec_entry_ready & dec_live;
  assign beat_take = dec_beat_valid & dec_beat_ready & dec_live;
  assign beat_free = beat_take & queue_tag.last;
  assign beat_free_slot = queue_tag.slot;
  assign code_push = dec_code_valid & code_ready & dec_live;
  // A frame that has stopped filtering raises no format error, and the two sources of one can
  // meet only in one clock, because either one stops the frame at the next.
  assign fmt_error = (dec_fmt_error & dec_live) | (entry_error & filtering);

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
      .stop       (~filtering | read_error),
      .entry_valid(rows_entry_valid),
      .entry      (rows_entry),
      .entry_ready(dec_entry_ready),
      .beat_valid (dec_beat_valid),
      .beat_data  (queue_word),
      .beat_ready (dec_beat_ready),
      .code_valid (dec_code_valid),
      .code       (dec_code),
      .code_ready (code_ready),
      .fmt_error  (dec_fmt_error),
      .busy       (dec_busy)
  );

  // decoded codes ahead of the head
  msa_refdma_rd_codes u_codes (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .push         (code_push),
      .push_code    (dec_code),
      .ready        (code_ready),
      .claim        (take_filter & comp),
      .claim_next_ok(code_next_ok),
      .pop          (ref_pop & comp),
      .code         (queued_code)
  );

  assign ref_code = comp ? queued_code : cur_word_q[MSA_REF_CODE_W-1:0];
  assign idle = ~beat_valid_q;

  // assertions
`ifndef SYNTHESIS
  logic [3:0] ent_len_q[MSA_TRACKER_ENTRIES];

  always_ff @(posedge clk) begin
    if (rd_grant) ent_len_q[rd_id] <= burst_len;
  end

  // The hold check starts from a registered antecedent, which the reset clears, because the
  // gated clock can stop across a reset, and a simulator that samples disable iff only at the
  // clock would keep an attempt from before the reset.
  logic        ar_stalled_q;
  msa_axi_ax_t ar_stalled_request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_stalled_q         <= 1'b0;
      ar_stalled_request_q <= '0;
    end else begin
      ar_stalled_q         <= ar_valid_q && !ar_ready;
      ar_stalled_request_q <= ar_q;
    end
  end

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_stalled_q |-> ar_valid_q && ar_q == ar_stalled_request_q)
  else $error("%m: AR changed before it was accepted");

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid_q |-> 32'(ar_q.addr[11:0]) + 16 * (32'(ar_q.len) + 1) <= 4096 && ar_q.addr[3:0] == '0)
  else $error("%m: read burst at %08h crosses 4 KB", ar_q.addr);

  a_grant_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_want && !slot_busy_q[rd_slot_q])
  else $error("%m: read requested into busy slot %0d", rd_slot_q);

  a_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_room)
  else $error("%m: read granted while AR is held");

  a_beat_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid_q |-> read_busy[beat_id_q])
  else $error("%m: read data for id %0d, which holds no read", beat_id_q);

  a_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_q |-> beat_last_q == (beat_index == ent_len_q[beat_id_q]))
  else $error("%m: RLAST disagrees with the burst length of id %0d", beat_id_q);

  a_known_r :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({r_valid, ar_ready}))
  else $error("%m: unknown read handshake");

  a_one_port_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_q && beat_write))
  else $error("%m: buffer read and write in one clock");

  a_awake :
  assert property (@(posedge clk) disable iff (!rst_n) ram_ce |-> frame_on)
  else $error("%m: read buffer accessed outside a frame");

  a_ready_set_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_release && pass && !comp |-> beat_slot != head_slot_q)
  else $error("%m: slot returned while the head leaves it");

  a_returned_into_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_release && filtering |-> slot_busy_q[beat_slot] && !slot_ready_q[beat_slot])
  else $error("%m: burst returned into slot %0d, which is free or already returned", beat_slot);

  a_ref_code_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ref_pop && !comp |-> cur_valid_q)
  else $error("%m: ref_pop without a reference code");

  a_free_returned :
  assert property (@(posedge clk) disable iff (!rst_n) slot_free |-> slot_busy_q[free_slot])
  else $error("%m: slot %0d freed, which holds no burst", free_slot);

  a_take_filter_ready :
  assert property (@(posedge clk) disable iff (!rst_n) take_filter |-> take && ref_ready)
  else $error("%m: filtered pixel taken before its burst returned");

  a_avail_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(avail_add && avail_q == '1) && !(plan && !comp && avail_q == '0))
  else $error("%m: prefetch word count out of range");

  a_ahead_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ahead_q) <= 32'(slot_last) + 1)
  else $error("%m: reads more than two rows ahead of the head");

  a_slots_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(slot_last) < SLOTS && rd_slot_q <= slot_last && pop_slot_q <= slot_last &&
      head_slot_q <= slot_last && fetch_slot_q <= slot_last)
  else $error("%m: slot index out of range");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_done_q |-> !queue_full || queue_pop)
  else $error("%m: prefetch overruns its queue");

  a_idle_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !plan_q && !read_q && !read_done_q)
  else $error("%m: prefetch read in flight at frame start");

  a_dec_runs :
  assert property (@(posedge clk) disable iff (!rst_n) comp && filtering |-> dec_run)
  else $error("%m: compressed frame filters with the decoder stopped");

  a_plan_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan && comp |-> slot_busy_q[fetch_slot_q] && slot_ready_q[fetch_slot_q])
  else $error("%m: beat fetched from slot %0d before its burst returned", fetch_slot_q);

  a_comp_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !comp |-> !dec_en && !len_req && !code_push && !beat_take)
  else $error("%m: compressed path active in an uncompressed frame");
`endif

endmodule
