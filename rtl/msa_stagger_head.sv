module msa_stagger_head
  import msa_pkg::*;
#(
    parameter  int unsigned CREDITS     = 64,
    parameter  int unsigned SLOTS       = MSA_STAGGER_SLOTS_TRIPLE,
    parameter  int unsigned WORDS       = MSA_WORDS_PER_LINE,
    parameter  int unsigned BUF_WORDS   = 4,
    parameter  int unsigned ISSUE_DRAIN = 64,
    localparam int unsigned SLOT_W      = $clog2(SLOTS),
    localparam int unsigned ADDR_W      = $clog2(SLOTS * WORDS)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // frame handover
    input  logic                                frame_ready,
    input  logic                                frame_tag,
    input  msa_col_idx_t                        frame_width,
    input  msa_row_idx_t                        frame_height,
    output logic                                frame_take,
    input  logic                                head_linear,
    input  logic                                head_triple,
    input  logic                                head_bad,
    output logic                                active,
    output logic                                head_tag,
    // line queues
    input  logic                                long_avail,
    input  logic                                short_avail,
    input  logic                                vshort_avail,
    input  logic          [         SLOT_W-1:0] long_front,
    input  logic          [         SLOT_W-1:0] short_front,
    input  logic          [         SLOT_W-1:0] vshort_front,
    output logic                                pop,
    output logic                                pop_short,
    output logic                                pop_vshort,
    output logic                                free_long,
    output logic                                free_short,
    output logic                                free_vshort,
    output logic          [         SLOT_W-1:0] free_long_slot,
    output logic          [         SLOT_W-1:0] free_short_slot,
    output logic          [         SLOT_W-1:0] free_vshort_slot,
    // sram reads
    output logic                                rd_valid,
    output logic          [         ADDR_W-1:0] rd_addr,
    output msa_exposure_e                       rd_exposure,
    output logic                                rd_epoch,
    input  logic                                rd_ready,
    input  logic                                rsp_valid,
    input  msa_exposure_e                       rsp_exposure,
    input  logic                                rsp_epoch,
    input  logic          [MSA_WORD_DATA_W-1:0] rsp_data,
    input  logic                                rsp_err,
    // issue
    output logic                                issue_valid,
    output msa_issue_t                          issue,
    input  logic                                credit_return,
    input  logic                                frame_done,
    // back end
    input  logic                                back_filter,
    input  logic                                back_ref_ready,
    input  logic                                back_wr_ready,
    input  logic                                back_drained,
    output logic                                take,
    output logic                                take_filter,
    output logic                                credits_full,
    output logic                                idle_next
);

  localparam int unsigned ROW_W = MSA_ROW_W + 1;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned BUF_PTR_W = $clog2(BUF_WORDS);
  localparam int unsigned BUF_CNT_W = $clog2(BUF_WORDS + 1);
  localparam int unsigned WORD_IDX_W = $clog2(WORDS);
  localparam int unsigned DRAIN_W = $clog2(ISSUE_DRAIN + 1);
  localparam int unsigned NUM_EXPOSURES = 3;
  localparam int unsigned LONG = 0;
  localparam int unsigned SHORT = 1;
  localparam int unsigned VSHORT = 2;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [WORD_IDX_W-1:0] word_idx_t;
  typedef logic [BUF_PTR_W-1:0] buf_ptr_t;
  typedef logic [BUF_CNT_W-1:0] buf_cnt_t;
  typedef logic [MSA_WORD_DATA_W-1:0] word_t;

  typedef enum logic [2:0] {
    HEAD_IDLE,
    HEAD_RUN,
    HEAD_FILL,
    HEAD_WAIT,
    HEAD_END
  } head_state_e;

  typedef enum logic [1:0] {
    REQ_IDLE,
    REQ_BASE,
    REQ_READ,
    REQ_LAST
  } req_state_e;

  head_state_e  state_q;
  logic         tag_q;
  msa_col_idx_t width_q;
  msa_col_idx_t col_end_q;
  row_t         height_q;
  row_t         row_end_q;
  word_idx_t    word_end_q;
  row_t         row_q;
  msa_col_idx_t col_q;
  logic         running;
  logic         go_bad;
  logic         flush;

  assign running    = state_q == HEAD_RUN & ~head_bad;
  assign go_bad     = state_q == HEAD_RUN & head_bad;
  assign flush      = go_bad;
  assign frame_take = state_q == HEAD_IDLE & frame_ready;

  // row requester
  // A row is taken once the lines of every exposure its mode keeps are queued, and its words are
  // read long, short, very short, word by word.
  req_state_e                 req_state_q;
  row_t                       rows_q;
  logic                       row_linear_q;
  logic                       row_triple_q;
  logic          [SLOT_W-1:0] long_slot_q;
  logic          [SLOT_W-1:0] short_slot_q;
  logic          [SLOT_W-1:0] vshort_slot_q;
  addr_t                      long_addr_q;
  addr_t                      short_addr_q;
  addr_t                      vshort_addr_q;
  word_idx_t                  word_q;
  msa_exposure_e              req_exposure_q;
  msa_exposure_e              last_exposure;
  logic                       rdq_valid_q;
  addr_t                      rdq_addr_q;
  msa_exposure_e              rdq_exposure_q;
  logic                       epoch_q;
  buf_cnt_t                   space_q        [NUM_EXPOSURES];
  logic                       take_row;
  logic                       space_ok;
  logic                       load;
  logic                       last_load;
  logic                       word_done;
  logic                       pop_word       [NUM_EXPOSURES];

  assign take_row = req_state_q == REQ_IDLE & running & (rows_q < height_q) & long_avail &
      (head_linear | short_avail) & (~head_triple | vshort_avail);
  assign pop = take_row;
  assign pop_short = take_row & ~head_linear;
  assign pop_vshort = take_row & head_triple;
  assign last_exposure = row_linear_q ? MSA_EXP_LONG :
                         row_triple_q ? MSA_EXP_VSHORT : MSA_EXP_SHORT;

  // the exposure is never the illegal id, and selects no entry past the last buffer
  always_comb begin
    case (req_exposure_q)
      MSA_EXP_SHORT: space_ok = space_q[SHORT] != '0;
      MSA_EXP_VSHORT: space_ok = space_q[VSHORT] != '0;
      default: space_ok = space_q[LONG] != '0;
    endcase
  end

  assign load = req_state_q == REQ_READ & running & (~rdq_valid_q | rd_ready) & space_ok;
  assign word_done = req_exposure_q == last_exposure;
  assign last_load = load & (word_q == word_end_q) & word_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_state_q    <= REQ_IDLE;
      rows_q         <= '0;
      row_linear_q   <= 1'b0;
      row_triple_q   <= 1'b0;
      long_slot_q    <= '0;
      short_slot_q   <= '0;
      long_addr_q    <= '0;
      short_addr_q   <= '0;
      word_q         <= '0;
      req_exposure_q <= MSA_EXP_LONG;
    end else if (frame_take || flush) begin
      req_state_q <= REQ_IDLE;
      rows_q      <= '0;
    end else begin
      case (req_state_q)
        REQ_IDLE: begin
          if (take_row) begin
            req_state_q  <= REQ_BASE;
            rows_q       <= rows_q + 1'b1;
            row_linear_q <= head_linear;
            row_triple_q <= head_triple;
            long_slot_q  <= long_front;
            short_slot_q <= short_front;
          end
        end
        REQ_BASE: begin
          req_state_q    <= REQ_READ;
          long_addr_q    <= addr_t'(long_slot_q) * addr_t'(WORDS);
          short_addr_q   <= addr_t'(short_slot_q) * addr_t'(WORDS);
          word_q         <= '0;
          req_exposure_q <= MSA_EXP_LONG;
        end
        REQ_READ: begin
          if (load) begin
            if (req_exposure_q == MSA_EXP_LONG) long_addr_q <= long_addr_q + 1'b1;
            if (req_exposure_q == MSA_EXP_SHORT) short_addr_q <= short_addr_q + 1'b1;
            if (word_done) begin
              word_q         <= word_q + 1'b1;
              req_exposure_q <= MSA_EXP_LONG;
            end else begin
              req_exposure_q <= msa_exposure_e'(req_exposure_q + 1'b1);
            end
            if (last_load) req_state_q <= REQ_LAST;
          end
        end
        REQ_LAST: begin
          if (rd_ready) req_state_q <= REQ_IDLE;
        end
        default: req_state_q <= REQ_IDLE;
      endcase
    end
  end

  // very-short slot and address, loaded in triple rows only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vshort_slot_q <= '0;
      vshort_addr_q <= '0;
    end else if (!frame_take && !flush) begin
      if (take_row && head_triple) vshort_slot_q <= vshort_front;
      if (req_state_q == REQ_BASE && row_triple_q)
        vshort_addr_q <= addr_t'(vshort_slot_q) * addr_t'(WORDS);
      if (load && req_exposure_q == MSA_EXP_VSHORT) vshort_addr_q <= vshort_addr_q + 1'b1;
    end
  end

  // Every slot of the row returns once the last read has won the port, because a write to a
  // reused slot can only be granted after that read.
  assign free_long        = req_state_q == REQ_LAST & rd_ready & running;
  assign free_short       = free_long & ~row_linear_q;
  assign free_vshort      = free_long & row_triple_q;
  assign free_long_slot   = long_slot_q;
  assign free_short_slot  = short_slot_q;
  assign free_vshort_slot = vshort_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdq_valid_q <= 1'b0;
      epoch_q     <= 1'b0;
    end else if (flush) begin
      rdq_valid_q <= 1'b0;
      epoch_q     <= ~epoch_q;
    end else if (load) begin
      rdq_valid_q <= 1'b1;
    end else if (rd_ready) begin
      rdq_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      case (req_exposure_q)
        MSA_EXP_SHORT: rdq_addr_q <= short_addr_q;
        MSA_EXP_VSHORT: rdq_addr_q <= vshort_addr_q;
        default: rdq_addr_q <= long_addr_q;
      endcase
      rdq_exposure_q <= req_exposure_q;
    end
  end

  assign rd_valid    = rdq_valid_q;
  assign rd_addr     = rdq_addr_q;
  assign rd_exposure = rdq_exposure_q;
  assign rd_epoch    = epoch_q;

  // word buffers
  word_t    buf_data_q [NUM_EXPOSURES] [BUF_WORDS];
  logic     buf_err_q  [NUM_EXPOSURES] [BUF_WORDS];
  buf_ptr_t buf_rd_q   [NUM_EXPOSURES];
  buf_ptr_t buf_wr_q   [NUM_EXPOSURES];
  buf_cnt_t buf_count_q[NUM_EXPOSURES];
  logic     buf_push   [NUM_EXPOSURES];
  word_t    front_data [NUM_EXPOSURES];
  logic     front_err  [NUM_EXPOSURES];

  for (genvar exposure = 0; exposure < NUM_EXPOSURES; exposure++) begin : g_buf
    logic space_take;

    assign buf_push[exposure] = rsp_valid & (rsp_epoch == epoch_q) &
        (rsp_exposure == msa_exposure_e'(exposure)) & ~flush;
    assign space_take = load & (req_exposure_q == msa_exposure_e'(exposure));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_rd_q[exposure]    <= '0;
        buf_wr_q[exposure]    <= '0;
        buf_count_q[exposure] <= '0;
        space_q[exposure]     <= buf_cnt_t'(BUF_WORDS);
      end else if (flush || frame_take) begin
        buf_rd_q[exposure]    <= '0;
        buf_wr_q[exposure]    <= '0;
        buf_count_q[exposure] <= '0;
        space_q[exposure]     <= buf_cnt_t'(BUF_WORDS);
      end else begin
        if (buf_push[exposure]) buf_wr_q[exposure] <= buf_wr_q[exposure] + 1'b1;
        if (pop_word[exposure]) buf_rd_q[exposure] <= buf_rd_q[exposure] + 1'b1;
        buf_count_q[exposure] <= buf_count_q[exposure] + buf_cnt_t'(buf_push[exposure]) -
            buf_cnt_t'(pop_word[exposure]);
        space_q[exposure] <= space_q[exposure] - buf_cnt_t'(space_take) +
            buf_cnt_t'(pop_word[exposure]);
      end
    end

    always_ff @(posedge clk) begin
      if (buf_push[exposure]) begin
        buf_data_q[exposure][buf_wr_q[exposure]] <= rsp_data;
        buf_err_q[exposure][buf_wr_q[exposure]]  <= rsp_err;
      end
    end

    assign front_data[exposure] = buf_data_q[exposure][buf_rd_q[exposure]];
    assign front_err[exposure]  = buf_err_q[exposure][buf_rd_q[exposure]];
  end

  // issue
  logic                      data_row;
  logic                      code_col;
  logic                      need_data;
  logic                      out_pixel;
  logic                      last_col;
  logic                      last_row;
  logic                      have_data;
  logic                      credit_free;
  logic                      ref_ok;
  logic                      run_ok;
  logic                      fill_ok;
  logic                      go_run;
  logic                      go_fill;
  logic                      go;
  logic                      last_issue;
  logic                      end_done;
  logic       [CREDIT_W-1:0] credits_q;
  logic       [ DRAIN_W-1:0] drain_q;
  logic                      issue_valid_q;
  msa_issue_t                issue_q;
  msa_issue_t                issue_next;

  assign data_row = row_q < height_q;
  assign code_col = col_q < width_q;
  assign need_data = data_row & code_col;
  assign out_pixel = row_q >= row_t'(2) & col_q >= msa_col_idx_t'(2);
  assign last_col = col_q == col_end_q;
  assign last_row = row_q == row_end_q;
  assign have_data       = buf_count_q[LONG] != '0 & (head_linear | buf_count_q[SHORT] != '0) &
      (~head_triple | buf_count_q[VSHORT] != '0);
  assign credit_free = credits_q != '0;

  // Only output pixels wait for the back end. Its readies come straight from flops in the
  // reference DMA and meet the credit check in the last gates before the issue enable.
  assign ref_ok = ~back_filter | back_ref_ready;
  assign run_ok = ~out_pixel | (credit_free & back_wr_ready & ref_ok);
  assign fill_ok = ~out_pixel | (credit_free & back_wr_ready);
  assign go_run = running & run_ok & (~need_data | have_data);
  assign go_fill = state_q == HEAD_FILL & fill_ok;
  assign go = go_run | go_fill;
  assign last_issue = last_col & (last_row | go_fill);

  assign pop_word[LONG] = go_run & need_data & (col_q[2:0] == 3'd7);
  assign pop_word[SHORT] = pop_word[LONG] & ~head_linear;
  assign pop_word[VSHORT] = pop_word[LONG] & head_triple;

  always_comb begin
    issue_next             = '0;
    issue_next.frame_start = row_q == '0 & col_q == '0;
    issue_next.frame_end   = last_issue;
    issue_next.row_end     = last_col;
    issue_next.row         = msa_row_idx_t'(row_q);
    issue_next.col         = col_q;
    issue_next.fill        = go_fill;
    issue_next.linear      = head_linear;
    issue_next.triple      = head_triple;
    issue_next.filter      = go_run & out_pixel & back_filter;
    if (go_run && need_data) begin
      issue_next.code_long = front_data[LONG][col_q[2:0]*MSA_CODE_W+:MSA_CODE_W];
      issue_next.err_long  = front_err[LONG];
      if (!head_linear) begin
        issue_next.code_short = front_data[SHORT][col_q[2:0]*MSA_CODE_W+:MSA_CODE_W];
        issue_next.err_short  = front_err[SHORT];
      end
      if (head_triple) begin
        issue_next.code_vshort = front_data[VSHORT][col_q[2:0]*MSA_CODE_W+:MSA_CODE_W];
        issue_next.err_vshort  = front_err[VSHORT];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issue_valid_q <= 1'b0;
    else issue_valid_q <= go;
  end

  // The very-short fields load in triple frames only and are ignored in the others.
  always_ff @(posedge clk) begin
    if (go) begin
      issue_q.frame_start <= issue_next.frame_start;
      issue_q.frame_end   <= issue_next.frame_end;
      issue_q.row_end     <= issue_next.row_end;
      issue_q.row         <= issue_next.row;
      issue_q.col         <= issue_next.col;
      issue_q.fill        <= issue_next.fill;
      issue_q.linear      <= issue_next.linear;
      issue_q.filter      <= issue_next.filter;
      issue_q.code_long   <= issue_next.code_long;
      issue_q.code_short  <= issue_next.code_short;
      issue_q.err_long    <= issue_next.err_long;
      issue_q.err_short   <= issue_next.err_short;
      issue_q.triple      <= issue_next.triple;
    end
    if (go && head_triple) begin
      issue_q.code_vshort <= issue_next.code_vshort;
      issue_q.err_vshort  <= issue_next.err_vshort;
    end
  end

  assign issue_valid = issue_valid_q;
  assign issue       = issue_q;
  assign take        = go & out_pixel;
  assign take_filter = go_run & out_pixel & back_filter;

  // frame sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= HEAD_IDLE;
      tag_q      <= 1'b0;
      width_q    <= '0;
      col_end_q  <= '0;
      height_q   <= '0;
      row_end_q  <= '0;
      word_end_q <= '0;
      row_q      <= '0;
      col_q      <= '0;
    end else begin
      case (state_q)
        HEAD_IDLE: begin
          if (frame_take) begin
            state_q    <= HEAD_RUN;
            tag_q      <= frame_tag;
            width_q    <= frame_width;
            col_end_q  <= frame_width + 1'b1;
            height_q   <= row_t'(frame_height);
            row_end_q  <= row_t'(frame_height) + 1'b1;
            word_end_q <= word_idx_t'((frame_width >> 3) - 1'b1);
            row_q      <= '0;
            col_q      <= '0;
          end
        end
        HEAD_RUN: begin
          if (go_bad) begin
            state_q <= (row_q >= row_t'(2) && col_q != '0) ? HEAD_FILL : HEAD_END;
          end else if (go) begin
            if (last_issue) state_q <= HEAD_WAIT;
            if (last_col) begin
              col_q <= '0;
              row_q <= row_q + 1'b1;
            end else begin
              col_q <= col_q + 1'b1;
            end
          end
        end
        HEAD_FILL: begin
          if (go) begin
            if (last_issue) state_q <= HEAD_WAIT;
            col_q <= col_q + 1'b1;
          end
        end
        HEAD_WAIT: begin
          if (frame_done) state_q <= HEAD_IDLE;
        end
        HEAD_END: begin
          if (end_done) state_q <= HEAD_IDLE;
        end
        default: state_q <= HEAD_IDLE;
      endcase
    end
  end

  // output credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) credits_q <= CREDIT_W'(CREDITS);
    else if (go && out_pixel) credits_q <= credits_q - 1'b1 + CREDIT_W'(credit_return);
    else credits_q <= credits_q + CREDIT_W'(credit_return);
  end

  // A frame that ends without a frame_end issue still waits for its issues to pass the line
  // buffers before the next frame changes the pipeline set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_q <= '0;
    else if (go) drain_q <= DRAIN_W'(ISSUE_DRAIN);
    else if (drain_q != '0) drain_q <= drain_q - 1'b1;
  end

  assign credits_full = credits_q == CREDIT_W'(CREDITS);

  // A bad frame that stops between rows has no frame_done, so it also waits here until the
  // back end has written out every pixel it took.
  assign end_done = credits_full & (drain_q == '0) & back_drained;
  assign active = state_q != HEAD_IDLE;
  assign head_tag = tag_q;

  // The head reports idle for the next clock, so that the buffer sleeps from the frame_done
  // clock on. No state but HEAD_RUN and HEAD_FILL issues or reads, and a stored frame that
  // waits for the head keeps the clock running until it is taken.
  assign idle_next = req_state_q == REQ_IDLE & ~rdq_valid_q & ~frame_ready &
      ((state_q == HEAD_IDLE) | (state_q == HEAD_WAIT & frame_done) |
       (state_q == HEAD_END & end_done));

  // assertions
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credits_q <= CREDIT_W'(CREDITS));

  a_credit_return_owed :
  assert property (@(posedge clk) disable iff (!rst_n) credit_return |-> !credits_full);

  a_buffer_bound_long :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(buf_count_q[LONG]) + 32'(space_q[LONG]) <= BUF_WORDS);

  a_buffer_bound_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(buf_count_q[SHORT]) + 32'(space_q[SHORT]) <= BUF_WORDS);

  a_buffer_bound_vshort :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(buf_count_q[VSHORT]) + 32'(space_q[VSHORT]) <= BUF_WORDS);

  a_no_vshort_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(buf_push[VSHORT] && buf_count_q[VSHORT] == buf_cnt_t'(BUF_WORDS) && !pop_word[VSHORT]));

  a_mode_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) !(head_linear && head_triple));

  a_request_exposure_legal :
  assert property (@(posedge clk) disable iff (!rst_n) req_exposure_q != MSA_EXP_ILLEGAL);

  a_vshort_read_in_triple :
  assert property (@(posedge clk) disable iff (!rst_n)
      load && req_exposure_q == MSA_EXP_VSHORT |-> row_triple_q);

  a_vshort_push_in_triple :
  assert property (@(posedge clk) disable iff (!rst_n) buf_push[VSHORT] |-> row_triple_q);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(buf_push[LONG] && buf_count_q[LONG] == buf_cnt_t'(BUF_WORDS) && !pop_word[LONG]));

  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> rows_q < height_q);

  a_frame_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> state_q == HEAD_WAIT);

  a_issue_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n) go && out_pixel |-> credits_q != '0);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle_next |-> !go && !load);

  a_fill_only_after_output :
  assert property (@(posedge clk) disable iff (!rst_n) go_fill |-> row_q >= row_t'(2));

  a_take_needs_back_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> back_wr_ready && (go_fill || !back_filter || back_ref_ready));

  a_take_filter_is_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_filter |-> take && !go_fill && back_ref_ready);

  a_fill_never_filtered :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && (issue.fill || issue.row < msa_row_idx_t'(2) || issue.col < msa_col_idx_t'(2))
      |-> !issue.filter);


