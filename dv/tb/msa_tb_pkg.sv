package msa_tb_pkg;
  import msa_pkg::*;
  import msa_model_pkg::*;

  // the variant under test, which the commit of the motion vector depends on
  bit tb_front = 1'b1;

  // run status
  int unsigned errors;
  int unsigned checks;
  int unsigned error_print_limit = 40;
  longint unsigned cycle;

  // A Verilator build copies a function into every caller, and these have thousands of callers.
  // The methods of a class are compiled once, so the package functions only forward to them.
  class msa_tb_report;
    static function void error(string text);
      errors++;
      if (errors <= error_print_limit) $display("ERROR at cycle %0d: %s", cycle, text);
      if (errors == error_print_limit) $display("further errors are counted but not printed");
    endfunction

    static function void check(bit condition, string text);
      checks++;
      if (!condition) error(text);
    endfunction
  endclass

  function automatic void tb_error(string text);
    msa_tb_report::error(text);
  endfunction

  function automatic void tb_check(bit condition, string text);
    msa_tb_report::check(condition, text);
  endfunction

  // output beats, in order of acceptance
  typedef struct {
    logic [31:0]     data;
    bit              sof;
    bit              last;
    longint unsigned cycle;
  } msa_beat_t;

  msa_beat_t out_beats[$];
  int unsigned out_consumed;

  // sink control and throughput figures
  int unsigned sink_ready_permille = 1000;
  bit sink_stall;
  bit throughput_enable;
  longint unsigned throughput_rows;
  longint unsigned throughput_beats;
  longint unsigned throughput_ready_cycles;
  longint unsigned throughput_bubbles;
  longint unsigned throughput_worst_row_bubbles;

  // sensor figures
  longint unsigned in_beats;
  longint unsigned in_lost;
  longint unsigned in_sof_count;
  longint unsigned in_sof_cycles[$];
  int unsigned sensor_gap_permille;

  // axi memory figures
  longint unsigned axi_requests;
  longint unsigned axi_read_bytes;
  longint unsigned axi_write_bytes;
  int unsigned axi_writes_outstanding;

  // power monitors, one entry per bound instance
  typedef enum int {
    POWER_RAM_SP,
    POWER_RAM_1R1W,
    POWER_CLK_GATE
  } msa_power_kind_e;

  string power_name[$];
  msa_power_kind_e power_kind[$];
  longint unsigned power_total[$];
  longint unsigned power_blank[$];
  longint unsigned power_window[$];
  longint unsigned power_blank_awake[$];
  longint unsigned power_blank_first[$];
  longint unsigned power_blank_last[$];
  bit power_asleep_now[$];
  bit power_in_blanking;
  bit power_in_window;

  function automatic int power_register(string name, msa_power_kind_e kind);
    power_name.push_back(name);
    power_kind.push_back(kind);
    power_total.push_back(0);
    power_blank.push_back(0);
    power_window.push_back(0);
    power_blank_awake.push_back(0);
    power_blank_first.push_back(0);
    power_blank_last.push_back(0);
    power_asleep_now.push_back(1'b0);
    return power_name.size() - 1;
  endfunction

  function automatic void power_count(int index);
    power_total[index]++;
    if (power_in_blanking) begin
      power_blank[index]++;
      if (power_blank_first[index] == 0) power_blank_first[index] = cycle;
      power_blank_last[index] = cycle;
    end
    if (power_in_window) power_window[index]++;
  endfunction

  function automatic void power_clear_window();
    foreach (power_window[i]) power_window[i] = 0;
  endfunction

  function automatic string power_kind_name(msa_power_kind_e kind);
    case (kind)
      POWER_RAM_SP: return "ram_sp";
      POWER_RAM_1R1W: return "ram_1r1w";
      default: return "clk_gate";
    endcase
  endfunction

  // substring search, for classifying instances by their path
  function automatic bit contains(string text, string part);
    if (part.len() > text.len()) return 0;
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1;
    end
    return 0;
  endfunction

  // one sensor line, whose exposure id is {vshort_exp, short_exp} (both set is the illegal id 3)
  typedef struct {
    bit short_exp;
    bit vshort_exp;
    int row;
    int beats;
    bit tlast;
    bit sof;
    int gap;
  } msa_line_t;

  typedef enum int {
    EXPECT_GOOD,
    EXPECT_BAD,
    EXPECT_NONE,
    EXPECT_CUT,
    EXPECT_GOOD_OR_NONE,
    EXPECT_GOOD_OR_BAD
  } msa_expect_e;

  function automatic int line_exposure(msa_line_t line);
    return 2 * int'(line.vshort_exp) + int'(line.short_exp);
  endfunction

  function automatic string exposure_prefix(int exposure);
    case (exposure)
      0: return "L";
      1: return "S";
      2: return "VS";
      default: return "X";
    endcase
  endfunction

  function automatic string expect_name(msa_expect_e kind);
    case (kind)
      EXPECT_GOOD: return "good";
      EXPECT_BAD: return "bad";
      EXPECT_NONE: return "none";
      EXPECT_CUT: return "cut";
      EXPECT_GOOD_OR_NONE: return "good or none";
      default: return "good or bad";
    endcase
  endfunction

  class msa_frame;
    string name;
    msa_cfg_t pending;
    msa_cfg_t cfg;
    bit cfg_err;
    bit linear;
    bit triple;
    bit split;
    bit send_vshort;
    int sensor_stagger_vs;
    int width;
    int height;
    msa_code_t long_px[];
    msa_code_t short_px[];
    msa_code_t vshort_px[];
    msa_line_t lines[$];
    logic [31:0] beats[];
    bit error_mask[];
    msa_expect_e expect_kind;
    int vblank;
    int out_start;
    int out_count;
    int fill_from;

    function new(string name, msa_cfg_t pending);
      bit err;
      this.name = name;
      this.pending = pending;
      cfg = msa_model_commit(pending, err, tb_front);
      cfg_err = err && pending.enable;
      width = int'(cfg.width);
      height = int'(cfg.height);
      linear = cfg.linear_force;
      triple = cfg.triple && !cfg.linear_force;
      split = msa_model_is_split(cfg);
      send_vshort = triple;
      sensor_stagger_vs = triple ? int'(cfg.stagger_vs) : sensor_vs_delay(pending);
      long_px = new[width * height];
      short_px = new[width * height];
      vshort_px = new[width * height];
      foreach (vshort_px[i]) vshort_px[i] = msa_code_t'((37 * i + 11) % 4096);
      expect_kind = cfg.enable ? EXPECT_GOOD : EXPECT_NONE;
      vblank = 64;
      out_start = -1;
      fill_from = -1;
    endfunction

    function void predict(bit front);
      msa_model_frame3(cfg, front, linear, triple && !linear, long_px, short_px, vshort_px, beats);
      error_mask = new[beats.size()];
      if (beats.size() != width * height)
        tb_error($sformatf("%s: model gave %0d beats for %0dx%0d", name, beats.size(), width, height));
    endfunction

    // Run mode and expectation from the exposure ids of the lines as they stand, through the model's
    // line checks. Lines with a length fault are left to the test.
    function msa_model_order_t follow_order();
      int exposures[$];
      msa_model_order_t result;
      foreach (lines[i]) exposures.push_back(line_exposure(lines[i]));
      result = msa_model_order(cfg, exposures);
      linear = (result.mode == MSA_MODEL_LINEAR);
      triple = (result.mode == MSA_MODEL_TRIPLE);
      // a fault after completion lands before or after the frame's end
      if (cfg.enable && result.complete && (result.order_error || result.extra_rows != 0)) expect_kind = EXPECT_GOOD_OR_BAD;
      else if (cfg.enable && (result.order_error || !result.complete)) expect_kind = EXPECT_BAD;
      return result;
    endfunction

    // V of the sensor in a frame that is not committed as triple: the register limited to 1 to 8
    static function int sensor_vs_delay(msa_cfg_t pending);
      if (pending.stagger_vs < 1) return 1;
      if (pending.stagger_vs > MSA_MAX_STAGGER_VS) return MSA_MAX_STAGGER_VS;
      return int'(pending.stagger_vs);
    endfunction

    // exposure 0 long, 1 short, 2 very short, 3 the illegal id
    function int find_line(int exposure, int row);
      foreach (lines[i]) if (line_exposure(lines[i]) == exposure && lines[i].row == row) return i;
      return -1;
    endfunction

    // drop a line and keep the timing of the lines after it
    function void drop_line(int exposure, int row);
      int index = find_line(exposure, row);
      if (index < 0) begin
        tb_error($sformatf("%s: no line %s%0d to drop", name, exposure_prefix(exposure), row));
        return;
      end
      if (index + 1 < lines.size()) lines[index+1].gap += lines[index].gap + lines[index].beats;
      if (lines[index].sof && index + 1 < lines.size()) lines[index+1].sof = 1;
      lines.delete(index);
    endfunction
  endclass

  // Legal line order of the frame's committed mode
  function automatic void build_lines(msa_frame f, int slot_clocks, int hgap, bit single_exposure);
    if (f.split && !single_exposure) build_split_lines(f, slot_clocks, hgap, f.send_vshort);
    else build_staggered_lines(f, slot_clocks, hgap, single_exposure);
  endfunction

  // Staggered order. Line time t carries VS(t - D), S(t - S) and L(t) in this order, spread evenly
  // over the slot, and very-short lines are sent when the frame asks for them. A split frame given
  // this order takes STAGGER and STAGGER_VS from its frame set, which the commit leaves unclamped.
  function automatic void build_staggered_lines(msa_frame f, int slot_clocks, int hgap, bit single_exposure);
    int stagger = int'(f.cfg.stagger);
    int delay = stagger + f.sensor_stagger_vs;
    bit with_vshort = f.send_vshort && !single_exposure;
    int h = f.height;
    int beats = f.width / 4;
    int slots = h + (with_vshort ? delay : (single_exposure ? 0 : stagger));
    longint last_end = 0;
    f.lines.delete();
    for (int slot = 0; slot < slots; slot++) begin
      msa_line_t present[$];
      for (int exposure = 2; exposure >= 0; exposure--) begin
        msa_line_t line;
        int row = slot - ((exposure == 2) ? delay : (exposure == 1) ? stagger : 0);
        if (exposure == 2 && !with_vshort) continue;
        if (exposure == 1 && single_exposure) continue;
        if (row < 0 || row >= h) continue;
        line.short_exp = (exposure == 1);
        line.vshort_exp = (exposure == 2);
        line.row = row;
        line.beats = beats;
        line.tlast = 1;
        present.push_back(line);
      end
      foreach (present[k]) begin
        msa_line_t line = present[k];
        longint start;
        line.sof = (f.lines.size() == 0);
        if (slot_clocks > 0) begin
          start = longint'(slot) * slot_clocks + (longint'(k) * slot_clocks) / present.size();
          line.gap = (f.lines.size() == 0) ? 0 : int'((start > last_end) ? start - last_end : 0);
          if (f.lines.size() != 0 && line.gap < hgap) line.gap = hgap;
          last_end = (f.lines.size() == 0 ? start : last_end + line.gap) + beats;
        end else begin
          line.gap = (f.lines.size() == 0) ? 0 : hgap;
        end
        f.lines.push_back(line);
      end
    end
  endfunction

  // Split order: L(r), S(r) and, with very-short lines, VS(r) for each row, one row per slot
  function automatic void build_split_lines(msa_frame f, int slot_clocks, int hgap, bit with_vshort);
    int beats = f.width / 4;
    int captures = with_vshort ? 3 : 2;
    longint last_end = 0;
    f.lines.delete();
    for (int row = 0; row < f.height; row++) begin
      for (int exposure = 0; exposure < captures; exposure++) begin
        msa_line_t line;
        longint start;
        line.short_exp = (exposure == 1);
        line.vshort_exp = (exposure == 2);
        line.row = row;
        line.beats = beats;
        line.tlast = 1;
        line.sof = (f.lines.size() == 0);
        if (slot_clocks > 0) begin
          start = longint'(row) * slot_clocks + (longint'(exposure) * slot_clocks) / captures;
          line.gap = (f.lines.size() == 0) ? 0 : int'((start > last_end) ? start - last_end : 0);
          if (f.lines.size() != 0 && line.gap < hgap) line.gap = hgap;
          last_end = (f.lines.size() == 0 ? start : last_end + line.gap) + beats;
        end else begin
          line.gap = (f.lines.size() == 0) ? 0 : hgap;
        end
        f.lines.push_back(line);
      end
    end
  endfunction

  // a whole line of an exposure and row added at the end of the frame, an extra row once complete
  function automatic void append_line(msa_frame f, int exposure, int row, int gap = 4);
    msa_line_t line;
    line.short_exp = exposure[0];
    line.vshort_exp = exposure[1];
    line.row = row;
    line.beats = f.width / 4;
    line.tlast = 1;
    line.sof = (f.lines.size() == 0);
    line.gap = gap;
    f.lines.push_back(line);
  endfunction

  // a line of the illegal exposure id 3 put in before line index, taking its gap
  function automatic void insert_id3_line(msa_frame f, int index, int row = 0);
    msa_line_t line;
    line.short_exp = 1;
    line.vshort_exp = 1;
    line.row = row;
    line.beats = f.width / 4;
    line.tlast = 1;
    line.sof = 0;
    line.gap = (index < f.lines.size()) ? f.lines[index].gap : 4;
    if (index < f.lines.size()) f.lines[index].gap = 4;
    f.lines.insert(index, line);
  endfunction

  // scenes

  typedef enum int {
    SCENE_RANDOM,
    SCENE_NATURAL,
    SCENE_ROW_UNIQUE,
    SCENE_FLAT,
    SCENE_STATIC
  } msa_scene_e;

  class msa_scene;
    msa_cfg_t cfg;
    int lut[4][4096];

    // exposure chooses the black level, which differs per capture in split frames
    function new(msa_cfg_t cfg, int exposure = 0);
      this.cfg = cfg;
      for (int ch = 0; ch < 4; ch++)
        for (int code = 0; code < 4096; code++)
          lut[ch][code] = int'(msa_model_decode(cfg, msa_code_t'(code), 2'(ch), exposure));
    endfunction

    // nearest code to a linear target, assuming a non-decreasing table
    function msa_code_t code_for(int ch, real target);
      int lo = 0;
      int hi = 4095;
      if (target <= lut[ch][0]) return 0;
      if (target >= lut[ch][4095]) return 4095;
      while (lo < hi) begin
        int mid = (lo + hi) / 2;
        if (real'(lut[ch][mid]) >= target) hi = mid;
        else lo = mid + 1;
      end
      if (lo > 0 && (target - lut[ch][lo-1]) < (lut[ch][lo] - target)) return msa_code_t'(lo - 1);
      return msa_code_t'(lo);
    endfunction
  endclass

  // A generator of a test's own (xorshift32). Its draws do not depend on the simulator or on what
  // the testbench drew before, so a scene built from it is the same in every build.
  class msa_draw;
    local int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h9E37_79B9 : seed;
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    function int range(int low, int high);
      return low + int'(next() % unsigned'(high - low + 1));
    endfunction

    // the bounds as $urandom_range takes them, in either order and up to the whole 32 bits
    function int unsigned urange(int unsigned bound1, int unsigned bound2 = 0);
      longint unsigned low = (bound1 < bound2) ? bound1 : bound2;
      longint unsigned high = (bound1 < bound2) ? bound2 : bound1;
      return 32'(low + 64'(next()) % (high - low + 1));
    endfunction
  endclass

  // Every stream of a test is seeded from +test, +seed and the stream's name, so that no stream
  // depends on the order in which the simulator starts processes. The main stream is "main", and
  // a process that runs beside it (a model, or a branch of a fork) draws from one of its own.
  msa_draw streams[string];

  function automatic int unsigned stream_seed(string name);
    string test = "";
    int unsigned seed = 1;
    int unsigned hash = 32'h811C_9DC5;
    string text;
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    text = $sformatf("%s/%s/%0d", test, name, seed);
    for (int i = 0; i < text.len(); i++) begin
      hash = hash ^ {24'd0, text[i]};
      hash = hash * 32'h0100_0193;
    end
    // murmur3 finalizer, because xorshift states that differ in a few bits start alike
    hash = hash ^ (hash >> 16);
    hash = hash * 32'h85EB_CA6B;
    hash = hash ^ (hash >> 13);
    hash = hash * 32'hC2B2_AE35;
    hash = hash ^ (hash >> 16);
    return hash;
  endfunction

  function automatic msa_draw stream(string name);
    if (!streams.exists(name)) begin
      streams[name] = new(stream_seed(name));
      if (name == "main") $display("stimulus stream seed %08h", stream_seed(name));
    end
    return streams[name];
  endfunction

  function automatic int unsigned stim_range(int unsigned bound1, int unsigned bound2 = 0);
    return stream("main").urange(bound1, bound2);
  endfunction

  function automatic int unsigned stim_word();
    return stream("main").next();
  endfunction

  // a value shifted right by a random amount, drawn in that order
  function automatic int unsigned stim_shifted(int unsigned low, int unsigned high, int shift_low, int shift_high);
    int unsigned value = stim_range(low, high);
    return value >> stim_range(shift_low, shift_high);
  endfunction

  // a draw from the generator, or from the main stream when there is none
  function automatic int draw_range(msa_draw draw, int low, int high);
    if (draw == null) return int'(stim_range(low, high));
    return draw.range(low, high);
  endfunction

  function automatic real gauss(msa_draw draw = null);
    real sum = 0.0;
    for (int i = 0; i < 12; i++) sum += real'(draw_range(draw, 0, 65535)) / 65536.0;
    return sum - 6.0;
  endfunction

  function automatic real ratio_real(msa_cfg_t cfg);
    return real'(cfg.ratio) / 128.0;
  endfunction

  // long to very-short ratio of the sensor, the register within its legal range
  function automatic real ratio_vs_real(msa_cfg_t cfg);
    real ratio = real'(cfg.ratio_vs) / 128.0;
    if (ratio < ratio_real(cfg)) ratio = ratio_real(cfg);
    if (ratio > 256.0) ratio = 256.0;
    return ratio;
  endfunction

  // Very-short codes are drawn only for frames whose pending set asks for three exposures, so
  // the random streams of dual scenes stay as they were.
  function automatic bit scene_has_vshort(msa_frame f);
    return f.pending.triple;
  endfunction

  // the scene generators, compiled once as the report functions above
  class msa_scene_fill;
    // Radiance in long linear units: gradient, texture, bright discs and a bar that moves between
    // the two exposures. The shape and the noise come from the generators when given (the noise
    // from the shape's generator when it has none of its own), else from the thread's stream.
    static function void fill_natural(msa_frame f, bit with_motion, bit with_noise, bit border_disc,
                                      msa_draw shape = null, msa_draw noise = null);
      msa_scene scene = new(f.cfg);
      real ratio = ratio_real(f.cfg);
      real ratio_vs = ratio_vs_real(f.cfg);
      bit vshort = scene_has_vshort(f);
      real base = real'(draw_range(shape, 0, 20000));
      real slope_x = (real'(draw_range(shape, 0, 60000)) - 20000.0) / real'(f.width);
      real slope_y = (real'(draw_range(shape, 0, 40000)) - 10000.0) / real'(f.height);
      real disc_r = real'(draw_range(shape, 2, 8));
      real disc_x = border_disc ? 0.0 : real'(draw_range(shape, 0, f.width - 1));
      real disc_y = border_disc ? real'(f.height - 1) : real'(draw_range(shape, 0, f.height - 1));
      int bar_x = draw_range(shape, 0, f.width - 1);
      int bar_w = draw_range(shape, 2, 6);
      int shift = with_motion ? draw_range(shape, 1, 6) : 0;
      if (noise == null) noise = shape;
      for (int row = 0; row < f.height; row++) begin
        for (int col = 0; col < f.width; col++) begin
          int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
          real long_rad = base + slope_x * col + slope_y * row + 3000.0 * $sin(0.7 * col + 0.3 * row);
          real short_rad;
          real vshort_rad;
          real dx = col - disc_x;
          real dy = row - disc_y;
          if (dx * dx + dy * dy <= disc_r * disc_r) long_rad = 150000.0;
          short_rad = long_rad;
          vshort_rad = long_rad;
          if (col >= bar_x && col < bar_x + bar_w) long_rad += 30000.0;
          if (col >= bar_x + shift && col < bar_x + shift + bar_w) short_rad += 30000.0;
          if (col >= bar_x + 2 * shift && col < bar_x + 2 * shift + bar_w) vshort_rad += 30000.0;
          if (long_rad < 0) long_rad = 0;
          if (short_rad < 0) short_rad = 0;
          if (vshort_rad < 0) vshort_rad = 0;
          short_rad = short_rad / ratio;
          vshort_rad = vshort_rad / ratio_vs;
          if (with_noise) begin
            long_rad += gauss(noise) * $sqrt(4.0 + long_rad / 16.0);
            short_rad += gauss(noise) * $sqrt(4.0 + short_rad / 16.0);
            if (vshort) vshort_rad += gauss(noise) * $sqrt(4.0 + vshort_rad / 16.0);
          end
          f.long_px[row*f.width+col] = scene.code_for(ch, long_rad);
          f.short_px[row*f.width+col] = scene.code_for(ch, short_rad);
          if (vshort) f.vshort_px[row*f.width+col] = scene.code_for(ch, vshort_rad);
        end
      end
    endfunction

    // noise-free static scene: the short is the long radiance divided by the ratio
    static function void fill_static(msa_frame f, real peak);
      msa_scene scene = new(f.cfg);
      real ratio = ratio_real(f.cfg);
      for (int row = 0; row < f.height; row++) begin
        for (int col = 0; col < f.width; col++) begin
          int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
          real rad = peak * (0.5 + 0.5 * $sin(0.05 * col + 0.11 * row));
          f.long_px[row*f.width+col] = scene.code_for(ch, rad);
          f.short_px[row*f.width+col] = scene.code_for(ch, rad / ratio);
          if (scene_has_vshort(f)) f.vshort_px[row*f.width+col] = scene.code_for(ch, rad / ratio_vs_real(f.cfg));
        end
      end
    endfunction

    static function void fill_random(msa_frame f, int high_permille);
      foreach (f.long_px[i]) begin
        f.long_px[i] = (stim_range(0, 999) < high_permille) ? msa_code_t'(stim_range(3900, 4095)) :
                                                                  msa_code_t'(stim_range(0, 4095));
        f.short_px[i] = msa_code_t'(stim_range(0, 4095));
        if (scene_has_vshort(f)) f.vshort_px[i] = msa_code_t'(stim_range(0, 4095));
      end
    endfunction

    // every row of each exposure differs from every other row at every column
    static function void fill_row_unique(msa_frame f);
      for (int row = 0; row < f.height; row++) begin
        for (int col = 0; col < f.width; col++) begin
          f.long_px[row*f.width+col] = msa_code_t'((200 + 97 * row + 3 * (col % 5)) % 4096);
          f.short_px[row*f.width+col] = msa_code_t'((3900 - 61 * row + 5 * (col % 3)) % 4096);
          f.vshort_px[row*f.width+col] = msa_code_t'((2100 + 73 * row + 7 * (col % 3)) % 4096);
        end
      end
    endfunction

    // Split captures of one radiance in long units: the high gain clips at its largest code, the low
    // gain at full_well (in low-gain linear units), and each capture decodes with its own black level.
    // A bar brighter by a step and a disc that blinks between frames are seen alike by every capture.
    static function void fill_split(msa_frame f, real full_well, bit with_noise, bit with_edges);
      msa_scene high_gain = new(f.cfg, 0);
      msa_scene low_gain = new(f.cfg, 1);
      msa_scene small_pd = new(f.cfg, 2);
      real ratio = ratio_real(f.cfg);
      real ratio_vs = ratio_vs_real(f.cfg);
      real base = real'(stim_range(0, 20000));
      real slope_x = (real'(stim_range(0, 900000)) - 100000.0) / real'(f.width);
      real slope_y = (real'(stim_range(0, 200000)) - 50000.0) / real'(f.height);
      int bar_x = stim_range(0, f.width - 1);
      int bar_w = stim_range(2, 6);
      real disc_x = real'(stim_range(0, f.width - 1));
      real disc_y = real'(stim_range(0, f.height - 1));
      real disc_level = (stim_range(0, 1) == 1) ? 2.0e6 : 0.0;
      for (int row = 0; row < f.height; row++) begin
        for (int col = 0; col < f.width; col++) begin
          int ch = int'(msa_channel(f.cfg.cfa_phase, msa_row_idx_t'(row), msa_col_idx_t'(col)));
          real rad = base + slope_x * col + slope_y * row + 3000.0 * $sin(0.7 * col + 0.3 * row);
          real low;
          real vshort;
          real dx = col - disc_x;
          real dy = row - disc_y;
          if (with_edges && col >= bar_x && col < bar_x + bar_w) rad += 40000.0;
          if (with_edges && dx * dx + dy * dy <= 16.0) rad += disc_level;
          if (rad < 0) rad = 0;
          low = rad / ratio;
          vshort = rad / ratio_vs;
          if (with_noise) begin
            rad += gauss() * $sqrt(4.0 + rad / 16.0);
            low += gauss() * $sqrt(4.0 + low / 16.0);
            vshort += gauss() * $sqrt(4.0 + vshort / 16.0);
          end
          if (low > full_well) low = full_well;
          f.long_px[row*f.width+col] = high_gain.code_for(ch, rad);
          f.short_px[row*f.width+col] = low_gain.code_for(ch, low);
          if (scene_has_vshort(f)) f.vshort_px[row*f.width+col] = small_pd.code_for(ch, vshort);
        end
      end
    endfunction

    static function void fill_scene(msa_frame f, msa_scene_e kind);
      case (kind)
        SCENE_RANDOM: fill_random(f, 100);
        SCENE_NATURAL: fill_natural(f, 1, 1, stim_range(0, 3) == 0);
        SCENE_ROW_UNIQUE: fill_row_unique(f);
        SCENE_STATIC: fill_static(f, 60000.0);
        default: begin
          foreach (f.long_px[i]) begin
            f.long_px[i] = 12'd1000;
            f.short_px[i] = 12'd500;
            f.vshort_px[i] = 12'd250;
          end
        end
      endcase
    endfunction
  endclass

  function automatic void fill_natural(msa_frame f, bit with_motion, bit with_noise, bit border_disc,
                                       msa_draw shape = null, msa_draw noise = null);
    msa_scene_fill::fill_natural(f, with_motion, with_noise, border_disc, shape, noise);
  endfunction

  // LEDs that are dark in the short or very-short exposure: discs whose codes drop to a quarter
  function automatic void add_flicker(msa_frame f, int discs, msa_draw draw = null);
    for (int k = 0; k < discs; k++) begin
      int centre_row = draw_range(draw, 0, f.height - 1);
      int centre_col = draw_range(draw, 0, f.width - 1);
      int radius = draw_range(draw, 2, 6);
      bit vshort = draw_range(draw, 0, 1);
      for (int row = 0; row < f.height; row++)
        for (int col = 0; col < f.width; col++)
          if ((row - centre_row) * (row - centre_row) + (col - centre_col) * (col - centre_col) <= radius * radius) begin
            if (vshort) f.vshort_px[row*f.width+col] = f.vshort_px[row*f.width+col] >> 2;
            else f.short_px[row*f.width+col] = f.short_px[row*f.width+col] >> 2;
          end
    end
  endfunction

  function automatic void fill_static(msa_frame f, real peak);
    msa_scene_fill::fill_static(f, peak);
  endfunction

  function automatic void fill_random(msa_frame f, int high_permille);
    msa_scene_fill::fill_random(f, high_permille);
  endfunction

  function automatic void fill_row_unique(msa_frame f);
    msa_scene_fill::fill_row_unique(f);
  endfunction

  function automatic void fill_scene(msa_frame f, msa_scene_e kind);
    msa_scene_fill::fill_scene(f, kind);
  endfunction

  function automatic void fill_split(msa_frame f, real full_well, bit with_noise, bit with_edges);
    msa_scene_fill::fill_split(f, full_well, with_noise, with_edges);
  endfunction

  // configurations

  function automatic void random_dec_table(ref msa_cfg_t cfg);
    int count = stim_range(1, 16);
    int code = (stim_range(0, 3) == 0) ? stim_range(1, 64) : 0;
    int value = stim_range(0, 256);
    for (int i = 0; i < MSA_PWL_SEGS; i++) begin
      int shift = stim_range(0, 6);
      int span;
      cfg.dec[i].start_code = msa_code_t'(code);
      cfg.dec[i].start_value = msa_lin_t'(value > 65535 ? 65535 : value);
      cfg.dec[i].shift = 4'(shift);
      span = (i + 1 < count) ? stim_range(1, (4096 - code) / (count - i)) : 4096 - code;
      if (i >= count) begin
        cfg.dec[i].start_code = msa_code_t'(stim_range(0, 4095));
        cfg.dec[i].start_value = msa_lin_t'(stim_range(0, 65535));
      end
      code = (code + span > 4095) ? 4095 : code + span;
      value = value + (span << shift);
    end
    cfg.dec_nseg = 5'(count);
    case (stim_range(0, 9))
      0: cfg.dec_nseg = 5'd0;
      1: cfg.dec_nseg = 5'(stim_range(17, 31));
      default: ;
    endcase
  endfunction

  function automatic void random_enc_table(ref msa_cfg_t cfg);
    int count = stim_range(1, 16);
    longint value = stim_range(0, 64);
    int code = 0;
    for (int i = 0; i < MSA_PWL_SEGS; i++) begin
      int shift = stim_range(0, 12);
      int span = (i + 1 < count) ? stim_range(1, (4096 - code) / (count - i)) : 4096 - code;
      cfg.enc[i].start_code = msa_code_t'(code);
      cfg.enc[i].start_value = msa_out_t'(value > 24'hFF_FFFF ? 24'hFF_FFFF : value);
      cfg.enc[i].shift = 5'(shift);
      code = (code + span > 4095) ? 4095 : code + span;
      value = value + (longint'(span) << shift);
    end
    cfg.enc_nseg = 5'(count);
  endfunction

  function automatic logic [15:0] random_ratio();
    case (stim_range(0, 19))
      0: return 16'h0080;
      1: return 16'h8000;
      2: return 16'(stim_range(0, 16'h7F));
      3: return 16'(stim_range(16'h8001, 16'hFFFF));
      default: return 16'(int'(128.0 * (2.0 ** (real'(stim_range(0, 8000)) / 1000.0))));
    endcase
  endfunction

  function automatic msa_cfg_t random_cfg(bit front, int min_width, int max_width, int min_height,
                                          int max_height);
    msa_cfg_t cfg = msa_model_default_cfg();
    int width = 8 * stim_range((min_width + 7) / 8, max_width / 8);
    int height = stim_range(min_height, max_height);
    int max_stagger = (height - 1 < 32) ? height - 1 : 32;
    int lo;
    int span;
    cfg.enable = 1;
    cfg.linear_force = (stim_range(0, 9) == 0);
    cfg.tnr_en = 0;
    cfg.stats_en = stim_range(0, 1);
    cfg.motion_en = (stim_range(0, 3) != 0);
    cfg.width = 12'(width);
    cfg.height = 12'(height);
    cfg.stagger = 6'(stim_range(1, max_stagger));
    cfg.line_gap_max = 0;
    cfg.cfa_pattern = msa_cfa_pattern_e'(stim_range(0, 1));
    cfg.cfa_phase = 2'(stim_range(0, 3));
    for (int ch = 0; ch < 4; ch++) cfg.black_level[ch] = 16'(stim_range(0, 400));
    cfg.ratio = random_ratio();
    lo = stim_range(0, 60000);
    span = stim_range(1, 65535 - lo);
    cfg.clip_lo = 16'(lo);
    cfg.clip_hi = 16'(lo + span);
    if (stim_range(0, 9) == 0) cfg.clip_hi = 16'(stim_range(0, lo));
    cfg.clip_shift = 5'(stim_range(0, 16));
    cfg.clip_gain = 16'(stim_shifted(1, 65535, 0, 15));
    for (int ch = 0; ch < 4; ch++) begin
      cfg.mot_a[ch] = 24'(stim_shifted(0, 24'hFF_FFFF, 0, 20));
      cfg.mot_b[ch] = stim_shifted(0, 32'hFFFF_FFFF, 4, 31);
    end
    cfg.mot_gain.offset = 12'(stim_range(0, 400) - 200);
    cfg.mot_gain.gain = 8'(stim_range(0, 255));
    cfg.mot_gain.shift = 4'(stim_range(0, 8));
    cfg.lean_level = 16'(stim_range(0, 65535));
    cfg.zone_width = 12'(stim_range(1, width));
    cfg.zone_height = 12'(stim_range(1, height));
    random_dec_table(cfg);
    if (!front) random_enc_table(cfg);
    return cfg;
  endfunction

  // Release 1.1 registers go into a register image only where a frame can read them: triple or
  // LFM frames, or values away from reset. Dual frames then keep their release 1.0 APB traffic,
  // and the stale values they leave behind are ignored by dual frames with LFM off.
  function automatic bit uses_triple_regs(msa_cfg_t cfg);
    msa_cfg_t reset = msa_model_default_cfg();
    return cfg.triple || cfg.lfm || cfg.stagger_vs != reset.stagger_vs || cfg.ratio_vs != reset.ratio_vs ||
           cfg.lean_level2 != reset.lean_level2 || cfg.lfm_min != reset.lfm_min || cfg.mot2_a != reset.mot2_a ||
           cfg.mot2_b != reset.mot2_b;
  endfunction

  function automatic void triple_regs(msa_cfg_t cfg, ref int unsigned addr[$], ref int unsigned data[$]);
    addr.push_back(MSA_REG_STAGGER_VS);
    data.push_back({28'd0, cfg.stagger_vs});
    addr.push_back(MSA_REG_RATIO_VS);
    data.push_back({16'd0, cfg.ratio_vs});
    addr.push_back(MSA_REG_LEAN_LEVEL2);
    data.push_back({8'd0, cfg.lean_level2});
    addr.push_back(MSA_REG_LFM);
    data.push_back({26'd0, cfg.lfm_min});
    for (int ch = 0; ch < 4; ch++) begin
      addr.push_back(MSA_REG_MOT2_A0 + 13'(4 * ch));
      data.push_back({8'd0, cfg.mot2_a[ch]});
    end
    for (int ch = 0; ch < 4; ch++) begin
      addr.push_back(MSA_REG_MOT2_B0 + 13'(4 * ch));
      data.push_back(cfg.mot2_b[ch]);
    end
  endfunction

  // random triple configuration: STAGGER_VS and RATIO_VS drawn across and beyond their ranges,
  // the second noise model scaled from the first, LFM on or off
  function automatic msa_cfg_t random_triple_cfg(bit front, int min_width, int max_width, int min_height,
                                                 int max_height);
    msa_cfg_t cfg = random_cfg(front, min_width, max_width, min_height, max_height);
    int ratio = int'(cfg.ratio);
    cfg.linear_force = (stim_range(0, 19) == 0);
    cfg.triple = 1;
    cfg.lfm = stim_range(0, 1);
    if (cfg.stagger > 24 && stim_range(0, 3) != 0) cfg.stagger = 6'(stim_range(1, 24));
    case (stim_range(0, 9))
      0: cfg.stagger_vs = 4'd0;
      1: cfg.stagger_vs = 4'(stim_range(9, 15));
      default: cfg.stagger_vs = 4'(stim_range(1, 8));
    endcase
    case (stim_range(0, 9))
      0: cfg.ratio_vs = 16'(stim_range(0, ratio));
      1: cfg.ratio_vs = 16'(stim_range(16'h8000, 16'hFFFF));
      2: cfg.ratio_vs = 16'h8000;
      default: begin
        int low = (ratio < 16'h0080) ? 16'h0080 : (ratio > 16'h8000 ? 16'h8000 : ratio);
        cfg.ratio_vs = 16'(stim_range(low, (low * 16 > 16'h8000) ? 16'h8000 : low * 16));
      end
    endcase
    for (int ch = 0; ch < 4; ch++) begin
      cfg.mot2_a[ch] = 24'(stim_shifted(0, 24'hFF_FFFF, 0, 20));
      cfg.mot2_b[ch] = stim_shifted(0, 32'hFFFF_FFFF, 2, 31);
    end
    cfg.lean_level2 = 24'(stim_shifted(0, 24'hFF_FFFF, 0, 10));
    cfg.lfm_min = 6'(stim_shifted(0, 63, 0, 3));
    return cfg;
  endfunction

  // Release 1.2 registers likewise go in only for split frames or values away from reset, so the
  // APB traffic of staggered frames stays as it was.
  function automatic bit uses_split_regs(msa_cfg_t cfg);
    msa_cfg_t reset = msa_model_default_cfg();
    return cfg.split || cfg.clip2_lo != reset.clip2_lo || cfg.clip2_hi != reset.clip2_hi ||
           cfg.clip2_gain != reset.clip2_gain || cfg.clip2_shift != reset.clip2_shift ||
           cfg.black_s != reset.black_s || cfg.black_vs != reset.black_vs;
  endfunction

  function automatic void split_regs(msa_cfg_t cfg, ref int unsigned addr[$], ref int unsigned data[$]);
    addr.push_back(MSA_REG_CLIP2_LO);
    data.push_back({16'd0, cfg.clip2_lo});
    addr.push_back(MSA_REG_CLIP2_HI);
    data.push_back({16'd0, cfg.clip2_hi});
    addr.push_back(MSA_REG_CLIP2_GAIN);
    data.push_back({11'd0, cfg.clip2_shift, cfg.clip2_gain});
    addr.push_back(MSA_REG_BLACK_S01);
    data.push_back({cfg.black_s[1], cfg.black_s[0]});
    addr.push_back(MSA_REG_BLACK_S23);
    data.push_back({cfg.black_s[3], cfg.black_s[2]});
    addr.push_back(MSA_REG_BLACK_VS01);
    data.push_back({cfg.black_vs[1], cfg.black_vs[0]});
    addr.push_back(MSA_REG_BLACK_VS23);
    data.push_back({cfg.black_vs[3], cfg.black_vs[2]});
  endfunction

  // Random split configuration over a random staggered one: STAGGER and STAGGER_VS anywhere in their
  // fields, since a split frame ignores them, black levels of their own per capture, and a low-gain
  // clip ramp below CLIP_HI in low-gain units or anywhere
  function automatic msa_cfg_t random_split_cfg(bit front, bit triple, int min_width, int max_width,
                                                int min_height, int max_height);
    msa_cfg_t cfg = random_triple_cfg(front, min_width, max_width, min_height, max_height);
    int lo;
    int span;
    cfg.split = 1;
    cfg.triple = triple;
    cfg.stagger = 6'(stim_range(0, 63));
    cfg.stagger_vs = 4'(stim_range(0, 15));
    for (int ch = 0; ch < 4; ch++) begin
      cfg.black_s[ch] = 16'(stim_range(0, 600));
      cfg.black_vs[ch] = 16'(stim_range(0, 600));
    end
    lo = stim_range(0, 50000);
    span = stim_range(1, 65535 - lo);
    cfg.clip2_lo = 16'(lo);
    cfg.clip2_hi = 16'(lo + span);
    if (stim_range(0, 9) == 0) cfg.clip2_hi = 16'(stim_range(0, lo));
    cfg.clip2_shift = 5'(stim_range(0, 16));
    cfg.clip2_gain = 16'(stim_shifted(1, 65535, 0, 15));
    return cfg;
  endfunction

  // Release 1.4 registers go into a register image only with MC set or values away from reset, as
  // the release 1.1 registers do. A test that sets REF_BASE_B keeps it in every later frame, because
  // it is part of the reference key.
  function automatic bit uses_mc_regs(msa_cfg_t cfg);
    return cfg.mc || cfg.mc_dx != 0 || cfg.mc_dy != 0 || cfg.ref_base_b != 0;
  endfunction

  function automatic void mc_regs(msa_cfg_t cfg, ref int unsigned addr[$], ref int unsigned data[$]);
    addr.push_back(MSA_REG_REF_BASE_B);
    data.push_back({cfg.ref_base_b[31:8], 8'd0});
    addr.push_back(MSA_REG_MC_VEC);
    data.push_back({9'd0, cfg.mc_dy, 7'd0, cfg.mc_dx});
  endfunction

  // register image of a configuration, in address order with the release 1.1 registers last
  function automatic void cfg_regs(msa_cfg_t cfg, ref int unsigned addr[$], ref int unsigned data[$]);
    addr.delete();
    data.delete();
    addr.push_back(MSA_REG_CTRL);
    data.push_back({22'd0, cfg.mc, cfg.ref_comp, cfg.split, cfg.lfm, cfg.triple, cfg.motion_en, cfg.stats_en, cfg.tnr_en,
                    cfg.linear_force, cfg.enable});
    addr.push_back(MSA_REG_WIDTH);
    data.push_back({20'd0, cfg.width});
    addr.push_back(MSA_REG_HEIGHT);
    data.push_back({20'd0, cfg.height});
    addr.push_back(MSA_REG_STAGGER);
    data.push_back({26'd0, cfg.stagger});
    addr.push_back(MSA_REG_LINE_GAP_MAX);
    data.push_back({12'd0, cfg.line_gap_max});
    addr.push_back(MSA_REG_CFA);
    data.push_back({29'd0, cfg.cfa_phase, cfg.cfa_pattern});
    addr.push_back(MSA_REG_RATIO);
    data.push_back({16'd0, cfg.ratio});
    addr.push_back(MSA_REG_BLACK_LEVEL01);
    data.push_back({cfg.black_level[1], cfg.black_level[0]});
    addr.push_back(MSA_REG_BLACK_LEVEL23);
    data.push_back({cfg.black_level[3], cfg.black_level[2]});
    addr.push_back(MSA_REG_CLIP_LO);
    data.push_back({16'd0, cfg.clip_lo});
    addr.push_back(MSA_REG_CLIP_HI);
    data.push_back({16'd0, cfg.clip_hi});
    addr.push_back(MSA_REG_CLIP_GAIN);
    data.push_back({11'd0, cfg.clip_shift, cfg.clip_gain});
    for (int ch = 0; ch < 4; ch++) begin
      addr.push_back(MSA_REG_MOT_A0 + 13'(4 * ch));
      data.push_back({8'd0, cfg.mot_a[ch]});
    end
    for (int ch = 0; ch < 4; ch++) begin
      addr.push_back(MSA_REG_MOT_B0 + 13'(4 * ch));
      data.push_back(cfg.mot_b[ch]);
    end
    addr.push_back(MSA_REG_MOT_PARAM);
    data.push_back({4'd0, cfg.mot_gain.shift, cfg.mot_gain.gain, 4'd0, cfg.mot_gain.offset});
    addr.push_back(MSA_REG_LEAN_LEVEL);
    data.push_back({16'd0, cfg.lean_level});
    addr.push_back(MSA_REG_TNR_A);
    data.push_back({8'd0, cfg.tnr_a});
    addr.push_back(MSA_REG_TNR_B);
    data.push_back(cfg.tnr_b);
    addr.push_back(MSA_REG_TNR_PARAM);
    data.push_back({4'd0, cfg.tnr_gain.shift, cfg.tnr_gain.gain, 4'd0, cfg.tnr_gain.offset});
    addr.push_back(MSA_REG_TNR_K);
    data.push_back({7'd0, cfg.k_max, 7'd0, cfg.k_min});
    addr.push_back(MSA_REG_REF_BASE);
    data.push_back({cfg.ref_base[31:8], 8'd0});
    addr.push_back(MSA_REG_REF_STRIDE);
    data.push_back({8'd0, cfg.ref_stride[23:8], 8'd0});
    addr.push_back(MSA_REG_DMA_LIMIT);
    data.push_back({20'd0, cfg.wr_max, 4'd0, cfg.la_max});
    addr.push_back(MSA_REG_STATS_ZONE);
    data.push_back({4'd0, cfg.zone_height, 4'd0, cfg.zone_width});
    addr.push_back(MSA_REG_PWL_NSEG);
    data.push_back({11'd0, cfg.ref_nseg, 3'd0, cfg.enc_nseg, 3'd0, cfg.dec_nseg});
    for (int i = 0; i < MSA_PWL_SEGS; i++) begin
      addr.push_back(MSA_REG_DEC_SEG0 + 13'(8 * i));
      data.push_back({12'd0, cfg.dec[i].shift, 4'd0, cfg.dec[i].start_code});
      addr.push_back(MSA_REG_DEC_SEG0 + 13'(8 * i + 4));
      data.push_back({16'd0, cfg.dec[i].start_value});
    end
    for (int i = 0; i < MSA_PWL_SEGS; i++) begin
      addr.push_back(MSA_REG_ENC_SEG0 + 13'(8 * i));
      data.push_back({11'd0, cfg.enc[i].shift, 4'd0, cfg.enc[i].start_code});
      addr.push_back(MSA_REG_ENC_SEG0 + 13'(8 * i + 4));
      data.push_back({8'd0, cfg.enc[i].start_value});
    end
    for (int i = 0; i < MSA_PWL_SEGS; i++) begin
      addr.push_back(MSA_REG_REF_SEG0 + 13'(8 * i));
      data.push_back({11'd0, cfg.refc[i].shift, cfg.refc[i].start_code});
      addr.push_back(MSA_REG_REF_SEG0 + 13'(8 * i + 4));
      data.push_back({4'd0, cfg.refc[i].start_value});
    end
    if (uses_triple_regs(cfg)) triple_regs(cfg, addr, data);
    if (uses_split_regs(cfg)) split_regs(cfg, addr, data);
    if (uses_mc_regs(cfg)) mc_regs(cfg, addr, data);
  endfunction

  // output checking

  function automatic logic [31:0] fill_word(bit front);
    return front ? 32'hC000_0000 : 32'h0000_8000;
  endfunction

  function automatic int error_bit(bit front);
    return front ? 31 : 15;
  endfunction

  function automatic string beat_text(logic [31:0] data, bit front);
    if (front) return $sformatf("value %06h side %02h", data[23:0], data[31:24]);
    return $sformatf("code %03h flags %01h", data[11:0], data[15:12]);
  endfunction

  function automatic bit skippable(msa_expect_e kind);
    return kind != EXPECT_GOOD;
  endfunction

  // the output check, compiled once for its many callers as above
  class msa_output_check;
    // does one output frame, out_beats[start +: count], fit the expectation
    static function bit frame_fits(msa_frame f, int start, int count, bit front, bit report);
      int width = f.width;
      int total = f.width * f.height;
      int first_fill = -1;
      int faults = 0;
      bit fill_allowed = (f.expect_kind == EXPECT_BAD || f.expect_kind == EXPECT_GOOD_OR_BAD);
      logic [31:0] fill = fill_word(front);
      if (f.expect_kind == EXPECT_NONE) return 0;
      if (count > total) begin
        if (report) tb_error($sformatf("%s: %0d output beats, more than %0dx%0d", f.name, count, width,
                                       f.height));
        return 0;
      end
      for (int i = 0; i < count; i++) begin
        msa_beat_t beat = out_beats[start+i];
        int col = i % width;
        int row = i / width;
        string where = $sformatf("%s pixel (%0d, %0d)", f.name, row, col);
        if (beat.sof != (i == 0) || beat.last != (col == width - 1)) begin
          faults++;
          if (report && faults <= 8)
            tb_error($sformatf("%s: sof %0d last %0d", where, beat.sof, beat.last));
        end
        if (first_fill < 0 && fill_allowed && beat.data === fill && f.beats[i] !== fill) first_fill = i;
        if (first_fill >= 0) begin
          if (beat.data !== fill) begin
            faults++;
            if (report && faults <= 8)
              tb_error($sformatf("%s: %s after fill began at pixel %0d", where, beat_text(beat.data, front),
                                 first_fill));
          end
        end else if (f.error_mask[i]) begin
          if (beat.data[error_bit(front)] !== 1'b1) begin
            faults++;
            if (report && faults <= 8)
              tb_error($sformatf("%s: ERROR flag expected, seen %s", where, beat_text(beat.data, front)));
          end
        end else if (beat.data !== f.beats[i]) begin
          faults++;
          if (report && faults <= 8)
            tb_error($sformatf("%s: expected %s, seen %s", where, beat_text(f.beats[i], front),
                               beat_text(beat.data, front)));
        end
      end
      if (faults > 8 && report) tb_error($sformatf("%s: %0d faulty pixels in all", f.name, faults));
      if (faults != 0) return 0;
      f.fill_from = first_fill;
      case (f.expect_kind)
        EXPECT_GOOD, EXPECT_GOOD_OR_NONE: begin
          if (count != total) begin
            if (report) tb_error($sformatf("%s: %0d of %0d pixels sent", f.name, count, total));
            return 0;
          end
        end
        EXPECT_BAD, EXPECT_GOOD_OR_BAD: begin
          bit complete = (count == total && first_fill < 0);
          bit filled = (first_fill >= 0 && count == (first_fill / width + 1) * width);
          bit whole_rows = (first_fill < 0 && count % width == 0 && count < total);
          if (!(filled || whole_rows || (complete && f.expect_kind == EXPECT_GOOD_OR_BAD))) begin
            if (report)
              tb_error($sformatf("%s: expected a bad frame, seen %0d beats, fill from %0d", f.name, count,
                                 first_fill));
            return 0;
          end
        end
        default: ;
      endcase
      return 1;
    endfunction

    static function bit match_frames(msa_frame expected[$], int starts[$], int counts[$], int ei,
                                        int oi, bit front);
      if (ei == expected.size()) return oi == starts.size();
      if (oi < starts.size() && expected[ei].expect_kind != EXPECT_NONE &&
          frame_fits(expected[ei], starts[oi], counts[oi], front, 0)) begin
        if (match_frames(expected, starts, counts, ei + 1, oi + 1, front)) begin
          expected[ei].out_start = starts[oi];
          expected[ei].out_count = counts[oi];
          return 1;
        end
      end
      if (skippable(expected[ei].expect_kind)) begin
        if (match_frames(expected, starts, counts, ei + 1, oi, front)) begin
          expected[ei].out_start = -1;
          expected[ei].out_count = 0;
          return 1;
        end
      end
      return 0;
    endfunction

    // match every output frame since the last call against the expected frames, in order
    static function bit check_output(msa_frame expected[$], bit front);
      int starts[$];
      int counts[$];
      int oi;
      bit ok;
      for (int i = out_consumed; i < out_beats.size(); i++) begin
        if (out_beats[i].sof) begin
          starts.push_back(i);
          counts.push_back(0);
        end
        if (starts.size() == 0) begin
          tb_error($sformatf("output beat %0d arrived before any start of frame", i));
          out_consumed = out_beats.size();
          return 0;
        end
        counts[counts.size()-1]++;
      end
      out_consumed = out_beats.size();
      checks++;
      ok = match_frames(expected, starts, counts, 0, 0, front);
      if (ok) begin
        foreach (expected[i]) begin
          if (expected[i].out_start >= 0)
            void'(frame_fits(expected[i], expected[i].out_start, expected[i].out_count, front, 0));
          $display("frame %s: %s, %0dx%0d, %0d beats matched%s", expected[i].name,
                   expect_name(expected[i].expect_kind), expected[i].width, expected[i].height,
                   expected[i].out_count, expected[i].fill_from >= 0 ?
                   $sformatf(", fill from pixel %0d", expected[i].fill_from) : "");
        end
        return 1;
      end
      tb_error($sformatf("output frames do not match the expected frames (%0d expected, %0d seen)",
                         expected.size(), starts.size()));
      foreach (starts[i]) $display("  output frame %0d: %0d beats", i, counts[i]);
      oi = 0;
      foreach (expected[i]) begin
        $display("  expected %s: %s, %0dx%0d", expected[i].name, expect_name(expected[i].expect_kind),
                 expected[i].width, expected[i].height);
        if (expected[i].expect_kind == EXPECT_NONE) continue;
        if (oi < starts.size() && frame_fits(expected[i], starts[oi], counts[oi], front, 0)) begin
          oi++;
          continue;
        end
        // an absent frame may be skipped, unless the output frame fits no later frame either
        if (skippable(expected[i].expect_kind)) begin
          bit later = 0;
          for (int j = i + 1; j < expected.size() && oi < starts.size(); j++)
            if (expected[j].expect_kind != EXPECT_NONE && frame_fits(expected[j], starts[oi], counts[oi], front, 0))
              later = 1;
          if (later || oi >= starts.size() || expected[i].expect_kind == EXPECT_NONE) continue;
        end
        if (oi < starts.size()) begin
          void'(frame_fits(expected[i], starts[oi], counts[oi], front, 1));
          oi++;
        end else begin
          tb_error($sformatf("%s: no output frame", expected[i].name));
        end
      end
      return 0;
    endfunction
  endclass

  function automatic bit frame_fits(msa_frame f, int start, int count, bit front, bit report);
    return msa_output_check::frame_fits(f, start, count, front, report);
  endfunction

  function automatic bit check_output(msa_frame expected[$], bit front);
    return msa_output_check::check_output(expected, front);
  endfunction

  // fields of a matched output pixel
  function automatic logic [31:0] out_pixel(msa_frame f, int row, int col);
    return out_beats[f.out_start+row*f.width+col].data;
  endfunction

  function automatic int ceil_div(longint numerator, longint denominator);
    return int'((numerator + denominator - 1) / denominator);
  endfunction

  // reference traffic

  // one frame of reference traffic as the memory model sees it; tests queue one per frame with
  // TNR_EN set, in the order the frames enter the pipeline
  class msa_ref_frame;
    string name;
    int width;
    int height;
    longint unsigned base;
    longint unsigned stride;
    int la_limit;
    int wr_limit;
    int bursts;
    bit abandoned;

    // Buffers and needed window. base is the write buffer's; an in-place frame reads there too,
    // and a frame with MC reads read_base in rows r0 to r1 and, uncompressed, bursts b0 to b1.
    longint unsigned read_base;
    bit mc;
    bit read_buffer;
    bit write_buffer;
    int r0;
    int r1;
    int b0;
    int b1;
    bit window_empty;
    // the model's reads of a frame with this frame's filtering, set when the frame is checked
    longint model_read_bytes;
    int model_row_bursts[];

    // error injection, by row and burst index
    int read_error_row = -1;
    int read_error_burst = -1;
    int write_error_row = -1;
    int write_error_burst = -1;
    logic [1:0] error_resp = 2'b10;

    // what was seen
    bit started;
    longint unsigned start_cycle;
    logic [15:0] prev_ref[];
    logic [15:0] written[];
    bit written_mask[];
    bit read_issued[];
    bit write_issued[];
    int next_read;
    int next_write;
    bit seen_read0;
    bit seen_write0;
    longint unsigned read_bytes;
    longint unsigned write_bytes;
    int reads;
    int writes;
    int read_errors;
    int write_errors;
    longint read_error_cycle = -1;
    longint write_error_cycle = -1;
    longint out_at_read_error = -1;
    longint out_at_write_error = -1;
    longint out_total_at_read_error = -1;
    longint out_total_at_write_error = -1;
    int late_reads;
    int max_reads_outstanding;
    int max_writes_outstanding;
    int max_outstanding;
    int full_tracker_reads;

    // compressed rows: per row, bursts and beats requested, bursts returned, the clock of the last
    // return and the valid clock of the first write; then the stored rows and the model's table
    bit comp;
    bit order_relaxed;
    int row_reads[];
    int row_read_beats[];
    int row_returned[];
    longint row_last_return[];
    int row_returned_at_write[];
    int row_writes[];
    int row_write_beats[];
    bit row_write_open[];
    longint row_first_write[];
    int comp_next_row;
    int comp_next_burst;
    int comp_next_write_row;
    int comp_next_write_burst;
    logic [127:0] prev_rows[];
    logic [127:0] image[];
    bit image_taken;
    int lengths[];
    int raw_starts[];
    bit table_set;
    int order_violations;
    longint w_cycles[$];

    function new(string name, msa_cfg_t cfg);
      this.name = name;
      width = int'(cfg.width);
      height = int'(cfg.height);
      base = longint'(cfg.ref_base) & ~longint'(255);
      stride = longint'(cfg.ref_stride) & ~longint'(255);
      la_limit = (cfg.la_max == 0) ? 1 : int'(cfg.la_max);
      wr_limit = (cfg.wr_max == 0) ? 1 : int'(cfg.wr_max);
      bursts = (width + 127) / 128;
      read_base = base;
      r0 = 0;
      r1 = height - 1;
      b0 = 0;
      b1 = bursts - 1;
      written = new[width * height];
      written_mask = new[width * height];
      read_issued = new[bursts * height];
      write_issued = new[bursts * height];
      comp = cfg.ref_comp;
      if (comp) begin
        row_reads = new[height];
        row_read_beats = new[height];
        row_returned = new[height];
        row_last_return = new[height];
        row_returned_at_write = new[height];
        row_writes = new[height];
        row_write_beats = new[height];
        row_write_open = new[height];
        row_first_write = new[height];
        foreach (row_last_return[i]) row_last_return[i] = -1;
        foreach (row_first_write[i]) row_first_write[i] = -1;
      end
    endfunction

    // the buffers fixed at the frame's entry, and the window of a frame with MC
    function void set_buffers(msa_cfg_t cfg, bit read_buffer, bit write_buffer);
      int c0;
      int c1;
      this.read_buffer = read_buffer;
      this.write_buffer = write_buffer;
      read_base = longint'(msa_model_buffer_base(cfg, read_buffer)) & ~longint'(255);
      base = longint'(msa_model_buffer_base(cfg, write_buffer)) & ~longint'(255);
      mc = cfg.mc;
      msa_model_mc_window(cfg, r0, r1, c0, c1, window_empty);
      b0 = c0 / 128;
      b1 = c1 / 128;
      // writes and reads go to different buffers, so their order is free
      if (mc) order_relaxed = 1;
      next_read = window_empty ? 0 : r0 * bursts + b0;
      comp_next_row = window_empty ? 0 : r0;
    endfunction

    function int first_read_index();
      return r0 * bursts + (comp ? 0 : b0);
    endfunction

    // does the frame read burst b of row r, if it filters
    function bit reads_burst(int row, int burst);
      if (window_empty || row < r0 || row > r1) return 0;
      return comp || (burst >= b0 && burst <= b1);
    endfunction

    // raster position of the read after burst b of row r
    function int read_after(int row, int burst);
      if (!comp && burst >= b1) return (row + 1) * bursts + b0;
      return row * bursts + burst + 1;
    endfunction

    // beats of a compressed row, W/8 at most
    function int row_beats();
      return width / 8;
    endfunction

    function int burst_beats(int burst);
      if (burst == bursts - 1 && width % 128 != 0) return (width % 128) / 8;
      return 16;
    endfunction

    function longint unsigned pixel_addr(int row, int col);
      return base + longint'(row) * stride + 2 * longint'(col);
    endfunction

    function int written_count();
      int count = 0;
      foreach (written_mask[i]) count += written_mask[i];
      return count;
    endfunction
  endclass

  msa_ref_frame axi_frames[$];
  bit axi_traffic_expected;
  // no request may start while axi_quiet is set (from a frame end to the next start of frame) or
  // while axi_forbidden is set (around a frame with TNR_EN clear)
  bit axi_quiet;
  bit axi_forbidden;
  int unsigned axi_reads_outstanding;
  int unsigned axi_outstanding;
  longint unsigned out_frame_beats;
  longint unsigned axi_w_pixels;
  longint unsigned axi_w_pixels_at_sof;
  bit axi_check_write_room;
  longint unsigned axi_write_room_worst;

  // clock gates and SRAMs of a unit, by a part of their instance path
  function automatic int power_unit_instances(string unit, bit clock_gates);
    int count = 0;
    foreach (power_name[i]) if (contains(power_name[i], unit) && ((power_kind[i] == POWER_CLK_GATE) == clock_gates)) count++;
    return count;
  endfunction

  // a frame of the temporal filter tests, with what the specification says it must do
  typedef enum int {
    FILTER_NONE,
    FILTER_ALL,
    FILTER_UNTIL_BYPASS
  } msa_filter_e;

  class msa_tnr_frame extends msa_frame;
    msa_ref_frame ref_frame;
    msa_filter_e filter;
    int ref_valid_after;
    bit cut;
    int first_bypass;
    int filtered;
    logic [31:0] merged[];
    logic [15:0] ref_expected[];

    function new(string name, msa_cfg_t pending);
      super.new(name, pending);
      filter = FILTER_NONE;
      ref_valid_after = -1;
      first_bypass = -1;
      if (cfg.enable && cfg.tnr_en) ref_frame = new(name, cfg);
    endfunction
  endclass

endpackage
