`timescale 1ns / 1ps

module tb
  import msa_pkg::*;
  import ctrl_spec_pkg::*;
#(
    parameter logic [31:0] ID_VALUE = MSA_ID_FRONT
);

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned QCH_DECISION_MAX = 6;
  localparam int unsigned QCH_EXIT_MAX = 6;
  localparam int unsigned RANDOM_CYCLES = 30_000;
  localparam int DENY_OFFSETS[2] = '{8, 40};
  localparam bit FRONT = ID_VALUE == MSA_ID_FRONT;

  // clock and resets
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic presetn = 1'b0;
  logic aresetn = 1'b0;
  logic apb_rst_n;
  logic apb_rst_early_n;
  logic core_rst_n;
  logic core_rst_early_n;

  msa_reset_sync u_apb_reset (
      .clk        (clk),
      .rst_pin_n  (presetn),
      .rst_n      (apb_rst_n),
      .rst_early_n(apb_rst_early_n)
  );

  msa_reset_sync u_core_reset (
      .clk        (clk),
      .rst_pin_n  (aresetn),
      .rst_n      (core_rst_n),
      .rst_early_n(core_rst_early_n)
  );

  logic qch_rst_n;

  msa_reset_sync u_qch_reset (
      .clk        (clk),
      .rst_pin_n  (aresetn | presetn),
      .rst_n      (qch_rst_n),
      .rst_early_n()
  );

  // device under test
  msa_apb_req_t           apb_req;
  msa_apb_rsp_t           apb_rsp;
  msa_cfg_t               cfg_pending;
  msa_cfg_t               cfg_frame;
  msa_cfg_t               cfg_pipe;
  logic                   commit;
  logic                   pipe_load;
  msa_events_t            events;
  msa_core_status_t       status;
  msa_inject_t            inject;
  logic             [5:0] inject_ack;
  msa_unit_en_t           run_en;
  logic                   stopped;
  logic                   qreqn;
  logic                   qacceptn;
  logic                   qdeny;
  logic                   qactive;
  logic                   s_axis_tvalid;
  logic                   quiescent;
  msa_stats_req_t         stats_req;
  msa_stats_rsp_t         stats_rsp;
  logic                   irq;
  logic                   ref_key_same;
  logic                   commit_disabled;

  msa_ctrl #(
      .apb_req_t(msa_apb_req_t),
      .apb_rsp_t(msa_apb_rsp_t),
      .ID_VALUE (ID_VALUE)
  ) dut (
      .clk             (clk),
      .apb_rst_n       (apb_rst_n),
      .apb_rst_early_n (apb_rst_early_n),
      .core_rst_n      (core_rst_n),
      .qch_rst_n       (qch_rst_n),
      .core_rst_early_n(core_rst_early_n),
      .apb_req_i       (apb_req),
      .apb_rsp_o       (apb_rsp),
      .cfg_pending     (cfg_pending),
      .cfg_frame       (cfg_frame),
      .cfg_pipe        (cfg_pipe),
      .commit          (commit),
      .pipe_load       (pipe_load),
      .events          (events),
      .status          (status),
      .inject          (inject),
      .inject_ack      (inject_ack),
      .run_en          (run_en),
      .stopped         (stopped),
      .qreqn           (qreqn),
      .qacceptn        (qacceptn),
      .qdeny           (qdeny),
      .qactive         (qactive),
      .s_axis_tvalid   (s_axis_tvalid),
      .quiescent       (quiescent),
      .stats_req       (stats_req),
      .stats_rsp       (stats_rsp),
      .irq             (irq),
      .ref_key_same    (ref_key_same),
      .commit_disabled (commit_disabled)
  );

  // bookkeeping
  int errors = 0;
  int checks = 0;
  int cycle = 0;
  string scenario_names[$];
  bit scenario_hit[string];

  function automatic void fail(input string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  function automatic void expect_equal(input logic [63:0] actual, input logic [63:0] expected,
                                       input string what);
    checks++;
    if (actual !== expected)
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, actual, expected));
  endfunction

  function automatic void hit(input string name);
    if (!scenario_hit.exists(name)) fail($sformatf("unknown scenario %s", name));
    else scenario_hit[name] = 1'b1;
  endfunction

  function automatic void declare(input string name);
    scenario_names.push_back(name);
    scenario_hit[name] = 1'b0;
  endfunction

  always @(posedge clk) cycle++;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: the test did not finish within %0d cycles", WATCHDOG_CYCLES);
  end

  // statistics unit stand-in
  int unsigned stats_wait = 0;
  int unsigned stats_latency_max = 3;
  bit stats_stall = 1'b0;
  int stats_requests = 0;

  function automatic logic [31:0] stats_value(input logic [12:0] addr);
    return {addr, 19'h5A5A5} ^ 32'hC3C3_0000;
  endfunction

  always_comb begin
    stats_rsp       = '0;
    stats_rsp.ready = stats_req.valid && stats_wait == 0 && !stats_stall;
    if (stats_rsp.ready) begin
      stats_rsp.error = stats_req.addr >= 13'h1FF0;
      stats_rsp.data  = stats_value(stats_req.addr);
    end
  end

  always @(posedge clk) begin
    if (stats_req.valid && !stats_rsp.ready) begin
      if (stats_wait > 0) stats_wait <= stats_wait - 1;
    end else if (!stats_req.valid) begin
      stats_wait <= $urandom_range(stats_latency_max, 0);
    end
    if (stats_req.valid && stats_rsp.ready) stats_requests <= stats_requests + 1;
  end

  // apb driver, inputs change at the falling edge and are sampled at the rising edge
  // A hook drives its pulses for one clock of the next transfer, counted from the setup clock (0).
  // Clock 1 is the first access clock, and a register access completes in clock 2.
  logic              hook_armed = 1'b0;
  int                hook_clock = 2;
  bit                hook_fired = 1'b0;
  msa_events_t       hook_events = '0;
  logic              hook_commit = 1'b0;
  logic              hook_pipe_load = 1'b0;
  logic        [5:0] hook_ack = '0;
  int                last_wait_cycles;

  task automatic hook_step(input int clock_index);
    if (!hook_armed) return;
    if (clock_index == hook_clock) begin
      events     = hook_events;
      commit     = hook_commit;
      pipe_load  = hook_pipe_load;
      inject_ack = hook_ack;
      hook_fired = 1'b1;
    end else if (clock_index > hook_clock) begin
      events     = '0;
      commit     = 1'b0;
      pipe_load  = 1'b0;
      inject_ack = '0;
      hook_armed = 1'b0;
    end
  endtask

  task automatic apb_transfer(input bit write, input logic [12:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strobe, output logic [31:0] rdata,
                              output logic error);
    int clock_index;
    @(negedge clk);
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.paddr   = addr;
    apb_req.pwrite  = write;
    apb_req.pwdata  = write ? wdata : $urandom;
    apb_req.pstrb   = write ? strobe : 4'h0;
    apb_req.pprot   = 3'($urandom);
    hook_fired      = 1'b0;
    clock_index     = 0;
    hook_step(clock_index);
    @(negedge clk);
    apb_req.penable = 1'b1;
    clock_index++;
    hook_step(clock_index);
    last_wait_cycles = 0;
    forever begin
      @(posedge clk);
      if (apb_rsp.pready) break;
      last_wait_cycles++;
      @(negedge clk);
      clock_index++;
      hook_step(clock_index);
    end
    rdata = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    @(negedge clk);
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = 1'b0;
    clock_index++;
    hook_step(clock_index);
    if (hook_armed && hook_fired) begin
      @(negedge clk);
      clock_index++;
      hook_step(clock_index);
    end
    if (hook_armed) begin
      fail($sformatf("hook for clock %0d of a transfer of %0d clocks never fired", hook_clock,
                     clock_index));
      hook_armed = 1'b0;
    end
  endtask

  task automatic apb_write(input logic [12:0] addr, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    logic [31:0] unused_data;
    logic        error;
    apb_transfer(1'b1, addr, data, strobe, unused_data, error);
    if (error && reg_info(addr).kind != KIND_UNMAPPED && reg_info(addr).kind != KIND_WINDOW)
      fail($sformatf("write to 0x%0h ended with PSLVERR", addr));
  endtask

  task automatic apb_read(input logic [12:0] addr, output logic [31:0] data, output logic error);
    apb_transfer(1'b0, addr, '0, '0, data, error);
  endtask

  task automatic read_expect(input logic [12:0] addr, input logic [31:0] expected,
                             input string what);
    logic [31:0] data;
    logic        error;
    apb_read(addr, data, error);
    expect_equal(error, 0, {what, " PSLVERR"});
    expect_equal(data, expected, what);
  endtask

  task automatic read_expect_error(input logic [12:0] addr, input string what);
    logic [31:0] data;
    logic        error;
    apb_read(addr, data, error);
    expect_equal(error, 1, {what, " PSLVERR"});
    expect_equal(data, 0, {what, " data"});
  endtask

  task automatic write_expect_error(input logic [12:0] addr, input string what);
    logic [31:0] data;
    logic        error;
    apb_transfer(1'b1, addr, $urandom, 4'hF, data, error);
    expect_equal(error, 1, {what, " PSLVERR"});
  endtask

  // core side pulses
  task automatic pulse_commit();
    @(negedge clk);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
  endtask

  task automatic pulse_pipe_load();
    @(negedge clk);
    pipe_load = 1'b1;
    @(negedge clk);
    pipe_load = 1'b0;
  endtask

  task automatic pulse_events(input msa_events_t value);
    @(negedge clk);
    events = value;
    @(negedge clk);
    events = '0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // register model, written from the register table of the interface specification
  bit       [31:0] m_image                 [   WORDS];
  bit       [EVENT_BITS-1:0] m_event;
  bit       [EVENT_BITS-1:0] m_irq_enable;
  bit       [ 5:0] m_inject;
  bit       [15:0] m_counter               [COUNTERS];
  bit              m_irq;
  msa_cfg_t        m_pending;
  msa_cfg_t        m_frame;
  msa_cfg_t        m_pipe;
  msa_cfg_t        m_reset_cfg;
  bit              qdeny_prev = 1'b0;
  bit              capture_prev = 1'b0;
  int              completed_transfers = 0;
  bit              model_armed = 1'b0;
  int              m_clamps_pending = 0;
  bit              m_pready = 1'b0;
  bit              m_rsp_error = 1'b0;
  bit       [31:0] m_rsp_data = '0;
  bit              m_active = 1'b0;
  bit              m_key_same = 1'b0;
  bit              m_commit_disabled = 1'b0;
  int              sampled_reads = 0;
  bit              m_stagger_run = 1'b0;

  always @(posedge clk) begin
    if (apb_rst_n === 1'b0 && core_rst_n === 1'b0) model_armed <= 1'b1;
  end

  function automatic void model_apb_reset();
    reg_info_t info;
    for (int word = 0; word < WORDS; word++) begin
      info = reg_info(13'(word * 4));
      m_image[word] = (info.kind inside {KIND_PENDING, KIND_SHADOW}) ? info.reset : 32'h0;
    end
    m_event      = '0;
    m_irq_enable = '0;
    m_inject     = '0;
    m_irq        = 1'b0;
    for (int n = 0; n < COUNTERS; n++) m_counter[n] = '0;
    m_pending = config_from_images(m_image);
  endfunction

  function automatic bit [31:0] status_word();
    return {
      23'h0,
      FRONT && status.ref_buffer,
      status.split,
      status.triple,
      status.linear,
      status.ref_valid,
      stopped,
      status.blanking,
      status.head_active,
      status.input_active
    };
  endfunction

  function automatic bit [31:0] model_read(input logic [12:0] addr);
    reg_info_t info;
    info = reg_info(addr);
    case (info.kind)
      KIND_ID: return ID_VALUE;
      KIND_PENDING, KIND_SHADOW: return m_image[addr>>2];
      KIND_STATUS: return status_word();
      KIND_EVENT: return 32'(m_event);
      KIND_IRQ_ENABLE: return 32'(m_irq_enable);
      KIND_IRQ_STATUS: return 32'(m_event & m_irq_enable);
      KIND_INJECT: return {26'h0, m_inject};
      KIND_COUNTER: return {16'h0, m_counter[(addr-13'h300)>>2]};
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit [5:0] ack_bits(input logic [5:0] ack);
    msa_inject_t ack_struct;
    ack_struct = msa_inject_t'(ack);
    return {
      ack_struct.lbuf_vs_double, ack_struct.lbuf_vs_single, ack_struct.lbuf_double,
      ack_struct.lbuf_single, ack_struct.stg_double, ack_struct.stg_single
    };
  endfunction

  function automatic bit ref_key_equal(input msa_cfg_t a, input msa_cfg_t b);
    return a.width == b.width && a.height == b.height && a.ref_base == b.ref_base &&
        a.ref_base_b == b.ref_base_b && a.ref_stride == b.ref_stride && a.ref_nseg == b.ref_nseg &&
        a.refc == b.refc && a.ref_comp == b.ref_comp;
  endfunction

  function automatic bit [15:0] saturate(input int unsigned value);
    return value > 32'hFFFF ? 16'hFFFF : 16'(value);
  endfunction

  initial begin
    model_apb_reset();
    m_reset_cfg = m_pending;
    m_frame     = m_reset_cfg;
    m_pipe      = m_reset_cfg;
  end

  always @(posedge clk) begin : model
    reg_info_t           info;
    bit                  access;
    bit                  core_entering;
    bit                  abort;
    bit                  window_read;
    bit                  completes;
    bit                  core_down;
    bit                  respond;
    bit                  request_expected;
    bit                  rsp_error;
    bit           [31:0] rsp_data;
    bit           [31:0] mask;
    bit           [EVENT_BITS-1:0] event_set;
    bit           [EVENT_BITS-1:0] event_clear;
    bit           [ 5:0] inject_set;
    bit           [ 5:0] inject_done;
    int unsigned         increment       [COUNTERS];
    bit                  counter_clear   [COUNTERS];
    bit                  capture;
    bit                  frame_load;
    int                  clamps;
    int                  clamps_now;
    msa_cfg_t            clamped;
    msa_cfg_t            frame_next;
    msa_cfg_t            pipe_next;
    bit                  irq_next;
    msa_inject_t         inject_expected;
    msa_unit_en_t        run_expected;
    bit                  linear;
    bit                  split;

    // checking starts one edge after both resets have been seen asserted
    if (model_armed) begin
      // a denial raises Q_DENY in the edge that raised qdeny, also in a core reset
      if (qdeny && !qdeny_prev && capture_prev) m_event[MSA_EV_Q_DENY] = 1'b1;
      qdeny_prev   = qdeny;
      capture_prev = apb_rst_n;

      if (!apb_rst_n) begin
        model_apb_reset();
        m_pready    = 1'b0;
        m_rsp_error = 1'b0;
        m_rsp_data  = '0;
      end
      if (!core_rst_n) begin
        m_frame = m_reset_cfg;
        m_pipe = m_reset_cfg;
        m_clamps_pending = 0;
        m_key_same = 1'b0;
        m_commit_disabled = 1'b0;
      end
      if (!qch_rst_n) m_active = 1'b0;

      core_entering = core_rst_n && !core_rst_early_n;

      // outputs
      checks++;
      if (cfg_pending !== m_pending) fail("cfg_pending differs from the register model");
      if (cfg_frame !== m_frame) fail("cfg_frame differs from the register model");
      if (cfg_pipe !== m_pipe) fail("cfg_pipe differs from the register model");
      if (irq !== m_irq) fail($sformatf("irq %b, expected %b", irq, m_irq));
      inject_expected.stg_single  = m_inject[0];
      inject_expected.stg_double  = m_inject[1];
      inject_expected.lbuf_single = m_inject[2];
      inject_expected.lbuf_double = m_inject[3];
      inject_expected.lbuf_vs_single = m_inject[4];
      inject_expected.lbuf_vs_double = m_inject[5];
      if (inject !== inject_expected) fail("inject differs from ECC_INJECT");
      if (qactive !== (s_axis_tvalid || apb_req.psel || m_active)) fail("qactive");
      if (ref_key_same !== m_key_same)
        fail($sformatf("ref_key_same %b, expected %b", ref_key_same, m_key_same));
      if (commit_disabled !== m_commit_disabled)
        fail($sformatf("commit_disabled %b, expected %b", commit_disabled, m_commit_disabled));

      linear = cfg_pipe.linear_force || status.linear;
      run_expected = '0;
      run_expected.rx = core_rst_n && !stopped;
      run_expected.stagger = !stopped && core_rst_n && m_stagger_run;
      run_expected.lbuf_long = !stopped && cfg_pipe.enable;
      run_expected.lbuf_short = !stopped && cfg_pipe.enable && !linear;
      run_expected.merge = !stopped && cfg_pipe.enable;
      split = cfg_pipe.split && !linear;
      run_expected.motion = !stopped && cfg_pipe.enable && !linear && !split;
      run_expected.motion2 = !stopped && cfg_pipe.enable && cfg_pipe.triple && !linear && !split;
      run_expected.tnr = !stopped && cfg_pipe.enable && cfg_pipe.tnr_en;
      run_expected.refdma = !stopped && cfg_pipe.enable && cfg_pipe.tnr_en;
      run_expected.stats = !stopped && ((cfg_pipe.enable && cfg_pipe.stats_en) || stats_req.valid);
      run_expected.out = !stopped && cfg_pipe.enable;
      run_expected.lbuf_vshort = !stopped && cfg_pipe.enable && cfg_pipe.triple && !linear;
      run_expected.stage2 = !stopped && cfg_pipe.enable && cfg_pipe.triple && !linear;
      run_expected.ref_enc = !stopped && cfg_pipe.enable && cfg_pipe.tnr_en && cfg_pipe.ref_comp;
      run_expected.ref_dec = run_expected.ref_enc;
      if (core_entering) run_expected.rx = run_en.rx;
      if (run_en !== run_expected) fail($sformatf("run_en %b, expected %b", run_en, run_expected));

      // apb response: sampled in the first access clock, or a window read in the clock of the
      // unit's answer, and completed one clock later
      access      = apb_req.psel && apb_req.penable;
      info        = reg_info(apb_req.paddr);
      window_read = access && info.kind == KIND_WINDOW && !apb_req.pwrite;
      core_down   = !core_rst_early_n;
      abort       = core_down || status.blanking;
      if (apb_rsp.pready !== (m_pready && apb_rst_early_n))
        fail($sformatf("PREADY %b at 0x%0h, expected %b", apb_rsp.pready, apb_req.paddr,
                       m_pready && apb_rst_early_n));
      if (apb_rsp.pready && !access) fail("PREADY high outside an access phase");
      if (!apb_rst_n && apb_rsp.pready) fail("PREADY high in register reset");
      if (stopped && apb_rsp.pready) fail("PREADY high while stopped");

      respond = access && !m_pready && apb_rst_early_n && !stopped &&
          (!window_read || abort || stats_rsp.ready);
      request_expected = window_read && !m_pready && !abort && apb_rst_early_n && !stopped;
      if (stats_req.valid !== request_expected)
        fail($sformatf("stats_req.valid %b, expected %b", stats_req.valid, request_expected));
      if (stats_req.valid && stats_req.addr !== apb_req.paddr) fail("stats_req.addr");

      rsp_error = 1'b0;
      rsp_data  = '0;
      if (respond) begin
        case (info.kind)
          KIND_UNMAPPED: rsp_error = 1'b1;
          KIND_WINDOW: begin
            rsp_error = apb_req.pwrite || abort || stats_rsp.error;
            if (!rsp_error) rsp_data = stats_rsp.data;
          end
          KIND_STATUS: begin
            rsp_error = core_down;
            if (!rsp_error && !apb_req.pwrite) rsp_data = status_word();
          end
          default: if (!apb_req.pwrite) rsp_data = model_read(apb_req.paddr);
        endcase
        if (!apb_req.pwrite) sampled_reads++;
      end

      irq_next    = |(m_event & m_irq_enable);
      frame_load  = commit && apb_rst_early_n && !m_image['h008/4][0];
      completes   = access && apb_rsp.pready;
      event_clear = '0;
      inject_set  = '0;
      for (int n = 0; n < COUNTERS; n++) counter_clear[n] = 1'b0;
      if (completes) begin
        completed_transfers++;
        checks++;
        mask = strobe_mask(apb_req.pstrb);
        if (apb_rsp.pslverr !== m_rsp_error)
          fail($sformatf("PSLVERR %b at 0x%0h, expected %b", apb_rsp.pslverr, apb_req.paddr,
                         m_rsp_error));
        if (!apb_req.pwrite && apb_rsp.prdata !== m_rsp_data)
          fail($sformatf("read 0x%0h: got 0x%0h, expected 0x%0h", apb_req.paddr, apb_rsp.prdata,
                         m_rsp_data));

        if (apb_req.pwrite) begin
          case (info.kind)
            KIND_PENDING, KIND_SHADOW: begin
              m_image[apb_req.paddr>>2] = ((m_image[apb_req.paddr>>2] & ~mask) |
                                           (apb_req.pwdata & mask)) & info.mask;
            end
            KIND_EVENT: event_clear = EVENT_BITS'(apb_req.pwdata & mask);
            KIND_IRQ_ENABLE:
            m_irq_enable = EVENT_BITS'(((m_irq_enable & ~mask) | (apb_req.pwdata & mask)) & info.mask);
            KIND_INJECT: inject_set = 6'(apb_req.pwdata & mask);
            KIND_COUNTER: counter_clear[(apb_req.paddr-13'h300)>>2] = 1'b1;
            default: ;
          endcase
        end
      end

      // events, counters and injection
      capture   = core_rst_early_n;
      event_set = '0;
      for (int n = 0; n < COUNTERS; n++) increment[n] = 0;
      // CFG_ERR and the clamp count follow the commit by one clock
      // a commit with ENABLE 0 counts no clamped value
      clamped = clamp_config(m_pending, FRONT, clamps);
      if (!frame_load || !m_pending.enable) clamps = 0;
      clamps_now = m_clamps_pending;
      m_clamps_pending = core_rst_n ? clamps : 0;
      if (capture) begin
        event_set[MSA_EV_FRAME_START] = commit || events.frame_start;
        event_set[MSA_EV_FRAME_DONE]  = events.frame_done;
        event_set[MSA_EV_FRAME_BAD]   = events.frame_bad;
        event_set[MSA_EV_TRUNC_LINE]  = events.trunc_line;
        event_set[MSA_EV_LONG_LINE]   = events.long_line;
        event_set[MSA_EV_SOF_ERR]     = events.sof_err;
        event_set[MSA_EV_ORDER_ERR]   = events.order_err;
        event_set[MSA_EV_GAP_ERR]     = events.gap_err;
        event_set[MSA_EV_OVERFLOW]    = events.overflow;
        event_set[MSA_EV_ECC_SEC]     = (events.stg_sec != 0) || (events.lbuf_sec != 0);
        event_set[MSA_EV_ECC_DED]     = (events.stg_ded != 0) || (events.lbuf_ded != 0);
        event_set[MSA_EV_AXI_ERR]     = events.axi_rd_err || events.axi_wr_err;
        event_set[MSA_EV_CFG_ERR]     = clamps_now > 0;
        event_set[MSA_EV_LINEAR]      = events.linear_auto;
        event_set[MSA_EV_DUAL]        = events.dual_auto;
        event_set[MSA_EV_REF_FMT]     = events.ref_fmt_err;
        increment[MSA_CNT_FRAME]      = events.frame_done;
        increment[MSA_CNT_BAD_FRAME]  = events.frame_bad;
        increment[MSA_CNT_TRUNC]      = events.trunc_line;
        increment[MSA_CNT_LONG]       = events.long_line;
        increment[MSA_CNT_SOF_ERR]    = events.sof_err;
        increment[MSA_CNT_ORDER]      = events.order_err;
        increment[MSA_CNT_GAP]        = events.gap_err;
        increment[MSA_CNT_OVERFLOW]   = events.overflow;
        increment[MSA_CNT_STG_SEC]    = events.stg_sec;
        increment[MSA_CNT_STG_DED]    = events.stg_ded;
        increment[MSA_CNT_LBUF_SEC]   = events.lbuf_sec;
        increment[MSA_CNT_LBUF_DED]   = events.lbuf_ded;
        increment[MSA_CNT_AXI_RD]     = events.axi_rd_err;
        increment[MSA_CNT_AXI_WR]     = events.axi_wr_err;
        increment[MSA_CNT_CFG]        = clamps_now;
        increment[MSA_CNT_REF_FMT]    = events.ref_fmt_err;
      end
      inject_done = capture ? ack_bits(inject_ack) : 6'h0;

      m_event = (m_event & ~event_clear) | event_set;
      for (int n = 0; n < COUNTERS; n++)
      m_counter[n] = saturate((counter_clear[n] ? 0 : m_counter[n]) + increment[n]);
      m_inject = (m_inject & ~inject_done) | inject_set;
      m_irq    = irq_next;

      // reference key at pipe_load and disabled commits, both in the frame set's domain
      if (!core_rst_n) begin
        m_key_same = 1'b0;
        m_commit_disabled = 1'b0;
      end else begin
        if (pipe_load) m_key_same = ref_key_equal(m_frame, m_pipe);
        m_commit_disabled = frame_load && !m_pending.enable;
      end

      // the in-flight term of qactive is held in the Q-channel's own reset domain
      m_active = qch_rst_n && !quiescent;

      // configuration sets
      frame_next = m_frame;
      pipe_next  = m_pipe;
      if (frame_load) frame_next = clamped;
      if (pipe_load) pipe_next = m_frame;
      if (core_rst_n) begin
        m_frame = frame_next;
        m_pipe  = pipe_next;
      end

      // the stagger unit runs from the first enabled commit after a core reset
      if (!core_rst_n) m_stagger_run = 1'b0;
      else if (frame_load && m_pending.enable) m_stagger_run = 1'b1;

      m_pending = config_from_images(m_image);

      // response registers
      m_pready    = respond;
      m_rsp_error = respond && rsp_error;
      if (respond) m_rsp_data = rsp_data;

      // register flops held in reset at this edge
      if (!apb_rst_n) begin
        model_apb_reset();
        m_pready    = 1'b0;
        m_rsp_error = 1'b0;
        m_rsp_data  = '0;
      end
    end
  end

  // q-channel protocol checker
  int q_age = 0;
  bit q_decided = 1'b0;
  bit q_all_quiet = 1'b1;
  bit q_all_busy = 1'b1;
  int q_exit_age = 0;
  bit stopped_prev = 1'b0;
  bit accept_rise_due = 1'b0;
  int q_accepts = 0;
  int q_denials = 0;

  always @(posedge clk) begin : qch_check
    bit quiet;
    if (qch_rst_n !== 1'b1) begin
      q_age           = 0;
      q_decided       = 1'b0;
      q_all_quiet     = 1'b1;
      q_all_busy      = 1'b1;
      q_exit_age      = 0;
      stopped_prev    = 1'b0;
      accept_rise_due = 1'b0;
    end else begin
      if (qdeny && !qacceptn) fail("qdeny and qacceptn both active");
      if (stopped && qacceptn) fail("stopped with qacceptn high");
      if (accept_rise_due) begin
        if (!qacceptn) fail("qacceptn did not rise one clock after the stopped state ended");
        accept_rise_due = 1'b0;
      end
      if (stopped_prev && !stopped) begin
        if (qacceptn) fail("qacceptn rose with the end of the stopped state");
        accept_rise_due = 1'b1;
      end
      stopped_prev = stopped;

      if (!qreqn) begin
        q_exit_age = 0;
        if (!q_decided) begin
          if (!qacceptn || qdeny) begin
            q_decided = 1'b1;
            if (!qacceptn) begin
              q_accepts++;
              if (q_all_busy) fail("quiescence request accepted while busy throughout");
            end else begin
              q_denials++;
              if (q_all_quiet) fail("quiescence request denied while quiescent throughout");
            end
          end else begin
            quiet = quiescent && !apb_req.psel && !s_axis_tvalid;
            q_all_quiet &= quiet;
            q_all_busy &= !quiet;
            q_age++;
            if (q_age > QCH_DECISION_MAX) fail("quiescence request not answered");
          end
        end
      end else begin
        q_age       = 0;
        q_decided   = 1'b0;
        q_all_quiet = 1'b1;
        q_all_busy  = 1'b1;
        if (stopped || qdeny) begin
          q_exit_age++;
          if (q_exit_age > QCH_EXIT_MAX) fail("quiescence not left after qreqn rose");
        end else begin
          q_exit_age = 0;
        end
      end
    end
  end

  task automatic q_request(output bit accepted);
    @(negedge clk);
    qreqn = 1'b0;
    for (int wait_cycles = 0; wait_cycles < 20; wait_cycles++) begin
      @(posedge clk);
      if (!qacceptn || qdeny) break;
    end
    accepted = !qacceptn;
    if (qacceptn && !qdeny) fail("no answer to a quiescence request");
  endtask

  task automatic q_release();
    @(negedge clk);
    qreqn = 1'b1;
    for (int wait_cycles = 0; wait_cycles < 20; wait_cycles++) begin
      @(posedge clk);
      if (qacceptn && !qdeny && !stopped) break;
    end
    if (!qacceptn || qdeny || stopped) fail("Q-channel did not return to run");
  endtask

  // resets
  task automatic reset_pulse(input bit apb, input bit core, input int cycles);
    @(negedge clk);
    if (apb) presetn = 1'b0;
    if (core) aresetn = 1'b0;
    repeat (cycles) @(negedge clk);
    if (apb) presetn = 1'b1;
    if (core) aresetn = 1'b1;
  endtask

  task automatic wait_released();
    while (!(apb_rst_n && core_rst_n)) @(negedge clk);
  endtask

  // register header, compiled in C
  import "DPI-C" function int ctrl_header_registers();
  import "DPI-C" function int unsigned ctrl_header_offset(input int index);
  import "DPI-C" function int unsigned ctrl_header_mask(input int index);
  import "DPI-C" function int unsigned ctrl_header_reset(input int index);
  import "DPI-C" function int ctrl_header_named();
  import "DPI-C" function int unsigned ctrl_header_named_value(input int index);

  task automatic test_header();
    reg_info_t   info;
    int unsigned expected[$];
    for (int index = 0; index < ctrl_header_registers(); index++) begin
      info = reg_info(13'(ctrl_header_offset(index)));
      expect_equal(ctrl_header_mask(index), info.mask, $sformatf(
                   "header mask at 0x%0h", ctrl_header_offset(index)));
      expect_equal(ctrl_header_reset(index), info.reset, $sformatf(
                   "header reset value at 0x%0h", ctrl_header_offset(index)));
    end
    expected = {
      MSA_REG_ID,
      MSA_REG_STATUS,
      MSA_REG_IRQ_STATUS,
      MSA_REG_CNT0,
      MSA_REG_STATS_BASE,
      MSA_ID_FRONT,
      MSA_ID_COMPANION,
      MSA_NUM_EVENTS
    };
    for (int bit_index = 0; bit_index < MSA_NUM_EVENTS; bit_index++) expected.push_back(bit_index);
    expected.push_back(MSA_NUM_COUNTERS);
    for (int index = 0; index < MSA_NUM_COUNTERS; index++) expected.push_back(index);
    expected = {expected, 32'h1A00, 32'h0080, 32'h8000, 8, 3840, 3, 4094, 1, 32, 32'h1FF};
    expected = {expected, 32'h2, 1, 8, 32'h8000};
    // motion compensation: the clamp range, the field positions and packed vectors
    expected = {expected, -128, 128, -32, 32, 9, 8, 0, 16};
    expected = {expected, 32'h007F_01FF, 32'h0020_0180, 32'h0060_0080, 32'h0040_0100};
    expect_equal(ctrl_header_named(), expected.size(), "header constant count");
    for (int index = 0; index < expected.size() && index < ctrl_header_named(); index++) begin
      expect_equal(ctrl_header_named_value(index), expected[index], $sformatf(
                   "header constant %0d", index));
    end
    // the package enumerations follow the event and counter tables in order
    expect_equal(MSA_EV_Q_DENY, 13, "package Q_DENY bit");
    expect_equal(MSA_EV_DUAL, 15, "package DUAL bit");
    expect_equal(MSA_EV_REF_FMT, 16, "package REF_FMT bit");
    expect_equal(MSA_CNT_REF_FMT, 15, "package format error counter index");
    expect_equal(MSA_REG_MOT2_B0, 13'h0E0, "package MOT2_B0 offset");
    expect_equal(MSA_CNT_CFG, 14, "package clamp counter index");
    expect_equal(MSA_REG_PWL_NSEG, 13'h0B0, "package PWL_NSEG offset");
    expect_equal(MSA_REG_REF_BASE_B, 13'h09C, "package REF_BASE_B offset");
    expect_equal(MSA_REG_MC_VEC, 13'h0A4, "package MC_VEC offset");
    expect_equal(MSA_MC_DX_W, 9, "package DX width");
    expect_equal(MSA_MC_DY_W, 7, "package DY width");
    expect_equal(MSA_MC_DX_MAX, 128, "package DX limit");
    expect_equal(MSA_MC_DY_MAX, 32, "package DY limit");
    hit("header");
  endtask

  // tests
  logic [12:0] mapped_addrs [$];
  logic [12:0] pending_addrs[$];

  task automatic test_reset_values();
    logic [31:0] data;
    logic        error;
    for (int word = 0; word < WORDS; word++) begin
      apb_read(13'(word * 4), data, error);
    end
    read_expect(MSA_REG_ID, ID_VALUE, "ID");
    read_expect(MSA_REG_WIDTH, 32'd3840, "WIDTH reset");
    read_expect(MSA_REG_RATIO, 32'h0800, "RATIO reset");
    read_expect(MSA_REG_REF_STRIDE, 32'h1E00, "REF_STRIDE reset");
    expect_equal(cfg_frame.enable, 0, "frame set ENABLE after reset");
    expect_equal(cfg_frame.width, 3840, "frame set WIDTH after reset");
    expect_equal(cfg_frame.dec[0].shift, 4, "frame set DEC segment 0 SHIFT after reset");
    hit("reset_values");
  endtask

  task automatic test_access();
    logic [31:0] data;
    logic        error;
    foreach (mapped_addrs[index]) begin
      apb_write(mapped_addrs[index], $urandom);
      expect_equal(last_wait_cycles, 1, "wait states of a register write");
      apb_read(mapped_addrs[index], data, error);
      expect_equal(last_wait_cycles, 1, "wait states of a register read");
      apb_write(mapped_addrs[index], $urandom, 4'($urandom));
      apb_read(mapped_addrs[index], data, error);
    end
    hit("wait_state");
    apb_write(MSA_REG_EVENT, '1);
    apb_write(MSA_REG_ECC_INJECT, '0);
    for (int index = 0; index < COUNTERS; index++) apb_write(13'h300 + 13'(4 * index), 0);
    // byte lanes one at a time
    for (int lane = 0; lane < 4; lane++) begin
      apb_write(MSA_REG_BLACK_LEVEL01, 32'h0, 4'hF);
      apb_write(MSA_REG_BLACK_LEVEL01, 32'hA5C3_9E71, 4'(1 << lane));
      read_expect(MSA_REG_BLACK_LEVEL01, 32'hA5C3_9E71 & strobe_mask(4'(1 << lane)),
                  "BLACK_LEVEL01 byte lane");
    end
    apb_write(MSA_REG_MOT_B0 + 13'd8, 32'h1234_5678, 4'h0);
    read_expect(MSA_REG_MOT_B0 + 13'd8, m_image[(MSA_REG_MOT_B0+13'd8)>>2], "no strobe");
    apb_write(MSA_REG_REF_BASE, 32'hFFFF_FFFF);
    read_expect(MSA_REG_REF_BASE, 32'hFFFF_FF00, "REF_BASE low byte reads zero");
    apb_write(MSA_REG_ID, 32'h0);
    read_expect(MSA_REG_ID, ID_VALUE, "ID after write");
    hit("access");
    hit("byte_strobes");
  endtask

  task automatic test_errors();
    logic [12:0] unmapped[] = '{
        13'h04C,
        13'h078,
        13'h07C,
        13'h0AC,
        13'h0A8,
        13'h2F8,
        13'h280,
        13'h2FC,
        13'h340,
        13'hFFC,
        13'h001,
        13'h102,
        13'h303,
        13'h1001
    };
    foreach (unmapped[index]) begin
      read_expect_error(unmapped[index], $sformatf("unmapped read 0x%0h", unmapped[index]));
      write_expect_error(unmapped[index], $sformatf("unmapped write 0x%0h", unmapped[index]));
    end
    hit("unmapped");
    write_expect_error(13'h1000, "window write");
    write_expect_error(13'h1A00, "window write");
    hit("window_write");
    stats_latency_max = 5;
    for (int index = 0; index < 20; index++) begin
      logic [31:0] data;
      logic error;
      logic [12:0] addr;
      addr = 13'h1000 + 13'(4 * $urandom_range(1019, 0));
      apb_read(addr, data, error);
      if (addr < 13'h1FF0) begin
        expect_equal(error, 0, "window read error");
        expect_equal(data, stats_value(addr), "window read data");
      end
    end
    read_expect_error(13'h1FFC, "window read with unit error");
    hit("window_read");
    status.blanking = 1'b1;
    read_expect_error(13'h1004, "window read in blanking");
    status.blanking = 1'b0;
    hit("window_blanking");
    // a waiting read ends with PSLVERR once blanking starts
    stats_stall = 1'b1;
    fork
      read_expect_error(13'h1008, "waiting window read at blanking");
      begin
        idle(6);
        status.blanking = 1'b1;
      end
    join
    status.blanking = 1'b0;
    stats_stall = 1'b0;
    hit("window_blanking_waiting");
    stats_latency_max = 3;
  endtask

  task automatic program_frame(input logic [31:0] ctrl, input logic [31:0] ratio);
    apb_write(MSA_REG_CTRL, ctrl);
    apb_write(MSA_REG_RATIO, ratio);
    apb_write(MSA_REG_WIDTH, 32'd1920);
    apb_write(MSA_REG_HEIGHT, 32'd1080);
    apb_write(MSA_REG_STAGGER, 32'd16);
    apb_write(MSA_REG_DEC_SEG0 + 13'h8, 32'h0002_0400);
    apb_write(MSA_REG_REF_SEG0 + 13'h7C, 32'h0ABC_DEF0);
  endtask

  task automatic test_commit();
    program_frame(32'h0F, 32'h0100);
    expect_equal(cfg_frame.ratio, 16'h0800, "frame set before commit");
    pulse_commit();
    idle(1);
    expect_equal(cfg_frame.ratio, 16'h0100, "frame set RATIO after commit");
    expect_equal(cfg_frame.width, 1920, "frame set WIDTH after commit");
    expect_equal(cfg_frame.refc[15].start_value, 28'h0ABC_DEF0, "frame set REF segment 15");
    expect_equal(cfg_pipe.ratio, 16'h0800, "pipeline set before pipe_load");
    pulse_pipe_load();
    idle(1);
    expect_equal(cfg_pipe.ratio, 16'h0100, "pipeline set after pipe_load");
    hit("commit");
    // hold
    apb_write(MSA_REG_SHADOW, 32'h1);
    apb_write(MSA_REG_RATIO, 32'h0200);
    pulse_commit();
    idle(1);
    expect_equal(cfg_frame.ratio, 16'h0100, "frame set kept under SHADOW.HOLD");
    apb_write(MSA_REG_SHADOW, 32'h0);
    pulse_commit();
    idle(1);
    expect_equal(cfg_frame.ratio, 16'h0200, "frame set after HOLD cleared");
    hit("commit_hold");
    // commit and pipe_load in one clock
    apb_write(MSA_REG_RATIO, 32'h0300);
    @(negedge clk);
    commit = 1'b1;
    pipe_load = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    pipe_load = 1'b0;
    expect_equal(cfg_pipe.ratio, 16'h0200, "pipeline set takes the old frame set");
    expect_equal(cfg_frame.ratio, 16'h0300, "frame set takes the new pending set");
    // a write that completes in the commit clock lands after the copy
    apb_write(MSA_REG_RATIO, 32'h0400);
    hook_commit = 1'b1;
    hook_clock  = 2;
    hook_armed  = 1'b1;
    apb_write(MSA_REG_RATIO, 32'h0500);
    expect_equal(cfg_frame.ratio, 16'h0400, "write completing in the commit clock is not committed");
    expect_equal(cfg_pending.ratio, 16'h0500, "write in the commit clock lands in the pending set");
    pulse_commit();
    idle(1);
    expect_equal(cfg_frame.ratio, 16'h0500, "next commit takes the write");
    // a commit in the first access clock comes before the write as well
    hook_clock = 1;
    hook_armed = 1'b1;
    apb_write(MSA_REG_RATIO, 32'h0600);
    expect_equal(cfg_frame.ratio, 16'h0500, "commit in the first access clock is before the write");
    // a commit in the clock after the write completes takes it
    hook_clock = 3;
    hook_armed = 1'b1;
    apb_write(MSA_REG_RATIO, 32'h0700);
    idle(1);
    expect_equal(cfg_frame.ratio, 16'h0700, "commit in the clock after the write takes it");
    hook_commit = 1'b0;
    hit("commit_race");
  endtask

  // ref_key_same follows each pipe_load from the clock after it
  task automatic load_expect_key(input bit expected, input string what);
    bit previous;
    previous = ref_key_same;
    pulse_commit();
    @(negedge clk);
    expect_equal(ref_key_same, previous, {what, ": held over the commit before pipe_load"});
    pipe_load = 1'b1;
    @(negedge clk);
    pipe_load = 1'b0;
    expect_equal(ref_key_same, expected, what);
    pulse_commit();
    idle(1);
    expect_equal(ref_key_same, expected, {what, ": held over the next commit"});
  endtask

  task automatic test_ref_key();
    logic [12:0] key_addrs[] = '{
        MSA_REG_HEIGHT,
        MSA_REG_REF_BASE,
        MSA_REG_REF_BASE_B,
        MSA_REG_REF_STRIDE,
        MSA_REG_PWL_NSEG,
        MSA_REG_REF_SEG0,
        MSA_REG_REF_SEG0 + 13'h4,
        MSA_REG_REF_SEG0 + 13'h78,
        MSA_REG_REF_SEG0 + 13'h7C
    };
    logic [31:0] data;
    logic        error;
    program_frame(32'h05, 32'h0800);
    pulse_commit();
    pulse_pipe_load();
    // the same key twice, then a pipe_load that keeps it
    pulse_commit();
    pulse_pipe_load();
    idle(1);
    expect_equal(ref_key_same, 1, "same key");
    apb_write(MSA_REG_WIDTH, 32'd1280);
    load_expect_key(0, "WIDTH changed");
    // fields outside the key
    apb_write(MSA_REG_RATIO, 32'h0400);
    apb_write(MSA_REG_CTRL, 32'h01);
    apb_write(MSA_REG_LEAN_LEVEL, 32'h1234);
    apb_write(MSA_REG_DEC_SEG0 + 13'h10, 32'h0003_0100);
    load_expect_key(1, "fields outside the key changed");
    // the committed width is compared, so a value that clamps to the same width keeps the key
    apb_write(MSA_REG_WIDTH, 32'd1285);
    load_expect_key(1, "WIDTH 1285 committed as 1280");
    apb_write(MSA_REG_WIDTH, 32'd1288);
    load_expect_key(0, "WIDTH 1288 against 1280");
    apb_write(MSA_REG_WIDTH, 32'd1280);
    load_expect_key(0, "WIDTH 1280 against 1288");
    pulse_commit();
    pulse_pipe_load();
    foreach (key_addrs[index]) begin
      apb_read(key_addrs[index], data, error);
      apb_write(key_addrs[index], data ^ (key_addrs[index] == MSA_REG_PWL_NSEG ? 32'h0001_0000 :
                                            key_addrs[index] == MSA_REG_HEIGHT ? 32'h0000_0010 :
                                            32'h0000_0100));
      load_expect_key(0, $sformatf("key field at 0x%0h changed", key_addrs[index]));
      pulse_commit();
      pulse_pipe_load();
      idle(1);
      expect_equal(ref_key_same, 1, $sformatf("key field at 0x%0h kept", key_addrs[index]));
    end
    // a core reset clears it
    pulse_commit();
    pulse_pipe_load();
    reset_pulse(1'b0, 1'b1, 5);
    wait_released();
    expect_equal(ref_key_same, 0, "ref_key_same after a core reset");
    hit("ref_key_same");
  endtask

  // commit_disabled is a pulse in the clock after a frame set load with ENABLE 0
  task automatic commit_expect_disabled(input bit expected, input string what);
    @(negedge clk);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    expect_equal(commit_disabled, expected, what);
    @(negedge clk);
    expect_equal(commit_disabled, 0, {what, ": one clock"});
  endtask

  task automatic test_commit_disabled();
    apb_write(MSA_REG_CTRL, 32'h00);
    commit_expect_disabled(1, "commit with ENABLE 0");
    apb_write(MSA_REG_CTRL, 32'h1E);
    commit_expect_disabled(1, "commit with ENABLE 0 and other bits set");
    apb_write(MSA_REG_CTRL, 32'h01);
    commit_expect_disabled(0, "commit with ENABLE 1");
    // a held commit loads nothing
    apb_write(MSA_REG_CTRL, 32'h00);
    apb_write(MSA_REG_SHADOW, 32'h1);
    commit_expect_disabled(0, "commit under SHADOW.HOLD");
    apb_write(MSA_REG_SHADOW, 32'h0);
    commit_expect_disabled(1, "commit after HOLD cleared");
    // a commit blocked by the register reset loads nothing
    @(negedge clk);
    presetn = 1'b0;
    idle(2);
    commit_expect_disabled(0, "commit during the register reset");
    presetn = 1'b1;
    wait_released();
    commit_expect_disabled(1, "commit of the reset values");
    apb_write(MSA_REG_CTRL, 32'h01);
    pulse_commit();
    hit("commit_disabled");
  endtask

  // stagger unit run enable over a start of frame with ENABLE 0 right behind an enabled one
  task automatic stagger_run_hold(input string what, input int clocks);
    for (int index = 0; index < clocks; index++) begin
      @(negedge clk);
      expect_equal(run_en.stagger, 1, $sformatf("%s: stagger run enable %0d clocks on", what, index));
      expect_equal({run_en.lbuf_long, run_en.merge, run_en.out}, 0,
                   $sformatf("%s: pipeline units %0d clocks on", what, index));
    end
  endtask

  task automatic test_stagger_run();
    bit accepted;
    int gaps[2] = '{1, 2};
    foreach (gaps[gap_index]) begin
      int gap = gaps[gap_index];
      string what = $sformatf("disabled commit %0d clocks after the first enabled one", gap);
      reset_pulse(1'b0, 1'b1, 6);
      wait_released();
      legal_geometry();
      apb_write(MSA_REG_CTRL, 32'h18);
      pulse_commit();
      idle(4);
      expect_equal(run_en.stagger, 0, {what, ": after a disabled commit alone"});
      apb_write(MSA_REG_CTRL, 32'h19);
      idle(4);
      expect_equal(run_en.stagger, 0, {what, ": with ENABLE pending but not committed"});

      // the enabled commit in the clock in which the write of ENABLE 0 completes
      hook_commit = 1'b1;
      hook_clock  = 2;
      hook_armed  = 1'b1;
      apb_write(MSA_REG_CTRL, 32'h18);
      hook_commit = 1'b0;
      if (gap > 1) idle(gap - 1);
      commit = 1'b1;
      @(negedge clk);
      commit = 1'b0;
      expect_equal({cfg_frame.enable, cfg_pipe.enable}, 0, {what, ": frame and pipeline sets disabled"});
      stagger_run_hold(what, 64);

      // later disabled commits, a register reset and a stop leave it running
      pulse_commit();
      stagger_run_hold({what, ", then a second disabled commit"}, 8);
      reset_pulse(1'b1, 1'b0, 5);
      wait_released();
      stagger_run_hold({what, ", then a register reset"}, 8);
      q_request(accepted);
      expect_equal(accepted, 1, {what, ": request while quiescent"});
      @(negedge clk);
      expect_equal(run_en.stagger, 0, {what, ": stagger run enable while stopped"});
      q_release();
      stagger_run_hold({what, ", after the stopped state"}, 8);

      // only a core reset ends it
      reset_pulse(1'b0, 1'b1, 6);
      wait_released();
      expect_equal(run_en.stagger, 0, {what, ": after a core reset"});
      pulse_commit();
      idle(4);
      expect_equal(run_en.stagger, 0, {what, ": disabled commit after the core reset"});
    end
    apb_write(MSA_REG_CTRL, 32'h01);
    pulse_commit();
    hit("stagger_run_after_reset");
  endtask

  task automatic commit_expect(input logic [12:0] addr, input logic [31:0] value,
                               input int field_value, input int clamps_expected, input string what);
    logic [31:0] counter_before;
    logic [31:0] data;
    logic        error;
    apb_read(13'h300 + 13'(4 * MSA_CNT_CFG), counter_before, error);
    apb_write(MSA_REG_EVENT, 32'h1 << MSA_EV_CFG_ERR);
    apb_write(addr, value);
    pulse_commit();
    idle(1);
    case (addr)
      MSA_REG_RATIO: expect_equal(cfg_frame.ratio, field_value, what);
      MSA_REG_WIDTH: expect_equal(cfg_frame.width, field_value, what);
      MSA_REG_HEIGHT: expect_equal(cfg_frame.height, field_value, what);
      default: expect_equal(cfg_frame.stagger, field_value, what);
    endcase
    read_expect(addr, value & reg_info(addr).mask, {what, " reads back the written value"});
    apb_read(MSA_REG_EVENT, data, error);
    expect_equal(data[MSA_EV_CFG_ERR], clamps_expected > 0, {what, " CFG_ERR"});
    read_expect(13'h300 + 13'(4 * MSA_CNT_CFG), counter_before + 32'(clamps_expected), {
                what, " clamp counter"});
  endtask

  task automatic legal_geometry();
    apb_write(MSA_REG_RATIO, 32'h0800);
    apb_write(MSA_REG_WIDTH, 32'd3840);
    apb_write(MSA_REG_HEIGHT, 32'd2160);
    apb_write(MSA_REG_STAGGER, 32'd32);
  endtask

  task automatic test_clamps();
    logic [31:0] ctrl_before;
    logic        error;
    legal_geometry();
    commit_expect(MSA_REG_RATIO, 32'h007F, 'h0080, 1, "RATIO 0x007F");
    commit_expect(MSA_REG_RATIO, 32'h0080, 'h0080, 0, "RATIO 0x0080");
    commit_expect(MSA_REG_RATIO, 32'h8000, 'h8000, 0, "RATIO 0x8000");
    commit_expect(MSA_REG_RATIO, 32'h8001, 'h8000, 1, "RATIO 0x8001");
    commit_expect(MSA_REG_RATIO, 32'h0000, 'h0080, 1, "RATIO 0");
    commit_expect(MSA_REG_RATIO, 32'hFFFF, 'h8000, 1, "RATIO 0xFFFF");
    commit_expect(MSA_REG_RATIO, 32'h0800, 'h0800, 0, "RATIO 0x0800");
    commit_expect(MSA_REG_WIDTH, 0, 8, 1, "WIDTH 0");
    commit_expect(MSA_REG_WIDTH, 7, 8, 1, "WIDTH 7");
    commit_expect(MSA_REG_WIDTH, 8, 8, 0, "WIDTH 8");
    commit_expect(MSA_REG_WIDTH, 13, 8, 1, "WIDTH 13");
    commit_expect(MSA_REG_WIDTH, 3839, 3832, 1, "WIDTH 3839");
    commit_expect(MSA_REG_WIDTH, 4095, 3840, 1, "WIDTH 4095");
    commit_expect(MSA_REG_WIDTH, 3841, 3840, 1, "WIDTH 3841");
    commit_expect(MSA_REG_WIDTH, 3840, 3840, 0, "WIDTH 3840");
    commit_expect(MSA_REG_HEIGHT, 4095, 4094, 1, "HEIGHT 4095");
    commit_expect(MSA_REG_HEIGHT, 4094, 4094, 0, "HEIGHT 4094");
    commit_expect(MSA_REG_HEIGHT, 3, 3, 1, "HEIGHT 3 with STAGGER 32");
    expect_equal(cfg_frame.stagger, 2, "STAGGER limited to HEIGHT - 1");
    commit_expect(MSA_REG_HEIGHT, 0, 3, 2, "HEIGHT 0 with STAGGER 32");
    commit_expect(MSA_REG_HEIGHT, 2, 3, 2, "HEIGHT 2 with STAGGER 32");
    commit_expect(MSA_REG_HEIGHT, 33, 33, 0, "HEIGHT 33 with STAGGER 32");
    commit_expect(MSA_REG_HEIGHT, 32, 32, 1, "HEIGHT 32 with STAGGER 32");
    expect_equal(cfg_frame.stagger, 31, "STAGGER limited to HEIGHT - 1");
    commit_expect(MSA_REG_HEIGHT, 2160, 2160, 0, "HEIGHT 2160");
    commit_expect(MSA_REG_STAGGER, 0, 1, 1, "STAGGER 0");
    commit_expect(MSA_REG_STAGGER, 1, 1, 0, "STAGGER 1");
    commit_expect(MSA_REG_STAGGER, 33, 32, 1, "STAGGER 33");
    commit_expect(MSA_REG_STAGGER, 63, 32, 1, "STAGGER 63");
    commit_expect(MSA_REG_STAGGER, 32, 32, 0, "STAGGER 32");
    // two clamps in one commit count twice
    apb_write(MSA_REG_RATIO, 32'h0001);
    commit_expect(MSA_REG_WIDTH, 1, 8, 2, "WIDTH 1 with RATIO 1");
    legal_geometry();
    pulse_commit();
    // a commit with ENABLE 0 still clamps its set, but raises no CFG_ERR and counts nothing
    apb_read(MSA_REG_CTRL, ctrl_before, error);
    apb_write(MSA_REG_CTRL, 32'h18);
    apb_write(MSA_REG_WIDTH, 32'd16);
    apb_write(MSA_REG_HEIGHT, 32'd4);
    commit_expect(MSA_REG_RATIO, 32'h0010, 'h0080, 0, "RATIO 0x0010 with ENABLE 0");
    commit_expect(MSA_REG_STAGGER, 10, 3, 0, "STAGGER 10 at HEIGHT 4 with ENABLE 0");
    apb_write(MSA_REG_RATIO, 32'h0001);
    commit_expect(MSA_REG_WIDTH, 1, 8, 0, "WIDTH 1 with RATIO 1 and ENABLE 0");
    apb_write(MSA_REG_CTRL, ctrl_before);
    legal_geometry();
    pulse_commit();
    hit("clamps");
  endtask

  // a triple commit: expected frame-set TRIPLE, STAGGER_VS, RATIO_VS and clamp count
  task automatic triple_expect(input logic [31:0] ctrl, input int height, input int stagger,
                               input int stagger_vs, input logic [15:0] ratio,
                               input logic [15:0] ratio_vs, input bit triple_expected,
                               input int stagger_vs_expected, input int ratio_vs_expected,
                               input int clamps_expected, input string what);
    logic [31:0] counter_before;
    logic [31:0] data;
    logic        error;
    apb_write(MSA_REG_CTRL, ctrl);
    apb_write(MSA_REG_HEIGHT, 32'(height));
    apb_write(MSA_REG_STAGGER, 32'(stagger));
    apb_write(MSA_REG_STAGGER_VS, 32'(stagger_vs));
    apb_write(MSA_REG_RATIO, 32'(ratio));
    apb_write(MSA_REG_RATIO_VS, 32'(ratio_vs));
    apb_read(13'h300 + 13'(4 * MSA_CNT_CFG), counter_before, error);
    apb_write(MSA_REG_EVENT, 32'h1 << MSA_EV_CFG_ERR);
    pulse_commit();
    idle(1);
    expect_equal(cfg_frame.triple, triple_expected, {what, " TRIPLE"});
    expect_equal(cfg_frame.stagger_vs, stagger_vs_expected, {what, " STAGGER_VS"});
    expect_equal(cfg_frame.ratio_vs, ratio_vs_expected, {what, " RATIO_VS"});
    read_expect(MSA_REG_STAGGER_VS, 32'(stagger_vs) & 32'hF, {what, " STAGGER_VS reads back"});
    read_expect(MSA_REG_RATIO_VS, 32'(ratio_vs), {what, " RATIO_VS reads back"});
    apb_read(MSA_REG_EVENT, data, error);
    expect_equal(data[MSA_EV_CFG_ERR], clamps_expected > 0, {what, " CFG_ERR"});
    read_expect(13'h300 + 13'(4 * MSA_CNT_CFG), counter_before + 32'(clamps_expected), {
                what, " clamp counter"});
  endtask

  task automatic test_triple_clamps();
    localparam logic [31:0] TRIPLE = 32'h21;
    localparam logic [31:0] TRIPLE_LINEAR = 32'h23;
    legal_geometry();
    triple_expect(TRIPLE, 2160, 8, 8, 'h0800, 'h8000, 1, 8, 'h8000, 0, "triple legal");
    triple_expect(TRIPLE, 2160, 8, 0, 'h0800, 'h8000, 1, 1, 'h8000, 1, "STAGGER_VS 0");
    triple_expect(TRIPLE, 2160, 8, 9, 'h0800, 'h8000, 1, 8, 'h8000, 1, "STAGGER_VS 9");
    triple_expect(TRIPLE, 2160, 8, 15, 'h0800, 'h8000, 1, 8, 'h8000, 1, "STAGGER_VS 15");
    triple_expect(TRIPLE, 2160, 24, 8, 'h0800, 'h8000, 1, 8, 'h8000, 0, "STAGGER + STAGGER_VS 32");
    triple_expect(TRIPLE, 2160, 25, 8, 'h0800, 'h8000, 1, 7, 'h8000, 1, "STAGGER_VS to 32 - STAGGER");
    triple_expect(TRIPLE, 2160, 31, 8, 'h0800, 'h8000, 1, 1, 'h8000, 1, "STAGGER 31");
    triple_expect(TRIPLE, 2160, 32, 8, 'h0800, 'h8000, 0, 8, 'h8000, 1, "STAGGER 32 falls back");
    triple_expect(TRIPLE, 2160, 32, 1, 'h0800, 'h8000, 0, 1, 'h8000, 1,
                  "STAGGER 32 falls back with a legal STAGGER_VS");
    triple_expect(TRIPLE, 2160, 40, 1, 'h0800, 'h8000, 0, 1, 'h8000, 2,
                  "STAGGER 40 clamps and falls back");
    triple_expect(TRIPLE, 10, 6, 8, 'h0800, 'h8000, 1, 3, 'h8000, 1, "STAGGER_VS to HEIGHT - 1 - STAGGER");
    triple_expect(TRIPLE, 10, 8, 2, 'h0800, 'h8000, 1, 1, 'h8000, 1, "STAGGER_VS 1 at HEIGHT 10");
    triple_expect(TRIPLE, 10, 9, 2, 'h0800, 'h8000, 0, 2, 'h8000, 1, "STAGGER of HEIGHT - 1 falls back");
    triple_expect(TRIPLE, 3, 1, 1, 'h0800, 'h8000, 1, 1, 'h8000, 0, "HEIGHT 3 triple");
    triple_expect(TRIPLE, 0, 5, 3, 'h0800, 'h8000, 0, 3, 'h8000, 3,
                  "HEIGHT 0 and STAGGER clamped, no triple order fits");
    triple_expect(TRIPLE, 2160, 8, 8, 'h0800, 'h07FF, 1, 8, 'h0800, 1, "RATIO_VS below RATIO");
    triple_expect(TRIPLE, 2160, 8, 8, 'h0800, 'h0800, 1, 8, 'h0800, 0, "RATIO_VS equal to RATIO");
    triple_expect(TRIPLE, 2160, 8, 8, 'h0010, 'h0010, 1, 8, 'h0080, 2,
                  "RATIO_VS below the clamped RATIO");
    triple_expect(TRIPLE, 2160, 8, 8, 'h0800, 'h8001, 1, 8, 'h8000, 1, "RATIO_VS 0x8001");
    triple_expect(TRIPLE, 2160, 32, 8, 'h0800, 'hFFFF, 0, 8, 'h8000, 2,
                  "RATIO_VS clamped in a frame that falls back");
    // six clamps in one commit
    apb_write(MSA_REG_WIDTH, 32'd4095);
    triple_expect(TRIPLE, 4095, 0, 0, 'h0000, 'hFFFF, 1, 1, 'h8000, 6, "six clamps");
    legal_geometry();
    // dual and linear frames take STAGGER_VS and RATIO_VS as written
    triple_expect(32'h01, 2160, 32, 0, 'h0800, 'hFFFF, 0, 0, 'hFFFF, 0, "dual frame unclamped");
    triple_expect(TRIPLE_LINEAR, 2160, 8, 12, 'h0800, 'h0001, 0, 12, 'h0001, 0,
                  "forced linear frame unclamped");
    legal_geometry();
    apb_write(MSA_REG_STAGGER_VS, 32'd8);
    apb_write(MSA_REG_RATIO_VS, 32'h8000);
    apb_write(MSA_REG_CTRL, 32'h0);
    pulse_commit();
    hit("triple_clamps");
  endtask

  task automatic test_triple_status();
    logic [31:0] data;
    logic        error;
    msa_events_t value;
    status = '0;
    status.triple = 1'b1;
    read_expect(MSA_REG_STATUS, 32'h40, "STATUS.TRIPLE");
    status = '0;
    read_expect(MSA_REG_STATUS, 32'h0, "STATUS.TRIPLE clear");
    // the DUAL event and its interrupt
    apb_write(MSA_REG_EVENT, '1);
    apb_write(MSA_REG_IRQ_ENABLE, 32'h1 << MSA_EV_DUAL);
    value = '0;
    value.dual_auto = 1'b1;
    pulse_events(value);
    apb_read(MSA_REG_EVENT, data, error);
    expect_equal(data, 32'h1 << MSA_EV_DUAL, "DUAL event alone");
    expect_equal(irq, 1, "irq from DUAL");
    apb_write(MSA_REG_EVENT, 32'h1 << MSA_EV_DUAL);
    read_expect(MSA_REG_EVENT, 0, "DUAL cleared");
    apb_write(MSA_REG_IRQ_ENABLE, 0);
    // stage-2 and very-short run enables follow the pipeline set's TRIPLE
    legal_geometry();
    apb_write(MSA_REG_STAGGER_VS, 32'd8);
    apb_write(MSA_REG_STAGGER, 32'd8);
    apb_write(MSA_REG_CTRL, 32'h21);
    pulse_commit();
    pulse_pipe_load();
    idle(1);
    expect_equal(run_en.stage2, 1, "stage 2 runs in a triple frame");
    expect_equal(run_en.lbuf_vshort, 1, "very-short plane runs in a triple frame");
    status.linear = 1'b1;
    idle(1);
    expect_equal(run_en.stage2, 0, "stage 2 stopped in automatic linear mode");
    status.linear = 1'b0;
    apb_write(MSA_REG_CTRL, 32'h01);
    pulse_commit();
    pulse_pipe_load();
    idle(1);
    expect_equal(run_en.stage2, 0, "stage 2 stopped in a dual frame");
    expect_equal(run_en.lbuf_vshort, 0, "very-short plane stopped in a dual frame");
    apb_write(MSA_REG_CTRL, 32'h0);
    legal_geometry();
    pulse_commit();
    pulse_pipe_load();
    hit("triple_status");
  endtask

  // split-pixel registers: reset values, read-back and byte strobes
  task automatic test_split_registers();
    read_expect(MSA_REG_CTRL, 32'h0, "CTRL reset");
    read_expect(MSA_REG_CLIP2_LO, 32'h0000_E000, "CLIP2_LO reset");
    read_expect(MSA_REG_CLIP2_HI, 32'h0000_F000, "CLIP2_HI reset");
    read_expect(MSA_REG_CLIP2_GAIN, 32'h0004_0001, "CLIP2_GAIN reset");
    read_expect(MSA_REG_BLACK_S01, 32'h0, "BLACK_S01 reset");
    read_expect(MSA_REG_BLACK_S23, 32'h0, "BLACK_S23 reset");
    read_expect(MSA_REG_BLACK_VS01, 32'h0, "BLACK_VS01 reset");
    read_expect(MSA_REG_BLACK_VS23, 32'h0, "BLACK_VS23 reset");
    expect_equal(cfg_frame.clip2_lo, 16'hE000, "frame set CLIP2_LO after reset");
    expect_equal(cfg_frame.clip2_hi, 16'hF000, "frame set CLIP2_HI after reset");
    expect_equal(cfg_frame.clip2_gain, 1, "frame set CLIP2_GAIN after reset");
    expect_equal(cfg_frame.clip2_shift, 4, "frame set CLIP2 SHIFT after reset");
    expect_equal(cfg_pipe.clip2_shift, 4, "pipeline set CLIP2 SHIFT after reset");
    expect_equal(cfg_frame.split, 0, "frame set SPLIT after reset");
    hit("split_reset_values");

    apb_write(MSA_REG_CTRL, 32'hFFFF_FFFF);
    read_expect(MSA_REG_CTRL, 32'h0000_03FF, "CTRL with SPLIT, REF_COMP and MC");
    expect_equal(cfg_pending.split, 1, "pending SPLIT");
    apb_write(MSA_REG_CTRL, 32'h0000_007F);
    read_expect(MSA_REG_CTRL, 32'h0000_007F, "CTRL without SPLIT");
    apb_write(MSA_REG_CLIP2_LO, 32'hFFFF_1234);
    read_expect(MSA_REG_CLIP2_LO, 32'h0000_1234, "CLIP2_LO read-back");
    apb_write(MSA_REG_CLIP2_HI, 32'hFFFF_ABCD);
    read_expect(MSA_REG_CLIP2_HI, 32'h0000_ABCD, "CLIP2_HI read-back");
    apb_write(MSA_REG_CLIP2_GAIN, 32'hFFFF_FFFF);
    read_expect(MSA_REG_CLIP2_GAIN, 32'h001F_FFFF, "CLIP2_GAIN read-back");
    expect_equal(cfg_pending.clip2_shift, 31, "pending CLIP2 SHIFT");
    apb_write(MSA_REG_BLACK_S01, 32'h1111_2222);
    apb_write(MSA_REG_BLACK_S23, 32'h3333_4444);
    apb_write(MSA_REG_BLACK_VS01, 32'h5555_6666);
    apb_write(MSA_REG_BLACK_VS23, 32'h7777_8888);
    read_expect(MSA_REG_BLACK_S01, 32'h1111_2222, "BLACK_S01 read-back");
    read_expect(MSA_REG_BLACK_S23, 32'h3333_4444, "BLACK_S23 read-back");
    read_expect(MSA_REG_BLACK_VS01, 32'h5555_6666, "BLACK_VS01 read-back");
    read_expect(MSA_REG_BLACK_VS23, 32'h7777_8888, "BLACK_VS23 read-back");
    expect_equal(cfg_pending.black_s[1], 16'h1111, "pending BLACK_S channel 1");
    expect_equal(cfg_pending.black_s[2], 16'h4444, "pending BLACK_S channel 2");
    expect_equal(cfg_pending.black_vs[0], 16'h6666, "pending BLACK_VS channel 0");
    expect_equal(cfg_pending.black_vs[3], 16'h7777, "pending BLACK_VS channel 3");
    hit("split_read_back");

    // byte strobes
    for (int lane = 0; lane < 4; lane++) begin
      apb_write(MSA_REG_BLACK_VS23, 32'h0, 4'hF);
      apb_write(MSA_REG_BLACK_VS23, 32'h9E71_A5C3, 4'(1 << lane));
      read_expect(MSA_REG_BLACK_VS23, 32'h9E71_A5C3 & strobe_mask(4'(1 << lane)),
                  "BLACK_VS23 byte lane");
      apb_write(MSA_REG_BLACK_S01, 32'h0, 4'hF);
      apb_write(MSA_REG_BLACK_S01, 32'h1357_9BDF, 4'(1 << lane));
      read_expect(MSA_REG_BLACK_S01, 32'h1357_9BDF & strobe_mask(4'(1 << lane)),
                  "BLACK_S01 byte lane");
    end
    apb_write(MSA_REG_CLIP2_GAIN, 32'h0004_0001, 4'hF);
    apb_write(MSA_REG_CLIP2_GAIN, 32'h0010_FFFF, 4'b0100);
    read_expect(MSA_REG_CLIP2_GAIN, 32'h0010_0001, "CLIP2_GAIN SHIFT byte alone");
    apb_write(MSA_REG_CLIP2_LO, 32'h0000_ABCD, 4'b0010);
    read_expect(MSA_REG_CLIP2_LO, 32'h0000_AB34, "CLIP2_LO high byte alone");
    apb_write(MSA_REG_CTRL, 32'h0000_0080, 4'b0010);
    read_expect(MSA_REG_CTRL, 32'h0000_007F, "SPLIT not written without its byte");
    apb_write(MSA_REG_CTRL, 32'h0000_0080, 4'b0001);
    read_expect(MSA_REG_CTRL, 32'h0000_0080, "SPLIT written with its byte");
    apb_write(MSA_REG_CLIP2_HI, 32'h0, 4'h0);
    read_expect(MSA_REG_CLIP2_HI, 32'h0000_ABCD, "CLIP2_HI without strobes");
    hit("split_byte_strobes");

    // back to the reset values
    apb_write(MSA_REG_CTRL, 32'h0);
    apb_write(MSA_REG_CLIP2_LO, 32'hE000);
    apb_write(MSA_REG_CLIP2_HI, 32'hF000);
    apb_write(MSA_REG_CLIP2_GAIN, 32'h0004_0001);
    apb_write(MSA_REG_BLACK_S01, 32'h0);
    apb_write(MSA_REG_BLACK_S23, 32'h0);
    apb_write(MSA_REG_BLACK_VS01, 32'h0);
    apb_write(MSA_REG_BLACK_VS23, 32'h0);
  endtask

  // a split commit: expected frame-set SPLIT, TRIPLE, STAGGER, STAGGER_VS, RATIO_VS and clamps
  task automatic split_expect(input logic [31:0] ctrl, input int height, input int stagger,
                              input int stagger_vs, input logic [15:0] ratio,
                              input logic [15:0] ratio_vs, input bit split_expected,
                              input bit triple_expected, input int stagger_expected,
                              input int stagger_vs_expected, input int ratio_vs_expected,
                              input int clamps_expected, input string what);
    logic [31:0] counter_before;
    logic [31:0] data;
    logic        error;
    apb_write(MSA_REG_CTRL, ctrl);
    apb_write(MSA_REG_HEIGHT, 32'(height));
    apb_write(MSA_REG_STAGGER, 32'(stagger));
    apb_write(MSA_REG_STAGGER_VS, 32'(stagger_vs));
    apb_write(MSA_REG_RATIO, 32'(ratio));
    apb_write(MSA_REG_RATIO_VS, 32'(ratio_vs));
    apb_read(13'h300 + 13'(4 * MSA_CNT_CFG), counter_before, error);
    apb_write(MSA_REG_EVENT, 32'h1 << MSA_EV_CFG_ERR);
    pulse_commit();
    idle(1);
    expect_equal(cfg_frame.split, split_expected, {what, " SPLIT"});
    expect_equal(cfg_frame.triple, triple_expected, {what, " TRIPLE"});
    expect_equal(cfg_frame.stagger, stagger_expected, {what, " STAGGER"});
    expect_equal(cfg_frame.stagger_vs, stagger_vs_expected, {what, " STAGGER_VS"});
    expect_equal(cfg_frame.ratio_vs, ratio_vs_expected, {what, " RATIO_VS"});
    read_expect(MSA_REG_CTRL, ctrl & 32'hFF, {what, " CTRL reads back"});
    read_expect(MSA_REG_STAGGER, 32'(stagger) & 32'h3F, {what, " STAGGER reads back"});
    read_expect(MSA_REG_STAGGER_VS, 32'(stagger_vs) & 32'hF, {what, " STAGGER_VS reads back"});
    read_expect(MSA_REG_RATIO_VS, 32'(ratio_vs), {what, " RATIO_VS reads back"});
    apb_read(MSA_REG_EVENT, data, error);
    expect_equal(data[MSA_EV_CFG_ERR], clamps_expected > 0, {what, " CFG_ERR"});
    read_expect(13'h300 + 13'(4 * MSA_CNT_CFG), counter_before + 32'(clamps_expected), {
                what, " clamp counter"});
  endtask

  task automatic test_split_clamps();
    localparam logic [31:0] SPLIT = 32'h81;
    localparam logic [31:0] SPLIT_TRIPLE = 32'hA1;
    localparam logic [31:0] SPLIT_LINEAR = 32'h83;
    localparam logic [31:0] SPLIT_TRIPLE_LINEAR = 32'hA3;
    legal_geometry();
    // STAGGER and STAGGER_VS taken as written
    split_expect(SPLIT, 2160, 0, 8, 'h0800, 'h8000, 1, 0, 0, 8, 'h8000, 0, "split dual STAGGER 0");
    split_expect(SPLIT, 2160, 63, 8, 'h0800, 'h8000, 1, 0, 63, 8, 'h8000, 0,
                 "split dual STAGGER 63");
    split_expect(SPLIT, 2160, 32, 0, 'h0800, 'h8000, 1, 0, 32, 0, 'h8000, 0,
                 "split dual STAGGER_VS 0");
    split_expect(SPLIT, 2160, 32, 15, 'h0800, 'h8000, 1, 0, 32, 15, 'h8000, 0,
                 "split dual STAGGER_VS 15");
    split_expect(SPLIT_TRIPLE, 2160, 0, 0, 'h0800, 'h8000, 1, 1, 0, 0, 'h8000, 0,
                 "split triple STAGGER 0 and STAGGER_VS 0");
    split_expect(SPLIT_TRIPLE, 2160, 63, 15, 'h0800, 'h8000, 1, 1, 63, 15, 'h8000, 0,
                 "split triple STAGGER 63 and STAGGER_VS 15");
    split_expect(SPLIT_TRIPLE, 2160, 32, 8, 'h0800, 'h8000, 1, 1, 32, 8, 'h8000, 0,
                 "split triple STAGGER 32 stays triple");
    split_expect(SPLIT_TRIPLE, 3, 63, 15, 'h0800, 'h8000, 1, 1, 63, 15, 'h8000, 0,
                 "split triple at HEIGHT 3");
    split_expect(SPLIT_TRIPLE, 0, 0, 0, 'h0800, 'h8000, 1, 1, 0, 0, 'h8000, 1,
                 "split triple HEIGHT 0 clamps HEIGHT alone");
    expect_equal(cfg_frame.height, 3, "split HEIGHT clamped");
    // RATIO_VS in split triple frames only
    split_expect(SPLIT_TRIPLE, 2160, 32, 8, 'h0800, 'h07FF, 1, 1, 32, 8, 'h0800, 1,
                 "split triple RATIO_VS below RATIO");
    split_expect(SPLIT_TRIPLE, 2160, 32, 8, 'h0800, 'h0800, 1, 1, 32, 8, 'h0800, 0,
                 "split triple RATIO_VS equal to RATIO");
    split_expect(SPLIT_TRIPLE, 2160, 32, 8, 'h0800, 'hFFFF, 1, 1, 32, 8, 'h8000, 1,
                 "split triple RATIO_VS 0xFFFF");
    split_expect(SPLIT_TRIPLE, 2160, 32, 8, 'h0010, 'h0010, 1, 1, 32, 8, 'h0080, 2,
                 "split triple RATIO_VS below the clamped RATIO");
    expect_equal(cfg_frame.ratio, 16'h0080, "split RATIO clamped");
    split_expect(SPLIT, 2160, 32, 8, 'h0800, 'hFFFF, 1, 0, 32, 8, 'hFFFF, 0,
                 "split dual RATIO_VS 0xFFFF ignored");
    split_expect(SPLIT, 2160, 32, 8, 'h0800, 'h0001, 1, 0, 32, 8, 'h0001, 0,
                 "split dual RATIO_VS 1 ignored");
    // every clamp a split triple frame has, in one commit
    apb_write(MSA_REG_WIDTH, 32'd4095);
    split_expect(SPLIT_TRIPLE, 4095, 0, 0, 'h0000, 'hFFFF, 1, 1, 0, 0, 'h8000, 4,
                 "four clamps in a split triple frame");
    expect_equal(cfg_frame.width, 3840, "split WIDTH clamped");
    legal_geometry();
    // LINEAR wins over SPLIT
    split_expect(SPLIT_LINEAR, 2160, 63, 15, 'h0800, 'h0001, 0, 0, 32, 15, 'h0001, 1,
                 "LINEAR with SPLIT clamps STAGGER");
    split_expect(SPLIT_TRIPLE_LINEAR, 2160, 0, 0, 'h0800, 'hFFFF, 0, 0, 1, 0, 'hFFFF, 1,
                 "LINEAR with SPLIT and TRIPLE clamps STAGGER");
    // a staggered frame after a split one is clamped again
    split_expect(32'h21, 2160, 63, 15, 'h0800, 'h8000, 0, 0, 32, 8, 'h8000, 2,
                 "triple after split clamps and falls back");
    // split thresholds and black levels are never clamped
    apb_write(MSA_REG_CLIP2_LO, 32'hFFFF);
    apb_write(MSA_REG_CLIP2_HI, 32'h0);
    apb_write(MSA_REG_CLIP2_GAIN, 32'h001F_0000);
    apb_write(MSA_REG_BLACK_S01, 32'hFFFF_FFFF);
    apb_write(MSA_REG_BLACK_S23, 32'h0000_FFFF);
    apb_write(MSA_REG_BLACK_VS01, 32'hFFFF_0000);
    apb_write(MSA_REG_BLACK_VS23, 32'hFFFF_FFFF);
    split_expect(SPLIT_TRIPLE, 2160, 32, 8, 'h0800, 'h8000, 1, 1, 32, 8, 'h8000, 0,
                 "split thresholds and black levels at their extremes");
    expect_equal(cfg_frame.clip2_lo, 16'hFFFF, "frame set CLIP2_LO");
    expect_equal(cfg_frame.clip2_hi, 16'h0000, "frame set CLIP2_HI");
    expect_equal(cfg_frame.clip2_gain, 16'h0000, "frame set CLIP2_GAIN");
    expect_equal(cfg_frame.clip2_shift, 31, "frame set CLIP2 SHIFT");
    expect_equal(cfg_frame.black_s[0], 16'hFFFF, "frame set BLACK_S channel 0");
    expect_equal(cfg_frame.black_s[3], 16'h0000, "frame set BLACK_S channel 3");
    expect_equal(cfg_frame.black_vs[0], 16'h0000, "frame set BLACK_VS channel 0");
    expect_equal(cfg_frame.black_vs[1], 16'hFFFF, "frame set BLACK_VS channel 1");
    split_expect(32'h01, 2160, 32, 8, 'h0800, 'h8000, 0, 0, 32, 8, 'h8000, 0,
                 "split thresholds in a dual frame");
    apb_write(MSA_REG_CLIP2_LO, 32'hE000);
    apb_write(MSA_REG_CLIP2_HI, 32'hF000);
    apb_write(MSA_REG_CLIP2_GAIN, 32'h0004_0001);
    apb_write(MSA_REG_BLACK_S01, 32'h0);
    apb_write(MSA_REG_BLACK_S23, 32'h0);
    apb_write(MSA_REG_BLACK_VS01, 32'h0);
    apb_write(MSA_REG_BLACK_VS23, 32'h0);
    legal_geometry();
    apb_write(MSA_REG_STAGGER_VS, 32'd8);
    apb_write(MSA_REG_RATIO_VS, 32'h8000);
    apb_write(MSA_REG_CTRL, 32'h0);
    pulse_commit();
    hit("split_clamps");
  endtask

  // commit and start a frame, then check the motion, stage-2 and plane enables
  task automatic split_run_expect(input logic [31:0] ctrl, input bit motion, input bit motion2,
                                  input bit stage2, input bit short_plane, input string what);
    apb_write(MSA_REG_CTRL, ctrl);
    pulse_commit();
    pulse_pipe_load();
    idle(1);
    expect_equal(run_en.motion, motion, {what, " motion"});
    expect_equal(run_en.motion2, motion2, {what, " motion2"});
    expect_equal(run_en.stage2, stage2, {what, " stage2"});
    expect_equal(run_en.lbuf_vshort, stage2, {what, " lbuf_vshort"});
    expect_equal(run_en.lbuf_short, short_plane, {what, " lbuf_short"});
    expect_equal(run_en.merge, 1, {what, " merge"});
  endtask

  task automatic test_split_status();
    status = '0;
    status.head_active = 1'b1;
    status.split = 1'b1;
    read_expect(MSA_REG_STATUS, 32'h82, "STATUS.SPLIT in split dual");
    status.triple = 1'b1;
    read_expect(MSA_REG_STATUS, 32'hC2, "STATUS.SPLIT in split triple");
    status = '0;
    read_expect(MSA_REG_STATUS, 32'h0, "STATUS.SPLIT clear");
    hit("split_status");
    legal_geometry();
    apb_write(MSA_REG_STAGGER, 32'd8);
    apb_write(MSA_REG_STAGGER_VS, 32'd8);
    split_run_expect(32'h91, 0, 0, 0, 1, "split dual with MOTION");
    split_run_expect(32'hB1, 0, 0, 1, 1, "split triple with MOTION");
    split_run_expect(32'hF1, 0, 0, 1, 1, "split triple with MOTION and LFM");
    split_run_expect(32'h31, 1, 1, 1, 1, "triple");
    split_run_expect(32'h11, 1, 0, 0, 1, "dual");
    split_run_expect(32'hB3, 0, 0, 0, 0, "LINEAR with SPLIT and TRIPLE");
    apb_write(MSA_REG_CTRL, 32'hB1);
    pulse_commit();
    pulse_pipe_load();
    status.linear = 1'b1;
    status.head_active = 1'b1;
    idle(1);
    expect_equal(run_en.motion2, 0, "split triple in automatic linear mode motion2");
    expect_equal(run_en.stage2, 0, "split triple in automatic linear mode stage2");
    expect_equal(run_en.lbuf_short, 0, "split triple in automatic linear mode lbuf_short");
    status = '0;
    split_run_expect(32'h31, 1, 1, 1, 1, "triple after split");
    apb_write(MSA_REG_CTRL, 32'h0);
    legal_geometry();
    pulse_commit();
    pulse_pipe_load();
    hit("split_run_enables");
  endtask

  // CTRL.REF_COMP: read-back, commit without clamp, the reference key and the codec run enables
  task automatic comp_run_expect(input logic [31:0] ctrl, input bit expected, input string what);
    apb_write(MSA_REG_CTRL, ctrl);
    pulse_commit();
    pulse_pipe_load();
    idle(1);
    expect_equal(cfg_pipe.ref_comp, ctrl[8], {what, " pipeline set REF_COMP"});
    expect_equal(run_en.ref_enc, expected, {what, " encoder run enable"});
    expect_equal(run_en.ref_dec, expected, {what, " decoder run enable"});
  endtask

  task automatic test_ref_comp();
    logic [31:0] data;
    logic        error;
    legal_geometry();
    apb_write(MSA_REG_CTRL, 32'h0);
    pulse_commit();
    pulse_pipe_load();
    expect_equal(cfg_frame.ref_comp, 0, "frame set REF_COMP after reset");
    // read-back as written, byte lane 1 alone, and no clamp with TNR_EN or ENABLE clear
    apb_write(MSA_REG_CTRL, 32'h0000_0100);
    read_expect(MSA_REG_CTRL, 32'h0000_0100, "CTRL.REF_COMP alone");
    expect_equal(cfg_pending.ref_comp, 1, "pending REF_COMP");
    apb_write(MSA_REG_CTRL, 32'h0000_0005);
    apb_write(MSA_REG_CTRL, 32'hFFFF_FEFF, 4'h2);
    read_expect(MSA_REG_CTRL, 32'h0000_0205, "CTRL byte lane 1 with REF_COMP clear sets MC");
    apb_write(MSA_REG_CTRL, 32'h0000_0100, 4'h2);
    read_expect(MSA_REG_CTRL, 32'h0000_0105, "CTRL byte lane 1 sets REF_COMP alone");
    apb_write(MSA_REG_CTRL, 32'h0000_0180, 4'h1);
    read_expect(MSA_REG_CTRL, 32'h0000_0180, "CTRL byte lane 0 keeps REF_COMP");
    apb_write(MSA_REG_EVENT, 32'h1 << MSA_EV_CFG_ERR);
    apb_write(MSA_REG_CTRL, 32'h0000_0100);
    pulse_commit();
    idle(2);
    expect_equal(cfg_frame.ref_comp, 1, "REF_COMP committed without TNR_EN");
    apb_read(MSA_REG_EVENT, data, error);
    expect_equal(data[MSA_EV_CFG_ERR], 0, "REF_COMP raises no CFG_ERR");
    hit("ref_comp_read_back");
    // the codec runs in frames of the pipeline set with ENABLE, TNR_EN and REF_COMP
    comp_run_expect(32'h0000_0105, 1, "ENABLE, TNR_EN and REF_COMP");
    expect_equal(run_en.tnr, 1, "filter runs in a compressed frame");
    comp_run_expect(32'h0000_0101, 0, "REF_COMP without TNR_EN");
    comp_run_expect(32'h0000_0104, 0, "REF_COMP without ENABLE");
    comp_run_expect(32'h0000_0005, 0, "TNR_EN without REF_COMP");
    comp_run_expect(32'h0000_01FD, 1, "REF_COMP with every mode bit");
    // the frame set alone does not start the codec
    apb_write(MSA_REG_CTRL, 32'h0000_0005);
    pulse_commit();
    idle(1);
    expect_equal(run_en.ref_enc, 1, "encoder follows the pipeline set, not the frame set");
    pulse_pipe_load();
    idle(1);
    expect_equal(run_en.ref_enc, 0, "encoder stops with the next pipeline set");
    hit("ref_comp_run_enables");
    // a register reset alone leaves the frame and pipeline sets, and the next commit takes 0
    comp_run_expect(32'h0000_0105, 1, "compressed frame before the register reset");
    apb_write(MSA_REG_CTRL, 32'h0000_0105);
    pulse_commit();
    reset_pulse(1'b1, 1'b0, 5);
    wait_released();
    expect_equal(cfg_frame.ref_comp, 1, "frame set REF_COMP kept over the register reset");
    expect_equal(cfg_pipe.ref_comp, 1, "pipeline set REF_COMP kept over the register reset");
    expect_equal(run_en.ref_dec, 1, "decoder still runs after the register reset");
    read_expect(MSA_REG_CTRL, 32'h0, "CTRL after the register reset");
    pulse_commit();
    pulse_pipe_load();
    idle(1);
    expect_equal(cfg_pipe.ref_comp, 0, "next commit takes REF_COMP 0");
    expect_equal(run_en.ref_dec, 0, "decoder stopped after the commit of the reset values");
    // the reference key includes REF_COMP
    legal_geometry();
    apb_write(MSA_REG_CTRL, 32'h0000_0005);
    pulse_commit();
    pulse_pipe_load();
    pulse_commit();
    pulse_pipe_load();
    idle(1);
    expect_equal(ref_key_same, 1, "same key without REF_COMP");
    apb_write(MSA_REG_CTRL, 32'h0000_0105);
    load_expect_key(0, "REF_COMP set");
    load_expect_key(1, "REF_COMP kept");
    apb_write(MSA_REG_CTRL, 32'h0000_0005);
    load_expect_key(0, "REF_COMP cleared");
    apb_write(MSA_REG_CTRL, 32'h0000_0001);
    load_expect_key(1, "TNR_EN outside the key");
    apb_write(MSA_REG_CTRL, 32'h0);
    pulse_commit();
    pulse_pipe_load();
    hit("ref_comp_key");
  endtask

  // REF_FMT, bit 16 of EVENT, IRQ_ENABLE and IRQ_STATUS, and counter 15
  task automatic test_ref_fmt_event();
    localparam logic [12:0] COUNTER_ADDR = 13'h300 + 13'(4 * MSA_CNT_REF_FMT);
    msa_events_t        value;
    logic        [31:0] data;
    logic               error;
    apb_write(MSA_REG_EVENT, '1);
    apb_write(COUNTER_ADDR, 0);
    apb_write(13'h300 + 13'(4 * MSA_CNT_AXI_RD), 0);
    apb_write(MSA_REG_IRQ_ENABLE, '1);
    read_expect(MSA_REG_IRQ_ENABLE, 32'h0001_FFFF, "IRQ_ENABLE holds 17 bits");
    apb_write(MSA_REG_IRQ_ENABLE, 32'h1 << MSA_EV_REF_FMT);
    value = '0;
    value.ref_fmt_err = 1'b1;
    pulse_events(value);
    idle(1);
    expect_equal(irq, 1, "irq from REF_FMT");
    read_expect(MSA_REG_EVENT, 32'h0001_0000, "REF_FMT event alone");
    read_expect(MSA_REG_IRQ_STATUS, 32'h0001_0000, "IRQ_STATUS with REF_FMT");
    read_expect(COUNTER_ADDR, 1, "format error counter");
    read_expect(13'h300 + 13'(4 * MSA_CNT_AXI_RD), 0, "no read error counted");
    pulse_events(value);
    pulse_events(value);
    read_expect(COUNTER_ADDR, 3, "format error counter after three");
    // the byte lane of bit 16 alone clears the event
    apb_write(MSA_REG_EVENT, 32'h0000_FFFF, 4'h3);
    read_expect(MSA_REG_EVENT, 32'h0001_0000, "REF_FMT kept by a clear of the low lanes");
    apb_write(MSA_REG_EVENT, 32'h0001_0000, 4'h4);
    read_expect(MSA_REG_EVENT, 32'h0, "REF_FMT cleared");
    idle(2);
    expect_equal(irq, 0, "irq after REF_FMT cleared");
    apb_write(COUNTER_ADDR, 32'h1234);
    read_expect(COUNTER_ADDR, 0, "format error counter cleared by a write");
    apb_write(MSA_REG_IRQ_ENABLE, 0);
    hit("ref_fmt_event");
  endtask

  // motion compensation: MC_VEC packs DX in [8:0] and DY in [22:16], both two's complement
  function automatic logic [31:0] mc_word(input int dx, input int dy);
    logic [31:0] word;
    word        = '0;
    word[8:0]   = 9'(dx);
    word[22:16] = 7'(dy);
    return word;
  endfunction

  task automatic test_mc_registers();
    logic     [12:0] mc_addrs      [] = '{MSA_REG_CTRL, MSA_REG_REF_BASE_B, MSA_REG_MC_VEC};
    int              vectors       [][2] = '{'{-256, -64}, '{255, 63}, '{-129, 33}, '{129, -33},
                                             '{-1, -1}, '{0, 0}};
    logic     [31:0] base;
    logic     [31:0] lane_mask;
    logic     [31:0] mask;
    msa_cfg_t        frame_before;
    msa_cfg_t        pipe_before;
    read_expect(MSA_REG_CTRL, 32'h0, "CTRL reset");
    read_expect(MSA_REG_REF_BASE_B, 32'h0, "REF_BASE_B reset");
    read_expect(MSA_REG_MC_VEC, 32'h0, "MC_VEC reset");
    expect_equal(cfg_pending.mc, 0, "pending MC after reset");
    expect_equal(cfg_pending.ref_base_b, 0, "pending REF_BASE_B after reset");
    expect_equal({cfg_pending.mc_dx, cfg_pending.mc_dy}, 0, "pending MC_VEC after reset");
    hit("mc_reset_values");

    // read-back as written, unlisted bits zero
    apb_write(MSA_REG_CTRL, 32'h0000_0200);
    read_expect(MSA_REG_CTRL, 32'h0000_0200, "CTRL.MC alone");
    expect_equal(cfg_pending.mc, 1, "pending MC");
    apb_write(MSA_REG_CTRL, 32'hFFFF_FFFF);
    read_expect(MSA_REG_CTRL, 32'h0000_03FF, "CTRL with every bit written");
    apb_write(MSA_REG_REF_BASE_B, 32'hFFFF_FFFF);
    read_expect(MSA_REG_REF_BASE_B, 32'hFFFF_FF00, "REF_BASE_B low byte reads zero");
    expect_equal(cfg_pending.ref_base_b, 32'hFFFF_FF00, "pending REF_BASE_B byte address");
    apb_write(MSA_REG_REF_BASE_B, 32'h1234_5678);
    read_expect(MSA_REG_REF_BASE_B, 32'h1234_5600, "REF_BASE_B read-back");
    expect_equal(cfg_pending.ref_base_b, 32'h1234_5600, "pending REF_BASE_B");
    apb_write(MSA_REG_MC_VEC, 32'hFFFF_FFFF);
    read_expect(MSA_REG_MC_VEC, 32'h007F_01FF, "MC_VEC unlisted bits read zero");
    foreach (vectors[index]) begin
      apb_write(MSA_REG_MC_VEC, mc_word(vectors[index][0], vectors[index][1]) | 32'hFF80_FE00);
      read_expect(MSA_REG_MC_VEC, mc_word(vectors[index][0], vectors[index][1]), $sformatf(
                  "MC_VEC DX %0d DY %0d read-back", vectors[index][0], vectors[index][1]));
      expect_equal(cfg_pending.mc_dx, 9'(vectors[index][0]), "pending DX");
      expect_equal(cfg_pending.mc_dy, 7'(vectors[index][1]), "pending DY");
    end
    hit("mc_read_back");

    // byte strobes, one lane at a time over a known value
    foreach (mc_addrs[index]) begin
      for (int lane = 0; lane < 4; lane++) begin
        mask      = reg_info(mc_addrs[index]).mask;
        base      = 32'h3C5A_A5C3 & mask;
        lane_mask = strobe_mask(4'(1 << lane));
        apb_write(mc_addrs[index], 32'h3C5A_A5C3);
        apb_write(mc_addrs[index], 32'hC3A5_5A3C, 4'(1 << lane));
        read_expect(mc_addrs[index], ((base & ~lane_mask) | (32'hC3A5_5A3C & lane_mask)) & mask,
                    $sformatf("0x%0h byte lane %0d", mc_addrs[index], lane));
      end
      apb_write(mc_addrs[index], 32'h3C5A_A5C3);
      apb_write(mc_addrs[index], 32'hC3A5_5A3C, 4'h0);
      read_expect(mc_addrs[index], 32'h3C5A_A5C3 & reg_info(mc_addrs[index]).mask, $sformatf(
                  "0x%0h without strobes", mc_addrs[index]));
    end
    hit("mc_byte_strobes");

    // pending to frame set at the commit, frame to pipeline set at pipe_load
    legal_geometry();
    apb_write(MSA_REG_CTRL, 32'h0000_0205);
    apb_write(MSA_REG_REF_BASE_B, 32'h8765_4321);
    apb_write(MSA_REG_MC_VEC, mc_word(-100, 20));
    frame_before = cfg_frame;
    pipe_before  = cfg_pipe;
    idle(1);
    expect_equal(cfg_frame.mc, frame_before.mc, "frame set MC before the commit");
    expect_equal(cfg_frame.ref_base_b, frame_before.ref_base_b,
                 "frame set REF_BASE_B before the commit");
    pulse_commit();
    idle(1);
    expect_equal(cfg_frame.mc, 1, "frame set MC");
    expect_equal(cfg_frame.ref_base_b, 32'h8765_4300, "frame set REF_BASE_B");
    expect_equal(cfg_frame.mc_dx, 9'(-100), "frame set DX");
    expect_equal(cfg_frame.mc_dy, 7'(20), "frame set DY");
    expect_equal(cfg_pipe.mc, pipe_before.mc, "pipeline set MC before pipe_load");
    expect_equal(cfg_pipe.mc_dx, pipe_before.mc_dx, "pipeline set DX before pipe_load");
    pulse_pipe_load();
    idle(1);
    expect_equal(cfg_pipe.mc, 1, "pipeline set MC");
    expect_equal(cfg_pipe.ref_base_b, 32'h8765_4300, "pipeline set REF_BASE_B");
    expect_equal(cfg_pipe.mc_dx, 9'(-100), "pipeline set DX");
    expect_equal(cfg_pipe.mc_dy, 7'(20), "pipeline set DY");
    hit("mc_travel");

    // a register reset keeps both sets, and the next commit takes the reset values
    reset_pulse(1'b1, 1'b0, 5);
    wait_released();
    expect_equal(cfg_frame.mc, 1, "frame set MC kept over the register reset");
    expect_equal(cfg_pipe.mc_dx, 9'(-100), "pipeline set DX kept over the register reset");
    read_expect(MSA_REG_MC_VEC, 32'h0, "MC_VEC after the register reset");
    read_expect(MSA_REG_REF_BASE_B, 32'h0, "REF_BASE_B after the register reset");
    pulse_commit();
    idle(1);
    expect_equal(cfg_frame.mc, 0, "commit after the register reset takes MC 0");
    expect_equal(cfg_frame.ref_base_b, 0, "commit after the register reset takes REF_BASE_B 0");
    expect_equal({cfg_frame.mc_dx, cfg_frame.mc_dy}, 0,
                 "commit after the register reset takes MC_VEC 0");
    // a core reset loads the reset values into both sets and keeps the pending set
    apb_write(MSA_REG_CTRL, 32'h0000_0205);
    apb_write(MSA_REG_REF_BASE_B, 32'h0004_0000);
    apb_write(MSA_REG_MC_VEC, mc_word(7, -7));
    pulse_commit();
    pulse_pipe_load();
    reset_pulse(1'b0, 1'b1, 5);
    wait_released();
    expect_equal(cfg_frame.mc, 0, "frame set MC after a core reset");
    expect_equal(cfg_pipe.ref_base_b, 0, "pipeline set REF_BASE_B after a core reset");
    expect_equal({cfg_pipe.mc_dx, cfg_pipe.mc_dy}, 0, "pipeline set MC_VEC after a core reset");
    read_expect(MSA_REG_MC_VEC, mc_word(7, -7), "MC_VEC kept over a core reset");
    hit("mc_resets");

    apb_write(MSA_REG_CTRL, 32'h0);
    apb_write(MSA_REG_REF_BASE_B, 32'h0);
    apb_write(MSA_REG_MC_VEC, 32'h0);
    pulse_commit();
    pulse_pipe_load();
  endtask

  // one commit of MC_VEC: the frame set's vector, the read-back, CFG_ERR and the clamp counter
  task automatic mc_commit_expect(input logic [31:0] ctrl, input int dx, input int dy,
                                  input int dx_expected, input int dy_expected,
                                  input int clamps_expected, input string what);
    logic [31:0] counter_before;
    logic [31:0] data;
    logic        error;
    apb_write(MSA_REG_CTRL, ctrl);
    apb_write(MSA_REG_MC_VEC, mc_word(dx, dy));
    apb_read(13'h300 + 13'(4 * MSA_CNT_CFG), counter_before, error);
    apb_write(MSA_REG_EVENT, 32'h1 << MSA_EV_CFG_ERR);
    pulse_commit();
    idle(1);
    expect_equal(cfg_frame.mc_dx, 9'(dx_expected), {what, " DX"});
    expect_equal(cfg_frame.mc_dy, 7'(dy_expected), {what, " DY"});
    read_expect(MSA_REG_MC_VEC, mc_word(dx, dy), {what, " MC_VEC reads back the written value"});
    apb_read(MSA_REG_EVENT, data, error);
    expect_equal(data[MSA_EV_CFG_ERR], clamps_expected > 0, {what, " CFG_ERR"});
    read_expect(13'h300 + 13'(4 * MSA_CNT_CFG), counter_before + 32'(clamps_expected), {
                what, " clamp counter"});
  endtask

  // a frame with MC and TNR_EN: clamped in the front variant, taken as written in the companion
  task automatic mc_clamp_expect(input logic [31:0] ctrl, input int dx, input int dy,
                                 input int dx_front, input int dy_front, input int vector_clamps,
                                 input string what, input int other_clamps = 0);
    if (FRONT) begin
      mc_commit_expect(ctrl, dx, dy, dx_front, dy_front, vector_clamps + other_clamps, what);
    end else begin
      mc_commit_expect(ctrl, dx, dy, dx, dy, other_clamps, {what, " in the companion"});
    end
  endtask

  task automatic test_mc_clamps();
    localparam logic [31:0] MC = 32'h0000_0205;
    localparam logic [31:0] MC_NO_TNR = 32'h0000_0201;
    localparam logic [31:0] TNR_NO_MC = 32'h0000_0005;
    legal_geometry();
    // DX at each end and just inside
    mc_clamp_expect(MC, -129, 0, -128, 0, 1, "DX -129");
    mc_clamp_expect(MC, -128, 0, -128, 0, 0, "DX -128");
    mc_clamp_expect(MC, -127, 0, -127, 0, 0, "DX -127");
    mc_clamp_expect(MC, 127, 0, 127, 0, 0, "DX 127");
    mc_clamp_expect(MC, 128, 0, 128, 0, 0, "DX 128");
    mc_clamp_expect(MC, 129, 0, 128, 0, 1, "DX 129");
    mc_clamp_expect(MC, -256, 0, -128, 0, 1, "DX -256");
    mc_clamp_expect(MC, 255, 0, 128, 0, 1, "DX 255");
    // DY at each end and just inside
    mc_clamp_expect(MC, 0, -33, 0, -32, 1, "DY -33");
    mc_clamp_expect(MC, 0, -32, 0, -32, 0, "DY -32");
    mc_clamp_expect(MC, 0, -31, 0, -31, 0, "DY -31");
    mc_clamp_expect(MC, 0, 31, 0, 31, 0, "DY 31");
    mc_clamp_expect(MC, 0, 32, 0, 32, 0, "DY 32");
    mc_clamp_expect(MC, 0, 33, 0, 32, 1, "DY 33");
    mc_clamp_expect(MC, 0, -64, 0, -32, 1, "DY -64");
    mc_clamp_expect(MC, 0, 63, 0, 32, 1, "DY 63");
    // both fields, each counted on its own
    mc_clamp_expect(MC, -129, 33, -128, 32, 2, "DX -129 and DY 33");
    mc_clamp_expect(MC, 255, -64, 128, -32, 2, "DX 255 and DY -64");
    mc_clamp_expect(MC, 128, -33, 128, -32, 1, "DX 128 and DY -33");
    mc_clamp_expect(MC, -200, 32, -128, 32, 1, "DX -200 and DY 32");
    hit("mc_clamps");
    // MC and TNR_EN decide, whatever the other CTRL bits
    mc_clamp_expect(32'h0000_0204, 200, -40, 128, -32, 0, "MC and TNR_EN with ENABLE 0, counted by none");
    mc_clamp_expect(32'h0000_0285, 200, -40, 128, -32, 2, "MC in a split frame");
    mc_clamp_expect(32'h0000_0207, -200, 40, -128, 32, 2, "MC in a forced linear frame");
    mc_clamp_expect(32'h0000_0305, -256, 63, -128, 32, 2, "MC in a compressed frame");
    // no clamp without MC or without TNR_EN
    mc_commit_expect(TNR_NO_MC, 255, -64, 255, -64, 0, "TNR_EN without MC");
    mc_commit_expect(TNR_NO_MC, -256, 63, -256, 63, 0, "TNR_EN without MC, other ends");
    mc_commit_expect(MC_NO_TNR, 255, -64, 255, -64, 0, "MC without TNR_EN");
    mc_commit_expect(MC_NO_TNR, -129, 33, -129, 33, 0, "MC without TNR_EN, just outside");
    mc_commit_expect(32'h0000_0200, -256, 63, -256, 63, 0, "MC alone");
    mc_commit_expect(32'h0, 129, -33, 129, -33, 0, "CTRL 0");
    hit("mc_no_clamp");

    // eight clamps in one commit: WIDTH, HEIGHT, STAGGER, RATIO, STAGGER_VS, RATIO_VS, DX, DY
    apb_write(MSA_REG_WIDTH, 32'd4095);
    apb_write(MSA_REG_HEIGHT, 32'd4095);
    apb_write(MSA_REG_STAGGER, 32'd0);
    apb_write(MSA_REG_STAGGER_VS, 32'd0);
    apb_write(MSA_REG_RATIO, 32'h0000);
    apb_write(MSA_REG_RATIO_VS, 32'hFFFF);
    for (int round = 0; round < 2; round++) begin
      mc_clamp_expect(32'h0000_0225, -256, 63, -128, 32, 2, "eight clamps", 6);
      expect_equal(cfg_frame.width, 3840, "eight clamps WIDTH");
      expect_equal(cfg_frame.height, 4094, "eight clamps HEIGHT");
      expect_equal(cfg_frame.stagger, 1, "eight clamps STAGGER");
      expect_equal(cfg_frame.ratio, 16'h0080, "eight clamps RATIO");
      expect_equal(cfg_frame.stagger_vs, 1, "eight clamps STAGGER_VS");
      expect_equal(cfg_frame.ratio_vs, 16'h8000, "eight clamps RATIO_VS");
      expect_equal(cfg_frame.triple, 1, "eight clamps TRIPLE");
    end
    hit("mc_eight_clamps");

    legal_geometry();
    apb_write(MSA_REG_STAGGER_VS, 32'd8);
    apb_write(MSA_REG_RATIO_VS, 32'h8000);
    apb_write(MSA_REG_CTRL, 32'h0);
    apb_write(MSA_REG_MC_VEC, 32'h0);
    pulse_commit();
    pulse_pipe_load();
  endtask

  // REF_BASE_B is part of the reference key, CTRL.MC and MC_VEC are not
  task automatic test_mc_key();
    legal_geometry();
    apb_write(MSA_REG_CTRL, 32'h0000_0005);
    pulse_commit();
    pulse_pipe_load();
    pulse_commit();
    pulse_pipe_load();
    idle(1);
    expect_equal(ref_key_same, 1, "same key before REF_BASE_B changes");
    apb_write(MSA_REG_REF_BASE_B, 32'h0010_0000);
    load_expect_key(0, "REF_BASE_B changed");
    load_expect_key(1, "REF_BASE_B kept");
    apb_write(MSA_REG_REF_BASE_B, 32'h0010_00FF);
    load_expect_key(1, "REF_BASE_B low byte written");
    apb_write(MSA_REG_REF_BASE_B, 32'h8010_0000);
    load_expect_key(0, "REF_BASE_B bit 31 changed");
    apb_write(MSA_REG_REF_BASE_B, 32'h8010_0100);
    load_expect_key(0, "REF_BASE_B bit 8 changed");
    load_expect_key(1, "REF_BASE_B kept again");
    hit("mc_key_ref_base_b");
    apb_write(MSA_REG_CTRL, 32'h0000_0205);
    load_expect_key(1, "MC set");
    apb_write(MSA_REG_MC_VEC, mc_word(100, -20));
    load_expect_key(1, "MC_VEC changed");
    apb_write(MSA_REG_MC_VEC, mc_word(-256, 63));
    load_expect_key(1, "MC_VEC changed and clamped");
    apb_write(MSA_REG_CTRL, 32'h0000_0005);
    load_expect_key(1, "MC cleared");
    apb_write(MSA_REG_MC_VEC, 32'h0);
    load_expect_key(1, "MC_VEC cleared");
    apb_write(MSA_REG_CTRL, 32'h0000_0205);
    apb_write(MSA_REG_MC_VEC, mc_word(1, 1));
    apb_write(MSA_REG_REF_BASE_B, 32'h0);
    load_expect_key(0, "REF_BASE_B changed with MC and MC_VEC");
    hit("mc_key_vector");
    apb_write(MSA_REG_CTRL, 32'h0);
    apb_write(MSA_REG_MC_VEC, 32'h0);
    pulse_commit();
    pulse_pipe_load();
  endtask

  // STATUS.BUF adds 0x100 to every STATUS value in the front variant and reads 0 in the companion
  task automatic test_mc_status();
    logic [31:0] buffer;
    buffer = FRONT ? 32'h100 : 32'h0;
    status = '0;
    status.ref_buffer = 1'b1;
    read_expect(MSA_REG_STATUS, buffer, "STATUS.BUF alone");
    status.blanking = 1'b1;
    read_expect(MSA_REG_STATUS, buffer | 32'h04, "STATUS.BUF in blanking");
    status.blanking     = 1'b0;
    status.input_active = 1'b1;
    status.head_active  = 1'b1;
    read_expect(MSA_REG_STATUS, buffer | 32'h03, "STATUS.BUF with a frame in the input and head");
    status.ref_valid = 1'b1;
    status.triple    = 1'b1;
    read_expect(MSA_REG_STATUS, buffer | 32'h53, "STATUS.BUF with REF_VALID and TRIPLE");
    status.ref_buffer = 1'b0;
    read_expect(MSA_REG_STATUS, 32'h53, "STATUS.BUF clear");
    status = '0;
    read_expect(MSA_REG_STATUS, 32'h0, "STATUS clear");
    hit("mc_status");
  endtask

  task automatic test_events();
    msa_events_t        value;
    logic        [31:0] data;
    logic               error;
    apb_write(MSA_REG_EVENT, '1);
    apb_write(MSA_REG_IRQ_ENABLE, 32'h0001_FFFF);
    idle(2);
    expect_equal(irq, 0, "irq with no event");
    value = '0;
    value.frame_bad = 1'b1;
    @(negedge clk);
    events = value;
    @(negedge clk);
    events = '0;
    expect_equal(irq, 0, "irq in the clock after the event edge");
    @(negedge clk);
    expect_equal(irq, 1, "irq one clock after the event bit");
    hit("irq_timing");
    // a clear and a new event in the clock the write completes leave the bit set
    hook_events = value;
    hook_clock  = 2;
    hook_armed  = 1'b1;
    apb_write(MSA_REG_EVENT, 32'h1 << MSA_EV_FRAME_BAD);
    apb_read(MSA_REG_EVENT, data, error);
    expect_equal(data[MSA_EV_FRAME_BAD], 1, "EVENT set wins over clear");
    // an event in the first access clock is cleared by the write
    hook_clock = 1;
    hook_armed = 1'b1;
    apb_write(MSA_REG_EVENT, 32'h1 << MSA_EV_FRAME_BAD);
    apb_read(MSA_REG_EVENT, data, error);
    expect_equal(data[MSA_EV_FRAME_BAD], 0, "EVENT in the first access clock cleared");
    pulse_events(value);
    apb_write(MSA_REG_EVENT, 32'h1 << MSA_EV_FRAME_BAD);
    apb_read(MSA_REG_EVENT, data, error);
    expect_equal(data[MSA_EV_FRAME_BAD], 0, "EVENT cleared");
    idle(2);
    expect_equal(irq, 0, "irq after clear");
    hit("w1c_race");
    // every event source
    for (int bit_index = 0; bit_index < $bits(msa_events_t); bit_index++) begin
      pulse_events(msa_events_t'(1) << bit_index);
    end
    apb_read(MSA_REG_EVENT, data, error);
    apb_read(MSA_REG_IRQ_STATUS, data, error);
    apb_write(MSA_REG_IRQ_ENABLE, 32'h0000_0004);
    apb_write(MSA_REG_EVENT, '1);
    apb_write(MSA_REG_IRQ_ENABLE, 0);
  endtask

  task automatic test_counters();
    msa_events_t        value;
    logic        [31:0] data;
    logic               error;
    logic        [12:0] addr;
    for (int index = 0; index < COUNTERS; index++) apb_write(13'h300 + 13'(4 * index), 0);
    value = '0;
    value.order_err = 1'b1;
    pulse_events(value);
    pulse_events(value);
    addr = 13'h300 + 13'(4 * MSA_CNT_ORDER);
    read_expect(addr, 2, "order counter");
    // a read returns the count of its first access clock, before any increment in that clock
    hook_events = value;
    hook_clock  = 1;
    hook_armed  = 1'b1;
    apb_read(addr, data, error);
    expect_equal(data, 2, "counter read with an increment in the first access clock");
    read_expect(addr, 3, "counter after increment");
    hook_clock = 2;
    hook_armed = 1'b1;
    apb_read(addr, data, error);
    expect_equal(data, 3, "counter read with an increment in the completing clock");
    hook_clock = 0;
    hook_armed = 1'b1;
    apb_read(addr, data, error);
    expect_equal(data, 5, "counter read with an increment in the setup clock");
    hit("counter_read_race");
    // a clear in the clock the write completes leaves that clock's increment
    value = '0;
    value.lbuf_sec = 4'd5;
    hook_events = value;
    hook_clock = 2;
    hook_armed = 1'b1;
    apb_write(13'h300 + 13'(4 * MSA_CNT_LBUF_SEC), 32'hFFFF_FFFF);
    read_expect(13'h300 + 13'(4 * MSA_CNT_LBUF_SEC), 5, "counter clear with increment");
    hook_clock = 1;
    hook_armed = 1'b1;
    apb_write(13'h300 + 13'(4 * MSA_CNT_LBUF_SEC), 32'h0, 4'h0);
    read_expect(13'h300 + 13'(4 * MSA_CNT_LBUF_SEC), 0,
                "clear after an increment in the first access clock");
    hit("counter_clear_race");
    // ecc counts add
    value = '0;
    value.stg_sec = 2'd3;
    value.stg_ded = 2'd2;
    value.lbuf_ded = 4'd9;
    pulse_events(value);
    read_expect(13'h300 + 13'(4 * MSA_CNT_STG_SEC), 3, "stagger corrected count");
    read_expect(13'h300 + 13'(4 * MSA_CNT_STG_DED), 2, "stagger uncorrectable count");
    read_expect(13'h300 + 13'(4 * MSA_CNT_LBUF_DED), 9, "line buffer uncorrectable count");
    // saturation
    value = '0;
    value.lbuf_sec = 4'd15;
    value.frame_done = 1'b1;
    @(negedge clk);
    events = value;
    repeat (4400) @(negedge clk);
    events = '0;
    read_expect(13'h300 + 13'(4 * MSA_CNT_LBUF_SEC), 32'hFFFF, "saturated counter");
    read_expect(13'h300 + 13'(4 * MSA_CNT_FRAME), 32'd4400, "frame counter below saturation");
    pulse_events(value);
    read_expect(13'h300 + 13'(4 * MSA_CNT_LBUF_SEC), 32'hFFFF, "saturated counter stays");
    apb_write(13'h300 + 13'(4 * MSA_CNT_LBUF_SEC), 0);
    read_expect(13'h300 + 13'(4 * MSA_CNT_LBUF_SEC), 0, "counter cleared");
    hit("counter_saturation");
  endtask

  task automatic test_inject();
    logic [31:0] data;
    logic        error;
    apb_write(MSA_REG_ECC_INJECT, 32'h5);
    idle(1);
    expect_equal(inject.stg_single, 1, "STG_SINGLE armed");
    expect_equal(inject.lbuf_single, 1, "LBUF_SINGLE armed");
    expect_equal(inject.stg_double, 0, "STG_DOUBLE not armed");
    apb_write(MSA_REG_ECC_INJECT, 32'h0);
    read_expect(MSA_REG_ECC_INJECT, 32'h5, "writing 0 keeps armed bits");
    @(negedge clk);
    inject_ack = 6'b100000;
    @(negedge clk);
    inject_ack = 6'b000000;
    read_expect(MSA_REG_ECC_INJECT, 32'h4, "STG_SINGLE cleared by its acknowledge");
    // an arm in the clock of an acknowledge stays armed
    hook_ack   = 6'b001000;
    hook_clock = 2;
    hook_armed = 1'b1;
    apb_write(MSA_REG_ECC_INJECT, 32'h4);
    read_expect(MSA_REG_ECC_INJECT, 32'h4, "arm wins over acknowledge");
    @(negedge clk);
    inject_ack = 6'b001000;
    @(negedge clk);
    inject_ack = 6'b000000;
    read_expect(MSA_REG_ECC_INJECT, 32'h0, "LBUF_SINGLE cleared");
    apb_write(MSA_REG_ECC_INJECT, 32'hA);
    @(negedge clk);
    inject_ack = 6'b010100;
    @(negedge clk);
    inject_ack = 6'b000000;
    read_expect(MSA_REG_ECC_INJECT, 32'h0, "double bits cleared");
    // very-short line buffer bits, each cleared by its own acknowledge
    apb_write(MSA_REG_ECC_INJECT, 32'h30);
    idle(1);
    expect_equal(inject.lbuf_vs_single, 1, "LBUF_VS_SINGLE armed");
    expect_equal(inject.lbuf_vs_double, 1, "LBUF_VS_DOUBLE armed");
    expect_equal(inject.lbuf_single, 0, "LBUF_SINGLE not armed by bit 4");
    @(negedge clk);
    inject_ack = 6'b000001;
    @(negedge clk);
    inject_ack = 6'b000000;
    read_expect(MSA_REG_ECC_INJECT, 32'h10, "LBUF_VS_DOUBLE cleared by its acknowledge");
    @(negedge clk);
    inject_ack = 6'b000010;
    @(negedge clk);
    inject_ack = 6'b000000;
    read_expect(MSA_REG_ECC_INJECT, 32'h0, "LBUF_VS_SINGLE cleared by its acknowledge");
    apb_write(MSA_REG_ECC_INJECT, 32'hFFFF_FFC0);
    read_expect(MSA_REG_ECC_INJECT, 32'h0, "bits above 5 ignored");
    hit("inject_vshort");
    hit("inject");
  endtask

  task automatic test_qchannel();
    bit accepted;
    logic [31:0] data;
    logic error;
    msa_events_t value;
    apb_write(MSA_REG_EVENT, '1);
    // accept between frames
    quiescent = 1'b1;
    idle(2);
    q_request(accepted);
    expect_equal(accepted, 1, "request between frames accepted");
    idle(3);
    expect_equal(stopped, 1, "stopped");
    hit("q_accept");
    // an access while stopped waits for the exit
    fork
      begin
        read_expect(MSA_REG_STATUS, 32'h0, "STATUS read across the stopped state");
      end
      begin
        repeat (10) @(posedge clk);
        if (!qactive) fail("qactive low with PSEL high");
        q_release();
      end
    join
    if (last_wait_cycles < 8) fail("access completed while stopped");
    hit("q_access_stopped");
    // a write while stopped
    q_request(accepted);
    expect_equal(accepted, 1, "second request accepted");
    fork
      apb_write(MSA_REG_LEAN_LEVEL, 32'h1234);
      begin
        repeat (6) @(posedge clk);
        q_release();
      end
    join
    read_expect(MSA_REG_LEAN_LEVEL, 32'h1234, "write completed after exit");
    // deny mid-frame
    quiescent = 1'b0;
    idle(2);
    q_request(accepted);
    expect_equal(accepted, 0, "request mid-frame denied");
    idle(3);
    expect_equal(qdeny, 1, "qdeny held while qreqn low");
    q_release();
    apb_read(MSA_REG_EVENT, data, error);
    expect_equal(data[MSA_EV_Q_DENY], 1, "Q_DENY event");
    apb_write(MSA_REG_EVENT, 32'h1 << MSA_EV_Q_DENY);
    hit("q_deny_frame");
    // deny during an apb transfer
    quiescent   = 1'b1;
    stats_stall = 1'b1;
    fork
      begin
        apb_read(13'h1010, data, error);
        expect_equal(error, 0, "window read during a denied request");
      end
      begin
        idle(2);
        q_request(accepted);
        expect_equal(accepted, 0, "request during an APB transfer denied");
        @(negedge clk);
        stats_stall = 1'b0;
        q_release();
      end
    join
    hit("q_deny_apb");
    // deny with a sensor beat
    @(negedge clk);
    s_axis_tvalid = 1'b1;
    q_request(accepted);
    expect_equal(accepted, 0, "request with TVALID denied");
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    q_release();
    apb_read(MSA_REG_EVENT, data, error);
    expect_equal(data[MSA_EV_Q_DENY], 1, "Q_DENY event");
    hit("q_deny_stream");
    // events seen while stopped are still captured
    q_request(accepted);
    value = '0;
    value.frame_bad = 1'b1;
    pulse_events(value);
    q_release();
    apb_write(MSA_REG_EVENT, '1);
  endtask

  task automatic test_resets();
    logic     [31:0] data;
    logic            error;
    msa_cfg_t        frame_before;
    bit              stop_traffic;
    // register reset alone in mid-traffic
    program_frame(32'h1F, 32'h0300);
    pulse_commit();
    pulse_pipe_load();
    apb_write(MSA_REG_IRQ_ENABLE, 32'hFFFF);
    frame_before = cfg_frame;
    stop_traffic = 1'b0;
    fork
      begin
        for (int index = 0; index < 12; index++) begin
          apb_write(MSA_REG_MOT_A0 + 13'(4 * (index % 4)), $urandom);
        end
      end
      begin
        idle(7);
        reset_pulse(1'b1, 1'b0, 6);
      end
      begin
        while (!stop_traffic) begin
          pulse_events(msa_events_t'($urandom));
        end
      end
      begin
        idle(30);
        stop_traffic = 1'b1;
      end
    join
    wait_released();
    expect_equal(cfg_frame == frame_before, 1, "frame set kept through the register reset");
    expect_equal(cfg_pending.enable, 0, "pending ENABLE after the register reset");
    pulse_commit();
    idle(1);
    expect_equal(cfg_frame.enable, 0, "commit after the register reset takes ENABLE 0");
    hit("apb_reset_alone");

    // core reset alone in mid-traffic
    program_frame(32'h1F, 32'h0600);
    pulse_commit();
    stop_traffic = 1'b0;
    fork
      begin
        for (int index = 0; index < 16; index++) begin
          apb_read(index % 2 ? MSA_REG_STATUS : MSA_REG_RATIO, data, error);
        end
      end
      begin
        idle(5);
        reset_pulse(1'b0, 1'b1, 8);
      end
      begin
        while (!stop_traffic) begin
          pulse_events(msa_events_t'($urandom));
        end
      end
      begin
        idle(30);
        stop_traffic = 1'b1;
      end
    join
    wait_released();
    read_expect(MSA_REG_RATIO, 32'h0600, "pending set kept through the core reset");
    expect_equal(cfg_frame.ratio, 16'h0800, "frame set reset by the core reset");
    hit("core_reset_alone");

    // STATUS and window in core reset
    @(negedge clk);
    aresetn = 1'b0;
    idle(4);
    read_expect_error(MSA_REG_STATUS, "STATUS in core reset");
    write_expect_error(MSA_REG_STATUS, "STATUS write in core reset");
    read_expect_error(13'h1100, "window read in core reset");
    read_expect(MSA_REG_IRQ_ENABLE, 32'h0, "other registers work in core reset");
    apb_write(MSA_REG_IRQ_ENABLE, 32'h0000_1234);
    read_expect(MSA_REG_IRQ_ENABLE, 32'h0000_1234, "IRQ_ENABLE written in core reset");
    // an access whose access phase is the first clock after the core reset ends
    @(negedge clk);
    aresetn = 1'b1;
    @(negedge clk);
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.paddr   = MSA_REG_STATUS;
    apb_req.pwrite  = 1'b0;
    apb_req.pstrb   = '0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    @(posedge clk);
    expect_equal(core_rst_n, 1, "core reset released for the access");
    expect_equal(apb_rsp.pready, 0, "PREADY in the first access clock");
    @(posedge clk);
    expect_equal(apb_rsp.pready, 1, "STATUS access sampled in the first clock after the core reset");
    expect_equal(apb_rsp.pslverr, 0, "STATUS PSLVERR in the first clock after the core reset");
    expect_equal(apb_rsp.prdata, status_word(), "STATUS data in the first clock after the core reset");
    @(negedge clk);
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
    hit("core_reset_first_access");

    // a window read waiting when the core reset asserts
    stats_stall = 1'b1;
    fork
      begin
        read_expect_error(13'h1204, "waiting window read at core reset");
      end
      begin
        idle(5);
        reset_pulse(1'b0, 1'b1, 6);
      end
    join
    stats_stall = 1'b0;
    wait_released();
    hit("window_wait_core_reset");

    // a transfer held through the register reset completes in the first clock after it
    @(negedge clk);
    presetn = 1'b0;
    idle(4);
    fork
      begin
        apb_write(MSA_REG_LEAN_LEVEL, 32'h4321);
      end
      begin
        idle(6);
        presetn = 1'b1;
      end
    join
    read_expect(MSA_REG_LEAN_LEVEL, 32'h4321, "write held through the register reset");
    // an access in the first clock after the register reset ends
    @(negedge clk);
    presetn = 1'b0;
    idle(5);
    presetn = 1'b1;
    while (!apb_rst_n) @(posedge clk);
    read_expect(MSA_REG_RATIO, 32'h0800, "access in the first clock after the register reset");
    hit("apb_reset_first_access");

    // event captures stop while the core enters reset
    apb_write(MSA_REG_EVENT, '1);
    apb_write(MSA_REG_IRQ_ENABLE, 32'hFFFF);
    for (int index = 0; index < COUNTERS; index++) apb_write(13'h300 + 13'(4 * index), 0);
    apb_write(MSA_REG_ECC_INJECT, 32'hF);
    @(negedge clk);
    aresetn = 1'b0;
    idle(2);
    expect_equal({core_rst_early_n, core_rst_n}, 2'b01, "core reset entering");
    events = '1;
    inject_ack = '1;
    idle(6);
    events = '0;
    inject_ack = '0;
    aresetn = 1'b1;
    wait_released();
    read_expect(MSA_REG_EVENT, 32'h0, "no event captured while the core enters reset");
    read_expect(MSA_REG_ECC_INJECT, 32'hF, "no acknowledge taken while the core enters reset");
    apb_write(MSA_REG_IRQ_ENABLE, 32'h0);
    for (int index = 0; index < COUNTERS; index++) begin
      read_expect(13'h300 + 13'(4 * index), 0, "no count while the core enters reset");
    end
    hit("capture_blocked");
  endtask

  // Q_DENY across resets
  task automatic deny_expect_event(input bit expected, input string what);
    logic [31:0] data;
    logic        error;
    apb_read(MSA_REG_EVENT, data, error);
    expect_equal(error, 0, {what, ": EVENT PSLVERR"});
    expect_equal(data, expected ? 32'h1 << MSA_EV_Q_DENY : 32'h0, {what, ": EVENT"});
  endtask

  task automatic test_reset_deny();
    bit       accepted;
    bit [1:0] reset_state;
    bit [1:0] decision_state;

    // a request in a core reset is denied and raises Q_DENY and irq
    apb_write(MSA_REG_EVENT, '1);
    apb_write(MSA_REG_IRQ_ENABLE, 32'h1 << MSA_EV_Q_DENY);
    for (int index = 0; index < COUNTERS; index++) apb_write(13'h300 + 13'(4 * index), 0);
    foreach (DENY_OFFSETS[offset]) begin
      @(negedge clk);
      aresetn = 1'b0;
      quiescent = 1'b0;
      idle(DENY_OFFSETS[offset]);
      expect_equal({core_rst_early_n, core_rst_n}, 2'b00, "core reset held at the request");
      q_request(accepted);
      expect_equal(accepted, 0, "request in a core reset accepted");
      idle(8);
      deny_expect_event(1'b1, "denial in a core reset");
      read_expect(MSA_REG_IRQ_STATUS, 32'h1 << MSA_EV_Q_DENY, "IRQ_STATUS after a denial in a core reset");
      expect_equal(irq, 1, "irq after a denial in a core reset");
      q_release();
      @(negedge clk);
      aresetn = 1'b1;
      quiescent = 1'b1;
      wait_released();
      idle(4);
      deny_expect_event(1'b1, "denial in a core reset, after the release");
      expect_equal(irq, 1, "irq after the core reset");
      apb_write(MSA_REG_EVENT, 32'h1 << MSA_EV_Q_DENY);
      idle(2);
      expect_equal(irq, 0, "irq after Q_DENY was cleared");
    end
    hit("deny_core_reset");

    // a denial decided in the clock before the core reset reaches the registers is captured,
    // and the core's own pulses in that clock are not
    @(negedge clk);
    aresetn = 1'b0;
    qreqn = 1'b0;
    quiescent = 1'b0;
    decision_state = '1;
    for (int wait_cycles = 0; wait_cycles < 10 && !qdeny; wait_cycles++) begin
      reset_state = {core_rst_early_n, core_rst_n};
      events = reset_state == 2'b01 ? '1 : '0;
      commit = reset_state == 2'b01;
      @(negedge clk);
      if (qdeny) decision_state = reset_state;
    end
    events = '0;
    commit = 1'b0;
    expect_equal(qdeny, 1, "request in the clock before the core reset denied");
    expect_equal(decision_state, 2'b01, "decision clock in the early copy of the core reset");
    deny_expect_event(1'b1, "denial while the core enters reset");
    for (int index = 0; index < COUNTERS; index++) begin
      read_expect(13'h300 + 13'(4 * index), 0, "no count while the core enters reset");
    end
    q_release();
    @(negedge clk);
    aresetn = 1'b1;
    quiescent = 1'b1;
    wait_released();
    idle(4);
    deny_expect_event(1'b1, "denial while the core entered reset, after the release");
    apb_write(MSA_REG_EVENT, 32'h1 << MSA_EV_Q_DENY);
    hit("deny_core_entering");

    // with presetn alone asserted the denial still raises qdeny, and EVENT stays in reset
    @(negedge clk);
    presetn = 1'b0;
    quiescent = 1'b0;
    idle(6);
    q_request(accepted);
    expect_equal(accepted, 0, "request in a register reset with the core busy accepted");
    idle(4);
    q_release();
    @(negedge clk);
    presetn = 1'b1;
    quiescent = 1'b1;
    wait_released();
    idle(2);
    deny_expect_event(1'b0, "denial in a register reset");
    expect_equal(irq, 0, "irq after a denial in a register reset");
    hit("deny_apb_reset");

    // both pins hold the Q-channel in reset, and presetn released first lets it deny
    @(negedge clk);
    presetn = 1'b0;
    aresetn = 1'b0;
    quiescent = 1'b0;
    idle(4);
    expect_equal(qch_rst_n, 0, "Q-channel reset with both pins low");
    qreqn = 1'b0;
    idle(10);
    expect_equal({qacceptn, qdeny}, 2'b10, "request with both resets asserted answered");
    @(negedge clk);
    presetn = 1'b1;
    while (!apb_rst_n) @(negedge clk);
    for (int wait_cycles = 0; wait_cycles < 10 && !qdeny; wait_cycles++) @(negedge clk);
    expect_equal({core_rst_n, qdeny}, 2'b01, "request after the register reset, core in reset");
    idle(2);
    deny_expect_event(1'b1, "denial after the register reset, core in reset");
    q_release();
    @(negedge clk);
    aresetn = 1'b1;
    quiescent = 1'b1;
    wait_released();
    apb_write(MSA_REG_EVENT, '1);
    apb_write(MSA_REG_IRQ_ENABLE, 0);
    hit("deny_both_resets");
  endtask

  task automatic test_random();
    bit          stop_traffic;
    logic [31:0] data;
    logic        error;
    stop_traffic = 1'b0;
    fork
      begin
        repeat (RANDOM_CYCLES) @(negedge clk);
        stop_traffic = 1'b1;
      end
      begin
        while (!stop_traffic) begin
          int choice;
          logic [12:0] addr;
          choice = $urandom_range(99, 0);
          if (choice < 45) addr = pending_addrs[$urandom_range(pending_addrs.size()-1, 0)];
          else if (choice < 75) addr = mapped_addrs[$urandom_range(mapped_addrs.size()-1, 0)];
          else if (choice < 85) addr = 13'h1000 + 13'($urandom_range(4095, 0));
          else addr = 13'($urandom_range(4095, 0));
          if ($urandom_range(1, 0)) apb_transfer(1'b1, addr, $urandom, 4'($urandom), data, error);
          else apb_read(addr, data, error);
          if ($urandom_range(3, 0) == 0) idle($urandom_range(4, 0));
        end
      end
      begin
        while (!stop_traffic) begin
          @(negedge clk);
          events = ($urandom_range(7, 0) == 0) ? msa_events_t'({$urandom, $urandom}) : '0;
          commit = $urandom_range(40, 0) == 0;
          pipe_load = $urandom_range(40, 0) == 0;
          inject_ack = $urandom_range(6, 0) == 0 ? 6'($urandom) : 6'h0;
          if ($urandom_range(30, 0) == 0) begin
            status = msa_core_status_t'($urandom);
            if (status.split) begin
              status.head_active = 1'b1;
              status.linear = 1'b0;
            end
          end
          if ($urandom_range(20, 0) == 0) stats_stall = $urandom_range(3, 0) == 0;
          if ($urandom_range(5000, 0) == 0) reset_pulse(1'b1, 1'b0, $urandom_range(8, 4));
          if ($urandom_range(5000, 0) == 0) reset_pulse(1'b0, 1'b1, $urandom_range(8, 4));
        end
        events = '0;
        commit = 1'b0;
        pipe_load = 1'b0;
        inject_ack = '0;
        stats_stall = 1'b0;
        status = '0;
      end
    join
    wait_released();
    hit("random");
  endtask

  initial begin
    reg_info_t info;
    bit missing;
    declare("header");
    declare("reset_values");
    declare("access");
    declare("byte_strobes");
    declare("unmapped");
    declare("window_write");
    declare("window_read");
    declare("window_blanking");
    declare("window_blanking_waiting");
    declare("commit");
    declare("commit_hold");
    declare("commit_race");
    declare("clamps");
    declare("triple_clamps");
    declare("triple_status");
    declare("split_reset_values");
    declare("split_read_back");
    declare("split_byte_strobes");
    declare("split_clamps");
    declare("split_status");
    declare("split_run_enables");
    declare("inject_vshort");
    declare("irq_timing");
    declare("w1c_race");
    declare("counter_read_race");
    declare("counter_clear_race");
    declare("counter_saturation");
    declare("inject");
    declare("q_accept");
    declare("q_access_stopped");
    declare("q_deny_frame");
    declare("q_deny_apb");
    declare("q_deny_stream");
    declare("apb_reset_alone");
    declare("core_reset_alone");
    declare("core_reset_first_access");
    declare("window_wait_core_reset");
    declare("apb_reset_first_access");
    declare("capture_blocked");
    declare("deny_core_reset");
    declare("deny_core_entering");
    declare("deny_apb_reset");
    declare("deny_both_resets");
    declare("random");
    declare("wait_state");
    declare("ref_key_same");
    declare("commit_disabled");
    declare("stagger_run_after_reset");
    declare("ref_comp_read_back");
    declare("ref_comp_run_enables");
    declare("ref_comp_key");
    declare("ref_fmt_event");
    declare("mc_reset_values");
    declare("mc_read_back");
    declare("mc_byte_strobes");
    declare("mc_travel");
    declare("mc_resets");
    declare("mc_clamps");
    declare("mc_no_clamp");
    declare("mc_eight_clamps");
    declare("mc_key_ref_base_b");
    declare("mc_key_vector");
    declare("mc_status");

    for (int word = 0; word < WORDS; word++) begin
      info = reg_info(13'(word * 4));
      if (info.kind != KIND_UNMAPPED && info.kind != KIND_WINDOW)
        mapped_addrs.push_back(13'(word * 4));
      if (info.kind == KIND_PENDING) pending_addrs.push_back(13'(word * 4));
    end

    apb_req       = '0;
    commit        = 1'b0;
    pipe_load     = 1'b0;
    events        = '0;
    status        = '0;
    inject_ack    = '0;
    qreqn         = 1'b1;
    s_axis_tvalid = 1'b0;
    quiescent     = 1'b1;

    idle(6);
    presetn = 1'b1;
    aresetn = 1'b1;
    wait_released();
    idle(2);

    test_header();
    test_reset_values();
    test_access();
    reset_pulse(1'b1, 1'b0, 5);
    wait_released();
    test_split_registers();
    test_mc_registers();
    test_errors();
    test_commit();
    test_ref_key();
    test_commit_disabled();
    test_stagger_run();
    test_clamps();
    test_triple_clamps();
    test_triple_status();
    test_split_clamps();
    test_split_status();
    test_ref_comp();
    test_mc_clamps();
    test_mc_key();
    test_mc_status();
    test_events();
    test_ref_fmt_event();
    test_counters();
    test_inject();
    test_qchannel();
    test_resets();
    test_reset_deny();
    test_random();
    idle(4);

    missing = 1'b0;
    foreach (scenario_names[index]) begin
      if (!scenario_hit[scenario_names[index]]) begin
        missing = 1'b1;
        $error("scenario %s did not run", scenario_names[index]);
      end
    end
    $display("checks %0d, completed transfers %0d, window reads %0d, Q accepts %0d, denials %0d",
             checks, completed_transfers, stats_requests, q_accepts, q_denials);
    if (errors == 0 && !missing && q_accepts > 0 && q_denials > 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
