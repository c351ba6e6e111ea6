module tb_lbuf;
  import msa_pkg::*;

  localparam int unsigned MAX_W = MSA_MAX_WIDTH;
  localparam int unsigned SMALL_W = 64;
  localparam int unsigned MAX_H = 8;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned LONG = 0;
  localparam int unsigned SHORT = 1;
  localparam int unsigned VSHORT = 2;
  localparam int unsigned EXPOSURES = 3;
  localparam int unsigned ISSUE_TO_WINDOW = 8;
  localparam int unsigned LINES = MSA_LBUF_LINES;
  localparam int unsigned WORD_CODES = MSA_CODES_PER_WORD;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  // test knobs
  int unsigned frames = 40;
  int unsigned gap_percent = 30;
  int unsigned linear_percent = 0;
  int unsigned triple_percent = 0;
  int unsigned split_percent = 0;
  int unsigned poison_percent = 0;
  int unsigned fill_percent = 10;
  int unsigned reset_percent = 0;
  int unsigned abort_percent = 0;
  bit          wide = 1'b0;
  string       inject_mode = "none";
  string       inject_vs_mode = "none";

  // device
  msa_cfg_t    cfg_pipe;
  logic        issue_valid = 1'b0;
  msa_issue_t  issue;
  logic        sleep = 1'b0;
  logic        win_valid;
  msa_window_t win;
  msa_inject_t inject;
  logic        inject_ack_single;
  logic        inject_ack_double;
  logic        inject_ack_vs_single;
  logic        inject_ack_vs_double;
  msa_events_t events;
  logic        busy_long;
  logic        busy_short;
  logic        busy_vshort;

  msa_lbuf u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_pipe            (cfg_pipe),
      .issue_valid         (issue_valid),
      .issue               (issue),
      .sleep               (sleep),
      .win_valid           (win_valid),
      .win                 (win),
      .inject              (inject),
      .inject_ack_single   (inject_ack_single),
      .inject_ack_double   (inject_ack_double),
      .inject_ack_vs_single(inject_ack_vs_single),
      .inject_ack_vs_double(inject_ack_vs_double),
      .events              (events),
      .busy_long           (busy_long),
      .busy_short          (busy_short),
      .busy_vshort         (busy_vshort)
  );

  // SRAM access counters of the wrapper models, long lines first
  function automatic int unsigned ram_accesses(int unsigned exposure);
    int unsigned total;
    total = 0;
    if (exposure == LONG) begin
      total += u_dut.g_plane[0].u_plane.u_lines.g_line[0].u_ram.access_count;
      total += u_dut.g_plane[0].u_plane.u_lines.g_line[1].u_ram.access_count;
      total += u_dut.g_plane[0].u_plane.u_lines.g_line[2].u_ram.access_count;
      total += u_dut.g_plane[0].u_plane.u_lines.g_line[3].u_ram.access_count;
    end else if (exposure == SHORT) begin
      total += u_dut.g_plane[1].u_plane.u_lines.g_line[0].u_ram.access_count;
      total += u_dut.g_plane[1].u_plane.u_lines.g_line[1].u_ram.access_count;
      total += u_dut.g_plane[1].u_plane.u_lines.g_line[2].u_ram.access_count;
      total += u_dut.g_plane[1].u_plane.u_lines.g_line[3].u_ram.access_count;
    end else begin
      total += u_dut.g_plane[2].u_plane.u_lines.g_line[0].u_ram.access_count;
      total += u_dut.g_plane[2].u_plane.u_lines.g_line[1].u_ram.access_count;
      total += u_dut.g_plane[2].u_plane.u_lines.g_line[2].u_ram.access_count;
      total += u_dut.g_plane[2].u_plane.u_lines.g_line[3].u_ram.access_count;
    end
    return total;
  endfunction

  function automatic int unsigned ram_sleep_accesses();
    int unsigned total;
    total = 0;
    total += u_dut.g_plane[0].u_plane.u_lines.g_line[0].u_ram.sleep_access_count;
    total += u_dut.g_plane[0].u_plane.u_lines.g_line[1].u_ram.sleep_access_count;
    total += u_dut.g_plane[0].u_plane.u_lines.g_line[2].u_ram.sleep_access_count;
    total += u_dut.g_plane[0].u_plane.u_lines.g_line[3].u_ram.sleep_access_count;
    total += u_dut.g_plane[1].u_plane.u_lines.g_line[0].u_ram.sleep_access_count;
    total += u_dut.g_plane[1].u_plane.u_lines.g_line[1].u_ram.sleep_access_count;
    total += u_dut.g_plane[1].u_plane.u_lines.g_line[2].u_ram.sleep_access_count;
    total += u_dut.g_plane[1].u_plane.u_lines.g_line[3].u_ram.sleep_access_count;
    total += u_dut.g_plane[2].u_plane.u_lines.g_line[0].u_ram.sleep_access_count;
    total += u_dut.g_plane[2].u_plane.u_lines.g_line[1].u_ram.sleep_access_count;
    total += u_dut.g_plane[2].u_plane.u_lines.g_line[2].u_ram.sleep_access_count;
    total += u_dut.g_plane[2].u_plane.u_lines.g_line[3].u_ram.sleep_access_count;
    return total;
  endfunction

  // clock edges seen by the short half and the very-short plane
  int unsigned short_clock_edges = 0;
  int unsigned vshort_clock_edges = 0;
  bit last_issue_other = 1'b0;
  int unsigned vshort_awake_errors = 0;

  always @(posedge u_dut.clk_short) short_clock_edges++;

  // Split frames run, dual then triple, taps of the short and very-short planes whose value
  // differs from a decode with BLACK_LEVEL, and taps clamped to zero by their own black level.
  int unsigned split_frames[2] = '{0, 0};
  int unsigned split_black_taps[EXPOSURES] = '{0, 0, 0};
  int unsigned split_clamped_taps = 0;

  // the frame as the model sees it
  int unsigned        width;
  int unsigned        height;
  logic        [ 1:0] phase;
  bit                 linear;
  bit                 triple;
  bit                 split;
  msa_code_t          code                [EXPOSURES][  MAX_H] [           MAX_W];
  bit                 poisoned            [EXPOSURES][  MAX_H] [MAX_W/WORD_CODES];
  bit                 fill                [  MAX_H+2][MAX_W+2];

  // core reset in the middle of this frame, or the head giving up on it, at this issue
  bit                 reset_frame;
  bit                 abort_frame;
  int unsigned        stop_issue;

  // ECC injection of this frame: kind 0 none, 1 single, 2 double, 3 both armed together, the
  // double taking the long word and the single the short word written in the same clock
  int unsigned        inject_kind;
  int unsigned        inject_row;
  int unsigned        inject_word;

  // very-short injection of a triple frame, the same kinds, both armed together giving the double
  // to the target word and the single to the very-short word written after it. A dormant
  // injection is armed in a dual or linear frame and must stay pending.
  int unsigned        inject_vs_kind;
  int unsigned        inject_vs_row;
  int unsigned        inject_vs_word;
  int unsigned        inject_vs_next_row;
  int unsigned        inject_vs_next_word;
  bit                 inject_vs_dormant;

  // The very-short stimulus draws from an xorshift generator of its own, seeded from the main
  // stream only when the test asks for it, so that the tests of release 1.0 keep their exact
  // stimulus. The simulator's seeded $random was seen to move the main stream as well.
  bit          [31:0] side_state = 32'h1;

  function automatic int unsigned side_range(int unsigned low, int unsigned high);
    side_state ^= side_state << 13;
    side_state ^= side_state >> 17;
    side_state ^= side_state << 5;
    return low + side_state % (high - low + 1);
  endfunction

  // whether a word took a double error, by exposure
  function automatic bit injected_double(int exposure, int unsigned row, int unsigned word);
    if (exposure == LONG) return inject_kind >= 2 && row == inject_row && word == inject_word;
    if (exposure == VSHORT)
      return inject_vs_kind >= 2 && row == inject_vs_row && word == inject_vs_word;
    return 1'b0;
  endfunction

  // decode model from the interface specification, Decode
  // filter flag of a head position, an arbitrary fixed pattern carried to the window
  function automatic bit filter_pattern(input int row, input int col);
    return ((row * 5 + col * 3) % 7) < 3;
  endfunction

  // A split frame subtracts the black level of each capture, any other frame BLACK_LEVEL. LINEAR
  // wins over SPLIT.
  function automatic msa_lin_t model_black(int unsigned exposure, int unsigned channel);
    bit split_frame;
    split_frame = cfg_pipe.split && !cfg_pipe.linear_force;
    if (split_frame && exposure == SHORT) return cfg_pipe.black_s[channel];
    if (split_frame && exposure == VSHORT) return cfg_pipe.black_vs[channel];
    return cfg_pipe.black_level[channel];
  endfunction

  function automatic msa_lin_t model_lin(msa_code_t value, int unsigned channel,
                                         int unsigned exposure);
    int unsigned count;
    int segment;
    longint unsigned diff;
    longint unsigned decoded;
    msa_lin_t black;
    count   = cfg_pipe.dec_nseg == 0 ? 1 : (cfg_pipe.dec_nseg > 16 ? 16 : cfg_pipe.dec_nseg);
    segment = 0;
    for (int index = int'(count) - 1; index >= 0; index--) begin
      if (cfg_pipe.dec[index].start_code <= value) begin
        segment = index;
        break;
      end
    end
    diff = value >= cfg_pipe.dec[segment].start_code ? value - cfg_pipe.dec[segment].start_code : 0;
    decoded = cfg_pipe.dec[segment].start_value + (diff << cfg_pipe.dec[segment].shift);
    if (decoded > 65535) decoded = 65535;
    black = model_black(exposure, channel);
    if (decoded > black) return msa_lin_t'(decoded - black);
    return '0;
  endfunction

  // row -1 reads row 1, row n reads row n - 2, and so on
  function automatic int unsigned mirror(int position, int unsigned size);
    if (position < 0) return -position;
    if (position >= int'(size)) return 2 * (size - 1) - position;
    return position;
  endfunction

  // Whether a line buffer word was read for a tap. The row entering the window at head row
  // y + 2 comes straight from the issue, so a line buffer fault can only reach the other rows.
  function automatic bit from_line(int unsigned source_row, int unsigned out_row);
    return source_row != out_row + 2;
  endfunction

  function automatic msa_window_t model_window(int unsigned out_row, int unsigned out_col);
    msa_window_t expected;
    int unsigned channel;
    channel  = 2 * (out_row[0] ^ phase[1]) + (out_col[0] ^ phase[0]);
    expected = '0;
    for (int exposure = 0; exposure < EXPOSURES; exposure++) begin
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 3; j++) begin
          int unsigned source_row;
          int unsigned source_col;
          msa_code_t tap_code;
          bit tap_err;
          msa_lin_t tap_lin;
          source_row = mirror(int'(out_row) + 2 * (i - 1), height);
          source_col = mirror(int'(out_col) + 2 * (j - 1), width);
          tap_code = code[exposure][source_row][source_col];
          tap_err = poisoned[exposure][source_row][source_col/WORD_CODES];
          if (from_line(
                  source_row, out_row
              ) && injected_double(
                  exposure, source_row, source_col / WORD_CODES
              )) begin
            tap_err = 1'b1;
            if (source_col % WORD_CODES == 0) tap_code ^= 12'h003;
          end
          tap_lin = model_lin(tap_code, channel, exposure);
          if (split && (exposure == SHORT && !linear || exposure == VSHORT && triple)) begin
            msa_lin_t staggered_lin;
            staggered_lin = model_lin(tap_code, channel, LONG);
            if (tap_lin != staggered_lin) split_black_taps[exposure]++;
            if (tap_lin == '0 && staggered_lin != '0) split_clamped_taps++;
          end
          if (exposure == LONG) begin
            expected.taps_long[i][j] = tap_lin;
            expected.meta.err |= tap_err;
          end else if (exposure == SHORT && !linear) begin
            expected.taps_short[i][j] = tap_lin;
            expected.meta.err |= tap_err;
          end else if (exposure == VSHORT && triple) begin
            expected.taps_vshort[i][j] = tap_lin;
            expected.meta.err |= tap_err;
          end
        end
      end
    end
    expected.meta.sof = out_row == 0 && out_col == 0;
    expected.meta.eol = out_col == width - 1;
    expected.meta.eof = out_row == height - 1 && out_col == width - 1;
    expected.meta.fill = fill[out_row+2][out_col+2];
    expected.meta.linear = linear;
    expected.meta.triple = triple;
    expected.meta.filter = filter_pattern(out_row + 2, out_col + 2);
    expected.meta.channel = 2'(channel);
    expected.meta.row = msa_row_idx_t'(out_row);
    expected.meta.col = msa_col_idx_t'(out_col);
    return expected;
  endfunction

  // Head rows in which a line buffer word is read: once for every head row that takes a tap
  // of its row from the line buffer.
  function automatic int unsigned model_reads(int unsigned row);
    int unsigned reads;
    reads = 0;
    for (int unsigned out_row = 0; out_row < height; out_row++) begin
      bit used;
      used = 1'b0;
      for (int i = 0; i < 3; i++) begin
        int unsigned source_row;
        source_row = mirror(int'(out_row) + 2 * (i - 1), height);
        if (source_row == row && from_line(source_row, out_row)) used = 1'b1;
      end
      if (used) reads++;
    end
    return reads;
  endfunction

  // scoreboard
  typedef struct {
    msa_window_t window;
    int unsigned issued;
  } expect_t;

  expect_t expected_queue[$];
  int latency = -1;
  int unsigned windows_checked = 0;
  int unsigned sec_seen = 0;
  int unsigned ded_seen = 0;
  int unsigned single_acks = 0;
  int unsigned double_acks = 0;
  int unsigned vs_single_acks = 0;
  int unsigned vs_double_acks = 0;
  int unsigned vs_single_ack_cycle = 0;
  int unsigned vs_double_ack_cycle = 0;
  int unsigned triple_frames = 0;
  int unsigned resets = 0;
  int unsigned aborts = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      sec_seen += events.lbuf_sec;
      ded_seen += events.lbuf_ded;
      single_acks += inject_ack_single;
      double_acks += inject_ack_double;
      vs_single_acks += inject_ack_vs_single;
      vs_double_acks += inject_ack_vs_double;
      if (inject_ack_vs_single) vs_single_ack_cycle = cycle;
      if (inject_ack_vs_double) vs_double_ack_cycle = cycle;
      if ((|{events.frame_start, events.frame_done, events.frame_bad, events.trunc_line,
             events.long_line, events.sof_err, events.order_err, events.gap_err,
             events.overflow, events.stg_sec, events.stg_ded, events.axi_rd_err,
             events.axi_wr_err, events.linear_auto, events.dual_auto}) !== 1'b0) begin
        errors++;
        $error("event outside the line buffer fields");
      end
    end
    if (rst_n && win_valid) begin
      if (expected_queue.size() == 0) begin
        errors++;
        $error("window (%0d, %0d) with nothing expected", win.meta.row, win.meta.col);
      end else begin
        expect_t entry;
        entry = expected_queue.pop_front();
        if (latency < 0) latency = int'(cycle - entry.issued);
        if (int'(cycle - entry.issued) != latency || latency != ISSUE_TO_WINDOW) begin
          errors++;
          $error("window (%0d, %0d): latency %0d, earlier %0d", win.meta.row, win.meta.col,
                 cycle - entry.issued, latency);
        end
        if (win !== entry.window) begin
          errors++;
          if (errors < 10) begin
            $error("window (%0d, %0d) W %0d H %0d phase %0d linear %0d mismatch",
                   entry.window.meta.row, entry.window.meta.col, width, height, phase, linear);
            $display("  meta got %p", win.meta);
            $display("  meta exp %p", entry.window.meta);
            $display("  long got %p", win.taps_long);
            $display("  long exp %p", entry.window.taps_long);
            $display("  short got %p", win.taps_short);
            $display("  short exp %p", entry.window.taps_short);
            $display("  vshort got %p", win.taps_vshort);
            $display("  vshort exp %p", entry.window.taps_vshort);
          end
        end
        windows_checked++;
      end
    end
  end

  // ECC injection held until acknowledged, as the register block does
  always @(posedge clk) begin
    if (inject_ack_single) inject.lbuf_single <= 1'b0;
    if (inject_ack_double) inject.lbuf_double <= 1'b0;
    if (inject_ack_vs_single) inject.lbuf_vs_single <= 1'b0;
    if (inject_ack_vs_double) inject.lbuf_vs_double <= 1'b0;
  end

  // stimulus
  task automatic random_table();
    cfg_pipe.dec_nseg = MSA_SEG_W'($urandom_range(0, 20));
    for (int index = 0; index < MSA_PWL_SEGS; index++) begin
      cfg_pipe.dec[index].start_code = MSA_CODE_W'($urandom);
      cfg_pipe.dec[index].start_value = MSA_LIN_W'($urandom);
      cfg_pipe.dec[index].shift = 4'($urandom_range(0, 6));
    end
    cfg_pipe.dec[0].start_code = '0;
    for (int channel = 0; channel < 4; channel++) begin
      cfg_pipe.black_level[channel] =
          MSA_LIN_W'($urandom_range(0, 3) == 0 ? $urandom : $urandom_range(0, 255));
    end
  endtask

  // A split frame takes black levels of 0, above any decoded value or at random per capture and
  // channel. Staggered frames carry such levels too, to show that they are ignored there. A split
  // frame with LINEAR forced is linear, and a split triple frame may have fallen back to dual.
  function automatic msa_lin_t split_black();
    case (side_range(0, 3))
      0: return '0;
      1: return '1;
      2: return MSA_LIN_W'(side_range(0, 65535));
      default: return MSA_LIN_W'(side_range(0, 255));
    endcase
  endfunction

  task automatic split_config();
    bit forced_linear;
    cfg_pipe.split = side_range(0, 99) < split_percent;
    forced_linear = linear && cfg_pipe.split && side_range(0, 1) == 0;
    cfg_pipe.linear_force = forced_linear;
    cfg_pipe.triple = triple || (cfg_pipe.split && !linear && side_range(0, 3) == 0);
    split = cfg_pipe.split && !forced_linear;
    for (int channel = 0; channel < 4; channel++) begin
      cfg_pipe.black_s[channel]  = split_black();
      cfg_pipe.black_vs[channel] = split_black();
    end
  endtask

  task automatic new_frame(int unsigned frame);
    // every width and height of the range comes up in turn, then at random
    if (wide) width = frame % 2 == 0 ? MAX_W : WORD_CODES * $urandom_range(1, MAX_W / WORD_CODES);
    else if (frame < SMALL_W / WORD_CODES) width = WORD_CODES * (frame + 1);
    else width = WORD_CODES * $urandom_range(1, SMALL_W / WORD_CODES);
    height = frame < MAX_H - 2 ? frame + 3 : $urandom_range(3, MAX_H);
    phase = 2'($urandom);
    linear = $urandom_range(99) < linear_percent;
    triple = !linear && side_range(0, 99) < triple_percent;
    cfg_pipe = '0;
    cfg_pipe.width = msa_col_idx_t'(width);
    cfg_pipe.height = msa_row_idx_t'(height);
    cfg_pipe.cfa_phase = phase;
    cfg_pipe.stagger = 6'd1;
    random_table();
    split = 1'b0;
    if (split_percent != 0) split_config();

    for (int exposure = 0; exposure < 2; exposure++) begin
      for (int row = 0; row < MAX_H; row++) begin
        for (int col = 0; col < MAX_W; col++) code[exposure][row][col] = MSA_CODE_W'($urandom);
        for (int word = 0; word < MAX_W / WORD_CODES; word++) begin
          poisoned[exposure][row][word] = $urandom_range(99) < poison_percent &&
              !(linear && exposure == SHORT);
        end
      end
    end
    for (int row = 0; row < MAX_H; row++) begin
      for (int col = 0; col < MAX_W; col++)
      code[VSHORT][row][col] = MSA_CODE_W'(side_range(0, 4095));
      for (int word = 0; word < MAX_W / WORD_CODES; word++) begin
        poisoned[VSHORT][row][word] = triple && side_range(0, 99) < poison_percent;
      end
    end
    for (int row = 0; row < MAX_H + 2; row++) begin
      for (int col = 0; col < MAX_W + 2; col++) fill[row][col] = $urandom_range(99) < fill_percent;
    end

    inject_kind = 0;
    if (inject_mode == "single") inject_kind = 1;
    else if (inject_mode == "double") inject_kind = 2;
    else if (inject_mode == "both") inject_kind = 3;
    else if (inject_mode == "mixed") inject_kind = $urandom_range(0, 3);
    if (inject_kind == 3) linear = 1'b0;
    inject_row  = frame % 3 == 0 ? height - 1 : $urandom_range(0, height - 1);
    inject_word = $urandom_range(0, width / WORD_CODES - 1);
    if (inject_kind != 0) poisoned[LONG][inject_row][inject_word] = 1'b0;
    if (inject_kind == 3) poisoned[SHORT][inject_row][inject_word] = 1'b0;

    inject_vs_kind = 0;
    if (inject_vs_mode == "single") inject_vs_kind = 1;
    else if (inject_vs_mode == "double") inject_vs_kind = 2;
    else if (inject_vs_mode == "both") inject_vs_kind = 3;
    else if (inject_vs_mode == "mixed") inject_vs_kind = side_range(0, 3);
    inject_vs_dormant = !triple && inject_vs_kind != 0;
    if (!triple) inject_vs_kind = 0;
    inject_vs_row  = frame % 3 == 1 ? height - 1 : side_range(0, height - 1);
    inject_vs_word = side_range(0, width / WORD_CODES - 1);
    if (inject_vs_kind == 3 && inject_vs_row == height - 1 &&
        inject_vs_word == width / WORD_CODES - 1) begin
      inject_vs_row = height - 2;
    end
    if (inject_vs_word + 1 < width / WORD_CODES) begin
      inject_vs_next_row  = inject_vs_row;
      inject_vs_next_word = inject_vs_word + 1;
    end else begin
      inject_vs_next_row  = inject_vs_row + 1;
      inject_vs_next_word = 0;
    end
    if (inject_vs_kind != 0) poisoned[VSHORT][inject_vs_row][inject_vs_word] = 1'b0;
    if (inject_vs_kind == 3) poisoned[VSHORT][inject_vs_next_row][inject_vs_next_word] = 1'b0;

    reset_frame = $urandom_range(99) < reset_percent;
    abort_frame = !reset_frame && $urandom_range(99) < abort_percent;
    stop_issue  = $urandom_range(0, (height + 2) * (width + 2) - 1);
  endtask

  // Reset under traffic: the frame is abandoned, nothing of it may come out after the reset,
  // and the next frame starts in the first clock after the release.
  task automatic reset_now();
    @(posedge clk);
    rst_n <= 1'b0;
    issue_valid <= 1'b0;
    issue <= 'x;
    inject <= '0;
    repeat ($urandom_range(1, 4)) @(posedge clk);
    expected_queue.delete();
    rst_n <= 1'b1;
    if (win_valid || busy_long || busy_short || busy_vshort) begin
      errors++;
      $error("output or busy during reset");
    end
  endtask

  task automatic drive_frame();
    int unsigned issued;
    issued = 0;
    for (int row = 0; row < int'(height) + 2; row++) begin
      for (int col = 0; col < int'(width) + 2; col++) begin
        bit present;
        if (reset_frame && issued == stop_issue) begin
          reset_now();
          return;
        end
        // a bad frame stops at any column and the next frame starts at once
        if (abort_frame && issued == stop_issue) begin
          @(posedge clk);
          issue_valid <= 1'b0;
          issue <= 'x;
          inject <= '0;
          return;
        end
        issued++;
        while ($urandom_range(
            99
        ) < gap_percent) begin
          @(posedge clk);
          issue_valid <= 1'b0;
          issue <= 'x;
        end
        @(posedge clk);
        present = row < int'(height) && col < int'(width);
        issue_valid <= 1'b1;
        issue.frame_start <= row == 0 && col == 0;
        issue.frame_end <= row == int'(height) + 1 && col == int'(width) + 1;
        issue.row_end <= col == int'(width) + 1;
        issue.row <= msa_row_idx_t'(row);
        issue.col <= msa_col_idx_t'(col);
        issue.fill <= fill[row][col];
        issue.linear <= linear;
        issue.triple <= triple;
        issue.filter <= filter_pattern(row, col);
        // columns and rows without a code carry random values, which must not be used
        issue.code_long <= present ? code[LONG][row][col] : MSA_CODE_W'($urandom);
        issue.code_short <= present ? code[SHORT][row][col] : MSA_CODE_W'($urandom);
        issue.err_long <= present ? poisoned[LONG][row][col/WORD_CODES] : 1'($urandom);
        issue.err_short <= present ? poisoned[SHORT][row][col/WORD_CODES] : 1'($urandom);
        // outside triple frames the very-short fields carry random values
        issue.code_vshort <= present && triple ? code[VSHORT][row][col] : MSA_CODE_W'(side_range(
            0, 4095
        ));
        issue.err_vshort <= present && triple ? poisoned[VSHORT][row][col/WORD_CODES] :
            1'(side_range(
            0, 1
        ));
        if (row >= 2 && col >= 2) begin
          expected_queue.push_back('{model_window(row - 2, col - 2), cycle + 1});
        end
        // arm the injection after the first column of the target word, so that the next
        // word written is the target
        if (inject_kind != 0 && row == int'(inject_row) &&
            col == int'(inject_word) * WORD_CODES + 1) begin
          if (inject_kind == 1 || inject_kind == 3) inject.lbuf_single <= 1'b1;
          if (inject_kind == 2 || inject_kind == 3) inject.lbuf_double <= 1'b1;
        end
        if (inject_vs_kind != 0 && row == int'(inject_vs_row) &&
            col == int'(inject_vs_word) * WORD_CODES + 1) begin
          if (inject_vs_kind == 1 || inject_vs_kind == 3) inject.lbuf_vs_single <= 1'b1;
          if (inject_vs_kind == 2 || inject_vs_kind == 3) inject.lbuf_vs_double <= 1'b1;
        end
        if (inject_vs_dormant && row == 0 && col == 1) begin
          inject.lbuf_vs_single <= 1'b1;
          inject.lbuf_vs_double <= 1'b1;
        end
      end
    end
    @(posedge clk);
    issue_valid <= 1'b0;
    issue <= 'x;
  endtask

  task automatic wait_drained();
    int unsigned waited;
    waited = 0;
    while (expected_queue.size() != 0 || issue_valid || busy_long || busy_short ||
           busy_vshort) begin
      @(posedge clk);
      waited++;
      if (waited > 1000) begin
        errors++;
        $error("pipeline did not drain: %0d windows missing", expected_queue.size());
        expected_queue.delete();
        break;
      end
    end
    repeat (2) @(posedge clk);
  endtask

  // blanking with the SRAMs asleep: no access may reach them
  task automatic blanking();
    int unsigned accesses_before;
    accesses_before = ram_accesses(LONG) + ram_accesses(SHORT) + ram_accesses(VSHORT);
    @(posedge clk);
    sleep <= 1'b1;
    repeat ($urandom_range(1, 20)) @(posedge clk);
    sleep <= 1'b0;
    @(posedge clk);
    if (ram_accesses(LONG) + ram_accesses(SHORT) + ram_accesses(VSHORT) != accesses_before) begin
      errors++;
      $error("SRAM accessed in blanking");
    end
    repeat ($urandom_range(0, 3)) @(posedge clk);
  endtask

  task automatic run_frame(int unsigned frame);
    int unsigned sec_before;
    int unsigned ded_before;
    int unsigned acks_before;
    int unsigned short_accesses_before;
    int unsigned short_edges_before;
    int unsigned vshort_accesses_before;
    int unsigned vshort_edges_before;
    int unsigned vs_acks_before;
    int unsigned expected_reads;
    int unsigned expected_sec;
    int unsigned expected_ded;

    new_frame(frame);
    sec_before = sec_seen;
    ded_before = ded_seen;
    acks_before = single_acks + double_acks;
    short_accesses_before = ram_accesses(SHORT);
    short_edges_before = short_clock_edges;
    vshort_accesses_before = ram_accesses(VSHORT);
    vshort_edges_before = vshort_clock_edges;
    vs_acks_before = vs_single_acks + vs_double_acks;
    if (triple) triple_frames++;
    if (split && !linear) split_frames[triple]++;

    drive_frame();
    if (reset_frame) begin
      resets++;
      return;
    end
    wait_drained();
    if (abort_frame) begin
      aborts++;
      return;
    end

    // error counts and acknowledges, summed over the planes
    expected_reads = inject_kind == 0 ? 0 : model_reads(inject_row);
    expected_sec   = inject_kind == 1 || inject_kind == 3 ? expected_reads : 0;
    expected_ded   = inject_kind >= 2 ? expected_reads : 0;
    if (inject_vs_kind == 1) expected_sec += model_reads(inject_vs_row);
    if (inject_vs_kind == 3) expected_sec += model_reads(inject_vs_next_row);
    if (inject_vs_kind >= 2) expected_ded += model_reads(inject_vs_row);
    if (sec_seen - sec_before != expected_sec || ded_seen - ded_before != expected_ded) begin
      errors++;
      $error(
          "frame %0d (W %0d H %0d): %0d corrected and %0d uncorrectable counted, expected %0d and %0d (row %0d kind %0d, very short row %0d kind %0d)",
          frame, width, height, sec_seen - sec_before, ded_seen - ded_before, expected_sec,
          expected_ded, inject_row, inject_kind, inject_vs_row, inject_vs_kind);
    end
    if (single_acks + double_acks - acks_before != (inject_kind == 3 ? 2 : inject_kind != 0)) begin
      errors++;
      $error("frame %0d: %0d injection acknowledges", frame,
             single_acks + double_acks - acks_before);
    end
    if (inject.lbuf_single || inject.lbuf_double) begin
      errors++;
      $error("frame %0d: injection still pending at frame end", frame);
      inject = '0;
    end

    // very-short acknowledges: the double before the single when both were armed, and none
    // for an injection armed outside a triple frame, which stays pending
    if (vs_single_acks + vs_double_acks - vs_acks_before != (inject_vs_kind == 3 ? 2 :
                                                             inject_vs_kind != 0)) begin
      errors++;
      $error("frame %0d: %0d very-short injection acknowledges, kind %0d", frame,
             vs_single_acks + vs_double_acks - vs_acks_before, inject_vs_kind);
    end
    if (inject_vs_kind == 3 && !(vs_double_ack_cycle < vs_single_ack_cycle)) begin
      errors++;
      $error("frame %0d: very-short single served before the double", frame);
    end
    if (inject_vs_dormant) begin
      if (!(inject.lbuf_vs_single && inject.lbuf_vs_double)) begin
        errors++;
        $error("frame %0d: very-short injection taken outside a triple frame", frame);
      end
      inject.lbuf_vs_single = 1'b0;
      inject.lbuf_vs_double = 1'b0;
    end else if (inject.lbuf_vs_single || inject.lbuf_vs_double) begin
      errors++;
      $error("frame %0d: very-short injection still pending at frame end", frame);
      inject.lbuf_vs_single = 1'b0;
      inject.lbuf_vs_double = 1'b0;
    end

    // linear mode leaves the short half unclocked and its SRAMs untouched
    if (linear && (ram_accesses(
            SHORT
        ) != short_accesses_before || short_clock_edges != short_edges_before)) begin
      errors++;
      $error("frame %0d: linear, short half %0d accesses %0d clock edges", frame, ram_accesses(
             SHORT) - short_accesses_before, short_clock_edges - short_edges_before);
    end
    if (!linear && ram_accesses(SHORT) == short_accesses_before) begin
      errors++;
      $error("frame %0d: short SRAMs unused", frame);
    end

    // dual and linear frames leave the very-short plane unclocked and its SRAMs untouched
    if (!triple && (ram_accesses(
            VSHORT
        ) != vshort_accesses_before || vshort_clock_edges != vshort_edges_before)) begin
      errors++;
      $error("frame %0d: %s, very-short plane %0d accesses %0d clock edges", frame,
             linear ? "linear" : "dual", ram_accesses(VSHORT) - vshort_accesses_before,
             vshort_clock_edges - vshort_edges_before);
    end
    if (triple && (ram_accesses(
            VSHORT
        ) == vshort_accesses_before || vshort_clock_edges == vshort_edges_before)) begin
      errors++;
      $error("frame %0d: triple, very-short plane unused", frame);
    end

    blanking();
  endtask

  initial begin
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("gap_percent=%d", gap_percent));
    void'($value$plusargs("linear_percent=%d", linear_percent));
    void'($value$plusargs("triple_percent=%d", triple_percent));
    void'($value$plusargs("split_percent=%d", split_percent));
    void'($value$plusargs("inject_vs=%s", inject_vs_mode));
    void'($value$plusargs("poison_percent=%d", poison_percent));
    void'($value$plusargs("fill_percent=%d", fill_percent));
    void'($value$plusargs("inject=%s", inject_mode));
    void'($value$plusargs("reset_percent=%d", reset_percent));
    void'($value$plusargs("abort_percent=%d", abort_percent));
    wide = $test$plusargs("wide");
    if (triple_percent != 0 || inject_vs_mode != "none" || split_percent != 0) begin
      side_state = $urandom | 32'h1;
    end
    $display("frames %0d gaps %0d%% linear %0d%% triple %0d%% poison %0d%% inject %s, %s", frames,
             gap_percent, linear_percent, triple_percent, poison_percent, inject_mode,
             inject_vs_mode);

    cfg_pipe = '0;
    cfg_pipe.width = 12'd8;
    cfg_pipe.height = 12'd3;
    inject = '0;
    issue = 'x;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int unsigned frame = 0; frame < frames; frame++) run_frame(frame);

    if (ram_sleep_accesses() != 0) begin
      errors++;
      $error("%0d SRAM accesses while asleep", ram_sleep_accesses());
    end
    if (windows_checked == 0 || frames == 0) begin
      errors++;
      $error("no window checked");
    end
    if (triple_percent != 0 && triple_frames == 0) begin
      errors++;
      $error("no triple frame run");
    end
    if (split_percent != 0) begin
      if (split_frames[0] == 0 || triple_percent != 0 && split_frames[1] == 0) begin
        errors++;
        $error("split frames run: %0d dual, %0d triple", split_frames[0], split_frames[1]);
      end
      if (split_black_taps[SHORT] == 0 || split_clamped_taps == 0 ||
          triple_percent != 0 && split_black_taps[VSHORT] == 0) begin
        errors++;
        $error("split black levels not exercised: %0d short taps, %0d very-short, %0d clamped",
               split_black_taps[SHORT], split_black_taps[VSHORT], split_clamped_taps);
      end
      $display(
          "%0d split dual and %0d split triple frames, %0d short and %0d very-short taps on their own black level, %0d clamped",
          split_frames[0], split_frames[1], split_black_taps[SHORT], split_black_taps[VSHORT],
          split_clamped_taps);
    end
    if (vshort_awake_errors != 0) begin
      errors++;
      $error("very-short SRAMs awake in %0d clocks after a dual or linear column",
             vshort_awake_errors);
    end
    $display(
        "%0d frames (%0d triple, %0d cut by reset, %0d given up), %0d windows checked, latency %0d, %0d corrected, %0d uncorrectable, %0d errors",
        frames, triple_frames, resets, aborts, windows_checked, latency, sec_seen, ded_seen,
        errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

  // The processes of the very-short plane come last, so that the random streams of the processes
  // above, and with them the stimulus of the tests of release 1.0, stay as they were.
  always @(posedge u_dut.u_vshort_gate.gclk) vshort_clock_edges++;

  // after a dual or linear column, with no triple column left in the pipeline, the very-short
  // SRAMs must sleep
  always @(posedge clk) begin
    last_issue_other <= rst_n && issue_valid && !issue.triple;
    if (rst_n && last_issue_other && !busy_vshort &&
        u_dut.g_plane[2].u_plane.u_lines.g_line[0].u_ram.sleep !== 1'b1) begin
      vshort_awake_errors++;
    end
  end

endmodule
