module tb_refdma_enc;
  import msa_pkg::*;

  localparam int unsigned BEAT_BITS = MSA_AXI_DATA_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned watchdog_cycles;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors < 30) $error("%s", message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // device
  logic                               start = 1'b0;
  logic         [MSA_REF_BEATS_W-1:0] blocks = '0;
  logic                               in_valid = 1'b0;
  logic         [ MSA_REF_CODE_W-1:0] in_code = '0;
  logic                               in_row_end = 1'b0;
  logic                               beat_valid;
  logic         [ MSA_AXI_DATA_W-1:0] beat_data;
  logic                               beat_row_end;
  logic                               give_back;
  logic                               entry_valid;
  msa_ref_len_t                       entry;
  logic                               busy;

  msa_refdma_enc dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .blocks      (blocks),
      .in_valid    (in_valid),
      .in_code     (in_code),
      .in_row_end  (in_row_end),
      .beat_valid  (beat_valid),
      .beat_data   (beat_data),
      .beat_row_end(beat_row_end),
      .give_back   (give_back),
      .entry_valid (entry_valid),
      .entry       (entry),
      .busy        (busy)
  );

  // row format model, written from the specification's row format and flow control
  typedef struct {
    int unsigned width;
    bit          coded;
    int unsigned give;
    bit          last;
    int unsigned row;
    int unsigned row_gives;
  } block_m;

  typedef struct {
    logic [BEAT_BITS-1:0] data;
    bit                   row_end;
    int unsigned          row;
  } beat_m;

  typedef struct {
    int unsigned raw_start;
    int unsigned beats;
    int unsigned blocks;
    int unsigned row;
  } row_m;

  beat_m beat_queue[$];
  block_m block_queue[$];
  row_m row_queue[$];

  int unsigned rows_sent = 0;
  int unsigned rows_raw = 0;
  int unsigned rows_partly_raw = 0;
  int unsigned rows_last_raw = 0;
  int unsigned rows_coded = 0;
  int unsigned beats_expected = 0;
  int unsigned gives_expected = 0;
  int unsigned widths_seen[17];

  function automatic int unsigned bit_length(int unsigned value);
    int unsigned length = 0;
    for (int b = 0; b < 32; b++) if (value[b]) length = b + 1;
    return length;
  endfunction

  function automatic int unsigned mapped(int unsigned code, int unsigned left);
    int signed error;
    error = int'((code - left) & 16'hFFFF);
    if (error >= 32768) error -= 65536;
    return error >= 0 ? 2 * error : -2 * error - 1;
  endfunction

  function automatic int unsigned ceil_beats(int unsigned bits);
    return (bits + BEAT_BITS - 1) / BEAT_BITS;
  endfunction

  function automatic void model_row(int unsigned row, ref int unsigned codes[$]);
    bit stream[$];
    int unsigned count;
    int unsigned row_blocks;
    int unsigned length;
    int unsigned raw_start;
    int unsigned held;
    bit plain;
    beat_m beat;
    row_m summary;

    count = codes.size();
    row_blocks = count / MSA_REF_BLOCK;
    length = 0;
    plain = 1'b0;
    raw_start = row_blocks;
    held = 0;
    for (int unsigned k = 0; k < row_blocks; k++) begin
      int unsigned width;
      int unsigned size;
      int unsigned keep;
      int unsigned first;
      block_m block;
      width = 0;
      first = k == 0 ? 2 : 0;
      for (int unsigned j = first; j < MSA_REF_BLOCK; j++) begin
        int unsigned i;
        i = MSA_REF_BLOCK * k + j;
        if (bit_length(mapped(codes[i], codes[i-2])) > width)
          width = bit_length(mapped(codes[i], codes[i-2]));
      end
      size = k == 0 ? 5 + 32 + 6 * width : 5 + 8 * width;
      block.width = width;
      if (!plain && length + size <= BEAT_BITS * (k + 1)) begin
        block.coded = 1'b1;
        for (int b = 0; b < 5; b++) stream.push_back(width[b]);
        for (int unsigned j = 0; j < MSA_REF_BLOCK; j++) begin
          int unsigned i;
          i = MSA_REF_BLOCK * k + j;
          if (j < first) begin
            for (int b = 0; b < 16; b++) stream.push_back(codes[i][b]);
          end else begin
            int unsigned value;
            value = mapped(codes[i], codes[i-2]);
            for (int b = 0; b < int'(width); b++) stream.push_back(value[b]);
          end
        end
        length += size;
      end else begin
        block.coded = 1'b0;
        if (!plain) raw_start = k;
        plain = 1'b1;
        for (int unsigned j = 0; j < MSA_REF_BLOCK; j++)
        for (int b = 0; b < 16; b++) stream.push_back(codes[MSA_REF_BLOCK*k+j][b]);
        length += BEAT_BITS;
      end
      if (stream.size() != length)
        fail($sformatf("model: stream %0d bits, length %0d", stream.size(), length));
      // H(k) = min(k + 1, ceil((P + 5 (B - 1 - k)) / 128)); the row held H(k - 1) + 1 before it
      keep = ceil_beats(length + 5 * (row_blocks - 1 - k));
      if (keep > k + 1) keep = k + 1;
      if (keep + 1 < held + 1 || keep > held + 1)
        fail($sformatf("model: hold %0d after %0d at block %0d", keep, held, k));
      block.give = held + 1 - keep;
      gives_expected += block.give;
      held = keep;
      widths_seen[width]++;
      block.last = k + 1 == row_blocks;
      block.row  = row;
      block_queue.push_back(block);
    end
    // B - L beats go back over the row
    for (int unsigned k = 0; k < row_blocks; k++)
    block_queue[block_queue.size()-1-k].row_gives = row_blocks - ceil_beats(length);

    if (held != ceil_beats(length))
      fail($sformatf("model: final hold %0d, length %0d", held, length));
    while (stream.size() % BEAT_BITS != 0) stream.push_back(1'b0);
    for (int unsigned n = 0; n < stream.size() / BEAT_BITS; n++) begin
      for (int b = 0; b < BEAT_BITS; b++) beat.data[b] = stream[n*BEAT_BITS+b];
      beat.row_end = n + 1 == stream.size() / BEAT_BITS;
      beat.row = row;
      beat_queue.push_back(beat);
      beats_expected++;
    end
    summary.raw_start = raw_start;
    summary.beats = ceil_beats(length);
    summary.blocks = row_blocks;
    summary.row = row;
    row_queue.push_back(summary);
    if (raw_start == 0) rows_raw++;
    else if (raw_start == row_blocks) rows_coded++;
    else rows_partly_raw++;
    if (raw_start + 1 == row_blocks) rows_last_raw++;
  endfunction

  // row patterns
  typedef enum int unsigned {
    ROW_FLAT,
    ROW_RAMP,
    ROW_RANDOM,
    ROW_NOISY,
    ROW_MIXED,
    ROW_LAST_RAW,
    ROW_KINDS
  } row_kind_e;

  function automatic int unsigned noise(int unsigned bits);
    int unsigned span;
    if (bits == 0) return 0;
    span = 1 << (bits - 1);
    return $urandom_range(2 * span - 1) - span;
  endfunction

  // one residual of exactly the given bit length, as a code difference
  function automatic int unsigned step_of_length(int unsigned bits);
    int unsigned value;
    if (bits == 0) return 0;
    value = (1 << (bits - 1)) | ($urandom & ((1 << (bits - 1)) - 1));
    // u even is a rise of u / 2, u odd a fall of (u + 1) / 2
    return value[0] ? (65536 - (value + 1) / 2) : value / 2;
  endfunction

  function automatic void make_row(row_kind_e kind, int unsigned width, ref int unsigned codes[$]);
    int unsigned base;
    int unsigned slope;
    int unsigned bits;
    codes.delete();
    base = $urandom_range(65535);
    case (kind)
      ROW_FLAT:   for (int unsigned i = 0; i < width; i++) codes.push_back(base);
      ROW_RAMP: begin
        slope = $urandom_range(1) ? $urandom_range(40) : $urandom_range(65535);
        for (int unsigned i = 0; i < width; i++)
        codes.push_back((base + slope * (i / 2)) & 16'hFFFF);
      end
      ROW_RANDOM: for (int unsigned i = 0; i < width; i++) codes.push_back($urandom_range(65535));
      ROW_NOISY: begin
        bits = $urandom_range(16);
        for (int unsigned i = 0; i < width; i++) codes.push_back((base + noise(bits)) & 16'hFFFF);
      end
      ROW_MIXED: begin
        int unsigned i;
        i = 0;
        while (i < width) begin
          int unsigned run;
          int unsigned pick;
          run   = $urandom_range(1, 64);
          pick  = $urandom_range(3);
          bits  = $urandom_range(16);
          slope = $urandom_range(20);
          for (int unsigned j = 0; j < run && i < width; j++, i++) begin
            case (pick)
              0: codes.push_back(base);
              1: codes.push_back((base + slope * j) & 16'hFFFF);
              2: codes.push_back((base + noise(bits)) & 16'hFFFF);
              default: codes.push_back($urandom_range(65535));
            endcase
          end
        end
      end
      default: begin
        // Block 0 at width 15 takes 127 bits. Later blocks at width 16 take 133 bits and at 15
        // take 125, so choosing 16 only while the spare bits allow it keeps the spare between
        // 128 and 135, and the last block, always at 16, goes plain whenever the spare ends
        // below 133 (always for rows of two and three blocks).
        int unsigned blocks_in_row;
        int unsigned spare;
        int unsigned target;
        blocks_in_row = width / MSA_REF_BLOCK;
        spare = 2 * 128 - 127;
        codes.push_back(base);
        codes.push_back($urandom_range(65535));
        for (int unsigned i = 2; i < width; i++) begin
          int unsigned k;
          k = i / MSA_REF_BLOCK;
          if (i % MSA_REF_BLOCK == 0) begin
            target = (k + 1 == blocks_in_row || spare >= 133) ? 16 : 15;
            spare  = spare + 128 - (target == 16 ? 133 : 125);
          end else if (i == 2) target = 15;
          // one residual per block at the target length, the others no longer
          codes.push_back((codes[i-2] + ((i % MSA_REF_BLOCK == 3) ? step_of_length(target
                          ) : step_of_length($urandom_range(target)))) & 16'hFFFF);
        end
      end
    endcase
  endfunction

  // monitor
  int unsigned beats_seen = 0;
  int unsigned blocks_seen = 0;
  int unsigned entries_seen = 0;
  int unsigned gives_seen = 0;
  int unsigned row_gives = 0;
  bit give_check = 1'b0;
  block_m give_block;

  always @(posedge clk) begin
    if (rst_n) begin
      // give-back in the clock after its block is packed, B - L of them per row
      if (give_check) begin
        check(give_back === (give_block.give != 0), $sformatf(
              "row %0d: give_back %b, expected %0d", give_block.row, give_back, give_block.give));
        if (give_block.last) begin
          check(row_gives + 32'(give_back === 1'b1) == give_block.row_gives, $sformatf(
                "row %0d: %0d beats given back, expected B - L = %0d",
                give_block.row,
                row_gives + 32'(give_back === 1'b1),
                give_block.row_gives
                ));
          row_gives = 0;
        end else if (give_back === 1'b1) row_gives++;
      end else check(give_back === 1'b0, "give_back without a packed block");
      if (give_back === 1'b1) gives_seen++;
      give_check <= 1'b0;

      if (dut.block_done === 1'b1) begin
        block_m block;
        blocks_seen++;
        if (block_queue.size() == 0) fail("block packed with none expected");
        else begin
          block = block_queue.pop_front();
          check(dut.block_coded === block.coded, $sformatf(
                "row %0d block coded %b, expected %b", block.row, dut.block_coded, block.coded));
          if (block.coded)
            check(dut.block_width === block.width, $sformatf(
                  "row %0d block width %0d, expected %0d", block.row, dut.block_width, block.width
                  ));
          give_check <= 1'b1;
          give_block <= block;
        end
      end

      if (beat_valid === 1'b1) begin
        beat_m beat;
        beats_seen++;
        if (beat_queue.size() == 0) fail("beat with none expected");
        else begin
          beat = beat_queue.pop_front();
          check(beat_data === beat.data, $sformatf(
                "row %0d beat %0d: %h, expected %h", beat.row, beats_seen - 1, beat_data, beat.data
                ));
          check(beat_row_end === beat.row_end, $sformatf(
                "row %0d: beat_row_end %b, expected %b", beat.row, beat_row_end, beat.row_end));
          check(entry_valid === beat.row_end, $sformatf(
                "row %0d: entry_valid %b with row end %b", beat.row, entry_valid, beat.row_end));
        end
      end else begin
        check(entry_valid === 1'b0, "entry without a beat");
      end

      if (entry_valid === 1'b1) begin
        row_m summary;
        entries_seen++;
        if (row_queue.size() == 0) fail("entry with no row expected");
        else begin
          summary = row_queue.pop_front();
          check(
              entry.beats === summary.beats[MSA_REF_BEATS_W-1:0] &&
                entry.raw_start === summary.raw_start[MSA_REF_BEATS_W-1:0],
              $sformatf(
              "row %0d: entry raw start %0d beats %0d, expected %0d and %0d",
              summary.row,
              entry.raw_start,
              entry.beats,
              summary.raw_start,
              summary.beats
              ));
        end
      end
    end
  end

  // driver
  int unsigned gap_percent = 20;
  int unsigned row_gap_max = 10;

  task automatic drive_row(ref int unsigned codes[$]);
    for (int unsigned i = 0; i < codes.size(); i++) begin
      while ($urandom_range(
          99
      ) < gap_percent) begin
        @(posedge clk);
        in_valid   <= 1'b0;
        in_code    <= 16'($urandom);
        in_row_end <= 1'($urandom);
      end
      @(posedge clk);
      in_valid   <= 1'b1;
      in_code    <= 16'(codes[i]);
      in_row_end <= i + 1 == codes.size();
    end
    @(posedge clk);
    in_valid   <= 1'b0;
    in_row_end <= 1'b0;
    repeat ($urandom_range(row_gap_max)) @(posedge clk);
  endtask

  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    while (busy !== 1'b0 || beat_queue.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) begin
        fail("encoder stays busy after its last row");
        break;
      end
    end
    repeat (3) @(posedge clk);
  endtask

  int unsigned frames = 3;
  int unsigned rows = 8;
  int unsigned width_option = 0;
  string pattern = "all";
  int unsigned expect_last_raw = 0;

  function automatic row_kind_e pick_kind();
    case (pattern)
      "flat": return ROW_FLAT;
      "ramp": return ROW_RAMP;
      "random": return ROW_RANDOM;
      "noisy": return ROW_NOISY;
      "mixed": return ROW_MIXED;
      "last_raw": return ROW_LAST_RAW;
      default: return row_kind_e'($urandom_range(ROW_KINDS - 1));
    endcase
  endfunction

  function automatic int unsigned pick_width();
    int unsigned choice;
    if (width_option != 0) return width_option;
    choice = $urandom_range(9);
    case (choice)
      0: return 8;
      1: return 16;
      2: return 24;
      3: return 3840;
      4: return 3832;
      default: return MSA_REF_BLOCK * $urandom_range(1, 160);
    endcase
  endfunction

  initial begin
    int unsigned codes[$];
    int unsigned width;
    int unsigned row_number;

    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 4_000_000;
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("rows=%d", rows));
    void'($value$plusargs("width=%d", width_option));
    void'($value$plusargs("gap_percent=%d", gap_percent));
    void'($value$plusargs("row_gap_max=%d", row_gap_max));
    void'($value$plusargs("pattern=%s", pattern));
    void'($value$plusargs("expect_last_raw=%d", expect_last_raw));

    repeat (4) @(posedge clk);
    check(beat_valid === 1'b0 && give_back === 1'b0 && entry_valid === 1'b0 && busy === 1'b0,
          "outputs not idle in reset");
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    row_number = 0;
    for (int unsigned frame = 0; frame < frames; frame++) begin
      width = pick_width();
      @(posedge clk);
      blocks <= MSA_REF_BEATS_W'(width / MSA_REF_BLOCK);
      start  <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      repeat ($urandom_range(1, 4)) @(posedge clk);
      for (int unsigned r = 0; r < rows; r++) begin
        row_kind_e kind;
        kind = pick_kind();
        make_row(kind, width, codes);
        model_row(row_number, codes);
        rows_sent++;
        row_number++;
        drive_row(codes);
      end
      wait_idle();
      // every block's give-back is out, so the frame's count must match the model's
      check(block_queue.size() == 0 && row_queue.size() == 0, $sformatf(
            "frame %0d: %0d blocks and %0d rows not packed",
            frame,
            block_queue.size(),
            row_queue.size()
            ));
    end

    wait_idle();
    check(gives_seen == gives_expected, $sformatf(
          "give-backs %0d, expected %0d", gives_seen, gives_expected));
    check(beats_seen == beats_expected, $sformatf(
          "beats %0d, expected %0d", beats_seen, beats_expected));
    check(entries_seen == rows_sent, $sformatf("entries %0d, rows %0d", entries_seen, rows_sent));
    $display("rows %0d (coded %0d, raw from block 0 %0d, raw later %0d, last block raw %0d)",
             rows_sent, rows_coded, rows_raw, rows_partly_raw, rows_last_raw);
    $display("blocks %0d, beats %0d, give-backs %0d", blocks_seen, beats_seen, gives_seen);
    $write("block widths:");
    for (int n = 0; n <= 16; n++) $write(" %0d", widths_seen[n]);
    $write("\n");
    if (rows_sent == 0 || beats_seen == 0) fail("nothing was checked");
    check(rows_last_raw >= expect_last_raw, $sformatf(
          "%0d rows with a plain last block, expected %0d or more", rows_last_raw, expect_last_raw
          ));
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
