// reference compression: a bad length table entry at its look-up

// The error-injection register does not reach the length table, so the answer to one look-up is
// forced on the table's read data for the clock in which the read side takes it, then released.
bit comptable_armed;
int comptable_row;
msa_ref_len_t comptable_entry;
int comptable_forced;
longint comptable_force_cycle = -1;
longint comptable_error_cycle = -1;
int comptable_errors;

`ifndef MSA_TB_NETLIST
`ifndef MSA_TB_COMPANION
always @(posedge aclk) begin
  if (comptable_armed && tb.u_dut.u_refdma.len_req === 1'b1 && int'(tb.u_dut.u_refdma.len_row) == comptable_row)
  begin
    comptable_armed = 0;
    comptable_force_cycle = cycle;
    @(negedge aclk);
    force tb.u_dut.u_refdma.u_length_table.rdata = MSA_REF_LEN_W'(comptable_entry);
    @(negedge aclk);
    release tb.u_dut.u_refdma.u_length_table.rdata;
    comptable_forced++;
  end
end

always @(posedge aclk) begin
  if (tb.u_dut.u_refdma.fmt_error === 1'b1) begin
    if (comptable_error_cycle < 0) comptable_error_cycle = cycle;
    comptable_errors++;
  end
end
`endif
`endif

function automatic bit is_comp_table_test(string name);
  return name inside {"comptable_zero", "comptable_raw"};
endfunction

// A stored frame, then a filtering frame whose look-up of one row finds a length of 0 or a raw
// start above B, then a frame that filters against the reference the faulty frame wrote.
task automatic test_comp_table(string kind);
  // clocks from the look-up request to the format error: the answer, its check and the pulse
  localparam int unsigned LOOKUP_BOUND = 4;
  msa_cfg_t cfg = comp_cfg(512, 16, 3);
  int blocks = cfg.width / 8;
  int fault_row = 7;
  refcomp_frame stored;
  refcomp_frame faulty;
  msa_ref_frame table_frame;
  refcomp_begin();
  u_apb.write(MSA_REG_IRQ_ENABLE, REFCOMP_FMT_EVENT);
  stored = refcomp_new("stored", cfg, 0, FILTER_NONE, 1);
  refcomp_run(stored);
  table_frame = refcomp_stored;
  if (table_frame == null) begin
    tb_error("the stored frame left no compressed reference");
    refcomp_end(0);
    return;
  end

  // The model's table takes the same fault, so that its decoding of memory finds it.
  comptable_entry.beats = MSA_REF_BEATS_W'(table_frame.lengths[fault_row]);
  comptable_entry.raw_start = MSA_REF_BEATS_W'(table_frame.raw_starts[fault_row]);
  if (kind == "zero") begin
    comptable_entry.beats = '0;
    table_frame.lengths[fault_row] = 0;
  end else begin
    comptable_entry.raw_start = MSA_REF_BEATS_W'(blocks + 1);
    table_frame.raw_starts[fault_row] = blocks + 1;
  end
  $display("row %0d looks up length %0d, raw start %0d (B = %0d)", fault_row, comptable_entry.beats,
           comptable_entry.raw_start, blocks);

  u_apb.write(MSA_REG_EVENT, REFCOMP_ALL_EVENTS);
  clear_counters();
  faulty = refcomp_new({kind, "_entry"}, cfg, 1, FILTER_UNTIL_BYPASS, 1);
  refcomp_irq_frame = faulty.ref_frame;
  refcomp_irq_armed = 1;
  refcomp_irq_rise = -1;
  refcomp_late_reads = 0;
  comptable_row = fault_row;
  comptable_forced = 0;
  comptable_force_cycle = -1;
  comptable_error_cycle = -1;
  comptable_errors = 0;
  refcomp_prepare(faulty);
  // The look-up of a row comes after the reads of the row before it, which start when the head is
  // at most two rows further back, so the first BYPASS pixel can lie three rows before the fault.
  faulty.fault_low = (fault_row - 3) * faulty.width;
  comptable_armed = 1;
  u_sensor.send_frame_then_blank(faulty);
  tnr_wait(faulty);
  comptable_armed = 0;
  refcomp_finish(faulty);
  refcomp_irq_armed = 0;
  refcomp_irq_frame = null;

  tb_check(comptable_forced == 1, $sformatf("the look-up of row %0d was forced %0d times", fault_row,
                                            comptable_forced));
  tb_check(faulty.fault == MSA_MODEL_FMT_ENTRY && faulty.fault_pixel == fault_row * faulty.width,
           $sformatf("the model found %s at pixel %0d, not a table entry fault at row %0d", faulty.fault.name(),
                     faulty.fault_pixel, fault_row));
  tb_check(comptable_errors == 1, $sformatf("%0d format error pulses in the faulty frame", comptable_errors));
  tb_check(comptable_force_cycle >= 0 && comptable_error_cycle >= comptable_force_cycle &&
           comptable_error_cycle <= comptable_force_cycle + LOOKUP_BOUND,
           $sformatf("look-up of row %0d at cycle %0d, format error at cycle %0d", fault_row,
                     comptable_force_cycle, comptable_error_cycle));
  tb_check(faulty.ref_frame.row_reads[fault_row] == 0,
           $sformatf("%0d bursts read of row %0d, whose entry is bad", faulty.ref_frame.row_reads[fault_row],
                     fault_row));
  expect_events(REFCOMP_FMT_EVENT | event_bit(MSA_EV_FRAME_DONE),
                event_bit(MSA_EV_AXI_ERR) | event_bit(MSA_EV_FRAME_BAD));
  expect_counter(MSA_CNT_REF_FMT, 1, 1);
  expect_counter(MSA_CNT_AXI_RD, 0, 0);
  expect_counter(MSA_CNT_AXI_WR, 0, 0);
  tb_check(refcomp_irq_rise >= 0, "irq never rose in the faulty frame");
  tb_check(refcomp_late_reads == 0, $sformatf("%0d reads requested after irq rose for the format error",
                                              refcomp_late_reads));
  u_apb.write(MSA_REG_EVENT, REFCOMP_ALL_EVENTS);
  // the faulty frame wrote a whole reference, which the next frame filters against
  refcomp_run(refcomp_new("after", cfg, 2, FILTER_ALL, 1));
  refcomp_end(1);
endtask

task automatic run_comp_table_test(string name);
  if (!FRONT) begin
    tb_error($sformatf("%s runs on the front variant only", name));
    return;
  end
`ifdef MSA_TB_NETLIST
  tb_error($sformatf("%s forces a signal inside the design, which a netlist does not keep", name));
`else
  case (name)
    "comptable_zero": fork test_comp_table("zero"); join
    "comptable_raw": fork test_comp_table("raw"); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
`endif
endtask
