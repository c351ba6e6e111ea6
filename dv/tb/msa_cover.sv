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
`define MSA_DEC tb.u_dut.u_core.u_lbuf.g_plane[0].u_plane.u_window.g_row[1].u_dec
`define MSA_TRACK tb.u_dut.u_refdma.u_track
`define MSA_RD tb.u_dut.u_refdma.u_rd
`define MSA_DMA tb.u_dut.u_refdma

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

  // line errors
  `MSA_COVER(line_truncated, `MSA_CORE.events.trunc_line)
  `MSA_COVER(line_over_long, `MSA_CORE.events.long_line)
  `MSA_COVER(line_missing_tail, `MSA_CORE.events.gap_err)
  `MSA_COVER(overflow, `MSA_CORE.events.overflow)

  // secded in each memory
  `MSA_COVER(stagger_ecc_single, |`MSA_CORE.stagger_events.stg_sec)
  `MSA_COVER(stagger_ecc_double, |`MSA_CORE.stagger_events.stg_ded)
  `MSA_COVER(lbuf_long_ecc_single, |`MSA_CORE.u_lbuf.read_corrected[0])
  `MSA_COVER(lbuf_long_ecc_double, |`MSA_CORE.u_lbuf.read_uncorrectable[0])
  `MSA_COVER(lbuf_short_ecc_single, |`MSA_CORE.u_lbuf.read_corrected[1])
  `MSA_COVER(lbuf_vshort_ecc_single, `MSA_CORE.u_lbuf.inject_ack_vs_single)
  `MSA_COVER(lbuf_vshort_ecc_double, `MSA_CORE.u_lbuf.inject_ack_vs_double)

  // stage-2 terms of the beat at the output port, from the testbench (tb_top_triple.svh)
  logic stage2_beat;

  assign stage2_beat = tb.cover_terms_valid && tb.cover_triple;

  `MSA_COVER(stage2_motion_0, stage2_beat && tb.cover_terms.weight != 0 && tb.cover_terms.confidence2 == 0)
  `MSA_COVER(stage2_motion_63, stage2_beat && tb.cover_terms.confidence2 == 63)
  `MSA_COVER(stage2_weight_0, stage2_beat && tb.cover_terms.weight != 0 && tb.cover_terms.weight2 == 0)
  `MSA_COVER(stage2_weight_full, stage2_beat && tb.cover_terms.weight2 == 256)
  `MSA_COVER(flicker_stage1, tb.cover_terms_valid && tb.cover_terms.flicker)
  `MSA_COVER(flicker_stage2, stage2_beat && tb.cover_terms.flicker2)
  `MSA_COVER(floor_stage1, tb.cover_terms_valid && tb.cover_terms.floor_raised)
  `MSA_COVER(floor_stage2, stage2_beat && tb.cover_terms.floor2_raised)

  // split-pixel terms of the beat at the output port, from the testbench (tb_top_split2.svh)
  `MSA_COVER(split_black_long, tb.split_cover_valid && tb.split_cover.black_long)
  `MSA_COVER(split_black_short, tb.split_cover_valid && tb.split_cover.black_short)
  `MSA_COVER(split_black_vshort, tb.split_cover_valid && tb.split_cover.black_vshort)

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

  // Reference compression. The DMA, the decoder and the encoder run on gated clocks, so each point
  // is taken only in a clock that reaches its unit, or a held state would count again.
  logic dma_tick;
  logic dec_tick;
  logic enc_tick;
  logic dec_coded_start;
  logic enc_coded_done;

  assign dma_tick = tb.u_dut.refdma_en;
  assign dec_tick = dma_tick && `MSA_RD.dec_live;
  assign enc_tick = dma_tick && `MSA_DMA.u_wr.enc_en;
  assign dec_coded_start = dec_tick && `MSA_RD.u_dec.block_start && `MSA_RD.u_dec.desc_coded_q;
  assign enc_coded_done = enc_tick && `MSA_DMA.u_wr.u_enc.block_done && `MSA_DMA.u_wr.u_enc.block_coded;
  `MSA_COVER(ref_dec_width_0, dec_coded_start && `MSA_RD.u_dec.block_width == 5'd0)
  `MSA_COVER(ref_dec_width_1, dec_coded_start && `MSA_RD.u_dec.block_width == 5'd1)
  `MSA_COVER(ref_dec_width_2, dec_coded_start && `MSA_RD.u_dec.block_width == 5'd2)
  `MSA_COVER(ref_dec_width_3, dec_coded_start && `MSA_RD.u_dec.block_width == 5'd3)
  `MSA_COVER(ref_dec_width_4, dec_coded_start && `MSA_RD.u_dec.block_width == 5'd4)
  `MSA_COVER(ref_dec_width_5, dec_coded_start && `MSA_RD.u_dec.block_width == 5'd5)
  `MSA_COVER(ref_dec_width_6, dec_coded_start && `MSA_RD.u_dec.block_width == 5'd6)
  `MSA_COVER(ref_dec_width_7, dec_coded_start && `MSA_RD.u_dec.block_width == 5'd7)
  `MSA_COVER(ref_dec_width_8, dec_coded_start && `MSA_RD.u_dec.block_width == 5'd8)
  `MSA_COVER(ref_dec_width_9, dec_coded_start && `MSA_RD.u_dec.block_width == 5'd9)
  `MSA_COVER(ref_dec_width_10, dec_coded_start && `MSA_RD.u_dec.block_width == 5'd10)
  `MSA_COVER(ref_dec_width_11, dec_coded_start && `MSA_RD.u_dec.block_width == 5'd11)
  `MSA_COVER(ref_dec_width_12, dec_coded_start && `MSA_RD.u_dec.block_width == 5'd12)
  `MSA_COVER(ref_dec_width_13, dec_coded_start && `MSA_RD.u_dec.block_width == 5'd13)
  `MSA_COVER(ref_dec_width_14, dec_coded_start && `MSA_RD.u_dec.block_width == 5'd14)
  `MSA_COVER(ref_dec_width_15, dec_coded_start && `MSA_RD.u_dec.block_width == 5'd15)
  `MSA_COVER(ref_dec_width_16, dec_coded_start && `MSA_RD.u_dec.block_width == 5'd16)

  `MSA_COVER(ref_enc_width_0, enc_coded_done && `MSA_DMA.u_wr.u_enc.block_width == 5'd0)
  `MSA_COVER(ref_enc_width_1, enc_coded_done && `MSA_DMA.u_wr.u_enc.block_width == 5'd1)
  `MSA_COVER(ref_enc_width_2, enc_coded_done && `MSA_DMA.u_wr.u_enc.block_width == 5'd2)
  `MSA_COVER(ref_enc_width_3, enc_coded_done && `MSA_DMA.u_wr.u_enc.block_width == 5'd3)
  `MSA_COVER(ref_enc_width_4, enc_coded_done && `MSA_DMA.u_wr.u_enc.block_width == 5'd4)
  `MSA_COVER(ref_enc_width_5, enc_coded_done && `MSA_DMA.u_wr.u_enc.block_width == 5'd5)
  `MSA_COVER(ref_enc_width_6, enc_coded_done && `MSA_DMA.u_wr.u_enc.block_width == 5'd6)
  `MSA_COVER(ref_enc_width_7, enc_coded_done && `MSA_DMA.u_wr.u_enc.block_width == 5'd7)
  `MSA_COVER(ref_enc_width_8, enc_coded_done && `MSA_DMA.u_wr.u_enc.block_width == 5'd8)
  `MSA_COVER(ref_enc_width_9, enc_coded_done && `MSA_DMA.u_wr.u_enc.block_width == 5'd9)
  `MSA_COVER(ref_enc_width_10, enc_coded_done && `MSA_DMA.u_wr.u_enc.block_width == 5'd10)
  `MSA_COVER(ref_enc_width_11, enc_coded_done && `MSA_DMA.u_wr.u_enc.block_width == 5'd11)
  `MSA_COVER(ref_enc_width_12, enc_coded_done && `MSA_DMA.u_wr.u_enc.block_width == 5'd12)
  `MSA_COVER(ref_enc_width_13, enc_coded_done && `MSA_DMA.u_wr.u_enc.block_width == 5'd13)
  `MSA_COVER(ref_enc_width_14, enc_coded_done && `MSA_DMA.u_wr.u_enc.block_width == 5'd14)
  `MSA_COVER(ref_enc_width_15, enc_coded_done && `MSA_DMA.u_wr.u_enc.block_width == 5'd15)
  `MSA_COVER(ref_enc_width_16, enc_coded_done && `MSA_DMA.u_wr.u_enc.block_width == 5'd16)

  // length table entries, as written and as looked up
  logic entry_written;
  logic entry_looked_up;
  logic [MSA_REF_BEATS_W-1:0] blocks;
  msa_ref_len_t written;
  msa_ref_len_t looked_up;

  assign entry_written = dma_tick && `MSA_DMA.u_wr.len_wr;
  assign entry_looked_up = dec_tick && `MSA_RD.u_dec.row_start;
  assign blocks = `MSA_DMA.blocks_q;
  assign written = `MSA_DMA.u_wr.len_wr_entry;
  assign looked_up = `MSA_RD.u_dec.entry;

  `MSA_COVER(ref_raw_start_0_written, entry_written && written.raw_start == '0)
  `MSA_COVER(ref_raw_start_mid_written, entry_written && written.raw_start != '0 && written.raw_start < blocks)
  `MSA_COVER(ref_raw_start_none_written, entry_written && written.raw_start == blocks)
  `MSA_COVER(ref_raw_start_0_read, entry_looked_up && looked_up.raw_start == '0)
  `MSA_COVER(ref_raw_start_mid_read, entry_looked_up && looked_up.raw_start != '0 && looked_up.raw_start < blocks)
  `MSA_COVER(ref_raw_start_none_read, entry_looked_up && looked_up.raw_start == blocks)

  // Both lengths are taken on rows of more than one block, where they differ.
  `MSA_COVER(ref_row_beats_1_written, entry_written && blocks > 1 && written.beats == 1)
  `MSA_COVER(ref_row_beats_full_written, entry_written && blocks > 1 && written.beats == blocks)
  `MSA_COVER(ref_row_beats_1_read, entry_looked_up && blocks > 1 && looked_up.beats == 1)
  `MSA_COVER(ref_row_beats_full_read, entry_looked_up && blocks > 1 && looked_up.beats == blocks)

  // The address of a burst is kept from its grant to its handshake at the port. A burst that does
  // not start its row follows a full one, so a short one there ends a row of more than 16 beats.
  logic read_in_row_q;
  logic write_in_row_q;

  always_ff @(posedge clk) begin
    if (dma_tick && `MSA_RD.rd_grant) read_in_row_q <= `MSA_RD.rd_addr_q != `MSA_RD.rd_base_q;
    if (dma_tick && `MSA_DMA.u_wr.burst_grant) write_in_row_q <= `MSA_DMA.u_wr.wa_addr_q != `MSA_DMA.u_wr.wa_base_q;
  end

  `MSA_COVER(ref_comp_read_short_last, ar_take && `MSA_DMA.comp_q && tb.axi_req.ar.len != BURST_LEN_FULL && read_in_row_q)
  `MSA_COVER(ref_comp_write_short_last, aw_take && `MSA_DMA.comp_q && tb.axi_req.aw.len != BURST_LEN_FULL && write_in_row_q)

  // head held by the row start condition while it has a pixel to issue
  logic head_held;

  assign head_held = `MSA_CORE.u_stagger.u_head.running && `MSA_CORE.u_stagger.u_head.out_pixel &&
      !`MSA_CORE.u_stagger.u_head.ref_ok &&
      (!`MSA_CORE.u_stagger.u_head.need_data || `MSA_CORE.u_stagger.u_head.have_data);

  `MSA_COVER(ref_row_wait, dma_tick && `MSA_RD.row_wait && head_held)
  `MSA_COVER(ref_comp_demand_reserved, dma_tick && `MSA_DMA.comp_q && `MSA_TRACK.rd_grant && `MSA_TRACK.rd_demand && `MSA_TRACK.free_q == 1)

  // format errors, with the parser check that found them
  logic format_check;

  assign format_check = dec_tick && `MSA_RD.u_dec.error_now;

  `MSA_COVER(ref_format_error, `MSA_CORE.back_events.ref_fmt_err)
  `MSA_COVER(ref_format_width, format_check && `MSA_RD.u_dec.parse_q == `MSA_RD.u_dec.PARSE_SIZE)
  `MSA_COVER(ref_format_long, format_check && (`MSA_RD.u_dec.parse_q == `MSA_RD.u_dec.PARSE_HEAD || `MSA_RD.u_dec.end_over))
  `MSA_COVER(ref_format_short, format_check && `MSA_RD.u_dec.end_short)

  // REF_COMP changed against the frame that left a valid reference
  logic comp_entering;

  assign comp_entering = tb.u_dut.u_refdma_valid.frame_start && tb.u_dut.u_refdma_valid.frame_tnr &&
      tb.u_dut.u_refdma_valid.valid_next;

  `MSA_COVER(ref_comp_set, comp_entering && !`MSA_DMA.comp_q && tb.u_dut.cfg_pipe.ref_comp)
  `MSA_COVER(ref_comp_cleared, comp_entering && `MSA_DMA.comp_q && !tb.u_dut.cfg_pipe.ref_comp)

  // motion compensation, vector and buffer at the frame start
  logic mc_entering;
  logic signed [MSA_MC_DX_W-1:0] entering_dx;
  logic signed [MSA_MC_DY_W-1:0] entering_dy;

  assign mc_entering = dma_tick && `MSA_DMA.frame_start && `MSA_DMA.cfg_pipe.mc;
  assign entering_dx = `MSA_DMA.cfg_pipe.mc_dx;
  assign entering_dy = `MSA_DMA.cfg_pipe.mc_dy;

  `MSA_COVER(mc_dx_negative, mc_entering && entering_dx < 0)
  `MSA_COVER(mc_dx_positive, mc_entering && entering_dx > 0)
  `MSA_COVER(mc_dy_negative, mc_entering && entering_dy < 0)
  `MSA_COVER(mc_dy_positive, mc_entering && entering_dy > 0)
  `MSA_COVER(mc_dx_min, mc_entering && 32'(entering_dx) == -MSA_MC_DX_MAX)
  `MSA_COVER(mc_dx_max, mc_entering && 32'(entering_dx) == MSA_MC_DX_MAX)
  `MSA_COVER(mc_dy_min, mc_entering && 32'(entering_dy) == -MSA_MC_DY_MAX)
  `MSA_COVER(mc_dy_max, mc_entering && 32'(entering_dy) == MSA_MC_DY_MAX)
  `MSA_COVER(mc_buf_to_1, mc_entering && !`MSA_DMA.ref_buffer_q)
  `MSA_COVER(mc_buf_to_0, mc_entering && `MSA_DMA.ref_buffer_q)
  `MSA_COVER(mc_turned_on, mc_entering && !`MSA_DMA.mc)
  `MSA_COVER(mc_turned_off, dma_tick && `MSA_DMA.frame_start && !`MSA_DMA.cfg_pipe.mc && `MSA_DMA.mc)

  // The descriptor holds the frame's window from mc_ready to the next frame start.
  logic mc_filtering;
  logic mc_window;
  logic [4:0] window_first_burst;
  logic [4:0] window_last_burst;

  assign mc_filtering = dma_tick && `MSA_DMA.mc && `MSA_DMA.mc_ready && `MSA_DMA.filtering;
  assign mc_window = mc_filtering && !`MSA_DMA.mc_empty;
  assign window_first_burst = `MSA_DMA.mc_col_first[11:7];
  assign window_last_burst = `MSA_DMA.mc_col_last[11:7];

  `MSA_COVER(mc_window_empty, mc_filtering && `MSA_DMA.mc_empty)
  `MSA_COVER(mc_skip_row_start, mc_window && ar_take && !`MSA_DMA.comp_q && window_first_burst != '0)
  `MSA_COVER(mc_skip_row_end, mc_window && ar_take && !`MSA_DMA.comp_q && window_last_burst != `MSA_DMA.last_bcol_q)
  `MSA_COVER(mc_drop_row_start, mc_window && `MSA_RD.drop_step && `MSA_RD.drop_code && `MSA_RD.drop_col < `MSA_DMA.mc_col_first)
  `MSA_COVER(mc_drop_row_end, mc_window && `MSA_RD.drop_step && `MSA_RD.drop_code && `MSA_RD.drop_col > `MSA_DMA.mc_col_last)
  `MSA_COVER(mc_bank_1_read, dma_tick && `MSA_DMA.bank_ce[1] && !`MSA_DMA.table_write)
  `MSA_COVER(mc_bank_1_write, dma_tick && `MSA_DMA.bank_ce[1] && `MSA_DMA.table_write)
  `MSA_COVER(mc_burst_cut, mc_window && ar_take && !`MSA_DMA.comp_q && (`MSA_DMA.mc_col_first[6:0] != '0 || (`MSA_DMA.mc_col_last[6:0] != 7'h7F && `MSA_DMA.mc_col_last != `MSA_DMA.width_last_q)))
  `MSA_COVER(mc_demand_reserved, mc_filtering && `MSA_TRACK.rd_grant && `MSA_TRACK.rd_demand && `MSA_TRACK.free_q == 1)

  // head pixels of a filtering frame without a reference position, by the border they cross
  logic mc_head_outside;
  int head_ref_col;
  int head_ref_row;

  // an empty window stops the head's reference row, so only windows with pixels are counted
  assign mc_head_outside = mc_filtering && `MSA_DMA.take && !`MSA_DMA.head_ref && !`MSA_DMA.u_mc.empty_q;
  assign head_ref_col = int'(`MSA_DMA.head_col) + 2 * int'(`MSA_DMA.u_mc.dx_q);
  assign head_ref_row = int'(`MSA_DMA.u_mc.out_row_q) + 2 * int'(`MSA_DMA.u_mc.dy_q);

  `MSA_COVER(mc_outside_left, mc_head_outside && head_ref_col < 0)
  `MSA_COVER(mc_outside_right, mc_head_outside && head_ref_col > int'(`MSA_DMA.width_last_q))
  `MSA_COVER(mc_outside_top, mc_head_outside && head_ref_row < 0)
  `MSA_COVER(mc_outside_bottom, mc_head_outside && head_ref_row > int'(`MSA_DMA.height_last_q))

  // a core reset that clears BUF from 1
  logic buffer_before_q;

  always_ff @(posedge clk) buffer_before_q <= `MSA_DMA.ref_buffer_q;

  `MSA_COVER_RESET(mc_reset_buf_1, $fell(tb.u_dut.aresetn) && buffer_before_q)
`endif

endmodule

// line order, bound to msa_stagger_order and read through its ports alone
module msa_cover_order
  import msa_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 frame_start,
    input logic                 frame_enable,
    input logic                 frame_triple,
    input logic [MSA_ROW_W-1:0] frame_height,
    input logic [5:0]           frame_stagger,
    input logic [3:0]           frame_stagger_vs,
    input logic                 line_start,
    input logic [1:0]           line_exposure,
    input logic                 linear,
    input logic                 early_sof,
    input logic                 extra_row,
    input logic                 order_err,
    input logic                 gap_err,
    input logic                 dual_enter
);
  // line starts of each exposure since the start of frame, and the exposure of the latest line
  int unsigned starts[4];
  logic [1:0] exposure_q;
  logic [1:0] exposure;

  assign exposure = line_start ? line_exposure : exposure_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts <= '{default: 0};
      exposure_q <= '0;
    end else begin
      // the start of frame comes with the start of long row 0, which counts
      if (frame_start) starts <= '{default: 0};
      if (line_start) begin
        starts[line_exposure] <= (frame_start ? 0 : starts[line_exposure]) + 1;
        exposure_q <= line_exposure;
      end
    end
  end

  logic short_row_0;
  logic vshort_row_0;
  logic in_head;
  logic in_middle;
  logic in_short_tail;
  logic in_vshort_tail;

  assign short_row_0 = frame_enable && line_start && line_exposure == MSA_EXP_SHORT && !linear &&
      starts[MSA_EXP_SHORT] == 0;
  assign vshort_row_0 = frame_enable && frame_triple && line_start && line_exposure == MSA_EXP_VSHORT && !linear &&
      starts[MSA_EXP_VSHORT] == 0;
  assign in_head = starts[MSA_EXP_LONG] < 32'(frame_stagger);
  assign in_middle = !in_head && starts[MSA_EXP_LONG] < 32'(frame_height);
  assign in_short_tail = starts[MSA_EXP_LONG] >= 32'(frame_height) && starts[MSA_EXP_SHORT] < 32'(frame_height);
  assign in_vshort_tail = starts[MSA_EXP_SHORT] >= 32'(frame_height);

  `MSA_COVER(stagger_1, short_row_0 && frame_stagger == 6'd1)
  `MSA_COVER(stagger_17, short_row_0 && frame_stagger == 6'd17)
  `MSA_COVER(stagger_32, short_row_0 && frame_stagger == 6'd32)
  `MSA_COVER(stagger_vs_1, vshort_row_0 && frame_stagger_vs == 4'd1)
  `MSA_COVER(stagger_vs_8, vshort_row_0 && frame_stagger_vs == 4'd8)
  `MSA_COVER(delay_32, vshort_row_0 && 7'(frame_stagger) + 7'(frame_stagger_vs) == 7'd32)

  `MSA_COVER(line_missing_at_sof, early_sof)
  `MSA_COVER(line_extra, extra_row)
  `MSA_COVER(order_short_for_long, order_err && exposure == MSA_EXP_SHORT)
  `MSA_COVER(order_long_for_short, order_err && exposure == MSA_EXP_LONG)
  `MSA_COVER(order_exposure_3, order_err && exposure == MSA_EXP_ILLEGAL)
  `MSA_COVER(dual_fallback, dual_enter)

  // a line lost in each part of the triple order
  `MSA_COVER(triple_lost_in_head, frame_triple && order_err && in_head)
  `MSA_COVER(triple_lost_in_middle, frame_triple && order_err && in_middle)
  `MSA_COVER(triple_lost_in_short_tail, frame_triple && order_err && in_short_tail)
  `MSA_COVER(triple_lost_in_vshort_tail, frame_triple && gap_err && in_vshort_tail)
endmodule

// clip weights and ratios at the output of msa_sat
module msa_cover_sat
  import msa_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input msa_cfg_t cfg_pipe,
    input logic     out_valid,
    input msa_sat_t sat
);
  localparam msa_weight_t FULL_WEIGHT = msa_weight_t'(256);
  localparam logic [15:0] RATIO_ONE = 16'h0080;
  localparam logic [15:0] RATIO_MAX = 16'h8000;

  logic merge_pixel;
  logic triple_pixel;
  logic clip_by_neighbour;
  logic last_row;
  logic last_col;

  assign merge_pixel = out_valid && !sat.meta.linear && !sat.meta.fill;
  assign triple_pixel = merge_pixel && sat.meta.triple;
  assign clip_by_neighbour = out_valid && !sat.meta.fill && sat.clipped && sat.long_px < cfg_pipe.clip_hi;
  assign last_row = sat.meta.row == cfg_pipe.height - 1'b1;
  assign last_col = sat.meta.col == cfg_pipe.width - 1'b1;

  `MSA_COVER(ratio_1, merge_pixel && cfg_pipe.ratio == RATIO_ONE)
  `MSA_COVER(ratio_256, merge_pixel && cfg_pipe.ratio == RATIO_MAX)
  `MSA_COVER(ratio_vs_at_ratio, triple_pixel && cfg_pipe.ratio_vs == cfg_pipe.ratio)
  `MSA_COVER(ratio_vs_256, triple_pixel && cfg_pipe.ratio_vs == RATIO_MAX)

  `MSA_COVER(clip_below, out_valid && !sat.meta.fill && sat.clip_weight == '0)
  `MSA_COVER(clip_ramp, out_valid && !sat.meta.fill && sat.clip_weight != '0 && sat.clip_weight != FULL_WEIGHT)
  `MSA_COVER(clip_above, out_valid && !sat.meta.fill && sat.clip_weight == FULL_WEIGHT)
  `MSA_COVER(clip_border_top, clip_by_neighbour && sat.meta.row == '0)
  `MSA_COVER(clip_border_bottom, clip_by_neighbour && last_row)
  `MSA_COVER(clip_border_left, clip_by_neighbour && sat.meta.col == '0)
  `MSA_COVER(clip_border_right, clip_by_neighbour && last_col)

  `MSA_COVER(short_clip_below, triple_pixel && sat.short_clip_weight == '0)
  `MSA_COVER(short_clip_ramp, triple_pixel && sat.short_clip_weight != '0 && sat.short_clip_weight != FULL_WEIGHT)
  `MSA_COVER(short_clip_above, triple_pixel && sat.short_clip_weight == FULL_WEIGHT)

  // split frames, by the pipeline set's split bit
  logic split_pixel;
  logic split_triple_pixel;
  logic clip2_inside;

  assign split_pixel = merge_pixel && cfg_pipe.split;
  assign split_triple_pixel = split_pixel && sat.meta.triple;
  assign clip2_inside = sat.short_clip_weight != '0 && sat.short_clip_weight != FULL_WEIGHT;

  `MSA_COVER(split_dual_run, split_pixel && !sat.meta.triple)
  `MSA_COVER(split_triple_run, split_triple_pixel)
  `MSA_COVER(split_clip2_below, split_triple_pixel && sat.short_clip_weight == '0)
  `MSA_COVER(split_clip2_ramp, split_triple_pixel && clip2_inside)
  `MSA_COVER(split_clip2_above, split_triple_pixel && sat.short_clip_weight == FULL_WEIGHT)
endmodule

// split-pixel fallbacks, lost lines and STATUS.SPLIT at the ports of msa_ctrl. The exposure of the
// line that raised an order error is taken from the input port by the testbench, and the lost line
// is the one that was due before it in the row's order.
module msa_cover_split
  import msa_pkg::*;
(
    input logic             clk,
    input logic             core_rst_n,
    input logic             commit,
    input msa_cfg_t         cfg_frame,
    input msa_events_t      events,
    input msa_core_status_t status
);
  logic rst_n;
  logic split_frame;
  logic fell_back;
  logic [1:0] exposure;
  logic split_order_err;

  assign rst_n = core_rst_n;
  assign split_frame = cfg_frame.split && !cfg_frame.linear_force;
  assign exposure = tb.split_input_exposure;
  assign split_order_err = split_frame && events.order_err && !fell_back;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fell_back <= 1'b0;
    else if (commit) fell_back <= 1'b0;
    else if (events.linear_auto || events.dual_auto) fell_back <= 1'b1;
  end

  `MSA_COVER(split_fallback_linear, split_frame && events.linear_auto)
  `MSA_COVER(split_fallback_dual, split_frame && cfg_frame.triple && events.dual_auto)

  `MSA_COVER(split_lost_long, split_order_err && exposure == MSA_EXP_SHORT)
  `MSA_COVER(split_lost_short, split_order_err && exposure == (cfg_frame.triple ? MSA_EXP_VSHORT : MSA_EXP_LONG))
  `MSA_COVER(split_lost_vshort, split_order_err && cfg_frame.triple && exposure == MSA_EXP_LONG)

  `MSA_COVER(status_split_dual, status.head_active && status.split && !status.triple && !status.linear)
  `MSA_COVER(status_split_triple, status.head_active && status.split && status.triple && !status.linear)
  `MSA_COVER(status_split_clear, status.head_active && !status.split)
endmodule

// motion confidence, flicker and the short weight at msa_blend
module msa_cover_blend
  import msa_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input msa_cfg_t    cfg_pipe,
    input logic        in_valid,
    input msa_sat_t    sat,
    input msa_motion_t motion,
    input logic        out_valid,
    input msa_merged_t merged,
    input msa_weight_t weight
);
  localparam msa_weight_t FULL_WEIGHT = msa_weight_t'(256);
  localparam msa_conf_t CONFIDENCE_MAX = msa_conf_t'(63);

  logic blend_merge;
  logic weight_merge;

  assign blend_merge = in_valid && cfg_pipe.motion_en && !sat.meta.linear && !sat.meta.fill;
  assign weight_merge = out_valid && !merged.meta.linear && !merged.meta.fill;

  `MSA_COVER(motion_0, blend_merge && motion.confidence == '0)
  `MSA_COVER(motion_63, blend_merge && motion.confidence == CONFIDENCE_MAX)
  `MSA_COVER(flicker_in_blend, blend_merge && motion.flicker)
  `MSA_COVER(weight_0, weight_merge && weight == '0)
  `MSA_COVER(weight_full, weight_merge && weight == FULL_WEIGHT)
endmodule

`undef MSA_CORE
`undef MSA_DEC
`undef MSA_TRACK
`undef MSA_RD
`undef MSA_DMA
`undef MSA_COVER
`undef MSA_COVER_RESET
