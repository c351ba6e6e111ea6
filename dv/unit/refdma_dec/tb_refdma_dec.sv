module tb_refdma_dec;
  import msa_pkg::*;

  localparam int unsigned BEAT_BITS = MSA_AXI_DATA_W;
  localparam int unsigned MAX_BLOCKS = MSA_REF_BLOCKS_PER_ROW;
  localparam int unsigned WATCHDOG_IDLE = 5000;
  // how far ahead of the extractor the parser may find an error, in codes: two blocks and the
  // two codes in flight
  localparam int unsigned EARLY_CODES = 2 * MSA_REF_BLOCK + 2;

  typedef enum int {
    ERR_NONE,
    ERR_ENTRY_ZERO,
    ERR_ENTRY_LONG,
    ERR_ENTRY_RAW,
    ERR_WIDTH,
    ERR_SHORT,
    ERR_UNUSED
  } error_e;

  `include "refdma_dec_codec.svh"

  // ports
  logic                               clk;
  logic                               rst_n;
  logic                               start;
  logic         [MSA_REF_BEATS_W-1:0] blocks;
  logic                               stop;
  logic                               entry_valid;
  msa_ref_len_t                       entry;
  logic                               entry_ready;
  logic                               beat_valid;
  logic         [ MSA_AXI_DATA_W-1:0] beat_data;
  logic                               beat_ready;
  logic                               code_valid;
  logic         [ MSA_REF_CODE_W-1:0] code;
  logic                               code_ready;
  logic                               fmt_error;
  logic                               busy;

  msa_refdma_dec dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .blocks     (blocks),
      .stop       (stop),
      .entry_valid(entry_valid),
      .entry      (entry),
      .entry_ready(entry_ready),
      .beat_valid (beat_valid),
      .beat_data  (beat_data),
      .beat_ready (beat_ready),
      .code_valid (code_valid),
      .code       (code),
      .code_ready (code_ready),
      .fmt_error  (fmt_error),
      .busy       (busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // a second decoder on a clock gated as in the read side, whose outputs must match
  logic                      twin_clk;
  logic                      twin_en;
  logic                      twin_en_latched;
  logic                      twin_entry_ready;
  logic                      twin_beat_ready;
  logic                      twin_code_valid;
  logic [MSA_REF_CODE_W-1:0] twin_code;
  logic                      twin_fmt_error;
  logic                      twin_busy;

  assign twin_en = start | (entry_valid & twin_entry_ready) | (beat_valid & twin_beat_ready) |
      twin_busy;

  always_latch begin
    if (!clk) twin_en_latched = twin_en;
  end

  assign twin_clk = clk & twin_en_latched;

  msa_refdma_dec twin (
      .clk        (twin_clk),
      .rst_n      (rst_n),
      .start      (start),
      .blocks     (blocks),
      .stop       (stop),
      .entry_valid(entry_valid),
      .entry      (entry),
      .entry_ready(twin_entry_ready),
      .beat_valid (beat_valid),
      .beat_data  (beat_data),
      .beat_ready (twin_beat_ready),
      .code_valid (twin_code_valid),
      .code       (twin_code),
      .code_ready (code_ready),
      .fmt_error  (twin_fmt_error),
      .busy       (twin_busy)
  );

  // options
  int unsigned frames;
  int unsigned rows_option;
  int          width_option;
  int          kind_option;
  int unsigned ready_percent;
  int unsigned beat_percent;
  int unsigned entry_percent;
  int unsigned error_percent;
  int          error_option;
  int unsigned stop_percent;
  int unsigned abandon_percent;
  bit          rate_check;
  bit          need_offsets;
  bit          need_widths;
  bit          need_raw_kinds;

  // results
  int unsigned errors;
  int unsigned checks;
  longint      cycle;
  int unsigned rows_total;
  int unsigned codes_total;
  int unsigned bubbles_total;
  int unsigned error_frames;
  int unsigned stop_frames;
  int unsigned abandon_frames;
  bit          offset_seen     [            BEAT_BITS];
  bit          width_seen      [MSA_REF_MAX_WIDTH + 1];
  int unsigned raw_kind_count  [                    3];
  int unsigned exact_rows;
  bit          need_exact;
  int unsigned error_kind_count[       ERR_UNUSED + 1];

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endtask

  // The twin misses a stop pulse in a clock that its gate closes, as the read side would, which
  // holds its stop, so the outputs are compared only until a stop.
  bit     twin_apart;
  longint twin_clocks;
  longint twin_enabled;

  always @(posedge clk) begin
    if (rst_n && !twin_apart) begin
      twin_clocks++;
      if (twin_en_latched) twin_enabled++;
      if (twin_entry_ready !== entry_ready || twin_beat_ready !== beat_ready ||
          twin_code_valid !== code_valid || twin_fmt_error !== fmt_error ||
          (code_valid && twin_code !== code))
        fail($sformatf(
             "gated decoder gives ready %b %b, code %b %04h, error %b, expected %b %b, %b %04h, %b",
             twin_entry_ready,
             twin_beat_ready,
             twin_code_valid,
             twin_code,
             twin_fmt_error,
             entry_ready,
             beat_ready,
             code_valid,
             code,
             fmt_error
             ));
    end
    if (start) twin_apart = 1'b0;
    if (stop) twin_apart = 1'b1;
  end

  // frame under test
  logic         [         15:0] expect_codes[$];
  msa_ref_len_t                 entry_list  [$];
  logic         [BEAT_BITS-1:0] beat_list   [$];
  int                           frame_width;
  int                           frame_rows;
  int                           first_bad;
  int                           early_bound;
  error_e                       frame_error;
  int                           stop_at;
  int                           abandon_at;

  task automatic build_frame();
    int bad_row;
    frame_width = (width_option > 0) ? width_option : 8 * $urandom_range(1, 64);
    if (width_option == 0 && chance(15)) frame_width = 8 * $urandom_range(1, MAX_BLOCKS);
    frame_error = ERR_NONE;
    if (error_option > 0) frame_error = error_e'(error_option);
    else if (chance(error_percent)) frame_error = error_e'($urandom_range(1, ERR_UNUSED));
    // the faults inside a row need a few blocks
    if (frame_error >= ERR_WIDTH && frame_width < 32) frame_width = 32;
    frame_rows  = (rows_option > 0) ? rows_option : $urandom_range(1, 6);
    bad_row     = $urandom_range(0, frame_rows - 1);
    first_bad   = -1;
    early_bound = -1;
    expect_codes.delete();
    entry_list.delete();
    beat_list.delete();

    for (int row = 0; row < frame_rows; row++) begin
      row_kind_e    kind;
      msa_ref_len_t stored;
      int           sent;
      int           row_first;
      error_e       row_error;
      int           aim;
      kind = (kind_option >= 0) ? row_kind_e'(kind_option) :
          row_kind_e'($urandom_range(0, ROW_KINDS - 1));
      if (need_offsets && kind_option < 0 && chance(50)) kind = ROW_AIM;
      row_error = (row == bad_row) ? frame_error : ERR_NONE;
      if ((kind == ROW_EXACT || kind == ROW_AIM) && frame_width > 512) kind = ROW_LOW;
      aim = 0;
      while (aim < BEAT_BITS - 1 && offset_seen[aim]) aim++;
      // some faults need a fitting row, which a few tries usually give
      for (int attempt = 0; attempt < 4000; attempt++) begin
        make_row(frame_width, rows_total + row, kind);
        encode_row();
        // a last block without bits that ends right at a beat end
        if (kind == ROW_EXACT) begin
          if (row_raw_start == frame_width / 8 && row_bits % BEAT_BITS == 0) begin
            if (first_bad < 0 && row_error == ERR_NONE) exact_rows++;
            kind = ROW_LOW;
          end
          if (kind == ROW_EXACT && attempt < 3999) continue;
        end
        // a row that ends at the lowest offset not yet reached
        if (kind == ROW_AIM) begin
          if (row_bits % BEAT_BITS == aim) kind = ROW_LOW;
          else if (attempt < 3999) continue;
        end
        if (row_error == ERR_WIDTH && row_raw_start == 0) kind = ROW_LOW;
        else if (row_error == ERR_SHORT && row_beats < 2) kind = ROW_NOISE;
        else if (row_error == ERR_UNUSED && row_beats + 1 > frame_width / 8) kind = ROW_FLAT;
        else break;
      end
      row_first = expect_codes.size();
      foreach (row_codes[column]) expect_codes.push_back(row_codes[column]);
      stored.beats     = MSA_REF_BEATS_W'(row_beats);
      stored.raw_start = MSA_REF_BEATS_W'(row_raw_start);
      sent             = row_beats;

      if (first_bad < 0) begin
        offset_seen[row_bits%BEAT_BITS] = 1'b1;
        raw_kind_count[(row_raw_start==0)?0 : (row_raw_start==frame_width/8)?2 : 1]++;
        foreach (block_coded[block]) if (block_coded[block]) width_seen[block_width[block]] = 1'b1;
      end

      case (row_error)
        ERR_ENTRY_ZERO: begin
          stored.beats = '0;
          first_bad    = row_first;
          early_bound  = row_first;
        end
        ERR_ENTRY_LONG: begin
          stored.beats = MSA_REF_BEATS_W'(frame_width / 8 + $urandom_range(1, 20));
          first_bad    = row_first;
          early_bound  = row_first;
        end
        ERR_ENTRY_RAW: begin
          stored.raw_start = MSA_REF_BEATS_W'(frame_width / 8 + $urandom_range(1, 20));
          first_bad        = row_first;
          early_bound      = row_first;
        end
        ERR_WIDTH: begin
          if (row_raw_start > 0) begin
            int block;
            logic [4:0] bad_width;
            block = $urandom_range(0, row_raw_start - 1);
            bad_width = 5'($urandom_range(MSA_REF_MAX_WIDTH + 1, 31));
            overwrite_field(block_begin[block], 5, 16'(bad_width));
            first_bad   = row_first + 8 * block;
            early_bound = first_bad;
          end
        end
        ERR_SHORT: begin
          if (row_beats >= 2) begin
            int block;
            stored.beats = MSA_REF_BEATS_W'(row_beats - 1);
            sent         = row_beats - 1;
            block        = 0;
            while (block_finish[block] <= 128 * (row_beats - 1)) block++;
            first_bad   = row_first + 8 * block;
            early_bound = first_bad;
          end
        end
        ERR_UNUSED: begin
          if (row_beats + 1 <= frame_width / 8) begin
            stored.beats = MSA_REF_BEATS_W'(row_beats + 1);
            sent         = row_beats + 1;
            add_random_beat();
            first_bad   = row_first + frame_width - 1;
            early_bound = row_first + frame_width - 8;
          end
        end
        default: ;
      endcase
      entry_list.push_back(stored);
      for (int beat = 0; beat < sent; beat++) beat_list.push_back(row_data[beat]);
    end
    if (first_bad < 0) frame_error = ERR_NONE;
    rows_total += frame_rows;
    stop_at = (frame_error == ERR_NONE && chance(stop_percent)) ?
        $urandom_range(0, expect_codes.size() - 1) : -1;
    abandon_at = (abandon_percent != 0 && frame_error == ERR_NONE && stop_at < 0 &&
                  chance(abandon_percent)) ? $urandom_range(0, expect_codes.size() - 1) : -1;
  endtask

  // drive and check one frame
  int     codes_got;
  int     error_pulses;
  bit     stopped;
  longint idle_cycles;
  int     first_code_cycle;
  int     last_code_cycle;
  int     bubbles;

  task automatic run_frame(input int index);
    build_frame();
    blocks = MSA_REF_BEATS_W'(frame_width / 8);
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start            = 1'b0;

    codes_got        = 0;
    error_pulses     = 0;
    stopped          = 1'b0;
    idle_cycles      = 0;
    first_code_cycle = -1;
    last_code_cycle  = -1;
    bubbles          = 0;

    forever begin
      // inputs for this clock
      entry_valid = entry_list.size() != 0 && (rate_check || chance(entry_percent));
      entry       = entry_valid ? entry_list[0] : msa_ref_len_t'('x);
      beat_valid  = beat_list.size() != 0 && (rate_check || chance(beat_percent));
      beat_data   = beat_valid ? beat_list[0] : 'x;
      code_ready  = rate_check || chance(ready_percent);
      stop        = !stopped && stop_at >= 0 && codes_got >= stop_at && chance(30);
      @(posedge clk);
      cycle++;

      if (entry_valid && entry_ready) void'(entry_list.pop_front());
      if (beat_valid && beat_ready) void'(beat_list.pop_front());
      if (fmt_error) error_pulses++;
      if (code_valid && code_ready) begin
        if (stopped || error_pulses != 0) begin
          fail($sformatf("frame %0d: code %0d given after the decoder stopped", index, codes_got));
        end else if (codes_got >= expect_codes.size()) begin
          fail($sformatf("frame %0d: code beyond the frame", index));
        end else begin
          check(code === expect_codes[codes_got], $sformatf(
                "frame %0d, row %0d, column %0d: code %04h, expected %04h",
                index,
                codes_got / frame_width,
                codes_got % frame_width,
                code,
                expect_codes[codes_got]
                ));
        end
        if (first_code_cycle < 0) first_code_cycle = int'(cycle);
        last_code_cycle = int'(cycle);
        codes_got++;
      end else if (rate_check && first_code_cycle >= 0 && codes_got < expect_codes.size()) begin
        bubbles++;
      end
      if (stop) stopped = 1'b1;

      if (frame_error != ERR_NONE && first_bad >= 0) begin
        check(codes_got <= first_bad, $sformatf(
              "frame %0d: code %0d given although the fault of kind %0d sits at code %0d",
              index,
              codes_got - 1,
              frame_error,
              first_bad
              ));
      end

      // A frame that stops filtering without a read error closes the decoder's clock gate, so the
      // decoder keeps whatever it holds, mid-row, until the next start clears it.
      if (abandon_at >= 0 && codes_got >= abandon_at) break;

      // end of the frame
      if (frame_error == ERR_NONE && !stopped && codes_got == expect_codes.size() &&
          beat_list.size() == 0 && entry_list.size() == 0)
        break;
      if ((frame_error != ERR_NONE || stopped) && (error_pulses != 0 || stopped) &&
          beat_list.size() == 0 && entry_list.size() == 0)
        break;

      if (code_valid || fmt_error || beat_valid && beat_ready || entry_valid && entry_ready) begin
        idle_cycles = 0;
      end else begin
        idle_cycles++;
      end
      if (idle_cycles > WATCHDOG_IDLE) begin
        fail($sformatf(
             "frame %0d: no progress for %0d clocks, %0d of %0d codes, %0d beats left",
             index,
             WATCHDOG_IDLE,
             codes_got,
             expect_codes.size(),
             beat_list.size()
             ));
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    entry_valid = 1'b0;
    beat_valid  = 1'b0;
    stop        = 1'b0;
    code_ready  = abandon_at < 0;
    if (abandon_at >= 0) begin
      abandon_frames++;
      codes_total += codes_got;
      repeat (4) @(negedge clk);
      return;
    end

    // a few clocks for a late error pulse and for the decoder to settle
    repeat (4) begin
      @(posedge clk);
      cycle++;
      if (fmt_error) error_pulses++;
      check(!code_valid, $sformatf("frame %0d: code offered after the frame", index));
      @(negedge clk);
    end

    if (frame_error == ERR_NONE) begin
      check(error_pulses == 0, $sformatf("frame %0d: format error in a clean frame", index));
      if (!stopped) begin
        check(!busy, $sformatf("frame %0d: busy after every code was taken", index));
      end
    end else begin
      error_frames++;
      error_kind_count[frame_error]++;
      check(
          error_pulses == 1, $sformatf(
          "frame %0d: %0d format error pulses for fault kind %0d", index, error_pulses, frame_error
          ));
      check(codes_got + EARLY_CODES >= early_bound, $sformatf(
            "frame %0d: fault kind %0d at code %0d found after only %0d codes",
            index,
            frame_error,
            early_bound,
            codes_got
            ));
      check(beat_ready && entry_ready, $sformatf(
            "frame %0d: not taking beats after the error", index));
    end
    if (stopped) begin
      stop_frames++;
      check(error_pulses == 0, $sformatf("frame %0d: format error after stop", index));
      check(beat_ready && entry_ready, $sformatf("frame %0d: not taking beats after stop", index));
    end
    if (rate_check && frame_error == ERR_NONE && !stopped) begin
      check(bubbles == 0, $sformatf(
            "frame %0d (width %0d): %0d clocks without a code", index, frame_width, bubbles));
      bubbles_total += bubbles;
    end
    codes_total += codes_got;
  endtask

  initial begin
    frames          = 20;
    rows_option     = 0;
    width_option    = 0;
    kind_option     = -1;
    ready_percent   = 80;
    beat_percent    = 70;
    entry_percent   = 70;
    error_percent   = 0;
    error_option    = 0;
    stop_percent    = 0;
    abandon_percent = 0;
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("rows=%d", rows_option));
    void'($value$plusargs("width=%d", width_option));
    void'($value$plusargs("kind=%d", kind_option));
    void'($value$plusargs("ready_percent=%d", ready_percent));
    void'($value$plusargs("beat_percent=%d", beat_percent));
    void'($value$plusargs("entry_percent=%d", entry_percent));
    void'($value$plusargs("error_percent=%d", error_percent));
    void'($value$plusargs("error=%d", error_option));
    void'($value$plusargs("stop_percent=%d", stop_percent));
    void'($value$plusargs("abandon_percent=%d", abandon_percent));
    rate_check     = $test$plusargs("rate_check");
    need_offsets   = $test$plusargs("need_offsets");
    need_widths    = $test$plusargs("need_widths");
    need_raw_kinds = $test$plusargs("need_raw_kinds");
    need_exact     = $test$plusargs("need_exact");
    exact_rows     = 0;

    errors         = 0;
    checks         = 0;
    cycle          = 0;
    rows_total     = 0;
    codes_total    = 0;
    bubbles_total  = 0;
    error_frames   = 0;
    stop_frames    = 0;
    abandon_frames = 0;
    foreach (offset_seen[offset]) offset_seen[offset] = 1'b0;
    foreach (width_seen[width]) width_seen[width] = 1'b0;
    foreach (raw_kind_count[kind]) raw_kind_count[kind] = 0;
    foreach (error_kind_count[kind]) error_kind_count[kind] = 0;

    start       = 1'b0;
    stop        = 1'b0;
    blocks      = '0;
    entry_valid = 1'b0;
    entry       = '0;
    beat_valid  = 1'b0;
    beat_data   = '0;
    code_ready  = 1'b1;
    // a falling edge on the reset, so that the asynchronous reset acts before the first clock
    rst_n       = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    check(!code_valid && !fmt_error && !busy, "outputs not idle in reset");
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int index = 0; index < frames; index++) run_frame(index);

    begin
      int offsets;
      int widths;
      offsets = 0;
      widths  = 0;
      foreach (offset_seen[offset]) offsets += int'(offset_seen[offset]);
      foreach (width_seen[width]) widths += int'(width_seen[width]);
      $display("frames %0d, rows %0d, codes %0d, error frames %0d, stopped frames %0d", frames,
               rows_total, codes_total, error_frames, stop_frames);
      $display("row end offsets seen %0d of %0d, coded widths seen %0d of %0d", offsets, BEAT_BITS,
               widths, MSA_REF_MAX_WIDTH + 1);
      $display("rows with raw start 0 %0d, inside %0d, none %0d", raw_kind_count[0],
               raw_kind_count[1], raw_kind_count[2]);
      $display(
          "fault kinds: entry zero %0d, entry long %0d, entry raw %0d, width %0d, short %0d, unused %0d",
          error_kind_count[ERR_ENTRY_ZERO], error_kind_count[ERR_ENTRY_LONG],
          error_kind_count[ERR_ENTRY_RAW], error_kind_count[ERR_WIDTH],
          error_kind_count[ERR_SHORT], error_kind_count[ERR_UNUSED]);
      if (need_offsets) check(offsets == BEAT_BITS, "not every row end offset was reached");
      if (need_widths) check(widths == MSA_REF_MAX_WIDTH + 1, "not every block width was reached");
      if (need_raw_kinds) begin
        check(raw_kind_count[0] != 0 && raw_kind_count[1] != 0 && raw_kind_count[2] != 0,
              "not every kind of raw start was reached");
      end
      $display("rows ending at a beat end after a block without bits %0d", exact_rows);
      if (need_exact)
        check(exact_rows != 0, "no row ended at a beat end after a block without bits");
      if (error_option > 0) check(error_frames == frames, "a frame could not take its fault");
      if (stop_percent != 0) check(stop_frames != 0, "no frame was stopped");
      $display("frames left mid-row without a stop %0d", abandon_frames);
      $display("gated decoder: clock enabled in %0d of %0d clocks compared", twin_enabled,
               twin_clocks);
      check(twin_clocks != 0, "the gated decoder was never compared");
      if (abandon_percent != 0) check(abandon_frames != 0, "no frame was left mid-row");
    end
    if (codes_total == 0 || checks == 0) fail("nothing was checked");
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
