// a filtering frame made bad by an extra row around the return of its last reference read

localparam int BAD_READ_WIDTH = 24;
localparam int BAD_READ_HEIGHT = 4;
localparam int BAD_READ_SLOT = 160;
localparam int BAD_READ_BLANK = 300;

// row of each outstanding read, and the clock of the last beat of the last row's read
longint unsigned bad_read_base;
longint unsigned bad_read_stride = 1;
int bad_read_rows[16];
longint bad_read_return = -1;

always @(posedge aclk) begin
  if (FRONT && aresetn && axi_req.ar_valid && axi_rsp.ar_ready)
    bad_read_rows[axi_req.ar.id] = int'((longint'(axi_req.ar.addr) - longint'(bad_read_base)) / bad_read_stride);
  if (FRONT && aresetn && axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r.last &&
      bad_read_rows[axi_rsp.r.id] == BAD_READ_HEIGHT - 1)
    bad_read_return = longint'(cycle);
end

// what a frame gave, for the summary
typedef struct {
  int gap;
  bit returned;
  longint offset;
  longint line_start;
  longint bad_clock;
  longint end_clock;
  bit bad;
  int sent;
  int fill_from;
} bad_read_result_t;

bad_read_result_t bad_read_results[$];

// every counter but the ones given, which must hold exactly their values
task automatic bad_read_counters(string what, int unsigned done, int unsigned bad, int unsigned sof_errors);
  for (int n = 0; n < MSA_NUM_COUNTERS; n++) begin
    msa_counter_e counter = msa_counter_e'(n);
    int unsigned value;
    int unsigned expected = 0;
    if (counter == MSA_CNT_FRAME) expected = done;
    if (counter == MSA_CNT_BAD_FRAME) expected = bad;
    if (counter == MSA_CNT_SOF_ERR) expected = sof_errors;
    read_counter(counter, value);
    tb_check(value == expected, $sformatf("%s: counter %s is %0d, expected %0d", what, counter.name(), value,
                                          expected));
  end
endtask

