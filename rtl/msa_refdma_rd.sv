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
    // motion compensation, the window valid while mc_ready is high
    input  logic                                   mc,
    input  logic                                   mc_ready,
    input  logic                                   mc_empty,
    input  logic         [          MSA_ROW_W-1:0] mc_row_first,
    input  logic         [          MSA_ROW_W-1:0] mc_row_last,
    input  logic         [          MSA_COL_W-1:0] mc_col_first,
    input  logic         [          MSA_COL_W-1:0] mc_col_last,
    input  logic         [                   23:0] mc_rd_addr,
    input  logic         [                    6:0] mc_lead,
    // head
    input  logic                                   take,
    input  logic                                   take_filter,
    input  logic                                   head_word_first,
    input  logic                                   head_burst_last,
    input  logic                                   head_row_last,
    input  logic                                   head_ref,
    input  logic                                   head_ref_burst_last,
    input  logic                                   head_ref_word_first,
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

  // window of a frame with MC, taken when mc_ready rises
  localparam int unsigned LEAD_W = 8;
  localparam int AHEAD_ROWS = 2;

  logic                        mc_on_q;
  logic                        mc_load;
  logic                        mc_wait;
  logic        [          4:0] mc_bcol_first;
  logic        [          4:0] mc_bcol_last;
  logic        [MSA_COL_W-1:0] mc_col_before_last_q;
  logic signed [   LEAD_W-1:0] mc_lead_q;
  logic                        mc_lead_ok;
  logic                        mc_row_pass;
  logic                        mc_head_pass;

  assign mc_load       = mc_ready & ~mc_on_q & ~start;
  assign mc_wait       = mc & ~mc_on_q;
  assign mc_bcol_first = mc_col_first[MSA_COL_W-1:7];
  assign mc_bcol_last  = mc_col_last[MSA_COL_W-1:7];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mc_on_q <= 1'b0;
    else if (start) mc_on_q <= 1'b0;
    else if (mc_load) mc_on_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (mc_load) mc_col_before_last_q <= mc_col_last - 1'b1;
  end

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
  logic             [          4:0] row_bcol_first;
  logic             [          4:0] row_bcol_last;
  logic             [MSA_ROW_W-1:0] row_last;

  // bursts and rows of the read, which only an uncompressed frame with MC narrows
  assign row_bcol_first = mc_on_q && !comp ? mc_bcol_first : '0;
  assign row_bcol_last = mc_on_q ? mc_bcol_last : last_bcol;
  assign row_last = mc_on_q ? mc_row_last : height_last;

  // slot indices past the last slot read as zero, so the slot muxes never index past their end
  assign busy_view = slot_index_mask_t'(slot_busy_q);
  assign ready_view = slot_index_mask_t'(slot_ready_q);
  assign pass = take & (mc ? head_ref & head_ref_burst_last : head_burst_last);
  assign rd_want = filtering & ~start & ~rd_done_q & ~busy_view[rd_slot_q] & (~comp | row_go) &
      (~mc | mc_on_q & mc_lead_ok);
  assign rd_demand = comp ? demand_wait : ahead_q == '0 & (~mc | head_ref);

  // A compressed row ends at the burst that its table entry gives. An uncompressed row with MC
  // ends at the burst of its last needed column, which is short only when it is the row's last.
  assign row_end = comp ? rd_bcol_q == comp_last_bcol : rd_row_end_q;
  always_comb begin
    if (comp) burst_len = row_end ? comp_last_len : 4'hF;
    else if (mc_on_q) burst_len = rd_bcol_q == last_bcol ? last_len : 4'hF;
    else burst_len = row_end ? last_len : 4'hF;
  end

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
    end else if (mc_load) begin
      rd_addr_q    <= mc_rd_addr;
      rd_base_q    <= mc_rd_addr;
      rd_bcol_q    <= comp ? '0 : mc_bcol_first;
      rd_row_q     <= mc_row_first;
      rd_row_end_q <= mc_bcol_first == mc_bcol_last;
      rd_done_q    <= mc_empty;
    end else if (rd_grant) begin
      rd_slot_q <= next_slot(rd_slot_q, slot_last);
      if (row_end) begin
        rd_addr_q    <= rd_base_next;
        rd_base_q    <= rd_base_next;
        rd_bcol_q    <= row_bcol_first;
        rd_row_q     <= rd_row_q + 1'b1;
        rd_row_end_q <= row_bcol_first == row_bcol_last;
        rd_done_q    <= rd_row_q == row_last;
      end else begin
        rd_addr_q    <= rd_addr_q + 1'b1;
        rd_bcol_q    <= rd_bcol_q + 1'b1;
        rd_row_end_q <= rd_bcol_q + 1'b1 == row_bcol_last;
      end
    end
  end

  // rows that the pointer is ahead of the head's reference row, in frames with MC
  assign mc_row_pass  = rd_grant & row_end;
  assign mc_head_pass = take & head_row_last;
  assign mc_lead_ok   = mc_lead_q <= LEAD_W'(AHEAD_ROWS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mc_lead_q <= '0;
    end else if (mc_load) begin
      mc_lead_q <= LEAD_W'(mc_lead);
    end else if (mc_on_q && filtering && !rd_done_q && mc_row_pass != mc_head_pass) begin
      mc_lead_q <= mc_row_pass ? mc_lead_q + 1'b1 : mc_lead_q - 1'b1;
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

  // a pixel without a reference position never waits for reference data
  assign ref_ready = ref_ready_q | (mc_ready & ~head_ref);
  assign row_wait  = row_wait_q;

  // the demand read of a compressed frame, one at a time while the head waits
  logic                    demand_out_q;
  logic [MSA_AXI_ID_W-1:0] demand_id_q;

  assign demand_wait = (row_wait | code_wait_q & (~mc | head_ref)) & ~demand_out_q;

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

  // filter position, over the needed columns of a frame with MC
  // lint_off: the filter side reads only the pixel's place in its word
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [MSA_COL_W-1:0] pop_col;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [MSA_COL_W-1:0] pop_col_first;
  logic  [MSA_COL_W-1:0] pop_col_before_last;
  slot_t                 pop_slot_q;
  logic                  pop_burst_last;
  logic                  pop_row_last;
  logic                  pop_word_last;
  logic                  pop_free;
  logic                  pop_first_q;

  assign pop_col_first       = (mc_load | mc_on_q) & ~start ? mc_col_first : '0;
  assign pop_col_before_last = mc_on_q ? mc_col_before_last_q : width_less2;

  msa_refdma_walk u_pop (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start | mc_load),
      .step           (ref_pop),
      .col_first      (pop_col_first),
      .col_before_last(pop_col_before_last),
      .col            (pop_col),
      .burst_last     (pop_burst_last),
      .row_last       (pop_row_last)
  );

  assign pop_word_last = pop_col[2:0] == 3'h7 | pop_row_last;
  assign pop_free      = ref_pop & pop_burst_last & ~comp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pop_first_q <= 1'b1;
    else if (mc_load) pop_first_q <= 1'b1;
    else if (mc_on_q && ref_pop) pop_first_q <= pop_row_last;
  end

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
  logic  [    WORD_COL_W-1:0] fetch_col_first;
  logic  [    WORD_COL_W-1:0] fetch_col_last;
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
  logic  [        WORD_W-1:0] slot_len_q      [    SLOTS];
  word_t                      slot_len_view   [2**SLOT_W];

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
  assign avail_add = take_filter & (mc ? head_ref_word_first : head_word_first) & ~comp;
  assign fetch_row_last = fetch_col_q == fetch_col_last;
  assign fetch_ready = comp ? filtering & ready_view[fetch_slot_q] : avail_q != '0;
  assign fetch_room = 32'(queue_count) + 32'(plan_q) + 32'(read_q) + 32'(read_done_q) < FETCH_DEPTH;
  assign plan = frame_on & ~start & fetch_ready & fetch_room;

  // an uncompressed row with MC fetches its needed words only
  assign fetch_col_first = mc_on_q && !comp ? mc_col_first[MSA_COL_W-1:3] : '0;
  assign fetch_col_last = mc_on_q && !comp ? mc_col_last[MSA_COL_W-1:3] : last_word;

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
    end else if (mc_load && !comp) begin
      fetch_col_q  <= mc_col_first[MSA_COL_W-1:3];
      fetch_word_q <= mc_col_first[WORD_W+2:3];
    end else if (plan) begin
      fetch_col_q <= fetch_row_last ? fetch_col_first : fetch_col_q + 1'b1;
      if (fetch_burst_last) fetch_word_q <= fetch_row_last ? fetch_col_first[WORD_W-1:0] : '0;
      else fetch_word_q <= fetch_word_q + 1'b1;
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

  // The code of the next pixel always sits in the low lane, so the first word of a row with MC
  // drops the codes left of the first needed column when it is loaded.
  logic                      load_row_first;
  logic [               1:0] load_skip;
  logic [MSA_AXI_DATA_W-1:0] load_word;

  assign load_row_first = cur_valid_q ? pop_row_last : pop_first_q;
  assign load_skip      = mc_on_q && load_row_first ? mc_col_first[2:1] : 2'd0;
  assign load_word      = queue_word >> (2 * MSA_REF_CODE_W * int'(load_skip));

  always_ff @(posedge clk) begin
    if (word_load) cur_word_q <= load_word;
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
      .mc           (mc),
      .filtering    (filtering),
      .blocks       (blocks),
      .rd_row       (rd_row_q),
      .rd_done      (rd_done_q | mc_wait),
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
  // count only while it runs and not in that clock. A frame with MC clears it once its window is
  // known, and never when the window is empty.
  logic                      dec_clk;
  logic                      dec_en;
  logic                      dec_live;
  logic                      dec_start_q;
  logic                      dec_clear;
  logic                      dec_hold;
  logic                      dec_code_ready;
  logic                      dec_code_take;
  logic                      drop_step;
  logic [     MSA_COL_W-1:0] drop_col;
  logic                      drop_row_last;
  logic                      drop_keep_q;
  logic                      drop_code;
  logic                      dec_finished;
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

  assign dec_clear = mc ? mc_load & ~mc_empty : dec_start_q;
  assign dec_hold = mc & (~mc_on_q | mc_empty);
  assign dec_beat_valid = comp & filtering & ~queue_empty;
  assign dec_en = dec_run & comp & filtering & (dec_clear | ~dec_hold &
      ((rows_entry_valid & dec_entry_ready) | (dec_beat_valid & dec_beat_ready) | dec_busy));
  assign dec_live = dec_en & ~dec_clear;
  assign entry_take = rows_entry_valid & dec_entry_ready & dec_live;
  assign beat_take = dec_beat_valid & dec_beat_ready & dec_live;
  assign beat_free = beat_take & queue_tag.last;
  assign beat_free_slot = queue_tag.slot;
  assign dec_code_ready = code_ready | drop_code;
  assign dec_code_take = dec_code_valid & dec_code_ready & dec_live;
  assign code_push = dec_code_take & ~drop_code;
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
      .start      (dec_clear),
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
      .code_ready (dec_code_ready),
      .fmt_error  (dec_fmt_error),
      .busy       (dec_busy)
  );

  // columns of the decoded codes in a frame with MC, which passes on the needed ones only
  assign drop_step = mc_on_q & comp & dec_code_take;
  assign drop_code = mc_on_q & comp & ~drop_keep_q;

  msa_refdma_walk u_drop (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .step           (drop_step),
      .col_first      ('0),
      .col_before_last(width_less2),
      .col            (drop_col),
      // lint_off: codes are dropped by column, not by burst
      /* verilator lint_off PINCONNECTEMPTY */
      .burst_last     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .row_last       (drop_row_last)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_keep_q <= 1'b1;
    end else if (mc_load) begin
      drop_keep_q <= mc_col_first == '0;
    end else if (drop_step) begin
      if (drop_row_last) drop_keep_q <= mc_col_first == '0;
      else if (drop_keep_q) drop_keep_q <= drop_col != mc_col_last;
      else drop_keep_q <= drop_col + 1'b1 == mc_col_first;
    end
  end

  // A compressed frame with MC that filters ends only after the decoder has gone through the last
  // row that it reads, because the codes right of the window are still in the decoder when the
  // head has issued its last pixel.
  assign dec_finished = rd_done_q & ~|slot_busy_q & ~rows_entry_valid & queue_empty &
      ~dec_code_valid & ~dec_busy & drop_col == '0;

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
  assign idle = ~beat_valid_q & ~(mc_on_q & ~mc_empty & comp & filtering & ~dec_finished);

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

  // the flag is set only by a good return while the frame filters
  a_ready_set_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_release && !beat_err_any && filtering && pass && !comp |-> beat_slot != head_slot_q)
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

  // motion compensation
  a_mc_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_grant && mc |-> rd_row_q >= mc_row_first && rd_row_q <= mc_row_last)
  else $error("%m: read of row %0d outside the needed rows", rd_row_q);

  a_mc_bursts :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_grant && mc && !comp |-> rd_bcol_q >= mc_bcol_first && rd_bcol_q <= mc_bcol_last)
  else $error("%m: read of burst %0d outside the needed columns", rd_bcol_q);

  a_mc_lead_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      mc_on_q && filtering && !rd_done_q |->
      mc_lead_q >= 0 && mc_lead_q <= LEAD_W'(2 * MSA_MC_DY_MAX))
  else $error("%m: lead of %0d rows", mc_lead_q);

  a_mc_head_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      mc_on_q && filtering && !rd_done_q && mc_head_pass && !mc_row_pass |-> mc_lead_q > 0)
  else $error("%m: head left its row before the reads of its reference row");

  a_mc_drop_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_step |-> drop_code == (drop_col < mc_col_first || drop_col > mc_col_last))
  else $error("%m: code of column %0d dropped or passed wrongly", drop_col);

  a_mc_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !mc |-> !mc_on_q && !drop_step && !drop_code)
  else $error("%m: MC state active in a frame without MC");

  // reference column of the head's next pixel, counted over the pixels that have one
  logic [MSA_COL_W-1:0] ref_col_q;
  logic [MSA_COL_W-1:0] ref_col;

  assign ref_col = mc_on_q ? ref_col_q : mc_col_first;

  always_ff @(posedge clk) begin
    if (mc && take && head_ref) ref_col_q <= ref_col == mc_col_last ? mc_col_first : ref_col + 1'b1;
    else if (!mc_on_q) ref_col_q <= mc_col_first;
  end

  a_mc_burst_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      mc && take && head_ref |-> pass == (ref_col[6:0] == 7'h7F || ref_col == mc_col_last))
  else $error("%m: head left its burst wrongly at reference column %0d", ref_col);

  // column of every code that leaves the decoder, counted from the window load
  logic [MSA_COL_W-1:0] code_col_q;
  logic                 code_out;

  assign code_out = mc && comp && dec_code_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) code_col_q <= '0;
    else if (start || mc_load) code_col_q <= '0;
    else if (code_out) code_col_q <= 32'(code_col_q) == 32'(width_less2) + 1 ? '0 :
        code_col_q + 1'b1;
  end

  a_mc_code_columns :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_out |-> mc_on_q && !mc_empty &&
      code_push == (code_col_q >= mc_col_first && code_col_q <= mc_col_last))
  else $error("%m: code of column %0d taken from the decoder or passed wrongly", code_col_q);

  // every returned burst is freed once, and only after it has returned
  slot_mask_t slot_back_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_back_q <= '0;
    end else if (start) begin
      slot_back_q <= '0;
    end else begin
      if (rd_release && !beat_err_any && filtering) slot_back_q[beat_slot] <= 1'b1;
      if (slot_free) slot_back_q[free_slot] <= 1'b0;
    end
  end

  a_free_after_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_free |-> slot_back_q[free_slot] || (rd_release && beat_slot == free_slot))
  else $error("%m: place %0d freed before its burst returned", free_slot);

  // the needed codes of each row of a compressed frame with MC, all of them
  int unsigned row_codes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_codes_q <= 0;
    else if (start) row_codes_q <= 0;
    else if (drop_step) row_codes_q <= drop_row_last ? 0 : row_codes_q + 32'(code_push);
  end

  a_mc_row_codes :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_step && drop_row_last && filtering |->
      row_codes_q + 32'(code_push) == 32'(mc_col_last) - 32'(mc_col_first) + 1)
  else $error("%m: %0d codes of a row passed to the head", row_codes_q + 32'(code_push));
`endif

endmodule
