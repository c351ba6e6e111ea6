module msa_stagger_slots
  import msa_pkg::*;
#(
    parameter  int unsigned SLOTS  = MSA_STAGGER_SLOTS_TRIPLE,
    parameter  int unsigned WORDS  = MSA_WORDS_PER_LINE,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned ADDR_W = $clog2(SLOTS * WORDS)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // allocation
    input  logic                       alloc,
    input  logic                       alloc_tag,
    output logic                       cand_valid,
    output logic          [SLOT_W-1:0] cand_slot,
    output logic          [ADDR_W-1:0] cand_base,
    // release
    input  logic                       free_line,
    input  logic          [SLOT_W-1:0] free_line_slot,
    input  logic                       free_long,
    input  logic          [SLOT_W-1:0] free_long_slot,
    input  logic                       free_short,
    input  logic          [SLOT_W-1:0] free_short_slot,
    input  logic                       free_vshort,
    input  logic          [SLOT_W-1:0] free_vshort_slot,
    input  logic                       free_frame,
    input  logic                       free_frame_tag,
    // line queues
    input  logic                       push,
    input  msa_exposure_e              push_exposure,
    input  logic          [SLOT_W-1:0] push_slot,
    input  logic                       mark_frame,
    input  logic                       drop_input,
    input  logic                       flush_head,
    input  logic                       limit_at_mark,
    input  logic                       pop,
    input  logic                       pop_short,
    input  logic                       pop_vshort,
    output logic                       long_avail,
    output logic                       short_avail,
    output logic                       vshort_avail,
    output logic          [SLOT_W-1:0] long_front,
    output logic          [SLOT_W-1:0] short_front,
    output logic          [SLOT_W-1:0] vshort_front,
    output logic                       all_free,
    output logic                       busy
);

  // Every queue is a power of two deep and holds at most SLOTS entries, so its pointers wrap by
  // themselves and can never address past the end of the queue.
  localparam int unsigned QPTR_W = $clog2(SLOTS + 1);
  localparam int unsigned QDEPTH = 2 ** QPTR_W;
  localparam int unsigned NUM_QUEUES = 3;
  localparam int unsigned LONG = 0;
  localparam int unsigned SHORT = 1;
  localparam int unsigned VSHORT = 2;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [QPTR_W-1:0] qptr_t;
  typedef logic [SLOTS-1:0] slot_mask_t;

  function automatic logic [ADDR_W-1:0] slot_base(slot_t slot);
    return ADDR_W'(slot) * ADDR_W'(WORDS);
  endfunction

  slot_mask_t              in_use_q;
  slot_mask_t              tag_q;
  slot_mask_t              alloc_mask;
  slot_mask_t              free_mask;
  slot_mask_t              frame_mask;

  // candidates
  // The lowest and the highest free slot are both kept, because a start of frame can cut a
  // line one clock after it took a slot and then allocates again in the next clock. They are
  // one clock behind the ownership mask, so the unit stays busy for one clock after each change
  // and resets to the empty buffer's values.
  slot_t                   low_next;
  slot_t                   high_next;
  logic                    any_free;
  logic                    two_free;
  logic                    alloc_q;
  slot_t                   low_q;
  slot_t                   high_q;
  logic       [ADDR_W-1:0] low_base_q;
  logic       [ADDR_W-1:0] high_base_q;
  logic                    low_valid_q;
  logic                    high_valid_q;

  always_comb begin
    low_next  = '0;
    high_next = '0;
    any_free  = 1'b0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (!in_use_q[slot]) begin
        low_next = slot_t'(slot);
        any_free = 1'b1;
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!in_use_q[slot]) high_next = slot_t'(slot);
    end
  end

  assign two_free = any_free & (low_next != high_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q      <= 1'b0;
      low_valid_q  <= 1'b1;
      high_valid_q <= SLOTS > 1;
      low_q        <= '0;
      high_q       <= slot_t'(SLOTS - 1);
      low_base_q   <= '0;
      high_base_q  <= slot_base(slot_t'(SLOTS - 1));
    end else begin
      alloc_q      <= alloc;
      low_valid_q  <= any_free;
      high_valid_q <= two_free;
      low_q        <= low_next;
      high_q       <= high_next;
      low_base_q   <= slot_base(low_next);
      high_base_q  <= slot_base(high_next);
    end
  end

  assign cand_valid = alloc_q ? high_valid_q : low_valid_q;
  assign cand_slot  = alloc_q ? high_q : low_q;
  assign cand_base  = alloc_q ? high_base_q : low_base_q;

  // ownership
  always_comb begin
    alloc_mask = '0;
    free_mask  = '0;
    if (alloc) alloc_mask[cand_slot] = 1'b1;
    if (free_line) free_mask[free_line_slot] = 1'b1;
    if (free_long) free_mask[free_long_slot] = 1'b1;
    if (free_short) free_mask[free_short_slot] = 1'b1;
    if (free_vshort) free_mask[free_vshort_slot] = 1'b1;
  end

  assign frame_mask = free_frame ? in_use_q & (free_frame_tag ? tag_q : ~tag_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use_q <= '0;
      tag_q    <= '0;
    end else begin
      in_use_q <= (in_use_q & ~free_mask & ~frame_mask) | alloc_mask;
      if (alloc) tag_q[cand_slot] <= alloc_tag;
    end
  end

  assign all_free = in_use_q == '0;

  logic changed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) changed_q <= 1'b0;
    else changed_q <= alloc | free_line | free_long | free_short | free_vshort | free_frame;
  end

  assign busy = changed_q;

  // line queues, long first
  qptr_t rd_q      [NUM_QUEUES];
  qptr_t wr_q      [NUM_QUEUES];
  qptr_t mark_q    [NUM_QUEUES];
  slot_t entry_q   [NUM_QUEUES] [QDEPTH];
  qptr_t limit     [NUM_QUEUES];
  logic  queue_push[NUM_QUEUES];
  logic  queue_pop [NUM_QUEUES];
  qptr_t wr_next   [NUM_QUEUES];
  logic  pop_of    [NUM_QUEUES];

  assign pop_of[LONG]   = pop;
  assign pop_of[SHORT]  = pop & pop_short;
  assign pop_of[VSHORT] = pop & pop_vshort;

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    assign queue_push[queue] = push & (push_exposure == msa_exposure_e'(queue)) & ~drop_input;
    assign queue_pop[queue] = pop_of[queue];
    assign limit[queue] = limit_at_mark ? mark_q[queue] : wr_q[queue];
    assign wr_next[queue] = drop_input ? mark_q[queue] :
                            queue_push[queue] ? wr_q[queue] + 1'b1 : wr_q[queue];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_q[queue]   <= '0;
        wr_q[queue]   <= '0;
        mark_q[queue] <= '0;
      end else begin
        wr_q[queue] <= wr_next[queue];
        if (mark_frame) mark_q[queue] <= wr_next[queue];
        if (flush_head) rd_q[queue] <= limit[queue];
        else if (queue_pop[queue]) rd_q[queue] <= rd_q[queue] + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (queue_push[queue]) entry_q[queue][wr_q[queue]] <= push_slot;
    end
  end

  assign long_avail   = rd_q[LONG] != limit[LONG];
  assign short_avail  = rd_q[SHORT] != limit[SHORT];
  assign vshort_avail = rd_q[VSHORT] != limit[VSHORT];
  assign long_front   = entry_q[LONG][rd_q[LONG]];
  assign short_front  = entry_q[SHORT][rd_q[SHORT]];
  assign vshort_front = entry_q[VSHORT][rd_q[VSHORT]];

  // assertions
  function automatic int unsigned occupancy(qptr_t wr, qptr_t rd);
    qptr_t count;
    count = wr - rd;
    return int'(count);
  endfunction

  a_candidates_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      !changed_q |-> low_valid_q == any_free && (!any_free || low_q == low_next));

  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n) (free_mask & ~in_use_q) == '0);

  a_long_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !flush_head |-> long_avail);

  a_short_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop && pop_short && !flush_head |-> short_avail);

  a_vshort_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && pop_vshort && !flush_head |-> vshort_avail);

  a_popped_slot_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !flush_head |-> in_use_q[long_front]);

  a_queues_within_slots :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy(
      wr_q[LONG], rd_q[LONG]
  ) + occupancy(
      wr_q[SHORT], rd_q[SHORT]
  ) + occupancy(
      wr_q[VSHORT], rd_q[VSHORT]
  ) <= SLOTS);

  a_pushed_slot_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> in_use_q[push_slot]);

  a_push_exposure_legal :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_exposure != MSA_EXP_ILLEGAL);

  a_free_slots_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!free_line || 32'(free_line_slot) < SLOTS) && (!free_long || 32'(free_long_slot) < SLOTS) &&
      (!free_short || 32'(free_short_slot) < SLOTS) &&
      (!free_vshort || 32'(free_vshort_slot) < SLOTS) && (!push || 32'(push_slot) < SLOTS));

  a_candidate_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid |-> 32'(cand_slot) < SLOTS);


  // a slot may be given out again in the clock it is freed, and is then owned by the new line
