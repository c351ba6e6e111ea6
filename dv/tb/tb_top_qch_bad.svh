// Q-channel requests around frames made bad by each input fault

typedef enum int {
  QBAD_TRUNC,
  QBAD_NO_TLAST,
  QBAD_ORDER_LOST,
  QBAD_ORDER_SWAP,
  QBAD_LINE_GAP,
  QBAD_OVERFLOW,
  QBAD_EARLY_SOF
} qbad_cause_e;

localparam int QBAD_WIDTH = 64;
// output beats of the bad frame before the sink stops: inside row 1
localparam int QBAD_STALL_BEATS = QBAD_WIDTH + 21;
localparam int QBAD_QUIET = 200;

bit qbad_sending;
bit qbad_stalled;

function automatic msa_event_e qbad_event(qbad_cause_e cause);
  case (cause)
    QBAD_TRUNC: return MSA_EV_TRUNC_LINE;
    QBAD_NO_TLAST: return MSA_EV_LONG_LINE;
    QBAD_ORDER_LOST, QBAD_ORDER_SWAP: return MSA_EV_ORDER_ERR;
    QBAD_LINE_GAP: return MSA_EV_GAP_ERR;
    QBAD_OVERFLOW: return MSA_EV_OVERFLOW;
    default: return MSA_EV_SOF_ERR;
  endcase
endfunction

function automatic msa_counter_e qbad_counter(qbad_cause_e cause);
  case (cause)
    QBAD_TRUNC: return MSA_CNT_TRUNC;
    QBAD_NO_TLAST: return MSA_CNT_LONG;
    QBAD_ORDER_LOST, QBAD_ORDER_SWAP: return MSA_CNT_ORDER;
    QBAD_LINE_GAP: return MSA_CNT_GAP;
    QBAD_OVERFLOW: return MSA_CNT_OVERFLOW;
    default: return MSA_CNT_SOF_ERR;
  endcase
endfunction

// The front writes its reference in every frame, so each frame ends with its write responses.
// The overflow frame is tall enough that its lines overrun the stagger buffer behind a stopped sink.
function automatic msa_cfg_t qbad_cfg(qbad_cause_e cause);
  bit tall = (cause == QBAD_OVERFLOW);
  msa_cfg_t cfg = tnr_cfg(QBAD_WIDTH, tall ? 40 : 12, tall ? 4 : 3);
  cfg.tnr_en = FRONT;
  if (cause == QBAD_LINE_GAP) cfg.line_gap_max = 20'(tnr_slot(QBAD_WIDTH) * 3 / 2);
  return cfg;
endfunction

function automatic msa_tnr_frame qbad_frame(string name, msa_cfg_t cfg, int index, msa_filter_e filter,
                                            int valid_after);
  return tnr_frame(name, cfg, "natural", index, tnr_slot(QBAD_WIDTH), FRONT ? filter : FILTER_NONE,
                   FRONT ? valid_after : -1);
endfunction

// the fault, late in a 12-row frame at STAGGER 3 so that rows are still in the pipeline
function automatic void qbad_fault(msa_tnr_frame f, qbad_cause_e cause);
  int index;
  int gaps[2];
  msa_line_t line;
  case (cause)
    QBAD_TRUNC: begin
      index = f.find_line(0, 11);
      f.lines[index].beats -= 3;
    end
    QBAD_NO_TLAST: f.lines[f.lines.size()-1].tlast = 0;
    QBAD_ORDER_LOST: f.drop_line(1, 8);
    // long row 11 ahead of short row 8, each in the other's place in time
    QBAD_ORDER_SWAP: begin
      index = f.find_line(1, 8);
      gaps = '{f.lines[index].gap, f.lines[index+1].gap};
      line = f.lines[index];
      f.lines[index] = f.lines[index+1];
      f.lines[index+1] = line;
      f.lines[index].gap = gaps[0];
      f.lines[index+1].gap = gaps[1];
    end
    QBAD_LINE_GAP: f.drop_line(1, 11);
    default: ;
  endcase
  f.expect_kind = EXPECT_BAD;
endfunction

