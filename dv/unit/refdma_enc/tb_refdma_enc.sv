module tb_refdma_enc;
  import msa_pkg::*;

  localparam int unsigned BEAT_BITS = MSA_AXI_DATA_W;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned watchdog_cycles;

  always #5 clk = ~clk;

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
  logic                               active;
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
      .active      (active),
      .busy        (busy)
  );

  `include "refdma_enc_model.svh"

  // a clock with nothing in flight and no code in leaves the encoder idle, so it may be gated
  logic idle_q = 1'b0;
  logic busy_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      check(!active || busy, "active without busy");
      if (idle_q)
        check(active === 1'b0 && beat_valid === 1'b0 && give_back === 1'b0 && busy === busy_q,
              "encoder moved in a clock with no work");
    end
    idle_q <= rst_n && !active && !start && !in_valid;
    busy_q <= busy;
  end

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

  // corners of the packer
  int unsigned exact_ends = 0;
  int unsigned wrapped_tails = 0;
  int unsigned tails_meeting_fields = 0;
  int unsigned early_last_fields = 0;
  int unsigned ring_most = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.full_beat && dut.shift_row_last_q && dut.shift_exact_q) exact_ends++;
      if (dut.full_beat && dut.shift_row_last_q && !dut.shift_exact_q) wrapped_tails++;
      if (dut.flush_q && dut.shift_valid_q) tails_meeting_fields++;
      if (dut.pack_valid_q && dut.pack_row_last_q && !dut.pack_block_end_q) early_last_fields++;
      if (dut.ring_count_q > ring_most) ring_most = dut.ring_count_q;
    end
  end

  // driver
  int unsigned gap_percent = 20;
  int unsigned row_gap_max = 10;

  task automatic drive_row(ref int unsigned codes[$], input int cut = -1);
    for (int unsigned i = 0; i < codes.size(); i++) begin
      if (i == cut) begin
        core_reset();
        return;
      end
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

  // core reset in the middle of a row: everything in flight is lost, and the encoder must be
  // quiet in reset and come out of it with no trace of the cut row
  int unsigned resets_done = 0;

  task automatic core_reset();
    @(posedge clk);
    in_valid   <= 1'b0;
    in_row_end <= 1'b0;
    rst_n      <= 1'b0;
    @(posedge clk);
    give_check <= 1'b0;
    repeat (3) @(posedge clk);
    check(beat_valid === 1'b0 && give_back === 1'b0 && entry_valid === 1'b0 && busy === 1'b0,
          "outputs not idle in a core reset");
    beat_queue.delete();
    block_queue.delete();
    row_queue.delete();
    row_gives       = 0;
    beats_expected  = beats_seen;
    gives_expected  = gives_seen;
    rows_sent       = entries_seen;
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    check(busy === 1'b0 && beat_valid === 1'b0, "encoder busy after a core reset");
    resets_done++;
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

  int unsigned reset_rows = 0;
  int unsigned frames = 3;
  int unsigned rows = 8;
  int unsigned width_option = 0;
  string pattern = "all";
  int unsigned expect_last_raw = 0;
  bit expect_corners = 1'b0;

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

  task automatic start_frame(int unsigned width);
    @(posedge clk);
    blocks <= MSA_REF_BEATS_W'(width / MSA_REF_BLOCK);
    start  <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat ($urandom_range(1, 4)) @(posedge clk);
  endtask

  // directed rows
  // Their layout, raw start, length and give-backs are worked out by hand from the row format,
  // and the model's expectations are checked against them before the row is driven.
  int unsigned directed_rows = 0;
  int unsigned row_number_directed = 0;

  // a row whose block k has exactly width[k], by one residual of that length per block
  function automatic void width_row(input int unsigned widths[$], ref int unsigned codes[$]);
    codes.delete();
    codes.push_back(16'h3A5C);
    codes.push_back(16'hC3A5);
    for (int unsigned i = 2; i < MSA_REF_BLOCK * widths.size(); i++) begin
      int unsigned n;
      int unsigned step;
      n = widths[i/MSA_REF_BLOCK];
      step = 0;
      if (i == ((i < MSA_REF_BLOCK) ? 2 : MSA_REF_BLOCK * (i / MSA_REF_BLOCK)) && n != 0)
        step = (n == 1) ? 16'hFFFF : 1 << (n - 2);
      codes.push_back((codes[i-2] + step) & 16'hFFFF);
    end
  endfunction

  task automatic directed_row(string name, ref int unsigned codes[$], input int unsigned raw_start,
                              input int unsigned beats, input int unsigned gives[$],
                              input logic [BEAT_BITS-1:0] first_beat = 'x);
    int unsigned first_block;
    int unsigned first_beat_index;
    first_block = block_queue.size();
    first_beat_index = beat_queue.size();
    model_row(row_number_directed, codes);
    row_number_directed++;
    check(row_queue[$].raw_start == raw_start && row_queue[$].beats == beats, $sformatf(
          "%s: model gives raw start %0d and %0d beats, the row format %0d and %0d", name,
          row_queue[$].raw_start, row_queue[$].beats, raw_start, beats));
    check(block_queue.size() - first_block == gives.size(), $sformatf(
          "%s: %0d blocks", name, block_queue.size() - first_block));
    foreach (gives[k])
      check(block_queue[first_block+k].give == gives[k], $sformatf(
            "%s: model gives back %0d beats at block %0d, the row format %0d", name,
            block_queue[first_block+k].give, k, gives[k]));
    if (!$isunknown(first_beat))
      check(beat_queue[first_beat_index].data === first_beat, $sformatf(
            "%s: model beat 0 is %h, the row format %h", name, beat_queue[first_beat_index].data,
            first_beat));
    rows_sent++;
    directed_rows++;
    start_frame(codes.size());
    drive_row(codes);
    wait_idle();
  endtask

  task automatic run_directed(inout int unsigned row_number);
    int unsigned codes[$];
    int unsigned gives[$];

    // one flat block: width 0, then c(0) and c(1), padded
    codes = '{8{16'h1234}};
    gives = '{0};
    directed_row("flat W=8", codes, 1, 1, gives, 128'h246824680);

    // width 2 from a fold of -1 (u = 1) and of +1 (u = 2), then a block of width 0
    codes = '{16'h0010, 16'h0020, 16'h000F, 16'h0021, 16'h000F, 16'h0021, 16'h000F, 16'h0021,
              16'h000F, 16'h0021, 16'h000F, 16'h0021, 16'h000F, 16'h0021, 16'h000F, 16'h0021};
    gives = '{0, 1};
    directed_row("signs W=16", codes, 2, 1, gives, 128'h12004000202);

    // block 0 at width 15 takes 127 bits and is coded
    codes = '{16'h0000, 16'h1111, 16'h2000, 16'h1111, 16'h2000, 16'h1111, 16'h2000, 16'h1111};
    gives = '{0};
    directed_row("width 15 W=8", codes, 1, 1, gives, 128'h800022220000f);

    // block 0 at width 16 takes 133 bits, so the row is plain and stored as uncompressed
    codes = '{16'h0000, 16'h1111, 16'h4000, 16'h1111, 16'h4000, 16'h1111, 16'h4000, 16'h1111};
    gives = '{0};
    directed_row("width 16 W=8", codes, 0, 1, gives, 128'h11114000111140001111400011110000);

    // three flat blocks: 37, 42 and 47 bits, one beat kept, a beat back at blocks 1 and 2
    codes = '{16'hABCD, 16'h5555, 16'hABCD, 16'h5555, 16'hABCD, 16'h5555, 16'hABCD, 16'h5555,
              16'hABCD, 16'h5555, 16'hABCD, 16'h5555, 16'hABCD, 16'h5555, 16'hABCD, 16'h5555,
              16'hABCD, 16'h5555, 16'hABCD, 16'h5555, 16'hABCD, 16'h5555, 16'hABCD, 16'h5555};
    gives = '{0, 1, 1};
    directed_row("flat W=24", codes, 3, 1, gives, 128'haaab579a0);

    // widths 14, 15, 16, 16: 121, 246, 379 and 512 bits, block 3 ends exactly on its own beat
    width_row('{14, 15, 16, 16}, codes);
    gives = '{0, 0, 0, 0};
    directed_row("exact fit W=32", codes, 4, 4, gives);

    // widths 13, 16, 16, 16: 115, 248, 381, and block 3 would end at 514, so it is plain
    width_row('{13, 16, 16, 16}, codes);
    gives = '{0, 0, 0, 0};
    directed_row("two bits over W=32", codes, 3, 4, gives);

    // flat W=3840: P + 5 (B - 1 - k) is 2,432 = 19 x 128 at every block, so H is k + 1 up
    // to block 18 and 19 from there on, with a beat back at each of blocks 19 to 479
    codes.delete();
    for (int unsigned i = 0; i < 3840; i++) codes.push_back(16'h0800);
    gives.delete();
    for (int unsigned k = 0; k < 480; k++) gives.push_back(k >= 19 ? 1 : 0);
    directed_row("flat W=3840", codes, 480, 19, gives);

    row_number = row_number_directed;
  endtask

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
    void'($value$plusargs("reset_rows=%d", reset_rows));
    expect_corners = $test$plusargs("expect_corners");

    // a falling edge on the reset, so that the asynchronous reset acts before the first clock
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    check(beat_valid === 1'b0 && give_back === 1'b0 && entry_valid === 1'b0 && busy === 1'b0,
          "outputs not idle in reset");
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    row_number = 0;
    if (pattern == "directed") run_directed(row_number);
    for (int unsigned frame = 0; frame < frames; frame++) begin
      width = pick_width();
      start_frame(width);
      for (int unsigned r = 0; r < rows; r++) begin
        row_kind_e kind;
        int cut;
        kind = pick_kind();
        make_row(kind, width, codes);
        model_row(row_number, codes);
        rows_sent++;
        row_number++;
        // a cut row ends the frame, and the next one starts as after any core reset
        cut = -1;
        if (resets_done < reset_rows && $urandom_range(99) < 40) cut = $urandom_range(width - 1);
        drive_row(codes, cut);
        if (cut >= 0) break;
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
    $display(
        "rows ending on a beat boundary %0d, tails after a full beat %0d, tails beside a field %0d",
        exact_ends, wrapped_tails, tails_meeting_fields);
    $display("rows ending before field 7 of their last block %0d, most codes held %0d",
             early_last_fields, ring_most);
    if (expect_corners) begin
      check(
          exact_ends != 0 && wrapped_tails != 0 && tails_meeting_fields != 0 &&
            early_last_fields != 0,
          "a packer corner was not reached");
    end
    $write("block widths:");
    for (int n = 0; n <= 16; n++) $write(" %0d", widths_seen[n]);
    $write("\n");
    if (rows_sent == 0 || beats_seen == 0) fail("nothing was checked");
    if (pattern == "directed") check(directed_rows == 8, "directed rows not all run");
    check(resets_done == reset_rows, $sformatf(
          "%0d core resets in a row, %0d asked for", resets_done, reset_rows));
    check(rows_last_raw >= expect_last_raw, $sformatf(
          "%0d rows with a plain last block, expected %0d or more", rows_last_raw, expect_last_raw
          ));
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
