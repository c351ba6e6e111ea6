module tb_refcodec;
  import msa_pkg::*;

  localparam int BLOCK = MSA_REF_BLOCK;
  localparam int BEAT_BITS = MSA_AXI_DATA_W;
  localparam int FIELD_BITS = MSA_REF_WIDTH_FIELD_W;
  localparam int MAX_FIELD = MSA_REF_MAX_WIDTH;
  localparam int MAX_BLOCKS = MSA_REF_BLOCKS_PER_ROW;
  localparam int ENTRY_MAX = (1 << MSA_REF_BEATS_W) - 1;
  localparam int WAIT_LIMIT = 200_000;
  localparam int QUIET_CLOCKS = 40;

  typedef logic [BEAT_BITS-1:0] beat_t;
  typedef logic [15:0] code_t;

  typedef enum int {
    STYLE_UNIFORM,
    STYLE_SMALL,
    STYLE_FLAT,
    STYLE_LARGE,
    STYLE_STEP,
    STYLE_PLAIN,
    STYLE_SPARSE,
    STYLE_TAIL16,
    STYLE_NOISE,
    STYLE_COUNT
  } style_e;

  typedef enum int {
    FAULT_WIDTH,
    FAULT_MORE_BEATS,
    FAULT_UNUSED_BEAT,
    FAULT_LENGTH_ZERO,
    FAULT_LENGTH_ABOVE,
    FAULT_RAW_ABOVE,
    FAULT_COUNT
  } fault_e;

  // one row as stored, with the encoder's bookkeeping
  class coded_row;
    int    blocks;
    int    raw_start;
    int    beats;
    int    bits;
    int    width[];
    int    field_at[];
    int    slack[];
    int    held[];
    code_t codes[];
    beat_t data[];
  endclass

  // clock, reset and ports
  logic                               clk;
  logic                               rst_n;

  logic                               enc_start;
  logic         [MSA_REF_BEATS_W-1:0] enc_blocks;
  logic                               in_valid;
  logic         [               15:0] in_code;
  logic                               in_row_end;
  logic                               beat_valid;
  logic         [              127:0] beat_data;
  logic                               beat_row_end;
  logic                               give_back;
  logic                               entry_valid;
  msa_ref_len_t                       entry;
  logic                               enc_busy;

  logic                               dec_start;
  logic         [MSA_REF_BEATS_W-1:0] dec_blocks;
  logic                               dec_stop;
  logic                               dec_entry_valid;
  msa_ref_len_t                       dec_entry;
  logic                               dec_entry_ready;
  logic                               dec_beat_valid;
  logic         [              127:0] dec_beat_data;
  logic                               dec_beat_ready;
  logic                               code_valid;
  logic         [               15:0] code;
  logic                               code_ready;
  logic                               fmt_error;
  logic                               dec_busy;

  msa_refdma_enc u_enc (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (enc_start),
      .blocks      (enc_blocks),
      .in_valid    (in_valid),
      .in_code     (in_code),
      .in_row_end  (in_row_end),
      .beat_valid  (beat_valid),
      .beat_data   (beat_data),
      .beat_row_end(beat_row_end),
      .give_back   (give_back),
      .entry_valid (entry_valid),
      .entry       (entry),
      .busy        (enc_busy)
  );

  msa_refdma_dec u_dec (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (dec_start),
      .blocks     (dec_blocks),
      .stop       (dec_stop),
      .entry_valid(dec_entry_valid),
      .entry      (dec_entry),
      .entry_ready(dec_entry_ready),
      .beat_valid (dec_beat_valid),
      .beat_data  (dec_beat_data),
      .beat_ready (dec_beat_ready),
      .code_valid (code_valid),
      .code       (code),
      .code_ready (code_ready),
      .fmt_error  (fmt_error),
      .busy       (dec_busy)
  );

  // options
  string       test_name;
  int          frames;
  int          rows_option;
  int          blocks_option;
  int          in_gap;
  int          row_gap;
  int          beat_gap;
  int          entry_gap;
  int          ready_low;
  bit          sequential;
  bit          feed_model;
  longint      max_cycles;
  string       fault_option;

  longint      cycle;
  int unsigned errors;
  int unsigned checks;
  bit          in_reset;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $error("watchdog: %0d clocks without finishing test %s", cycle, test_name);
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $error("clock %0d: %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic int ceil_div(int value, int unit);
    return (value + unit - 1) / unit;
  endfunction

  function automatic int min_int(int a, int b);
    return a < b ? a : b;
  endfunction

  // The testbench keeps a row coder of its own, written apart from the model, because every row
  // and faulty row is checked against both, and it builds the rows of other raw starts.
  function automatic code_t residual(code_t value, code_t left);
    code_t error;
    error = value - left;
    return {error[14:0], 1'b0} ^ {16{error[15]}};
  endfunction

  function automatic code_t unresidual(code_t value);
    return {1'b0, value[15:1]} ^ {16{value[0]}};
  endfunction

  function automatic int bitlen(code_t value);
    for (int b = 15; b >= 0; b--) if (value[b]) return b + 1;
    return 0;
  endfunction

  function automatic void put_field(ref beat_t data[], input int at, input int size,
                                    input logic [31:0] value);
    for (int j = 0; j < size; j++) data[(at+j)/BEAT_BITS][(at+j)%BEAT_BITS] = value[j];
  endfunction

  function automatic logic [31:0] get_field(ref beat_t data[], input int at, input int size);
    logic [31:0] value;
    value = '0;
    for (int j = 0; j < size; j++) value[j] = data[(at+j)/BEAT_BITS][(at+j)%BEAT_BITS];
    return value;
  endfunction

  // A negative raw_limit codes each block that fits, as the encoder must. Otherwise exactly the
  // blocks below raw_limit are coded, fit or not, to build rows that only a decoder is given.
  function automatic coded_row encode_row(code_t codes[], int raw_limit = -1);
    coded_row row;
    beat_t    data[];
    int       at;
    row = new();
    row.blocks = codes.size() / BLOCK;
    row.codes = codes;
    row.raw_start = row.blocks;
    row.width = new[row.blocks];
    row.field_at = new[row.blocks];
    row.slack = new[row.blocks];
    row.held = new[row.blocks];
    data = new[2 * row.blocks + 2];
    foreach (data[j]) data[j] = '0;
    at = 0;
    for (int k = 0; k < row.blocks; k++) begin
      int first;
      int width;
      int size;
      int held;
      bit coded;
      first = (k == 0) ? 2 : BLOCK * k;
      width = 0;
      for (int i = first; i < BLOCK * (k + 1); i++) begin
        int length;
        length = bitlen(residual(codes[i], codes[i-2]));
        if (length > width) width = length;
      end
      size = FIELD_BITS + width * (BLOCK * (k + 1) - first) + (k == 0 ? 32 : 0);
      row.slack[k] = (k <= row.raw_start) ? BEAT_BITS * (k + 1) - at - size : BEAT_BITS;
      if (raw_limit < 0) coded = k < row.raw_start && at + size <= BEAT_BITS * (k + 1);
      else coded = k < raw_limit;
      row.field_at[k] = at;
      if (coded) begin
        row.width[k] = width;
        put_field(data, at, FIELD_BITS, width);
        at += FIELD_BITS;
        if (k == 0) begin
          put_field(data, at, 16, codes[0]);
          put_field(data, at + 16, 16, codes[1]);
          at += 32;
        end
        for (int i = first; i < BLOCK * (k + 1); i++) begin
          put_field(data, at, width, residual(codes[i], codes[i-2]));
          at += width;
        end
      end else begin
        if (row.raw_start == row.blocks) row.raw_start = k;
        row.width[k] = -1;
        for (int i = BLOCK * k; i < BLOCK * (k + 1); i++) begin
          put_field(data, at, 16, codes[i]);
          at += 16;
        end
      end
      held = min_int(k + 1, ceil_div(at + FIELD_BITS * (row.blocks - 1 - k), BEAT_BITS));
      row.held[k] = msa_model_pkg::msa_model_ref_hold(row.blocks, k, at);
      check(row.held[k] == held, $sformatf("model keeps %0d beats after block %0d, testbench %0d",
            row.held[k], k, held));
    end
    row.bits  = at;
    row.beats = ceil_div(at, BEAT_BITS);
    row.data  = new[row.beats] (data);

    // the expected beats and entry are the model's, checked against the testbench's own
    if (raw_limit < 0) begin
      logic [127:0] beats[];
      int           length;
      int           raw_start;
      msa_model_pkg::msa_model_ref_encode_row(codes, beats, length, raw_start);
      check(length == row.beats && raw_start == row.raw_start,
            $sformatf("model row of L %0d R %0d, testbench L %0d R %0d", length, raw_start,
            row.beats, row.raw_start));
      if (length == row.beats) begin
        foreach (beats[j]) begin
          check(beats[j] === row.data[j], $sformatf("model beat %0d %h, testbench %h", j, beats[j],
                row.data[j]));
        end
        row.data = beats;
      end
      row.raw_start = raw_start;
    end
    return row;
  endfunction

  // the model's decoder: first pixel it cannot rebuild and the rule, in the testbench's terms
  function automatic int model_decode(input beat_t data[], input msa_ref_len_t stored,
                                      input int blocks, output code_t codes[], output string rule);
    msa_model_pkg::msa_model_fmt_t result;
    logic [15:0]                   rebuilt[];
    result = msa_model_pkg::msa_model_ref_decode_row(data, BLOCK * blocks, int'(stored.beats),
                                                     int'(stored.raw_start), rebuilt);
    codes = rebuilt;
    case (result.kind)
      msa_model_pkg::MSA_MODEL_FMT_ENTRY: rule = "table entry";
      msa_model_pkg::MSA_MODEL_FMT_WIDTH: rule = "width field";
      msa_model_pkg::MSA_MODEL_FMT_LONG: rule = "more beats";
      msa_model_pkg::MSA_MODEL_FMT_SHORT: rule = "unused beat";
      default: rule = "";
    endcase
    return result.pixel;
  endfunction

  // Decodes one row as the specification frames it and returns the first pixel that cannot be
  // rebuilt (-1 for none), with the rule that fails.
  function automatic int decode_row(input beat_t data[], input msa_ref_len_t stored,
                                    input int blocks, output code_t codes[], output string rule);
    int limit;
    int at;
    codes = new[BLOCK * blocks];
    rule  = "";
    if (stored.beats == 0 || stored.beats > blocks || stored.raw_start > blocks) begin
      rule = "table entry";
      return 0;
    end
    limit = BEAT_BITS * stored.beats;
    if (data.size() < stored.beats) data = new[stored.beats] (data);
    at = 0;
    for (int k = 0; k < blocks; k++) begin
      if (k < stored.raw_start) begin
        int first;
        int width;
        first = (k == 0) ? 2 : BLOCK * k;
        if (at + FIELD_BITS > limit) begin
          rule = "more beats";
          return BLOCK * k;
        end
        width = get_field(data, at, FIELD_BITS);
        at += FIELD_BITS;
        if (width > MAX_FIELD) begin
          rule = "width field";
          return BLOCK * k;
        end
        if (at + width * (BLOCK * (k + 1) - first) + (k == 0 ? 32 : 0) > limit) begin
          rule = "more beats";
          return BLOCK * k;
        end
        if (k == 0) begin
          codes[0] = get_field(data, at, 16);
          codes[1] = get_field(data, at + 16, 16);
          at += 32;
        end
        for (int i = first; i < BLOCK * (k + 1); i++) begin
          codes[i] = codes[i-2] + unresidual(code_t'(get_field(data, at, width)));
          at += width;
        end
      end else begin
        if (at + BLOCK * 16 > limit) begin
          rule = "more beats";
          return BLOCK * k;
        end
        for (int i = BLOCK * k; i < BLOCK * (k + 1); i++) begin
          codes[i] = get_field(data, at, 16);
          at += 16;
        end
      end
    end
    if (ceil_div(at, BEAT_BITS) < stored.beats) begin
      rule = "unused beat";
      return BLOCK * blocks - 1;
    end
    return -1;
  endfunction

  function automatic int owed(coded_row row);
    return row.blocks - row.beats;
  endfunction

  function automatic msa_ref_len_t entry_of(coded_row row);
    msa_ref_len_t value;
    value.raw_start = MSA_REF_BEATS_W'(row.raw_start);
    value.beats = MSA_REF_BEATS_W'(row.beats);
    return value;
  endfunction

  // row stimulus
  function automatic code_t pick_code();
    int pick;
    pick = $urandom_range(0, 9);
    case (pick)
      0: return 16'h0000;
      1: return 16'hffff;
      2: return 16'h8000;
      default: return 16'($urandom);
    endcase
  endfunction

  function automatic code_t residual_of(int width, bit exact);
    code_t top;
    if (width == 0) return '0;
    top = code_t'((32'd1 << width) - 1);
    if (chance(8)) return top;
    if (exact) begin
      if (chance(8)) return code_t'(32'd1 << (width - 1));
      return code_t'(32'd1 << (width - 1)) | (code_t'($urandom) & (top >> 1));
    end
    return code_t'($urandom) & top;
  endfunction

  // codes whose blocks have exactly the given widths of their predicted pixels
  function automatic void build_codes(ref code_t codes[], input int widths[]);
    int blocks;
    blocks = widths.size();
    codes = new[BLOCK * blocks];
    codes[0] = pick_code();
    codes[1] = pick_code();
    for (int k = 0; k < blocks; k++) begin
      int first;
      int exact;
      first = (k == 0) ? 2 : BLOCK * k;
      exact = $urandom_range(first, BLOCK * (k + 1) - 1);
      for (int i = first; i < BLOCK * (k + 1); i++) begin
        codes[i] = codes[i-2] + unresidual(residual_of(widths[k], i == exact));
      end
    end
  endfunction

  function automatic void plan_widths(ref int widths[], input int blocks, input style_e style);
    int step;
    widths = new[blocks];
    step   = $urandom_range(0, blocks);
    foreach (widths[k]) begin
      case (style)
        STYLE_UNIFORM: widths[k] = $urandom_range(0, MAX_FIELD);
        STYLE_SMALL: widths[k] = $urandom_range(0, 5);
        STYLE_FLAT: widths[k] = 0;
        STYLE_LARGE: widths[k] = $urandom_range(13, MAX_FIELD);
        STYLE_STEP: widths[k] = (k < step) ? $urandom_range(0, 8) : $urandom_range(15, MAX_FIELD);
        STYLE_PLAIN: widths[k] = (k == 0) ? MAX_FIELD : $urandom_range(0, MAX_FIELD);
        STYLE_SPARSE: widths[k] = chance(10) ? MAX_FIELD : $urandom_range(2, 6);
        default: widths[k] = (k == 0) ? $urandom_range(0, MAX_FIELD - 1) : MAX_FIELD;
      endcase
    end
  endfunction

  function automatic coded_row random_row(int blocks, style_e style);
    code_t codes[];
    int    widths[];
    if (style == STYLE_NOISE) begin
      codes = new[BLOCK * blocks];
      foreach (codes[i]) codes[i] = pick_code();
    end else begin
      plan_widths(widths, blocks, style);
      build_codes(codes, widths);
    end
    return encode_row(codes);
  endfunction

  function automatic coded_row planned_row(int widths[]);
    code_t codes[];
    build_codes(codes, widths);
    return encode_row(codes);
  endfunction

  function automatic int random_blocks();
    int pick;
    if (blocks_option > 0) return blocks_option;
    pick = $urandom_range(0, 99);
    if (pick < 30) return $urandom_range(1, 8);
    if (pick < 70) return $urandom_range(9, 64);
    if (pick < 90) return $urandom_range(65, MAX_BLOCKS - 1);
    return MAX_BLOCKS;
  endfunction

  function automatic int random_rows(int blocks);
    if (rows_option > 0) return rows_option;
    return $urandom_range(1, min_int(40, 1 + 24_000 / (BLOCK * blocks)));
  endfunction

  // what the stimulus reached
  bit     offset_hit     [    BEAT_BITS];
  bit     width_hit_0    [MAX_FIELD + 1];
  bit     width_hit_k    [MAX_FIELD + 1];
  int     raw_zero;
  int     raw_one;
  int     raw_middle;
  int     raw_last;
  int     raw_none;
  int     exact_fits;
  int     one_over;
  int     rows_encoded;
  int     rows_decoded;
  int     frames_encoded;
  int     frames_decoded;
  longint codes_decoded;
  int     give_backs;
  int     dropped_entries;
  int     dropped_beats;

  function automatic void model_check(coded_row row);
    code_t codes[];
    string rule;
    int    fault;
    check(row.beats >= 1 && row.beats <= row.blocks, $sformatf("row of %0d beats",
          row.beats));
    for (int k = 1; k < row.blocks; k++) begin
      check(row.held[k] >= row.held[k-1], "held count falls");
    end
    check(row.held[row.blocks-1] == row.beats, "held count other than L after the last block");
    fault = decode_row(row.data, entry_of(row), row.blocks, codes, rule);
    check(fault < 0, $sformatf("testbench decoder fails a legal row (%s)", rule));
    if (fault < 0) foreach (codes[i]) check(codes[i] == row.codes[i], "testbench rebuilds others");
    fault = model_decode(row.data, entry_of(row), row.blocks, codes, rule);
    check(fault < 0, $sformatf("model decoder fails a legal row (%s)", rule));
    if (fault < 0) foreach (codes[i]) check(codes[i] == row.codes[i], "model rebuilds other codes");
  endfunction

  function automatic bit exact_fit(coded_row row);
    for (int k = 0; k < row.raw_start; k++) if (row.slack[k] == 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void note_row(coded_row row);
    model_check(row);
    offset_hit[row.bits%BEAT_BITS] = 1'b1;
    if (row.raw_start == 0) raw_zero++;
    else if (row.raw_start == row.blocks) raw_none++;
    else if (row.raw_start == 1) raw_one++;
    else if (row.raw_start == row.blocks - 1) raw_last++;
    else raw_middle++;
    if (exact_fit(row)) exact_fits++;
    if (row.raw_start < row.blocks && row.slack[row.raw_start] == -1) one_over++;
    foreach (row.width[k]) begin
      if (row.width[k] < 0) begin
        if (k == 0) width_hit_0[MAX_FIELD] = 1'b1;
      end else if (k == 0) width_hit_0[row.width[k]] = 1'b1;
      else width_hit_k[row.width[k]] = 1'b1;
    end
  endfunction

  // encoder side
  coded_row     enc_rows          [$];
  bit           enc_active;
  int           enc_in_row;
  int           enc_in_col;
  int           enc_beat_row;
  int           enc_entry_row;
  int           enc_charged       [$];
  int           enc_given         [$];
  int           enc_done_blocks   [$];
  int           enc_beats_out     [$];
  int           enc_owed;
  int           enc_paid;
  bit           enc_link;
  int           enc_rows_given;

  // decoder side
  msa_ref_len_t dec_entry_q       [$];
  beat_t        dec_beat_q        [$];
  code_t        dec_expect        [$];
  bit           dec_active;
  bit           dec_feed;
  int           dec_entries_total;
  int           dec_beats_total;
  int           dec_entry_next;
  int           dec_beat_next;
  int           dec_entry_wait;
  int           dec_beat_wait;
  bit           dec_entry_fire;
  bit           dec_beat_fire;
  int           dec_fault;
  int           dec_fault_row;
  int           dec_codes;
  int           dec_fmt_count;
  longint       dec_fmt_cycle;
  longint       dec_stop_cycle;
  longint       dec_first_code;
  longint       dec_last_code;
  longint       dec_start_cycle;
  int           dec_entries_taken;
  int           dec_beats_taken;
  bit           dec_hold_valid;
  code_t        dec_hold_code;
  bit           dec_rate;

  // encoder monitor
  always @(posedge clk) begin
    if (!in_reset) begin
      check(!$isunknown({beat_valid, give_back, entry_valid, enc_busy}), "encoder control unknown");
      if (beat_valid) check(!$isunknown({beat_data, beat_row_end}), "beat data unknown");
      if (entry_valid) check(!$isunknown(entry), "entry unknown");
    end
    if (!in_reset && !enc_active) begin
      if (beat_valid) fail("encoder beat outside a frame");
      if (entry_valid) fail("encoder entry outside a frame");
      if (give_back) fail("encoder give-back outside a frame");
    end
    if (!in_reset && enc_active) begin
      int started_before;
      int owed_before;
      started_before = enc_in_row + (enc_in_col > 0 ? 1 : 0);
      owed_before = enc_owed;

      // codes in
      if (in_valid) begin
        int blocks;
        int row;
        row = enc_in_row;
        blocks = enc_rows[row].blocks;
        if (enc_in_col % BLOCK == 0) enc_charged[row]++;
        if (enc_in_col % BLOCK == BLOCK - 1) enc_done_blocks[row] = enc_in_col / BLOCK + 1;
        if (enc_in_col == 0) enc_owed += blocks - enc_rows[row].beats;
        enc_in_col++;
        if (enc_in_col == BLOCK * blocks) begin
          enc_in_col = 0;
          enc_in_row++;
        end
      end

      // give-backs, owed in row order
      if (give_back) begin
        int row;
        row = enc_rows_given;
        while (row < enc_rows.size() && enc_given[row] == owed(enc_rows[row])) row++;
        enc_rows_given = row;
        give_backs++;
        if (row >= enc_rows.size()) begin
          fail("give-back with no row owing one");
        end else begin
          int done;
          int allowed;
          enc_given[row]++;
          enc_paid++;
          done = enc_done_blocks[row];
          allowed = (done == 0) ? 0 : done - enc_rows[row].held[done-1];
          check(enc_given[row] <= allowed,
                $sformatf("row %0d: give-back %0d after %0d blocks in, at most %0d allowed", row,
                enc_given[row], done, allowed));
        end
      end

      // beats
      if (beat_valid) begin
        int row;
        row = enc_beat_row;
        if (row >= enc_in_row + (enc_in_col > 0 ? 1 : 0)) begin
          fail($sformatf("beat for row %0d before its codes", row));
        end else begin
          int    index;
          beat_t want;
          index = enc_beats_out[row];
          want  = enc_rows[row].data[index];
          check(beat_data === want, $sformatf("row %0d beat %0d of %0d: %h, expected %h", row,
                index, enc_rows[row].beats, beat_data, want));
          check(beat_row_end === (index == enc_rows[row].beats - 1),
                $sformatf("row %0d beat %0d: beat_row_end %b", row, index, beat_row_end));
          enc_beats_out[row]++;
          check(enc_beats_out[row] <= enc_charged[row] - enc_given[row],
                $sformatf("row %0d packed %0d beats while holding %0d", row, enc_beats_out[row],
                enc_charged[row] - enc_given[row]));
          if (enc_link) dec_beat_q.push_back(feed_model ? want : beat_data);
          if (index == enc_rows[row].beats - 1) enc_beat_row++;
        end
      end

      // entries
      if (entry_valid) begin
        int row;
        row = enc_entry_row;
        if (row >= enc_rows.size()) begin
          fail("entry beyond the frame's rows");
        end else begin
          msa_ref_len_t want;
          want = entry_of(enc_rows[row]);
          check(entry === want, $sformatf("row %0d entry raw_start %0d beats %0d, expected %0d %0d",
                row, entry.raw_start, entry.beats, want.raw_start, want.beats));
          check(enc_beats_out[row] == enc_rows[row].beats,
                $sformatf("row %0d entry after %0d of %0d beats", row, enc_beats_out[row],
                enc_rows[row].beats));
          for (int r = 0; r < row; r++) begin
            check(enc_given[r] == enc_rows[r].blocks - enc_rows[r].beats,
                  $sformatf("row %0d gave back %0d, expected %0d, by the entry of row %0d", r,
                  enc_given[r], enc_rows[r].blocks - enc_rows[r].beats, row));
          end
          if (enc_link) dec_entry_q.push_back(feed_model ? want : entry);
          enc_entry_row++;
        end
      end

      // work taken in before this clock and not given out by its end
      if (!enc_busy && (enc_entry_row < started_before || enc_paid < owed_before))
        fail("encoder busy low with rows not finished");
    end
  end

  // decoder monitor
  always @(posedge clk) begin
    dec_entry_fire = dec_entry_valid && dec_entry_ready === 1'b1;
    dec_beat_fire  = dec_beat_valid && dec_beat_ready === 1'b1;
    if (!in_reset) begin
      check(!$isunknown({dec_entry_ready, dec_beat_ready, code_valid, fmt_error, dec_busy}),
            "decoder control unknown");
      if (code_valid) check(!$isunknown(code), "code unknown");
    end
    if (!in_reset && !dec_active) begin
      if (fmt_error) fail("format error outside a frame");
      if (dec_entry_fire || dec_beat_fire) fail("decoder took input outside a frame");
    end
    if (!in_reset && dec_active) begin
      bit stopped;
      stopped = dec_stop_cycle >= 0 && cycle > dec_stop_cycle;
      if (dec_stop) dec_stop_cycle = cycle;

      if (dec_entry_fire) begin
        if (stopped) dropped_entries++;
        dec_entries_taken++;
      end
      if (dec_beat_fire) begin
        if (stopped) dropped_beats++;
        dec_beats_taken++;
      end

      if (fmt_error) begin
        dec_fmt_count++;
        if (dec_fmt_count == 1) dec_fmt_cycle = cycle;
        if (dec_fault < 0) fail("format error in a frame without one");
        if (dec_fmt_count > 1) fail($sformatf("format error %0d in one frame", dec_fmt_count));
        if (dec_stop_cycle >= 0) fail("format error after stop");
        if (dec_fault >= 0 && dec_entries_taken <= dec_fault_row)
          fail($sformatf("format error before the entry of row %0d was taken", dec_fault_row));
      end

      if (dec_hold_valid && !stopped && dec_fmt_count == 0)
        check(code_valid && code === dec_hold_code, "code withdrawn or changed while not ready");

      if (stopped && code_valid) fail("code_valid after stop");
      if (code_valid && code_ready) begin
        int index;
        index = dec_codes++;
        if (dec_first_code < 0) dec_first_code = cycle;
        dec_last_code = cycle;
        if (stopped) begin
          fail("code taken after stop");
        end else if (dec_fault >= 0 && index >= dec_fault) begin
          if (dec_fmt_count == 0 || dec_fmt_cycle >= cycle)
            fail($sformatf("code %0d handed out before the format error at code %0d", index,
                 dec_fault));
        end else if (index >= dec_expect.size()) begin
          fail($sformatf("code %0d beyond the frame's %0d", index, dec_expect.size()));
        end else begin
          check(code === dec_expect[index], $sformatf("code %0d (row %0d col %0d): %h, expected %h",
                index, index / (BLOCK * dec_blocks), index % (BLOCK * dec_blocks), code,
                dec_expect[index]));
        end
      end
      dec_hold_valid = code_valid && !code_ready && !dec_start;
      dec_hold_code  = code;
    end
  end

  // decoder inputs: each item held until taken, random gaps between items
  always @(negedge clk) begin
    if (dec_entry_fire) begin
      dec_entry_next++;
      dec_entry_valid = 1'b0;
      dec_entry_fire  = 1'b0;
    end
    if (!dec_feed) begin
      dec_entry_valid = 1'b0;
    end else if (!dec_entry_valid) begin
      dec_entry_wait = 0;
      if (dec_entry_next < dec_entry_q.size() && (dec_rate || !chance(entry_gap))) begin
        dec_entry_valid = 1'b1;
        dec_entry = dec_entry_q[dec_entry_next];
      end
    end else if (++dec_entry_wait == WAIT_LIMIT && dec_stop_cycle < 0 && dec_fmt_count == 0) begin
      fail($sformatf("decoder did not take entry %0d", dec_entry_next));
    end

    if (dec_beat_fire) begin
      dec_beat_next++;
      dec_beat_valid = 1'b0;
      dec_beat_fire  = 1'b0;
    end
    if (!dec_feed) begin
      dec_beat_valid = 1'b0;
    end else if (!dec_beat_valid) begin
      dec_beat_wait = 0;
      if (dec_beat_next < dec_beat_q.size() && (dec_rate || !chance(beat_gap))) begin
        dec_beat_valid = 1'b1;
        dec_beat_data  = dec_beat_q[dec_beat_next];
      end
    end else if (++dec_beat_wait == WAIT_LIMIT && dec_stop_cycle < 0) begin
      fail($sformatf("decoder did not take beat %0d", dec_beat_next));
    end

    code_ready = dec_feed && (dec_rate || !chance(ready_low));
  end

  // encoder frame: rows in raster order, then the checks of a finished frame
  task automatic encode_frame(int blocks, coded_row rows[$]);
    int waited;
    @(negedge clk);
    enc_rows = rows;
    enc_in_row = 0;
    enc_in_col = 0;
    enc_beat_row = 0;
    enc_entry_row = 0;
    enc_owed = 0;
    enc_paid = 0;
    enc_rows_given = 0;
    enc_charged.delete();
    enc_given.delete();
    enc_done_blocks.delete();
    enc_beats_out.delete();
    foreach (rows[r]) begin
      enc_charged.push_back(0);
      enc_given.push_back(0);
      enc_done_blocks.push_back(0);
      enc_beats_out.push_back(0);
      note_row(rows[r]);
    end
    enc_blocks = MSA_REF_BEATS_W'(blocks);
    enc_start  = 1'b1;
    enc_active = 1'b1;
    @(negedge clk);
    enc_start = 1'b0;

    foreach (rows[r]) begin
      for (int i = 0; i < BLOCK * blocks; i++) begin
        while (chance(in_gap)) @(negedge clk);
        in_valid = 1'b1;
        in_code = rows[r].codes[i];
        in_row_end = i == BLOCK * blocks - 1;
        @(negedge clk);
        in_valid = 1'b0;
        in_code = 'x;
        in_row_end = 'x;
      end
      if (row_gap > 0) repeat ($urandom_range(0, row_gap)) @(negedge clk);
    end

    waited = 0;
    while ((enc_entry_row < rows.size() || enc_busy !== 1'b0) && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(enc_entry_row == rows.size(), $sformatf("encoder gave %0d of %0d entries", enc_entry_row,
          rows.size()));
    check(enc_busy === 1'b0, "encoder still busy after its last entry");
    repeat (QUIET_CLOCKS) @(negedge clk);
    check(enc_beat_row == rows.size(), $sformatf("beats of %0d of %0d rows", enc_beat_row,
          rows.size()));
    foreach (rows[r]) begin
      check(enc_given[r] == rows[r].blocks - rows[r].beats,
            $sformatf("row %0d gave back %0d, expected B - L = %0d", r, enc_given[r],
            rows[r].blocks - rows[r].beats));
    end
    enc_active = 1'b0;
    rows_encoded += rows.size();
    frames_encoded++;
  endtask

  // counts clocks without a code, entry or beat taken
  int progress_mark;

  task automatic wait_clock(inout int waited);
    int mark;
    @(negedge clk);
    mark = dec_codes + dec_entries_taken + dec_beats_taken;
    waited = (mark == progress_mark) ? waited + 1 : 0;
    progress_mark = mark;
  endtask

  // decoder frame: the queues hold (or will hold) entries_total entries and beats_total beats
  task automatic decode_frame(int blocks, int entries_total, int beats_total, int fault,
                              int fault_row, int stop_at, bit rate);
    int waited;
    @(negedge clk);
    dec_entries_total = entries_total;
    dec_beats_total = beats_total;
    dec_entry_next = 0;
    dec_beat_next = 0;
    dec_entry_wait = 0;
    dec_beat_wait = 0;
    dec_fault = fault;
    dec_fault_row = fault_row;
    dec_codes = 0;
    dec_fmt_count = 0;
    dec_fmt_cycle = -1;
    dec_stop_cycle = -1;
    dec_first_code = -1;
    dec_last_code = -1;
    dec_entries_taken = 0;
    dec_beats_taken = 0;
    dec_hold_valid = 1'b0;
    dec_rate = rate;
    dec_blocks = MSA_REF_BEATS_W'(blocks);
    dec_start = 1'b1;
    dec_active = 1'b1;
    dec_start_cycle = cycle;
    @(negedge clk);
    dec_start = 1'b0;
    dec_feed = 1'b1;

    waited = 0;
    if (stop_at >= 0) begin
      while (dec_codes < stop_at && waited < WAIT_LIMIT) begin
        wait_clock(waited);
      end
      check(dec_codes == stop_at, $sformatf("%0d codes before stop, expected %0d", dec_codes,
            stop_at));
      dec_stop = 1'b1;
      @(negedge clk);
      dec_stop = 1'b0;
      repeat (QUIET_CLOCKS) @(negedge clk);
      waited = 0;
      while (dec_busy !== 1'b0 && waited < WAIT_LIMIT) begin
        wait_clock(waited);
      end
      check(dec_busy === 1'b0, "decoder still busy after stop");
    end else if (fault >= 0) begin
      while ((dec_beats_taken < beats_total || dec_fmt_count == 0) && waited < WAIT_LIMIT) begin
        wait_clock(waited);
      end
      check(dec_beats_taken == beats_total,
            $sformatf("decoder took %0d of %0d beats of a frame with a format error",
            dec_beats_taken, beats_total));
      repeat (QUIET_CLOCKS) @(negedge clk);
      check(dec_fmt_count == 1, $sformatf("%0d format errors, expected exactly one",
            dec_fmt_count));
    end else begin
      while ((dec_codes < dec_expect.size() || dec_entries_taken < entries_total ||
              dec_beats_taken < beats_total) && waited < WAIT_LIMIT) begin
        wait_clock(waited);
      end
      check(dec_codes == dec_expect.size(), $sformatf("decoder gave %0d of %0d codes", dec_codes,
            dec_expect.size()));
      check(dec_entries_taken == entries_total && dec_beats_taken == beats_total,
            $sformatf("decoder took %0d of %0d entries and %0d of %0d beats", dec_entries_taken,
            entries_total, dec_beats_taken, beats_total));
      repeat (QUIET_CLOCKS) @(negedge clk);
      check(dec_fmt_count == 0, "format error in a clean frame");
      if (rate) begin
        int span;
        span = int'(dec_last_code - dec_first_code + 1);
        $display("rate: %0d codes in %0d clocks (%0.4f per clock), first code %0d after start",
                 dec_codes, span, real'(dec_codes) / real'(span), dec_first_code - dec_start_cycle);
        check(span == dec_codes, $sformatf("decoder took %0d clocks for %0d codes", span,
              dec_codes));
      end
      rows_decoded += entries_total;
    end
    if (stop_at < 0 && fault < 0) codes_decoded += dec_codes;
    dec_feed = 1'b0;
    @(negedge clk);
    dec_active = 1'b0;
    dec_entry_q.delete();
    dec_beat_q.delete();
    dec_expect.delete();
    frames_decoded++;
  endtask

  function automatic void queue_row(coded_row row, bit random_padding);
    beat_t data[];
    data = row.data;
    if (random_padding)
      for (int b = row.bits; b < BEAT_BITS * row.beats; b++) begin
        data[b/BEAT_BITS][b%BEAT_BITS] = $urandom;
      end
    foreach (data[j]) dec_beat_q.push_back(data[j]);
    dec_entry_q.push_back(entry_of(row));
    foreach (row.codes[i]) dec_expect.push_back(row.codes[i]);
  endfunction

  // both sides of one frame: the encoder's beats and entries feed the decoder
  task automatic run_frame(int blocks, coded_row rows[$], bit rate = 1'b0);
    int beats_total;
    beats_total = 0;
    foreach (rows[r]) begin
      beats_total += rows[r].beats;
      foreach (rows[r].codes[i]) dec_expect.push_back(rows[r].codes[i]);
    end
    enc_link = 1'b1;
    if (sequential || rate) begin
      encode_frame(blocks, rows);
      decode_frame(blocks, rows.size(), beats_total, -1, -1, -1, rate);
    end else begin
      fork
        encode_frame(blocks, rows);
        decode_frame(blocks, rows.size(), beats_total, -1, -1, -1, 1'b0);
      join
    end
    enc_link = 1'b0;
  endtask

  task automatic decode_rows(int blocks, coded_row rows[$], bit random_padding, int stop_at = -1);
    int beats_total;
    beats_total = 0;
    foreach (rows[r]) begin
      queue_row(rows[r], random_padding);
      beats_total += rows[r].beats;
    end
    decode_frame(blocks, rows.size(), beats_total, -1, -1, stop_at, 1'b0);
  endtask

  // tests
  task automatic test_random();
    for (int f = 0; f < frames; f++) begin
      int       blocks;
      int       count;
      coded_row rows   [$];
      blocks = random_blocks();
      count  = random_rows(blocks);
      for (int r = 0; r < count; r++) begin
        rows.push_back(random_row(blocks, style_e'($urandom_range(0, STYLE_COUNT - 1))));
      end
      $display("frame %0d: B %0d, %0d rows", f, blocks, count);
      run_frame(blocks, rows);
    end
  endtask

  task automatic test_widths();
    coded_row rows  [ $];
    int       widths[];

    // each width in block 0, a middle block and the last block, and in every block
    for (int n = 0; n <= MAX_FIELD; n++) begin
      for (int place = 0; place < 5; place++) begin
        widths = new[4];
        foreach (widths[k]) widths[k] = (place == 4 || place == k) ? n : $urandom_range(0, 3);
        rows.push_back(planned_row(widths));
      end
    end
    run_frame(4, rows);

    rows.delete();
    for (int n = 0; n <= MAX_FIELD + 1; n += 6) begin
      widths = new[MAX_BLOCKS];
      foreach (widths[k]) widths[k] = (n > MAX_FIELD) ? (k % 2 ? MAX_FIELD : 2) : n;
      rows.push_back(planned_row(widths));
    end
    run_frame(MAX_BLOCKS, rows);

    for (int n = 0; n <= MAX_FIELD; n++) begin
      check(width_hit_0[n], $sformatf("width %0d never reached in block 0", n));
      check(width_hit_k[n], $sformatf("width %0d never reached in a later block", n));
    end
  endtask

  // Block 0 of width n0 followed by blocks of width 16 has its raw start at the first block that
  // no longer fits, 19 for n0 = 0 down to 1 for n0 = 15, and 0 for n0 = 16.
  task automatic test_raw_start();
    coded_row rows  [ $];
    int       widths[];
    for (int n0 = 0; n0 <= MAX_FIELD; n0++) begin
      widths = new[20];
      foreach (widths[k]) widths[k] = (k == 0) ? n0 : MAX_FIELD;
      rows.push_back(planned_row(widths));
    end
    for (int r = 0; r < 6; r++) rows.push_back(random_row(20, STYLE_SMALL));
    for (int r = 0; r < 6; r++) rows.push_back(random_row(20, STYLE_STEP));
    run_frame(20, rows);

    rows.delete();
    for (int r = 0; r < 12; r++) rows.push_back(random_row(1, r % 2 ? STYLE_PLAIN : STYLE_SMALL));
    run_frame(1, rows);

    rows.delete();
    for (int r = 0; r < 3; r++) rows.push_back(random_row(MAX_BLOCKS, STYLE_STEP));
    rows.push_back(random_row(MAX_BLOCKS, STYLE_NOISE));
    run_frame(MAX_BLOCKS, rows);

    check(raw_zero > 0 && raw_one > 0 && raw_middle > 0 && raw_last > 0 && raw_none > 0,
          "raw start not reached at 0, 1, the middle, B - 1 and none");
  endtask

  // Rows whose blocks are all coded end at P = 37 + 5 (B - 1) + 6 n0 + 8 S, S the sum of the
  // other widths, so B of the parity of the offset and n0 from 0 to 3 set P mod 8, and S the rest.
  function automatic coded_row row_at_offset(int blocks, int offset);
    int widths[];
    int rest;
    int sum;
    rest = (offset - (37 + FIELD_BITS * (blocks - 1))) % BEAT_BITS;
    if (rest < 0) rest += BEAT_BITS;
    widths = new[blocks];
    for (int n0 = 0; n0 < 4; n0++) if ((rest - 6 * n0) % 8 == 0) widths[0] = n0;
    sum = (((rest - 6 * widths[0]) % BEAT_BITS + BEAT_BITS) % BEAT_BITS) / 8;
    while (sum + 16 <= 15 * (blocks - 1) && chance(50)) sum += 16;
    for (int k = 1; k < blocks; k++) widths[k] = 0;
    while (sum > 0) begin
      int k;
      k = $urandom_range(1, blocks - 1);
      if (widths[k] < 15) begin
        widths[k]++;
        sum--;
      end
    end
    return planned_row(widths);
  endfunction

  task automatic test_offsets();
    for (int parity = 0; parity < 2; parity++) begin
      coded_row rows   [$];
      int       blocks;
      blocks = 20 + parity;
      for (int offset = parity; offset < BEAT_BITS; offset += 2) begin
        coded_row row;
        row = row_at_offset(blocks, offset);
        check(row.bits % BEAT_BITS == offset && row.raw_start == blocks,
              $sformatf("offset row ends at %0d, raw start %0d", row.bits % BEAT_BITS,
              row.raw_start));
        rows.push_back(row);
      end
      run_frame(blocks, rows);
    end
    foreach (offset_hit[b]) check(offset_hit[b], $sformatf("no row ended at offset %0d", b));
  endtask

  // blocks that end exactly on the last bit of their beat, and raw starts at a block one bit over
  task automatic test_fit();
    for (int f = 0; f < frames; f++) begin
      int       blocks;
      int       exact;
      int       over;
      int       tries;
      coded_row rows   [$];
      blocks = (blocks_option > 0) ? blocks_option : $urandom_range(4, 40);
      exact  = 0;
      over   = 0;
      tries  = 0;
      while ((exact < 6 || over < 6) && tries < 20_000) begin
        coded_row row;
        tries++;
        row = random_row(blocks, chance(50) ? STYLE_LARGE : STYLE_TAIL16);
        if (exact < 6 && exact_fit(row)) begin
          rows.push_back(row);
          exact++;
        end else if (over < 6 && row.raw_start < blocks && row.slack[row.raw_start] == -1) begin
          rows.push_back(row);
          over++;
        end
      end
      check(exact == 6 && over == 6,
            $sformatf("B %0d: %0d exact fits and %0d one bit over in %0d tries", blocks, exact,
            over, tries));
      $display("frame %0d: B %0d, %0d exact fits, %0d one bit over", f, blocks, exact, over);
      run_frame(blocks, rows);
    end
  endtask

  task automatic test_rate();
    for (int f = 0; f < frames; f++) begin
      int       blocks;
      int       count;
      coded_row rows   [$];
      blocks = random_blocks();
      count  = random_rows(blocks);
      for (int r = 0; r < count; r++) begin
        rows.push_back(random_row(blocks, style_e'($urandom_range(0, STYLE_COUNT - 1))));
      end
      $display("frame %0d: B %0d, %0d rows", f, blocks, count);
      run_frame(blocks, rows, 1'b1);
    end
  endtask

  // Rows whose raw start is below the encoder's, and padding that is not zero, are still legal.
  task automatic test_noncanonical();
    for (int f = 0; f < frames; f++) begin
      int       blocks;
      int       count;
      coded_row rows   [$];
      blocks = random_blocks();
      count  = random_rows(blocks);
      for (int r = 0; r < count; r++) begin
        coded_row row;
        row = random_row(blocks, style_e'($urandom_range(0, STYLE_COUNT - 1)));
        if (chance(70)) row = encode_row(row.codes, $urandom_range(0, row.raw_start));
        model_check(row);
        rows.push_back(row);
      end
      $display("frame %0d: B %0d, %0d rows", f, blocks, count);
      decode_rows(blocks, rows, 1'b1);
    end
  endtask

  // Rows that code more blocks than fit their beats one by one, but end within B beats, break no
  // rule of the format and decode to their codes.
  task automatic test_overfull();
    for (int f = 0; f < frames; f++) begin
      int       blocks;
      coded_row rows   [$];
      int       tries;
      blocks = (blocks_option > 0) ? blocks_option : $urandom_range(2, 64);
      tries  = 0;
      while (rows.size() < 8 && tries < 2000) begin
        coded_row row;
        tries++;
        row = random_row(blocks, chance(50) ? STYLE_LARGE : STYLE_TAIL16);
        if (row.raw_start < blocks) begin
          row = encode_row(row.codes, $urandom_range(row.raw_start + 1, blocks));
          if (row.beats <= blocks) begin
            model_check(row);
            rows.push_back(row);
          end
        end
      end
      check(rows.size() > 0, "no overfull row found");
      $display("frame %0d: B %0d, %0d overfull rows", f, blocks, rows.size());
      decode_rows(blocks, rows, 1'b0);
    end
  endtask

  // a frame with one or two faulty rows, then a clean frame
  task automatic test_errors();
    for (int f = 0; f < frames; f++) begin
      int       blocks;
      int       count;
      int       faults;
      int       fault;
      int       fault_row;
      int       beats_total;
      coded_row rows        [$];
      fault_e   kinds       [$];
      int       bad_rows    [$];
      blocks = (blocks_option > 0) ? blocks_option : $urandom_range(2, 60);
      count  = $urandom_range(3, 6);
      faults = (fault_option == "two") ? 2 : 1;
      for (int r = 0; r < count; r++) begin
        rows.push_back(random_row(blocks, style_e'($urandom_range(0, STYLE_COUNT - 1))));
      end
      for (int i = 0; i < faults; i++) begin
        fault_e kind;
        case (fault_option)
          "width": kind = FAULT_WIDTH;
          "more_beats": kind = FAULT_MORE_BEATS;
          "unused_beat": kind = FAULT_UNUSED_BEAT;
          "length_zero": kind = FAULT_LENGTH_ZERO;
          "length_above": kind = FAULT_LENGTH_ABOVE;
          "raw_above": kind = FAULT_RAW_ABOVE;
          default: kind = fault_e'($urandom_range(0, FAULT_COUNT - 1));
        endcase
        // a row of one block always has L = B = 1
        if (blocks == 1 && (kind == FAULT_MORE_BEATS || kind == FAULT_UNUSED_BEAT))
          kind = FAULT_WIDTH;
        kinds.push_back(kind);
        bad_rows.push_back(i == 0 ? $urandom_range(0, count - 1) : $urandom_range(
                           bad_rows[0], count - 1));
      end

      fault = -1;
      fault_row = -1;
      beats_total = 0;
      foreach (rows[r]) begin
        msa_ref_len_t stored;
        beat_t        data        [];
        int           kind;
        int           local_fault;
        code_t        codes       [];
        string        rule;
        string        wanted;
        kind = -1;
        foreach (bad_rows[i]) if (bad_rows[i] == r && kind < 0) kind = kinds[i];
        stored = entry_of(rows[r]);
        data   = rows[r].data;
        wanted = "";
        case (kind)
          FAULT_WIDTH: begin
            // a coded block is needed; a row of plain blocks gets a new one
            while (rows[r].raw_start == 0) rows[r] = random_row(blocks, STYLE_SMALL);
            stored = entry_of(rows[r]);
            data   = rows[r].data;
            begin
              int k;
              k = $urandom_range(0, rows[r].raw_start - 1);
              put_field(data, rows[r].field_at[k], FIELD_BITS, $urandom_range(MAX_FIELD + 1, 31));
            end
            wanted = "width field";
          end
          FAULT_MORE_BEATS: begin
            while (rows[r].beats < 2) rows[r] = random_row(blocks, STYLE_LARGE);
            stored = entry_of(rows[r]);
            stored.beats = MSA_REF_BEATS_W'($urandom_range(1, rows[r].beats - 1));
            data = new[stored.beats] (rows[r].data);
            wanted = "more beats";
          end
          FAULT_UNUSED_BEAT: begin
            while (rows[r].beats >= blocks) rows[r] = random_row(blocks, STYLE_SMALL);
            stored = entry_of(rows[r]);
            stored.beats = MSA_REF_BEATS_W'($urandom_range(rows[r].beats + 1, blocks));
            data = new[stored.beats] (rows[r].data);
            for (int j = rows[r].beats; j < stored.beats; j++) data[j] = {4{$urandom}};
            wanted = "unused beat";
          end
          FAULT_LENGTH_ZERO: begin
            stored.beats = '0;
            data = new[0];
            wanted = "table entry";
          end
          FAULT_LENGTH_ABOVE: begin
            stored.beats = MSA_REF_BEATS_W'($urandom_range(blocks + 1, ENTRY_MAX));
            wanted = "table entry";
          end
          FAULT_RAW_ABOVE: begin
            stored.raw_start = MSA_REF_BEATS_W'($urandom_range(blocks + 1, ENTRY_MAX));
            wanted = "table entry";
          end
          default: ;
        endcase
        local_fault = decode_row(data, stored, blocks, codes, rule);
        check(rule == wanted, $sformatf("row %0d built for '%s' breaks '%s'", r, wanted, rule));
        begin
          int    model_fault;
          string model_rule;
          model_fault = model_decode(data, stored, blocks, codes, model_rule);
          check(model_fault == local_fault && model_rule == rule,
                $sformatf("row %0d: model finds '%s' at pixel %0d, testbench '%s' at %0d", r,
                model_rule, model_fault, rule, local_fault));
        end
        if (local_fault >= 0 && fault < 0) begin
          fault = BLOCK * blocks * r + local_fault;
          fault_row = r;
        end
        foreach (data[j]) dec_beat_q.push_back(data[j]);
        dec_entry_q.push_back(stored);
        foreach (rows[r].codes[i]) dec_expect.push_back(rows[r].codes[i]);
        beats_total += data.size();
      end
      $display("frame %0d: B %0d, %0d rows, fault %0s in row %0d, first bad code %0d", f, blocks,
               count, kinds[0].name(), fault_row, fault);
      decode_frame(blocks, rows.size(), beats_total, fault, fault_row, -1, 1'b0);

      rows.delete();
      for (int r = 0; r < 3; r++) begin
        rows.push_back(random_row(blocks, style_e'($urandom_range(0, STYLE_COUNT - 1))));
      end
      decode_rows(blocks, rows, 1'b0);
    end
  endtask

  // stop in mid-row, at a row boundary, before the first code and with the queues full
  task automatic test_stop();
    for (int f = 0; f < frames; f++) begin
      int       blocks;
      int       count;
      int       stop_at;
      int       saved_ready_low;
      coded_row rows            [$];
      blocks = random_blocks();
      count  = $urandom_range(2, min_int(6, 1 + 12_000 / (BLOCK * blocks)));
      for (int r = 0; r < count; r++) begin
        rows.push_back(random_row(blocks, style_e'($urandom_range(0, STYLE_COUNT - 1))));
      end
      case (f % 4)
        0: stop_at = $urandom_range(1, BLOCK * blocks * count - 1);
        1: stop_at = BLOCK * blocks * $urandom_range(1, count - 1);
        2: stop_at = 0;
        default:
        stop_at = $urandom_range(1, min_int(BLOCK * blocks * count - 1, 2 * BLOCK * blocks));
      endcase
      $display("frame %0d: B %0d, %0d rows, stop after %0d codes", f, blocks, count, stop_at);
      saved_ready_low = ready_low;
      if (f % 4 == 3) ready_low = 80;
      decode_rows(blocks, rows, chance(50), stop_at);
      ready_low = saved_ready_low;

      rows.delete();
      for (int r = 0; r < 3; r++) begin
        rows.push_back(random_row(blocks, style_e'($urandom_range(0, STYLE_COUNT - 1))));
      end
      decode_rows(blocks, rows, 1'b0);
    end
  endtask

  function automatic string missing_offsets();
    string text;
    text = "";
    for (int b = 0; b < BEAT_BITS; b++) if (!offset_hit[b]) text = {text, $sformatf(" %0d", b)};
    return text;
  endfunction

  initial begin
    int offsets;
    int widths_0;
    int widths_k;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("frames=%d", frames)) frames = 8;
    if (!$value$plusargs("rows=%d", rows_option)) rows_option = 0;
    if (!$value$plusargs("blocks=%d", blocks_option)) blocks_option = 0;
    if (!$value$plusargs("in_gap=%d", in_gap)) in_gap = 0;
    if (!$value$plusargs("row_gap=%d", row_gap)) row_gap = 0;
    if (!$value$plusargs("beat_gap=%d", beat_gap)) beat_gap = 0;
    if (!$value$plusargs("entry_gap=%d", entry_gap)) entry_gap = 0;
    if (!$value$plusargs("ready_low=%d", ready_low)) ready_low = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 5_000_000;
    if (!$value$plusargs("fault=%s", fault_option)) fault_option = "any";
    sequential = $test$plusargs("sequential");
    feed_model = $test$plusargs("feed_model");

    cycle = 0;
    errors = 0;
    checks = 0;
    enc_active = 1'b0;
    enc_link = 1'b0;
    dec_active = 1'b0;
    dec_feed = 1'b0;
    dec_stop_cycle = -1;
    enc_start = 1'b0;
    enc_blocks = '0;
    in_valid = 1'b0;
    in_code = 'x;
    in_row_end = 'x;
    dec_start = 1'b0;
    dec_blocks = '0;
    dec_stop = 1'b0;
    dec_entry_valid = 1'b0;
    dec_entry = 'x;
    dec_beat_valid = 1'b0;
    dec_beat_data = 'x;
    code_ready = 1'b0;

    // asynchronous reset before the first clock
    in_reset = 1'b1;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    check(beat_valid === 1'b0 && entry_valid === 1'b0 && give_back === 1'b0 && enc_busy === 1'b0,
          "encoder outputs not idle in reset");
    check(code_valid === 1'b0 && fmt_error === 1'b0 && dec_busy === 1'b0,
          "decoder outputs not idle in reset");
    rst_n = 1'b1;
    @(negedge clk);
    in_reset = 1'b0;
    repeat (2) @(negedge clk);

    case (test_name)
      "random": test_random();
      "widths": test_widths();
      "raw": test_raw_start();
      "offsets": test_offsets();
      "fit": test_fit();
      "rate": test_rate();
      "noncanonical": test_noncanonical();
      "overfull": test_overfull();
      "errors": test_errors();
      "stop": test_stop();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (QUIET_CLOCKS) @(negedge clk);
    check(enc_busy === 1'b0, "encoder busy at the end");
    $display("decoder busy at the end: %b, entries and beats taken after stop %0d and %0d",
             dec_busy, dropped_entries, dropped_beats);

    offsets  = 0;
    widths_0 = 0;
    widths_k = 0;
    foreach (offset_hit[b]) offsets += offset_hit[b];
    foreach (width_hit_0[n]) widths_0 += width_hit_0[n];
    foreach (width_hit_k[n]) widths_k += width_hit_k[n];
    $display("frames encoded %0d, rows encoded %0d, give-backs %0d", frames_encoded, rows_encoded,
             give_backs);
    $display("frames decoded %0d, clean rows decoded %0d, codes %0d", frames_decoded, rows_decoded,
             codes_decoded);
    if (rows_encoded > 0) begin
      $display("row end offsets reached %0d of %0d, missing:%s", offsets, BEAT_BITS,
               missing_offsets());
      $display("widths reached: block 0 %0d of 17 (16 as plain), later blocks %0d of 17", widths_0,
               widths_k);
      $display("raw start: 0 in %0d rows, 1 in %0d, middle %0d, B - 1 %0d, none %0d", raw_zero,
               raw_one, raw_middle, raw_last, raw_none);
      $display(
          "rows with a coded block ending on its beat's last bit %0d, raw start one bit over %0d",
          exact_fits, one_over);
    end
    if (checks == 0) fail("nothing was checked");
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