// The memory against the frame's own writes: the codes of the pixels sent, fill pixels included,
// and the old contents wherever no pixel was sent.
function automatic void bad_read_check_memory(msa_tnr_frame f);
  msa_ref_frame r = f.ref_frame;
  logic [15:0] fill_code = msa_model_encode_ref(f.cfg, 28'd0);
  int sent = (f.out_start >= 0) ? f.out_count : 0;
  int wrong = 0;
  if (r == null || !r.started) begin
    tb_error($sformatf("%s: no reference access", f.name));
    return;
  end
  for (int i = 0; i < f.width * f.height; i++) begin
    logic [15:0] expected;
    logic [15:0] stored = u_mem.peek_code(r.pixel_addr(i / f.width, i % f.width));
    if (i >= sent) expected = r.prev_ref[i];
    else if (f.fill_from >= 0 && i >= f.fill_from) expected = fill_code;
    else expected = f.ref_expected[i];
    checks++;
    if (stored !== expected) begin
      wrong++;
      if (wrong <= 4)
        tb_error($sformatf("%s: memory holds %04h at pixel (%0d, %0d), expected %04h (%s)", f.name, stored,
                           i / f.width, i % f.width, expected, i >= sent ? "not sent, old code" : "sent"));
    end
  end
  if (wrong > 4) tb_error($sformatf("%s: %0d reference codes in memory wrong in all", f.name, wrong));
endfunction

task automatic bad_read_wait(msa_tnr_frame f, bit good);
  drain(good ? longint'(f.width) * f.height : 0, BAD_READ_BLANK);
  tnr_settle();
  axi_forbidden = 0;
  axi_quiet = 1;
endtask

// BLANKING set and HEAD_ACTIVE clear once the frame has ended
task automatic bad_read_check_ended(msa_tnr_frame f);
  logic [31:0] status;
  read_reg(MSA_REG_STATUS, status);
  tb_check(status[2:0] == 3'b100, $sformatf("%s: STATUS %02h after the frame, expected blanking", f.name, status));
endtask

// a frame without fault, which must end good and leave the reference valid
task automatic bad_read_clean(msa_tnr_frame f);
  int first_rise = timing_irq_rises.size();
  clear_counters();
  clear_events();
  tnr_prepare(f);
  tnr_enter(f);
  bad_read_return = -1;
  u_sensor.send_frame_then_blank(f);
  bad_read_wait(f, 1);
  bad_read_check_ended(f);
  tnr_finish(f);
  bad_read_check_memory(f);
  tb_check(timing_irq_rises.size() == first_rise, $sformatf("%s: FRAME_BAD raised", f.name));
  expect_events(event_bit(MSA_EV_FRAME_START) | event_bit(MSA_EV_FRAME_DONE),
                ERROR_EVENTS | event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_LINEAR) | event_bit(MSA_EV_DUAL) |
                event_bit(MSA_EV_Q_DENY) | event_bit(MSA_EV_REF_FMT));
  bad_read_counters(f.name, 1, 0, 0);
endtask

// A filtering frame with one extra long row, gap clocks after the end of its last line. The frame
// is bad when the extra row starts in or before the clock of the frame's end, and good otherwise.
task automatic bad_read_faulty(msa_tnr_frame f, int gap, output bad_read_result_t result);
  msa_model_order_t order;
  msa_frame one[$];
  logic [31:0] fill = fill_word(1'b1);
  int first_rise = timing_irq_rises.size();
  int first_tlast = status_tlast_clocks.size();
  int first_start = timing_line_starts.size();
  int total = f.width * f.height;
  int count;
  int first_bypass = -1;
  bit filled;
  bit done;
  longint extra_beat;
  append_line(f, 0, f.height, gap);
  order = f.follow_order();
  tb_check(order.complete && !order.order_error && order.extra_rows == 1,
           $sformatf("model: %s complete %0d, order error %0d, %0d extra rows, expected one extra row", f.name,
                     order.complete, order.order_error, order.extra_rows));
  f.vblank = BAD_READ_BLANK;
  clear_counters();
  clear_events();
  tnr_prepare(f);
  tnr_enter(f);
  bad_read_return = -1;
  u_sensor.send_frame_then_blank(f);
  bad_read_wait(f, 0);
  bad_read_check_ended(f);

  // the clocks of the fault, the last read's return and the frame's end
  if (status_tlast_clocks.size() != first_tlast + f.lines.size() ||
      timing_line_starts.size() != first_start + f.lines.size()) begin
    tb_error($sformatf("%s: %0d line ends and %0d line starts seen for %0d lines", f.name,
                       status_tlast_clocks.size() - first_tlast, timing_line_starts.size() - first_start,
                       f.lines.size()));
    return;
  end
  extra_beat = longint'(timing_line_starts[$]);
  result.gap = gap;
  result.line_start = extra_beat + 2;
  result.returned = (bad_read_return >= 0);
  result.offset = result.returned ? extra_beat - bad_read_return : 0;
  result.end_clock = status_end_clock(1);
  result.bad = (timing_irq_rises.size() > first_rise);
  result.bad_clock = result.bad ? longint'(timing_irq_rises[first_rise]) - 2 : -1;
  tb_check(extra_beat == longint'(status_tlast_clocks[$-1]) + gap + 1,
           $sformatf("%s: extra row's first beat in clock %0d, %0d clocks after the last line", f.name, extra_beat,
                     extra_beat - longint'(status_tlast_clocks[$-1])));

  // bad unless the frame had ended when the extra row started
  if (result.line_start <= result.end_clock)
    tb_check(result.bad, $sformatf("%s: extra row started in clock %0d, before the frame's end in clock %0d, and no FRAME_BAD",
                                   f.name, result.line_start, result.end_clock));
  else
    tb_check(!result.bad, $sformatf("%s: FRAME_BAD in clock %0d for an extra row in clock %0d, after the frame's end in clock %0d",
                                    f.name, result.bad_clock, result.line_start, result.end_clock));
  if (result.bad)
    tb_check(result.bad_clock >= result.line_start,
             $sformatf("%s: FRAME_BAD in clock %0d, before the extra row started in clock %0d", f.name,
                       result.bad_clock, result.line_start));

  // The output decides only where the frame stopped: every row in full, a row ended with fill, or
  // whole rows. BYPASS must not come before FRAME_BAD. Where it starts is taken from the output,
  // because the clock in which a pixel is issued cannot be seen at the ports.
  count = out_beats.size() - out_consumed;
  filled = (count != 0 && out_beats[out_beats.size()-1].data === fill);
  for (int i = 0; i < count; i++)
    if (out_beats[out_consumed+i].data[24+MSA_SIDE_BYPASS] && first_bypass < 0) first_bypass = i;
  if (first_bypass >= 0)
    tb_check(result.bad && longint'(out_beats[out_consumed+first_bypass].cycle) > result.bad_clock,
             $sformatf("%s: BYPASS on pixel %0d in clock %0d, FRAME_BAD in clock %0d", f.name, first_bypass,
                       out_beats[out_consumed+first_bypass].cycle, result.bad_clock));
  f.ref_valid_after = result.bad ? 0 : 1;
  if (!result.bad) begin
    f.expect_kind = EXPECT_GOOD;
    f.filter = FILTER_ALL;
  end else if (count == total && !filled) begin
    f.expect_kind = EXPECT_GOOD_OR_BAD;
    f.filter = (first_bypass < 0) ? FILTER_ALL : FILTER_UNTIL_BYPASS;
  end else begin
    f.expect_kind = EXPECT_BAD;
    f.filter = FILTER_UNTIL_BYPASS;
  end
  tnr_expect(f, out_consumed, count);
  one.push_back(f);
  void'(check_output(one, FRONT));
  tnr_check_written(f);
  bad_read_check_memory(f);
  tnr_leave(f, result.bad, 1'b0);
  tnr_frames_checked++;
  tnr_check_status(f);
  result.sent = (f.out_start >= 0) ? f.out_count : 0;
  result.fill_from = f.fill_from;

  // a frame that sent its last row, in full or ended with fill, is done
  done = !result.bad || result.sent == total || result.fill_from >= 0;
  expect_events(event_bit(MSA_EV_FRAME_START) | event_bit(MSA_EV_SOF_ERR) |
                (result.bad ? event_bit(MSA_EV_FRAME_BAD) : 0) | (done ? event_bit(MSA_EV_FRAME_DONE) : 0),
                (ERROR_EVENTS & ~event_bit(MSA_EV_SOF_ERR)) | event_bit(MSA_EV_LINEAR) | event_bit(MSA_EV_DUAL) |
                event_bit(MSA_EV_Q_DENY) | event_bit(MSA_EV_REF_FMT) |
                (result.bad ? 0 : event_bit(MSA_EV_FRAME_BAD)) | (done ? 0 : event_bit(MSA_EV_FRAME_DONE)));
  bad_read_counters(f.name, done, result.bad, 1);

  // a frame that turns bad early never requests the last row's read
  $display("%s: gap %0d, extra row's first beat in clock %0d, %s, FRAME_BAD %0d in clock %0d, end in clock %0d, %0d pixels sent, fill from %0d",
           f.name, gap, extra_beat, result.returned ? $sformatf("%0d clocks after the last read returned in clock %0d",
           result.offset, bad_read_return) : "no read of the last row", result.bad, result.bad_clock, result.end_clock,
           result.sent, result.fill_from);
endtask

// Two clean frames, then faulty frames whose extra row moves one clock later each time, with a
// clean frame after each so that the next faulty frame filters again. A clean frame after a bad
// one does not filter, because FRAME_BAD cleared REF_VALID.
task automatic test_bad_read();
  int latency;
  int positions;
  int first_gap;
  int index = 0;
  longint return_after_tlast;
  longint earliest;
  longint latest;
  int bad_frames = 0;
  int returned = 0;
  msa_cfg_t cfg = tnr_cfg(BAD_READ_WIDTH, BAD_READ_HEIGHT, 1);
  msa_tnr_frame f;
  if (!$value$plusargs("read_latency=%d", latency)) latency = 48;
  if (!$value$plusargs("positions=%d", positions)) positions = 72;
  if (!FRONT) begin
    tb_error("bad_read needs the AXI master of the front variant");
    return;
  end
  tnr_begin(1000);
  u_mem.set_latency(latency, latency, 16, 16);
  u_mem.ready_permille = 1000;
  u_mem.beat_permille = 1000;
  bad_read_base = longint'(cfg.ref_base);
  bad_read_stride = longint'(cfg.ref_stride);
  $display("bad_read: %0dx%0d dual, STAGGER 1, read latency %0d, write response latency 16, %0d positions",
           BAD_READ_WIDTH, BAD_READ_HEIGHT, latency, positions);
  write_cfg(cfg);
  u_apb.write(MSA_REG_IRQ_ENABLE, event_bit(MSA_EV_FRAME_BAD));

  f = tnr_frame("first", cfg, "natural", index++, BAD_READ_SLOT, FILTER_NONE, 1);
  f.vblank = BAD_READ_BLANK;
  bad_read_clean(f);
  f = tnr_frame("second", cfg, "natural", index++, BAD_READ_SLOT, FILTER_ALL, 1);
  f.vblank = BAD_READ_BLANK;
  bad_read_clean(f);
  return_after_tlast = bad_read_return - longint'(status_tlast_clocks[$]);
  tb_check(bad_read_return >= 0, "second: the last row's read never returned");
  $display("second: the last row's read returned %0d clocks after the last line's last beat", return_after_tlast);

  // The first beat of the extra row comes gap + 1 clocks after the last line's last beat. Two thirds
  // of the positions lie before the return, where the frame stops filtering with the read outstanding.
  first_gap = int'(return_after_tlast) - 1 - 2 * positions / 3;
  if (first_gap < 0) first_gap = 0;
  for (int position = 0; position < positions; position++) begin
    bad_read_result_t result;
    f = tnr_frame($sformatf("faulty%0d", position), cfg, "natural", index++, BAD_READ_SLOT, FILTER_UNTIL_BYPASS, 0);
    bad_read_faulty(f, first_gap + position, result);
    bad_read_results.push_back(result);
    bad_frames += result.bad;
    f = tnr_frame($sformatf("clean%0d", position), cfg, "natural", index++, BAD_READ_SLOT,
                  result.bad ? FILTER_NONE : FILTER_ALL, 1);
    f.vblank = BAD_READ_BLANK;
    bad_read_clean(f);
  end

  // the sweep must cross the return of the last read
  earliest = 0;
  latest = 0;
  foreach (bad_read_results[n]) begin
    if (!bad_read_results[n].returned) continue;
    returned++;
    if (returned == 1 || bad_read_results[n].offset < earliest) earliest = bad_read_results[n].offset;
    if (returned == 1 || bad_read_results[n].offset > latest) latest = bad_read_results[n].offset;
  end
  $display("bad_read: extra rows from %0d to %0d clocks after the last read's return in %0d frames, %0d frames without that read, %0d of %0d faulty frames bad",
           earliest, latest, returned, positions - returned, bad_frames, positions);
  tb_check(earliest < 0 && latest > 0,
           $sformatf("extra rows only from %0d to %0d clocks after the last read's return, so the sweep does not cross it",
                     earliest, latest));
  tb_check(axi_frames.size() == 0, $sformatf("%0d frames expected to access the reference never did",
                                              axi_frames.size()));
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));
  tb_check(u_mem.violations == 0, $sformatf("%0d AXI port violations", u_mem.violations));
  tb_check(tnr_frames_checked == 2 + 2 * positions, $sformatf("%0d frames checked", tnr_frames_checked));
endtask

function automatic bit is_bad_read_test(string name);
  return name == "bad_read";
endfunction

task automatic run_bad_read_test(string name);
  case (name)
    "bad_read": test_bad_read();
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