`ifndef SYNTHESIS
  // The checks over two clocks start from registered antecedents, which the reset clears,
  // because the gated clock can stop across a reset, and a simulator that samples disable iff
  // only at the clock would keep an attempt from before the reset.
  logic              read_stalled_q;
  logic              end_waiting_q;
  logic [ADDR_W-1:0] read_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_stalled_q <= 1'b0;
      end_waiting_q  <= 1'b0;
      read_addr_q    <= '0;
    end else begin
      read_stalled_q <= rd_valid && !rd_ready && !flush;
      end_waiting_q  <= state_q == HEAD_END && !back_drained;
      read_addr_q    <= rd_addr;
    end
  end

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_stalled_q |-> rd_valid && rd_addr == read_addr_q);

  a_end_waits_for_back_end :
  assert property (@(posedge clk) disable iff (!rst_n) end_waiting_q |-> state_q == HEAD_END);

  // row in flight
  logic              row_open_q;
  logic [SLOT_W-1:0] open_long_q;
  logic [SLOT_W-1:0] open_short_q;
  logic [SLOT_W-1:0] open_vshort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_open_q    <= 1'b0;
      open_long_q   <= '0;
      open_short_q  <= '0;
      open_vshort_q <= '0;
    end else if (pop) begin
      row_open_q    <= 1'b1;
      open_long_q   <= long_front;
      open_short_q  <= short_front;
      open_vshort_q <= vshort_front;
    end else if (free_long || frame_take || flush) begin
      row_open_q <= 1'b0;
    end
  end

  a_row_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> long_avail && (head_linear || short_avail) && (!head_triple || vshort_avail) &&
      pop_short == !head_linear && pop_vshort == head_triple);

  a_row_single :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !row_open_q);

  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_long |-> row_open_q && free_long_slot == open_long_q &&
      free_short == !row_linear_q && (!free_short || free_short_slot == open_short_q) &&
      free_vshort == row_triple_q && (!free_vshort || free_vshort_slot == open_vshort_q));

  a_read_held_row :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_ready |-> row_open_q || flush);
`endif

endmodule
