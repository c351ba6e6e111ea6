// intake and stagger buffer together, as they sit in the core
module stagger_dut
  import msa_pkg::*;
#(
    parameter int unsigned CREDITS = 32
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  msa_cfg_t                             cfg_frame,
    input  msa_cfg_t                             cfg_pending,
    input  logic                                 stopped,
    input  logic             [MSA_IN_DATA_W-1:0] s_axis_tdata,
    input  logic             [ MSA_IN_USER_W-1:0] s_axis_tuser,
    input  logic                                 s_axis_tlast,
    input  logic                                 s_axis_tvalid,
    output logic                                 s_axis_tready,
    output logic                                 commit,
    output logic                                 issue_valid,
    output msa_issue_t                           issue,
    input  logic                                 credit_return,
    input  logic                                 frame_done,
    output logic                                 pipe_load,
    input  logic                                 back_filter,
    input  logic                                 back_ref_ready,
    input  logic                                 back_wr_ready,
    input  logic                                 back_drained,
    output logic                                 head_bad,
    output logic                                 head_take,
    output logic                                 head_take_filter,
    input  msa_inject_t                          inject,
    output logic                                 inject_ack_single,
    output logic                                 inject_ack_double,
    output msa_events_t                          events,
    output msa_core_status_t                     status,
    output logic                                 sleep,
    output logic                                 busy
);

  logic                                sof_pending;
  logic                                frame_start;
  logic                                frame_enable;
  logic                                frame_linear;
  logic                                frame_triple;
  logic                                frame_split;
  msa_col_idx_t                        frame_width;
  msa_row_idx_t                        frame_height;
  logic          [                5:0] frame_stagger;
  logic          [                3:0] frame_stagger_vs;
  logic          [               19:0] frame_gap_max;
  logic                                line_start;
  msa_exposure_e                       line_exposure;
  logic                                line_end;
  logic                                line_abort;
  logic                                line_fault;
  logic                                word_valid;
  logic          [MSA_WORD_DATA_W-1:0] word_data;
  logic                                stagger_wake;
  msa_events_t                         rx_events;
  msa_events_t                         stagger_events;
  logic                                rx_busy;
  logic                                stagger_busy;
  logic                                rx_en;
  logic                                stagger_en;
  logic                                rx_clk;
  logic                                stagger_clk;

  // clock gates with the enables of the core, the intake watching the stream while stopped
  assign rx_en      = s_axis_tvalid | rx_busy;
  assign stagger_en = ~stopped & (stagger_wake | stagger_busy | credit_return | frame_done);

  msa_clk_gate u_rx_gate (
      .clk    (clk),
      .en     (rx_en),
      .test_en(1'b0),
      .gclk   (rx_clk)
  );

  msa_clk_gate u_stagger_gate (
      .clk    (clk),
      .en     (stagger_en),
      .test_en(1'b0),
      .gclk   (stagger_clk)
  );

  msa_rx u_rx (
      .clk          (rx_clk),
      .rst_n        (rst_n),
      .cfg_frame    (cfg_frame),
      .cfg_pending  (cfg_pending),
      .stopped      (stopped),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .commit       (commit),
      .sof_pending  (sof_pending),
      .frame_start  (frame_start),
      .frame_enable (frame_enable),
      .frame_linear (frame_linear),
      .frame_triple (frame_triple),
      .frame_split  (frame_split),
      .frame_stagger_vs(frame_stagger_vs),
      .frame_width  (frame_width),
      .frame_height (frame_height),
      .frame_stagger(frame_stagger),
      .frame_gap_max(frame_gap_max),
      .line_start   (line_start),
      .line_exposure(line_exposure),
      .line_end     (line_end),
      .line_abort   (line_abort),
      .line_fault   (line_fault),
      .word_valid   (word_valid),
      .word_data    (word_data),
      .stagger_wake (stagger_wake),
      .events       (rx_events),
      .busy         (rx_busy)
  );

  msa_stagger #(
      .CREDITS(CREDITS)
  ) u_stagger (
      .clk              (stagger_clk),
      .rst_n            (rst_n),
      .cfg_frame        (cfg_frame),
      .sof_pending      (sof_pending),
      .frame_start      (frame_start),
      .frame_enable     (frame_enable),
      .frame_linear     (frame_linear),
      .frame_triple     (frame_triple),
      .frame_split      (frame_split),
      .frame_width      (frame_width),
      .frame_height     (frame_height),
      .frame_stagger    (frame_stagger),
      .frame_stagger_vs (frame_stagger_vs),
      .frame_gap_max    (frame_gap_max),
      .line_start       (line_start),
      .line_exposure    (line_exposure),
      .line_end         (line_end),
      .line_abort       (line_abort),
      .line_fault       (line_fault),
      .word_valid       (word_valid),
      .word_data        (word_data),
      .issue_valid      (issue_valid),
      .issue            (issue),
      .credit_return    (credit_return),
      .frame_done       (frame_done),
      .pipe_load        (pipe_load),
      .back_filter      (back_filter),
      .back_ref_ready   (back_ref_ready),
      .back_wr_ready    (back_wr_ready),
      .back_drained     (back_drained),
      .head_bad         (head_bad),
      .head_take        (head_take),
      .head_take_filter (head_take_filter),
      .inject           (inject),
      .inject_ack_single(inject_ack_single),
      .inject_ack_double(inject_ack_double),
      .events           (stagger_events),
      .status           (status),
      .sleep            (sleep),
      .busy             (stagger_busy)
  );

  assign events = rx_events | stagger_events;
  assign busy   = rx_busy | stagger_busy;

  a_events_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (rx_events & stagger_events) == '0);

endmodule

module tb;
  import msa_pkg::*;

  localparam int unsigned CREDITS = 32;
  localparam int unsigned OUT_LATENCY = 12;
  localparam int unsigned DONE_DELAY = 3;
  localparam int unsigned EXP_LONG = 0;
  localparam int unsigned EXP_SHORT = 1;
  localparam int unsigned EXP_VSHORT = 2;
  localparam int unsigned EXP_ILLEGAL = 3;

  typedef enum int {
    FAULT_NONE,
    FAULT_TRUNC,
    FAULT_LONG,
    FAULT_NOLAST,
    FAULT_CUT
  } fault_e;

  typedef enum int {
    EV_TRUNC,
    EV_LONG,
    EV_SOF,
    EV_ORDER,
    EV_GAP,
    EV_OVERFLOW,
    EV_LINEAR,
    EV_DUAL,
    EV_BAD,
    EV_SEC,
    EV_DED,
    EV_START,
    EV_COUNT
  } event_e;

  // slot is the line time of the line, half puts it in the second half of that line time
  typedef struct {
    int     row;
    int     exposure;
    fault_e fault;
    int     beats;
    int     slot;
    int     half;
  } line_t;

  class frame_c;
    int    id;
    bit    enable;
    int    width;
    int    height;
    int    stagger;
    int    gap_max;
    bit    linear_force;
    bit    triple;
    bit    split;
    int    stagger_vs;
    int    parts;
    int    period;
    int    pause_after;
    int    pause;
    line_t lines[$];
    longint start_times[$];
    // specification model
    bit    exp_linear;
    bit    exp_triple;
    bit    exp_split;
    int    exp_bad;
    // head side
    bit    seen_at_head;
    bit    head_good;
  endclass

  logic                                 clk;
  logic                                 rst_n;
  msa_cfg_t                             cfg_pending;
  msa_cfg_t                             cfg_frame;
  logic                                 stopped;
  logic             [MSA_IN_DATA_W-1:0] s_axis_tdata;
  logic             [ MSA_IN_USER_W-1:0] s_axis_tuser;
  logic                                 s_axis_tlast;
  logic                                 s_axis_tvalid;
  logic                                 s_axis_tready;
  logic                                 commit;
  logic                                 issue_valid;
  msa_issue_t                           issue;
  logic                                 credit_return;
  logic                                 back_filter;
  logic                                 back_ref_ready;
  logic                                 back_wr_ready;
  logic                                 back_drained;
  logic                                 head_bad;
  logic                                 head_take;
  logic                                 head_take_filter;
  logic                                 frame_done;
  logic                                 pipe_load;
  msa_inject_t                          inject;
  logic                                 inject_ack_single;
  logic                                 inject_ack_double;
  msa_events_t                          events;
  msa_core_status_t                     status;
  logic                                 sleep;
  logic                                 busy;

  stagger_dut #(
      .CREDITS(CREDITS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_frame        (cfg_frame),
      .cfg_pending      (cfg_pending),
      .stopped          (stopped),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tuser     (s_axis_tuser),
      .s_axis_tlast     (s_axis_tlast),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .commit           (commit),
      .issue_valid      (issue_valid),
      .issue            (issue),
      .credit_return    (credit_return),
      .frame_done       (frame_done),
      .pipe_load        (pipe_load),
      .back_filter      (back_filter),
      .back_ref_ready   (back_ref_ready),
      .back_wr_ready    (back_wr_ready),
      .back_drained     (back_drained),
      .head_bad         (head_bad),
      .head_take        (head_take),
      .head_take_filter (head_take_filter),
      .inject           (inject),
      .inject_ack_single(inject_ack_single),
      .inject_ack_double(inject_ack_double),
      .events           (events),
      .status           (status),
      .sleep            (sleep),
      .busy             (busy)
  );

  frame_c frames             [       $];
  frame_c pending_frame;
  int     pending_late_extra;
  int     errors;
  longint cycle;
  longint max_cycles;
  string  test_name;
  int     got_events         [EV_COUNT];
  int     exp_min            [EV_COUNT];
  int     exp_max            [EV_COUNT];

  // knobs
  int     beat_gap_pct;
  int     sink_ready_pct;
  int     back_ready_pct;
  bit     back_filter_on;
  bit     sink_pause;

  // the reset is asserted before the first clock edge, so a random start state never reaches
  // a sampled assertion
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $error("watchdog: %0d cycles without finishing test %s", cycle, test_name);
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  // pixel codes carry frame, sensor row, exposure and column, so any mispairing shows
  function automatic logic [MSA_CODE_W-1:0] code_of(int fid, int row, int exposure, int col);
    int unsigned mix;
    mix = 32'(fid) * 32'd40503 ^ 32'(row) * 32'd2654435761 ^ 32'(exposure) * 32'd97531 ^
        32'(col) * 32'd69069;
    mix = mix ^ (mix >> 15);
    mix = mix * 32'd2246822519;
    mix = mix ^ (mix >> 13);
    return mix[MSA_CODE_W-1:0];
  endfunction

  // control model: commit at start of frame, pipeline load at the head
  int frame_set_id;
  int bus_frame_id;
  int head_id;

  always @(posedge clk) begin
    if (pipe_load) begin
      head_start(frame_set_id);
    end
    if (commit) begin
      cfg_frame    <= cfg_pending;
      frame_set_id <= bus_frame_id;
    end
  end

  // ecc injection held until acknowledged
  always @(posedge clk) begin
    if (inject_ack_single) inject.stg_single <= 1'b0;
    if (inject_ack_double) inject.stg_double <= 1'b0;
  end

  // event counts
  always @(posedge clk) begin
    if (rst_n) begin
      got_events[EV_TRUNC] += int'(events.trunc_line);
      got_events[EV_LONG] += int'(events.long_line);
      got_events[EV_SOF] += int'(events.sof_err);
      got_events[EV_ORDER] += int'(events.order_err);
      got_events[EV_GAP] += int'(events.gap_err);
      got_events[EV_OVERFLOW] += int'(events.overflow);
      got_events[EV_LINEAR] += int'(events.linear_auto);
      got_events[EV_DUAL] += int'(events.dual_auto);
      got_events[EV_BAD] += int'(events.frame_bad);
      got_events[EV_SEC] += int'(events.stg_sec[0]) + int'(events.stg_sec[1]);
      got_events[EV_DED] += int'(events.stg_ded[0]) + int'(events.stg_ded[1]);
      // msa_ctrl raises FRAME_START from the commit pulse
      got_events[EV_START] += int'(commit);
      if (events.frame_start) fail("the intake raised FRAME_START, which belongs to the commit");
    end
  end

  bit trace;

  always @(posedge clk) begin
    if (trace && rst_n && (events & ~msa_events_t'(0)) != '0)
      $display("[%0d] events %b head frame %0d", cycle, events, head_id);
    if (trace && pipe_load) $display("[%0d] pipeline load of frame %0d", cycle, frame_set_id);
    if (trace && commit) $display("[%0d] commit of frame %0d", cycle, bus_frame_id);
    if (trace && issue_valid && (issue.fill || issue.frame_end || issue.frame_start))
      $display(
          "[%0d] issue row %0d col %0d fill %0d end %0d start %0d",
          cycle,
          issue.row,
          issue.col,
          issue.fill,
          issue.frame_end,
          issue.frame_start
      );
  end

  // status
  always @(posedge clk) begin
    if (rst_n && status.blanking != sleep) fail("status blanking differs from sleep");
    if (rst_n && sleep && (issue_valid || status.head_active)) fail("head active while asleep");
  end

  // input status
  // INPUT_ACTIVE rises only in the third clock after the start-of-frame beat of an enabled
  // frame. A FRAME_BAD event in any other clock ends it until that clock of the next frame. In
  // that clock the event can belong to the frame that the start of frame cut, and then the bit
  // stays set for the new frame.
  logic   [2:0] sof_enabled_q;
  logic         input_active_q;
  bit           input_bad_q;
  longint       bad_event_cycle;
  bit           bad_active_before;
  bit           bad_active_at;

  always @(posedge clk) begin
    if (!rst_n) begin
      sof_enabled_q  <= '0;
      input_active_q <= 1'b0;
      input_bad_q    <= 1'b0;
    end else begin
      bit at_start;
      at_start = sof_enabled_q[2];
      if (status.input_active && !input_active_q && !at_start)
        fail("INPUT_ACTIVE set outside the third clock after a start of frame");
      if (status.input_active && (input_bad_q || events.frame_bad) && !at_start)
        fail("INPUT_ACTIVE set after FRAME_BAD");
      if (events.frame_bad) begin
        bad_event_cycle   = cycle;
        bad_active_before = input_active_q;
        bad_active_at     = status.input_active;
      end
      sof_enabled_q <= {sof_enabled_q[1:0], commit & cfg_pending.enable};
      input_active_q <= status.input_active;
      input_bad_q    <= at_start ? events.frame_bad & ~status.input_active :
          input_bad_q | events.frame_bad;
    end
  end

  // intake occupancy
  // A taken beat keeps the unit busy in the next two clocks, so that a quiescence request sees
  // it, and a beat of a disabled frame without start of frame in the next clock only.
  bit   frame_enabled_q;
  logic beat_q;
  logic held_q;
  logic held_again_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_q       <= 1'b0;
      held_q       <= 1'b0;
      held_again_q <= 1'b0;
    end else begin
      if ((beat_q || held_again_q) && !busy)
        fail($sformatf("unit idle %0d clocks after a beat", held_again_q ? 2 : 1));
      beat_q       <= s_axis_tvalid & s_axis_tready;
      held_q       <= s_axis_tvalid & s_axis_tready & (s_axis_tuser[0] | frame_enabled_q);
      held_again_q <= held_q;
      if (s_axis_tvalid && s_axis_tready && s_axis_tuser[0]) frame_enabled_q <= cfg_pending.enable;
    end
  end

  // idle clocks while a watched frame still sends lines
  bit watch_remainder;
  int remainder_quiet;

  always @(posedge clk) begin
    if (rst_n && watch_remainder && sleep && !busy && !status.input_active && !s_axis_tvalid)
      remainder_quiet++;
  end

  // the sensor is never stalled, and only the tests of lost beats offer one while TREADY is low
  bit allow_lost;
  int lost_beats;

  always @(posedge clk) begin
    if (rst_n && s_axis_tvalid && !s_axis_tready) begin
      if (allow_lost) lost_beats++;
      else fail("beat offered while TREADY is low");
    end
  end

  // beats outside a frame never reach the stagger buffer as lines
  bit no_lines;
  int stray_lines;

  always @(posedge clk) begin
    if (rst_n && no_lines && (dut.line_start || dut.frame_start)) stray_lines++;
  end

  // Blanking runs from the frame_done clock to the accepted start of frame. The enable read at
  // an edge is the one that decides whether the stagger buffer is clocked there.
  bit power_watch;
  bit blank_q;
  int blank_clocks;
  int blank_enables;

  always @(posedge clk) begin
    if (!rst_n || !power_watch) begin
      blank_q <= 1'b0;
    end else begin
      if (blank_q) begin
        blank_clocks++;
        if (dut.stagger_en) blank_enables++;
      end
      if (frame_done) blank_q <= 1'b1;
      if (commit) blank_q <= 1'b0;
    end
  end

  // back end: fixed latency, output fifo of CREDITS entries, sink with backpressure
  typedef struct {
    int     fid;
    bit     frame_end;
    longint due;
  } out_pixel_t;

  out_pixel_t pipe_q  [$];
  out_pixel_t fifo_q  [$];
  longint     done_due[$];
  longint     popped;

  always @(posedge clk) begin
    credit_return <= 1'b0;
    frame_done    <= 1'b0;
    back_wr_ready  <= ($urandom % 100) < back_ready_pct;
    back_ref_ready <= ($urandom % 100) < back_ready_pct;
    back_filter    <= back_filter_on;
    back_drained   <= ($urandom % 100) < back_ready_pct;
    if (!rst_n) begin
      pipe_q.delete();
      fifo_q.delete();
      done_due.delete();
    end else begin
      if (issue_valid && issue.row >= 2 && issue.col >= 2) begin
        pipe_q.push_back('{fid: head_id, frame_end: issue.frame_end, due: cycle + OUT_LATENCY});
      end
      while (pipe_q.size() > 0 && pipe_q[0].due <= cycle) fifo_q.push_back(pipe_q.pop_front());
      if (fifo_q.size() > CREDITS) fail($sformatf("output fifo holds %0d", fifo_q.size()));
      if (fifo_q.size() > 0 && !sink_pause && ($urandom % 100) < sink_ready_pct) begin
        out_pixel_t pixel;
        pixel = fifo_q.pop_front();
        credit_return <= 1'b1;
        popped++;
        if (pixel.frame_end) done_due.push_back(cycle + DONE_DELAY);
      end
      if (done_due.size() > 0 && done_due[0] <= cycle) begin
        void'(done_due.pop_front());
        frame_done <= 1'b1;
      end
    end
  end

  // issue scoreboard
  frame_c head_frame;
  int     exp_row;
  int     exp_col;
  bit     filling;
  bit     ended;
  int     err_words;
  int     err_issues;
  int     err_vshort_issues;
  longint issue_count;
  longint last_issue_cycle;

  function automatic void head_finish();
    if (head_frame == null) return;
    head_frame.head_good = ended && !filling && exp_row == head_frame.height + 2;
    if (filling && head_frame.exp_bad == 0)
      fail($sformatf("frame %0d expected good but was filled", head_frame.id));
    if (head_frame.exp_bad == 0 && !head_frame.head_good)
      fail($sformatf(
           "frame %0d expected good but stopped at head row %0d col %0d fill %0d",
           head_frame.id,
           exp_row,
           exp_col,
           filling
           ));
    if (head_frame.exp_bad == 1 && head_frame.head_good)
      fail($sformatf("frame %0d expected bad but was issued complete", head_frame.id));
    if (filling && !ended) fail($sformatf("frame %0d fill did not end", head_frame.id));
    head_frame = null;
  endfunction

  function automatic void head_start(int fid);
    head_finish();
    if (fid < 0 || fid >= frames.size()) begin
      fail($sformatf("pipeline load for unknown frame %0d", fid));
      return;
    end
    if (fid <= head_id) fail($sformatf("frame %0d loaded after frame %0d", fid, head_id));
    head_id    = fid;
    head_frame = frames[fid];
    if (!head_frame.enable) fail($sformatf("disabled frame %0d reached the head", fid));
    head_frame.seen_at_head = 1'b1;
    exp_row = 0;
    exp_col = 0;
    filling = 1'b0;
    ended = 1'b0;
  endfunction

  function automatic void check_issue(msa_issue_t item);
    int          width;
    int          height;
    bit          data_cell;
    logic [11:0] want_long;
    logic [11:0] want_short;
    logic [11:0] want_vshort;
    if (head_frame == null) begin
      fail("issue with no frame at the head");
      return;
    end
    width  = head_frame.width;
    height = head_frame.height;
    if (ended) fail($sformatf("frame %0d issue after frame end", head_frame.id));
    if (int'(item.row) != (exp_row & 12'hFFF) || int'(item.col) != exp_col)
      fail($sformatf(
           "frame %0d issue at row %0d col %0d, expected row %0d col %0d",
           head_frame.id,
           item.row,
           item.col,
           exp_row,
           exp_col
           ));
    if (item.frame_start != (exp_row == 0 && exp_col == 0))
      fail($sformatf(
           "frame %0d frame_start %0d at row %0d col %0d",
           head_frame.id,
           item.frame_start,
           exp_row,
           exp_col
           ));
    if (item.row_end != (exp_col == width + 1))
      fail($sformatf("frame %0d row_end %0d at col %0d", head_frame.id, item.row_end, exp_col));
    if (item.linear != head_frame.exp_linear)
      fail($sformatf("frame %0d linear flag %0d", head_frame.id, item.linear));
    if (item.triple != head_frame.exp_triple)
      fail($sformatf("frame %0d triple flag %0d", head_frame.id, item.triple));
    if (status.triple != head_frame.exp_triple || status.linear != head_frame.exp_linear ||
        status.split != head_frame.exp_split)
      fail($sformatf("frame %0d status triple %0d linear %0d split %0d", head_frame.id,
                     status.triple, status.linear, status.split));
    if (item.fill) begin
      if (exp_row < 2) fail($sformatf("frame %0d fill in head row %0d", head_frame.id, exp_row));
      if (!filling && exp_col == 0) fail($sformatf("frame %0d fill starts a row", head_frame.id));
      filling = 1'b1;
      if (item.code_long != '0 || item.code_short != '0 || item.err_long || item.err_short ||
          (item.triple && (item.code_vshort != '0 || item.err_vshort)))
        fail($sformatf("frame %0d fill issue carries data", head_frame.id));
      if (item.frame_end != (exp_col == width + 1))
        fail($sformatf("frame %0d fill frame_end at col %0d", head_frame.id, exp_col));
    end else begin
      if (filling) fail($sformatf("frame %0d data issue after fill", head_frame.id));
      if (item.frame_end != (exp_row == height + 1 && exp_col == width + 1))
        fail($sformatf("frame %0d frame_end at row %0d col %0d", head_frame.id, exp_row, exp_col));
      data_cell = exp_row < height && exp_col < width;
      want_long = data_cell ? code_of(head_frame.id, exp_row, EXP_LONG, exp_col) : '0;
      want_short = (data_cell && !head_frame.exp_linear) ?
          code_of(head_frame.id, exp_row, EXP_SHORT, exp_col) : '0;
      want_vshort = (data_cell && head_frame.exp_triple) ?
          code_of(head_frame.id, exp_row, EXP_VSHORT, exp_col) : '0;
      if (item.err_long || item.err_short || item.err_vshort) begin
        // an uncorrectable word reaches the head raw, with data bits 0 and 1 inverted
        err_issues++;
        if (item.err_vshort) err_vshort_issues++;
        if (exp_col % 8 == 0) begin
          err_words++;
          if (item.err_long) want_long ^= 12'h003;
          if (item.err_short) want_short ^= 12'h003;
          if (item.err_vshort) want_vshort ^= 12'h003;
        end
        if (!data_cell) fail("error flag on a mirror issue");
      end
      if (item.code_long != want_long)
        fail($sformatf(
             "frame %0d row %0d col %0d long code %03h, expected %03h",
             head_frame.id,
             exp_row,
             exp_col,
             item.code_long,
             want_long
             ));
      if (!head_frame.exp_linear && item.code_short != want_short)
        fail($sformatf(
             "frame %0d row %0d col %0d short code %03h, expected %03h",
             head_frame.id,
             exp_row,
             exp_col,
             item.code_short,
             want_short
             ));
      if (head_frame.exp_triple && item.code_vshort != want_vshort)
        fail($sformatf(
             "frame %0d row %0d col %0d very-short code %03h, expected %03h",
             head_frame.id,
             exp_row,
             exp_col,
             item.code_vshort,
             want_vshort
             ));
    end
    if (item.frame_end) ended = 1'b1;
    if (exp_col == width + 1) begin
      exp_col = 0;
      exp_row++;
    end else begin
      exp_col++;
    end
  endfunction

  // throughput probes
  localparam int unsigned USE_WINDOW = 960;
  int     credits_model;
  int     window_accesses;
  int     window_cycles;
  real    worst_port_use;
  longint port_accesses;
  longint port_cycles;
  bit     measure;
  longint row_first_cycle;
  longint row_issues;
  longint stall_run;
  longint longest_stall;
  longint data_stalls;
  real    worst_row_rate;
  longint rows_measured;

  always @(posedge clk) begin
    if (!rst_n) begin
      credits_model = CREDITS;
    end else begin
      if (issue_valid) begin
        check_issue(issue);
        issue_count++;
        last_issue_cycle = cycle;
      end
      // a stall inside a row with a credit free and the back end ready is a data stall
      if (measure && head_frame != null && exp_col != 0 && !ended && !filling) begin
        if (dut.u_stagger.u_head.go) stall_run = 0;
        else begin
          stall_run++;
          if (stall_run > longest_stall) longest_stall = stall_run;
          if (credits_model > 0 && back_wr_ready && (!back_filter || back_ref_ready))
            data_stalls++;
        end
      end
      if (measure && issue_valid && issue.col == 0) row_first_cycle = cycle;
      if (measure && issue_valid && issue.row_end && !issue.fill && issue.row >= 2) begin
        real rate;
        rate = real'(head_frame.width + 2) / real'(cycle - row_first_cycle + 1);
        if (rows_measured == 0 || rate < worst_row_rate) worst_row_rate = rate;
        rows_measured++;
      end
      // sram port use, over windows of one 3840-wide line at full input rate
      if (measure && !sleep) begin
        window_cycles++;
        port_cycles++;
        if (dut.u_stagger.u_port.ram_ce_q) begin
          window_accesses++;
          port_accesses++;
        end
        if (window_cycles == USE_WINDOW) begin
          if (real'(window_accesses) / USE_WINDOW > worst_port_use)
            worst_port_use = real'(window_accesses) / USE_WINDOW;
          window_cycles   = 0;
          window_accesses = 0;
        end
      end
      if (dut.u_stagger.u_head.go && dut.u_stagger.u_head.out_pixel) credits_model--;
      if (credit_return) credits_model++;
    end
  end

  // back-end handshake: an issue shows the head's decision of the clock before
  logic past_filter;
  logic past_ref_ready;
  logic past_wr_ready;
  logic past_take;
  logic past_take_filter;

  always @(posedge clk) begin
    if (rst_n && issue_valid) begin
      bit out_pixel;
      bit want_filter;
      out_pixel   = issue.row >= 2 && issue.col >= 2;
      want_filter = out_pixel && !issue.fill && past_filter;
      if (issue.filter !== want_filter)
        fail($sformatf("issue row %0d col %0d fill %0d: filter %0d, expected %0d", issue.row,
                       issue.col, issue.fill, issue.filter, want_filter));
      if (past_take !== out_pixel)
        fail($sformatf("issue row %0d col %0d: take %0d", issue.row, issue.col, past_take));
      if (past_take_filter !== want_filter)
        fail($sformatf("issue row %0d col %0d: take_filter %0d", issue.row, issue.col,
                       past_take_filter));
      if (out_pixel && !past_wr_ready)
        fail($sformatf("output pixel row %0d col %0d issued without write room", issue.row,
                       issue.col));
      if (want_filter && !past_ref_ready)
        fail($sformatf("filtered pixel row %0d col %0d issued without its reference", issue.row,
                       issue.col));
    end else if (rst_n && (past_take || past_take_filter)) begin
      fail("take without an issue");
    end
    past_filter      <= back_filter;
    past_ref_ready   <= back_ref_ready;
    past_wr_ready    <= back_wr_ready;
    past_take        <= head_take;
    past_take_filter <= head_take_filter;
  end

  // sensor
  function automatic longint now();
    return cycle;
  endfunction

  // The stream is driven with blocking assignments at the falling edge, so that a beat that
  // follows an idle clock never races its own deassertion.
  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      s_axis_tvalid = 1'b0;
      @(posedge clk);
    end
  endtask

  bit wait_for_head;
  int last_period;

  // a frame that has not reached the head when the next one starts is dropped whole, which
  // only the overflow test wants
  task automatic wait_head_started(frame_c frame);
    longint start;
    start = cycle;
    while (frame != null && frame.enable && !frame.seen_at_head && cycle - start < 400000)
      @(posedge clk);
  endtask

  task automatic beat(logic [MSA_IN_DATA_W-1:0] data, bit sof, int exposure, bit last);
    if (beat_gap_pct > 0 && ($urandom % 100) < beat_gap_pct) idle(1 + $urandom % 3);
    @(negedge clk);
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = data;
    s_axis_tuser  = {exposure[1:0], sof};
    s_axis_tlast  = last;
    @(posedge clk);
  endtask

  task automatic send_line(frame_c frame, line_t line, bit first);
    int beats;
    int total;
    bit last;
    logic [MSA_IN_DATA_W-1:0] data;
    beats = frame.width / 4;
    unique case (line.fault)
      FAULT_TRUNC: total = line.beats;
      FAULT_LONG, FAULT_NOLAST: total = beats + line.beats;
      FAULT_CUT: total = line.beats;
      default: total = beats;
    endcase
    for (int index = 0; index < total; index++) begin
      for (int pixel = 0; pixel < 4; pixel++) begin
        data[pixel*MSA_CODE_W+:MSA_CODE_W] =
            code_of(frame.id, line.row, line.exposure, index * 4 + pixel);
      end
      unique case (line.fault)
        FAULT_NOLAST, FAULT_CUT: last = 1'b0;
        default: last = index == total - 1;
      endcase
      if (first && index == 0) bus_frame_id = frame.id;
      beat(data, first && index == 0, line.exposure, last);
      if (index == 0) frame.start_times.push_back(now());
      if (first && index == 0 && pending_frame != null && pending_frame != frame)
        close_pending(1'b1, now());
    end
  endtask

  // The line time is kept at or above one output row at the sink and back-end rates, as a
  // sensor's is, so that the head keeps up and only the tests that mean to overflow do.
  function automatic int pace(int width);
    int back_pct;
    back_pct = back_filter_on ? back_ready_pct * back_ready_pct / 100 : back_ready_pct;
    return (width + 2) * 10000 / (sink_ready_pct * back_pct) + 16;
  endfunction

  task automatic send_lines(frame_c frame, int jitter);
    longint origin;
    longint target;
    int     period;
    // a sensor keeps the previous line time while it changes mode, so the drain of the
    // previous frame is never outrun
    period = frame.period;
    if (period == 0) period = (pace(frame.width) > last_period) ? pace(frame.width) : last_period;
    if (period < frame.parts * frame.width / 4 + 8) period = frame.parts * frame.width / 4 + 8;
    last_period = period;
    origin = cycle + 1;
    foreach (frame.lines[index]) begin
      line_t line;
      line   = frame.lines[index];
      target = origin + longint'(line.slot) * period + line.half * (period / frame.parts);
      if (frame.pause_after >= 0 && index > frame.pause_after) target += frame.pause;
      if (jitter > 0) target += $urandom % (jitter + 1);
      while (cycle + 1 < target) idle(1);
      send_line(frame, line, index == 0);
    end
    idle(1);
  endtask

  // frames
  function automatic frame_c new_frame(int width, int height, int stagger, bit two_exposures = 1,
                                       bit linear_force = 0, bit enable = 1, int gap_max = 0);
    frame_c frame;
    frame              = new();
    frame.id           = frames.size();
    frame.width        = width;
    frame.height       = height;
    frame.stagger      = stagger;
    frame.linear_force = linear_force;
    frame.enable       = enable;
    frame.gap_max      = gap_max;
    frames.push_back(frame);
    frame.pause_after = -1;
    frame.parts       = 2;
    if (!two_exposures) begin
      for (int row = 0; row < height; row++)
      frame.lines.push_back('{row, EXP_LONG, FAULT_NONE, 0, row, 0});
    end else begin
      for (int row = 0; row < stagger; row++)
      frame.lines.push_back('{row, EXP_LONG, FAULT_NONE, 0, row, 0});
      for (int row = 0; row < height - stagger; row++) begin
        frame.lines.push_back('{row, EXP_SHORT, FAULT_NONE, 0, row + stagger, 0});
        frame.lines.push_back('{row + stagger, EXP_LONG, FAULT_NONE, 0, row + stagger, 1});
      end
      for (int row = height - stagger; row < height; row++)
      frame.lines.push_back('{row, EXP_SHORT, FAULT_NONE, 0, row + stagger, 0});
    end
    return frame;
  endfunction

  function automatic int find_line(frame_c frame, int row, int exposure);
    foreach (frame.lines[index]) begin
      if (frame.lines[index].row == row && frame.lines[index].exposure == exposure) return index;
    end
    $fatal(1, "line %0d/%0d not in frame %0d", row, exposure, frame.id);
    return 0;
  endfunction

  function automatic void drop_line(frame_c frame, int row, int exposure);
    frame.lines.delete(find_line(frame, row, exposure));
  endfunction

  function automatic void fault_line(frame_c frame, int row, int exposure, fault_e fault,
                                     int beats);
    int index;
    index = find_line(frame, row, exposure);
    frame.lines[index].fault = fault;
    frame.lines[index].beats = beats;
  endfunction

  function automatic void configure(frame_c frame);
    cfg_pending.enable       = frame.enable;
    cfg_pending.linear_force = frame.linear_force;
    cfg_pending.width        = msa_col_idx_t'(frame.width);
    cfg_pending.height       = msa_row_idx_t'(frame.height);
    cfg_pending.stagger      = 6'(frame.stagger);
    cfg_pending.line_gap_max = 20'(frame.gap_max);
    cfg_pending.triple       = frame.triple;
    cfg_pending.stagger_vs   = 4'(frame.stagger_vs);
    cfg_pending.split        = frame.split;
  endfunction

  // Line order model, written as a walk along the one legal sequence of the frame. Counts by
  // exposure decide completion, the first departure from the sequence is the order error.
  function automatic void model_frame(frame_c frame, bit followed, longint next_sof, int extra_late,
                                      bit dry = 0);
    int     want        [EV_COUNT];
    int     legal       [       $];
    int     dual_legal  [       $];
    int     long_count;
    int     short_count;
    int     vshort_count;
    int     position;
    int     delay;
    bit     bad;
    bit     maybe;
    bit     linear;
    bit     triple;
    bit     forced;
    bit     split;
    int     fallback_at;
    bit     departed;
    bit     reached;
    bit     open_line;
    longint next_start;
    foreach (want[kind]) want[kind] = 0;
    forced = frame.linear_force;
    linear = forced;
    triple = frame.triple && !forced;
    if (!frame.enable) begin
      frame.exp_bad = 0;
      return;
    end
    // a split frame sends row by row and takes no stagger, so its fallbacks come at long row 1
    split = frame.split && !forced;
    fallback_at = split ? 1 : frame.stagger;
    if (split) begin
      for (int row = 0; row < frame.height; row++) begin
        dual_legal.push_back(EXP_LONG);
        dual_legal.push_back(EXP_SHORT);
        legal.push_back(EXP_LONG);
        legal.push_back(EXP_SHORT);
        if (triple) legal.push_back(EXP_VSHORT);
      end
    end else begin
      for (int row = 0; row < frame.stagger; row++) dual_legal.push_back(EXP_LONG);
      for (int row = 0; row < frame.height - frame.stagger; row++) begin
        dual_legal.push_back(EXP_SHORT);
        dual_legal.push_back(EXP_LONG);
      end
      for (int row = 0; row < frame.stagger; row++) dual_legal.push_back(EXP_SHORT);
    end
    delay = frame.stagger + frame.stagger_vs;
    if (!split && triple) begin
      for (int time_slot = 0; time_slot < frame.height + delay; time_slot++) begin
        if (time_slot >= delay && time_slot - delay < frame.height) legal.push_back(EXP_VSHORT);
        if (time_slot >= frame.stagger && time_slot - frame.stagger < frame.height)
          legal.push_back(EXP_SHORT);
        if (time_slot < frame.height) legal.push_back(EXP_LONG);
      end
    end else if (!split) begin
      legal = dual_legal;
    end
    long_count   = 0;
    short_count  = 0;
    vshort_count = 0;
    position     = 0;
    bad          = 1'b0;
    maybe        = 1'b0;
    departed     = 1'b0;
    open_line    = 1'b0;
    foreach (frame.lines[index]) begin
      line_t line;
      int    exposure;
      bit    kept;
      line      = frame.lines[index];
      exposure  = (index == 0) ? EXP_LONG : line.exposure;
      kept      = kept_line(frame, exposure);
      reached   = long_count >= frame.height && (linear || short_count >= frame.height) &&
          (!triple || vshort_count >= frame.height);
      open_line = 1'b0;
      if (!kept) begin
        // discarded without error
      end else if (exposure == EXP_ILLEGAL) begin
        if (!departed && !bad) want[EV_ORDER]++;
        departed = 1'b1;
        bad      = 1'b1;
      end else if (reached) begin
        want[EV_SOF]++;
        // extra_late: 0 the frame is still in the pipeline, 1 unknown, 2 it has left
        if (!bad && extra_late == 0) bad = 1'b1;
        if (!bad && extra_late == 1) maybe = 1'b1;
      end else begin
        if (!departed) begin
          if (linear) begin
            if (exposure != EXP_LONG) departed = 1'b1;
          end else if (exposure == EXP_LONG && legal[position] == EXP_SHORT &&
                       position == fallback_at && short_count == 0) begin
            linear = 1'b1;
            triple = 1'b0;
            want[EV_LINEAR]++;
          end else if (split && triple && exposure == EXP_LONG && legal[position] == EXP_VSHORT &&
                       vshort_count == 0 && long_count == 1) begin
            triple = 1'b0;
            legal  = dual_legal;
            want[EV_DUAL]++;
          end else if (!split && triple && exposure == EXP_SHORT &&
                       legal[position] == EXP_VSHORT && vshort_count == 0 &&
                       short_count == frame.stagger_vs) begin
            triple = 1'b0;
            legal  = dual_legal;
            want[EV_DUAL]++;
          end else if (exposure != legal[position]) begin
            departed = 1'b1;
          end
          if (departed && !bad) begin
            want[EV_ORDER]++;
          end
          if (departed) bad = 1'b1;
        end else if (!linear && exposure == EXP_LONG && long_count == fallback_at &&
                     short_count == 0) begin
          // the rule of the linear fallback names no order, so a frame already bad takes it too
          linear = 1'b1;
          triple = 1'b0;
          want[EV_LINEAR]++;
        end
        position++;
        if (exposure == EXP_LONG) long_count++;
        else if (exposure == EXP_SHORT) short_count++;
        else vshort_count++;
        open_line = line.fault == FAULT_CUT;
      end
      if (line.fault == FAULT_TRUNC) begin
        want[EV_TRUNC]++;
        bad = 1'b1;
      end
      if (line.fault == FAULT_LONG || line.fault == FAULT_NOLAST) begin
        want[EV_LONG]++;
        bad = 1'b1;
      end
      // line-gap watchdog over the time from this kept line to the next, which discarded lines
      // do not restart
      reached = long_count >= frame.height && (linear || short_count >= frame.height) &&
          (!triple || vshort_count >= frame.height);
      if (frame.gap_max != 0 && !bad && !reached && (index == 0 || kept)) begin
        int next_index;
        next_index = index + 1;
        while (next_index < frame.lines.size() && !kept_line(frame, frame.lines[next_index].exposure))
          next_index++;
        if (next_index < frame.lines.size()) next_start = frame.start_times[next_index];
        else next_start = followed ? next_sof : 64'h7FFF_FFFF_FFFF_FFFF;
        // the error comes when the count reaches LINE_GAP_MAX + 1 with no line starting
        if (next_start - frame.start_times[index] > frame.gap_max + 1) begin
          want[EV_GAP]++;
          bad = 1'b1;
        end
      end
    end
    reached = long_count >= frame.height && (linear || short_count >= frame.height) &&
        (!triple || vshort_count >= frame.height);
    if (followed && !(reached && !open_line)) begin
      want[EV_SOF]++;
      bad = 1'b1;
    end
    frame.exp_linear = linear;
    frame.exp_triple = triple;
    frame.exp_split  = split && !linear;
    frame.exp_bad    = bad ? 1 : (maybe ? 2 : 0);
    if (dry) return;
    foreach (want[kind]) begin
      exp_min[kind] += want[kind];
      exp_max[kind] += want[kind];
    end
    exp_max[EV_BAD] += (bad || maybe) ? 1 : 0;
    exp_min[EV_BAD] += bad ? 1 : 0;
  endfunction

  function automatic bit kept_line(frame_c frame, int exposure);
    if (exposure == EXP_SHORT) return !frame.linear_force;
    if (exposure == EXP_VSHORT) return frame.triple && !frame.linear_force;
    return 1'b1;
  endfunction

  // frames are modelled when the next start of frame is known

  function automatic void close_pending(bit followed, longint next_sof);
    if (pending_frame != null) model_frame(pending_frame, followed, next_sof, pending_late_extra);
    pending_frame      = null;
    pending_late_extra = 0;
  endfunction

  task automatic run_frame(frame_c frame, int jitter = 8, int late_extra = 0);
    if (wait_for_head) wait_head_started(pending_frame);
    configure(frame);
    model_frame(frame, 1'b0, 0, late_extra, 1'b1);
    send_lines(frame, jitter);
    exp_min[EV_START]++;
    exp_max[EV_START]++;
    pending_frame      = frame;
    pending_late_extra = late_extra;
  endtask

  // A frame's model needs the start time of the next frame, which send_lines has only after
  // its first beat, so the previous frame is closed once the next one has been sent.
  task automatic wait_drained(longint limit = 400000);
    longint start;
    start = cycle;
    do
      @(posedge clk);
    while (!(sleep && pipe_q.size() == 0 && fifo_q.size() == 0 && done_due.size() == 0 &&
             !issue_valid) && cycle - start < limit);
    if (cycle - start >= limit) fail("pipeline did not drain");
    repeat (4) @(posedge clk);
  endtask

  task automatic finish_frames();
    close_pending(1'b0, 0);
    wait_drained();
    head_finish();
  endtask

  int unsigned sram_accesses_before;

  function automatic int unsigned sram_accesses();
    return dut.u_stagger.u_port.u_ram.access_count;
  endfunction

  // tests
  task automatic test_random(int count);
    for (int index = 0; index < count; index++) begin
      frame_c frame;
      int     width;
      int     height;
      int     stagger;
      int     kind;
      width          = 8 * (1 + $urandom % 24);
      height         = 3 + $urandom % 30;
      stagger        = 1 + $urandom % ((height - 1 < 32) ? height - 1 : 32);
      kind           = $urandom % 10;
      beat_gap_pct   = ($urandom % 3 == 0) ? 0 : $urandom % 20;
      sink_ready_pct = 50 + $urandom % 51;
      back_ready_pct = 80 + $urandom % 21;
      back_filter_on = $urandom % 2;
      // kinds: 0 single exposure, 1 forced linear, 2 disabled, others staggered
      frame          = new_frame(width, height, stagger, kind != 0, kind == 1, kind != 2);
      if (trace)
        $display(
            "frame %0d: width %0d height %0d stagger %0d kind %0d sink %0d back %0d",
            frame.id,
            width,
            height,
            stagger,
            kind,
            sink_ready_pct,
            back_ready_pct
        );
      run_frame(frame, (kind == 3) ? 0 : 40);
      if ($urandom % 3 == 0) idle($urandom % 3000);
    end
  endtask

  task automatic test_errors();
    frame_c frame;
    int     width;
    width          = 64;
    beat_gap_pct   = 10;
    sink_ready_pct = 90;
    back_ready_pct = 100;

    // truncated long line mid-frame, then a good frame
    frame          = new_frame(width, 12, 4);
    fault_line(frame, 6, EXP_LONG, FAULT_TRUNC, 5);
    run_frame(frame);
    run_frame(new_frame(width, 12, 4));

    // long line
    frame = new_frame(width, 12, 4);
    fault_line(frame, 3, EXP_SHORT, FAULT_LONG, 3);
    run_frame(frame);
    run_frame(new_frame(width, 12, 4));

    // missing TLAST on the last line, ended by the next start of frame
    frame = new_frame(width, 12, 4);
    fault_line(frame, 11, EXP_SHORT, FAULT_NOLAST, 2);
    run_frame(frame);
    run_frame(new_frame(width, 12, 4));

    // early start of frame in the middle of a line
    frame = new_frame(width, 12, 4);
    while (frame.lines.size() > 15) void'(frame.lines.pop_back());
    frame.lines[14].fault = FAULT_CUT;
    frame.lines[14].beats = 7;
    run_frame(frame);
    run_frame(new_frame(width, 12, 4));

    // extra rows after a complete frame, sent while the head still holds the frame, then
    // after it has left the pipeline, then while it waits for the head
    wait_drained();
    sink_pause = 1'b1;
    frame      = new_frame(width, 12, 4);
    frame.lines.push_back('{12, EXP_LONG, FAULT_NONE, 0, 16, 0});
    frame.lines.push_back('{12, EXP_SHORT, FAULT_NONE, 0, 16, 1});
    run_frame(frame);
    sink_pause = 1'b0;
    wait_drained();
    frame = new_frame(width, 12, 4);
    frame.lines.push_back('{12, EXP_LONG, FAULT_NONE, 0, 16, 0});
    frame.pause_after = frame.lines.size() - 2;
    frame.pause       = 4000;
    run_frame(frame, 8, 2);
    sink_pause = 1'b1;
    run_frame(new_frame(width, 6, 2));
    frame = new_frame(width, 8, 3);
    frame.lines.push_back('{8, EXP_SHORT, FAULT_NONE, 0, 11, 0});
    run_frame(frame);
    sink_pause = 1'b0;
    wait_drained();
    run_frame(new_frame(width, 12, 4));

    // long line lost in the head
    frame = new_frame(width, 12, 6);
    drop_line(frame, 2, EXP_LONG);
    run_frame(frame);
    run_frame(new_frame(width, 12, 6));

    // long line lost mid-frame
    frame = new_frame(width, 16, 3);
    drop_line(frame, 9, EXP_LONG);
    run_frame(frame);
    run_frame(new_frame(width, 16, 3));

    // short line lost mid-frame
    frame = new_frame(width, 16, 3);
    drop_line(frame, 5, EXP_SHORT);
    run_frame(frame);
    run_frame(new_frame(width, 16, 3));

    // short line lost in the tail, caught by the watchdog before the next line
    beat_gap_pct = 0;
    frame        = new_frame(width, 16, 5, 1, 0, 1, 150);
    frame.period = 100;
    drop_line(frame, 13, EXP_SHORT);
    run_frame(frame, 0);
    frame        = new_frame(width, 16, 5, 1, 0, 1, 150);
    frame.period = 100;
    run_frame(frame, 0);
    beat_gap_pct = 10;

    // line starts exactly LINE_GAP_MAX + 1 apart pass, LINE_GAP_MAX + 2 apart fail
    beat_gap_pct = 0;
    frame        = new_frame(width, 8, 3, 0, 0, 1, 99);
    frame.period = 100;
    run_frame(frame, 0);
    frame        = new_frame(width, 8, 3, 0, 0, 1, 98);
    frame.period = 100;
    run_frame(frame, 0);
    beat_gap_pct      = 10;

    // line gap mid-frame
    frame             = new_frame(width, 12, 2, 1, 0, 1, 300);
    frame.pause_after = 9;
    frame.pause       = 600;
    run_frame(frame);
    run_frame(new_frame(width, 12, 2, 1, 0, 1, 300));

    // single-exposure frame with a short line among the long ones
    frame = new_frame(width, 12, 3, 0);
    frame.lines.insert(7, '{0, EXP_SHORT, FAULT_NONE, 0, 6, 1});
    run_frame(frame);
    run_frame(new_frame(width, 12, 3));

    // start of frame during the fill of a bad frame
    wait_drained();
    frame = new_frame(width, 16, 2);
    fault_line(frame, 10, EXP_LONG, FAULT_TRUNC, 3);
    while (frame.lines.size() > find_line(frame, 10, EXP_LONG) + 1) void'(frame.lines.pop_back());
    sink_ready_pct = 20;
    run_frame(frame);
    run_frame(new_frame(width, 10, 2), 0);
    sink_ready_pct = 90;

    // disabled frame: accepted, no sram access
    wait_drained();
    sram_accesses_before = sram_accesses();
    run_frame(new_frame(width, 12, 4, 1, 0, 0));
    wait_drained();
    if (sram_accesses() != sram_accesses_before)
      fail($sformatf("disabled frame made %0d sram accesses", sram_accesses() - sram_accesses_before
           ));
    run_frame(new_frame(width, 12, 4));

    // a truncated short line that forced linear mode discards still makes the frame bad
    frame = new_frame(width, 12, 4, 1, 1);
    fault_line(frame, 2, EXP_SHORT, FAULT_TRUNC, 4);
    run_frame(frame);
    run_frame(new_frame(width, 12, 4));
  endtask

  task automatic test_overflow();
    frame_c first;
    frame_c dropped;
    frame_c next;
    frame_c full;
    beat_gap_pct   = 0;
    sink_ready_pct = 100;
    back_ready_pct = 100;
    wait_for_head  = 1'b0;

    // a frame that has not reached the head is dropped whole by the next start of frame
    sink_pause     = 1'b1;
    first          = new_frame(64, 8, 2);
    run_frame(first, 0);
    dropped = new_frame(64, 8, 2);
    run_frame(dropped, 0);
    next = new_frame(64, 8, 2);
    run_frame(next, 0);
    dropped.exp_bad = 1;
    exp_min[EV_OVERFLOW]++;
    exp_max[EV_OVERFLOW]++;
    exp_min[EV_BAD]++;
    exp_max[EV_BAD]++;
    close_pending(1'b0, 0);
    idle(200);
    sink_pause = 1'b0;
    wait_drained();
    if (dropped.seen_at_head) fail("dropped frame reached the head");

    // credits stalled at 32-line stagger: the buffer runs out of slots
    sink_pause  = 1'b1;
    full        = new_frame(64, 48, 32);
    full.period = 40;
    configure(full);
    send_lines(full, 0);
    exp_min[EV_OVERFLOW]++;
    exp_max[EV_OVERFLOW]++;
    exp_min[EV_BAD]++;
    exp_max[EV_BAD]++;
    exp_min[EV_START]++;
    exp_max[EV_START]++;
    full.exp_bad = 1;
    idle(500);
    sink_pause = 1'b0;
    wait_drained();
    wait_for_head = 1'b1;
    run_frame(new_frame(64, 48, 32));
  endtask

  task automatic test_ecc();
    frame_c frame;
    beat_gap_pct   = 5;
    sink_ready_pct = 95;
    back_ready_pct = 100;
    frame          = new_frame(128, 12, 3);
    fork
      run_frame(frame);
      begin
        repeat (600) @(posedge clk);
        inject.stg_single <= 1'b1;
      end
    join
    frame = new_frame(128, 12, 3);
    fork
      run_frame(frame);
      begin
        repeat (600) @(posedge clk);
        inject.stg_double <= 1'b1;
      end
    join
    exp_min[EV_SEC]++;
    exp_max[EV_SEC]++;
    exp_min[EV_DED]++;
    exp_max[EV_DED]++;
  endtask

  task automatic test_stagger_change();
    beat_gap_pct   = 10;
    sink_ready_pct = 95;
    back_ready_pct = 100;
    run_frame(new_frame(96, 40, 32), 4);
    run_frame(new_frame(96, 8, 1), 4);
    run_frame(new_frame(96, 24, 17), 4);
    run_frame(new_frame(96, 40, 32), 4);
  endtask

  task automatic test_linear();
    frame_c frame;
    int     words;
    beat_gap_pct   = 5;
    sink_ready_pct = 95;
    back_ready_pct = 100;

    // single exposure at stagger 1 and 32, then forced linear with both exposures sent
    run_frame(new_frame(64, 6, 1, 0));
    run_frame(new_frame(64, 40, 32, 0));
    close_pending(1'b0, 0);
    wait_drained();
    frame = new_frame(64, 10, 4, 1, 1);
    words = 64 / 8;
    sram_accesses_before = sram_accesses();
    run_frame(frame);
    close_pending(1'b0, 0);
    wait_drained();
    if (sram_accesses() - sram_accesses_before != 2 * 10 * words)
      fail($sformatf(
           "forced linear frame made %0d sram accesses, expected %0d",
           sram_accesses() - sram_accesses_before,
           2 * 10 * words
           ));
    sram_accesses_before = sram_accesses();
    run_frame(new_frame(64, 10, 4));
    close_pending(1'b0, 0);
    wait_drained();
    if (sram_accesses() - sram_accesses_before != 4 * 10 * words)
      fail($sformatf(
           "frame made %0d sram accesses, expected %0d",
           sram_accesses() - sram_accesses_before,
           4 * 10 * words
           ));
  endtask

  // Next frame starts one line time after the last line, well inside the drain of the one
  // before, and changes width and stagger each time. Two frames never need more than the 35
  // slots between them.
  task automatic test_blanking();
    beat_gap_pct   = 0;
    sink_ready_pct = 70;
    back_ready_pct = 90;
    run_frame(new_frame(128, 8, 6), 0);
    run_frame(new_frame(64, 8, 3), 0);
    run_frame(new_frame(160, 8, 1), 0);
    run_frame(new_frame(64, 8, 5, 0), 0);
    run_frame(new_frame(96, 8, 7, 1, 1), 0);
    run_frame(new_frame(32, 8, 2), 0);
  endtask

  // core reset in the middle of a frame and again in the middle of a drain; every later frame
  // must be exact
  task automatic core_reset();
    @(negedge clk);
    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    repeat (4) @(posedge clk);
    if (s_axis_tready) fail("TREADY high in reset");
    @(negedge clk);
    rst_n = 1'b1;
    if (pending_frame != null) pending_frame.exp_bad = 2;
    if (head_frame != null) head_frame.exp_bad = 2;
    pending_frame = null;
    head_finish();
    // events are only counted from here on
    foreach (got_events[kind]) begin
      got_events[kind] = 0;
      exp_min[kind]    = 0;
      exp_max[kind]    = 0;
    end
    credits_model = CREDITS;
  endtask

  task automatic test_reset();
    frame_c frame;
    beat_gap_pct   = 10;
    sink_ready_pct = 90;
    back_ready_pct = 100;
    frame          = new_frame(64, 16, 5);
    while (frame.lines.size() > 17) void'(frame.lines.pop_back());
    run_frame(frame);
    core_reset();
    run_frame(new_frame(64, 12, 4));
    run_frame(new_frame(64, 12, 4));
    close_pending(1'b0, 0);
    sink_pause = 1'b1;
    repeat (400) @(posedge clk);
    core_reset();
    sink_pause = 1'b0;
    run_frame(new_frame(96, 10, 3));
    run_frame(new_frame(64, 12, 4, 0));
  endtask

  // One frame of each cause of FRAME_BAD, each followed by blanking. The input status is set
  // until the event and clear from it on, and once the head has let the frame go the unit is
  // idle, also between the discarded lines that still arrive.
  task automatic bad_status_frame(string cause, frame_c frame, bit remainder, bit set_before = 1,
                                  int jitter = 8);
    longint sent;
    sent            = cycle;
    remainder_quiet = 0;
    watch_remainder = remainder;
    run_frame(frame, jitter);
    watch_remainder = 1'b0;
    bad_status_check(cause, sent, remainder, set_before);
  endtask

  task automatic bad_status_check(string cause, longint sent, bit remainder, bit set_before);
    longint start;
    start = cycle;
    while (bad_event_cycle <= sent && cycle - start < 5000) @(posedge clk);
    if (bad_event_cycle <= sent) fail($sformatf("%s: no FRAME_BAD", cause));
    else if (bad_active_before != set_before || bad_active_at)
      fail($sformatf(
           "%s: INPUT_ACTIVE %0d before and %0d in the FRAME_BAD clock %0d",
           cause,
           bad_active_before,
           bad_active_at,
           bad_event_cycle
           ));
    if (remainder && remainder_quiet == 0)
      fail($sformatf("%s: unit never idle while the rest of the frame arrived", cause));
    wait_drained();
    idle(4);
    if (status.input_active || !status.blanking || busy)
      fail($sformatf("%s: status %b busy %0d in blanking after the drain", cause, status, busy));
    $display("%s: FRAME_BAD in clock %0d, %0d idle clocks among the discarded lines", cause,
             bad_event_cycle, remainder ? remainder_quiet : 0);
    idle(500);
  endtask

  task automatic test_bad_status();
    frame_c frame;
    frame_c next;
    longint sent;
    int     width;
    width          = 64;
    beat_gap_pct   = 10;
    sink_ready_pct = 100;
    back_ready_pct = 100;

    frame          = new_frame(width, 12, 3);
    fault_line(frame, 5, EXP_LONG, FAULT_TRUNC, 5);
    bad_status_frame("truncated line", frame, 1);

    frame = new_frame(width, 12, 3);
    fault_line(frame, 4, EXP_SHORT, FAULT_LONG, 3);
    bad_status_frame("long line", frame, 1);

    // a line without TLAST swallows the next line, so it is the last one here
    frame = new_frame(width, 12, 3);
    fault_line(frame, 11, EXP_SHORT, FAULT_NOLAST, 2);
    bad_status_frame("missing TLAST", frame, 0);

    frame = new_frame(width, 12, 3);
    drop_line(frame, 5, EXP_SHORT);
    bad_status_frame("lost short line", frame, 1);

    frame = new_frame(width, 12, 3);
    frame.lines.insert(9, '{0, EXP_ILLEGAL, FAULT_NONE, 0, 5, 1});
    bad_status_frame("exposure id 3", frame, 1);

    // a single-exposure frame with a short line, which ends its automatic linear mode
    frame = new_frame(width, 12, 3, 0);
    frame.lines.insert(7, '{0, EXP_SHORT, FAULT_NONE, 0, 6, 1});
    bad_status_frame("short line after the linear fallback", frame, 1);

    // the last line lost, so only the watchdog ends the frame
    beat_gap_pct = 0;
    frame        = new_frame(width, 12, 3, 1, 0, 1, 150);
    frame.period = 100;
    drop_line(frame, 11, EXP_SHORT);
    bad_status_frame("line gap after the last line", frame, 0, 1, 0);

    frame             = new_frame(width, 12, 3, 1, 0, 1, 300);
    frame.pause_after = 9;
    frame.pause       = 600;
    bad_status_frame("line gap mid-frame", frame, 1);
    beat_gap_pct = 10;

    // a start of frame that is also a one-beat line is bad before the bit would rise
    frame        = new_frame(width, 12, 3);
    fault_line(frame, 0, EXP_LONG, FAULT_TRUNC, 1);
    bad_status_frame("truncated first line", frame, 1, 0);

    // an extra row while the head still holds the frame, which has already ended its input
    sink_pause = 1'b1;
    frame      = new_frame(width, 12, 3);
    frame.lines.push_back('{12, EXP_LONG, FAULT_NONE, 0, 15, 0});
    sent = cycle;
    run_frame(frame);
    if (bad_event_cycle <= sent || bad_active_before || bad_active_at)
      fail($sformatf(
           "extra row: FRAME_BAD in clock %0d, INPUT_ACTIVE %0d before, %0d at it",
           bad_event_cycle,
           bad_active_before,
           bad_active_at
           ));
    sink_pause = 1'b0;
    bad_status_check("extra row", sent, 0, 0);

    // a start of frame that cuts a frame keeps the bit set for the new frame
    frame = new_frame(width, 12, 3);
    while (frame.lines.size() > 13) void'(frame.lines.pop_back());
    frame.lines[12].fault = FAULT_CUT;
    frame.lines[12].beats = 7;
    run_frame(frame);
    next = new_frame(width, 12, 3);
    sent = cycle;
    run_frame(next);
    if (bad_event_cycle <= sent || !bad_active_before || !bad_active_at)
      fail($sformatf(
           "early start of frame: FRAME_BAD in clock %0d, INPUT_ACTIVE %0d before, %0d at it",
           bad_event_cycle,
           bad_active_before,
           bad_active_at
           ));
    close_pending(1'b0, 0);
    wait_drained();
    idle(500);

    // the slots run out while the sink is stopped, and the rest of the frame is discarded
    beat_gap_pct  = 0;
    sink_pause    = 1'b1;
    frame         = new_frame(64, 48, 32);
    frame.period  = 40;
    frame.exp_bad = 1;
    configure(frame);
    sent = cycle;
    send_lines(frame, 0);
    exp_min[EV_OVERFLOW]++;
    exp_max[EV_OVERFLOW]++;
    exp_min[EV_BAD]++;
    exp_max[EV_BAD]++;
    exp_min[EV_START]++;
    exp_max[EV_START]++;
    idle(500);
    sink_pause = 1'b0;
    bad_status_check("overflow", sent, 0, 1);
    run_frame(new_frame(64, 12, 3));
  endtask

  // The stop comes at frame end, and the next frame starts while stopped. The wake comes in its
  // second line, so the intake sees the rest of that line and the later lines with no start of
  // frame. They are discarded with one SOF_ERR and one FRAME_BAD, and the next frame is exact.
  task automatic test_stray_stop();
    frame_c lost_frame;
    beat_gap_pct   = 0;
    sink_ready_pct = 95;
    back_ready_pct = 100;
    run_frame(new_frame(64, 12, 4), 0);
    close_pending(1'b0, 0);
    wait_drained();
    sram_accesses_before = sram_accesses();
    @(negedge clk);
    stopped    = 1'b1;
    allow_lost = 1'b1;
    no_lines   = 1'b1;
    lost_frame = new_frame(64, 12, 4);
    lost_frame.period = 100;
    lost_frame.exp_bad = 1;
    configure(lost_frame);
    fork
      send_lines(lost_frame, 0);
      begin
        while (lost_beats < 20) @(posedge clk);
        @(negedge clk);
        stopped = 1'b0;
      end
    join
    idle(8);
    allow_lost = 1'b0;
    no_lines   = 1'b0;
    exp_min[EV_SOF]++;
    exp_max[EV_SOF]++;
    exp_min[EV_BAD]++;
    exp_max[EV_BAD]++;
    if (lost_beats < 20) fail($sformatf("only %0d beats were lost while stopped", lost_beats));
    if (stray_lines != 0) fail($sformatf("%0d lines outside a frame reached the buffer", stray_lines));
    if (sram_accesses() != sram_accesses_before)
      fail($sformatf("beats outside a frame made %0d sram accesses",
                     sram_accesses() - sram_accesses_before));
    run_frame(new_frame(64, 12, 4), 0);
    run_frame(new_frame(64, 10, 3), 0);
  endtask

  // A core reset in the middle of a frame while the sensor goes on sending it. The rest of the
  // frame is discarded with one SOF_ERR and one FRAME_BAD, and the next frames are exact.
  task automatic test_stray_reset();
    frame_c cut;
    beat_gap_pct   = 0;
    sink_ready_pct = 95;
    back_ready_pct = 100;
    run_frame(new_frame(64, 12, 4), 0);
    cut        = new_frame(64, 16, 4);
    cut.period = 100;
    fork
      run_frame(cut, 0);
      begin
        while (cut.start_times.size() < 7) @(posedge clk);
        repeat (5) @(posedge clk);
        allow_lost = 1'b1;
        @(negedge clk);
        rst_n = 1'b0;
        repeat (4) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        if (head_frame != null) head_frame.exp_bad = 2;
        head_finish();
        foreach (got_events[kind]) begin
          got_events[kind] = 0;
          exp_min[kind]    = 0;
          exp_max[kind]    = 0;
        end
        credits_model = CREDITS;
        no_lines      = 1'b1;
        sram_accesses_before = sram_accesses();
      end
    join
    idle(8);
    // the start of frame of the cut frame was counted before the reset
    exp_min[EV_START]--;
    exp_max[EV_START]--;
    cut.exp_bad   = 2;
    pending_frame = null;
    allow_lost    = 1'b0;
    no_lines      = 1'b0;
    exp_min[EV_SOF]++;
    exp_max[EV_SOF]++;
    exp_min[EV_BAD]++;
    exp_max[EV_BAD]++;
    if (stray_lines != 0) fail($sformatf("%0d lines outside a frame reached the buffer", stray_lines));
    if (sram_accesses() != sram_accesses_before)
      fail($sformatf("beats outside a frame made %0d sram accesses",
                     sram_accesses() - sram_accesses_before));
    run_frame(new_frame(64, 12, 4), 0);
    run_frame(new_frame(96, 10, 3), 0);
  endtask

  // Frames separated by blanking: staggered, forced linear with short lines after the output
  // has ended, single exposure, and forced linear at stagger 1 with a line gap that the long lines
  // alone keep. The stagger buffer must not be clocked in blanking.
  task automatic test_power();
    frame_c frame;
    beat_gap_pct   = 0;
    sink_ready_pct = 95;
    back_ready_pct = 100;
    power_watch    = 1'b1;
    for (int kind = 0; kind < 4; kind++) begin
      unique case (kind)
        0: frame = new_frame(64, 12, 4);
        1: frame = new_frame(64, 12, 6, 1, 1);
        2: frame = new_frame(64, 12, 4, 0);
        default: begin
          frame = new_frame(64, 10, 1, 1, 1, 1, 250);
          foreach (frame.lines[index]) begin
            frame.lines[index].slot = index;
            frame.lines[index].half = 0;
          end
        end
      endcase
      frame.period = 100;
      run_frame(frame, 0);
      close_pending(1'b0, 0);
      wait_drained();
      idle(300);
    end
    power_watch = 1'b0;
    $display("blanking: %0d clocks, stagger buffer enabled in %0d", blank_clocks, blank_enables);
    if (blank_clocks < 4 * 300) fail("blanking was not observed after every frame");
    if (blank_enables != 0)
      fail($sformatf("stagger buffer clocked in %0d clocks of blanking", blank_enables));
  endtask

  task automatic test_throughput();
    frame_c frame;
    longint line_time;
    longint input_start;
    longint input_end;
    beat_gap_pct   = 0;
    sink_ready_pct = 95;
    back_ready_pct = 100;
    line_time      = 4259;
    measure        = 1'b1;
    for (int index = 0; index < 2; index++) begin
      frame        = new_frame(3840, 40, 32);
      frame.period = int'(line_time);
      input_start  = cycle;
      run_frame(frame, 0);
      input_end = cycle;
      close_pending(1'b0, 0);
      wait_drained();
      $display("throughput frame %0d: input %0d clocks, head done %0d clocks after the last line",
               index, input_end - input_start, last_issue_cycle - input_end);
      if (last_issue_cycle - input_end > 4 * line_time)
        fail("head finished more than four line times after the input");
    end
    measure = 1'b0;
    $display("issue rate: worst row %0.3f columns per clock over %0d rows", worst_row_rate,
             rows_measured);
    $display("longest stall inside a row: %0d clocks, data stalls with a credit free: %0d",
             longest_stall, data_stalls);
    $display("sram port use: %0.3f overall, %0.3f in the busiest window of %0d clocks",
             real'(port_accesses) / real'(port_cycles), worst_port_use, USE_WINDOW);
    if (worst_port_use > 0.75) fail("sram port use above 0.75");
    if (data_stalls != 0) fail("head stalled inside a row with a credit free");
    if (worst_row_rate < 0.9) fail("row issue rate below 0.9 with the sink ready 95%");
  endtask

  // three exposures
  // The sensor sends very short, short and long in every line time, each in its own third.
  // commit_triple 0 commits the frame as a dual frame, which discards the very-short lines.
  function automatic frame_c new_triple_frame(int width, int height, int stagger, int stagger_vs,
                                              bit commit_triple = 1, bit linear_force = 0,
                                              int gap_max = 0);
    frame_c frame;
    int     delay;
    frame            = new_frame(width, height, stagger, 1, linear_force, 1, gap_max);
    frame.triple     = commit_triple;
    frame.stagger_vs = stagger_vs;
    frame.parts      = 3;
    delay            = stagger + stagger_vs;
    frame.lines.delete();
    for (int time_slot = 0; time_slot < height + delay; time_slot++) begin
      if (time_slot >= delay && time_slot - delay < height)
        frame.lines.push_back('{time_slot - delay, EXP_VSHORT, FAULT_NONE, 0, time_slot, 0});
      if (time_slot >= stagger && time_slot - stagger < height)
        frame.lines.push_back('{time_slot - stagger, EXP_SHORT, FAULT_NONE, 0, time_slot, 1});
      if (time_slot < height)
        frame.lines.push_back('{time_slot, EXP_LONG, FAULT_NONE, 0, time_slot, 2});
    end
    return frame;
  endfunction

  function automatic void drop_exposure(frame_c frame, int exposure);
    for (int index = frame.lines.size() - 1; index > 0; index--) begin
      if (frame.lines[index].exposure == exposure) frame.lines.delete(index);
    end
  endfunction

  // very-short path of the buffer outside triple rows: no access and no register change
  bit            vshort_quiet;
  int            vshort_writes;
  int            vshort_reads;
  logic   [63:0] vshort_state_q;
  logic   [63:0] vshort_state;

  assign vshort_state = 64'({
    dut.u_stagger.u_head.vshort_addr_q,
    dut.u_stagger.u_head.vshort_slot_q,
    dut.u_stagger.u_head.buf_count_q[2],
    dut.u_stagger.u_head.space_q[2],
    dut.u_stagger.u_head.buf_wr_q[2],
    dut.u_stagger.u_head.buf_rd_q[2],
    issue.code_vshort,
    issue.err_vshort
  });

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_stagger.wr_valid && dut.u_stagger.wr_exposure_q == MSA_EXP_VSHORT) vshort_writes++;
      if (dut.u_stagger.u_port.grant_read && dut.u_stagger.rd_exposure == MSA_EXP_VSHORT)
        vshort_reads++;
      if (vshort_quiet && vshort_state != vshort_state_q)
        fail("very-short registers of the head changed outside a triple frame");
    end
    vshort_state_q <= vshort_state;
  end

  function automatic int random_stagger_vs(int stagger);
    int room;
    room = 32 - stagger;
    if (room > 8) room = 8;
    return 1 + $urandom % room;
  endfunction

  task automatic test_triple_random(int count);
    for (int index = 0; index < count; index++) begin
      frame_c frame;
      int     width;
      int     height;
      int     stagger;
      int     stagger_vs;
      int     kind;
      width          = 8 * (1 + $urandom % 24);
      stagger        = 1 + $urandom % 31;
      stagger_vs     = random_stagger_vs(stagger);
      height         = stagger + stagger_vs + 1 + $urandom % 16;
      kind           = $urandom % 10;
      beat_gap_pct   = ($urandom % 3 == 0) ? 0 : $urandom % 20;
      sink_ready_pct = 50 + $urandom % 51;
      back_ready_pct = 80 + $urandom % 21;
      back_filter_on = $urandom % 2;
      // kinds: 0 committed dual, 1 forced linear, 2 dual stream, others triple
      unique case (kind)
        0: frame = new_triple_frame(width, height, stagger, stagger_vs, 0);
        1: frame = new_triple_frame(width, height, stagger, stagger_vs, 1, 1);
        2: frame = new_frame(width, height, stagger);
        default: frame = new_triple_frame(width, height, stagger, stagger_vs);
      endcase
      if (trace)
        $display(
            "frame %0d: width %0d height %0d stagger %0d/%0d kind %0d sink %0d back %0d",
            frame.id,
            width,
            height,
            stagger,
            stagger_vs,
            kind,
            sink_ready_pct,
            back_ready_pct
        );
      run_frame(frame, 40);
      if ($urandom % 3 == 0) idle($urandom % 3000);
    end
  endtask

  // fallbacks and discarded very-short lines, with the very-short path watched for activity
  task automatic test_triple_modes();
    frame_c frame;
    beat_gap_pct   = 5;
    sink_ready_pct = 95;
    back_ready_pct = 100;

    // committed dual with a triple stream, no fallback, then a sensor that sends no very-short
    // line to a triple frame, which runs dual and raises DUAL
    vshort_quiet   = 1'b1;
    vshort_writes  = 0;
    vshort_reads   = 0;
    run_frame(new_triple_frame(64, 14, 4, 3, 0));
    frame = new_triple_frame(64, 14, 4, 3);
    drop_exposure(frame, EXP_VSHORT);
    run_frame(frame);

    // long lines only: linear wins, LINEAR alone
    frame = new_triple_frame(64, 12, 5, 2);
    drop_exposure(frame, EXP_VSHORT);
    drop_exposure(frame, EXP_SHORT);
    run_frame(frame);

    // forced linear with all three exposures sent
    run_frame(new_triple_frame(64, 12, 5, 2, 1, 1));
    close_pending(1'b0, 0);
    wait_drained();
    vshort_quiet = 1'b0;
    if (vshort_writes != 0 || vshort_reads != 0)
      fail($sformatf("%0d very-short writes and %0d reads outside triple frames", vshort_writes,
                     vshort_reads));

    // a very-short line after the dual fallback is an order error
    frame = new_triple_frame(64, 14, 4, 3);
    for (int index = frame.lines.size() - 1; index > 0; index--) begin
      if (frame.lines[index].exposure == EXP_VSHORT && frame.lines[index].row != 2)
        frame.lines.delete(index);
    end
    run_frame(frame);

    // a short line in place of very-short row 1, and a line with exposure id 3
    frame = new_triple_frame(64, 14, 4, 3);
    drop_line(frame, 1, EXP_VSHORT);
    run_frame(frame);
    frame = new_triple_frame(64, 14, 4, 3);
    frame.lines[find_line(frame, 5, EXP_SHORT)].exposure = EXP_ILLEGAL;
    run_frame(frame);

    // a lost very-short line in the very-short tail is caught by the watchdog
    frame        = new_triple_frame(64, 14, 4, 3, 1, 0, 150);
    frame.period = 100;
    drop_line(frame, 12, EXP_VSHORT);
    run_frame(frame, 0);

    // a forced linear frame whose long lines are further apart than the line gap, with the
    // discarded lines in between
    frame        = new_triple_frame(64, 8, 2, 2, 1, 1, 150);
    frame.period = 200;
    run_frame(frame, 0);

    // good triple frame to end
    run_frame(new_triple_frame(64, 14, 4, 3));
  endtask

  // modes and delays change from frame to frame while the previous frame drains
  task automatic test_triple_change();
    beat_gap_pct   = 10;
    sink_ready_pct = 95;
    back_ready_pct = 100;
    run_frame(new_triple_frame(96, 40, 24, 8), 4);
    run_frame(new_frame(96, 40, 32), 4);
    run_frame(new_triple_frame(96, 12, 1, 8), 4);
    run_frame(new_triple_frame(96, 12, 3, 2, 1, 1), 4);
    run_frame(new_triple_frame(96, 36, 31, 1), 4);
    run_frame(new_frame(96, 8, 1), 4);
    run_frame(new_triple_frame(96, 34, 1, 8, 0), 4);
    run_frame(new_triple_frame(96, 10, 1, 1), 4);
  endtask

  // slots held when a line finds none free
  int overflow_slots[$];

  always @(posedge clk) begin
    if (rst_n && dut.u_stagger.overflow_line)
      overflow_slots.push_back($countones(dut.u_stagger.u_slots.in_use_q));
  end

  task automatic test_triple_overflow();
    frame_c full;
    beat_gap_pct   = 0;
    sink_ready_pct = 100;
    back_ready_pct = 100;

    // credits stalled at a delay of 32: the 44 slots run out
    sink_pause  = 1'b1;
    full        = new_triple_frame(64, 48, 24, 8);
    full.period = 60;
    full.exp_triple = 1'b1;
    configure(full);
    send_lines(full, 0);
    exp_min[EV_OVERFLOW]++;
    exp_max[EV_OVERFLOW]++;
    exp_min[EV_BAD]++;
    exp_max[EV_BAD]++;
    exp_min[EV_START]++;
    exp_max[EV_START]++;
    full.exp_bad = 1;
    idle(500);
    sink_pause = 1'b0;
    wait_drained();
    if (overflow_slots.size() != 1 || overflow_slots[0] != MSA_STAGGER_SLOTS_TRIPLE)
      fail($sformatf("overflow with %p slots held, expected once with %0d", overflow_slots,
                     MSA_STAGGER_SLOTS_TRIPLE));
    run_frame(new_triple_frame(64, 48, 24, 8));
    run_frame(new_frame(64, 48, 32));
  endtask

  // one single and one double error, each injected while a very-short line is written
  task automatic inject_in_vshort(bit double);
    while (!(dut.u_stagger.wr_active_q && dut.u_stagger.wr_exposure_q == MSA_EXP_VSHORT &&
             dut.u_stagger.u_order.vshort_count_q >= 4))
      @(posedge clk);
    if (double) inject.stg_double <= 1'b1;
    else inject.stg_single <= 1'b1;
    @(posedge clk);
    while (inject.stg_double || inject.stg_single) @(posedge clk);
    if (dut.u_stagger.wr_exposure_q != MSA_EXP_VSHORT)
      fail("injection acknowledged outside a very-short line");
  endtask

  task automatic test_triple_ecc();
    frame_c frame;
    beat_gap_pct   = 0;
    sink_ready_pct = 95;
    back_ready_pct = 100;
    frame          = new_triple_frame(128, 14, 3, 2);
    fork
      run_frame(frame);
      inject_in_vshort(1'b0);
    join
    frame = new_triple_frame(128, 14, 3, 2);
    fork
      run_frame(frame);
      inject_in_vshort(1'b1);
    join
    exp_min[EV_SEC]++;
    exp_max[EV_SEC]++;
    exp_min[EV_DED]++;
    exp_max[EV_DED]++;
  endtask

  // 3840-wide triple frames at the largest delay, every line at one beat per clock
  task automatic test_triple_throughput();
    frame_c frame;
    longint line_time;
    longint input_start;
    longint input_end;
    beat_gap_pct   = 0;
    sink_ready_pct = 95;
    back_ready_pct = 100;
    line_time      = 4259;
    measure        = 1'b1;
    for (int index = 0; index < 2; index++) begin
      frame        = new_triple_frame(3840, 40, 24, 8);
      frame.period = int'(line_time);
      input_start  = cycle;
      run_frame(frame, 0);
      input_end = cycle;
      close_pending(1'b0, 0);
      wait_drained();
      $display("throughput frame %0d: input %0d clocks, head done %0d clocks after the last line",
               index, input_end - input_start, last_issue_cycle - input_end);
      if (last_issue_cycle - input_end > 4 * line_time)
        fail("head finished more than four line times after the input");
    end
    measure = 1'b0;
    $display("issue rate: worst row %0.3f columns per clock over %0d rows", worst_row_rate,
             rows_measured);
    $display("longest stall inside a row: %0d clocks, data stalls with a credit free: %0d",
             longest_stall, data_stalls);
    $display("sram port use: %0.3f overall, %0.3f in the busiest window of %0d clocks",
             real'(port_accesses) / real'(port_cycles), worst_port_use, USE_WINDOW);
    if (worst_port_use > 0.875) fail("sram port use above 0.875");
    if (data_stalls != 0) fail("head stalled inside a row with a credit free");
    if (worst_row_rate < 0.9) fail("row issue rate below 0.9 with the sink ready 95%");
  endtask

  // split frames
  // The sensor sends each row's captures one after the other in its line time, long, short and
  // very short. STAGGER and STAGGER_VS of the frame set are free and must not matter.
  function automatic frame_c new_split_frame(int width, int height, bit commit_triple = 1,
                                             int stagger = 0, int stagger_vs = 0,
                                             bit linear_force = 0, int gap_max = 0);
    frame_c frame;
    frame            = new_frame(width, height, 1, 1, linear_force, 1, gap_max);
    frame.split      = 1'b1;
    frame.triple     = commit_triple;
    frame.stagger    = stagger;
    frame.stagger_vs = stagger_vs;
    frame.parts      = 3;
    frame.lines.delete();
    for (int row = 0; row < height; row++) begin
      frame.lines.push_back('{row, EXP_LONG, FAULT_NONE, 0, row, 0});
      frame.lines.push_back('{row, EXP_SHORT, FAULT_NONE, 0, row, 1});
      frame.lines.push_back('{row, EXP_VSHORT, FAULT_NONE, 0, row, 2});
    end
    if (!commit_triple) drop_exposure(frame, EXP_VSHORT);
    return frame;
  endfunction

  // slots held while split frames are in the buffer
  bit split_watch;
  int split_slots_max;

  always @(posedge clk) begin
    if (rst_n && split_watch && $countones(dut.u_stagger.u_slots.in_use_q) > split_slots_max)
      split_slots_max = $countones(dut.u_stagger.u_slots.in_use_q);
  end

  function automatic int random_split_stagger();
    case ($urandom % 4)
      0: return 0;
      1: return 63;
      default: return $urandom % 64;
    endcase
  endfunction

  // split frames of every kind between staggered frames, so that modes change while the
  // previous frame drains
  task automatic test_split_random(int count);
    for (int index = 0; index < count; index++) begin
      frame_c frame;
      int     width;
      int     height;
      int     stagger;
      int     kind;
      width          = 8 * (1 + $urandom % 24);
      height         = 3 + $urandom % 30;
      stagger        = 1 + $urandom % ((height - 1 < 24) ? height - 1 : 24);
      kind           = $urandom % 12;
      beat_gap_pct   = ($urandom % 3 == 0) ? 0 : $urandom % 20;
      sink_ready_pct = 50 + $urandom % 51;
      back_ready_pct = 80 + $urandom % 21;
      back_filter_on = $urandom % 2;
      // kinds: 0 split triple fed long and short, 1 split fed long alone, 2 forced linear with
      // SPLIT set, 3 split dual fed three captures, 4 staggered dual, 5 staggered triple, others
      // split triple or split dual
      unique case (kind)
        0: begin
          frame = new_split_frame(width, height, 1, random_split_stagger(),
                                  random_split_stagger());
          drop_exposure(frame, EXP_VSHORT);
        end
        1: begin
          frame = new_split_frame(width, height, $urandom % 2, random_split_stagger());
          drop_exposure(frame, EXP_VSHORT);
          drop_exposure(frame, EXP_SHORT);
        end
        // a forced linear frame is no split frame, so its STAGGER is clamped at commit
        2: frame = new_split_frame(width, height, 1, stagger, 0, 1);
        3: begin
          frame = new_split_frame(width, height, 1, random_split_stagger(), 0);
          frame.triple = 1'b0;
        end
        4: frame = new_frame(width, height, stagger);
        5: begin
          int stagger_vs;
          stagger    = 1 + $urandom % 24;
          stagger_vs = random_stagger_vs(stagger);
          frame = new_triple_frame(width, stagger + stagger_vs + 1 + $urandom % 12, stagger,
                                   stagger_vs);
        end
        default: begin
          frame = new_split_frame(width, height, kind % 2 == 0, random_split_stagger(),
                                  random_split_stagger());
        end
      endcase
      if (trace)
        $display("frame %0d: width %0d height %0d kind %0d sink %0d back %0d", frame.id, width,
                 frame.height, kind, sink_ready_pct, back_ready_pct);
      run_frame(frame, 40);
      if ($urandom % 3 == 0) idle($urandom % 3000);
    end
  endtask

  // lost lines, exposure id 3, extra rows, truncation, crossed orders and the watchdog
  task automatic test_split_errors();
    frame_c frame;
    int     width;
    int     rows[3];
    width          = 64;
    beat_gap_pct   = 10;
    sink_ready_pct = 90;
    back_ready_pct = 100;
    rows           = '{0, 5, 11};

    // each capture of the first, a middle and the last row lost, in both split modes
    foreach (rows[index]) begin
      for (int exposure = EXP_LONG; exposure <= EXP_VSHORT; exposure++) begin
        frame = new_split_frame(width, 12, 1, 63, 15);
        drop_line(frame, rows[index], exposure);
        run_frame(frame);
        run_frame(new_split_frame(width, 12, 1, 0, 0));
        if (exposure == EXP_VSHORT) continue;
        frame = new_split_frame(width, 12, 0, 0, 0);
        drop_line(frame, rows[index], exposure);
        run_frame(frame);
        run_frame(new_split_frame(width, 12, 0, 17, 3));
      end
    end

    // exposure id 3 in the middle and after the last line
    frame = new_split_frame(width, 10, 1);
    frame.lines[find_line(frame, 4, EXP_SHORT)].exposure = EXP_ILLEGAL;
    run_frame(frame);
    frame = new_split_frame(width, 10, 1);
    frame.lines.push_back('{10, EXP_ILLEGAL, FAULT_NONE, 0, 10, 0});
    run_frame(frame);
    run_frame(new_split_frame(width, 10, 0));

    // an extra row sent while the head still holds the frame
    wait_drained();
    sink_pause = 1'b1;
    frame      = new_split_frame(width, 8, 1);
    frame.lines.push_back('{8, EXP_LONG, FAULT_NONE, 0, 8, 0});
    run_frame(frame);
    sink_pause = 1'b0;
    wait_drained();
    run_frame(new_split_frame(width, 8, 1));

    // truncated short line
    frame = new_split_frame(width, 10, 1);
    fault_line(frame, 6, EXP_SHORT, FAULT_TRUNC, 5);
    run_frame(frame);
    run_frame(new_split_frame(width, 10, 1));

    // a split frame fed the staggered order, and staggered frames fed the split order
    frame = new_frame(width, 12, 3);
    frame.split = 1'b1;
    run_frame(frame);
    frame = new_triple_frame(width, 12, 1, 1);
    frame.split = 1'b1;
    run_frame(frame);
    frame = new_frame(width, 12, 1);
    frame.split = 1'b1;
    run_frame(frame);
    frame = new_split_frame(width, 12, 0);
    frame.split = 1'b0;
    frame.stagger = 2;
    run_frame(frame);
    frame = new_split_frame(width, 12, 1);
    frame.split = 1'b0;
    frame.stagger = 3;
    frame.stagger_vs = 2;
    run_frame(frame);
    frame = new_split_frame(width, 12, 0);
    frame.split = 1'b0;
    frame.stagger = 1;
    run_frame(frame);
    run_frame(new_split_frame(width, 12, 1));

    // the watchdog over discarded very-short lines: good, then the last short line lost
    beat_gap_pct = 0;
    frame        = new_split_frame(width, 10, 1, 0, 0, 0, 150);
    frame.triple = 1'b0;
    frame.period = 120;
    run_frame(frame, 0);
    frame        = new_split_frame(width, 10, 1, 0, 0, 0, 150);
    frame.triple = 1'b0;
    frame.period = 120;
    drop_line(frame, 9, EXP_SHORT);
    run_frame(frame, 0);
    idle(400);

    // forced linear with SPLIT set: long lines further apart than the line gap pass, a lost one
    // among the discarded captures does not
    frame        = new_split_frame(width, 8, 1, 0, 0, 1, 130);
    frame.period = 120;
    run_frame(frame, 0);
    frame        = new_split_frame(width, 8, 1, 0, 0, 1, 130);
    frame.period = 120;
    drop_line(frame, 4, EXP_LONG);
    run_frame(frame, 0);
    beat_gap_pct = 10;
    run_frame(new_split_frame(width, 10, 1));
  endtask

  // 3840-wide split frames at the line time of 60 fps
  task automatic test_split_throughput();
    frame_c frame;
    longint line_time;
    longint input_start;
    longint input_end;
    beat_gap_pct   = 0;
    sink_ready_pct = 95;
    back_ready_pct = 100;
    line_time      = 4259;
    measure        = 1'b1;
    for (int index = 0; index < 4; index++) begin
      frame        = new_split_frame(3840, 24, index % 2 == 0, 63 * (index % 2), 15 * (index / 2));
      frame.period = int'(line_time);
      split_watch  = 1'b1;
      input_start  = cycle;
      run_frame(frame, 0);
      input_end = cycle;
      close_pending(1'b0, 0);
      wait_drained();
      split_watch = 1'b0;
      $display("split frame %0d: input %0d clocks, head done %0d clocks after the last line",
               index, input_end - input_start, last_issue_cycle - input_end);
      if (last_issue_cycle - input_end > 4 * line_time)
        fail("head finished more than four line times after the input");
    end
    measure = 1'b0;
    $display("issue rate: worst row %0.3f columns per clock over %0d rows", worst_row_rate,
             rows_measured);
    $display("sram port use: %0.3f overall, %0.3f in the busiest window of %0d clocks",
             real'(port_accesses) / real'(port_cycles), worst_port_use, USE_WINDOW);
    $display("slots held at most: %0d", split_slots_max);
    if (worst_port_use > 0.875) fail("sram port use above 0.875");
    if (data_stalls != 0) fail("head stalled inside a row with a credit free");
    if (worst_row_rate < 0.9) fail("row issue rate below 0.9 with the sink ready 95%");
    if (split_slots_max > 6) fail("a split frame held lines of more than two rows");
  endtask

  // run
  initial begin
    int seed;
    errors         = 0;
    cycle          = 0;
    head_id        = -1;
    frame_set_id   = -1;
    bus_frame_id   = -1;
    beat_gap_pct   = 0;
    sink_ready_pct = 100;
    back_ready_pct = 100;
    sink_pause     = 1'b0;
    measure        = 1'b0;
    wait_for_head  = 1'b1;
    allow_lost     = 1'b0;
    lost_beats     = 0;
    no_lines       = 1'b0;
    stray_lines    = 0;
    power_watch    = 1'b0;
    vshort_quiet   = 1'b0;
    split_watch    = 1'b0;
    split_slots_max = 0;
    blank_clocks   = 0;
    blank_enables  = 0;
    foreach (got_events[index]) begin
      got_events[index] = 0;
      exp_min[index]    = 0;
      exp_max[index]    = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    trace = $test$plusargs("trace");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
    cfg_pending   = '0;
    cfg_frame     = '0;
    stopped       = 1'b0;
    inject        = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tuser  = '0;
    s_axis_tlast  = 1'b0;
    credit_return = 1'b0;
    back_filter_on = 1'b0;
    back_filter    = 1'b0;
    back_ref_ready = 1'b1;
    back_wr_ready  = 1'b1;
    back_drained   = 1'b1;
    frame_done    = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    case (test_name)
      "random": test_random(40);
      "errors": test_errors();
      "overflow": test_overflow();
      "ecc": test_ecc();
      "stagger_change": test_stagger_change();
      "linear": test_linear();
      "blanking": test_blanking();
      "throughput": test_throughput();
      "reset": test_reset();
      "bad_status": test_bad_status();
      "stray_stop": test_stray_stop();
      "stray_reset": test_stray_reset();
      "power": test_power();
      "triple_random": test_triple_random(30);
      "triple_modes": test_triple_modes();
      "triple_change": test_triple_change();
      "triple_overflow": test_triple_overflow();
      "triple_ecc": test_triple_ecc();
      "triple_throughput": test_triple_throughput();
      "split_random": test_split_random(40);
      "split_errors": test_split_errors();
      "split_throughput": test_split_throughput();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish_frames();

    // end of test checks
    foreach (frames[index]) begin
      if (frames[index].enable && frames[index].exp_bad == 0 && !frames[index].head_good)
        fail($sformatf("good frame %0d was not issued complete", index));
    end
    for (int kind = 0; kind < EV_COUNT; kind++) begin
      event_e kind_name;
      kind_name = event_e'(kind);
      $display("event %s %0d (expected %0d to %0d)", kind_name.name(), got_events[kind],
               exp_min[kind], exp_max[kind]);
      if (got_events[kind] < exp_min[kind] || got_events[kind] > exp_max[kind])
        fail($sformatf(
             "event %s counted %0d, expected %0d to %0d",
             kind_name.name(),
             got_events[kind],
             exp_min[kind],
             exp_max[kind]
             ));
    end
    if (test_name == "ecc" && err_words != 1)
      fail($sformatf("%0d words flagged uncorrectable, expected 1", err_words));
    if (test_name == "ecc" && err_issues != 8)
      fail($sformatf("%0d issues flagged uncorrectable, expected 8", err_issues));
    if (test_name == "triple_ecc" && (err_words != 1 || err_issues != 8 || err_vshort_issues != 8))
      fail($sformatf(
           "%0d words and %0d issues flagged uncorrectable, %0d of them very short, expected 1, 8, 8",
           err_words,
           err_issues,
           err_vshort_issues
           ));
    if (dut.u_stagger.u_port.u_ram.sleep_access_count != 0) fail("sram accessed while asleep");
    if (!dut.u_stagger.u_slots.all_free) fail("slots still held after the drain");
    if (issue_count == 0) fail("nothing was issued");
    $display("test %s: %0d frames, %0d issues, %0d output pixels, %0d cycles", test_name,
             frames.size(), issue_count, popped, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
