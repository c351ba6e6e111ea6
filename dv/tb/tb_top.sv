module tb;
  import msa_pkg::*;
  import msa_model_pkg::*;
  import msa_tb_pkg::*;

`ifdef MSA_TB_COMPANION
  localparam bit FRONT = 1'b0;
  localparam int unsigned OUT_W = MSA_COMP_OUT_W;
`else
  localparam bit FRONT = 1'b1;
  localparam int unsigned OUT_W = MSA_FRONT_OUT_W;
`endif
  localparam int unsigned HALF_PERIOD = 870;
  localparam longint unsigned DEFAULT_MAX_CYCLES = 4_000_000;

  logic             aclk;
  logic             aresetn;
  logic             powered_up = 1'b0;
  logic             presetn;
  logic [47:0]      s_tdata;
  logic [2:0]       s_tuser;
  logic             s_tlast;
  logic             s_tvalid;
  logic             s_tready;
  logic [OUT_W-1:0] m_tdata;
  logic             m_tuser;
  logic             m_tlast;
  logic             m_tvalid;
  logic             m_tready;
  msa_apb_req_t     apb_req;
  msa_apb_rsp_t     apb_rsp;
  msa_axi_req_t     axi_req;
  msa_axi_rsp_t     axi_rsp;
  logic             qreqn;
  logic             qacceptn;
  logic             qdeny;
  logic             qactive;
  logic             irq;

  // a netlist has no parameters
`ifdef MSA_TB_NETLIST
  `include "tb_gate_dut.svh"
`elsif MSA_TB_COMPANION
  msa_companion_top #(
      .apb_req_t(msa_apb_req_t),
      .apb_rsp_t(msa_apb_rsp_t)
  ) u_dut (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .presetn      (presetn),
      .s_axis_tdata (s_tdata),
      .s_axis_tuser (s_tuser),
      .s_axis_tlast (s_tlast),
      .s_axis_tvalid(s_tvalid),
      .s_axis_tready(s_tready),
      .m_axis_tdata (m_tdata),
      .m_axis_tuser (m_tuser),
      .m_axis_tlast (m_tlast),
      .m_axis_tvalid(m_tvalid),
      .m_axis_tready(m_tready),
      .apb_req_i    (apb_req),
      .apb_rsp_o    (apb_rsp),
      .qreqn        (qreqn),
      .qacceptn     (qacceptn),
      .qdeny        (qdeny),
      .qactive      (qactive),
      .irq          (irq)
  );
  assign axi_req = '0;
`else
  msa_front_top #(
      .apb_req_t(msa_apb_req_t),
      .apb_rsp_t(msa_apb_rsp_t),
      .axi_req_t(msa_axi_req_t),
      .axi_rsp_t(msa_axi_rsp_t)
  ) u_dut (
      .aclk         (aclk),
      .aresetn      (aresetn),
      .presetn      (presetn),
      .s_axis_tdata (s_tdata),
      .s_axis_tuser (s_tuser),
      .s_axis_tlast (s_tlast),
      .s_axis_tvalid(s_tvalid),
      .s_axis_tready(s_tready),
      .m_axis_tdata (m_tdata),
      .m_axis_tuser (m_tuser),
      .m_axis_tlast (m_tlast),
      .m_axis_tvalid(m_tvalid),
      .m_axis_tready(m_tready),
      .apb_req_i    (apb_req),
      .apb_rsp_o    (apb_rsp),
      .axi_req_o    (axi_req),
      .axi_rsp_i    (axi_rsp),
      .qreqn        (qreqn),
      .qacceptn     (qacceptn),
      .qdeny        (qdeny),
      .qactive      (qactive),
      .irq          (irq)
  );
`endif

  msa_sensor_bfm u_sensor (
      .clk   (aclk),
      .tdata (s_tdata),
      .tuser (s_tuser),
      .tlast (s_tlast),
      .tvalid(s_tvalid),
      .tready(s_tready)
  );

  msa_stream_sink #(
      .DATA_W(OUT_W)
  ) u_sink (
      .clk   (aclk),
      .rst_n (aresetn & powered_up),
      .tdata (m_tdata),
      .tuser (m_tuser),
      .tlast (m_tlast),
      .tvalid(m_tvalid),
      .tready(m_tready)
  );

  msa_apb_bfm u_apb (
      .clk(aclk),
      .req(apb_req),
      .rsp(apb_rsp)
  );

  msa_axi_mem u_mem (
      .clk  (aclk),
      .rst_n(aresetn & powered_up),
      .req  (axi_req),
      .rsp  (axi_rsp)
  );

  // power monitors, left out of a netlist, which has none of these modules