// stop the sink inside an output row of the frame, so that the row must still be completed
task automatic qbad_stall_inside_row();
  while (qbad_sending && out_beats.size() - out_consumed < QBAD_STALL_BEATS) @(posedge aclk);
  qbad_stalled = (out_beats.size() - out_consumed >= QBAD_STALL_BEATS);
  sink_stall = 1;
endtask

task automatic qbad_wait_irq(string what, int limit);
  int waited = 0;
  while (irq !== 1'b1 && waited < limit) begin
    waited++;
    @(posedge aclk);
  end
  tb_check(irq === 1'b1, $sformatf("%s: no FRAME_BAD within %0d clocks after the frame's last line", what, limit));
endtask

// a request that must be denied, and its Q_DENY event
task automatic qbad_expect_deny(string what);
  bit accepted;
  tb_check(qactive === 1'b1, $sformatf("%s: QACTIVE low before the request", what));
  q_request(accepted);
  tb_check(!accepted && qdeny === 1'b1 && qacceptn === 1'b1,
           $sformatf("%s: request accepted (qacceptn %b, qdeny %b)", what, qacceptn, qdeny));
  q_exit();
  expect_events(event_bit(MSA_EV_Q_DENY), 0);
  u_apb.write(MSA_REG_EVENT, event_bit(MSA_EV_Q_DENY));
  $display("%s: request denied at cycle %0d", what, cycle);
endtask

// a request in blanking that must be accepted, a stopped stretch, and the wake-up
task automatic qbad_expect_accept(string what);
  bit accepted;
  repeat (2) @(posedge aclk);
  tb_check(qactive === 1'b0, $sformatf("%s: QACTIVE high in blanking", what));
  q_request(accepted);
  tb_check(accepted, $sformatf("%s: request in blanking denied (qdeny %b)", what, qdeny));
  if (accepted) begin
    tb_check(s_tready === 1'b0, $sformatf("%s: TREADY high while stopped", what));
    tnr_stopped_window();
  end
  q_exit();
  $display("%s: request %s at cycle %0d", what, accepted ? "accepted" : "denied", cycle);
endtask

// STATUS read back to back until BLANKING has been read for a while, or up to the limit
task automatic qbad_poll_to_blanking(int limit);
  longint unsigned start = cycle;
  status_samples.delete();
  status_polling = 1;
  fork
    status_poll();
    begin
      longint blank_from = -1;
      while (cycle - start < limit && (blank_from < 0 || longint'(cycle) < blank_from + 30)) begin
        @(posedge aclk);
        if (blank_from < 0 && status_samples.size() != 0 && status_samples[$].value[2]) blank_from = longint'(cycle);
      end
      status_polling = 0;
    end
  join
endtask

// INPUT_ACTIVE from s + 3 to the clock in which FRAME_BAD is raised (f), HEAD_ACTIVE from s + 4 on
// while the stopped sink holds the frame in the pipeline
function automatic void qbad_check_input_end(string what, longint s, longint f);
  int wrong = 0;
  int after = 0;
  longint cleared = -1;
  foreach (status_samples[n]) begin
    longint c = status_samples[n].clock;
    logic [31:0] expected;
    if (cleared < 0 && c > s + 3 && !status_samples[n].value[0]) cleared = c;
    if (c < s + 3) expected = STATUS_BLANK;
    else if (c == s + 3) expected = STATUS_INPUT;
    else if (c < f) expected = STATUS_INPUT | STATUS_HEAD;
    else expected = STATUS_HEAD;
    if (c >= f) after++;
    if ((status_samples[n].value & 32'hEF) != expected) begin
      wrong++;
      if (wrong <= 4)
        tb_error($sformatf("%s: STATUS %02h in clock %0d, expected %02h (REF_VALID masked; start of frame %0d, FRAME_BAD in %0d)",
                           what, status_samples[n].value, c, expected, s, f));
    end
  end
  tb_check(wrong == 0 && after >= 5, $sformatf("%s: %0d of %0d STATUS reads wrong, %0d from FRAME_BAD on", what, wrong,
                                               status_samples.size(), after));
  $display("%s: INPUT_ACTIVE first read 0 in clock %0d, FRAME_BAD in clock %0d, last TLAST beat in clock %0d", what,
           cleared, f, status_tlast_clocks.size() != 0 ? status_tlast_clocks[$] : -1);
endfunction

// HEAD_ACTIVE up to the frame's end e and plain blanking (0x04) from e + 1
function automatic void qbad_check_drain_end(string what, longint e);
  int wrong = 0;
  int blank = 0;
  foreach (status_samples[n]) begin
    longint c = status_samples[n].clock;
    logic [31:0] expected = (c <= e) ? STATUS_HEAD : STATUS_BLANK;
    logic [31:0] mask = (c <= e) ? 32'hEF : 32'hFF;
    if (c > e) blank++;
    if ((status_samples[n].value & mask) != expected) begin
      wrong++;
      if (wrong <= 4)
        tb_error($sformatf("%s: STATUS %02h in clock %0d, expected %02h (mask %02h; frame end %0d)", what,
                           status_samples[n].value, c, expected, mask, e));
    end
  end
  tb_check(wrong == 0 && blank >= 5, $sformatf("%s: %0d of %0d STATUS reads wrong, %0d after the end in clock %0d", what,
                                               wrong, status_samples.size(), blank, e));
endfunction

// A frame made bad by one fault while the sink is stopped inside row 1. A request after its input
// and FRAME_BAD is denied, and in the front so is one after its last output beat while its write
// responses are outstanding. Once it has ended, a request in blanking is accepted, the block wakes
// before the next start of frame and the next frame is exact.
task automatic qbad_case(qbad_cause_e cause);
  string what = cause.name();
  msa_cfg_t cfg = qbad_cfg(cause);
  msa_tnr_frame lead = qbad_frame("lead", cfg, 0, FILTER_NONE, 1);
  msa_tnr_frame bad = qbad_frame($sformatf("bad_%s", what), cfg, 1, FILTER_UNTIL_BYPASS, 0);
  msa_tnr_frame next = qbad_frame("after_wake", cfg, 2, FILTER_NONE, 1);
  msa_event_e ev = qbad_event(cause);
  longint s;
  longint f;
  longint e;
  int first_rise;
  int unsigned sof_errors;
  tnr_run(lead);

  qbad_fault(bad, cause);
  tnr_prepare(bad);
  tnr_enter(bad);
  write_cfg(bad.pending);
  clear_counters();
  clear_events();
  u_apb.write(MSA_REG_IRQ_ENABLE, event_bit(MSA_EV_FRAME_BAD));
  repeat (4) @(posedge aclk);
  tb_check(irq === 1'b0, $sformatf("%s: irq high before the frame", what));
  first_rise = timing_irq_rises.size();

  // the frame and its FRAME_BAD, with STATUS read in every third clock
  status_samples.delete();
  status_polling = 1;
  qbad_sending = 1;
  qbad_stalled = 0;
  fork
    status_poll();
    begin
      fork
        begin
          u_sensor.send_frame(bad);
          qbad_sending = 0;
        end
        qbad_stall_inside_row();
      join
      qbad_wait_irq(what, 4 * tnr_slot(QBAD_WIDTH));
      repeat (30) @(posedge aclk);
      status_polling = 0;
    end
  join
  s = status_sof_clock;
  tb_check(qbad_stalled, $sformatf("%s: fewer than %0d output beats before the frame's input ended", what,
                                   QBAD_STALL_BEATS));
  if (timing_irq_rises.size() > first_rise) begin
    f = longint'(timing_irq_rises[first_rise]) - 2;
    qbad_check_input_end(what, s, f);
    $display("%s: start of frame in clock %0d, FRAME_BAD in clock %0d, last input beat before clock %0d", what, s, f,
             cycle);
  end

  // input over and FRAME_BAD raised, the row at the sink unfinished
  tb_check(m_tvalid === 1'b1, $sformatf("%s: no output beat waiting at the stopped sink", what));
  qbad_expect_deny({what, ": output row unfinished"});
  sink_stall = 0;

  // front: the last output beat has gone, write responses have not
  if (FRONT) begin
    int quiet = 0;
    while (quiet < QBAD_QUIET) begin
      @(posedge aclk);
      quiet = (m_tvalid && m_tready) ? 0 : quiet + 1;
    end
    tb_check(axi_writes_outstanding != 0,
             $sformatf("%s: no write outstanding after the last output beat, so the case was not exercised", what));
    qbad_expect_deny({what, ": write responses outstanding"});
  end

  // the frame's end, read in every third clock
  qbad_poll_to_blanking(30000);
  e = status_end_clock(FRONT);
  qbad_check_drain_end(what, e);
  $display("%s: last output beat in clock %0d, last write response in clock %0d, end in clock %0d", what,
           status_out_clock, status_response_clock, e);
  tnr_settle();
  axi_quiet = FRONT;
  u_apb.write(MSA_REG_IRQ_ENABLE, 32'h0);
  status_read_expect({what, ": blanking after the bad frame"}, STATUS_BLANK);
  expect_events(event_bit(MSA_EV_FRAME_BAD) | event_bit(ev),
                (ERROR_EVENTS & ~event_bit(ev)) | event_bit(MSA_EV_LINEAR) | event_bit(MSA_EV_DUAL));
  expect_counter(MSA_CNT_BAD_FRAME, 1, 1);
  if (cause == QBAD_OVERFLOW) expect_counter(qbad_counter(cause), 1);
  else expect_counter(qbad_counter(cause), 1, 1);
  qbad_expect_accept({what, ": blanking after the bad frame"});
  expect_events(0, event_bit(MSA_EV_Q_DENY));
  tnr_finish(bad);

  // the next frame after the wake-up
  clear_counters();
  clear_events();
  tnr_run(next);
  expect_events(event_bit(MSA_EV_FRAME_DONE), (ERROR_EVENTS & ~event_bit(MSA_EV_SOF_ERR)) |
                event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_Q_DENY));
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
  expect_counter(MSA_CNT_FRAME, 1, 1);
  // count printed only
  read_counter(MSA_CNT_SOF_ERR, sof_errors);
  $display("%s: SOF_ERR counted %0d times at the next start of frame", what, sof_errors);
endtask

// An early start of frame: the cut frame is still in flight after its last line, so a request in
// the gap before the next start of frame is denied. The cutting frame is exact, a request in its
// blanking is accepted, and a frame after the wake-up filters again in the front.
task automatic qbad_early_sof();
  string what = "QBAD_EARLY_SOF";
  msa_cfg_t cfg = qbad_cfg(QBAD_EARLY_SOF);
  msa_tnr_frame lead = qbad_frame("lead", cfg, 0, FILTER_NONE, 1);
  msa_tnr_frame cut = qbad_frame("cut_early", cfg, 1, FILTER_UNTIL_BYPASS, 0);
  msa_tnr_frame cutting = qbad_frame("cutting", cfg, 2, FILTER_NONE, 1);
  msa_tnr_frame next = qbad_frame("after_wake", cfg, 3, FILTER_ALL, 1);
  msa_tnr_frame pair[$];
  int unsigned base;
  longint unsigned sofs;
  longint cut_sof;
  longint next_sof;
  int first_rise;
  int wrong = 0;
  tnr_run(lead);

  while (cut.lines.size() > 20) void'(cut.lines.pop_back());
  cut.expect_kind = EXPECT_BAD;
  cut.vblank = 2 * tnr_slot(QBAD_WIDTH);
  tnr_prepare(cut);
  tnr_prepare(cutting);
  write_cfg(cut.pending);
  clear_counters();
  clear_events();
  u_apb.write(MSA_REG_IRQ_ENABLE, event_bit(MSA_EV_FRAME_BAD));
  repeat (4) @(posedge aclk);
  first_rise = timing_irq_rises.size();
  base = u_sensor.lines_sent;
  sofs = in_sof_count;
  fork
    begin
      u_sensor.send_frame_then_blank(cut);
      u_sensor.send_frame(cutting);
    end
    begin
      while (u_sensor.lines_sent < base + cut.lines.size()) @(posedge aclk);
      while (s_tvalid) @(posedge aclk);
      cut_sof = status_sof_clock;
      repeat (4) @(posedge aclk);
      status_read_expect({what, ": after the cut frame's last line"}, STATUS_INPUT | STATUS_HEAD, 32'hEF);
      tb_check(irq === 1'b0, $sformatf("%s: FRAME_BAD before the next start of frame", what));
      qbad_expect_deny({what, ": cut frame in flight"});

      // INPUT_ACTIVE holds through the next start of frame
      status_samples.delete();
      status_polling = 1;
      fork
        status_poll();
        begin
          while (in_sof_count < sofs + 2) @(posedge aclk);
          repeat (60) @(posedge aclk);
          status_polling = 0;
        end
      join
      next_sof = status_sof_clock;
      foreach (status_samples[n])
        if (status_samples[n].value[0] !== 1'b1) begin
          wrong++;
          if (wrong <= 4)
            tb_error($sformatf("%s: STATUS %02h in clock %0d, between the cut frame (start %0d) and the next start of frame %0d and after it",
                               what, status_samples[n].value, status_samples[n].clock, cut_sof, next_sof));
        end
      tb_check(wrong == 0 && status_samples.size() > 100,
               $sformatf("%s: INPUT_ACTIVE clear in %0d of %0d reads", what, wrong, status_samples.size()));
    end
  join
  if (timing_irq_rises.size() > first_rise)
    tb_check(longint'(timing_irq_rises[first_rise]) - 2 >= next_sof,
             $sformatf("%s: FRAME_BAD in clock %0d, before the next start of frame in clock %0d", what,
                       longint'(timing_irq_rises[first_rise]) - 2, next_sof));
  else tb_error($sformatf("%s: no FRAME_BAD after the next start of frame", what));

  // the cutting frame drains, then blanking
  drain(0, 1000);
  tnr_settle();
  axi_quiet = FRONT;
  u_apb.write(MSA_REG_IRQ_ENABLE, 32'h0);
  status_read_expect({what, ": blanking after the cutting frame"}, STATUS_BLANK, 32'hEF);
  expect_events(event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_SOF_ERR),
                (ERROR_EVENTS & ~event_bit(MSA_EV_SOF_ERR)) | event_bit(MSA_EV_LINEAR) | event_bit(MSA_EV_DUAL));
  expect_counter(MSA_CNT_BAD_FRAME, 1, 1);
  expect_counter(MSA_CNT_SOF_ERR, 1, 1);
  expect_counter(MSA_CNT_FRAME, 1, 2);
  qbad_expect_accept({what, ": blanking after the cutting frame"});
  expect_events(0, event_bit(MSA_EV_Q_DENY));
  pair = '{cut, cutting};
  tnr_check_sequence(pair);
  tnr_check_status(cutting);

  clear_counters();
  clear_events();
  tnr_run(next);
  expect_events(event_bit(MSA_EV_FRAME_DONE), ERROR_EVENTS | event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_Q_DENY));
  expect_counter(MSA_CNT_BAD_FRAME, 0, 0);
endtask

task automatic test_qch_bad(qbad_cause_e cause);
  tnr_begin();
  // write responses 1,500 to 2,500 clocks after their bursts, so that they outlast the output
  if (FRONT) u_mem.set_latency(50, 400, 1500, 2500);
  if (cause == QBAD_EARLY_SOF) qbad_early_sof();
  else qbad_case(cause);
  tb_check(axi_frames.size() == 0, $sformatf("%0d frames expected to access the reference never did",
                                              axi_frames.size()));
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));
  tb_check(tnr_frames_checked >= 3, $sformatf("only %0d frames checked", tnr_frames_checked));
endtask

function automatic bit is_qch_bad_test(string name);
  return name inside {"qch_bad_trunc", "qch_bad_no_tlast", "qch_bad_order_lost", "qch_bad_order_swap",
                      "qch_bad_line_gap", "qch_bad_overflow", "qch_bad_early_sof"};
endfunction

task automatic run_qch_bad_test(string name);
  case (name)
    "qch_bad_trunc": test_qch_bad(QBAD_TRUNC);
    "qch_bad_no_tlast": test_qch_bad(QBAD_NO_TLAST);
    "qch_bad_order_lost": test_qch_bad(QBAD_ORDER_LOST);
    "qch_bad_order_swap": test_qch_bad(QBAD_ORDER_SWAP);
    "qch_bad_line_gap": test_qch_bad(QBAD_LINE_GAP);
    "qch_bad_overflow": test_qch_bad(QBAD_OVERFLOW);
    "qch_bad_early_sof": test_qch_bad(QBAD_EARLY_SOF);
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
