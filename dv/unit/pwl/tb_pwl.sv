module tb_pwl;
  import msa_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned ENC_CODE_W = MSA_CODE_W;
  localparam int unsigned ENC_VALUE_W = MSA_OUT_W;
  localparam int unsigned REF_CODE_W = MSA_REF_CODE_W;
  localparam int unsigned REF_VALUE_W = MSA_REF_LIN_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned gap_percent = 25;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  // reference tables kept as plain integers for the models
  typedef struct {
    int unsigned nseg;
    longint unsigned start_code[MSA_PWL_SEGS];
    longint unsigned start_value[MSA_PWL_SEGS];
    int unsigned shift[MSA_PWL_SEGS];
  } table_m;

  function automatic int unsigned segments(int unsigned nseg);
    if (nseg == 0) return 1;
    if (nseg > MSA_PWL_SEGS) return MSA_PWL_SEGS;
    return nseg;
  endfunction

  function automatic longint unsigned saturate(longint unsigned value, int unsigned bits);
    longint unsigned limit;
    limit = (64'd1 << bits) - 1;
    return value > limit ? limit : value;
  endfunction

  // decode per the interface specification, Decode, segment chosen by start code
  function automatic longint unsigned model_decode(table_m t, longint unsigned code,
                                                   int unsigned value_w);
    int segment;
    longint unsigned diff;
    segment = 0;
    for (int index = int'(segments(t.nseg)) - 1; index >= 0; index--) begin
      if (t.start_code[index] <= code) begin
        segment = index;
        break;
      end
    end
    diff = code >= t.start_code[segment] ? code - t.start_code[segment] : 0;
    return saturate(t.start_value[segment] + (diff << t.shift[segment]), value_w);
  endfunction

  function automatic longint unsigned model_linear(table_m t, longint unsigned code,
                                                   longint unsigned black);
    longint unsigned value;
    value = model_decode(t, code, MSA_LIN_W);
    return value > black ? value - black : 0;
  endfunction

  // encode per the interface specification, Encoders, rounded to nearest
  function automatic longint unsigned model_encode(table_m t, longint unsigned value,
                                                   int unsigned code_w);
    int segment;
    longint unsigned diff;
    longint unsigned half;
    segment = 0;
    for (int index = int'(segments(t.nseg)) - 1; index >= 0; index--) begin
      if (t.start_value[index] <= value) begin
        segment = index;
        break;
      end
    end
    diff = value >= t.start_value[segment] ? value - t.start_value[segment] : 0;
    half = t.shift[segment] == 0 ? 0 : 64'd1 << (t.shift[segment] - 1);
    return saturate(t.start_code[segment] + ((diff + half) >> t.shift[segment]), code_w);
  endfunction

  // devices
  logic                                          dec_in_valid = 1'b0;
  msa_code_t                                     dec_code;
  logic           [          1:0]                dec_channel;
  msa_dec_table_t                                dec_table;
  logic           [MSA_SEG_W-1:0]                dec_nseg;
  logic           [          3:0][MSA_LIN_W-1:0] black_level;
  logic                                          dec_out_valid;
  msa_lin_t                                      dec_lin;

  msa_pwl_dec u_dec (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (dec_in_valid),
      .code       (dec_code),
      .channel    (dec_channel),
      .pwl_table  (dec_table),
      .nseg       (dec_nseg),
      .black_level(black_level),
      .out_valid  (dec_out_valid),
      .lin        (dec_lin)
  );

  logic                             enc_in_valid = 1'b0;
  logic           [ENC_VALUE_W-1:0] enc_value;
  msa_enc_table_t                   enc_table;
  logic           [  MSA_SEG_W-1:0] enc_nseg;
  logic                             enc_out_valid;
  logic           [ ENC_CODE_W-1:0] enc_code;

  msa_pwl_enc #(
      .CODE_W (ENC_CODE_W),
      .VALUE_W(ENC_VALUE_W),
      .table_t(msa_enc_table_t)
  ) u_enc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (enc_in_valid),
      .value    (enc_value),
      .pwl_table(enc_table),
      .nseg     (enc_nseg),
      .out_valid(enc_out_valid),
      .code     (enc_code)
  );

  logic                             ref_in_valid = 1'b0;
  logic           [REF_VALUE_W-1:0] ref_value;
  msa_ref_table_t                   ref_table;
  logic           [  MSA_SEG_W-1:0] ref_nseg;
  logic                             ref_out_valid;
  logic           [ REF_CODE_W-1:0] ref_code;

  msa_pwl_enc #(
      .CODE_W (REF_CODE_W),
      .VALUE_W(REF_VALUE_W),
      .table_t(msa_ref_table_t)
  ) u_ref (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ref_in_valid),
      .value    (ref_value),
      .pwl_table(ref_table),
      .nseg     (ref_nseg),
      .out_valid(ref_out_valid),
      .code     (ref_code)
  );

  // scoreboards: expected result, stimulus and the cycle it was driven
  typedef struct {
    longint unsigned expected;
    longint unsigned stimulus;
    int unsigned     driven;
  } entry_t;

  entry_t dec_queue[$];
  entry_t enc_queue[$];
  entry_t ref_queue[$];
  int dec_latency = -1;
  int enc_latency = -1;
  int ref_latency = -1;
  int unsigned dec_checked = 0;
  int unsigned enc_checked = 0;
  int unsigned ref_checked = 0;

  function automatic void check_out(string name, ref entry_t queue[$], ref int latency,
                                    ref int unsigned checked, input longint unsigned actual);
    entry_t entry;
    if (queue.size() == 0) begin
      errors++;
      $error("%s: output with nothing expected", name);
      return;
    end
    entry = queue.pop_front();
    if (latency < 0) latency = int'(cycle - entry.driven);
    if (int'(cycle - entry.driven) != latency) begin
      errors++;
      $error("%s: latency %0d, earlier %0d", name, cycle - entry.driven, latency);
    end
    if (actual !== entry.expected) begin
      errors++;
      if (errors < 20)
        $error(
            "%s: input 0x%0h gave 0x%0h, expected 0x%0h",
            name,
            entry.stimulus,
            actual,
            entry.expected
        );
    end
    checked++;
  endfunction

  always @(posedge clk) begin
    if (dec_out_valid) check_out("decode", dec_queue, dec_latency, dec_checked, dec_lin);
    if (enc_out_valid) check_out("encode12", enc_queue, enc_latency, enc_checked, enc_code);
    if (ref_out_valid) check_out("encode16", ref_queue, ref_latency, ref_checked, ref_code);
  end

  // stimulus
  table_m dec_model_table;
  table_m enc_model_table;
  table_m ref_model_table;
  longint unsigned black_model[4];

  task automatic idle_gap();
    while ($urandom_range(
        99
    ) < gap_percent) begin
      @(posedge clk);
      dec_in_valid <= 1'b0;
      enc_in_valid <= 1'b0;
      ref_in_valid <= 1'b0;
    end
  endtask

  function automatic table_m fit(table_m t, int unsigned code_w, int unsigned value_w,
                                 int unsigned shift_w);
    for (int index = 0; index < MSA_PWL_SEGS; index++) begin
      t.start_code[index] &= (64'd1 << code_w) - 1;
      t.start_value[index] &= (64'd1 << value_w) - 1;
      t.shift[index] &= (32'd1 << shift_w) - 1;
    end
    t.nseg &= (32'd1 << MSA_SEG_W) - 1;
    return t;
  endfunction

  task automatic load_dec(table_m t);
    t = fit(t, MSA_CODE_W, MSA_LIN_W, 4);
    dec_model_table = t;
    dec_nseg <= MSA_SEG_W'(t.nseg);
    for (int index = 0; index < MSA_PWL_SEGS; index++) begin
      dec_table[index].start_code  <= MSA_CODE_W'(t.start_code[index]);
      dec_table[index].start_value <= MSA_LIN_W'(t.start_value[index]);
      dec_table[index].shift       <= 4'(t.shift[index]);
    end
  endtask

  task automatic load_black(longint unsigned b0, longint unsigned b1, longint unsigned b2,
                            longint unsigned b3);
    black_model = '{b0, b1, b2, b3};
    for (int channel = 0; channel < 4; channel++) begin
      black_level[channel] <= MSA_LIN_W'(black_model[channel]);
    end
  endtask

  task automatic load_enc(table_m t);
    t = fit(t, ENC_CODE_W, ENC_VALUE_W, 5);
    enc_model_table = t;
    enc_nseg <= MSA_SEG_W'(t.nseg);
    for (int index = 0; index < MSA_PWL_SEGS; index++) begin
      enc_table[index].start_code  <= ENC_CODE_W'(t.start_code[index]);
      enc_table[index].start_value <= ENC_VALUE_W'(t.start_value[index]);
      enc_table[index].shift       <= 5'(t.shift[index]);
    end
  endtask

  task automatic load_ref(table_m t);
    t = fit(t, REF_CODE_W, REF_VALUE_W, 5);
    ref_model_table = t;
    ref_nseg <= MSA_SEG_W'(t.nseg);
    for (int index = 0; index < MSA_PWL_SEGS; index++) begin
      ref_table[index].start_code  <= REF_CODE_W'(t.start_code[index]);
      ref_table[index].start_value <= REF_VALUE_W'(t.start_value[index]);
      ref_table[index].shift       <= 5'(t.shift[index]);
    end
  endtask

  // the tables are only changed with the pipelines empty
  task automatic drain();
    @(posedge clk);
    dec_in_valid <= 1'b0;
    enc_in_valid <= 1'b0;
    ref_in_valid <= 1'b0;
    while (dec_queue.size() != 0 || enc_queue.size() != 0 || ref_queue.size() != 0) begin
      @(posedge clk);
    end
    @(posedge clk);
  endtask

  task automatic drive_dec(longint unsigned code, int unsigned channel);
    idle_gap();
    @(posedge clk);
    dec_in_valid <= 1'b1;
    dec_code     <= MSA_CODE_W'(code);
    dec_channel  <= 2'(channel);
    enc_in_valid <= 1'b0;
    ref_in_valid <= 1'b0;
    dec_queue.push_back('{model_linear(dec_model_table, code, black_model[channel]), code, cycle + 1
                        });
  endtask

  task automatic drive_enc(longint unsigned value);
    idle_gap();
    @(posedge clk);
    enc_in_valid <= 1'b1;
    enc_value    <= ENC_VALUE_W'(value);
    dec_in_valid <= 1'b0;
    ref_in_valid <= 1'b0;
    enc_queue.push_back('{model_encode(enc_model_table, value, ENC_CODE_W), value, cycle + 1});
  endtask

  task automatic drive_ref_expect(longint unsigned value, longint unsigned expected);
    idle_gap();
    @(posedge clk);
    ref_in_valid <= 1'b1;
    ref_value    <= REF_VALUE_W'(value);
    dec_in_valid <= 1'b0;
    enc_in_valid <= 1'b0;
    ref_queue.push_back('{expected, value, cycle + 1});
  endtask

  task automatic drive_ref(longint unsigned value);
    drive_ref_expect(value, model_encode(ref_model_table, value, REF_CODE_W));
  endtask

  // every code on every channel
  task automatic sweep_decode(string name);
    int unsigned checked_before;
    checked_before = dec_checked;
    for (int code = 0; code < (1 << MSA_CODE_W); code++) begin
      for (int channel = 0; channel < 4; channel++) drive_dec(code, channel);
    end
    drain();
    if (dec_checked - checked_before != 4 * (1 << MSA_CODE_W)) begin
      errors++;
      $error("decode %s: %0d results checked", name, dec_checked - checked_before);
    end
    $display("decode %s: %0d codes checked", name, dec_checked - checked_before);
  endtask

  function automatic table_m empty_table(int unsigned nseg);
    table_m t;
    t.nseg = nseg;
    for (int index = 0; index < MSA_PWL_SEGS; index++) begin
      t.start_code[index]  = 0;
      t.start_value[index] = 0;
      t.shift[index]       = 0;
    end
    return t;
  endfunction

  // random fields, start codes in any order
  function automatic table_m random_table(int unsigned nseg, int unsigned code_w,
                                          int unsigned value_w, int unsigned shift_max);
    table_m t;
    t = empty_table(nseg);
    for (int index = 0; index < MSA_PWL_SEGS; index++) begin
      t.start_code[index]  = {$urandom, $urandom} & ((64'd1 << code_w) - 1);
      t.start_value[index] = {$urandom, $urandom} & ((64'd1 << value_w) - 1);
      t.shift[index]       = $urandom_range(shift_max);
    end
    return t;
  endfunction

  // a continuous rising curve: each segment starts where the previous one ends
  function automatic table_m curve_table(int unsigned nseg, int unsigned code_w,
                                         int unsigned first_shift, int unsigned shift_step);
    table_m t;
    longint unsigned span;
    t = empty_table(nseg);
    span = (64'd1 << code_w) / nseg;
    for (int index = 0; index < int'(nseg); index++) begin
      t.start_code[index] = index * span;
      t.shift[index] = first_shift + index * shift_step;
      if (index > 0) begin
        t.start_value[index] = t.start_value[index-1] + (span << t.shift[index-1]);
      end
    end
    return t;
  endfunction

  task automatic decode_tests();
    table_m t;

    // one segment, every slope
    load_black(0, 0, 0, 0);
    for (int shift = 0; shift < 16; shift += 5) begin
      t = empty_table(1);
      t.shift[0] = shift;
      t.start_value[0] = 100;
      load_dec(t);
      sweep_decode($sformatf("one segment, shift %0d", shift));
    end

    // NSEG 0 counts as one segment; entries beyond N are ignored
    t = random_table(0, MSA_CODE_W, MSA_LIN_W, 15);
    load_dec(t);
    sweep_decode("nseg 0");

    // 16 segments, every slope from 0 to 15, with black levels
    t = curve_table(16, MSA_CODE_W, 0, 1);
    load_dec(t);
    load_black(0, 17, 4000, 65535);
    sweep_decode("16 segments, every slope");

    // a rising curve that saturates in its last segments
    t = curve_table(8, MSA_CODE_W, 2, 2);
    load_dec(t);
    load_black(64, 64, 64, 64);
    sweep_decode("saturating curve");

    // start codes out of order and above the code of segment 0
    t = random_table(16, MSA_CODE_W, MSA_LIN_W, 15);
    t.start_code[0] = 2000;
    t.start_code[5] = 100;
    t.start_code[15] = 100;
    load_dec(t);
    load_black($urandom_range(65535), $urandom_range(4095), $urandom_range(255), 0);
    sweep_decode("out of order");

    // NSEG above 16 counts as 16, random tables
    for (int round = 0; round < 3; round++) begin
      t = random_table(round == 0 ? 31 : $urandom_range(1, 16), MSA_CODE_W, MSA_LIN_W, 15);
      load_dec(t);
      load_black($urandom_range(2047), $urandom_range(2047), $urandom_range(2047), $urandom_range(
                 2047));
      sweep_decode($sformatf("random %0d, nseg %0d", round, t.nseg));
    end
  endtask

  // values at and around every segment edge, round ties and the top of the range
  task automatic sweep_encode(table_m t, int unsigned value_w, bit reference, string name);
    longint unsigned values[$];
    longint unsigned top;
    int unsigned checked_before;
    top = (64'd1 << value_w) - 1;
    for (int index = 0; index < MSA_PWL_SEGS; index++) begin
      longint unsigned edge_value;
      longint unsigned step;
      edge_value = t.start_value[index];
      step = 64'd1 << t.shift[index];
      for (int delta = -2; delta <= 2; delta++) values.push_back(edge_value + delta);
      for (int k = 0; k < 4; k++) begin
        longint unsigned tie;
        tie = edge_value + k * step + step / 2;
        values.push_back(tie - 1);
        values.push_back(tie);
        values.push_back(tie + 1);
      end
    end
    for (int delta = 0; delta < 4; delta++) values.push_back(top - delta);
    for (int delta = 0; delta < 4; delta++) values.push_back(delta);
    for (int k = 0; k < 2000; k++) values.push_back({$urandom, $urandom} & top);
    for (int k = 0; k < 500; k++)
      values.push_back({$urandom, $urandom} & (top >> $urandom_range(value_w - 1)));

    checked_before = reference ? ref_checked : enc_checked;
    foreach (values[k]) begin
      if (values[k] > top) continue;
      if (reference) drive_ref(values[k]);
      else drive_enc(values[k]);
    end
    drain();
    $display("encode %0d %s: %0d values checked", reference ? REF_CODE_W : ENC_CODE_W, name,
             (reference ? ref_checked : enc_checked) - checked_before);
  endtask

  task automatic encode_tests();
    table_m t;

    // 12-bit encode of the 24-bit value
    t = curve_table(16, ENC_CODE_W, 0, 1);
    load_enc(t);
    sweep_encode(t, ENC_VALUE_W, 1'b0, "16 segments, every slope");

    t = empty_table(1);
    t.shift[0] = 12;
    load_enc(t);
    sweep_encode(t, ENC_VALUE_W, 1'b0, "reset table");

    t = curve_table(4, ENC_CODE_W, 0, 5);
    t.start_code[3] = 4000;
    load_enc(t);
    sweep_encode(t, ENC_VALUE_W, 1'b0, "saturating last segment");

    for (int round = 0; round < 3; round++) begin
      t = random_table(round == 0 ? 20 : $urandom_range(0, 16), ENC_CODE_W, ENC_VALUE_W, 31);
      load_enc(t);
      sweep_encode(t, ENC_VALUE_W, 1'b0, $sformatf("random %0d", round));
    end

    // 16-bit encode of the 24.4 value
    t = curve_table(16, REF_CODE_W, 0, 1);
    t.shift[15] = 31;
    load_ref(t);
    sweep_encode(t, REF_VALUE_W, 1'b1, "16 segments, every slope, shift 31");

    for (int round = 0; round < 3; round++) begin
      t = random_table(round == 0 ? 16 : $urandom_range(0, 31), REF_CODE_W, REF_VALUE_W, 31);
      load_ref(t);
      sweep_encode(t, REF_VALUE_W, 1'b1, $sformatf("random %0d", round));
    end
  endtask

  // Reference curve with fine steps at the low end. The decoded value of every code, and the
  // highest value that still rounds down to it, must encode back to that code.
  task automatic round_trip_tests();
    table_m t;
    longint unsigned top;
    int unsigned checked_before;

    t = empty_table(16);
    for (int index = 0; index < 16; index++) begin
      t.start_code[index] = index * 4096;
      t.shift[index] = index < 12 ? index : 11;
      if (index > 0) t.start_value[index] = t.start_value[index-1] + (64'd4096 << t.shift[index-1]);
    end
    top = (64'd1 << REF_VALUE_W) - 1;
    load_ref(t);
    checked_before = ref_checked;
    for (int code = 0; code < (1 << REF_CODE_W); code++) begin
      longint unsigned value;
      int unsigned shift;
      value = model_decode(t, code, REF_VALUE_W);
      shift = t.shift[code/4096];
      drive_ref_expect(value, code);
      if (shift > 0 && value + (64'd1 << (shift - 1)) - 1 <= top) begin
        drive_ref_expect(value + (64'd1 << (shift - 1)) - 1, code);
      end
    end
    drain();
    $display("round trip: %0d encodes checked", ref_checked - checked_before);
  endtask

  initial begin
    if ($value$plusargs("gap_percent=%d", gap_percent)) $display("gap_percent %0d", gap_percent);
    dec_code = '0;
    dec_channel = '0;
    enc_value = '0;
    ref_value = '0;
    load_black(0, 0, 0, 0);
    load_dec(empty_table(1));
    load_enc(empty_table(1));
    load_ref(empty_table(1));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    decode_tests();
    encode_tests();
    round_trip_tests();
    drain();

    if (dec_checked < 40 * 4096 || enc_checked < 10000 || ref_checked < 65536) begin
      errors++;
      $error("too few checks: decode %0d, encode12 %0d, encode16 %0d", dec_checked, enc_checked,
             ref_checked);
    end
    $display("decode %0d, encode12 %0d, encode16 %0d checks, latencies %0d %0d %0d, %0d errors",
             dec_checked, enc_checked, ref_checked, dec_latency, enc_latency, ref_latency, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