`ifndef MSA_TB_NETLIST
  bind msa_ram_sp msa_ram_sp_mon u_power_mon (
      .clk  (clk),
      .sleep(sleep),
      .ce   (ce)
  );
  bind msa_ram_1r1w msa_ram_1r1w_mon u_power_mon (
      .clk  (clk),
      .sleep(sleep),
      .re   (re),
      .we   (we)
  );
  bind msa_clk_gate msa_clk_gate_mon u_power_mon (
      .clk(clk),
      .en (en)
  );
  // vector logic of motion compensation
  bind msa_refdma_mc msa_enable_mon u_vector_mon (
      .clk(tb.aclk),
      .en (vector_en)
  );
`endif

  // clock, cycle count and watchdog
  longint unsigned max_cycles;

  initial begin
    aclk = 1'b0;
    forever #(HALF_PERIOD) aclk = ~aclk;
  end

  always @(posedge aclk) begin
    cycle <= cycle + 1;
    if (cycle == max_cycles) begin
      tb_error($sformatf("watchdog: test still running after %0d clocks", max_cycles));
      finish_test();
    end
  end

  // reset and stop rules at the ports
  int core_reset_edges;
  int apb_reset_edges;

  always @(posedge aclk) begin
    core_reset_edges <= aresetn ? 0 : core_reset_edges + 1;
    apb_reset_edges <= presetn ? 0 : apb_reset_edges + 1;
    if (!aresetn && core_reset_edges >= 3) begin
      if (s_tready !== 1'b0) tb_error("TREADY high while aresetn is asserted");
      if (m_tvalid !== 1'b0) tb_error("output TVALID high while aresetn is asserted");
      if (FRONT && (axi_req.ar_valid !== 1'b0 || axi_req.aw_valid !== 1'b0 || axi_req.w_valid !== 1'b0 ||
                    axi_req.r_ready !== 1'b0 || axi_req.b_ready !== 1'b0))
        tb_error("AXI VALID or READY high while aresetn is asserted");
    end
    if (!presetn && apb_reset_edges >= 3 && apb_req.psel && apb_req.penable && apb_rsp.pready === 1'b1)
      tb_error("APB transfer completed while presetn is asserted");
    if (powered_up && aresetn && core_reset_edges == 0 && qacceptn === 1'b0 && qreqn === 1'b0 &&
        s_tready === 1'b1)
      tb_error("TREADY high while the Q-channel is stopped");
    // before the first reset the outputs are undefined
    if (powered_up && qacceptn === 1'b0 && qdeny === 1'b1)
      tb_error("QACCEPTn low and QDENY high together");
  end

  // qactive follows a sensor beat or an APB select within one clock
  logic wake_request_prev;
  always @(posedge aclk) begin
    wake_request_prev <= s_tvalid || apb_req.psel;
    if (aresetn && presetn && core_reset_edges == 0 && wake_request_prev && (s_tvalid || apb_req.psel) &&
        qactive !== 1'b1)
      tb_error("QACTIVE low while TVALID or PSEL has been high for two clocks");
  end

  // q-channel trace for debugging, +trace_q
  bit trace_q;
  initial trace_q = $test$plusargs("trace_q");
  always @(posedge aclk)
    if (trace_q && (qreqn !== $past(qreqn) || qacceptn !== $past(qacceptn) || qdeny !== $past(qdeny) ||
                    qactive !== $past(qactive) || s_tready !== $past(s_tready)))
      $display("cycle %0d: qreqn %b qacceptn %b qdeny %b qactive %b tready %b tvalid %b psel %b pready %b", cycle,
               qreqn, qacceptn, qdeny, qactive, s_tready, s_tvalid, apb_req.psel, apb_rsp.pready);

  // frame end for the power figures: the last beat of the frame, and in the front variant every write
  // response returned
  int power_sizes[$];
  int power_out_count;
  int power_out_total;
  bit power_frame_open;
  bit power_end_pending;
  event power_frame_end;
  int power_awake_grace;
  longint unsigned power_last_response = 0;

  // the tracker takes a write response two clocks after its handshake (specification, Flow
  // control), and the frame ends once it has
  localparam int RESPONSE_CLOCKS = 2;

  always @(posedge aclk) begin
    if (m_tvalid && m_tready && power_sizes.size() != 0 && m_tuser) begin
      power_out_total = power_sizes.pop_front();
      power_out_count = 0;
      power_frame_open = 1;
    end
    if (m_tvalid && m_tready && power_frame_open) begin
      power_out_count++;
      if (power_out_count == power_out_total) begin
        power_frame_open = 0;
        power_end_pending = 1;
      end
    end
    if (axi_req.b_ready && axi_rsp.b_valid) power_last_response = cycle;
    if (power_end_pending && axi_writes_outstanding == 0 &&
        cycle >= power_last_response + RESPONSE_CLOCKS) begin
      power_end_pending = 0;
      power_in_blanking <= 1'b1;
      power_awake_grace = 8;
      $display("frame end at cycle %0d, blanking starts", cycle);
      ->power_frame_end;
    end
    // blanking ends with the start of frame beat, taken at this edge
    if (s_tvalid && s_tuser[0]) power_in_blanking <= 1'b0;
    if (power_in_blanking) begin
      if (power_awake_grace > 0) power_awake_grace--;
      else foreach (power_asleep_now[i]) if (power_kind[i] != POWER_CLK_GATE && !power_asleep_now[i]) power_blank_awake[i]++;
    end
  end

  // output beats of the frame in progress, and the reference pixels written since its start
  always @(posedge aclk) begin
    if (m_tvalid && m_tready && aresetn) begin
      if (m_tuser) begin
        out_frame_beats = 1;
        axi_w_pixels_at_sof = axi_w_pixels;
      end else out_frame_beats++;
    end
    if (s_tvalid && s_tuser[0]) axi_quiet = 0;
  end

  // infrastructure tasks

  task automatic reset_all();
    aresetn = 1'b0;
    presetn = 1'b0;
    qreqn = 1'b1;
    repeat (8) @(posedge aclk);
    aresetn <= 1'b1;
    presetn <= 1'b1;
    repeat (4) @(posedge aclk);
  endtask

  bit test_done;

  task automatic finish_test();
    if (FRONT && axi_requests != 0 && !axi_traffic_expected)
      tb_error($sformatf("AXI master issued requests in %0d clocks with the temporal filter off", axi_requests));
    $display("checks %0d, errors %0d, input beats %0d (lost %0d), output beats %0d, clocks %0d", checks, errors,
             in_beats, in_lost, out_beats.size(), cycle);
    if (errors == 0 && checks != 0 && test_done) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("test failed with %0d errors", errors);
    end
    $finish;
  endtask

  task automatic write_cfg(msa_cfg_t cfg);
    int unsigned addr[$];
    int unsigned data[$];
    cfg_regs(cfg, addr, data);
    foreach (addr[i]) u_apb.write(13'(addr[i]), data[i]);
  endtask

  task automatic check_pending(msa_cfg_t cfg);
    int unsigned addr[$];
    int unsigned data[$];
    cfg_regs(cfg, addr, data);
    foreach (addr[i]) u_apb.read_expect(13'(addr[i]), data[i]);
  endtask

  task automatic read_reg(logic [12:0] addr, output logic [31:0] data);
    u_apb.read(addr, data);
  endtask

  task automatic read_counter(msa_counter_e counter, output int unsigned value);
    logic [31:0] data;
    u_apb.read(MSA_REG_CNT0 + 13'(4 * int'(counter)), data);
    value = data;
  endtask

  task automatic clear_counters();
    for (int n = 0; n < MSA_NUM_COUNTERS; n++) u_apb.write(MSA_REG_CNT0 + 13'(4 * n), 32'h0);
  endtask

  task automatic clear_events();
    u_apb.write(MSA_REG_EVENT, 32'h1_FFFF);
  endtask

  task automatic expect_counter(msa_counter_e counter, int unsigned low, int unsigned high = 32'hFFFF);
    int unsigned value;
    read_counter(counter, value);
    tb_check(value >= low && value <= high, $sformatf("counter %s is %0d, expected %0d to %0d", counter.name(),
                                                      value, low, high));
  endtask

  // events that must be set and events that must be clear
  task automatic expect_events(logic [31:0] set_mask, logic [31:0] clear_mask);
    logic [31:0] value;
    u_apb.read(MSA_REG_EVENT, value);
    tb_check((value & set_mask) == set_mask && (value & clear_mask) == 0,
             $sformatf("EVENT is %04h, expected bits %04h set and %04h clear", value, set_mask, clear_mask));
  endtask

  function automatic logic [31:0] event_bit(msa_event_e ev);
    return 32'h1 << int'(ev);
  endfunction

  localparam logic [31:0] ERROR_EVENTS = 32'h0FF8 | 32'h1000;

  // default configuration of the directed tests: plain decode, a clip ramp inside the code range
  function automatic msa_cfg_t base_cfg(int width, int height, int stagger);
    msa_cfg_t cfg = msa_model_default_cfg();
    cfg.enable = 1;
    cfg.motion_en = 1;
    cfg.width = 12'(width);
    cfg.height = 12'(height);
    cfg.stagger = 6'(stagger);
    cfg.ratio = 16'h0800;
    cfg.clip_lo = 16'd40000;
    cfg.clip_hi = 16'd56384;
    cfg.clip_gain = 16'd1;
    cfg.clip_shift = 5'd6;
    for (int ch = 0; ch < 4; ch++) begin
      cfg.mot_a[ch] = 24'h00_1100;
      cfg.mot_b[ch] = 32'd1000;
    end
    cfg.mot_gain.offset = 12'sd16;
    cfg.mot_gain.gain = 8'd8;
    cfg.mot_gain.shift = 4'd3;
    // companion output curve: one octave per 256 codes
    cfg.enc_nseg = 5'd16;
    for (int k = 0; k < 16; k++) begin
      cfg.enc[k].start_code = 12'(256 * k);
      cfg.enc[k].start_value = (k == 0) ? 24'd0 : 24'(128 << k);
      cfg.enc[k].shift = (k == 0) ? 5'd0 : 5'(k - 1);
    end
    return cfg;
  endfunction

  // line slot long enough for one output row at the sink's ready rate
  function automatic int slot_for(int width);
    return (width * 5) / 4 + 96;
  endfunction

  function automatic msa_frame make_frame(string name, msa_cfg_t pending, msa_scene_e scene);
    msa_frame f = new(name, pending);
    fill_scene(f, scene);
    build_lines(f, slot_for(f.width), 4, 0);
    f.vblank = 2 * slot_for(f.width);
    return f;
  endfunction

  // the natural scene from a generator of the test's own, so that it comes out alike in every build
  function automatic msa_frame make_natural_frame(string name, msa_cfg_t pending, msa_draw draw);
    msa_frame f = new(name, pending);
    fill_natural(f, 1, 1, draw.range(0, 3) == 0, draw);
    build_lines(f, slot_for(f.width), 4, 0);
    f.vblank = 2 * slot_for(f.width);
    return f;
  endfunction

  function automatic longint good_beats(msa_frame frames[$]);
    longint total = 0;
    foreach (frames[i]) if (frames[i].expect_kind == EXPECT_GOOD) total += frames[i].width * frames[i].height;
    return total;
  endfunction

  // send frames back to back, writing each frame's pending set after the previous start of frame
  bit sending;

  task automatic send_frames(msa_frame frames[$], bit write_first = 1);
    foreach (frames[i]) if (frames[i].beats.size() == 0) frames[i].predict(FRONT);
    if (write_first) write_cfg(frames[0].pending);
    for (int i = 0; i < frames.size(); i++) begin
      longint unsigned sofs = in_sof_count;
      sending = 1;
      fork
        begin
          u_sensor.send_frame_then_blank(frames[i]);
          sending = 0;
        end
        if (i + 1 < frames.size()) begin
          while (in_sof_count == sofs && sending) @(posedge aclk);
          write_cfg(frames[i+1].pending);
        end
      join
    end
  endtask

  // wait for the expected beats, then for the output to stay quiet
  task automatic drain(longint expected_beats, int quiet_clocks);
    int quiet = 0;
    while (longint'(out_beats.size() - out_consumed) < expected_beats) @(posedge aclk);
    while (quiet < quiet_clocks) begin
      @(posedge aclk);
      if (m_tvalid && m_tready) quiet = 0;
      else quiet++;
    end
  endtask

  task automatic run_and_check(msa_frame frames[$]);
    int widest = 8;
    send_frames(frames);
    foreach (frames[i]) if (frames[i].width > widest) widest = frames[i].width;
    drain(good_beats(frames), 8 * widest + 2000);
    void'(check_output(frames, FRONT));
  endtask

  task automatic q_request(output bit accepted);
    int waited = 0;
    @(posedge aclk);
    qreqn <= 1'b0;
    @(posedge aclk);
    while (qacceptn !== 1'b0 && qdeny !== 1'b1 && waited < 1000) begin
      waited++;
      @(posedge aclk);
    end
    tb_check(waited < 1000, "Q-channel request got neither accept nor deny");
    accepted = (qacceptn === 1'b0);
  endtask

  task automatic q_exit();
    int waited = 0;
    @(posedge aclk);
    qreqn <= 1'b1;
    @(posedge aclk);
    while ((qacceptn !== 1'b1 || qdeny !== 1'b0) && waited < 1000) begin
      waited++;
      @(posedge aclk);
    end
    tb_check(waited < 1000, "Q-channel did not return to run after QREQn rose");
  endtask

  // power report and checks over the bound monitors
  function automatic void power_report(string title);
    $display("power %s: instance, kind, total, in blanking (first and last clock), in window, awake in blanking",
             title);
    foreach (power_name[i])
      $display("  %s %s %0d %0d (%0d %0d) %0d %0d", power_name[i], power_kind_name(power_kind[i]), power_total[i],
               power_blank[i], power_blank_first[i], power_blank_last[i], power_window[i], power_blank_awake[i]);
  endfunction

  // release 1.1 registers

  task automatic write_triple_ctrl(bit triple, bit lfm, msa_cfg_t cfg);
    cfg.triple = triple;
    cfg.lfm = lfm;
    u_apb.write(MSA_REG_CTRL, {25'd0, cfg.lfm, cfg.triple, cfg.motion_en, cfg.stats_en, cfg.tnr_en,
                               cfg.linear_force, cfg.enable});
  endtask

  task automatic write_stagger_vs(int value);
    u_apb.write(MSA_REG_STAGGER_VS, 32'(value) & 32'hF);
  endtask

  task automatic write_ratio_vs(logic [15:0] value);
    u_apb.write(MSA_REG_RATIO_VS, {16'd0, value});
  endtask

  task automatic write_lean_level2(logic [23:0] value);
    u_apb.write(MSA_REG_LEAN_LEVEL2, {8'd0, value});
  endtask

  task automatic write_lfm_min(logic [5:0] value);
    u_apb.write(MSA_REG_LFM, {26'd0, value});
  endtask

  task automatic write_mot2(int ch, logic [23:0] a, logic [31:0] b);
    u_apb.write(MSA_REG_MOT2_A0 + 13'(4 * ch), {8'd0, a});
    u_apb.write(MSA_REG_MOT2_B0 + 13'(4 * ch), b);
  endtask

  // every release 1.1 register of a configuration, whatever its values
  task automatic write_triple_regs(msa_cfg_t cfg);
    int unsigned addr[$];
    int unsigned data[$];
    triple_regs(cfg, addr, data);
    foreach (addr[i]) u_apb.write(13'(addr[i]), data[i]);
  endtask

  task automatic read_status_triple(output bit triple);
    logic [31:0] data;
    u_apb.read(MSA_REG_STATUS, data);
    triple = data[6];
  endtask

  // statistics window: VALID and VS_VALID of the finished bank, and a very-short bin
  task automatic read_stats_valid(output bit valid, output bit vs_valid);
    logic [31:0] data;
    u_apb.read(MSA_REG_STATS_BASE + 13'h0A00, data);
    valid = data[0];
    vs_valid = data[1];
  endtask

  task automatic read_vshort_bin(int bin, output logic [31:0] data);
    u_apb.read(MSA_REG_STATS_BASE + 13'h0C00 + 13'(4 * bin), data);
  endtask

  task automatic inject_lbuf_vshort(bit double_error);
    u_apb.write(MSA_REG_ECC_INJECT, double_error ? 32'h20 : 32'h10);
  endtask

  `include "tb_top_tests.svh"
  `include "tb_top_tnr.svh"
  `include "tb_top_cover.svh"
  `include "tb_top_full.svh"
  `include "tb_top_stress.svh"
  `include "tb_top_triple.svh"
  `include "tb_top_triple_err.svh"
  `include "tb_top_triple_err2.svh"
  `include "tb_top_split.svh"
  `include "tb_top_split2.svh"
  `include "tb_top_split_err.svh"
  `include "tb_top_comp.svh"
  `include "tb_top_comp_err.svh"

  initial begin
    string name;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = DEFAULT_MAX_CYCLES;
    if (!$value$plusargs("test=%s", name)) name = "basic";
    qreqn = 1'b1;
    $display("test %s on the %s variant", name, FRONT ? "front" : "companion");

    // The pins start high and then fall, so that every asynchronous reset sees an edge. The
    // synchronized resets are unknown until three edges after the pins fall, so the design's
    // assertions are switched on only once reset has reached every register.
    $assertoff;
    aresetn = 1'b1;
    presetn = 1'b1;
    repeat (4) @(negedge aclk);
    aresetn = 1'b0;
    presetn = 1'b0;
    repeat (6) @(negedge aclk);
    $asserton;
    powered_up = 1'b1;
    reset_all();
    if (is_mc_rate_test(name)) run_mc_rate_test(name);
    else if (is_mc_power_test(name)) run_mc_power_test(name);
    else if (is_full_test(name)) run_full_test(name);
    else if (is_tnr_test(name)) run_tnr_test(name);
    else if (is_cover_test(name)) run_cover_test(name);
    else if (is_stress_test(name)) run_stress_test(name);
    else if (is_triple_test(name)) run_triple_test(name);
    else if (is_triple_err_test(name)) run_triple_err_test(name);
    else if (is_split_test(name)) run_split_test(name);
    else if (is_split2_test(name)) run_split2_test(name);
    else if (is_split_err_test(name)) run_split_err_test(name);
    else if (is_comp_power_test(name)) run_comp_power_test(name);
    else if (is_comp_test(name)) run_comp_test(name);
    else if (is_timing_test(name)) run_timing_test(name);
    else if (is_refcomp_err_test(name)) run_refcomp_err_test(name);
    else if (is_comp_random_test(name)) run_comp_random_test(name);
    else if (is_comp_axi_test(name)) run_comp_axi_test(name);
    else if (is_comp_config_test(name)) run_comp_config_test(name);
    else if (is_status_test(name)) run_status_test(name);
    else if (is_qch_bad_test(name)) run_qch_bad_test(name);
    else if (is_comp_table_test(name)) run_comp_table_test(name);
    else if (is_mc_review_test(name)) run_mc_review_test(name);
    else if (is_mc_err_test(name)) run_mc_err_test(name);
    else if (is_mc_test(name)) run_mc_test(name);
    else if (is_mc_modes_test(name)) run_mc_modes_test(name);
    else if (is_disabled_test(name)) run_disabled_test(name);
    else if (is_bad_read_test(name)) run_bad_read_test(name);
    else if (is_ctrl_edge_test(name)) run_ctrl_edge_test(name);
    else if (is_reset_events_test(name)) run_reset_events_test(name);
    else if (is_stats_quiesce_test(name)) run_stats_quiesce_test(name);
    else run_test(name);
    test_done = 1;
    finish_test();
  end

  // Included after the initial block, because a process placed ahead of it changes the random
  // stream of every test in the simulator.
  `include "tb_top_timing.svh"
  `include "tb_top_comp_random.svh"
  `include "tb_top_comp_axi.svh"
  `include "tb_top_comp_config.svh"
  `include "tb_top_status.svh"
  `include "tb_top_comp_power.svh"
  `include "tb_top_qch_bad.svh"
  `include "tb_top_comp_table.svh"
  `include "tb_top_mc.svh"
  `include "tb_top_mc_review.svh"
  `include "tb_top_mc_err.svh"
  `include "tb_top_mc_rate.svh"
  `include "tb_top_mc_power.svh"
  `include "tb_top_mc_modes.svh"
  `include "tb_top_disabled.svh"
  `include "tb_top_bad_read.svh"
  `include "tb_top_ctrl_edge.svh"
  `include "tb_top_reset_events.svh"
  `include "tb_top_stats_quiesce.svh"

  initial tb_front = FRONT;
endmodule
