module slots_props
  import msa_pkg::*;
#(
    parameter  int unsigned SLOTS  = 3,
    parameter  int unsigned WORDS  = 2,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned ADDR_W = $clog2(SLOTS * WORDS)
) (
    input logic              clk,
    input logic              alloc,
    input logic              alloc_tag,
    input logic              free_line,
    input logic              free_long,
    input logic [SLOT_W-1:0] free_long_slot,
    input logic              free_short,
    input logic [SLOT_W-1:0] free_short_slot,
    input logic              free_vshort,
    input logic [SLOT_W-1:0] free_vshort_slot,
    input logic              free_frame,
    input logic              free_frame_tag,
    input logic              push,
    input msa_exposure_e     push_exposure,
    input logic              mark_frame,
    input logic              mark_limit,
    input logic              new_tag,
    input logic              drop_input,
    input logic              flush_head,
    input logic              take_frame,
    input logic              pop,
    input logic              pop_short,
    input logic              pop_vshort
);

  localparam int unsigned CNT_W = $clog2(SLOTS + 1);
  localparam int unsigned NUM_QUEUES = 3;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [SLOTS-1:0] mask_t;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic                cand_valid;
  slot_t               cand_slot;
  logic   [ADDR_W-1:0] cand_base;
  logic                long_avail;
  logic                short_avail;
  logic                vshort_avail;
  slot_t               long_front;
  slot_t               short_front;
  slot_t               vshort_front;
  logic                all_free;
  logic                busy;

  // writer and frame marks, as the buffer control drives them
  logic                wr_active_q;
  slot_t               wr_slot_q;
  logic                wr_tag_q;
  logic                limit_q;

  msa_stagger_slots #(
      .SLOTS(SLOTS),
      .WORDS(WORDS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc          (alloc),
      .alloc_tag      (alloc_tag),
      .cand_valid     (cand_valid),
      .cand_slot      (cand_slot),
      .cand_base      (cand_base),
      .free_line      (free_line),
      .free_line_slot (wr_slot_q),
      .free_long      (free_long),
      .free_long_slot (free_long_slot),
      .free_short     (free_short),
      .free_short_slot(free_short_slot),
      .free_vshort    (free_vshort),
      .free_vshort_slot(free_vshort_slot),
      .free_frame     (free_frame),
      .free_frame_tag (free_frame_tag),
      .push           (push),
      .push_exposure  (push_exposure),
      .push_slot      (wr_slot_q),
      .mark_frame     (mark_frame),
      .drop_input     (drop_input),
      .flush_head     (flush_head),
      .limit_at_mark  (limit_q),
      .pop            (pop),
      .pop_short      (pop_short),
      .pop_vshort     (pop_vshort),
      .long_avail     (long_avail),
      .short_avail    (short_avail),
      .vshort_avail   (vshort_avail),
      .long_front     (long_front),
      .short_front    (short_front),
      .vshort_front   (vshort_front),
      .all_free       (all_free),
      .busy           (busy)
  );

  // reference ownership and queues
  mask_t own_q;
  mask_t tag_q;
  mask_t held_q;
  mask_t popped;
  mask_t writer;
  mask_t dropped;
  mask_t kill_expected;
  logic  in_tag_q;
  mask_t alloc_mask;
  mask_t free_mask;
  mask_t frame_mask;
  mask_t queued;
  mask_t own_next;

  slot_t ref_entry_q  [NUM_QUEUES] [SLOTS];
  cnt_t  ref_count_q  [NUM_QUEUES];
  cnt_t  ref_mark_q   [NUM_QUEUES];
  cnt_t  ref_visible  [NUM_QUEUES];
  logic  ref_push     [NUM_QUEUES];
  logic  ref_pop      [NUM_QUEUES];
  slot_t ref_front    [NUM_QUEUES];
  cnt_t  ref_removed  [NUM_QUEUES];
  cnt_t  ref_kept     [NUM_QUEUES];
  cnt_t  ref_count_next[NUM_QUEUES];

  always_comb begin
    alloc_mask = '0;
    free_mask  = '0;
    if (alloc) alloc_mask[cand_slot] = 1'b1;
    if (free_line) free_mask[wr_slot_q] = 1'b1;
    if (free_long) free_mask[free_long_slot] = 1'b1;
    if (free_short) free_mask[free_short_slot] = 1'b1;
    if (free_vshort) free_mask[free_vshort_slot] = 1'b1;
    frame_mask = free_frame ? own_q & (free_frame_tag ? tag_q : ~tag_q) : '0;
    popped     = '0;
    if (pop) popped[long_front] = 1'b1;
    if (pop && pop_short) popped[short_front] = 1'b1;
    if (pop && pop_vshort) popped[vshort_front] = 1'b1;
    writer = '0;
    if (wr_active_q) writer[wr_slot_q] = 1'b1;
    dropped = '0;
    for (int index = 0; index < SLOTS; index++) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        if (cnt_t'(index) >= ref_mark_q[queue] && cnt_t'(index) < ref_count_q[queue])
          dropped[ref_entry_q[queue][index]] = 1'b1;
      end
    end
    own_next   = (own_q & ~free_mask & ~frame_mask) | alloc_mask;
    queued     = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      for (int index = 0; index < SLOTS; index++) begin
        if (cnt_t'(index) < ref_count_q[queue]) queued[ref_entry_q[queue][index]] = 1'b1;
      end
    end
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_ref
    assign ref_visible[queue] = limit_q ? ref_mark_q[queue] : ref_count_q[queue];
    assign ref_push[queue] = push & (push_exposure == msa_exposure_e'(queue)) & ~drop_input;
    assign ref_pop[queue] = pop & ((queue == 0) | (queue == 1 && pop_short) |
        (queue == 2 && pop_vshort));
    assign ref_front[queue] = ref_entry_q[queue][0];
    assign ref_removed[queue] = flush_head ? ref_visible[queue] : cnt_t'(ref_pop[queue]);
    assign ref_kept[queue] = ref_count_q[queue] - ref_removed[queue];
    assign ref_count_next[queue] = drop_input ? ref_mark_q[queue] - ref_removed[queue] :
        ref_kept[queue] + cnt_t'(ref_push[queue]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ref_count_q[queue] <= '0;
        ref_mark_q[queue]  <= '0;
      end else begin
        for (int index = 0; index < SLOTS; index++) begin
          if (cnt_t'(index) + ref_removed[queue] < cnt_t'(SLOTS))
            ref_entry_q[queue][index] <= ref_entry_q[queue][cnt_t'(index)+ref_removed[queue]];
        end
        if (ref_push[queue]) ref_entry_q[queue][ref_kept[queue]] <= wr_slot_q;
        ref_count_q[queue] <= ref_count_next[queue];
        if (mark_frame) ref_mark_q[queue] <= ref_count_next[queue];
        else if (limit_q) ref_mark_q[queue] <= ref_mark_q[queue] - ref_removed[queue];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_q       <= '0;
      tag_q       <= '0;
      held_q      <= '0;
      in_tag_q    <= 1'b0;
      wr_active_q <= 1'b0;
      wr_slot_q   <= '0;
      wr_tag_q    <= 1'b0;
      limit_q     <= 1'b0;
    end else begin
      own_q <= own_next;
      if (alloc) tag_q[cand_slot] <= alloc_tag;
      held_q <= (held_q | popped) & ~free_mask & ~frame_mask;
      if (mark_frame) in_tag_q <= new_tag;
      if (alloc) begin
        wr_active_q <= 1'b1;
        wr_slot_q   <= cand_slot;
        wr_tag_q    <= alloc_tag;
      end else if (push || free_line || (free_frame && free_frame_tag == wr_tag_q)) begin
        wr_active_q <= 1'b0;
      end
      if (mark_frame) limit_q <= mark_limit;
      else if (take_frame) limit_q <= 1'b0;
    end
  end

  // buffer control behaviour
  logic writing_own;

  assign writing_own = wr_active_q & own_q[wr_slot_q];

  assign kill_expected = (drop_input ? dropped : '0) |
      (flush_head ? queued | held_q | popped : '0) |
      (wr_active_q && !free_line && wr_tag_q == free_frame_tag ? writer : '0);

  always_comb begin
    if (rst_n) begin
      assume (!(mark_frame && take_frame));
      assume (alloc_tag == (mark_frame ? new_tag : in_tag_q));
      assume (free_frame_tag == in_tag_q);
      if (alloc) assume (cand_valid);
      if (alloc && wr_active_q) assume (free_line && mark_frame);
      if (free_line) assume (wr_active_q && !push);
      if (push) assume (wr_active_q && !alloc && !free_frame && push_exposure != MSA_EXP_ILLEGAL);
      if (drop_input || flush_head) assume (free_frame);
      if (drop_input) assume (limit_q && !flush_head);
      if (flush_head) assume (!limit_q);
      if (pop && !flush_head)
        assume (long_avail && (!pop_short || short_avail) && (!pop_vshort || vshort_avail));
      if (free_long) assume (held_q[free_long_slot] && !flush_head);
      if (free_short)
        assume (held_q[free_short_slot] && !(free_long && free_long_slot == free_short_slot) &&
            !flush_head);
      if (free_vshort)
        assume (held_q[free_vshort_slot] && !(free_long && free_long_slot == free_vshort_slot) &&
            !(free_short && free_short_slot == free_vshort_slot) && !flush_head);
      // a bad frame frees exactly the lines it leaves behind
      if (free_frame) assume (frame_mask == kill_expected);
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      a_alloc_unowned : assert (!alloc || !own_q[cand_slot] || free_mask[cand_slot]);
      a_free_owned : assert ((free_mask & ~own_q) == '0);
      a_all_free : assert (all_free == (own_q == '0));
      a_slots_in_range :
      assert ((!alloc || 32'(cand_slot) < SLOTS) && (!long_avail || 32'(long_front) < SLOTS) &&
          (!short_avail || 32'(short_front) < SLOTS) && (!vshort_avail || 32'(vshort_front) < SLOTS));
      a_long_avail : assert (long_avail == (ref_visible[0] != '0));
      a_short_avail : assert (short_avail == (ref_visible[1] != '0));
      a_long_order : assert (!long_avail || long_front == ref_front[0]);
      a_short_order : assert (!short_avail || short_front == ref_front[1]);
      a_vshort_avail : assert (vshort_avail == (ref_visible[2] != '0));
      a_vshort_order : assert (!vshort_avail || vshort_front == ref_front[2]);
      a_queued_owned : assert ((queued & ~own_q) == '0);
      a_held_owned : assert ((held_q & ~own_q) == '0);
      a_once : assert ((queued & held_q) == '0);
      a_writer_owned : assert (!wr_active_q || own_q[wr_slot_q]);
      a_writer_alone : assert (!wr_active_q || !queued[wr_slot_q] && !held_q[wr_slot_q]);
      a_nothing_lost : assert ((own_q & ~queued & ~held_q & ~(wr_active_q ? mask_t'(1) << wr_slot_q : '0)) == '0);
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      c_full : cover (own_q == '1 && long_avail && short_avail);
      c_three : cover (long_avail && short_avail && vshort_avail && pop && pop_short && pop_vshort);
      c_cut_realloc : cover (alloc && own_q[cand_slot] && free_mask[cand_slot]);
      c_drop_behind : cover (drop_input && long_avail && ref_count_q[0] > ref_mark_q[0]);
      c_flush_pop : cover (flush_head && pop && ref_count_q[0] > cnt_t'(1));
      c_wrap : cover (pop && pop_short && u_dut.rd_q[1] == '1);
    end
  end

endmodule