`ifndef SYNTHESIS
  // live queue entries
  function automatic logic live_entry(qptr_t index, qptr_t rd, qptr_t wr);
    qptr_t offset;
    qptr_t count;
    offset = index - rd;
    count  = wr - rd;
    return offset < count;
  endfunction

  slot_mask_t live_mask;
  logic       live_twice;

  always_comb begin
    live_mask  = '0;
    live_twice = 1'b0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      for (int index = 0; index < QDEPTH; index++) begin
        if (live_entry(qptr_t'(index), rd_q[queue], wr_q[queue])) begin
          if (live_mask[entry_q[queue][index]]) live_twice = 1'b1;
          live_mask[entry_q[queue][index]] = 1'b1;
        end
      end
    end
  end

  a_alloc_unowned :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> cand_valid && (!in_use_q[cand_slot] || free_mask[cand_slot] || frame_mask[cand_slot]));

  a_queued_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) (live_mask & ~in_use_q) == '0);

  a_queued_once :
  assert property (@(posedge clk) disable iff (!rst_n) !live_twice);

  a_push_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n) push && !drop_input |-> !live_mask[push_slot]);

  // The hold checks start from registered antecedents, which the reset clears, because a reset
  // can fall between two edges of the gated clock, and a simulator that samples disable iff only
  // at the clock would keep an attempt from before the reset.
  logic              long_hold_q;
  logic              short_hold_q;
  logic              vshort_hold_q;
  logic [SLOT_W-1:0] long_front_q;
  logic [SLOT_W-1:0] short_front_q;
  logic [SLOT_W-1:0] vshort_front_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      long_hold_q    <= 1'b0;
      short_hold_q   <= 1'b0;
      vshort_hold_q  <= 1'b0;
      long_front_q   <= '0;
      short_front_q  <= '0;
      vshort_front_q <= '0;
    end else begin
      long_hold_q    <= long_avail && !pop && !flush_head && !drop_input;
      short_hold_q   <= short_avail && !(pop && pop_short) && !flush_head && !drop_input;
      vshort_hold_q  <= vshort_avail && !(pop && pop_vshort) && !flush_head && !drop_input;
      long_front_q   <= long_front;
      short_front_q  <= short_front;
      vshort_front_q <= vshort_front;
    end
  end

  a_long_front_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      long_hold_q |-> long_avail && long_front == long_front_q);

  a_short_front_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      short_hold_q |-> short_avail && short_front == short_front_q);

  a_vshort_front_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      vshort_hold_q |-> vshort_avail && vshort_front == vshort_front_q);
`endif

endmodule
