module msa_stagger
  import msa_pkg::*;
#(
    parameter int unsigned CREDITS = 64
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  msa_cfg_t                               cfg_frame,
    // from msa_rx
    input  logic                                   sof_pending,
    input  logic                                   frame_start,
    input  logic                                   frame_enable,
    input  logic                                   frame_linear,
    input  logic                                   frame_triple,
    input  logic                                   frame_split,
    input  msa_col_idx_t                           frame_width,
    input  msa_row_idx_t                           frame_height,
    input  logic             [                5:0] frame_stagger,
    input  logic             [                3:0] frame_stagger_vs,
    input  logic             [               19:0] frame_gap_max,
    input  logic                                   line_start,
    input  msa_exposure_e                          line_exposure,
    input  logic                                   line_end,
    input  logic                                   line_abort,
    input  logic                                   line_fault,
    input  logic                                   word_valid,
    input  logic             [MSA_WORD_DATA_W-1:0] word_data,
    // head
    output logic                                   issue_valid,
    output msa_issue_t                             issue,
    input  logic                                   credit_return,
    input  logic                                   frame_done,
    output logic                                   pipe_load,
    // back end
    input  logic                                   back_filter,
    input  logic                                   back_ref_ready,
    input  logic                                   back_wr_ready,
    input  logic                                   back_drained,
    output logic                                   head_bad,
    output logic                                   head_take,
    output logic                                   head_take_filter,
    // errors, status and power
    input  msa_inject_t                            inject,
    output logic                                   inject_ack_single,
    output logic                                   inject_ack_double,
    output msa_events_t                            events,
    output msa_core_status_t                       status,
    output logic                                   sleep,
    output logic                                   busy
);

  localparam int unsigned SLOTS = MSA_STAGGER_SLOTS_TRIPLE;
  localparam int unsigned WORDS = MSA_WORDS_PER_LINE;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned ADDR_W = $clog2(SLOTS * WORDS);
  localparam int unsigned NUM_TAGS = 2;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // line order
  logic ic_valid;
  logic ic_complete;
  logic ic_linear;
  logic ic_triple;
  logic ic_split;
  logic gap_running;
  logic line_store;
  logic early_sof;
  logic extra_row;
  logic order_err;
  logic gap_err;
  logic linear_enter;
  logic dual_enter;
  logic ic_bad;

  msa_stagger_order u_order (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_start     (frame_start),
      .frame_enable    (frame_enable),
      .frame_linear    (frame_linear),
      .frame_triple    (frame_triple),
      .frame_split     (frame_split),
      .frame_height    (frame_height),
      .frame_stagger   (frame_stagger),
      .frame_stagger_vs(frame_stagger_vs),
      .frame_gap_max   (frame_gap_max),
      .line_start      (line_start),
      .line_exposure   (line_exposure),
      .line_close      (line_end | line_abort),
      .frame_bad       (ic_bad),
      .active          (ic_valid),
      .complete        (ic_complete),
      .linear          (ic_linear),
      .triple          (ic_triple),
      .split           (ic_split),
      .gap_running     (gap_running),
      .line_store      (line_store),
      .early_sof       (early_sof),
      .extra_row       (extra_row),
      .order_err       (order_err),
      .gap_err         (gap_err),
      .linear_enter    (linear_enter),
      .dual_enter      (dual_enter)
  );

  // frame contexts
  // Each frame in the buffer carries a one-bit tag. At most two frames are present, the one
  // at the head and the one arriving, so a new frame takes the tag the head does not hold.
  logic                        ic_tag_q;
  logic                        ic_started_q;
  msa_col_idx_t                ic_width_q;
  msa_row_idx_t                ic_height_q;
  logic         [NUM_TAGS-1:0] bad_q;
  logic                        ic_bad_q;
  logic         [NUM_TAGS-1:0] linear_q;
  logic         [NUM_TAGS-1:0] triple_q;
  logic         [NUM_TAGS-1:0] split_q;
  logic                        head_active;
  logic                        head_tag;
  logic                        head_idle;
  logic                        frame_take;
  logic                        ic_at_head;
  logic                        ic_left;
  logic                        new_tag;
  logic                        drop_ic;
  logic                        new_frame;
  logic                        store;
  logic                        overflow_line;
  logic                        bad_old;
  logic                        bad_new;
  logic                        cand_valid;
  slot_t                       cand_slot;
  addr_t                       cand_base;

  // The bad flag of the arriving frame is kept in its own register rather than selected by
  // ic_tag_q, because it gates the store and every release that a fault starts.
  assign ic_bad = ic_bad_q;
  assign ic_at_head = head_active & (head_tag == ic_tag_q) & ic_started_q;
  assign ic_left = ic_started_q & ~ic_at_head;
  assign new_tag = head_active ? ~head_tag : ~ic_tag_q;
  assign new_frame = frame_start & frame_enable;
  assign drop_ic = frame_start & ic_valid & ~ic_started_q;

  // A fault on the start-of-frame beat belongs to the new frame, everything else in that
  // clock to the frame being left.
  assign store = frame_start ? frame_enable & ~line_abort :
                 line_start & line_store & ~ic_bad & ~line_abort;
  assign overflow_line = store & ~cand_valid;

  assign bad_old = ic_valid & (early_sof | drop_ic | gap_err |
      (~frame_start & (line_fault | order_err | (extra_row & ~ic_left) | overflow_line)));
  assign bad_new = new_frame & (line_fault | overflow_line);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ic_tag_q     <= 1'b0;
      ic_started_q <= 1'b0;
      ic_width_q   <= '0;
      ic_height_q  <= '0;
      bad_q        <= '0;
      ic_bad_q     <= 1'b0;
      linear_q     <= '0;
      triple_q     <= '0;
      split_q      <= '0;
    end else begin
      if (bad_old) begin
        bad_q[ic_tag_q] <= 1'b1;
        ic_bad_q        <= 1'b1;
      end
      if (linear_enter) begin
        linear_q[ic_tag_q] <= 1'b1;
        triple_q[ic_tag_q] <= 1'b0;
      end
      if (dual_enter) triple_q[ic_tag_q] <= 1'b0;
      if (frame_take) ic_started_q <= 1'b1;
      if (frame_start) begin
        ic_started_q <= 1'b0;
        ic_width_q   <= frame_width;
        ic_height_q  <= frame_height;
        if (frame_enable) begin
          ic_tag_q          <= new_tag;
          bad_q[new_tag]    <= bad_new;
          ic_bad_q          <= bad_new;
          linear_q[new_tag] <= frame_linear;
          triple_q[new_tag] <= frame_triple & ~frame_linear;
          split_q[new_tag]  <= frame_split;
        end
      end
    end
  end

  // line writes
  logic          wr_active_q;
  slot_t         wr_slot_q;
  addr_t         wr_addr_q;
  msa_exposure_e wr_exposure_q;
  logic          alloc;
  logic          kill;
  logic          push;
  logic          free_line;
  logic          wr_valid;

  assign alloc     = store & cand_valid;
  assign kill      = bad_old;
  assign push      = line_end & wr_active_q & ~kill;
  assign wr_valid  = word_valid & wr_active_q & ~kill;
  assign free_line = wr_active_q & (frame_start | (line_abort & ~line_start));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_active_q   <= 1'b0;
      wr_slot_q     <= '0;
      wr_addr_q     <= '0;
      wr_exposure_q <= MSA_EXP_LONG;
    end else begin
      if (alloc) begin
        wr_active_q   <= 1'b1;
        wr_slot_q     <= cand_slot;
        wr_addr_q     <= cand_base;
        wr_exposure_q <= frame_start ? MSA_EXP_LONG : line_exposure;
      end else if (kill || push || free_line) begin
        wr_active_q <= 1'b0;
      end else if (wr_valid) begin
        wr_addr_q <= wr_addr_q + 1'b1;
      end
    end
  end

  // slots and line queues
  logic  long_avail;
  logic  short_avail;
  logic  vshort_avail;
  slot_t long_front;
  slot_t short_front;
  slot_t vshort_front;
  logic  pop;
  logic  pop_short;
  logic  pop_vshort;
  logic  free_long;
  logic  free_short;
  logic  free_vshort;
  slot_t free_long_slot;
  slot_t free_short_slot;
  slot_t free_vshort_slot;
  logic  all_free;
  logic  slots_busy;

  msa_stagger_slots #(
      .SLOTS(SLOTS),
      .WORDS(WORDS)
  ) u_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc           (alloc),
      .alloc_tag       (frame_start ? new_tag : ic_tag_q),
      .cand_valid      (cand_valid),
      .cand_slot       (cand_slot),
      .cand_base       (cand_base),
      .free_line       (free_line),
      .free_line_slot  (wr_slot_q),
      .free_long       (free_long),
      .free_long_slot  (free_long_slot),
      .free_short      (free_short),
      .free_short_slot (free_short_slot),
      .free_vshort     (free_vshort),
      .free_vshort_slot(free_vshort_slot),
      .free_frame      (bad_old),
      .free_frame_tag  (ic_tag_q),
      .push            (push),
      .push_exposure   (wr_exposure_q),
      .push_slot       (wr_slot_q),
      .mark_frame      (frame_start),
      .drop_input      (bad_old & ~ic_started_q),
      .flush_head      (bad_old & ic_at_head),
      .limit_at_mark   (ic_valid & ~ic_started_q),
      .pop             (pop),
      .pop_short       (pop_short),
      .pop_vshort      (pop_vshort),
      .long_avail      (long_avail),
      .short_avail     (short_avail),
      .vshort_avail    (vshort_avail),
      .long_front      (long_front),
      .short_front     (short_front),
      .vshort_front    (vshort_front),
      .all_free        (all_free),
      .busy            (slots_busy)
  );

  // sram port
  logic                                rd_valid;
  addr_t                               rd_addr;
  msa_exposure_e                       rd_exposure;
  logic                                rd_epoch;
  logic                                rd_ready;
  logic                                rsp_valid;
  msa_exposure_e                       rsp_exposure;
  logic                                rsp_epoch;
  logic          [MSA_WORD_DATA_W-1:0] rsp_data;
  logic                                rsp_err;
  logic                                sec;
  logic                                ded;
  logic                                port_idle;
  logic                                sleep_q;

  msa_stagger_port #(
      .DEPTH(SLOTS * WORDS)
  ) u_port (
      .clk              (clk),
      .rst_n            (rst_n),
      .sleep            (sleep_q),
      .wr_valid         (wr_valid),
      .wr_addr          (wr_addr_q),
      .wr_data          (word_data),
      .rd_valid         (rd_valid),
      .rd_addr          (rd_addr),
      .rd_exposure      (rd_exposure),
      .rd_epoch         (rd_epoch),
      .rd_ready         (rd_ready),
      .rsp_valid        (rsp_valid),
      .rsp_exposure     (rsp_exposure),
      .rsp_epoch        (rsp_epoch),
      .rsp_data         (rsp_data),
      .rsp_err          (rsp_err),
      .inject           (inject),
      .inject_ack_single(inject_ack_single),
      .inject_ack_double(inject_ack_double),
      .sec              (sec),
      .ded              (ded),
      .idle             (port_idle)
  );

  // head
  logic credits_full;

  assign pipe_load = frame_take;
  assign head_bad  = head_active & bad_q[head_tag];

  msa_stagger_head #(
      .CREDITS(CREDITS),
      .SLOTS  (SLOTS),
      .WORDS  (WORDS)
  ) u_head (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_ready     (ic_valid & ~ic_started_q & ~sof_pending),
      .frame_tag       (ic_tag_q),
      .frame_width     (ic_width_q),
      .frame_height    (ic_height_q),
      .frame_take      (frame_take),
      .head_linear     (linear_q[head_tag]),
      .head_triple     (triple_q[head_tag]),
      .head_bad        (bad_q[head_tag]),
      .active          (head_active),
      .head_tag        (head_tag),
      .long_avail      (long_avail),
      .short_avail     (short_avail),
      .vshort_avail    (vshort_avail),
      .long_front      (long_front),
      .short_front     (short_front),
      .vshort_front    (vshort_front),
      .pop             (pop),
      .pop_short       (pop_short),
      .pop_vshort      (pop_vshort),
      .free_long       (free_long),
      .free_short      (free_short),
      .free_vshort     (free_vshort),
      .free_long_slot  (free_long_slot),
      .free_short_slot (free_short_slot),
      .free_vshort_slot(free_vshort_slot),
      .rd_valid        (rd_valid),
      .rd_addr         (rd_addr),
      .rd_exposure     (rd_exposure),
      .rd_epoch        (rd_epoch),
      .rd_ready        (rd_ready),
      .rsp_valid       (rsp_valid),
      .rsp_exposure    (rsp_exposure),
      .rsp_epoch       (rsp_epoch),
      .rsp_data        (rsp_data),
      .rsp_err         (rsp_err),
      .issue_valid     (issue_valid),
      .issue           (issue),
      .credit_return   (credit_return),
      .frame_done      (frame_done),
      .back_filter     (back_filter),
      .back_ref_ready  (back_ref_ready),
      .back_wr_ready   (back_wr_ready),
      .back_drained    (back_drained),
      .take            (head_take),
      .take_filter     (head_take_filter),
      .credits_full    (credits_full),
      .idle_next       (head_idle)
  );

  // events
  msa_events_t events_q;
  msa_events_t events_next;

  always_comb begin
    events_next             = '0;
    events_next.frame_bad   = (bad_old & ~ic_bad) | bad_new;
    events_next.sof_err     = early_sof | extra_row;
    events_next.order_err   = order_err & ~ic_bad;
    events_next.gap_err     = gap_err;
    events_next.overflow    = overflow_line | drop_ic;
    events_next.stg_sec     = {1'b0, sec};
    events_next.stg_ded     = {1'b0, ded};
    events_next.linear_auto = linear_enter;
    events_next.dual_auto   = dual_enter;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) events_q <= '0;
    else events_q <= events_next;
  end

  assign events = events_q;

  // status and sleep
  // A bad frame accepts no more lines, so it leaves the input status in the clock of its
  // FRAME_BAD event. Its remaining lines still pass the order check for SOF_ERR.
  logic storing;

  assign storing = ic_valid & ~ic_bad & ~ic_complete;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sleep_q <= 1'b1;
    else sleep_q <= head_idle & ~storing & ~wr_active_q & port_idle & ~new_frame;
  end

  assign sleep = sleep_q;

  always_comb begin
    status              = '0;
    status.input_active = storing;
    status.head_active  = head_active;
    status.blanking     = sleep_q;
    status.linear       = head_active & linear_q[head_tag];
    status.triple       = head_active & triple_q[head_tag];
    status.split        = head_active & split_q[head_tag] & ~linear_q[head_tag];
  end

  assign busy = ~sleep_q | (events_q != '0) | gap_running | ~credits_full | slots_busy;

  // the frame parameters come from msa_rx, aligned with its line events
  logic unused_cfg;
  assign unused_cfg = ^{cfg_frame, ic_linear, ic_triple, all_free};

  // assertions
  a_tags_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_active && ic_valid && !ic_started_q |-> head_tag != ic_tag_q);

  a_store_needs_frame :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> frame_start || ic_valid);

  a_push_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !bad_q[ic_tag_q]);

  a_ic_bad_copy :
  assert property (@(posedge clk) disable iff (!rst_n) ic_bad_q == bad_q[ic_tag_q]);

  a_no_write_asleep :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !sleep_q);

  a_no_issue_asleep :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> !sleep_q);

  a_sleep_empty :
  assert property (@(posedge clk) disable iff (!rst_n) sleep_q && !frame_start |-> all_free);

  a_mode_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) (linear_q & triple_q) == '0);

  a_mode_follows_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ic_valid && !frame_start |-> triple_q[ic_tag_q] == ic_triple && linear_q[ic_tag_q] == ic_linear);

  a_split_follows_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ic_valid && !frame_start |-> split_q[ic_tag_q] == ic_split);

  // the intake clears the split bit under LINEAR_FORCE, so it is stored unmasked
  a_split_stored_not_forced :
  assert property (@(posedge clk) disable iff (!rst_n) new_frame |-> !(frame_split && frame_linear));

  a_split_status_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      status.split |-> status.head_active && !status.linear);

  a_take_after_sof :
  assert property (@(posedge clk) disable iff (!rst_n) frame_take |-> !sof_pending);

endmodule
