module tb_order;
  import msa_pkg::*;

  localparam int unsigned MAX_CYCLES = 3_000_000;
  localparam int EXP_LONG = 0;
  localparam int EXP_SHORT = 1;
  localparam int EXP_VSHORT = 2;
  localparam int EXP_ILLEGAL = 3;

  typedef enum int {
    MODE_LINEAR,
    MODE_DUAL,
    MODE_TRIPLE,
    MODE_SPLIT_DUAL,
    MODE_SPLIT_TRIPLE
  } mode_e;

  typedef enum int {
    FAULT_NONE,
    FAULT_ORDER,
    FAULT_GAP
  } fault_e;

  typedef struct {
    bit    enable;
    mode_e mode;
    int    height;
    int    stagger;
    int    stagger_vs;
    int    gap_max;
    bit    split_set;
  } frame_cfg_t;

  // space is the clocks from this line's start to the next one's, close the clocks to its close
  typedef struct {
    int exposure;
    int space;
    int close;
  } line_t;

  typedef struct {
    fault_e fault;
    int     fault_line;
    int     stores;
    int     linear_enters;
    int     dual_enters;
    int     extra_rows;
    bit     complete_seen;
    int     dual_line;
    int     lines_sent;
  } summary_t;

  logic                 clk;
  logic                 rst_n;
  logic                 frame_start;
  logic                 frame_enable;
  logic                 frame_linear;
  logic                 frame_triple;
  logic                 frame_split;
  msa_row_idx_t         frame_height;
  logic          [ 5:0] frame_stagger;
  logic          [ 3:0] frame_stagger_vs;
  logic          [19:0] frame_gap_max;
  logic                 line_start;
  msa_exposure_e        line_exposure;
  logic                 line_close;
  logic                 frame_bad;
  logic                 active;
  logic                 complete;
  logic                 linear;
  logic                 triple;
  logic                 split;
  logic                 gap_running;
  logic                 line_store;
  logic                 early_sof;
  logic                 extra_row;
  logic                 order_err;
  logic                 gap_err;
  logic                 linear_enter;
  logic                 dual_enter;

  msa_stagger_order dut (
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
      .line_close      (line_close),
      .frame_bad       (frame_bad),
      .active          (active),
      .complete        (complete),
      .linear          (linear),
      .triple          (triple),
      .split           (split),
      .gap_running     (gap_running),
      .line_store      (line_store),
      .early_sof       (early_sof),
      .extra_row       (extra_row),
      .order_err       (order_err),
      .gap_err         (gap_err),
      .linear_enter    (linear_enter),
      .dual_enter      (dual_enter)
  );

  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  string       test_name;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $error("watchdog: %0d cycles without finishing test %s", cycle, test_name);
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endfunction

  // the stagger buffer marks its frame bad one clock after a fault, and a new frame clears it
  logic bad_q;

  assign frame_bad = bad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bad_q <= 1'b0;
    else if (frame_start) bad_q <= 1'b0;
    else if (order_err || gap_err || extra_row) bad_q <= 1'b1;
  end

  // reference from the line order of the specification
  bit     m_on;
  bit     m_forced;
  bit     m_triple_kept;
  bit     m_split;
  bit     m_auto;
  bit     m_dual;
  bit     m_bad;
  bit     m_open;
  bit     m_fired;
  int     m_height;
  int     m_stagger;
  int     m_stagger_vs;
  int     m_gap_max;
  int     m_seq     [$];
  int     m_pos;
  int     m_count   [3];
  longint m_last_kept;
  bit     m_force_bad;

  summary_t sum;

  // Line time t sends VS(t - D), S(t - S) and L(t), each only when its row is in the frame. A
  // split frame sends row by row, long, short, very short.
  function automatic void build_order(output int seq[$], input int height, input int stagger,
                                      input int stagger_vs, input bit linear_now,
                                      input bit triple_now, input bit split_now = 1'b0);
    int delay;
    int last;
    delay = stagger + stagger_vs;
    last  = height - 1 + (triple_now ? delay : linear_now ? 0 : stagger);
    seq.delete();
    if (split_now) begin
      for (int row = 0; row < height; row++) begin
        seq.push_back(EXP_LONG);
        if (!linear_now) seq.push_back(EXP_SHORT);
        if (triple_now) seq.push_back(EXP_VSHORT);
      end
      return;
    end
    for (int t = 0; t <= last; t++) begin
      if (triple_now && t - delay >= 0 && t - delay < height) seq.push_back(EXP_VSHORT);
      if (!linear_now && t - stagger >= 0 && t - stagger < height) seq.push_back(EXP_SHORT);
      if (t < height) seq.push_back(EXP_LONG);
    end
  endfunction

  function automatic bit m_linear();
    return m_forced || m_auto;
  endfunction

  function automatic bit m_triple();
    return m_triple_kept && !m_auto && !m_dual;
  endfunction

  function automatic bit m_discards(int exposure);
    return exposure == EXP_SHORT && m_forced || exposure == EXP_VSHORT && !m_triple_kept;
  endfunction

  function automatic bit m_done();
    return m_pos >= m_seq.size();
  endfunction

  function automatic void check_bit(string name, logic got, bit want);
    checks++;
    if (got !== want) fail($sformatf("%s is %b, expected %b", name, got, want));
  endfunction

  // compares one clock's outputs and then advances the reference over its edge
  function automatic void model_step();
    bit fs;
    bit next_line;
    bit kept;
    bit kept_start;
    bit counted;
    bit want_store;
    bit want_err;
    bit want_extra;
    bit want_linear;
    bit want_dual;
    bit want_gap;
    bit running;
    int exposure;

    fs = frame_start;
    exposure = int'(line_exposure);
    next_line = line_start && !fs && m_on;
    kept = exposure != EXP_ILLEGAL && !m_discards(exposure);
    kept_start = line_start && (fs || kept);
    counted = next_line && kept && !m_done();
    want_store = 1'b0;
    want_err = next_line && exposure == EXP_ILLEGAL;
    want_extra = next_line && kept && m_done();
    want_linear = 1'b0;
    want_dual = 1'b0;
    // a split frame decides both fallbacks at long row 1
    if (counted) begin
      if (exposure == m_seq[m_pos]) begin
        want_store = 1'b1;
      end else if (!m_linear() && exposure == EXP_LONG && m_count[EXP_SHORT] == 0 &&
                   m_count[EXP_LONG] == (m_split ? 1 : m_stagger)) begin
        want_store  = 1'b1;
        want_linear = 1'b1;
      end else if (m_split && m_triple() && exposure == EXP_LONG && m_count[EXP_LONG] == 1 &&
                   m_count[EXP_SHORT] == 1 && m_count[EXP_VSHORT] == 0) begin
        want_store = 1'b1;
        want_dual  = 1'b1;
      end else if (!m_split && m_triple() && exposure == EXP_SHORT &&
                   m_seq[m_pos] == EXP_VSHORT && m_count[EXP_VSHORT] == 0 &&
                   m_count[EXP_SHORT] == m_stagger_vs) begin
        want_store = 1'b1;
        want_dual  = 1'b1;
      end else begin
        want_err = 1'b1;
      end
    end
    running = m_on && !m_done() && !frame_bad && !m_fired && m_gap_max != 0;
    want_gap = running && !kept_start && longint'(cycle) - m_last_kept == m_gap_max + 1;

    check_bit("active", active, m_on);
    if (fs) begin
      check_bit("line_store", line_store, frame_enable);
      if (!m_on) check_bit("early_sof", early_sof, 1'b0);
      else if (!m_bad) check_bit("early_sof", early_sof, !(m_done() && !m_open));
    end
    if (!m_on) begin
      if (!fs) check_bit("line_store", line_store, 1'b0);
      check_bit("order_err", order_err, 1'b0);
      check_bit("extra_row", extra_row, 1'b0);
      check_bit("linear_enter", linear_enter, 1'b0);
      check_bit("dual_enter", dual_enter, 1'b0);
      check_bit("complete", complete, 1'b0);
      check_bit("gap_err", gap_err, 1'b0);
    end else if (!m_bad) begin
      if (!fs) begin
        check_bit("line_store", line_store, want_store);
        check_bit("order_err", order_err, want_err);
        check_bit("extra_row", extra_row, want_extra);
        check_bit("linear_enter", linear_enter, want_linear);
        check_bit("dual_enter", dual_enter, want_dual);
      end
      check_bit("complete", complete, m_done() && !m_open);
      check_bit("linear", linear, m_linear());
      check_bit("triple", triple, m_triple());
      check_bit("split", split, m_split);
      check_bit("gap_running", gap_running, running);
      check_bit("gap_err", gap_err, want_gap);
    end

    // frame summary, from the design's outputs
    if (!fs && m_on) begin
      if (sum.fault == FAULT_NONE && order_err) begin
        sum.fault      = FAULT_ORDER;
        sum.fault_line = m_count[0] + m_count[1] + m_count[2];
      end
      if (sum.fault == FAULT_NONE && gap_err) sum.fault = FAULT_GAP;
      if (line_store) sum.stores++;
      if (linear_enter) sum.linear_enters++;
      if (dual_enter) sum.dual_enters++;
      if (extra_row) sum.extra_rows++;
      if (complete && sum.fault == FAULT_NONE) sum.complete_seen = 1'b1;
      if (line_start) begin
        if (dual_enter && sum.dual_line < 0) sum.dual_line = sum.lines_sent;
        sum.lines_sent++;
      end
    end

    // edge
    if (fs) begin
      m_on          = frame_enable;
      m_forced      = frame_linear;
      m_triple_kept = frame_triple && !frame_linear;
      m_split       = frame_split && !frame_linear;
      m_auto        = 1'b0;
      m_dual        = 1'b0;
      m_bad         = 1'b0;
      m_fired       = 1'b0;
      m_height      = int'(frame_height);
      m_stagger     = int'(frame_stagger);
      m_stagger_vs  = int'(frame_stagger_vs);
      m_gap_max     = int'(frame_gap_max);
      build_order(m_seq, m_height, m_stagger, m_stagger_vs, m_forced, m_triple_kept, m_split);
      m_pos         = 1;
      m_count       = '{1, 0, 0};
      m_open        = frame_enable && !line_close;
      m_last_kept   = longint'(cycle);
    end else if (m_on) begin
      if (counted && !m_bad) begin
        if (want_linear || want_dual) begin
          if (want_linear) m_auto = 1'b1;
          if (want_dual) m_dual = 1'b1;
          build_order(m_seq, m_height, m_stagger, m_stagger_vs, m_linear(), m_triple(), m_split);
          if (m_seq[m_pos] != exposure) fail("fallback does not continue the legal prefix");
        end
        m_pos++;
        m_count[exposure]++;
        m_open = !line_close;
      end else if (line_close) begin
        m_open = 1'b0;
      end
      if (want_err || want_gap) m_bad = 1'b1;
      if (want_gap) m_fired = 1'b1;
      if (kept_start) m_last_kept = longint'(cycle);
    end
  endfunction

  // drives one clock and checks it against the reference
  task automatic drive(bit fs, bit ls, int exposure, bit lc);
    frame_start   = fs;
    line_start    = ls;
    line_exposure = msa_exposure_e'(exposure[1:0]);
    line_close    = lc;
    #1;
    model_step();
    @(posedge clk);
    #1;
  endtask

  // sends one frame, the first line with the start of frame, and returns its summary
  task automatic run_frame(input frame_cfg_t config_set, input line_t lines[$],
                           output summary_t result);
    int starts[$];
    int closes[$];
    int total;
    int at;

    sum = '{FAULT_NONE, -1, 0, 0, 0, 0, 1'b0, -1, 1};
    frame_enable     = config_set.enable;
    frame_linear     = config_set.mode == MODE_LINEAR;
    frame_triple     = config_set.mode == MODE_TRIPLE || config_set.mode == MODE_SPLIT_TRIPLE;
    // as the intake sends it, which clears SPLIT under LINEAR_FORCE
    frame_split      = config_set.mode != MODE_LINEAR && (config_set.split_set ||
        config_set.mode == MODE_SPLIT_DUAL || config_set.mode == MODE_SPLIT_TRIPLE);
    frame_height     = msa_row_idx_t'(config_set.height);
    frame_stagger    = 6'(config_set.stagger);
    frame_stagger_vs = 4'(config_set.stagger_vs);
    frame_gap_max    = 20'(config_set.gap_max);
    at = 0;
    foreach (lines[i]) begin
      starts.push_back(at);
      closes.push_back(at + lines[i].close);
      at += lines[i].space;
    end
    total = at;

    for (int c = 0; c < total; c++) begin
      bit ls;
      bit lc;
      int exposure;
      ls = 1'b0;
      lc = 1'b0;
      exposure = $urandom % 4;
      foreach (lines[i]) begin
        if (starts[i] == c) begin
          ls = config_set.enable;
          exposure = lines[i].exposure;
        end
        if (closes[i] == c) lc = config_set.enable;
      end
      if (c == 0 && !config_set.enable) exposure = $urandom % 4;
      drive(c == 0, ls, exposure, lc);
      // outside these inputs the frame parameters may change freely
      if (c == 0) begin
        frame_enable     = $urandom;
        frame_linear     = $urandom;
        frame_triple     = $urandom;
        frame_split      = $urandom;
        frame_height     = msa_row_idx_t'($urandom);
        frame_stagger    = 6'($urandom);
        frame_stagger_vs = 4'($urandom);
        frame_gap_max    = 20'($urandom % 3);
      end
    end
    result = sum;
  endtask

  // the legal line order of a frame as the sensor sends it, every line with the same spacing
  function automatic void legal_lines(output line_t lines[$], input int height, input int stagger,
                                      input int stagger_vs, input mode_e sent, input int space);
    int seq[$];
    build_order(seq, height, stagger, stagger_vs, sent == MODE_LINEAR,
                sent == MODE_TRIPLE || sent == MODE_SPLIT_TRIPLE,
                sent == MODE_SPLIT_DUAL || sent == MODE_SPLIT_TRIPLE);
    lines.delete();
    foreach (seq[i]) lines.push_back('{seq[i], space, (space - 1) / 2});
  endfunction

  // index of the n-th line of an exposure in a line list
  function automatic int find_line(line_t lines[$], int exposure, int nth);
    int seen;
    seen = 0;
    foreach (lines[i]) begin
      if (lines[i].exposure == exposure) begin
        if (seen == nth) return i;
        seen++;
      end
    end
    return -1;
  endfunction

  // a lost line leaves its line time empty
  function automatic void lose(ref line_t lines[$], input int index);
    if (index > 0) lines[index-1].space += lines[index].space;
    lines.delete(index);
  endfunction

  function automatic frame_cfg_t make_cfg(mode_e mode, int height, int stagger, int stagger_vs,
                                          int gap_max);
    return '{1'b1, mode, height, stagger, stagger_vs, gap_max, 1'b0};
  endfunction

  // directed expectations, written from the specification for each case
  function automatic void expect_summary(string name, summary_t got, fault_e fault, int linear_enters,
                                         int dual_enters, bit complete_seen);
    checks++;
    if (got.fault != fault || got.linear_enters != linear_enters ||
        got.dual_enters != dual_enters || got.complete_seen != complete_seen)
      fail($sformatf("%s: fault %s, linear %0d, dual %0d, complete %b; expected %s, %0d, %0d, %b",
                     name, got.fault.name(), got.linear_enters, got.dual_enters, got.complete_seen,
                     fault.name(), linear_enters, dual_enters, complete_seen));
  endfunction

  // the line that raised the first DUAL (-1 for none), and the extra rows
  function automatic void expect_after_bad(string name, summary_t got, int dual_line,
                                           int extra_rows);
    checks++;
    if (got.dual_line != dual_line || got.extra_rows != extra_rows)
      fail($sformatf("%s: DUAL at line %0d, %0d extra rows; expected %0d, %0d", name, got.dual_line,
                     got.extra_rows, dual_line, extra_rows));
  endfunction

  function automatic void expect_fault_line(string name, summary_t got, int line);
    checks++;
    if (got.fault_line != line)
      fail($sformatf("%s: order error at line %0d, expected %0d", name, got.fault_line, line));
  endfunction

  // a legal frame after a case closes it, so the case's frame is judged at a start of frame
  task automatic settle();
    line_t    lines[$];
    summary_t got;
    legal_lines(lines, 4, 1, 1, MODE_TRIPLE, 3);
    run_frame(make_cfg(MODE_TRIPLE, 4, 1, 1, 0), lines, got);
    expect_summary("settle", got, FAULT_NONE, 0, 0, 1'b1);
  endtask

  task automatic run_case(string name, frame_cfg_t config_set, line_t lines[$], fault_e fault,
                          int linear_enters, int dual_enters, bit complete_seen,
                          output summary_t got);
    run_frame(config_set, lines, got);
    expect_summary(name, got, fault, linear_enters, dual_enters, complete_seen);
  endtask

  // legal frames
  task automatic test_legal();
    line_t    lines[$];
    summary_t got;
    int       shapes[6][4];
    shapes = '{'{4, 1, 1, 3}, '{9, 3, 2, 2}, '{40, 24, 8, 3}, '{40, 31, 1, 2}, '{33, 1, 8, 2},
               '{12, 5, 6, 4}};
    foreach (shapes[i]) begin
      legal_lines(lines, shapes[i][0], shapes[i][1], shapes[i][2], MODE_TRIPLE, shapes[i][3]);
      run_case($sformatf("triple %0d", i), make_cfg(MODE_TRIPLE, shapes[i][0], shapes[i][1],
               shapes[i][2], 0), lines, FAULT_NONE, 0, 0, 1'b1, got);
      if (got.stores != 3 * shapes[i][0] - 1 || got.extra_rows != 0)
        fail($sformatf("triple %0d: %0d lines stored", i, got.stores));
      legal_lines(lines, shapes[i][0], shapes[i][1], 0, MODE_DUAL, shapes[i][3]);
      run_case($sformatf("dual %0d", i), make_cfg(MODE_DUAL, shapes[i][0], shapes[i][1],
               shapes[i][2], 0), lines, FAULT_NONE, 0, 0, 1'b1, got);
      if (got.stores != 2 * shapes[i][0] - 1) fail($sformatf("dual %0d: %0d lines stored", i,
                                                             got.stores));
      legal_lines(lines, shapes[i][0], shapes[i][1], 0, MODE_LINEAR, shapes[i][3]);
      run_case($sformatf("linear %0d", i), make_cfg(MODE_LINEAR, shapes[i][0], shapes[i][1],
               shapes[i][2], 0), lines, FAULT_NONE, 0, 0, 1'b1, got);
    end

    // an extra row after completion
    legal_lines(lines, 6, 2, 3, MODE_TRIPLE, 2);
    lines.push_back('{EXP_VSHORT, 2, 1});
    run_case("extra row", make_cfg(MODE_TRIPLE, 6, 2, 3, 0), lines, FAULT_NONE, 0, 0, 1'b1, got);
    if (got.extra_rows != 1) fail("extra row not reported");
    settle();
  endtask

  // one line lost in each stretch of the triple order
  task automatic test_lost();
    line_t    lines[$];
    line_t    cut[$];
    summary_t got;
    int       index;

    // long-only head: L1 lost, so L2 stands where L1 belongs and the order still holds until
    // short row 0 meets long row S - 1 in its place
    legal_lines(lines, 10, 3, 2, MODE_TRIPLE, 3);
    cut = lines;
    lose(cut, 1);
    run_case("lost head", make_cfg(MODE_TRIPLE, 10, 3, 2, 0), cut, FAULT_ORDER, 0, 0, 1'b0, got);
    expect_fault_line("lost head", got, 2);
    settle();

    // interleaved middle: a short line among all three
    index = find_line(lines, EXP_SHORT, 4);
    cut = lines;
    lose(cut, index);
    run_case("lost middle short", make_cfg(MODE_TRIPLE, 10, 3, 2, 0), cut, FAULT_ORDER, 0, 0,
             1'b0, got);
    expect_fault_line("lost middle short", got, index);
    settle();

    index = find_line(lines, EXP_VSHORT, 2);
    cut = lines;
    lose(cut, index);
    run_case("lost middle vshort", make_cfg(MODE_TRIPLE, 10, 3, 2, 0), cut, FAULT_ORDER, 0, 0,
             1'b0, got);
    expect_fault_line("lost middle vshort", got, index);
    settle();

    // short and very-short tail
    index = find_line(lines, EXP_SHORT, 8);
    cut = lines;
    lose(cut, index);
    run_case("lost tail short", make_cfg(MODE_TRIPLE, 10, 3, 2, 0), cut, FAULT_ORDER, 0, 0, 1'b0,
             got);
    expect_fault_line("lost tail short", got, index);
    settle();

    // very-short-only tail: a legal prefix, caught by the watchdog alone
    index = find_line(lines, EXP_VSHORT, 8);
    cut = lines;
    lose(cut, index);
    run_case("lost tail vshort", make_cfg(MODE_TRIPLE, 10, 3, 2, 0), cut, FAULT_NONE, 0, 0, 1'b0,
             got);
    settle();
    legal_lines(lines, 10, 3, 2, MODE_TRIPLE, 5);
    cut = lines;
    lose(cut, find_line(lines, EXP_VSHORT, 8));
    run_case("lost tail vshort, watchdog", make_cfg(MODE_TRIPLE, 10, 3, 2, 7), cut, FAULT_GAP, 0,
             0, 1'b0, got);
    settle();
    legal_lines(lines, 10, 3, 2, MODE_TRIPLE, 5);
    run_case("tail vshort, watchdog", make_cfg(MODE_TRIPLE, 10, 3, 2, 7), lines, FAULT_NONE, 0, 0,
             1'b1, got);
    settle();
  endtask

  // exposure id 3 and very-short lines in frames that do not keep them
  task automatic test_ids();
    line_t    lines[$];
    line_t    cut[$];
    summary_t got;
    mode_e    modes[3];
    modes = '{MODE_LINEAR, MODE_DUAL, MODE_TRIPLE};

    foreach (modes[m]) begin
      legal_lines(lines, 8, 2, 3, modes[m], 3);
      cut = lines;
      cut.insert(5, '{EXP_ILLEGAL, 3, 1});
      run_case($sformatf("id 3 in %s", modes[m].name()), make_cfg(modes[m], 8, 2, 3, 0), cut,
               FAULT_ORDER, 0, 0, 1'b0, got);
      expect_fault_line("id 3", got, 5);
      settle();

      // after completion an id-3 line is still an order error, and no extra row
      cut = lines;
      cut.push_back('{EXP_ILLEGAL, 3, 1});
      run_case($sformatf("late id 3 in %s", modes[m].name()), make_cfg(modes[m], 8, 2, 3, 0), cut,
               FAULT_ORDER, 0, 0, 1'b1, got);
      if (got.extra_rows != 0) fail("id 3 taken for an extra row");
      settle();
    end

    // a dual frame fed the triple order keeps exactly its long and short lines
    legal_lines(lines, 9, 2, 3, MODE_TRIPLE, 3);
    run_case("vshort in dual", make_cfg(MODE_DUAL, 9, 2, 3, 0), lines, FAULT_NONE, 0, 0, 1'b1, got);
    if (got.stores != 2 * 9 - 1 || got.extra_rows != 0) fail("vshort in dual: lines stored");
    settle();

    // a forced linear frame fed all three keeps its long lines
    run_case("vshort in linear", make_cfg(MODE_LINEAR, 9, 2, 3, 0), lines, FAULT_NONE, 0, 0, 1'b1,
             got);
    if (got.stores != 9 - 1 || got.extra_rows != 0) fail("vshort in linear: lines stored");
    settle();

    // very-short lines after completion of a dual frame are not extra rows
    legal_lines(lines, 9, 2, 3, MODE_DUAL, 3);
    lines.push_back('{EXP_VSHORT, 3, 1});
    lines.push_back('{EXP_VSHORT, 3, 1});
    run_case("late vshort in dual", make_cfg(MODE_DUAL, 9, 2, 3, 0), lines, FAULT_NONE, 0, 0, 1'b1,
             got);
    if (got.extra_rows != 0) fail("late vshort in dual: extra row");
    settle();
  endtask

  // automatic linear and dual modes and their precedence
  task automatic test_fallback();
    line_t    lines[$];
    line_t    cut[$];
    summary_t got;
    int       index;

    // a triple frame fed long and short lines falls back to dual at short row V
    legal_lines(lines, 12, 3, 4, MODE_DUAL, 3);
    run_case("dual fallback", make_cfg(MODE_TRIPLE, 12, 3, 4, 0), lines, FAULT_NONE, 0, 1, 1'b1,
             got);
    if (got.stores != 2 * 12 - 1) fail("dual fallback: lines stored");
    settle();

    // then a very-short line is an order error
    cut = lines;
    cut.insert(find_line(lines, EXP_LONG, 9), '{EXP_VSHORT, 3, 1});
    run_case("vshort after dual", make_cfg(MODE_TRIPLE, 12, 3, 4, 0), cut, FAULT_ORDER, 0, 1,
             1'b0, got);
    settle();

    // a triple frame fed the long exposure alone runs linear and raises LINEAR only
    legal_lines(lines, 12, 3, 4, MODE_LINEAR, 3);
    run_case("linear from triple", make_cfg(MODE_TRIPLE, 12, 3, 4, 0), lines, FAULT_NONE, 1, 0,
             1'b1, got);
    settle();
    run_case("linear from dual", make_cfg(MODE_DUAL, 12, 3, 4, 0), lines, FAULT_NONE, 1, 0, 1'b1,
             got);
    settle();

    // short and very-short lines after the linear fallback are order errors
    cut = lines;
    cut.insert(6, '{EXP_SHORT, 3, 1});
    run_case("short after linear", make_cfg(MODE_TRIPLE, 12, 3, 4, 0), cut, FAULT_ORDER, 1, 0,
             1'b0, got);
    settle();
    cut = lines;
    cut.insert(6, '{EXP_VSHORT, 3, 1});
    run_case("vshort after linear", make_cfg(MODE_TRIPLE, 12, 3, 4, 0), cut, FAULT_ORDER, 1, 0,
             1'b0, got);
    settle();

    // a long line in the place of very-short row 0 is an order error, not a fallback
    legal_lines(lines, 12, 3, 4, MODE_TRIPLE, 3);
    cut = lines;
    index = find_line(lines, EXP_VSHORT, 0);
    lose(cut, index);
    lose(cut, index);
    run_case("long at vshort 0", make_cfg(MODE_TRIPLE, 12, 3, 4, 0), cut, FAULT_ORDER, 0, 0, 1'b0,
             got);
    settle();

    // the two delays of D = 32
    legal_lines(lines, 40, 31, 1, MODE_DUAL, 2);
    run_case("dual fallback V 1", make_cfg(MODE_TRIPLE, 40, 31, 1, 0), lines, FAULT_NONE, 0, 1,
             1'b1, got);
    settle();
    legal_lines(lines, 40, 24, 8, MODE_DUAL, 2);
    run_case("dual fallback V 8", make_cfg(MODE_TRIPLE, 40, 24, 8, 0), lines, FAULT_NONE, 0, 1,
             1'b1, got);
    settle();
    legal_lines(lines, 40, 24, 8, MODE_LINEAR, 2);
    run_case("linear fallback V 8", make_cfg(MODE_TRIPLE, 40, 24, 8, 0), lines, FAULT_NONE, 1, 0,
             1'b1, got);
    settle();
  endtask

  // only kept lines restart the line-gap watchdog
  task automatic test_watchdog();
    line_t    lines[$];
    line_t    cut[$];
    summary_t got;

    // dual frame fed three exposures: the last short line lost among very-short lines
    legal_lines(lines, 10, 2, 6, MODE_TRIPLE, 4);
    run_case("dual fed three", make_cfg(MODE_DUAL, 10, 2, 6, 10), lines, FAULT_NONE, 0, 0, 1'b1,
             got);
    settle();
    cut = lines;
    lose(cut, find_line(lines, EXP_SHORT, 9));
    run_case("dual fed three, short lost", make_cfg(MODE_DUAL, 10, 2, 6, 10), cut, FAULT_GAP, 0, 0,
             1'b0, got);
    settle();

    // forced linear frame fed two exposures: a long line lost between short lines
    legal_lines(lines, 10, 2, 0, MODE_DUAL, 4);
    run_case("linear fed two", make_cfg(MODE_LINEAR, 10, 2, 0, 10), lines, FAULT_NONE, 0, 0, 1'b1,
             got);
    settle();
    cut = lines;
    lose(cut, find_line(lines, EXP_LONG, 5));
    run_case("linear fed two, long lost", make_cfg(MODE_LINEAR, 10, 2, 0, 10), cut, FAULT_GAP, 0, 0,
             1'b0, got);
    settle();

    // forced linear frame fed three exposures
    legal_lines(lines, 10, 2, 3, MODE_TRIPLE, 3);
    cut = lines;
    lose(cut, find_line(lines, EXP_LONG, 6));
    run_case("linear fed three, long lost", make_cfg(MODE_LINEAR, 10, 2, 3, 10), cut, FAULT_GAP, 0,
             0, 1'b0, got);
    settle();

    // a discarded line starting in the clock of expiry does not hold the error off
    cut.delete();
    cut.push_back('{EXP_LONG, 4, 1});
    cut.push_back('{EXP_LONG, 8, 1});
    cut.push_back('{EXP_VSHORT, 4, 1});
    cut.push_back('{EXP_SHORT, 4, 1});
    run_case("discarded line at expiry", make_cfg(MODE_DUAL, 6, 2, 0, 7), cut, FAULT_GAP, 0, 0,
             1'b0, got);
    settle();

    // a kept line starting in the clock of expiry does
    cut.delete();
    cut.push_back('{EXP_LONG, 4, 1});
    cut.push_back('{EXP_LONG, 8, 1});
    cut.push_back('{EXP_SHORT, 4, 1});
    cut.push_back('{EXP_LONG, 4, 1});
    run_case("kept line at expiry", make_cfg(MODE_DUAL, 6, 2, 0, 7), cut, FAULT_NONE, 0, 0, 1'b0,
             got);
    settle();
  endtask

  // split frames
  function automatic frame_cfg_t make_split_cfg(bit triple_set, int height, int stagger,
                                                int stagger_vs, int gap_max);
    return '{1'b1, triple_set ? MODE_SPLIT_TRIPLE : MODE_SPLIT_DUAL, height, stagger, stagger_vs,
             gap_max, 1'b1};
  endfunction

  // Every expectation below is counted from the split order L0, S0, [VS0], L1, ... by hand: the
  // fault line is the index of the first illegal line in the list as sent.
  task automatic test_split_legal();
    line_t    lines[$];
    line_t    cut[$];
    summary_t got;
    int       shapes[7][3];
    // height, STAGGER, STAGGER_VS as the frame set holds them
    shapes = '{'{3, 0, 0}, '{3, 63, 15}, '{4, 1, 1}, '{9, 0, 15}, '{17, 63, 0}, '{40, 32, 8},
               '{3, 2, 9}};
    foreach (shapes[i]) begin
      legal_lines(lines, shapes[i][0], 0, 0, MODE_SPLIT_TRIPLE, 3);
      run_case($sformatf("split triple %0d", i), make_split_cfg(1'b1, shapes[i][0], shapes[i][1],
               shapes[i][2], 0), lines, FAULT_NONE, 0, 0, 1'b1, got);
      if (got.stores != 3 * shapes[i][0] - 1 || got.extra_rows != 0)
        fail($sformatf("split triple %0d: %0d lines stored", i, got.stores));
      legal_lines(lines, shapes[i][0], 0, 0, MODE_SPLIT_DUAL, 2);
      run_case($sformatf("split dual %0d", i), make_split_cfg(1'b0, shapes[i][0], shapes[i][1],
               shapes[i][2], 0), lines, FAULT_NONE, 0, 0, 1'b1, got);
      if (got.stores != 2 * shapes[i][0] - 1 || got.extra_rows != 0)
        fail($sformatf("split dual %0d: %0d lines stored", i, got.stores));
    end

    // a long frame at the largest height
    legal_lines(lines, 4094, 0, 0, MODE_SPLIT_TRIPLE, 2);
    run_case("split triple 4094", make_split_cfg(1'b1, 4094, 63, 15, 0), lines, FAULT_NONE, 0, 0,
             1'b1, got);
    settle();

    // split dual discards very-short lines, also after completion
    legal_lines(lines, 6, 0, 0, MODE_SPLIT_TRIPLE, 3);
    lines.push_back('{EXP_VSHORT, 3, 1});
    run_case("split dual fed three", make_split_cfg(1'b0, 6, 0, 0, 0), lines, FAULT_NONE, 0, 0,
             1'b1, got);
    if (got.stores != 2 * 6 - 1 || got.extra_rows != 0) fail("split dual fed three: lines stored");
    settle();

    // forced linear wins over SPLIT
    run_case("split forced linear", '{1'b1, MODE_LINEAR, 6, 0, 0, 0, 1'b1}, lines, FAULT_NONE, 0,
             0, 1'b1, got);
    if (got.stores != 6 - 1 || got.extra_rows != 0) fail("split forced linear: lines stored");
    settle();

    // extra rows after completion
    legal_lines(lines, 5, 0, 0, MODE_SPLIT_TRIPLE, 3);
    lines.push_back('{EXP_SHORT, 3, 1});
    run_case("split triple extra row", make_split_cfg(1'b1, 5, 7, 3, 0), lines, FAULT_NONE, 0, 0,
             1'b1, got);
    if (got.extra_rows != 1) fail("split triple extra row: not reported");
    settle();
    legal_lines(lines, 5, 0, 0, MODE_SPLIT_DUAL, 3);
    lines.push_back('{EXP_LONG, 3, 1});
    run_case("split dual extra row", make_split_cfg(1'b0, 5, 0, 0, 0), lines, FAULT_NONE, 0, 0,
             1'b1, got);
    if (got.extra_rows != 1) fail("split dual extra row: not reported");
    settle();

    // id 3 inside and after a split frame
    legal_lines(lines, 5, 0, 0, MODE_SPLIT_TRIPLE, 3);
    cut = lines;
    cut.insert(4, '{EXP_ILLEGAL, 3, 1});
    run_case("split id 3", make_split_cfg(1'b1, 5, 0, 0, 0), cut, FAULT_ORDER, 0, 0, 1'b0, got);
    expect_fault_line("split id 3", got, 4);
    settle();
    cut = lines;
    cut.push_back('{EXP_ILLEGAL, 3, 1});
    run_case("split late id 3", make_split_cfg(1'b1, 5, 0, 0, 0), cut, FAULT_ORDER, 0, 0, 1'b1,
             got);
    if (got.extra_rows != 0) fail("split late id 3 taken for an extra row");
    settle();
  endtask

  // one lost line at each position of the first, a middle and the last row
  task automatic lost_split(bit triple_set, int height, int row, int exposure, fault_e fault,
                            int fault_line, int linear_enters, int dual_enters);
    line_t    lines[$];
    summary_t got;
    string    name;
    name = $sformatf("split %s lost %0d of row %0d", triple_set ? "triple" : "dual", exposure, row);
    legal_lines(lines, height, 0, 0, triple_set ? MODE_SPLIT_TRIPLE : MODE_SPLIT_DUAL, 3);
    lose(lines, (triple_set ? 3 : 2) * row + exposure);
    run_case(name, make_split_cfg(triple_set, height, 0, 0, 0), lines, fault, linear_enters,
             dual_enters, 1'b0, got);
    if (fault == FAULT_ORDER) expect_fault_line(name, got, fault_line);
    settle();
  endtask

  task automatic test_split_lost();
    line_t    lines[$];
    summary_t got;
    // The fallbacks are still decided after an order error, as in staggered frames, so a frame
    // that is already bad can raise LINEAR at L1.
    // split dual, H = 7: L(r) at 2r, S(r) at 2r + 1
    // L0 lost: S0 starts the frame as long row 0, L1 comes before any short line, S1 is an error
    lost_split(1'b0, 7, 0, EXP_LONG, FAULT_ORDER, 2, 1, 0);
    lost_split(1'b0, 7, 0, EXP_SHORT, FAULT_ORDER, 2, 1, 0);
    lost_split(1'b0, 7, 3, EXP_LONG, FAULT_ORDER, 6, 0, 0);
    lost_split(1'b0, 7, 3, EXP_SHORT, FAULT_ORDER, 7, 0, 0);
    lost_split(1'b0, 7, 6, EXP_LONG, FAULT_ORDER, 12, 0, 0);
    lost_split(1'b0, 7, 6, EXP_SHORT, FAULT_NONE, 0, 0, 0);

    // split triple, H = 7: L(r) at 3r, S(r) at 3r + 1, VS(r) at 3r + 2
    lost_split(1'b1, 7, 0, EXP_LONG, FAULT_ORDER, 1, 1, 0);
    lost_split(1'b1, 7, 0, EXP_SHORT, FAULT_ORDER, 1, 1, 0);
    lost_split(1'b1, 7, 0, EXP_VSHORT, FAULT_ORDER, 4, 0, 1);
    lost_split(1'b1, 7, 3, EXP_LONG, FAULT_ORDER, 9, 0, 0);
    lost_split(1'b1, 7, 3, EXP_SHORT, FAULT_ORDER, 10, 0, 0);
    lost_split(1'b1, 7, 3, EXP_VSHORT, FAULT_ORDER, 11, 0, 0);
    lost_split(1'b1, 7, 6, EXP_LONG, FAULT_ORDER, 18, 0, 0);
    lost_split(1'b1, 7, 6, EXP_SHORT, FAULT_ORDER, 19, 0, 0);
    lost_split(1'b1, 7, 6, EXP_VSHORT, FAULT_NONE, 0, 0, 0);

    // the lost last line is caught by the watchdog
    legal_lines(lines, 7, 0, 0, MODE_SPLIT_TRIPLE, 5);
    lose(lines, lines.size() - 1);
    run_case("split triple last lost, watchdog", make_split_cfg(1'b1, 7, 0, 0, 7), lines,
             FAULT_GAP, 0, 0, 1'b0, got);
    settle();
    legal_lines(lines, 7, 0, 0, MODE_SPLIT_TRIPLE, 5);
    run_case("split triple, watchdog", make_split_cfg(1'b1, 7, 0, 0, 7), lines, FAULT_NONE, 0, 0,
             1'b1, got);
    settle();
  endtask

  task automatic test_split_fallback();
    line_t    lines[$];
    line_t    cut[$];
    summary_t got;

    // long lines alone: linear at L1, in either split mode, and LINEAR only
    legal_lines(lines, 8, 0, 0, MODE_LINEAR, 3);
    run_case("split dual to linear", make_split_cfg(1'b0, 8, 0, 0, 0), lines, FAULT_NONE, 1, 0,
             1'b1, got);
    if (got.stores != 8 - 1) fail("split dual to linear: lines stored");
    settle();
    run_case("split triple to linear", make_split_cfg(1'b1, 8, 63, 15, 0), lines, FAULT_NONE, 1, 0,
             1'b1, got);
    settle();

    // long and short lines: split triple runs as split dual from L1
    legal_lines(lines, 8, 0, 0, MODE_SPLIT_DUAL, 3);
    run_case("split triple to dual", make_split_cfg(1'b1, 8, 0, 0, 0), lines, FAULT_NONE, 0, 1,
             1'b1, got);
    if (got.stores != 2 * 8 - 1) fail("split triple to dual: lines stored");
    settle();

    // a line of an exposure given up is an order error
    cut = lines;
    cut.insert(7, '{EXP_VSHORT, 3, 1});
    run_case("vshort after split dual", make_split_cfg(1'b1, 8, 0, 0, 0), cut, FAULT_ORDER, 0, 1,
             1'b0, got);
    expect_fault_line("vshort after split dual", got, 7);
    settle();
    legal_lines(lines, 8, 0, 0, MODE_LINEAR, 3);
    cut = lines;
    cut.insert(4, '{EXP_SHORT, 3, 1});
    run_case("short after split linear", make_split_cfg(1'b0, 8, 0, 0, 0), cut, FAULT_ORDER, 1, 0,
             1'b0, got);
    expect_fault_line("short after split linear", got, 4);
    settle();
    cut = lines;
    cut.insert(4, '{EXP_VSHORT, 3, 1});
    run_case("vshort after split linear", make_split_cfg(1'b1, 8, 0, 0, 0), cut, FAULT_ORDER, 1, 0,
             1'b0, got);
    expect_fault_line("vshort after split linear", got, 4);
    settle();

    // a short line where very-short row 0 is due is an order error, not a fallback
    legal_lines(lines, 8, 0, 0, MODE_SPLIT_TRIPLE, 3);
    cut = lines;
    lose(cut, 2);
    lose(cut, 2);
    run_case("short at split vshort 0", make_split_cfg(1'b1, 8, 0, 0, 0), cut, FAULT_ORDER, 0, 0,
             1'b0, got);
    expect_fault_line("short at split vshort 0", got, 2);
    settle();
  endtask

  // split frames fed staggered orders, and staggered frames fed split orders
  task automatic test_split_cross();
    line_t    lines[$];
    summary_t got;

    // the split dual order is the dual order at STAGGER 1, both ways
    legal_lines(lines, 9, 1, 0, MODE_DUAL, 3);
    run_case("split dual fed dual S1", make_split_cfg(1'b0, 9, 5, 2, 0), lines, FAULT_NONE, 0, 0,
             1'b1, got);
    settle();
    legal_lines(lines, 9, 0, 0, MODE_SPLIT_DUAL, 3);
    run_case("dual S1 fed split dual", make_cfg(MODE_DUAL, 9, 1, 0, 0), lines, FAULT_NONE, 0, 0,
             1'b1, got);
    settle();

    // L0, L1, L2, S0: linear at L1, S0 an order error
    legal_lines(lines, 9, 3, 0, MODE_DUAL, 3);
    run_case("split dual fed dual S3", make_split_cfg(1'b0, 9, 3, 0, 0), lines, FAULT_ORDER, 1, 0,
             1'b0, got);
    expect_fault_line("split dual fed dual S3", got, 3);
    settle();

    // L0, S0, L1, VS0: dual at L1, VS0 an order error
    legal_lines(lines, 9, 1, 1, MODE_TRIPLE, 3);
    run_case("split triple fed triple S1 V1", make_split_cfg(1'b1, 9, 1, 1, 0), lines, FAULT_ORDER,
             0, 1, 1'b0, got);
    expect_fault_line("split triple fed triple S1 V1", got, 3);
    settle();

    // L0, L1, L2, S0, L3, VS0: linear at L1
    legal_lines(lines, 9, 3, 2, MODE_TRIPLE, 3);
    run_case("split triple fed triple S3 V2", make_split_cfg(1'b1, 9, 3, 2, 0), lines, FAULT_ORDER,
             1, 0, 1'b0, got);
    expect_fault_line("split triple fed triple S3 V2", got, 3);
    settle();

    // staggered frames with STAGGER 2: S0 after L0 is an order error
    legal_lines(lines, 9, 0, 0, MODE_SPLIT_DUAL, 3);
    run_case("dual S2 fed split dual", make_cfg(MODE_DUAL, 9, 2, 0, 0), lines, FAULT_ORDER, 0, 0,
             1'b0, got);
    expect_fault_line("dual S2 fed split dual", got, 1);
    settle();
    legal_lines(lines, 9, 0, 0, MODE_SPLIT_TRIPLE, 3);
    run_case("triple S2 fed split triple", make_cfg(MODE_TRIPLE, 9, 2, 3, 0), lines, FAULT_ORDER, 0,
             0, 1'b0, got);
    expect_fault_line("triple S2 fed split triple", got, 1);
    settle();

    // a triple frame at STAGGER 1 takes L0, S0, then wants L1 before VS0
    run_case("triple S1 fed split triple", make_cfg(MODE_TRIPLE, 9, 1, 1, 0), lines, FAULT_ORDER, 0,
             0, 1'b0, got);
    expect_fault_line("triple S1 fed split triple", got, 2);
    settle();
  endtask

  // only kept lines restart the watchdog in split frames too
  task automatic test_split_watchdog();
    line_t    lines[$];
    line_t    cut[$];
    summary_t got;

    // split dual fed three captures: a lost short line among discarded very-short lines
    legal_lines(lines, 8, 0, 0, MODE_SPLIT_TRIPLE, 4);
    run_case("split dual fed three, watchdog", make_split_cfg(1'b0, 8, 0, 0, 9), lines, FAULT_NONE,
             0, 0, 1'b1, got);
    settle();
    cut = lines;
    lose(cut, 3 * 7 + 1);
    run_case("split dual fed three, last short lost", make_split_cfg(1'b0, 8, 0, 0, 9), cut,
             FAULT_GAP, 0, 0, 1'b0, got);
    settle();

    // forced linear with SPLIT set, fed three captures: a long line lost
    cut = lines;
    lose(cut, 3 * 7);
    run_case("split forced linear, long lost", '{1'b1, MODE_LINEAR, 8, 0, 0, 13, 1'b1}, cut,
             FAULT_GAP, 0, 0, 1'b0, got);
    settle();
    run_case("split forced linear, watchdog", '{1'b1, MODE_LINEAR, 8, 0, 0, 13, 1'b1}, lines,
             FAULT_NONE, 0, 0, 1'b1, got);
    settle();
  endtask

  task automatic test_split();
    test_split_legal();
    test_split_lost();
    test_split_fallback();
    test_split_cross();
    test_split_watchdog();
  endtask

  // Fallbacks once a line has broken the order ("Automatic fallback"): a line is in the place of
  // very-short row 0 when no very-short line has been counted, the short lines counted number V
  // (one in a split frame) or at least H, and, in a staggered frame, the long lines counted number
  // S more than the short lines or at least H. The reference above stops at the first fault, so
  // each case's DUAL count is worked out below from that rule by hand.
  task automatic test_after_bad();
    line_t    lines[$];
    line_t    cut[$];
    summary_t got;
    int       index;

    // H 13, S 6, V 6: the line in the place of VS0 (line time 12) arrives with the long id, so 13
    // long and 6 short lines are counted when S6 arrives: DUAL at S6. S12 completes the frame as
    // dual, and VS7 to VS12 are extra rows
    legal_lines(lines, 13, 6, 6, MODE_TRIPLE, 3);
    cut = lines;
    index = find_line(lines, EXP_VSHORT, 0);
    cut[index].exposure = EXP_LONG;
    run_case("long in place of vshort 0, then S6", make_cfg(MODE_TRIPLE, 13, 6, 6, 0), cut,
             FAULT_ORDER, 0, 1, 1'b0, got);
    expect_fault_line("long in place of vshort 0, then S6", got, index);
    expect_after_bad("long in place of vshort 0, then S6", got, find_line(lines, EXP_SHORT, 6), 6);
    settle();

    // an extra short line after S0: 6 short lines are counted from S4 on, with 10 or 11 long
    // lines, never 12, and VS0 arrives before the short count reaches H: no DUAL
    cut = lines;
    index = find_line(lines, EXP_SHORT, 0) + 1;
    cut.insert(index, '{EXP_SHORT, 3, 1});
    run_case("extra short, triple", make_cfg(MODE_TRIPLE, 13, 6, 6, 0), cut, FAULT_ORDER, 0, 0,
             1'b0, got);
    expect_fault_line("extra short, triple", got, index);
    expect_after_bad("extra short, triple", got, -1, 0);
    settle();

    // L3 and VS0 lost: S6 arrives with 6 short lines counted but 11 long ones, not 12: no DUAL
    cut = lines;
    lose(cut, find_line(lines, EXP_VSHORT, 0));
    lose(cut, find_line(lines, EXP_LONG, 3));
    run_case("L3 and VS0 lost", make_cfg(MODE_TRIPLE, 13, 6, 6, 0), cut, FAULT_ORDER, 0, 0, 1'b0,
             got);
    expect_fault_line("L3 and VS0 lost", got, find_line(lines, EXP_SHORT, 0) - 1);
    expect_after_bad("L3 and VS0 lost", got, -1, 0);
    settle();

    // the dual order with an extra short line after S0: S12 arrives with 13 long and 13 short
    // lines counted, at least H each: DUAL at S12, which completes the frame
    legal_lines(lines, 13, 6, 6, MODE_DUAL, 3);
    cut = lines;
    index = find_line(lines, EXP_SHORT, 0) + 1;
    cut.insert(index, '{EXP_SHORT, 3, 1});
    run_case("extra short, dual order", make_cfg(MODE_TRIPLE, 13, 6, 6, 0), cut, FAULT_ORDER, 0,
             1, 1'b0, got);
    expect_fault_line("extra short, dual order", got, index);
    expect_after_bad("extra short, dual order", got, cut.size() - 1, 0);
    settle();

    // split triple: an id-3 line in the place of VS0, then L1 with one short line counted: DUAL
    // at L1. S7 completes the frame as split dual, and VS7 is an extra row
    legal_lines(lines, 8, 0, 0, MODE_SPLIT_TRIPLE, 3);
    cut = lines;
    cut[2].exposure = EXP_ILLEGAL;
    run_case("split id 3 in place of vshort 0", make_split_cfg(1'b1, 8, 0, 0, 0), cut,
             FAULT_ORDER, 0, 1, 1'b0, got);
    expect_fault_line("split id 3 in place of vshort 0", got, 2);
    expect_after_bad("split id 3 in place of vshort 0", got, 3, 1);
    settle();

    // split triple: an extra short line after S0 and VS0 lost: L1 arrives with 2 short lines
    // counted, and VS1 is counted before the short count reaches H: no DUAL
    cut = lines;
    lose(cut, 2);
    cut.insert(2, '{EXP_SHORT, 3, 1});
    run_case("split extra short, VS0 lost", make_split_cfg(1'b1, 8, 0, 0, 0), cut, FAULT_ORDER, 0,
             0, 1'b0, got);
    expect_fault_line("split extra short, VS0 lost", got, 2);
    expect_after_bad("split extra short, VS0 lost", got, -1, 0);
    settle();

    // split triple fed split dual with an extra short line after S0: L7 arrives with 8 short
    // lines counted, at least H: DUAL at L7, which completes the frame, and S7 is an extra row
    legal_lines(lines, 8, 0, 0, MODE_SPLIT_DUAL, 3);
    cut = lines;
    cut.insert(2, '{EXP_SHORT, 3, 1});
    run_case("split extra short, split dual order", make_split_cfg(1'b1, 8, 0, 0, 0), cut,
             FAULT_ORDER, 0, 1, 1'b0, got);
    expect_fault_line("split extra short, split dual order", got, 2);
    expect_after_bad("split extra short, split dual order", got, cut.size() - 2, 1);
    settle();
  endtask

  // H 40, S 8, V 1: long row 0, then 4,090 short lines. One long line is counted throughout,
  // never 8 more than the short lines nor at least H, so no line is in the place of very-short
  // row 0 and no DUAL may be raised.
  task automatic test_count_wrap();
    line_t    lines[$];
    summary_t got;
    lines.push_back('{EXP_LONG, 2, 1});
    repeat (4090) lines.push_back('{EXP_SHORT, 2, 1});
    run_case("4,090 short lines after long row 0", make_cfg(MODE_TRIPLE, 40, 8, 1, 0), lines,
             FAULT_ORDER, 0, 0, 1'b0, got);
    expect_fault_line("4,090 short lines after long row 0", got, 1);
    expect_after_bad("4,090 short lines after long row 0", got, -1, 0);
    settle();
  endtask

  // random frames with random faults, against the reference
  task automatic test_random(int frames, bit with_split = 1'b0);
    line_t    lines[$];
    summary_t got;
    frame_cfg_t config_set;
    mode_e    sent;
    int       faults;
    int       seen[string];
    string    outcomes[6];

    outcomes = '{"order error", "gap error", "linear fallback", "dual fallback", "extra row",
                 "complete"};
    for (int f = 0; f < frames; f++) begin
      config_set.enable = ($urandom % 10) != 0;
      config_set.mode = mode_e'($urandom % (with_split ? 5 : 3));
      config_set.stagger = 1 + $urandom % 6;
      config_set.stagger_vs = config_set.mode == MODE_TRIPLE ? 1 + $urandom % 8 : $urandom % 16;
      config_set.height = config_set.stagger + (config_set.mode == MODE_TRIPLE ?
          config_set.stagger_vs : 0) + 1 + $urandom % 8;
      config_set.gap_max = ($urandom % 2) ? 0 : 4 + $urandom % 12;
      config_set.split_set = 1'b0;
      case ($urandom % 6)
        0: sent = MODE_LINEAR;
        1, 2: sent = MODE_DUAL;
        default: sent = MODE_TRIPLE;
      endcase
      // split frames take any stagger, and are mostly fed a split order
      if (with_split) begin
        config_set.split_set = config_set.mode == MODE_LINEAR && ($urandom % 2);
        if (config_set.mode == MODE_SPLIT_DUAL || config_set.mode == MODE_SPLIT_TRIPLE) begin
          config_set.stagger = $urandom % 64;
          config_set.stagger_vs = $urandom % 16;
          config_set.height = 3 + $urandom % 8;
        end
        if ($urandom % 3 != 0) sent = ($urandom % 2) ? MODE_SPLIT_DUAL : MODE_SPLIT_TRIPLE;
      end
      if (with_split && config_set.mode inside {MODE_SPLIT_DUAL, MODE_SPLIT_TRIPLE})
        legal_lines(lines, config_set.height, 1 + $urandom % 2,
                    sent == MODE_TRIPLE ? 1 + $urandom % 2 : 0, sent, 1);
      else
        legal_lines(lines, config_set.height, config_set.stagger,
                    sent == MODE_TRIPLE ? 1 + $urandom % 8 : 0, sent, 1);
      if (sent == MODE_TRIPLE && config_set.mode == MODE_TRIPLE && ($urandom % 2))
        legal_lines(lines, config_set.height, config_set.stagger, config_set.stagger_vs, sent, 1);
      faults = $urandom % 4;
      for (int k = 0; k < faults && lines.size() > 2; k++) begin
        int at;
        at = 1 + $urandom % (lines.size() - 1);
        case ($urandom % 5)
          0: lines.delete(at);
          1: lines.insert(at, '{$urandom % 4, 1, 0});
          2: lines[at].exposure = $urandom % 4;
          3: lines.push_back('{$urandom % 3, 1, 0});
          default: lines = lines[0:at];
        endcase
      end
      foreach (lines[i]) begin
        lines[i].space = 1 + $urandom % 6;
        lines[i].close = $urandom % lines[i].space;
      end
      run_frame(config_set, lines, got);
      if (got.fault == FAULT_ORDER) seen["order error"]++;
      if (got.fault == FAULT_GAP) seen["gap error"]++;
      if (got.linear_enters != 0) seen["linear fallback"]++;
      if (got.dual_enters != 0) seen["dual fallback"]++;
      if (got.extra_rows != 0) seen["extra row"]++;
      if (got.complete_seen) seen["complete"]++;
      repeat ($urandom % 3) drive(1'b0, 1'b0, $urandom % 4, 1'b0);
    end

    // outcomes the random frames must reach
    foreach (seen[name]) $display("%0d frames: %s", seen[name], name);
    foreach (outcomes[i])
      if (!seen.exists(outcomes[i])) fail({"random frames never reached: ", outcomes[i]});
  endtask

  // intake: exposure ids, the committed mode and the wake of the stagger buffer
  logic                                rx_stopped;
  logic          [  MSA_IN_DATA_W-1:0] rx_tdata;
  logic          [  MSA_IN_USER_W-1:0] rx_tuser;
  logic                                rx_tlast;
  logic                                rx_tvalid;
  logic                                rx_tready;
  msa_cfg_t                            rx_cfg;
  logic                                rx_commit;
  logic                                rx_sof_pending;
  logic                                rx_frame_start;
  logic                                rx_frame_enable;
  logic                                rx_frame_linear;
  logic                                rx_frame_triple;
  logic                                rx_frame_split;
  logic          [                3:0] rx_frame_stagger_vs;
  msa_col_idx_t                        rx_frame_width;
  msa_row_idx_t                        rx_frame_height;
  logic          [                5:0] rx_frame_stagger;
  logic          [               19:0] rx_frame_gap_max;
  logic                                rx_line_start;
  msa_exposure_e                       rx_line_exposure;
  logic                                rx_line_end;
  logic                                rx_line_abort;
  logic                                rx_line_fault;
  logic                                rx_word_valid;
  logic          [MSA_WORD_DATA_W-1:0] rx_word_data;
  logic                                rx_stagger_wake;
  msa_events_t                         rx_events;
  logic                                rx_busy;

  msa_rx u_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_frame       (rx_cfg),
      .cfg_pending     (rx_cfg),
      .stopped         (rx_stopped),
      .s_axis_tdata    (rx_tdata),
      .s_axis_tuser    (rx_tuser),
      .s_axis_tlast    (rx_tlast),
      .s_axis_tvalid   (rx_tvalid),
      .s_axis_tready   (rx_tready),
      .commit          (rx_commit),
      .sof_pending     (rx_sof_pending),
      .frame_start     (rx_frame_start),
      .frame_enable    (rx_frame_enable),
      .frame_linear    (rx_frame_linear),
      .frame_triple    (rx_frame_triple),
      .frame_split     (rx_frame_split),
      .frame_stagger_vs(rx_frame_stagger_vs),
      .frame_width     (rx_frame_width),
      .frame_height    (rx_frame_height),
      .frame_stagger   (rx_frame_stagger),
      .frame_gap_max   (rx_frame_gap_max),
      .line_start      (rx_line_start),
      .line_exposure   (rx_line_exposure),
      .line_end        (rx_line_end),
      .line_abort      (rx_line_abort),
      .line_fault      (rx_line_fault),
      .word_valid      (rx_word_valid),
      .word_data       (rx_word_data),
      .stagger_wake    (rx_stagger_wake),
      .events          (rx_events),
      .busy            (rx_busy)
  );

  int  rx_sent_ids     [$];
  int  rx_line_count;
  bit  rx_want_triple;
  bit  rx_want_linear;
  bit  rx_want_split;
  bit  rx_dropping;

  // lines of the frame in flight, in order; the first is the start-of-frame line
  always @(posedge clk) begin
    if (rst_n && test_name == "rx") begin
      if (rx_frame_start) begin
        checks++;
        if (rx_frame_triple !== rx_want_triple || rx_frame_linear !== rx_want_linear ||
            rx_frame_split !== rx_want_split || rx_frame_stagger_vs !== rx_cfg.stagger_vs)
          fail($sformatf("intake mode: triple %b linear %b split %b stagger_vs %0d",
                         rx_frame_triple, rx_frame_linear, rx_frame_split, rx_frame_stagger_vs));
        rx_line_count = 0;
      end
      if (rx_line_start) begin
        int id;
        id = rx_sent_ids[rx_line_count];
        if (rx_frame_start) id = EXP_LONG;
        rx_dropping = id == EXP_SHORT && rx_want_linear || id == EXP_VSHORT && !rx_want_triple;
        checks++;
        if (int'(rx_line_exposure) != id)
          fail($sformatf("intake line %0d: exposure %0d, sent %0d", rx_line_count,
                         rx_line_exposure, id));
        rx_line_count++;
      end
      if ((rx_line_start || rx_line_end || rx_word_valid) && !rx_frame_start) begin
        checks++;
        if (rx_stagger_wake !== !rx_dropping)
          fail($sformatf("intake line %0d: wake %b with the line %s", rx_line_count - 1,
                         rx_stagger_wake, rx_dropping ? "discarded" : "kept"));
      end
      if (rx_frame_start && rx_stagger_wake !== 1'b1) fail("intake: start of frame without wake");
    end
  end

  task automatic rx_frame(bit linear_force, bit triple_set, int ids[$], bit split_set = 1'b0);
    rx_want_linear = linear_force;
    rx_want_triple = triple_set && !linear_force;
    rx_want_split = split_set && !linear_force;
    rx_cfg.split = split_set;
    rx_sent_ids = ids;
    rx_cfg.enable = 1'b1;
    rx_cfg.linear_force = linear_force;
    rx_cfg.triple = triple_set;
    rx_cfg.stagger_vs = 4'($urandom);
    rx_cfg.width = MSA_COL_W'(16);
    foreach (ids[i]) begin
      for (int beat = 0; beat < 4; beat++) begin
        @(negedge clk);
        rx_tvalid = 1'b1;
        rx_tdata = MSA_IN_DATA_W'($urandom);
        rx_tuser = {2'(ids[i]), i == 0 && beat == 0};
        rx_tlast = beat == 3;
      end
      @(negedge clk);
      rx_tvalid = 1'b0;
      rx_tuser = 3'($urandom);
    end
    repeat (4) @(negedge clk);
  endtask

  task automatic test_rx();
    int ids[$];
    for (int f = 0; f < 24; f++) begin
      ids.delete();
      for (int i = 0; i < 10; i++) ids.push_back($urandom % 4);
      rx_frame(f % 3 == 0, f % 2 == 0, ids, f % 5 < 2);
    end
    checks++;
    if (rx_events != '0) fail("intake raised an event on well-formed lines");
  endtask

  initial begin
    rst_n            = 1'b0;
    frame_start      = 1'b0;
    frame_enable     = 1'b0;
    frame_linear     = 1'b0;
    frame_triple     = 1'b0;
    frame_split      = 1'b0;
    frame_height     = '0;
    frame_stagger    = '0;
    frame_stagger_vs = '0;
    frame_gap_max    = '0;
    line_start       = 1'b0;
    line_exposure    = MSA_EXP_LONG;
    line_close       = 1'b0;
    rx_stopped       = 1'b0;
    rx_tvalid        = 1'b0;
    rx_tdata         = '0;
    rx_tuser         = '0;
    rx_tlast         = 1'b0;
    rx_cfg           = '0;
    m_on             = 1'b0;
    m_seq            = {};
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;

    case (test_name)
      "legal": test_legal();
      "lost": test_lost();
      "ids": test_ids();
      "fallback": test_fallback();
      "watchdog": test_watchdog();
      "random": test_random(20000);
      "split": test_split();
      "split_random": test_random(20000, 1'b1);
      "rx": test_rx();
      "after_bad": test_after_bad();
      "count_wrap": test_count_wrap();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    settle();
    repeat (4) drive(1'b0, 1'b0, 0, 1'b0);

    if (checks == 0) fail("nothing was checked");
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
