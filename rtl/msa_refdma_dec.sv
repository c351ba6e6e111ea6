module msa_refdma_dec
  import msa_pkg::*;
(
    input  logic                               clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                               start,
    input  logic         [MSA_REF_BEATS_W-1:0] blocks,
    input  logic                               stop,
    input  logic                               entry_valid,
    input  msa_ref_len_t                       entry,
    output logic                               entry_ready,
    input  logic                               beat_valid,
    input  logic         [ MSA_AXI_DATA_W-1:0] beat_data,
    output logic                               beat_ready,
    output logic                               code_valid,
    output logic         [ MSA_REF_CODE_W-1:0] code,
    input  logic                               code_ready,
    output logic                               fmt_error,
    output logic                               busy
);

  localparam int unsigned BEAT_W = MSA_AXI_DATA_W;
  localparam int unsigned CODE_W = MSA_REF_CODE_W;
  localparam int unsigned FIELD_W = MSA_REF_WIDTH_FIELD_W;
  localparam int unsigned OFFSET_W = $clog2(BEAT_W);
  localparam int unsigned BEATS_W = MSA_REF_BEATS_W;
  localparam int unsigned POS_W = BEATS_W + OFFSET_W;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned INDEX_W = 4;
  localparam int unsigned LEN_W = $clog2(MSA_REF_MAX_WIDTH + 1);
  localparam int unsigned SIZE_W = 8;
  localparam int unsigned END_W = OFFSET_W + 1;
  localparam int unsigned HEAD_W = BEAT_W + FIELD_W - 1;
  localparam int unsigned BLOCK_LAST = MSA_REF_BLOCK - 1;
  localparam int unsigned PLAIN_SIZE = MSA_REF_BLOCK * CODE_W;
  localparam int unsigned FIRST_SIZE = FIELD_W + 2 * CODE_W;

  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [END_W-1:0] end_t;
  typedef logic [LEN_W-1:0] len_t;

  typedef enum logic [1:0] {
    PARSE_ENTRY,
    PARSE_HEAD,
    PARSE_SIZE,
    PARSE_END
  } parse_e;

  // the two plain codes that open a coded row
  function automatic logic first_pair(logic coded, logic first, logic [2:0] index);
    return coded & first & (index < 3'd2);
  endfunction

  // frame state
  logic drop_q;
  logic error_now;
  logic drop_now;
  logic clear;
  logic fmt_error_q;

  assign drop_now = error_now | stop;
  assign clear    = start | drop_now | drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q      <= 1'b0;
      fmt_error_q <= 1'b0;
    end else if (start) begin
      drop_q      <= 1'b0;
      fmt_error_q <= 1'b0;
    end else begin
      if (drop_now) drop_q <= 1'b1;
      fmt_error_q <= error_now & ~drop_q;
    end
  end

  assign fmt_error = fmt_error_q;

  // beat queue
  // Beats stay in their slots and the head moves over them. The head slot is the low bits of the
  // count of beats passed, which a field moves on by up to two.
  beat_t                queue_q     [DEPTH];
  logic   [COUNT_W-1:0] count_q;
  logic   [        1:0] pops;
  logic                 push;
  slot_t                head_slot;
  slot_t                push_slot;
  index_t               head_beat_q;

  assign beat_ready = ~start & (drop_q | (count_q < COUNT_W'(DEPTH)));
  assign push       = beat_valid & beat_ready & ~drop_q;
  assign head_slot  = slot_t'(head_beat_q);
  assign push_slot  = head_slot + slot_t'(count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q     <= '0;
      head_beat_q <= '0;
    end else if (clear) begin
      count_q     <= '0;
      head_beat_q <= '0;
    end else begin
      count_q     <= count_q + COUNT_W'(push) - COUNT_W'(pops);
      head_beat_q <= head_beat_q + index_t'(pops);
    end
  end

  always_ff @(posedge clk) begin
    if (push) queue_q[push_slot] <= beat_data;
  end

  // block parser
  // The parser works ahead of the extractor: it reads the width field of each coded block, checks
  // the block against the row's length and leaves its descriptor for the extractor. The distance
  // of its beat from the queue head is kept in a register for the wait, and the beat itself is
  // read from the slot of its number, with one mux and one shifter.
  parse_e               parse_q;
  logic   [BEATS_W-1:0] row_len_q;
  logic   [BEATS_W-1:0] row_raw_q;
  logic   [BEATS_W-1:0] row_last_beat;
  index_t               row_beats;
  pos_t                 row_limit;
  pos_t                 row_floor;
  pos_t                 row_head_max;
  index_t               row_base_q;
  logic   [BEATS_W-1:0] block_q;
  pos_t                 pos_q;
  index_t               dist_q;
  logic   [FIELD_W-1:0] width_q;
  logic   [ SIZE_W-1:0] size_q;
  logic                 block_coded;
  logic                 block_first;
  logic                 block_last;
  logic                 entry_bad;
  logic                 row_start;
  logic                 head_cross;
  logic                 head_data;
  logic                 head_take;
  slot_t                head_beat_slot;
  logic   [ HEAD_W-1:0] head_window;
  logic   [FIELD_W-1:0] head_width;
  logic   [ SIZE_W-1:0] coded_size;
  pos_t                 block_end;
  logic                 end_over;
  logic                 end_short;
  logic                 desc_write;

  // descriptor of the next block
  logic                 desc_valid_q;
  logic                 desc_coded_q;
  logic                 desc_first_q;
  logic   [FIELD_W-1:0] desc_width_q;
  logic                 block_start;
  logic   [FIELD_W-1:0] block_width;

  assign block_coded    = block_q < row_raw_q;
  assign block_first    = block_q == '0;
  assign block_last     = block_q == blocks - 1'b1;
  assign entry_bad      = entry.beats == '0 || entry.beats > blocks || entry.raw_start > blocks;
  assign entry_ready    = ~start & (drop_q | (parse_q == PARSE_ENTRY));
  assign row_start      = entry_valid & entry_ready & ~drop_q;

  // row limits in bits, from the length
  assign row_last_beat  = row_len_q - 1'b1;
  assign row_beats      = index_t'(row_len_q);
  assign row_limit      = {row_len_q, OFFSET_W'(0)};
  assign row_floor      = {row_last_beat, OFFSET_W'(0)};
  assign row_head_max   = {row_last_beat, OFFSET_W'(BEAT_W - FIELD_W)};

  assign head_cross     = pos_q[OFFSET_W-1:0] > OFFSET_W'(BEAT_W - FIELD_W);
  assign head_data      = 5'(count_q) > 5'(dist_q) + 5'(head_cross);
  assign head_take      = parse_q == PARSE_HEAD & block_coded & head_data;
  assign head_beat_slot = slot_t'(row_base_q) + slot_t'(pos_q[POS_W-1:OFFSET_W]);
  assign head_window    = {queue_q[head_beat_slot+1'b1][FIELD_W-2:0], queue_q[head_beat_slot]};
  assign head_width     = FIELD_W'(head_window >> pos_q[OFFSET_W-1:0]);

  always_comb begin
    if (block_first) coded_size = SIZE_W'(FIRST_SIZE) + SIZE_W'(6 * width_q);
    else coded_size = SIZE_W'(FIELD_W) + {width_q, 3'b000};
  end

  assign block_end = pos_q + pos_t'(size_q);
  assign end_over = block_end > row_limit;
  assign end_short = block_last & (block_end <= row_floor);
  assign desc_write = parse_q == PARSE_END & (~desc_valid_q | block_start) & ~end_over &
      ~end_short & ~drop_q & ~start;

  always_comb begin
    error_now = 1'b0;
    if (!drop_q && !start) begin
      case (parse_q)
        PARSE_ENTRY: error_now = entry_valid & entry_bad;
        PARSE_HEAD:  error_now = block_coded & (pos_q > row_head_max);
        PARSE_SIZE:  error_now = block_coded & (width_q > FIELD_W'(MSA_REF_MAX_WIDTH));
        PARSE_END:   error_now = end_over | end_short;
        default:     error_now = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_q <= PARSE_ENTRY;
    end else if (clear) begin
      parse_q <= PARSE_ENTRY;
    end else begin
      case (parse_q)
        PARSE_ENTRY: if (row_start) parse_q <= PARSE_HEAD;
        PARSE_HEAD:  if (!block_coded || head_data) parse_q <= PARSE_SIZE;
        PARSE_SIZE:  parse_q <= PARSE_END;
        PARSE_END:   if (desc_write) parse_q <= block_last ? PARSE_ENTRY : PARSE_HEAD;
        default:     parse_q <= PARSE_ENTRY;
      endcase
    end
  end

  // row and block position
  index_t row_base_next;
  pos_t   pos_next;

  always_comb begin
    row_base_next = row_base_q;
    pos_next      = pos_q;
    if (row_start) begin
      row_base_next = row_base_q + row_beats;
      pos_next      = '0;
    end else if (desc_write) begin
      pos_next = block_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_len_q  <= '0;
      row_raw_q  <= '0;
      row_base_q <= '0;
      block_q    <= '0;
      pos_q      <= '0;
      dist_q     <= '0;
    end else if (start) begin
      row_len_q  <= '0;
      row_raw_q  <= '0;
      row_base_q <= '0;
      block_q    <= '0;
      pos_q      <= '0;
      dist_q     <= '0;
    end else begin
      if (row_start) begin
        row_len_q <= entry.beats;
        row_raw_q <= entry.raw_start;
        block_q   <= '0;
      end else if (desc_write) begin
        block_q <= block_q + 1'b1;
      end
      row_base_q <= row_base_next;
      pos_q <= pos_next;
      dist_q <= row_base_next + index_t'(pos_next[POS_W-1:OFFSET_W]) - head_beat_q - index_t'(pops);
    end
  end

  always_ff @(posedge clk) begin
    if (head_take) width_q <= head_width;
    if (parse_q == PARSE_SIZE) size_q <= block_coded ? coded_size : SIZE_W'(PLAIN_SIZE);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_q <= 1'b0;
    end else if (clear) begin
      desc_valid_q <= 1'b0;
    end else if (desc_write) begin
      desc_valid_q <= 1'b1;
    end else if (block_start) begin
      desc_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_write) begin
      desc_coded_q <= block_coded;
      desc_first_q <= block_first;
      desc_width_q <= block_coded ? width_q : FIELD_W'(MSA_REF_MAX_WIDTH);
    end
  end

  assign block_width = desc_width_q;

  // field extractor
  // A field is held as its offset in the beat at the queue head and its end. A field without bits
  // that starts right at a beat end stays on that beat (offset 128), so that the extractor never
  // waits for a beat that it does not read, which at the end of a frame would never come.
  logic               field_valid_q;
  logic [ OFFSET_W:0] field_offset_q;
  end_t               field_end_q;
  logic [ CODE_W-1:0] field_mask_q;
  logic               field_raw_q;
  logic [        2:0] field_index_q;
  logic               field_cross_q;
  logic               field_coded_q;
  logic               field_first_q;
  logic [FIELD_W-1:0] field_width_q;
  logic               row_seen_q;

  // extracted field
  logic               bits_valid_q;
  logic [ CODE_W-1:0] bits_q;
  logic               bits_raw_q;

  // decoded code and the one before it
  logic               code_valid_q;
  logic [ CODE_W-1:0] code_q;
  logic [ CODE_W-1:0] code_prev_q;

  logic               bits_move;
  logic               bits_free;
  logic               fire;
  logic               load;
  logic [        2:0] next_index;
  len_t               next_len;
  logic               next_raw;
  end_t               next_start;
  logic               next_row;
  logic [ OFFSET_W:0] next_offset;
  end_t               next_end;

  assign bits_move = bits_valid_q & (~code_valid_q | code_ready);
  assign bits_free = ~bits_valid_q | bits_move;
  assign fire = field_valid_q & (count_q > COUNT_W'(field_cross_q)) & bits_free & ~drop_q & ~start;
  assign block_start = ((fire && field_index_q == 3'(BLOCK_LAST)) || !field_valid_q) &&
      desc_valid_q && !drop_q && !start;
  assign load = (fire & (field_index_q != 3'(BLOCK_LAST))) | block_start;

  always_comb begin
    next_row   = 1'b0;
    next_index = field_index_q + 1'b1;
    next_start = field_end_q;
    next_raw   = ~field_coded_q | first_pair(field_coded_q, field_first_q, next_index);
    if (first_pair(field_coded_q, field_first_q, next_index) || !field_coded_q) begin
      next_len = len_t'(CODE_W);
    end else begin
      next_len = len_t'(field_width_q);
    end
    if (block_start) begin
      next_index = '0;
      next_len   = (desc_coded_q && !desc_first_q) ? len_t'(block_width) : len_t'(CODE_W);
      next_raw   = ~desc_coded_q | desc_first_q;
      next_row   = desc_first_q;
      next_start = field_end_q + (desc_coded_q ? end_t'(FIELD_W) : '0);
    end
  end

  // beats passed by the next field, where a row start passes the rest of the row before
  always_comb begin
    pops        = 2'd0;
    next_offset = {1'b0, next_start[OFFSET_W-1:0]};
    if (load && next_row) begin
      if (row_seen_q) pops = (field_end_q > end_t'(BEAT_W)) ? 2'd2 : 2'd1;
      next_offset = desc_coded_q ? (OFFSET_W + 1)'(FIELD_W) : '0;
    end else if (load) begin
      if (next_start > end_t'(BEAT_W) || (next_start == end_t'(BEAT_W) && next_len != '0)) begin
        pops = 2'd1;
      end else begin
        next_offset = next_start[OFFSET_W:0];
      end
    end
  end

  assign next_end = end_t'(next_offset) + end_t'(next_len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_valid_q <= 1'b0;
      field_end_q   <= '0;
      row_seen_q    <= 1'b0;
    end else if (clear) begin
      field_valid_q <= 1'b0;
      field_end_q   <= '0;
      row_seen_q    <= 1'b0;
    end else begin
      if (load) begin
        field_valid_q <= 1'b1;
        field_end_q   <= next_end;
      end else if (fire) begin
        field_valid_q <= 1'b0;
      end
      if (block_start && desc_first_q) row_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      field_offset_q <= next_offset;
      field_mask_q   <= CODE_W'((17'd1 << next_len) - 1'b1);
      field_raw_q    <= next_raw;
      field_index_q  <= next_index;
      field_cross_q  <= next_end > end_t'(BEAT_W);
    end
    if (block_start) begin
      field_coded_q <= desc_coded_q;
      field_first_q <= desc_first_q;
      field_width_q <= block_width;
    end
  end

  // extraction: one shifter over the two beats at the head
  logic [2*BEAT_W-1:0] window;
  logic [  CODE_W-1:0] field_bits;

  assign window     = {queue_q[head_slot+1'b1], queue_q[head_slot]};
  assign field_bits = CODE_W'(window >> field_offset_q[OFFSET_W-1:0]) & field_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bits_valid_q <= 1'b0;
    else if (clear) bits_valid_q <= 1'b0;
    else if (fire) bits_valid_q <= 1'b1;
    else if (bits_move) bits_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      bits_q     <= field_bits;
      bits_raw_q <= field_raw_q;
    end
  end

  // unmapping and prediction from two columns left
  logic [CODE_W-1:0] residual;
  logic [CODE_W-1:0] decoded;

  assign residual = {CODE_W{bits_q[0]}} ^ (bits_q >> 1);
  assign decoded  = bits_raw_q ? bits_q : code_prev_q + residual;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) code_valid_q <= 1'b0;
    else if (clear) code_valid_q <= 1'b0;
    else if (bits_move) code_valid_q <= 1'b1;
    else if (code_ready) code_valid_q <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (bits_move) begin
      code_q      <= decoded;
      code_prev_q <= code_q;
    end
  end

  assign code_valid = code_valid_q;
  assign code = code_q;

  // clocks with work other than a new beat or entry
  // A stop is taken whenever the decoder holds a row or is offered a beat or an entry, as it was
  // before the wait for beats left the clock, so that the frame drops in the same clock.
  logic held;
  logic parse_move;

  assign held = code_valid_q | bits_valid_q | field_valid_q | desc_valid_q | fmt_error_q |
      (parse_q != PARSE_ENTRY);
  assign parse_move = (parse_q == PARSE_HEAD & (~block_coded | head_data)) |
      (parse_q == PARSE_SIZE) | desc_write;
  assign busy = fmt_error_q | error_now | (stop & ~drop_q & (held | entry_valid | beat_valid)) |
      parse_move | fire | block_start | bits_move | (code_valid_q & code_ready);

  // assertions
`ifndef SYNTHESIS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {start, stop, entry_valid, beat_valid, code_ready}
  ))
  else $error("%m: unknown control input");

  a_known_entry :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid |-> !$isunknown(entry))
  else $error("%m: unknown table entry");

  a_pops_held :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pops) <= 32'(count_q))
  else $error("%m: extractor passes %0d beats with %0d held", pops, count_q);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= DEPTH)
  else $error("%m: beat queue count %0d beyond its depth", count_q);

  a_head_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
      parse_q == PARSE_HEAD |->
      dist_q == row_base_q + index_t'(pos_q[POS_W-1:OFFSET_W]) - head_beat_q)
  else $error("%m: width field kept %0d beats from the head, not at its place in the row", dist_q);

  a_field_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      field_valid_q |-> 32'(field_offset_q) <= BEAT_W && 32'(field_end_q) <= BEAT_W + CODE_W)
  else $error("%m: field at %0d to %0d outside its two beats", field_offset_q, field_end_q);

  a_field_known :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> !$isunknown(field_bits))
  else $error("%m: field extracted from a beat not yet held");

  // blocks reach the extractor once each, in order, and a row only after every block of the one
  // before
  logic [BEATS_W-1:0] desc_block_q;
  logic [BEATS_W-1:0] next_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_block_q <= '0;
      next_block_q <= '0;
    end else begin
      if (desc_write) desc_block_q <= block_q;
      if (clear) next_block_q <= '0;
      else if (block_start) next_block_q <= desc_block_q + 1'b1;
    end
  end

  a_block_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_start |-> (desc_first_q ? next_block_q == '0 || next_block_q == blocks :
      desc_block_q == next_block_q))
  else $error("%m: block %0d started where block %0d was due", desc_block_q, next_block_q);

  a_width_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid_q |-> 32'(desc_width_q) <= MSA_REF_MAX_WIDTH)
  else $error("%m: descriptor width %0d above the limit", desc_width_q);

  // The hold check starts from a registered antecedent, which the reset clears, because the gated
  // clock can stop across a reset, and a simulator that samples disable iff only at the clock
  // would keep an attempt from before the reset.
  logic                      code_held_q;
  logic [MSA_REF_CODE_W-1:0] code_held_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_held_q       <= 1'b0;
      code_held_value_q <= '0;
    end else begin
      code_held_q       <= code_valid && !code_ready && !start && !drop_now;
      code_held_value_q <= code;
    end
  end

  a_code_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_held_q |-> code_valid && code == code_held_value_q)
  else $error("%m: code changed before it was taken");

  a_quiet_when_dropping :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_q && !start |-> !code_valid && beat_ready && entry_ready && busy == fmt_error_q)
  else $error("%m: decoder active after it stopped");

  logic error_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) error_seen_q <= 1'b0;
    else if (start) error_seen_q <= 1'b0;
    else if (fmt_error_q) error_seen_q <= 1'b1;
  end

  a_one_error :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_error && !start |-> !error_seen_q)
  else $error("%m: second format error in a frame");

  // A clock without busy, start, stop, beat or entry must change no register, because the clock
  // gate outside closes on it. Checked on a free clock, and from a registered antecedent.
  typedef struct packed {
    logic                         drop;
    logic                         fmt_error;
    logic [COUNT_W-1:0]           count;
    index_t                       head_beat;
    logic [DEPTH-1:0][BEAT_W-1:0] beats;
    parse_e                       parse;
    logic [BEATS_W-1:0]           row_len;
    logic [BEATS_W-1:0]           row_raw;
    index_t                       row_base;
    logic [BEATS_W-1:0]           block;
    pos_t                         pos;
    index_t                       distance;
    logic [FIELD_W-1:0]           width;
    logic [SIZE_W-1:0]            size;
    logic                         desc_valid;
    logic [FIELD_W+1:0]           desc;
    logic                         field_valid;
    logic [OFFSET_W:0]            field_offset;
    end_t                         field_end;
    logic [CODE_W+4:0]            field;
    logic [FIELD_W+1:0]           field_block;
    logic                         row_seen;
    logic                         bits_valid;
    logic [CODE_W:0]              bits;
    logic                         code_valid;
    logic [2*CODE_W-1:0]          codes;
  } still_t;

  still_t still_now;
  still_t still_q;
  logic   idle_q;

  assign still_now = '{
          drop: drop_q,
          fmt_error: fmt_error_q,
          count: count_q,
          head_beat: head_beat_q,
          beats: {queue_q[3], queue_q[2], queue_q[1], queue_q[0]},
          parse: parse_q,
          row_len: row_len_q,
          row_raw: row_raw_q,
          row_base: row_base_q,
          block: block_q,
          pos: pos_q,
          distance: dist_q,
          width: width_q,
          size: size_q,
          desc_valid: desc_valid_q,
          desc: {desc_coded_q, desc_first_q, desc_width_q},
          field_valid: field_valid_q,
          field_offset: field_offset_q,
          field_end: field_end_q,
          field: {field_mask_q, field_raw_q, field_index_q, field_cross_q},
          field_block: {field_coded_q, field_first_q, field_width_q},
          row_seen: row_seen_q,
          bits_valid: bits_valid_q,
          bits: {bits_raw_q, bits_q},
          code_valid: code_valid_q,
          codes: {code_q, code_prev_q}
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= !busy && !start && !stop && !drop_q && !(beat_valid && beat_ready) &&
          !(entry_valid && entry_ready);
    end
  end

  always_ff @(posedge clk) begin
    still_q <= still_now;
  end

  a_still_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle_q |-> still_now === still_q)
  else $error("%m: a register changed in a clock that the clock gate closes");
`endif

endmodule
