module msa_refdma_enc
  import msa_pkg::*;
(
    input  logic                               clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                               start,
    input  logic         [MSA_REF_BEATS_W-1:0] blocks,
    input  logic                               in_valid,
    input  logic         [ MSA_REF_CODE_W-1:0] in_code,
    input  logic                               in_row_end,
    output logic                               beat_valid,
    output logic         [ MSA_AXI_DATA_W-1:0] beat_data,
    output logic                               beat_row_end,
    output logic                               give_back,
    output logic                               entry_valid,
    output msa_ref_len_t                       entry,
    output logic                               active,
    output logic                               busy
);

  localparam int unsigned CODE_W = MSA_REF_CODE_W;
  localparam int unsigned COL_W = $clog2(MSA_REF_BLOCK);
  localparam int unsigned BLOCK_W = MSA_REF_BEATS_W;
  localparam int unsigned WIDTH_W = MSA_REF_WIDTH_FIELD_W;
  localparam int unsigned BEAT_BITS = MSA_AXI_DATA_W;
  localparam int unsigned POS_W = $clog2(BEAT_BITS);
  localparam int unsigned BITS_W = BLOCK_W + POS_W + 1;
  localparam int unsigned SIZE_W = 8;
  localparam int unsigned FIELD_W = WIDTH_W + CODE_W;
  localparam int unsigned FIELD_LEN_W = $clog2(FIELD_W + 1);
  localparam int unsigned SPAN_W = BEAT_BITS + FIELD_W - 1;
  localparam int unsigned RING = 2 * MSA_REF_BLOCK;
  localparam int unsigned RING_W = $clog2(RING);
  // block 0 carries its first two codes plain after the width
  localparam int unsigned FIRST_HEAD_BITS = WIDTH_W + 2 * CODE_W;
  // 127 is folded into the slack so that one shift rounds the beats up
  localparam int unsigned ROUND_UP = BEAT_BITS - 1;

  typedef logic [CODE_W-1:0] code_t;
  typedef logic [COL_W-1:0] col_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [WIDTH_W-1:0] width_t;
  typedef logic [BITS_W-1:0] bits_t;
  typedef logic [SIZE_W-1:0] size_t;
  typedef logic [FIELD_LEN_W-1:0] field_len_t;
  typedef logic [RING_W-1:0] ring_ptr_t;

  function automatic code_t residual(code_t code, code_t prediction);
    code_t error;
    error = code - prediction;
    return {error[CODE_W-2:0], 1'b0} ^ {CODE_W{error[CODE_W-1]}};
  endfunction

  function automatic width_t bit_length(code_t value);
    logic [7:1] byte_part;
    logic [3:1] nibble;
    logic [3:0] top;
    top[3]    = |value[15:8];
    byte_part = top[3] ? value[15:9] : value[7:1];
    top[2]    = |byte_part[7:4];
    nibble    = top[2] ? byte_part[7:5] : byte_part[3:1];
    top[1]    = |nibble[3:2];
    top[0]    = top[1] ? nibble[3] : nibble[1];
    return (value == '0) ? '0 : width_t'(top) + 1'b1;
  endfunction

  // column and block of the next code
  col_t   next_col_q;
  block_t next_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_col_q   <= '0;
      next_block_q <= '0;
    end else if (start) begin
      next_col_q   <= '0;
      next_block_q <= '0;
    end else if (in_valid) begin
      next_col_q <= in_row_end ? '0 : next_col_q + 1'b1;
      if (in_row_end) next_block_q <= '0;
      else if (next_col_q == '1) next_block_q <= next_block_q + 1'b1;
    end
  end

  // input register
  logic   take_valid_q;
  code_t  take_code_q;
  col_t   take_col_q;
  block_t take_block_q;
  logic   take_row_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) take_valid_q <= 1'b0;
    else if (start) take_valid_q <= 1'b0;
    else take_valid_q <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      take_code_q    <= in_code;
      take_col_q     <= next_col_q;
      take_block_q   <= next_block_q;
      take_row_end_q <= in_row_end;
    end
  end

  // ring of codes held until their block is sized
  code_t     ring_q       [RING];
  ring_ptr_t ring_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ring_write_q <= '0;
    else if (start) ring_write_q <= '0;
    else if (take_valid_q) ring_write_q <= ring_write_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (take_valid_q) ring_q[ring_write_q] <= take_code_q;
  end

  // residuals for the width
  code_t  left1_q;
  code_t  left2_q;
  logic   predicted;
  logic   resid_valid_q;
  code_t  resid_q;
  col_t   resid_col_q;
  block_t resid_block_q;
  logic   resid_row_end_q;

  assign predicted = (take_block_q != '0) | (take_col_q[COL_W-1:1] != '0);

  always_ff @(posedge clk) begin
    if (take_valid_q) begin
      left1_q <= take_code_q;
      left2_q <= left1_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) resid_valid_q <= 1'b0;
    else if (start) resid_valid_q <= 1'b0;
    else resid_valid_q <= take_valid_q;
  end

  always_ff @(posedge clk) begin
    if (take_valid_q) begin
      resid_q         <= predicted ? residual(take_code_q, left2_q) : '0;
      resid_col_q     <= take_col_q;
      resid_block_q   <= take_block_q;
      resid_row_end_q <= take_row_end_q;
    end
  end

  // block width, from the OR of the block's residuals
  code_t  block_or_q;
  code_t  block_or_next;
  logic   block_end;
  logic   sized_valid_q;
  code_t  sized_or_q;
  block_t sized_block_q;
  logic   sized_last_q;

  assign block_or_next = ((resid_col_q == '0) ? '0 : block_or_q) | resid_q;
  assign block_end     = resid_valid_q & (resid_col_q == '1);

  always_ff @(posedge clk) begin
    if (resid_valid_q) block_or_q <= block_or_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sized_valid_q <= 1'b0;
    else if (start) sized_valid_q <= 1'b0;
    else sized_valid_q <= block_end;
  end

  always_ff @(posedge clk) begin
    if (block_end) begin
      sized_or_q    <= block_or_next;
      sized_block_q <= resid_block_q;
      sized_last_q  <= resid_row_end_q;
    end
  end

  logic   width_valid_q;
  width_t width_q;
  block_t width_block_q;
  logic   width_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) width_valid_q <= 1'b0;
    else if (start) width_valid_q <= 1'b0;
    else width_valid_q <= sized_valid_q;
  end

  always_ff @(posedge clk) begin
    if (sized_valid_q) begin
      width_q       <= bit_length(sized_or_q);
      width_block_q <= sized_block_q;
      width_last_q  <= sized_last_q;
    end
  end

  // coded size
  logic   size_valid_q;
  size_t  size_q;
  bits_t  size_gain_q;
  width_t size_width_q;
  block_t size_block_q;
  logic   size_last_q;
  size_t  size_next;

  assign size_next = (width_block_q == '0) ?
      size_t'(FIRST_HEAD_BITS) + size_t'({width_q, 2'b00}) + size_t'({width_q, 1'b0}) :
      size_t'(WIDTH_W) + {width_q, 3'b000};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) size_valid_q <= 1'b0;
    else if (start) size_valid_q <= 1'b0;
    else size_valid_q <= width_valid_q;
  end

  always_ff @(posedge clk) begin
    if (width_valid_q) begin
      size_q       <= size_next;
      size_gain_q  <= bits_t'(BEAT_BITS) - bits_t'(size_next);
      size_width_q <= width_q;
      size_block_q <= width_block_q;
      size_last_q  <= width_last_q;
    end
  end

  // coded or plain: the row's bits so far, the room left up to the block's own beat, the raw start
  bits_t  row_bits_q;
  bits_t  spare_q;
  logic   plain_q;
  block_t raw_start_q;
  bits_t  slack_q;
  bits_t  slack_row_q;
  logic   slack_due_q;
  logic   size_first;
  bits_t  row_bits;
  bits_t  spare;
  logic   plain_before;
  logic   coded;

  assign size_first   = size_block_q == '0;
  assign row_bits     = size_first ? '0 : row_bits_q;
  assign spare        = size_first ? bits_t'(BEAT_BITS) : spare_q;
  assign plain_before = ~size_first & plain_q;
  assign coded        = ~plain_before & (bits_t'(size_q) <= spare);

  // slack of block 0, 5 (B - 1) plus the round-up
  // It loads with the frame's first code, because the block count is set in the clock of start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slack_due_q <= 1'b0;
    else if (start) slack_due_q <= 1'b1;
    else if (in_valid) slack_due_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slack_row_q <= '0;
    else if (slack_due_q && in_valid)
      slack_row_q <= bits_t'({blocks, 2'b00}) + bits_t'(blocks) + bits_t'(ROUND_UP - WIDTH_W);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_bits_q  <= '0;
      spare_q     <= '0;
      plain_q     <= 1'b0;
      raw_start_q <= '0;
      slack_q     <= '0;
    end else if (size_valid_q) begin
      row_bits_q <= coded ? row_bits + bits_t'(size_q) : row_bits + bits_t'(BEAT_BITS);
      spare_q    <= coded ? spare + size_gain_q : spare;
      plain_q    <= ~coded;
      if (!coded && !plain_before) raw_start_q <= size_block_q;
      slack_q <= size_first ? slack_row_q : slack_q - bits_t'(WIDTH_W);
    end
  end

  logic   total_valid_q;
  width_t total_width_q;
  logic   total_coded_q;
  block_t total_block_q;
  logic   total_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) total_valid_q <= 1'b0;
    else if (start) total_valid_q <= 1'b0;
    else total_valid_q <= size_valid_q;
  end

  always_ff @(posedge clk) begin
    if (size_valid_q) begin
      total_width_q <= size_width_q;
      total_coded_q <= coded;
      total_block_q <= size_block_q;
      total_last_q  <= size_last_q;
    end
  end

  logic hold_valid_q;
  width_t hold_width_q;
  logic hold_coded_q;
  block_t hold_block_q;
  logic hold_last_q;
  logic [BLOCK_W:0] hold_need_q;
  block_t hold_raw_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_valid_q <= 1'b0;
    else if (start) hold_valid_q <= 1'b0;
    else hold_valid_q <= total_valid_q;
  end

  // row_bits_q, slack_q and plain_q already hold this block's values
  always_ff @(posedge clk) begin
    if (total_valid_q) begin
      hold_width_q     <= total_width_q;
      hold_coded_q     <= total_coded_q;
      hold_block_q     <= total_block_q;
      hold_last_q      <= total_last_q;
      hold_need_q      <= (BLOCK_W + 1)'((row_bits_q + slack_q) >> POS_W);
      hold_raw_start_q <= plain_q ? raw_start_q : total_block_q + 1'b1;
    end
  end

  // beats the row keeps, H = min(k + 1, ceil((P + 5 (B - 1 - k)) / 128))
  // The ceiling never falls from one block to the next and k + 1 is above the last hold, so a
  // block gives a beat back exactly when its ceiling equals the last hold.
  logic   [BLOCK_W:0] need;
  logic   [BLOCK_W:0] limit;
  block_t             held_q;
  block_t             held_next;
  logic               give;
  logic               hold_first;

  assign need       = hold_need_q;
  assign limit      = {1'b0, hold_block_q} + 1'b1;
  assign held_next  = (need < limit) ? need[BLOCK_W-1:0] : limit[BLOCK_W-1:0];
  assign hold_first = hold_block_q == '0;
  assign give       = ~hold_first & (need == {1'b0, held_q});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= '0;
    else if (hold_valid_q) held_q <= held_next;
  end

  // fields of the sized block, one per clock
  logic         emit_coded_q;
  width_t       emit_width_q;
  logic         emit_first_q;
  logic         emit_last_q;
  logic         emit_give_q;
  msa_ref_len_t emit_entry_q;
  logic         emitting_q;
  col_t         emit_index_q;
  logic         read_field;
  col_t         read_index;
  ring_ptr_t    ring_read_q;

  assign read_field = hold_valid_q | emitting_q;
  assign read_index = hold_valid_q ? '0 : emit_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_coded_q <= 1'b0;
      emit_width_q <= '0;
      emit_first_q <= 1'b0;
      emit_last_q  <= 1'b0;
      emit_give_q  <= 1'b0;
      emit_entry_q <= '0;
    end else if (hold_valid_q) begin
      emit_coded_q           <= hold_coded_q;
      emit_width_q           <= hold_width_q;
      emit_first_q           <= hold_first;
      emit_last_q            <= hold_last_q;
      emit_give_q            <= give;
      emit_entry_q.raw_start <= hold_raw_start_q;
      emit_entry_q.beats     <= held_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emitting_q   <= 1'b0;
      emit_index_q <= '0;
      ring_read_q  <= '0;
    end else if (start) begin
      emitting_q   <= 1'b0;
      emit_index_q <= '0;
      ring_read_q  <= '0;
    end else begin
      if (hold_valid_q) emitting_q <= 1'b1;
      else if (emitting_q && emit_index_q == '1) emitting_q <= 1'b0;
      if (read_field) begin
        emit_index_q <= read_index + 1'b1;
        ring_read_q  <= ring_read_q + 1'b1;
      end
    end
  end

  // the two codes read before each one, for its prediction
  code_t past1_q;
  code_t past2_q;
  logic  field_valid_q;
  code_t field_code_q;
  code_t field_pred_q;
  col_t  field_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) field_valid_q <= 1'b0;
    else if (start) field_valid_q <= 1'b0;
    else field_valid_q <= read_field;
  end

  always_ff @(posedge clk) begin
    if (read_field) begin
      field_code_q  <= ring_q[ring_read_q];
      field_pred_q  <= past2_q;
      field_index_q <= read_index;
      past1_q       <= ring_q[ring_read_q];
      past2_q       <= past1_q;
    end
  end

  // field value and length; the width goes below the first field of a coded block
  logic                       plain_field;
  logic                       head_field;
  code_t                      body;
  field_len_t                 body_len;
  col_t                       last_index;
  logic                       pack_valid_q;
  logic         [FIELD_W-1:0] pack_value_q;
  field_len_t                 pack_len_q;
  logic                       pack_row_last_q;
  logic                       pack_block_end_q;
  logic                       pack_give_q;
  msa_ref_len_t               pack_entry_q;
  width_t                     pack_width_q;
  logic                       pack_coded_q;

  assign plain_field = ~emit_coded_q | (emit_first_q & (field_index_q[COL_W-1:1] == '0));
  assign head_field  = emit_coded_q & (field_index_q == '0);
  assign body        = plain_field ? field_code_q : residual(field_code_q, field_pred_q);
  assign body_len    = plain_field ? field_len_t'(CODE_W) : field_len_t'(emit_width_q);
  // a coded block of width 0 ends with its width, or with c(1) in block 0
  assign last_index  = (emit_coded_q && emit_width_q == '0) ? col_t'(emit_first_q) : '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pack_valid_q <= 1'b0;
    else if (start) pack_valid_q <= 1'b0;
    else pack_valid_q <= field_valid_q;
  end

  always_ff @(posedge clk) begin
    if (field_valid_q) begin
      pack_value_q     <= head_field ? {body, emit_width_q} : FIELD_W'(body);
      pack_len_q       <= body_len + (head_field ? field_len_t'(WIDTH_W) : '0);
      pack_row_last_q  <= emit_last_q & (field_index_q == last_index);
      pack_block_end_q <= field_index_q == '1;
      pack_give_q      <= emit_give_q;
      pack_entry_q     <= emit_entry_q;
      pack_width_q     <= emit_width_q;
      pack_coded_q     <= emit_coded_q;
    end
  end

  // placement in the beat, one shifter
  logic         [ POS_W-1:0] pos_q;
  logic         [   POS_W:0] pos_sum;
  logic                      shift_valid_q;
  logic         [SPAN_W-1:0] shift_data_q;
  logic                      shift_fresh_q;
  logic                      shift_wrap_q;
  logic                      shift_exact_q;
  logic                      shift_row_last_q;
  logic                      shift_block_end_q;
  logic                      shift_give_q;
  msa_ref_len_t              shift_entry_q;
  width_t                    shift_width_q;
  logic                      shift_coded_q;

  assign pos_sum = {1'b0, pos_q} + (POS_W + 1)'(pack_len_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q         <= '0;
      shift_valid_q <= 1'b0;
    end else if (start) begin
      pos_q         <= '0;
      shift_valid_q <= 1'b0;
    end else begin
      shift_valid_q <= pack_valid_q;
      if (pack_valid_q) pos_q <= pack_row_last_q ? '0 : pos_sum[POS_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (pack_valid_q) begin
      shift_data_q      <= SPAN_W'(pack_value_q) << pos_q;
      shift_fresh_q     <= pos_q == '0;
      shift_wrap_q      <= pos_sum[POS_W];
      shift_exact_q     <= pos_sum[POS_W-1:0] == '0;
      shift_row_last_q  <= pack_row_last_q;
      shift_block_end_q <= pack_block_end_q;
      shift_give_q      <= pack_give_q;
      shift_entry_q     <= pack_entry_q;
      shift_width_q     <= pack_width_q;
      shift_coded_q     <= pack_coded_q;
    end
  end

  // beat assembly; a row's zero-padded tail goes out in the clock after its last field
  logic         [BEAT_BITS-1:0] acc_q;
  logic         [BEAT_BITS-1:0] low;
  logic         [BEAT_BITS-1:0] high;
  logic         [BEAT_BITS-1:0] merged;
  logic                         flush_q;
  msa_ref_len_t                 tail_entry_q;
  logic                         full_beat;
  logic                         row_done;
  logic                         block_done;
  // lint_off: the testbenches and cover points read the width of the packed block
  /* verilator lint_off UNUSEDSIGNAL */
  width_t                       block_width;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         block_coded;
  logic                         beat_valid_q;
  logic         [BEAT_BITS-1:0] beat_data_q;
  logic                         beat_row_end_q;
  msa_ref_len_t                 entry_q;
  logic                         give_back_q;

  assign low         = shift_data_q[BEAT_BITS-1:0];
  assign high        = BEAT_BITS'(shift_data_q[SPAN_W-1:BEAT_BITS]);
  assign merged      = (shift_fresh_q ? '0 : acc_q) | low;
  assign full_beat   = shift_valid_q & shift_wrap_q;
  assign row_done    = flush_q | (full_beat & shift_row_last_q & shift_exact_q);
  assign block_done  = shift_valid_q & shift_block_end_q;
  assign block_width = shift_width_q;
  assign block_coded = shift_coded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q        <= 1'b0;
      beat_valid_q   <= 1'b0;
      beat_row_end_q <= 1'b0;
      give_back_q    <= 1'b0;
    end else if (start) begin
      flush_q        <= 1'b0;
      beat_valid_q   <= 1'b0;
      beat_row_end_q <= 1'b0;
      give_back_q    <= 1'b0;
    end else begin
      flush_q        <= shift_valid_q & shift_row_last_q & ~(shift_wrap_q & shift_exact_q);
      beat_valid_q   <= flush_q | full_beat;
      beat_row_end_q <= row_done;
      give_back_q    <= block_done & shift_give_q;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_q) begin
      beat_data_q <= acc_q;
      if (shift_valid_q) acc_q <= low;
    end else if (shift_valid_q) begin
      if (shift_wrap_q) begin
        beat_data_q <= merged;
        acc_q       <= high;
      end else begin
        acc_q <= merged;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (shift_valid_q && shift_row_last_q) tail_entry_q <= shift_entry_q;
    if (row_done) entry_q <= flush_q ? tail_entry_q : shift_entry_q;
  end

  assign beat_valid = beat_valid_q;
  assign beat_data = beat_data_q;
  assign beat_row_end = beat_row_end_q;
  assign entry_valid = beat_valid_q & beat_row_end_q;
  assign entry = entry_q;
  assign give_back = give_back_q;

  // work in flight, the output pulses included so that the clock runs until they clear
  assign active = take_valid_q | resid_valid_q | sized_valid_q | width_valid_q | size_valid_q |
      total_valid_q | hold_valid_q | emitting_q | field_valid_q | pack_valid_q | shift_valid_q |
      flush_q | beat_valid_q | give_back_q;
  assign busy = active | (next_col_q != '0) | (next_block_q != '0);

  // assertions
`ifndef SYNTHESIS
  // codes written to the ring and not yet read
  int unsigned ring_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ring_count_q <= 0;
    else if (start) ring_count_q <= 0;
    else ring_count_q <= ring_count_q + 32'(take_valid_q) - 32'(read_field);
  end

  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_count_q <= RING && !(read_field && ring_count_q == 0))
  else $error("%m: code ring overrun or read empty");

  a_row_in_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> (in_row_end == (next_col_q == '1 && next_block_q == blocks - 1'b1)) &&
      next_block_q < blocks)
  else $error("%m: row end at column %0d of block %0d of %0d", next_col_q, next_block_q, blocks);

  a_one_block_emitting :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid_q |-> !emitting_q)
  else $error("%m: block sized while the one before is still emitted");

  // the width is the bit length of the OR of the block's residuals
  a_width_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      width_valid_q |-> (width_q == '0) ? sized_or_q == '0 :
      (32'(sized_or_q) >> (width_q - 1'b1)) == 32'd1)
  else $error("%m: block width %0d for residual bits %04h", width_q, sized_or_q);

  a_field_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_valid_q |-> (32'(pack_len_q) <= FIELD_W) &&
      ((FIELD_W + 1)'(pack_value_q) >> pack_len_q) == '0)
  else $error("%m: field of %0d bits holds %0h", pack_len_q, pack_value_q);

  a_coded_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      size_valid_q && coded |-> 32'(row_bits) + 32'(size_q) <= BEAT_BITS * (32'(size_block_q) + 1))
  else $error("%m: coded block %0d passes its own beat", size_block_q);

  a_held_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_valid_q && !hold_first |-> held_next >= held_q && held_next <= held_q + 1'b1)
  else $error("%m: held beats %0d after %0d", held_next, held_q);

  a_flush_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_q && shift_valid_q |-> shift_fresh_q && !shift_wrap_q && !shift_row_last_q)
  else $error("%m: row tail meets a field that needs the beat");

  // beats of the row so far and the hold of the block being packed
  block_t emit_held_q;
  block_t field_held_q;
  block_t pack_held_q;
  block_t shift_held_q;
  block_t row_beats_q;
  block_t row_blocks_q;
  block_t row_gives_q;
  block_t row_gives_next;

  always_ff @(posedge clk) begin
    if (hold_valid_q) emit_held_q <= held_next;
    if (read_field) field_held_q <= hold_valid_q ? held_next : emit_held_q;
    if (field_valid_q) pack_held_q <= field_held_q;
    if (pack_valid_q) shift_held_q <= pack_held_q;
  end

  assign row_gives_next = row_gives_q + block_t'(shift_give_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_beats_q  <= '0;
      row_blocks_q <= '0;
      row_gives_q  <= '0;
    end else if (start) begin
      row_beats_q  <= '0;
      row_blocks_q <= '0;
      row_gives_q  <= '0;
    end else begin
      if (beat_valid_q) row_beats_q <= beat_row_end_q ? '0 : row_beats_q + 1'b1;
      if (block_done) begin
        row_blocks_q <= (row_blocks_q + 1'b1 == blocks) ? '0 : row_blocks_q + 1'b1;
        row_gives_q  <= (row_blocks_q + 1'b1 == blocks) ? '0 : row_gives_next;
      end
    end
  end

  // after block k the row holds its k + 1 charges less what it gave back
  a_gives_match_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_done |-> row_blocks_q + 1'b1 - row_gives_next == shift_held_q)
  else
    $error(
        "%m: block %0d gave back %0d beats and holds %0d",
        row_blocks_q,
        row_gives_next,
        shift_held_q
    );

  logic row_coded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_coded_q <= 1'b0;
    else if (block_done) row_coded_q <= block_coded;
  end

  a_plain_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_done && row_blocks_q != '0 && !row_coded_q |-> !block_coded)
  else $error("%m: coded block after the raw start");

  a_beats_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      full_beat && !flush_q |-> row_beats_q + 1'b1 <= shift_held_q)
  else $error("%m: beat %0d packed while the row holds %0d", row_beats_q + 1'b1, shift_held_q);

  a_row_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_q && beat_row_end_q |-> row_beats_q + 1'b1 == entry_q.beats &&
      entry_q.beats <= blocks && entry_q.raw_start <= blocks)
  else
    $error(
        "%m: row of %0d beats with entry %0d of %0d blocks",
        row_beats_q + 1'b1,
        entry_q.beats,
        blocks
    );

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({start, in_valid}))
  else $error("%m: unknown start or code valid");

  a_known_code :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(
      {in_code, in_row_end}
  ))
  else $error("%m: unknown code");
`endif

endmodule
