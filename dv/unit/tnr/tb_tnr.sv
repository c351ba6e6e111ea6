module tb_tnr;
  import msa_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned FULL_K = 256;
  localparam longint unsigned REF_MAX = (64'd1 << MSA_REF_LIN_W) - 1;
  localparam longint unsigned OUT_MAX = (64'd1 << MSA_OUT_W) - 1;
  localparam int unsigned CODE_MAX = (1 << MSA_REF_CODE_W) - 1;

  logic        clk;
  logic        tnr_clk;
  logic        gate_en;
  logic        rst_n;
  msa_cfg_t    cfg;
  logic        in_valid;
  msa_merged_t in_pixel;
  logic        ref_pop;
  logic [15:0] ref_code;
  logic        out_valid;
  msa_merged_t out_pixel;
  logic        wr_valid;
  logic [15:0] wr_code;
  logic        wr_row_end;
  logic        busy;

  msa_clk_gate u_gate (
      .clk    (clk),
      .en     (gate_en),
      .test_en(1'b0),
      .gclk   (tnr_clk)
  );

  msa_tnr dut (
      .clk       (tnr_clk),
      .rst_n     (rst_n),
      .cfg_pipe  (cfg),
      .in_valid  (in_valid),
      .in        (in_pixel),
      .ref_pop   (ref_pop),
      .ref_code  (ref_code),
      .out_valid (out_valid),
      .out       (out_pixel),
      .wr_valid  (wr_valid),
      .wr_code   (wr_code),
      .wr_row_end(wr_row_end),
      .busy      (busy)
  );

  typedef struct {
    msa_merged_t pixel;
    logic [15:0] code;
    logic        row_end;
  } expect_t;

  expect_t     out_q[$];
  expect_t     wr_q[$];
  int unsigned out_issue_q[$];
  int unsigned wr_issue_q[$];

  int unsigned cycle;
  int unsigned errors;
  int unsigned sent;
  int unsigned out_checked;
  int unsigned wr_checked;
  int unsigned pop_checked;
  int unsigned wr_latency;
  bit          wr_latency_known;
  int unsigned gap_percent;
  int unsigned random_configs;
  int unsigned pixels_per_config;
  bit          use_gate;
  bit          hold_code;
  logic [15:0] held_code;

  // outcome counts
  int unsigned hit_interior;
  int unsigned hit_full;
  int unsigned hit_min_clamp;
  int unsigned hit_max_clamp;
  int unsigned hit_d_zero;
  int unsigned hit_out_sat;
  int unsigned hit_prev_above;
  int unsigned hit_prev_below;
  int unsigned hit_decode_sat;
  int unsigned hit_no_filter;
  int unsigned hit_fill;
  int unsigned hit_half_even;
  int unsigned hit_filtered;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  assign gate_en = use_gate ? (in_valid | busy) : 1'b1;

  // model from the specification

  function automatic int unsigned log2q4(input longint unsigned value);
    int position;
    longint unsigned padded;
    if (value == 0) return 0;
    position = 0;
    for (int bit_index = 0; bit_index < 64; bit_index++) if (value[bit_index]) position = bit_index;
    padded = value << 4;
    return 16 * position + int'((padded >> position) & 64'hF);
  endfunction

  function automatic int unsigned segment_count(input logic [4:0] nseg);
    if (nseg == 0) return 1;
    if (nseg > 16) return 16;
    return nseg;
  endfunction

  function automatic longint unsigned ref_decode(input msa_cfg_t config_set, input int unsigned code);
    int unsigned segment;
    longint unsigned diff;
    longint unsigned value;
    segment = 0;
    for (int index = 0; index < segment_count(config_set.ref_nseg); index++)
      if (config_set.refc[index].start_code <= code) segment = index;
    diff = (code > config_set.refc[segment].start_code) ? code - config_set.refc[segment].start_code : 0;
    value = longint'(config_set.refc[segment].start_value) + (diff << config_set.refc[segment].shift);
    return (value > REF_MAX) ? REF_MAX : value;
  endfunction

  function automatic int unsigned ref_encode(input msa_cfg_t config_set, input longint unsigned value);
    int unsigned segment;
    int unsigned shift;
    longint unsigned diff;
    longint unsigned half;
    longint unsigned code;
    segment = 0;
    for (int index = 0; index < segment_count(config_set.ref_nseg); index++)
      if (config_set.refc[index].start_value <= value) segment = index;
    shift = config_set.refc[segment].shift;
    diff = (value > config_set.refc[segment].start_value) ?
        value - config_set.refc[segment].start_value : 0;
    half = (shift == 0) ? 0 : (64'd1 << (shift - 1));
    code = longint'(config_set.refc[segment].start_code) + ((diff + half) >> shift);
    return (code > CODE_MAX) ? CODE_MAX : int'(code);
  endfunction

  function automatic int signed filter_k(input msa_cfg_t config_set, input longint unsigned prev,
                                         input longint unsigned cur4, output bit d_zero);
    longint unsigned d;
    longint unsigned v;
    longint signed z;
    longint signed g;
    longint signed k;
    d = ((cur4 > prev) ? cur4 - prev : prev - cur4) >> 4;
    v = ((longint'(config_set.tnr_a) * (prev >> 4)) >> 8) + config_set.tnr_b;
    d_zero = (d == 0);
    k = config_set.k_min;
    if (!d_zero) begin
      z = 2 * longint'(log2q4(d)) - longint'(log2q4(v));
      g = ((z - longint'(config_set.tnr_gain.offset)) * longint'(config_set.tnr_gain.gain)) >>>
          config_set.tnr_gain.shift;
      if (g > k) k = g;
    end
    if (k > config_set.k_max) k = config_set.k_max;
    if (k > FULL_K) k = FULL_K;
    return int'(k);
  endfunction

  task automatic model(input msa_cfg_t config_set, input msa_merged_t pixel, input logic [15:0] code,
                       output expect_t result, output int signed k, output bit d_zero);
    longint unsigned prev;
    longint unsigned cur4;
    longint unsigned product;
    longint unsigned out4;
    longint unsigned quotient;
    longint unsigned remainder;
    bit filtered;
    filtered = pixel.meta.filter && !pixel.meta.fill;
    cur4 = longint'(pixel.value) << 4;
    result.pixel = pixel;
    result.pixel.side[MSA_SIDE_BYPASS] = !filtered;
    result.row_end = pixel.meta.eol;
    k = -1;
    d_zero = 0;
    if (!filtered) begin
      result.code = 16'(ref_encode(config_set, cur4));
      return;
    end
    prev = ref_decode(config_set, code);
    k = filter_k(config_set, prev, cur4, d_zero);
    product = longint'(FULL_K - k) * prev + longint'(k) * cur4;
    out4 = (product + 128) >> 8;
    quotient = product >> 12;
    remainder = product & 64'hFFF;
    if (remainder > 2048 || (remainder == 2048 && quotient[0])) quotient++;
    if (quotient > OUT_MAX) quotient = OUT_MAX;
    result.pixel.value = msa_out_t'(quotient);
    result.code = 16'(ref_encode(config_set, out4));
  endtask

  // stimulus, driven on the falling edge

  function automatic msa_meta_t random_meta();
    msa_meta_t meta;
    meta = msa_meta_t'({$urandom, $urandom});
    meta.fill = 1'b0;
    meta.filter = 1'b1;
    return meta;
  endfunction

  task automatic send(input msa_merged_t pixel, input logic [15:0] code);
    expect_t result;
    int signed k;
    bit d_zero;
    longint unsigned prev;
    longint unsigned cur4;
    model(cfg, pixel, code, result, k, d_zero);
    out_q.push_back(result);
    wr_q.push_back(result);
    if (pixel.meta.filter && !pixel.meta.fill) begin
      prev = ref_decode(cfg, code);
      cur4 = longint'(pixel.value) << 4;
      if (k == FULL_K) hit_full++;
      else if (k > 0 && k < FULL_K && k > cfg.k_min && k < cfg.k_max) hit_interior++;
      if (!d_zero && k == cfg.k_min && cfg.k_min < cfg.k_max) hit_min_clamp++;
      if (!d_zero && k == cfg.k_max && cfg.k_max < FULL_K && cfg.k_min < cfg.k_max) hit_max_clamp++;
      if (d_zero && prev != cur4) hit_d_zero++;
      if (result.pixel.value == OUT_MAX && k != FULL_K) hit_out_sat++;
      if (prev > cur4) hit_prev_above++;
      if (prev < cur4) hit_prev_below++;
      if (prev == REF_MAX) hit_decode_sat++;
      begin
        longint unsigned product;
        product = longint'(FULL_K - k) * prev + longint'(k) * cur4;
        if ((product & 64'hFFF) == 2048) hit_half_even++;
      end
      hit_filtered++;
    end else if (pixel.meta.fill) hit_fill++;
    else hit_no_filter++;
    in_pixel = pixel;
    in_valid = 1'b1;
    if (pixel.meta.filter && !pixel.meta.fill) begin
      ref_code = code;
      held_code = code;
    end else ref_code = hold_code ? held_code : 'x;
    sent++;
    @(negedge clk);
    in_valid = 1'b0;
    in_pixel = 'x;
    ref_code = hold_code ? held_code : 'x;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic maybe_gap();
    if ($urandom_range(0, 99) < gap_percent) idle($urandom_range(1, 4));
  endtask

  task automatic drain();
    while (out_q.size() != 0 || wr_q.size() != 0) @(negedge clk);
    repeat (3) @(negedge clk);
  endtask

  task automatic set_config(input msa_cfg_t config_set);
    drain();
    cfg = config_set;
    @(negedge clk);
  endtask

  function automatic msa_merged_t make_pixel(input longint unsigned value, input bit filter,
                                             input bit fill);
    msa_merged_t pixel;
    pixel.meta = random_meta();
    pixel.meta.filter = filter;
    pixel.meta.fill = fill;
    pixel.value = msa_out_t'(value);
    pixel.side = 8'($urandom);
    if (fill) pixel.side[MSA_SIDE_ERROR] = 1'b1;
    return pixel;
  endfunction

  // a code near the reference of the pixel, so that d lands in the ramp of k
  function automatic logic [15:0] near_code(input msa_cfg_t config_set, input longint unsigned value);
    longint signed target;
    int signed code;
    target = longint'(value << 4);
    case ($urandom_range(0, 3))
      0: target += $signed($urandom_range(0, 64)) - 32;
      1: target += $signed($urandom_range(0, 4096)) - 2048;
      2: target += longint'($signed($urandom_range(0, 1 << 20))) - (1 << 19);
      default: ;
    endcase
    if (target < 0) target = 0;
    if (target > longint'(REF_MAX)) target = REF_MAX;
    code = int'(ref_encode(config_set, target)) + $signed($urandom_range(0, 4)) - 2;
    if (code < 0) code = 0;
    if (code > int'(CODE_MAX)) code = CODE_MAX;
    return 16'(code);
  endfunction

  function automatic logic [15:0] random_code(input msa_cfg_t config_set, input longint unsigned value);
    case ($urandom_range(0, 5))
      0: return 16'($urandom);
      1: return 16'(CODE_MAX - $urandom_range(0, 2));
      2: return 16'($urandom_range(0, 2));
      default: return near_code(config_set, value);
    endcase
  endfunction

  function automatic longint unsigned random_value();
    case ($urandom_range(0, 6))
      0: return OUT_MAX - $urandom_range(0, 3);
      1: return $urandom_range(0, 3);
      2: return $urandom_range(0, 16'hFFFF);
      3: return $urandom_range(0, 16'hFFFF) << 4;
      default: return $urandom & 32'hFF_FFFF;
    endcase
  endfunction

  // monotone table of n segments over the 28-bit range, with an occasional steep segment
  function automatic msa_ref_table_t random_table(input int unsigned segments);
    msa_ref_table_t table_out;
    longint unsigned start_value;
    int unsigned start_code;
    table_out = '0;
    start_value = 0;
    start_code = 0;
    for (int index = 0; index < 16; index++) begin
      table_out[index].start_code = 16'(start_code);
      table_out[index].start_value = 28'(start_value);
      table_out[index].shift = ($urandom_range(0, 9) == 0) ? 5'($urandom_range(13, 31)) :
          5'($urandom_range(0, 12));
      start_code += $urandom_range(1, 65535 / 16);
      start_value += longint'($urandom_range(1, 4096)) << table_out[index].shift;
      if (start_value > REF_MAX) start_value = REF_MAX - $urandom_range(0, 255);
      if (index + 1 >= segments && $urandom_range(0, 1)) begin
        table_out[index].start_code = 16'($urandom);
        table_out[index].start_value = 28'($urandom);
      end
    end
    return table_out;
  endfunction

  function automatic msa_cfg_t random_config();
    msa_cfg_t config_set;
    config_set = msa_cfg_t'(0);
    config_set.enable = 1'b1;
    config_set.tnr_en = 1'b1;
    config_set.ref_nseg = ($urandom_range(0, 7) == 0) ? 5'($urandom) : 5'($urandom_range(1, 16));
    config_set.refc = random_table(segment_count(config_set.ref_nseg));
    if ($urandom_range(0, 9) == 0) config_set.refc = msa_ref_table_t'({$urandom, $urandom,
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
        $urandom, $urandom, $urandom, $urandom});
    config_set.tnr_a = ($urandom_range(0, 3) == 0) ? 24'($urandom) : 24'($urandom_range(0, 4096));
    config_set.tnr_b = ($urandom_range(0, 3) == 0) ? $urandom : $urandom_range(0, 1 << 16);
    config_set.tnr_gain.offset = ($urandom_range(0, 3) == 0) ? 12'($urandom) :
        12'($signed($urandom_range(0, 600)) - 300);
    config_set.tnr_gain.gain = 8'($urandom);
    config_set.tnr_gain.shift = 4'($urandom);
    case ($urandom_range(0, 5))
      0: begin
        config_set.k_min = 9'($urandom);
        config_set.k_max = 9'($urandom);
      end
      1: begin
        config_set.k_min = 9'($urandom_range(0, 256));
        config_set.k_max = 9'($urandom_range(0, 256));
      end
      default: begin
        config_set.k_min = 9'($urandom_range(0, 128));
        config_set.k_max = 9'($urandom_range(128, 300));
      end
    endcase
    // fields the filter must not use
    config_set.width = 12'($urandom);
    config_set.height = 12'($urandom);
    config_set.ref_base = $urandom;
    config_set.ref_stride = 24'($urandom);
    config_set.enc_nseg = 5'($urandom);
    config_set.mot_gain = msa_log_gain_t'($urandom);
    return config_set;
  endfunction

  function automatic msa_cfg_t base_config();
    msa_cfg_t config_set;
    config_set = msa_cfg_t'(0);
    config_set.enable = 1'b1;
    config_set.tnr_en = 1'b1;
    config_set.ref_nseg = 5'd1;
    config_set.refc[0].start_code = '0;
    config_set.refc[0].start_value = '0;
    config_set.refc[0].shift = 5'd12;
    config_set.tnr_a = 24'h000100;
    config_set.tnr_b = 32'd16;
    config_set.tnr_gain.offset = 12'sd0;
    config_set.tnr_gain.gain = 8'd4;
    config_set.tnr_gain.shift = 4'd2;
    config_set.k_min = 9'd64;
    config_set.k_max = 9'd256;
    return config_set;
  endfunction

  // directed corners

  task automatic directed();
    msa_cfg_t config_set;
    longint unsigned value;
    longint unsigned base;

    // k = 256 from both limits gives the value exactly
    config_set = random_config();
    config_set.k_min = 9'd256;
    config_set.k_max = 9'd256;
    set_config(config_set);
    for (int index = 0; index < 300; index++) begin
      value = random_value();
      send(make_pixel(value, 1, 0), random_code(config_set, value));
    end
    config_set.k_min = 9'd300;
    config_set.k_max = 9'd511;
    set_config(config_set);
    for (int index = 0; index < 300; index++) begin
      value = random_value();
      send(make_pixel(value, 1, 0), random_code(config_set, value));
    end

    // K_MIN above K_MAX, K_MAX wins
    config_set = random_config();
    config_set.k_min = 9'd200;
    config_set.k_max = 9'd50;
    set_config(config_set);
    for (int index = 0; index < 300; index++) begin
      value = random_value();
      send(make_pixel(value, 1, 0), random_code(config_set, value));
    end
    config_set.k_min = 9'd511;
    config_set.k_max = 9'd0;
    set_config(config_set);
    for (int index = 0; index < 100; index++) begin
      value = random_value();
      send(make_pixel(value, 1, 0), random_code(config_set, value));
    end

    // d = 0 with prev within 15 of cur4, through a flat offset table
    for (int step = 0; step < 6; step++) begin
      config_set = base_config();
      base = (step == 0) ? 0 : longint'($urandom_range(0, (1 << 24) - 65536)) << 4;
      config_set.refc[0].start_value = 28'(base);
      config_set.refc[0].shift = 5'd0;
      config_set.k_min = 9'($urandom_range(0, 256));
      config_set.k_max = 9'($urandom_range(0, 300));
      set_config(config_set);
      for (int index = 0; index < 200; index++) begin
        int signed delta;
        longint signed code;
        value = (base >> 4) + 1 + $urandom_range(0, 4000);
        delta = $signed($urandom_range(0, 30)) - 15;
        code = longint'(value << 4) - longint'(base) + delta;
        if (code < 0) code = 0;
        send(make_pixel(value, 1, 0), 16'(code));
      end
    end

    // output saturation at 24 bits with a saturated reference
    config_set = base_config();
    config_set.refc[0].shift = 5'd20;
    config_set.k_min = 9'd0;
    config_set.k_max = 9'd0;
    set_config(config_set);
    for (int index = 0; index < 40; index++) send(make_pixel(OUT_MAX - index, 1, 0), 16'hFFFF);
    for (int k_limit = 0; k_limit < 8; k_limit++) begin
      config_set.k_min = 9'(k_limit);
      config_set.k_max = 9'(k_limit);
      set_config(config_set);
      for (int index = 0; index < 8; index++)
        send(make_pixel(OUT_MAX - $urandom_range(0, 1 << 12), 1, 0), 16'($urandom_range(1, 65535)));
    end

    // every segment of a 16-segment table, each count of segments, and the decode saturation
    for (int nseg = 0; nseg < 32; nseg += (nseg < 18) ? 1 : 7) begin
      config_set = random_config();
      config_set.refc = random_table(16);
      config_set.refc[15].shift = 5'd31;
      config_set.ref_nseg = 5'(nseg);
      set_config(config_set);
      for (int segment = 0; segment < 16; segment++) begin
        for (int offset = -1; offset <= 1; offset++) begin
          int signed code;
          code = int'(config_set.refc[segment].start_code) + offset;
          if (code < 0 || code > int'(CODE_MAX)) continue;
          value = ref_decode(config_set, code) >> 4;
          if ($urandom_range(0, 1)) value = random_value();
          send(make_pixel(value, 1, 0), 16'(code));
        end
      end
      send(make_pixel(random_value(), 1, 0), 16'hFFFF);
      for (int index = 0; index < 64; index++) begin
        value = random_value();
        send(make_pixel(value, 1, 0), 16'(ref_encode(config_set, value << 4)));
      end
    end

    // prev above and below cur by small and large steps
    config_set = base_config();
    config_set.refc[0].shift = 5'd0;
    config_set.refc[0].start_value = 28'h100_0000;
    config_set.tnr_gain.gain = 8'd16;
    config_set.tnr_gain.shift = 4'd1;
    config_set.tnr_gain.offset = 12'sd100;
    config_set.k_min = 9'd0;
    config_set.k_max = 9'd256;
    set_config(config_set);
    for (int index = 0; index < 400; index++) begin
      int signed delta;
      longint signed code;
      value = 24'h10_0000 + $urandom_range(16, 4000);
      delta = $signed($urandom_range(0, 1 << (index % 16))) * ((index % 2) ? 1 : -1);
      code = longint'(value << 4) - 64'h100_0000 + delta;
      if (code < 0) code = 0;
      if (code > CODE_MAX) code = CODE_MAX;
      send(make_pixel(value, 1, 0), 16'(code));
    end

    // bypass for filter 0 and for fill pixels, mixed with filtered pixels back to back
    config_set = random_config();
    set_config(config_set);
    for (int index = 0; index < 600; index++) begin
      value = random_value();
      case (index % 5)
        0: send(make_pixel(value, 0, 0), 'x);
        1: send(make_pixel(0, 1, 1), 'x);
        2: send(make_pixel(value, 0, 1), 'x);
        3: send(make_pixel(value, 1, 1), 'x);
        default: send(make_pixel(value, 1, 0), random_code(config_set, value));
      endcase
    end

    // rows with the end flag, back to back then gapped
    for (int row = 0; row < 8; row++) begin
      for (int col = 0; col < 40; col++) begin
        msa_merged_t pixel;
        value = random_value();
        pixel = make_pixel(value, row < 6, row == 7 && col > 20);
        pixel.meta.row = 12'(row);
        pixel.meta.col = 12'(col);
        pixel.meta.eol = (col == 39);
        pixel.meta.sof = (row == 0 && col == 0);
        pixel.meta.eof = (row == 7 && col == 39);
        send(pixel, random_code(config_set, value));
        if (row >= 4) idle($urandom_range(0, 3));
      end
    end
    drain();
  endtask

  task automatic random_run();
    msa_cfg_t config_set;
    longint unsigned value;
    for (int unsigned config_index = 0; config_index < random_configs; config_index++) begin
      config_set = random_config();
      set_config(config_set);
      for (int unsigned index = 0; index < pixels_per_config; index++) begin
        msa_merged_t pixel;
        int unsigned kind;
        value = random_value();
        kind = $urandom_range(0, 19);
        pixel = make_pixel(value, kind != 0, kind == 1);
        if (pixel.meta.fill && $urandom_range(0, 3) != 0) pixel.value = '0;
        send(pixel, random_code(config_set, value));
        maybe_gap();
      end
    end
    drain();
  endtask

  // checker, on the free-running clock
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      if (ref_pop !== (in_valid && in_pixel.meta.filter && !in_pixel.meta.fill)) begin
        errors++;
        if (errors < 20) $error("ref_pop %b for in_valid %b filter %b fill %b", ref_pop, in_valid,
                                in_pixel.meta.filter, in_pixel.meta.fill);
      end
      pop_checked++;

      // busy must cover every pixel in flight, or the clock gate would strand one
      if ((out_issue_q.size() != 0 || wr_issue_q.size() != 0) && busy !== 1'b1) begin
        errors++;
        if (errors < 20) $error("busy low with %0d outputs and %0d writes in flight",
                                out_issue_q.size(), wr_issue_q.size());
      end

      if (out_valid === 1'b1) begin
        if (out_q.size() == 0 || out_issue_q.size() == 0) begin
          errors++;
          $error("output with no pixel sent at cycle %0d", cycle);
        end else begin
          expect_t expected;
          int unsigned issued;
          expected = out_q.pop_front();
          issued = out_issue_q.pop_front();
          out_checked++;
          if (out_pixel !== expected.pixel) begin
            errors++;
            if (errors < 20)
              $error("output %0d: value %h side %h meta %h, expected value %h side %h meta %h",
                     out_checked, out_pixel.value, out_pixel.side, out_pixel.meta,
                     expected.pixel.value, expected.pixel.side, expected.pixel.meta);
          end
          if (cycle - issued != dut.TNR_LATENCY) begin
            errors++;
            if (errors < 20) $error("output latency %0d, TNR_LATENCY %0d", cycle - issued,
                                    dut.TNR_LATENCY);
          end
        end
      end else if (out_valid !== 1'b0) begin
        errors++;
        $error("out_valid is %b", out_valid);
      end

      if (wr_valid === 1'b1) begin
        if (wr_q.size() == 0 || wr_issue_q.size() == 0) begin
          errors++;
          $error("reference write with no pixel sent at cycle %0d", cycle);
        end else begin
          expect_t expected;
          int unsigned issued;
          expected = wr_q.pop_front();
          issued = wr_issue_q.pop_front();
          wr_checked++;
          if (wr_code !== expected.code || wr_row_end !== expected.row_end) begin
            errors++;
            if (errors < 20)
              $error("write %0d: code %h row_end %b, expected code %h row_end %b", wr_checked,
                     wr_code, wr_row_end, expected.code, expected.row_end);
          end
          if (!wr_latency_known) begin
            wr_latency = cycle - issued;
            wr_latency_known = 1'b1;
          end else if (cycle - issued != wr_latency) begin
            errors++;
            if (errors < 20) $error("write latency %0d, earlier %0d", cycle - issued, wr_latency);
          end
        end
      end else if (wr_valid !== 1'b0) begin
        errors++;
        $error("wr_valid is %b", wr_valid);
      end

      if (in_valid) begin
        out_issue_q.push_back(cycle);
        wr_issue_q.push_back(cycle);
      end
    end
  end

  // Data registers load only while their stage holds a pixel (specification, Power). The value
  // carried beside the arithmetic is checked stage by stage on the unit's own clock.
  localparam int unsigned VALUE_W = 24;
  localparam int unsigned CARRY_W = $bits(dut.value_q);
  logic [CARRY_W-1:0] carried_before;
  logic [$bits(dut.valid)-1:0] valid_before;
  logic [CARRY_W-1:0] carried_now;
  logic history;
  int unsigned hold_checked;

  assign carried_now = dut.value_q;

  always @(posedge dut.clk) begin
    if (!rst_n) begin
      history <= 1'b0;
    end else begin
      if (history) begin
        for (int stage = 2; stage * VALUE_W <= CARRY_W; stage++) begin
          if (!valid_before[stage-1]) begin
            hold_checked++;
            if (carried_now[(stage-1)*VALUE_W+:VALUE_W] !==
                carried_before[(stage-1)*VALUE_W+:VALUE_W]) begin
              errors++;
              if (errors < 20) $error("stage %0d value register loaded without a pixel", stage);
            end
          end
        end
      end
      carried_before <= carried_now;
      valid_before <= dut.valid;
      history <= 1'b1;
    end
  end

  // watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    errors = 0;
    sent = 0;
    out_checked = 0;
    wr_checked = 0;
    pop_checked = 0;
    hold_checked = 0;
    cycle = 0;
    wr_latency_known = 1'b0;
    gap_percent = 25;
    random_configs = 200;
    pixels_per_config = 300;
    void'($value$plusargs("gap_percent=%d", gap_percent));
    void'($value$plusargs("random_configs=%d", random_configs));
    void'($value$plusargs("pixels_per_config=%d", pixels_per_config));
    use_gate = $test$plusargs("gate");
    hold_code = $test$plusargs("hold_code");
    held_code = '0;
    {hit_interior, hit_full, hit_min_clamp, hit_max_clamp, hit_d_zero, hit_out_sat} = '0;
    {hit_prev_above, hit_prev_below, hit_decode_sat, hit_no_filter, hit_fill, hit_half_even, hit_filtered} = '0;
    in_valid = 1'b0;
    in_pixel = 'x;
    ref_code = 'x;
    cfg = base_config();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    if (out_valid !== 1'b0 || wr_valid !== 1'b0 || busy !== 1'b0 || ref_pop !== 1'b0) begin
      errors++;
      $error("outputs not idle in reset: out_valid %b wr_valid %b busy %b ref_pop %b", out_valid,
             wr_valid, busy, ref_pop);
    end
    rst_n = 1'b1;
    @(negedge clk);

    directed();
    random_run();

    if (busy !== 1'b0) begin
      errors++;
      $error("busy still high with nothing in flight");
    end
    $display("sent %0d, outputs checked %0d, writes checked %0d, pop clocks checked %0d, errors %0d",
             sent, out_checked, wr_checked, pop_checked, errors);
    $display("TNR_LATENCY %0d, write latency %0d", dut.TNR_LATENCY, wr_latency);
    $display("outcomes: interior k %0d, k 256 %0d, K_MIN clamp %0d, K_MAX clamp %0d, d 0 %0d",
             hit_interior, hit_full, hit_min_clamp, hit_max_clamp, hit_d_zero);
    $display("outcomes: out saturated %0d, prev above %0d, prev below %0d, decode saturated %0d",
             hit_out_sat, hit_prev_above, hit_prev_below, hit_decode_sat);
    $display("outcomes: filter 0 %0d, fill %0d, half to even %0d", hit_no_filter, hit_fill,
             hit_half_even);
    $display("stage registers checked for holding %0d", hold_checked);
    if (hold_checked == 0) begin
      errors++;
      $error("no clock found a stage without a pixel, so register holding was not checked");
    end
    if (out_checked != sent || wr_checked != sent || sent == 0) begin
      errors++;
      $error("%0d pixels sent, %0d outputs and %0d writes checked", sent, out_checked, wr_checked);
    end
    if (hit_filtered == 0 || hit_interior == 0 || hit_full == 0 || hit_min_clamp == 0 ||
        hit_max_clamp == 0 || hit_d_zero == 0 || hit_out_sat == 0 || hit_prev_above == 0 ||
        hit_prev_below == 0 || hit_decode_sat == 0 || hit_no_filter == 0 || hit_fill == 0) begin
      errors++;
      $error("stimulus missed a filter outcome");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
