module head_props
  import msa_pkg::*;
#(
    parameter  int unsigned SLOTS       = 4,
    parameter  int unsigned WORDS       = 2,
    parameter  int unsigned CREDITS     = 4,
    parameter  int unsigned HEIGHT_MAX  = 4,
    parameter  int unsigned TAKE_BOUND  = 8,
    parameter  int unsigned FREE_BOUND  = 8,
    // a triple row reads a third word per column group
    parameter  int unsigned TRIPLE_EXTRA = 3,
    localparam int unsigned SLOT_W      = $clog2(SLOTS),
    localparam int unsigned ADDR_W      = $clog2(SLOTS * WORDS)
) (
    input logic                       clk,
    input logic                       frame_ready,
    input logic                       frame_tag,
    input logic                       frame_wide,
    input msa_row_idx_t               frame_height,
    input logic                       head_linear,
    input logic                       head_triple,
    input logic                       head_bad,
    input logic                       push_long,
    input logic                       push_short,
    input logic                       push_vshort,
    input logic          [SLOT_W-1:0] long_front,
    input logic          [SLOT_W-1:0] short_front,
    input logic          [SLOT_W-1:0] vshort_front,
    input logic                       write_busy,
    input logic [MSA_WORD_DATA_W-1:0] rsp_data,
    input logic                       rsp_err,
    input logic                       credit_return,
    input logic                       back_filter,
    input logic                       back_ref_ready,
    input logic                       back_wr_ready,
    input logic                       back_drained,
    input logic                       frame_done
);

  localparam int unsigned CNT_W = $clog2(SLOTS + 1);
  localparam int unsigned PORT_LATENCY = 3;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [CNT_W-1:0] cnt_t;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic                       frame_take;
  logic                       active;
  logic                       head_tag;
  logic                       long_avail;
  logic                       short_avail;
  logic                       vshort_avail;
  logic                       pop;
  logic                       pop_short;
  logic                       pop_vshort;
  logic                       free_long;
  logic                       free_short;
  logic                       free_vshort;
  slot_t                      free_long_slot;
  slot_t                      free_short_slot;
  slot_t                      free_vshort_slot;
  logic                       rd_valid;
  logic          [ADDR_W-1:0] rd_addr;
  msa_exposure_e              rd_exposure;
  logic                       rd_epoch;
  logic                       rd_ready;
  logic                       rsp_valid;
  msa_exposure_e              rsp_exposure;
  logic                       rsp_epoch;
  logic                       issue_valid;
  msa_issue_t                 issue;
  logic                       credits_full;
  logic                       idle_next;
  logic                       take;
  logic                       take_filter;

  msa_stagger_head #(
      .CREDITS    (CREDITS),
      .SLOTS      (SLOTS),
      .WORDS      (WORDS),
      .ISSUE_DRAIN(4)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_ready    (frame_ready),
      .frame_tag      (frame_tag),
      .frame_width    (frame_wide ? msa_col_idx_t'(16) : msa_col_idx_t'(8)),
      .frame_height   (frame_height),
      .frame_take     (frame_take),
      .head_linear    (head_linear),
      .head_triple    (head_triple),
      .head_bad       (head_bad),
      .active         (active),
      .head_tag       (head_tag),
      .long_avail     (long_avail),
      .short_avail    (short_avail),
      .vshort_avail   (vshort_avail),
      .long_front     (long_front),
      .short_front    (short_front),
      .vshort_front   (vshort_front),
      .pop            (pop),
      .pop_short      (pop_short),
      .pop_vshort     (pop_vshort),
      .free_long      (free_long),
      .free_short     (free_short),
      .free_vshort    (free_vshort),
      .free_long_slot (free_long_slot),
      .free_short_slot(free_short_slot),
      .free_vshort_slot(free_vshort_slot),
      .rd_valid       (rd_valid),
      .rd_addr        (rd_addr),
      .rd_exposure    (rd_exposure),
      .rd_epoch       (rd_epoch),
      .rd_ready       (rd_ready),
      .rsp_valid      (rsp_valid),
      .rsp_exposure   (rsp_exposure),
      .rsp_epoch      (rsp_epoch),
      .rsp_data       (rsp_data),
      .rsp_err        (rsp_err),
      .issue_valid    (issue_valid),
      .issue          (issue),
      .credit_return  (credit_return),
      .back_filter    (back_filter),
      .back_ref_ready (back_ref_ready),
      .back_wr_ready  (back_wr_ready),
      .back_drained   (back_drained),
      .take           (take),
      .take_filter    (take_filter),
      .frame_done     (frame_done),
      .credits_full   (credits_full),
      .idle_next      (idle_next)
  );

  // line queues
  cnt_t long_count_q;
  cnt_t short_count_q;
  cnt_t vshort_count_q;

  assign long_avail   = long_count_q != '0;
  assign short_avail  = short_count_q != '0;
  assign vshort_avail = vshort_count_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      long_count_q   <= '0;
      short_count_q  <= '0;
      vshort_count_q <= '0;
    end else begin
      long_count_q   <= long_count_q + cnt_t'(push_long) - cnt_t'(pop);
      short_count_q  <= short_count_q + cnt_t'(push_short) - cnt_t'(pop_short);
      vshort_count_q <= vshort_count_q + cnt_t'(push_vshort) - cnt_t'(pop_vshort);
    end
  end

  // buffer port, writes first and three clocks from grant to data
  logic          port_valid_q   [PORT_LATENCY];
  msa_exposure_e port_exposure_q[PORT_LATENCY];
  logic          port_epoch_q   [PORT_LATENCY];
  logic          write_busy_q;

  assign rd_ready     = rd_valid & ~write_busy;
  assign rsp_valid    = port_valid_q[PORT_LATENCY-1];
  assign rsp_exposure = port_exposure_q[PORT_LATENCY-1];
  assign rsp_epoch    = port_epoch_q[PORT_LATENCY-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < PORT_LATENCY; stage++) port_valid_q[stage] <= 1'b0;
      write_busy_q <= 1'b0;
    end else begin
      port_valid_q[0]    <= rd_ready;
      port_exposure_q[0] <= rd_exposure;
      port_epoch_q[0]    <= rd_epoch;
      for (int stage = 1; stage < PORT_LATENCY; stage++) begin
        port_valid_q[stage]    <= port_valid_q[stage-1];
        port_exposure_q[stage] <= port_exposure_q[stage-1];
        port_epoch_q[stage]    <= port_epoch_q[stage-1];
      end
      write_busy_q <= write_busy;
    end
  end

  // environment
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);

  logic credits_owed;
  logic linear_q;
  logic triple_q;
  logic bad_q;

  assign credits_owed = u_dut.credits_q != CREDIT_W'(CREDITS);

  always_ff @(posedge clk) begin
    linear_q <= head_linear;
    triple_q <= head_triple;
    bad_q    <= head_bad;
  end

  always_comb begin
    if (rst_n) begin
      if (frame_take) begin
        assume (frame_height >= msa_row_idx_t'(1));
        assume (32'(frame_height) <= HEIGHT_MAX);
      end
      // a fallback changes the mode only before the frame's first row is taken, to linear or
      // from triple to dual
      assume (!(head_linear && head_triple));
      if (active && !frame_take) begin
        if (u_dut.rows_q != '0) assume (head_linear == linear_q && head_triple == triple_q);
        else assume ((head_linear || !linear_q) && (!head_triple || triple_q));
      end
      if (bad_q) assume (head_bad || !active);
      if (pop)
        assume (long_front != short_front && long_front != vshort_front &&
            short_front != vshort_front);
      if (long_count_q == cnt_t'(SLOTS)) assume (!push_long);
      if (short_count_q == cnt_t'(SLOTS)) assume (!push_short);
      if (vshort_count_q == cnt_t'(SLOTS)) assume (!push_vshort);
      if (credit_return) assume (credits_owed);
      if (frame_done) assume (u_dut.state_q == 3'd3);
      // the write queue holds the port for one clock at a time
      assume (!(write_busy && write_busy_q));
`ifdef NARROW
      assume (!frame_wide);
`endif
`ifdef PROGRESS
      assume (back_ref_ready);
      assume (back_wr_ready);
      assume (back_drained);
      assume (!head_bad);
      assume (credit_return == credits_owed);
`endif
    end
  end

  // pair release
  logic  held_q;
  logic  held_linear_q;
  logic  held_triple_q;
  slot_t held_long_q;
  slot_t held_short_q;
  slot_t held_vshort_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      if (pop) begin
        held_q        <= 1'b1;
        held_linear_q <= head_linear;
        held_triple_q <= head_triple;
        held_long_q   <= long_front;
        held_short_q  <= short_front;
        held_vshort_q <= vshort_front;
      end else if (free_long || frame_take || u_dut.flush) begin
        held_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      a_pair_ready :
      assert (!pop || long_avail && (head_linear || short_avail) && (!head_triple || vshort_avail));
      a_pair_both : assert (!pop || pop_short == !head_linear && pop_vshort == head_triple);
      a_pair_single : assert (!pop || !held_q);
      a_free_held : assert (!free_long || held_q && free_long_slot == held_long_q);
      a_free_short_held :
      assert (free_short == (free_long && !held_linear_q) &&
          (!free_short || free_short_slot == held_short_q));
      a_free_vshort_held :
      assert (free_vshort == (free_long && held_triple_q) &&
          (!free_vshort || free_vshort_slot == held_vshort_q));
      a_vshort_reads_triple :
      assert (!(rd_valid && rd_exposure == MSA_EXP_VSHORT) || held_q && held_triple_q || u_dut.flush);
      a_read_held_pair : assert (!rd_ready || held_q || u_dut.flush);
    end
  end

  // progress
  logic       pair_waiting;
  logic [7:0] take_wait_q;
  logic [7:0] free_wait_q;

  assign pair_waiting = active && u_dut.running && u_dut.rows_q < u_dut.height_q && long_avail &&
      (head_linear || short_avail) && (!head_triple || vshort_avail);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_wait_q <= '0;
      free_wait_q <= '0;
    end else begin
      take_wait_q <= pair_waiting && !pop ? take_wait_q + 1'b1 : '0;
      free_wait_q <= held_q && !free_long && !frame_take && !u_dut.flush ? free_wait_q + 1'b1 : '0;
    end
  end

`ifdef PROGRESS
  always_comb begin
    if (rst_n) begin
      a_take_bound : assert (32'(take_wait_q) < TAKE_BOUND + (held_triple_q ? TRIPLE_EXTRA : 0));
      a_free_bound : assert (32'(free_wait_q) < FREE_BOUND + (held_triple_q ? TRIPLE_EXTRA : 0));
    end
  end
`endif

  // reachability
  always_comb begin
    if (rst_n) begin
      c_pair_freed : cover (free_short && !free_vshort && u_dut.rows_q == u_dut.height_q);
      c_triple_freed : cover (free_vshort && u_dut.rows_q == u_dut.height_q);
      c_linear_freed : cover (free_long && !free_short && u_dut.rows_q == u_dut.height_q);
      c_take_wait : cover (32'(take_wait_q) == TAKE_BOUND - 2);
      c_free_wait : cover (32'(free_wait_q) == FREE_BOUND - 4);
    end
  end

endmodule
