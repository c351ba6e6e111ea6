// The frame width as the control unit keeps it: loaded from the pending set at a commit, unless
// held, and at reset.
module msa_rx_frame_set
  import msa_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  msa_cfg_t                            cfg_commit,
    input  logic                                cfg_keep,
    input  msa_cfg_t                            cfg_pending,
    input  logic                                stopped,
    input  logic          [  MSA_IN_DATA_W-1:0] s_axis_tdata,
    input  logic          [                1:0] s_axis_tuser,
    input  logic                                s_axis_tlast,
    input  logic                                s_axis_tvalid,
    output logic                                s_axis_tready,
    output logic                                commit,
    output logic                                sof_pending,
    output logic                                frame_start,
    output logic                                frame_enable,
    output logic                                frame_linear,
    output msa_col_idx_t                        frame_width,
    output msa_row_idx_t                        frame_height,
    output logic          [                5:0] frame_stagger,
    output logic          [               19:0] frame_gap_max,
    output logic                                line_start,
    output msa_exposure_e                       line_exposure,
    output logic                                line_end,
    output logic                                line_abort,
    output logic                                line_fault,
    output logic                                word_valid,
    output logic          [MSA_WORD_DATA_W-1:0] word_data,
    output logic                                stagger_wake,
    output msa_events_t                         events,
    output logic                                busy
);

  // Only the width is held, because the other fields reach both designs alike and each held
  // bit would add a partition to the proof.
  msa_col_idx_t width_q;
  msa_cfg_t     frame_set;

  always_ff @(posedge clk) begin
    if (!rst_n || (commit && !cfg_keep)) width_q <= cfg_commit.width;
  end

  always_comb begin
    frame_set       = cfg_commit;
    frame_set.width = width_q;
  end

  msa_rx u_rx (
      .cfg_frame(frame_set),
      .*
  );

endmodule
