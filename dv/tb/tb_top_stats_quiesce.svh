// statistics window reads cut by the frame end, and quiescence in the blanking after them

localparam int STATS_QUIESCE_WIDTH = 16;
localparam int STATS_QUIESCE_HEIGHT = 4;
localparam int STATS_QUIESCE_WAIT_LIMIT = 20000;

// Clock n is the clock in which cycle reads n, as in the exact-clock tests.
typedef struct {
  longint access;
  longint done;
  logic [31:0] data;
  bit slverr;
} stats_quiesce_read_t;

stats_quiesce_read_t stats_quiesce_reads[$];
longint stats_quiesce_last_beat = -1;

always @(posedge aclk) begin
  if (apb_req.psel && apb_req.penable && apb_rsp.pready === 1'b1 && !apb_req.pwrite &&
      apb_req.paddr >= MSA_REG_STATS_BASE)
    stats_quiesce_reads.push_back('{longint'(timing_access_clock), longint'(cycle), apb_rsp.prdata,
                                   apb_rsp.pslverr === 1'b1});
  if (m_tvalid && m_tready) stats_quiesce_last_beat = longint'(cycle);
end

// what one spacing gave, for the summary
typedef struct {
  int spacing;
  longint end_clock;
  int phase;
  int period;
  stats_quiesce_read_t cut;
  bit quiet_after;
  bit accepted_after;
  bit quiet_next;
  bit accepted_next;
} stats_quiesce_result_t;

stats_quiesce_result_t stats_quiesce_results[$];
bit stats_quiesce_reading;

function automatic msa_cfg_t stats_quiesce_cfg(bit stats_enable);
  msa_cfg_t cfg = base_cfg(STATS_QUIESCE_WIDTH, STATS_QUIESCE_HEIGHT, 1);
  cfg.stats_en = stats_enable;
  return cfg;
endfunction

// long histogram bin with the largest count in the model's statistics of a frame
function automatic void stats_quiesce_pick_bin(msa_frame f, output int bin, output int unsigned count);
  longint hist_long[MSA_MODEL_HIST_BINS];
  longint hist_short[MSA_MODEL_HIST_BINS];
  longint hist_vshort[MSA_MODEL_HIST_BINS];
  longint zone_long[MSA_MODEL_ZONES];
  longint zone_short[MSA_MODEL_ZONES];
  msa_model_stats3(f.cfg, f.linear, f.triple, f.long_px, f.short_px, f.vshort_px, hist_long, hist_short, hist_vshort,
                   zone_long, zone_short);
  bin = 0;
  foreach (hist_long[b]) if (hist_long[b] > hist_long[bin]) bin = b;
  count = 32'(hist_long[bin]);
endfunction

// all beats of a frame, or an error after the clock limit
task automatic stats_quiesce_wait_beats(string what, int unsigned first, int unsigned beats);
  int waited = 0;
  while (out_beats.size() - first < beats && waited < STATS_QUIESCE_WAIT_LIMIT) begin
    waited++;
    @(posedge aclk);
  end
  tb_check(out_beats.size() - first >= beats, $sformatf("%s: %0d of %0d output beats in %0d clocks", what,
                                                         out_beats.size() - first, beats, waited));
endtask

// QACTIVE low in idle clocks of blanking, then a request that must be accepted
task automatic stats_quiesce_request(string what, output bit quiet, output bit accepted);
  int high = 0;
  repeat (16) @(posedge aclk);
  repeat (16) begin
    @(posedge aclk);
    if (qactive !== 1'b0) high++;
  end
  quiet = (high == 0);
  tb_check(quiet, $sformatf("%s: QACTIVE high in %0d of 16 idle clocks in blanking", what, high));
  q_request(accepted);
  tb_check(accepted, $sformatf("%s: Q-channel request in blanking denied (qacceptn %b, qdeny %b)", what, qacceptn,
                               qdeny));
  q_exit();
endtask

task automatic stats_quiesce_frame(string what, msa_frame f, output bit quiet, output bit accepted);
  int unsigned first = out_beats.size();
  write_cfg(f.pending);
  u_sensor.send_frame_then_blank(f);
  stats_quiesce_wait_beats(what, first, f.width * f.height);
  stats_quiesce_request(what, quiet, accepted);
endtask

// Reads of one window word back to back, from spacing clocks after the first beat of the frame's
// last output row until some reads after its last beat. The read in progress when blanking begins
// moves one clock later with each spacing.
task automatic stats_quiesce_cut_frame(string what, msa_frame f, int spacing, logic [12:0] addr,
                                       int unsigned finished, inout stats_quiesce_result_t result);
  int unsigned first = out_beats.size();
  int unsigned beats = f.width * f.height;
  int first_read = stats_quiesce_reads.size();
  longint e;
  int normal = 0;
  int wrong = 0;
  int cut = -1;
  write_cfg(f.pending);
  fork
    u_sensor.send_frame_then_blank(f);
    begin
      stats_quiesce_wait_beats(what, first, beats - f.width + 1);
      repeat (spacing) @(posedge aclk);
      stats_quiesce_reading = 1;
      fork
        while (stats_quiesce_reading) begin
          logic [31:0] data;
          bit slverr;
          u_apb.transfer(0, addr, 32'h0, 4'h0, data, slverr, 1);
        end
        begin
          stats_quiesce_wait_beats(what, first, beats);
          for (int waited = 0; waited < STATS_QUIESCE_WAIT_LIMIT; waited++) begin
            if (stats_quiesce_reads.size() > first_read &&
                stats_quiesce_reads[$].access > stats_quiesce_last_beat + 1)
              break;
            @(posedge aclk);
          end
          repeat (8) @(posedge aclk);
          stats_quiesce_reading = 0;
        end
      join
    end
  join

  // Blanking holds from clock e + 1, e being the last output beat of a frame that writes nothing. A
  // read takes its answer in the clock before it completes, so one that completes by clock e + 1 was
  // answered before blanking, and any later one met blanking in its first access clock or a wait.
  e = stats_quiesce_last_beat;
  result.end_clock = e;
  result.period = 0;
  for (int n = first_read; n < stats_quiesce_reads.size(); n++) begin
    stats_quiesce_read_t r = stats_quiesce_reads[n];
    bit answered = r.done <= e + 1;
    if (answered) begin
      normal++;
      if (r.done - r.access + 2 > result.period) result.period = int'(r.done - r.access + 2);
    end
    if (r.access - 1 <= e + 1 && e + 1 <= r.done) cut = n;
    if (answered ? (r.slverr || r.data !== finished) : (!r.slverr || r.data !== 32'h0)) begin
      wrong++;
      if (wrong <= 4)
        tb_error($sformatf("%s: read of %04h from clock %0d to %0d, frame end %0d: PRDATA %08h PSLVERR %0d, expected %s",
                           what, addr, r.access, r.done, e, r.data, r.slverr,
                           answered ? $sformatf("%08h without PSLVERR", finished) : "zero with PSLVERR"));
    end
  end
  tb_check(wrong == 0, $sformatf("%s: %0d of %0d window reads wrong", what, wrong,
                                 stats_quiesce_reads.size() - first_read));

  // the stimulus itself: a read before the end, and one in progress when blanking begins
  tb_check(normal > 0 && cut >= 0, $sformatf("%s: stimulus: %0d reads answered by the frame end in clock %0d, %s",
                                             what, normal, e, cut >= 0 ? "one in progress" : "none in progress"));
  if (cut >= 0) begin
    result.cut = stats_quiesce_reads[cut];
    result.phase = int'(e + 1 - (result.cut.access - 1));
  end else result.phase = -1;
  $display("%s: frame end in clock %0d, read in progress from setup clock %0d (phase %0d) to clock %0d, PRDATA %08h PSLVERR %0d",
           what, e, result.cut.access - 1, result.phase, result.cut.done, result.cut.data, result.cut.slverr);
endtask

// For each spacing: a frame with STATS_EN 1 and no reads fills the finished bank, then the frame
// under test with reads cut by its end, then a frame with STATS_EN 0 and no reads.
task automatic test_stats_quiesce(bit stats_enable);
  int spacings;
  int period = 0;
  bit phases[int];
  msa_draw draw = new(32'h5157_0001);
  if (!$value$plusargs("spacings=%d", spacings)) spacings = 8;
  $display("stats_quiesce: %0dx%0d dual, STATS_EN %0d in the frame whose reads are cut, %0d spacings",
           STATS_QUIESCE_WIDTH, STATS_QUIESCE_HEIGHT, stats_enable, spacings);

  for (int spacing = 0; spacing < spacings; spacing++) begin
    msa_frame frames[$];
    stats_quiesce_result_t result;
    int bin;
    int unsigned finished;
    int unsigned done;
    bit quiet;
    bit accepted;
    int unsigned errors_before = errors;
    int unsigned checks_before = checks;
    string what = $sformatf("spacing %0d", spacing);
    frames.push_back(make_natural_frame($sformatf("stats%0d", spacing), stats_quiesce_cfg(1), draw));
    frames.push_back(make_natural_frame($sformatf("cut%0d", spacing), stats_quiesce_cfg(stats_enable), draw));
    frames.push_back(make_natural_frame($sformatf("next%0d", spacing), stats_quiesce_cfg(0), draw));
    foreach (frames[i]) frames[i].predict(FRONT);
    stats_quiesce_pick_bin(frames[0], bin, finished);
    result.spacing = spacing;
    clear_counters();
    clear_events();

    stats_quiesce_frame({what, ", statistics frame"}, frames[0], quiet, accepted);
    stats_quiesce_cut_frame({what, ", frame with reads"}, frames[1], spacing, MSA_REG_STATS_BASE + 13'(4 * bin),
                            finished, result);
    stats_quiesce_request({what, ", after the cut read"}, result.quiet_after, result.accepted_after);
    stats_quiesce_frame({what, ", next frame with STATS_EN 0"}, frames[2], result.quiet_next, result.accepted_next);

    // output and events of the three frames
    void'(check_output(frames, FRONT));
    expect_events(event_bit(MSA_EV_FRAME_START) | event_bit(MSA_EV_FRAME_DONE),
                  ERROR_EVENTS | event_bit(MSA_EV_FRAME_BAD) | event_bit(MSA_EV_Q_DENY) | event_bit(MSA_EV_LINEAR) |
                  event_bit(MSA_EV_DUAL) | event_bit(MSA_EV_REF_FMT));
    read_counter(MSA_CNT_FRAME, done);
    tb_check(done == 3, $sformatf("%s: counter 0 (frames done) reads %0d, expected 3", what, done));

    stats_quiesce_results.push_back(result);
    if (result.phase >= 0) phases[result.phase] = 1;
    if (result.period > period) period = result.period;
    $display("%s: QACTIVE low %0d and request accepted %0d after the cut read, %0d and %0d after the next frame, %0d of %0d checks failed",
             what, result.quiet_after, result.accepted_after, result.quiet_next, result.accepted_next,
             errors - errors_before, checks - checks_before);
  end

  // the sweep must meet the read at every clock of its access, setup included
  for (int phase = 0; phase < period; phase++)
    tb_check(phases.exists(phase), $sformatf("sweep: blanking never began %0d clocks after a read's setup clock (read period %0d)",
                                             phase, period));
  tb_check(period > 0, "sweep: no read answered before a frame end");
  tb_check(in_lost == 0, $sformatf("%0d input beats lost", in_lost));
endtask

function automatic bit is_stats_quiesce_test(string name);
  return name inside {"stats_quiesce_off", "stats_quiesce_on"};
endfunction

task automatic run_stats_quiesce_test(string name);
  case (name)
    "stats_quiesce_off": test_stats_quiesce(0);
    "stats_quiesce_on": test_stats_quiesce(1);
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
