// decoder clock while it waits for read beats

function automatic bit is_comp_power_test(string name);
  return name == "comp_power";
endfunction

// The test reads nets inside the read side, which only the front RTL has.
`ifndef MSA_TB_NETLIST
`ifndef MSA_TB_COMPANION
// A clock is a wait for a beat when the decoder holds a row that it has not decoded to its end, no
// beat is offered to it, the code queue has room, and no beat, entry or code has passed its ports
// in that clock or the 8 before it, which is longer than the parser and the extractor take to act
// on the last of them.
localparam int COMP_POWER_QUIET = 8;

bit comp_power_on;
longint unsigned comp_power_entries;
longint unsigned comp_power_codes;
longint unsigned comp_power_row_codes;
int comp_power_quiet;

// read at the falling edge, where the values of the clock have settled
always @(negedge aclk) begin : comp_power_wait
  bit row_open;
  bit port_event;
  row_open = comp_power_codes < comp_power_entries * comp_power_row_codes;
  port_event = u_dut.u_refdma.u_rd.entry_take || u_dut.u_refdma.u_rd.beat_take || u_dut.u_refdma.u_rd.code_push;
  u_dut.u_refdma.u_rd.u_dec_gate.u_power_mon.watch = comp_power_on && u_dut.u_refdma.u_rd.comp &&
      u_dut.u_refdma.u_rd.filtering && row_open && !u_dut.u_refdma.u_rd.dec_beat_valid &&
      u_dut.u_refdma.u_rd.code_ready && !port_event && comp_power_quiet >= COMP_POWER_QUIET;
  comp_power_quiet = port_event ? 0 : comp_power_quiet + 1;
  if (u_dut.u_refdma.u_rd.start) begin
    comp_power_entries = 0;
    comp_power_codes   = 0;
  end else begin
    comp_power_entries += u_dut.u_refdma.u_rd.entry_take;
    comp_power_codes += u_dut.u_refdma.u_rd.code_push;
  end
end

// A compressed frame that filters, at a constant 1,000-clock latency, after the frame that stored
// its reference. The decoder's clock gate must be closed in every clock that waits for a beat.
task automatic test_comp_power();
  msa_cfg_t cfg = comp_cfg(640, 16, 3);
  refcomp_frame stored;
  refcomp_frame filtered;
  longint unsigned waits;
  longint unsigned waits_enabled;
  int decoder = refcomp_power_index("u_refdma.u_rd.u_dec_gate.");
  refcomp_begin();
  if (decoder < 0) begin
    refcomp_end(0);
    return;
  end
  u_mem.set_latency(1000, 1000, 1000, 1000);
  comp_power_row_codes = cfg.width;
  refcomp_run(refcomp_new("stored", cfg, 0, FILTER_NONE, 1));
  filtered = refcomp_new("filtered", cfg, 1, FILTER_ALL, 1);
  power_sizes.push_back(filtered.width * filtered.height);
  u_dut.u_refdma.u_rd.u_dec_gate.u_power_mon.watched = 0;
  u_dut.u_refdma.u_rd.u_dec_gate.u_power_mon.watched_enabled = 0;
  fork
    refcomp_run(filtered);
    begin
      longint unsigned sofs = in_sof_count;
      while (in_sof_count == sofs) @(posedge aclk);
      power_clear_window();
      power_in_window = 1;
      comp_power_on = 1;
      @(power_frame_end);
      comp_power_on = 0;
      power_in_window = 0;
    end
  join
  waits = u_dut.u_refdma.u_rd.u_dec_gate.u_power_mon.watched;
  waits_enabled = u_dut.u_refdma.u_rd.u_dec_gate.u_power_mon.watched_enabled;
  $display("%s: decoder gate enabled in %0d clocks of the frame, %0d clocks waited for a beat, %0d of them enabled",
           filtered.name, power_window[decoder], waits, waits_enabled);
  $display("FIGURE comp_power_decoder_waits %0d", waits);
  $display("FIGURE comp_power_decoder_waits_enabled %0d", waits_enabled);
  tb_check(power_window[decoder] != 0, "the decoder gate never opened in the filtering frame");
  tb_check(waits != 0, "the decoder never waited for a beat, so the case was not exercised");
  tb_check(waits_enabled == 0, $sformatf("decoder gate enabled in %0d of %0d clocks that wait for a beat",
                                         waits_enabled, waits));
  refcomp_end(0);
endtask
`endif
`endif

task automatic run_comp_power_test(string name);
`ifdef MSA_TB_NETLIST
  tb_error($sformatf("%s reads nets inside the design, which a netlist does not keep", name));
`elsif MSA_TB_COMPANION
  tb_error($sformatf("%s runs on the front variant only", name));
`else
  case (name)
    "comp_power": fork test_comp_power(); join
    default: tb_error($sformatf("no test named %s", name));
  endcase
`endif
endtask
