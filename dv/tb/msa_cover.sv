// Each point is a cover property on its own line, because the coverage data of Verilator merges
// the points of one source line, also across generate iterations. The count is printed at the
// end of the run for the simulator, which reports no cover statistics of its own.
`define MSA_COVER(name, expression) \
  int unsigned name``_hits = 0; \
  name: cover property (@(posedge clk) disable iff (!rst_n) (expression)) name``_hits++; \
  final $display("cover %s %0d", `"name`", name``_hits);

`define MSA_COVER_RESET(name, expression) \
  int unsigned name``_hits = 0; \
  name: cover property (@(posedge clk) (expression)) name``_hits++; \
  final $display("cover %s %0d", `"name`", name``_hits);

`define MSA_CORE tb.u_dut.u_core
`define MSA_ORDER tb.u_dut.u_core.u_stagger.u_order
`define MSA_DEC tb.u_dut.u_core.u_lbuf.g_plane[0].u_plane.u_window.g_row[1].u_dec
`define MSA_TRACK tb.u_dut.u_refdma.u_track
`define MSA_RD tb.u_dut.u_refdma.u_rd

module msa_cover;
  import msa_pkg::*;

  localparam int unsigned FULL_TABLE = 16;
  localparam msa_code_t CODE_MAX = '1;
  localparam msa_weight_t FULL_WEIGHT = msa_weight_t'(256);
  localparam msa_conf_t CONFIDENCE_MAX = msa_conf_t'(63);
  localparam logic [15:0] RATIO_ONE = 16'h0080;
  localparam logic [15:0] RATIO_MAX = 16'h8000;
  localparam logic [7:0] BURST_LEN_FULL = 8'd15;
  localparam int unsigned BEAT_BYTES = 16;
  localparam logic [12:0] PAGE_BYTES = 13'h1000;

  logic clk;
  logic rst_n;

  assign clk   = tb.aclk;
  assign rst_n = `MSA_CORE.core_rst_n === 1'b1;

  // stagger and ratio
  logic short_row_0;
  logic merge_pixel;

  assign short_row_0 = `MSA_ORDER.counted && `MSA_ORDER.legal &&
      !`MSA_ORDER.is_long && `MSA_ORDER.short_count_q == '0;

  assign merge_pixel = `MSA_CORE.u_sat.in_valid && !`MSA_CORE.u_sat.win.meta.linear &&
      !`MSA_CORE.u_sat.win.meta.fill;

  `MSA_COVER(stagger_1, short_row_0 && `MSA_ORDER.stagger_q == 6'd1)
  `MSA_COVER(stagger_17, short_row_0 && `MSA_ORDER.stagger_q == 6'd17)
  `MSA_COVER(stagger_32, short_row_0 && `MSA_ORDER.stagger_q == 6'd32)
  `MSA_COVER(ratio_1, merge_pixel && `MSA_CORE.cfg_pipe.ratio == RATIO_ONE)
  `MSA_COVER(ratio_256, merge_pixel && `MSA_CORE.cfg_pipe.ratio == RATIO_MAX)

  // decode of the long centre row
  logic dec_entered;
  logic [3:0] dec_segment;

  assign dec_entered = `MSA_DEC.valid_q[0] && `MSA_DEC.nseg >= FULL_TABLE;
  assign dec_segment = `MSA_DEC.s1_segment;

  `MSA_COVER(dec_segment_0, dec_entered && dec_segment == 4'd0)
  `MSA_COVER(dec_segment_1, dec_entered && dec_segment == 4'd1)
  `MSA_COVER(dec_segment_2, dec_entered && dec_segment == 4'd2)
  `MSA_COVER(dec_segment_3, dec_entered && dec_segment == 4'd3)
  `MSA_COVER(dec_segment_4, dec_entered && dec_segment == 4'd4)
  `MSA_COVER(dec_segment_5, dec_entered && dec_segment == 4'd5)
  `MSA_COVER(dec_segment_6, dec_entered && dec_segment == 4'd6)
  `MSA_COVER(dec_segment_7, dec_entered && dec_segment == 4'd7)
  `MSA_COVER(dec_segment_8, dec_entered && dec_segment == 4'd8)
  `MSA_COVER(dec_segment_9, dec_entered && dec_segment == 4'd9)
  `MSA_COVER(dec_segment_10, dec_entered && dec_segment == 4'd10)
  `MSA_COVER(dec_segment_11, dec_entered && dec_segment == 4'd11)
  `MSA_COVER(dec_segment_12, dec_entered && dec_segment == 4'd12)
  `MSA_COVER(dec_segment_13, dec_entered && dec_segment == 4'd13)
  `MSA_COVER(dec_segment_14, dec_entered && dec_segment == 4'd14)
  `MSA_COVER(dec_segment_15, dec_entered && dec_segment == 4'd15)

  `MSA_COVER(dec_code_0, `MSA_DEC.in_valid && `MSA_DEC.code == '0)
  `MSA_COVER(dec_code_4095, `MSA_DEC.in_valid && `MSA_DEC.code == CODE_MAX)

  // clip ramp and borders
  logic clip_out;
  logic clip_high;
  logic clip_low;
  logic clip_by_neighbour;
  logic clip_last_row;
  logic clip_last_col;

  assign clip_out = `MSA_CORE.u_sat.valid_q[5] && !`MSA_CORE.u_sat.s6_meta.fill;
  assign clip_high = `MSA_CORE.u_sat.s6_at_high;
  assign clip_low = `MSA_CORE.u_sat.s6_at_low;
  assign clip_by_neighbour = clip_out && clip_high &&
      `MSA_CORE.u_sat.s6_long < `MSA_CORE.u_sat.clip_hi_q;
  assign clip_last_row = `MSA_CORE.u_sat.s6_meta.row == `MSA_CORE.cfg_pipe.height - 1'b1;
  assign clip_last_col = `MSA_CORE.u_sat.s6_meta.col == `MSA_CORE.cfg_pipe.width - 1'b1;

  `MSA_COVER(clip_below, clip_out && clip_low && !clip_high)
  `MSA_COVER(clip_ramp, clip_out && !clip_low && !clip_high)
  `MSA_COVER(clip_above, clip_out && clip_high)
  `MSA_COVER(clip_border_top, clip_by_neighbour && `MSA_CORE.u_sat.s6_meta.row == '0)
  `MSA_COVER(clip_border_bottom, clip_by_neighbour && clip_last_row)
  `MSA_COVER(clip_border_left, clip_by_neighbour && `MSA_CORE.u_sat.s6_meta.col == '0)
  `MSA_COVER(clip_border_right, clip_by_neighbour && clip_last_col)

  // motion confidence and short weight
  logic blend_merge;
  logic weight_merge;

  assign blend_merge = `MSA_CORE.u_blend.in_valid && `MSA_CORE.cfg_pipe.motion_en &&
      !`MSA_CORE.u_blend.sat.meta.linear && !`MSA_CORE.u_blend.sat.meta.fill;
  assign weight_merge = `MSA_CORE.u_blend.valid_q[1] && !`MSA_CORE.u_blend.s2_meta.linear &&
      !`MSA_CORE.u_blend.s2_meta.fill;

  `MSA_COVER(motion_0, blend_merge && `MSA_CORE.u_blend.confidence == '0)
  `MSA_COVER(motion_63, blend_merge && `MSA_CORE.u_blend.confidence == CONFIDENCE_MAX)
  `MSA_COVER(weight_0, weight_merge && `MSA_CORE.u_blend.weight_short == '0)
  `MSA_COVER(weight_full, weight_merge && `MSA_CORE.u_blend.weight_short == FULL_WEIGHT)

  // line errors
  `MSA_COVER(line_truncated, `MSA_CORE.events.trunc_line)
  `MSA_COVER(line_over_long, `MSA_CORE.events.long_line)
  `MSA_COVER(line_missing_tail, `MSA_CORE.events.gap_err)
  `MSA_COVER(line_missing_at_sof, `MSA_ORDER.early_sof)
  `MSA_COVER(line_extra, `MSA_ORDER.extra_row)
  `MSA_COVER(order_short_for_long, `MSA_ORDER.order_err && !`MSA_ORDER.is_long)
  `MSA_COVER(order_long_for_short, `MSA_ORDER.order_err && `MSA_ORDER.is_long)
  `MSA_COVER(overflow, `MSA_CORE.events.overflow)

  // secded in each memory
  `MSA_COVER(stagger_ecc_single, |`MSA_CORE.stagger_events.stg_sec)
  `MSA_COVER(stagger_ecc_double, |`MSA_CORE.stagger_events.stg_ded)
  `MSA_COVER(lbuf_long_ecc_single, |`MSA_CORE.u_lbuf.read_corrected[0])
  `MSA_COVER(lbuf_long_ecc_double, |`MSA_CORE.u_lbuf.read_uncorrectable[0])
  `MSA_COVER(lbuf_short_ecc_single, |`MSA_CORE.u_lbuf.read_corrected[1])

  // output fifo
  `MSA_COVER(out_fifo_full, tb.u_dut.u_out.full && !tb.u_dut.m_axis_tready)

  // q-channel
  `MSA_COVER(q_accept, $fell(tb.u_dut.qacceptn))
  `MSA_COVER(q_deny, `MSA_CORE.u_ctrl.u_qch.deny_event)
  `MSA_COVER(q_wake, `MSA_CORE.u_ctrl.u_qch.stopped && tb.u_dut.qactive)
  `MSA_COVER(q_exit, `MSA_CORE.u_ctrl.u_qch.stopped && `MSA_CORE.u_ctrl.u_qch.qreqn_sync)

  // resets in mid-frame
  logic in_frame;

  assign in_frame = `MSA_CORE.status.input_active || `MSA_CORE.status.head_active;

  `MSA_COVER_RESET(reset_core_mid_frame, $fell(tb.u_dut.aresetn) && in_frame)
  `MSA_COVER_RESET(reset_apb_mid_frame, $fell(tb.u_dut.presetn) && in_frame)
  `MSA_COVER_RESET(reset_core_stats_read, $fell(tb.u_dut.aresetn) && `MSA_CORE.u_ctrl.stats_req.valid)

`ifdef MSA_TB_COMPANION
  // output encoder
  logic enc_entered;
  logic [3:0] enc_segment;

  assign enc_entered = tb.u_dut.u_enc.valid_q[0] && tb.u_dut.u_enc.nseg >= FULL_TABLE;
  assign enc_segment = tb.u_dut.u_enc.s1_segment;

  `MSA_COVER(enc_segment_0, enc_entered && enc_segment == 4'd0)
  `MSA_COVER(enc_segment_1, enc_entered && enc_segment == 4'd1)
  `MSA_COVER(enc_segment_2, enc_entered && enc_segment == 4'd2)
  `MSA_COVER(enc_segment_3, enc_entered && enc_segment == 4'd3)
  `MSA_COVER(enc_segment_4, enc_entered && enc_segment == 4'd4)
  `MSA_COVER(enc_segment_5, enc_entered && enc_segment == 4'd5)
  `MSA_COVER(enc_segment_6, enc_entered && enc_segment == 4'd6)
  `MSA_COVER(enc_segment_7, enc_entered && enc_segment == 4'd7)
  `MSA_COVER(enc_segment_8, enc_entered && enc_segment == 4'd8)
  `MSA_COVER(enc_segment_9, enc_entered && enc_segment == 4'd9)
  `MSA_COVER(enc_segment_10, enc_entered && enc_segment == 4'd10)
  `MSA_COVER(enc_segment_11, enc_entered && enc_segment == 4'd11)
  `MSA_COVER(enc_segment_12, enc_entered && enc_segment == 4'd12)
  `MSA_COVER(enc_segment_13, enc_entered && enc_segment == 4'd13)
  `MSA_COVER(enc_segment_14, enc_entered && enc_segment == 4'd14)
  `MSA_COVER(enc_segment_15, enc_entered && enc_segment == 4'd15)

  `MSA_COVER(enc_code_0, tb.u_dut.u_enc.out_valid && tb.u_dut.u_enc.code == '0)
  `MSA_COVER(enc_code_4095, tb.u_dut.u_enc.out_valid && tb.u_dut.u_enc.code == CODE_MAX)
`else
  // reference encoder
  logic ref_entered;
  logic [3:0] ref_segment;

  assign ref_entered = tb.u_dut.u_tnr.u_ref_enc.valid_q[0] &&
      tb.u_dut.u_tnr.u_ref_enc.nseg >= FULL_TABLE;
  assign ref_segment = tb.u_dut.u_tnr.u_ref_enc.s1_segment;

  `MSA_COVER(ref_segment_0, ref_entered && ref_segment == 4'd0)
  `MSA_COVER(ref_segment_1, ref_entered && ref_segment == 4'd1)
  `MSA_COVER(ref_segment_2, ref_entered && ref_segment == 4'd2)
  `MSA_COVER(ref_segment_3, ref_entered && ref_segment == 4'd3)
  `MSA_COVER(ref_segment_4, ref_entered && ref_segment == 4'd4)
  `MSA_COVER(ref_segment_5, ref_entered && ref_segment == 4'd5)
  `MSA_COVER(ref_segment_6, ref_entered && ref_segment == 4'd6)
  `MSA_COVER(ref_segment_7, ref_entered && ref_segment == 4'd7)
  `MSA_COVER(ref_segment_8, ref_entered && ref_segment == 4'd8)
  `MSA_COVER(ref_segment_9, ref_entered && ref_segment == 4'd9)
  `MSA_COVER(ref_segment_10, ref_entered && ref_segment == 4'd10)
  `MSA_COVER(ref_segment_11, ref_entered && ref_segment == 4'd11)
  `MSA_COVER(ref_segment_12, ref_entered && ref_segment == 4'd12)
  `MSA_COVER(ref_segment_13, ref_entered && ref_segment == 4'd13)
  `MSA_COVER(ref_segment_14, ref_entered && ref_segment == 4'd14)
  `MSA_COVER(ref_segment_15, ref_entered && ref_segment == 4'd15)

  // axi errors
  logic [MSA_TRACKER_ENTRIES-1:0] read_row_end;

  always_ff @(posedge clk) begin
    if (`MSA_RD.rd_grant) begin
      read_row_end[`MSA_RD.rd_id] <= `MSA_RD.rd_row_end_q;
    end
  end

  `MSA_COVER(axi_read_error, `MSA_CORE.back_events.axi_rd_err)
  `MSA_COVER(axi_write_error, `MSA_CORE.back_events.axi_wr_err)
  `MSA_COVER(axi_read_error_row_end, `MSA_RD.r_take && tb.axi_rsp.r.resp[1] && read_row_end[tb.axi_rsp.r.id])

  // tracker and limits
  `MSA_COVER(tracker_full_demand, `MSA_TRACK.rd_grant && `MSA_TRACK.rd_demand && `MSA_TRACK.free_q == 1)

  logic look_ahead_held;
  logic write_held;

  assign look_ahead_held = `MSA_TRACK.rd_want && !`MSA_TRACK.rd_demand && `MSA_TRACK.rd_room &&
      5'(`MSA_TRACK.ahead_count_q) == `MSA_TRACK.ahead_limit;
  assign write_held = `MSA_TRACK.wr_want && `MSA_TRACK.wr_room &&
      5'(`MSA_TRACK.write_count_q) == `MSA_TRACK.write_limit;

  `MSA_COVER(la_max_reached, look_ahead_held && `MSA_TRACK.la_max > 4'd1)
  `MSA_COVER(wr_max_reached, write_held && `MSA_TRACK.wr_max > 4'd1)

  // bursts at the port
  logic ar_take;
  logic aw_take;
  logic r_last_take;
  logic [12:0] read_end;
  logic [12:0] write_end;

  assign ar_take = tb.axi_req.ar_valid && tb.axi_rsp.ar_ready;
  assign aw_take = tb.axi_req.aw_valid && tb.axi_rsp.aw_ready;
  assign r_last_take = tb.axi_rsp.r_valid && tb.axi_req.r_ready && tb.axi_rsp.r.last;
  assign read_end = 13'(tb.axi_req.ar.addr[11:0]) + 13'((tb.axi_req.ar.len + 1) * BEAT_BYTES);
  assign write_end = 13'(tb.axi_req.aw.addr[11:0]) + 13'((tb.axi_req.aw.len + 1) * BEAT_BYTES);

  `MSA_COVER(read_page_end, ar_take && read_end == PAGE_BYTES)
  `MSA_COVER(write_page_end, aw_take && write_end == PAGE_BYTES)
  `MSA_COVER(read_short_burst, ar_take && tb.axi_req.ar.len != BURST_LEN_FULL)
  `MSA_COVER(write_short_burst, aw_take && tb.axi_req.aw.len != BURST_LEN_FULL)

  // Read order at the port: the identifiers of the outstanding reads in request order.
  logic [MSA_AXI_ID_W-1:0] read_order[$];
  logic [MSA_AXI_ID_W-1:0] oldest_read;
  logic reads_outstanding;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_order.delete();
    end else begin
      if (r_last_take) begin
        foreach (read_order[index]) begin
          if (read_order[index] == tb.axi_rsp.r.id) begin
            read_order.delete(index);
            break;
          end
        end
      end
      if (ar_take) read_order.push_back(tb.axi_req.ar.id);
    end
    reads_outstanding <= read_order.size() != 0;
    oldest_read <= (read_order.size() != 0) ? read_order[0] : '0;
  end

  `MSA_COVER(read_out_of_order, r_last_take && reads_outstanding && tb.axi_rsp.r.id != oldest_read)

  // frame end
  `MSA_COVER(frame_end_writes_outstanding, tb.u_dut.u_refdma.frame_end && |`MSA_TRACK.write_busy)
`endif

endmodule

`undef MSA_CORE
`undef MSA_ORDER
`undef MSA_DEC
`undef MSA_TRACK
`undef MSA_RD
`undef MSA_COVER
`undef MSA_COVER_RESET
