module msa_ctrl_regs
  import msa_pkg::*;
#(
    parameter  type                apb_req_t = msa_apb_req_t,
    parameter  type                apb_rsp_t = msa_apb_rsp_t,
    parameter  logic        [31:0] ID_VALUE  = MSA_ID_FRONT,
    parameter  msa_cfg_t           CFG_RESET,
    localparam int unsigned        CLAMP_W   = 4,
    localparam int unsigned        INJECT_W  = $bits(msa_inject_t)
) (
    input  logic                            clk,
    // lint_off: the assertions read the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            apb_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            apb_rst_early_n,
    input  logic                            core_rst_early_n,
    // lint_off: PPROT is not decoded, every register is open to every master
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t                        apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t                        apb_rsp_o,
    output msa_cfg_t                        pending,
    output logic                            shadow_hold,
    input  logic                            commit,
    input  logic             [ CLAMP_W-1:0] commit_clamps,
    input  msa_events_t                     events,
    input  msa_core_status_t                status,
    output msa_inject_t                     inject,
    input  logic             [INJECT_W-1:0] inject_ack,
    input  logic                            stopped,
    input  logic                            q_deny,
    output msa_stats_req_t                  stats_req,
    input  msa_stats_rsp_t                  stats_rsp,
    output logic                            irq
);

  localparam int unsigned DATA_W = MSA_APB_DATA_W;
  localparam int unsigned ADDR_W = MSA_APB_ADDR_W;
  localparam int unsigned STRB_W = DATA_W / 8;

  // address regions: 16 segments of two words, 16 counter words, four channel words
  localparam int unsigned TABLE_LSB = 7;
  localparam int unsigned COUNTER_LSB = 6;
  localparam int unsigned COUNTER_SLOTS = 16;
  localparam int unsigned CHANNEL_LSB = 4;

  // register fields
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_LINEAR = 1;
  localparam int unsigned CTRL_TNR_EN = 2;
  localparam int unsigned CTRL_STATS_EN = 3;
  localparam int unsigned CTRL_MOTION = 4;
  localparam int unsigned CTRL_TRIPLE = 5;
  localparam int unsigned CTRL_LFM = 6;
  localparam int unsigned CTRL_SPLIT = 7;
  localparam int unsigned CTRL_REF_COMP = 8;
  localparam int unsigned CTRL_MC = 9;
  localparam int unsigned SHADOW_HOLD = 0;
  localparam int unsigned STATUS_INPUT_ACTIVE = 0;
  localparam int unsigned STATUS_HEAD_ACTIVE = 1;
  localparam int unsigned STATUS_BLANKING = 2;
  localparam int unsigned STATUS_STOPPED = 3;
  localparam int unsigned STATUS_REF_VALID = 4;
  localparam int unsigned STATUS_LINEAR = 5;
  localparam int unsigned STATUS_TRIPLE = 6;
  localparam int unsigned STATUS_SPLIT = 7;
  localparam int unsigned STATUS_BUF = 8;
  localparam int unsigned STATUS_W = 9;
  localparam int unsigned INJECT_STG_SINGLE = 0;
  localparam int unsigned INJECT_STG_DOUBLE = 1;
  localparam int unsigned INJECT_LBUF_SINGLE = 2;
  localparam int unsigned INJECT_LBUF_DOUBLE = 3;
  localparam int unsigned INJECT_LBUF_VS_SINGLE = 4;
  localparam int unsigned INJECT_LBUF_VS_DOUBLE = 5;
  localparam int unsigned CFA_PATTERN = 0;
  localparam int unsigned CFA_PHASE_LSB = 1;
  localparam int unsigned HIGH_HALF_LSB = 16;
  localparam int unsigned GAIN_SHIFT_LSB = 16;
  localparam int unsigned PARAM_GAIN_LSB = 16;
  localparam int unsigned PARAM_SHIFT_LSB = 24;
  localparam int unsigned WR_MAX_LSB = 8;
  localparam int unsigned ENC_NSEG_LSB = 8;
  localparam int unsigned REF_NSEG_LSB = 16;
  localparam int unsigned SEG_SHIFT_LSB = 16;
  localparam int unsigned MC_DY_LSB = 16;
  localparam int unsigned ALIGN_W = 8;

  // the companion has no reference, so its STATUS.BUF reads 0
  localparam bit FRONT = ID_VALUE == MSA_ID_FRONT;

  typedef logic [DATA_W-1:0] word_t;

  typedef struct packed {
    logic aligned;
    logic in_window;
    logic dec;
    logic enc;
    logic refc;
    logic mot_a;
    logic mot_b;
    logic mot2_a;
    logic mot2_b;
    logic counter;
  } decode_t;

  function automatic decode_t decode_address(input logic [ADDR_W-1:0] address);
    decode_t result;
    result.aligned = address[1:0] == 2'b00;
    result.in_window = address >= MSA_REG_STATS_BASE;
    result.dec = address[ADDR_W-1:TABLE_LSB] == MSA_REG_DEC_SEG0[ADDR_W-1:TABLE_LSB];
    result.enc = address[ADDR_W-1:TABLE_LSB] == MSA_REG_ENC_SEG0[ADDR_W-1:TABLE_LSB];
    result.refc = address[ADDR_W-1:TABLE_LSB] == MSA_REG_REF_SEG0[ADDR_W-1:TABLE_LSB];
    result.mot_a = address[ADDR_W-1:CHANNEL_LSB] == MSA_REG_MOT_A0[ADDR_W-1:CHANNEL_LSB];
    result.mot_b = address[ADDR_W-1:CHANNEL_LSB] == MSA_REG_MOT_B0[ADDR_W-1:CHANNEL_LSB];
    result.mot2_a = address[ADDR_W-1:CHANNEL_LSB] == MSA_REG_MOT2_A0[ADDR_W-1:CHANNEL_LSB];
    result.mot2_b = address[ADDR_W-1:CHANNEL_LSB] == MSA_REG_MOT2_B0[ADDR_W-1:CHANNEL_LSB];
    result.counter = address[ADDR_W-1:COUNTER_LSB] == MSA_REG_CNT0[ADDR_W-1:COUNTER_LSB] &&
        32'(address[COUNTER_LSB-1:2]) < MSA_NUM_COUNTERS;
    return result;
  endfunction

  logic                                              psel;
  logic                                              access;
  logic                                              pwrite;
  logic        [          ADDR_W-1:0]                addr;
  logic                                              setup;
  word_t                                             pwdata;
  logic        [          STRB_W-1:0]                pstrb;
  word_t                                             byte_mask;
  logic                                              aligned;
  logic                                              in_window;
  logic                                              dec_region;
  logic                                              enc_region;
  logic                                              ref_region;
  logic                                              counter_region;
  logic                                              mot_a_region;
  logic                                              mot_b_region;
  logic                                              mot2_a_region;
  logic                                              mot2_b_region;
  decode_t                                           decode_q;
  logic        [                 3:0]                seg;
  logic        [                 3:0]                counter_index;
  logic        [                 1:0]                channel;
  logic                                              seg_high;
  logic                                              reg_hit;
  word_t                                             reg_data;
  word_t                                             write_value;
  logic        [  MSA_NUM_EVENTS-1:0]                write_ones;
  logic                                              core_down;
  logic                                              window_read;
  logic                                              window_abort;
  logic                                              respond;
  logic                                              error;
  logic                                              write_fire;
  logic                                              write_q;
  word_t                                             merged_value;
  logic        [  MSA_NUM_EVENTS-1:0]                merged_ones;
  word_t                                             read_data;
  logic                                              pready_q;
  logic                                              pslverr_q;
  word_t                                             prdata_q;

  msa_cfg_t                                          pending_q;
  logic                                              shadow_hold_q;
  logic        [        INJECT_W-1:0]                inject_q;
  logic        [        INJECT_W-1:0]                inject_set;
  logic        [        INJECT_W-1:0]                inject_done;
  msa_inject_t                                       ack;

  logic        [  MSA_NUM_EVENTS-1:0]                event_status;
  logic        [  MSA_NUM_EVENTS-1:0]                event_clear;
  logic        [  MSA_NUM_EVENTS-1:0]                irq_enable;
  logic                                              irq_enable_load;
  logic        [MSA_NUM_COUNTERS-1:0]                counter_clear;
  logic        [MSA_NUM_COUNTERS-1:0][MSA_CNT_W-1:0] counters;
  logic        [   COUNTER_SLOTS-1:0][MSA_CNT_W-1:0] counter_words;
  logic        [        STATUS_W-1:0]                status_bits;

  // apb request
  assign psel   = apb_req_i.psel;
  assign setup  = apb_req_i.psel & ~apb_req_i.penable;
  assign access = apb_req_i.psel & apb_req_i.penable;
  assign pwrite = apb_req_i.pwrite;
  assign pwdata = apb_req_i.pwdata;
  assign pstrb  = apb_req_i.pstrb;

  // The address and its decode are taken in the setup phase, so the access phase works from
  // registers. Every setup phase loads them before an access reads them, so they need no reset.
  always_ff @(posedge clk) begin
    if (setup) begin
      addr     <= apb_req_i.paddr;
      decode_q <= decode_address(apb_req_i.paddr);
    end
  end

  for (genvar lane = 0; lane < STRB_W; lane++) begin : g_byte_mask
    assign byte_mask[lane*8+:8] = {8{pstrb[lane]}};
  end

  // address decode
  assign aligned = decode_q.aligned;
  assign in_window = decode_q.in_window;
  assign dec_region = decode_q.dec;
  assign enc_region = decode_q.enc;
  assign ref_region = decode_q.refc;
  assign mot_a_region = decode_q.mot_a;
  assign mot_b_region = decode_q.mot_b;
  assign mot2_a_region = decode_q.mot2_a;
  assign mot2_b_region = decode_q.mot2_b;
  assign counter_region = decode_q.counter;
  assign counter_index = addr[COUNTER_LSB-1:2];
  assign seg = addr[TABLE_LSB-1:3];
  assign seg_high = addr[2];
  assign channel = addr[CHANNEL_LSB-1:2];

  assign counter_words = counters;

  // register read image
  always_comb begin
    reg_hit  = aligned;
    reg_data = '0;
    if (dec_region) begin
      if (seg_high) begin
        reg_data[MSA_LIN_W-1:0] = pending_q.dec[seg].start_value;
      end else begin
        reg_data[MSA_CODE_W-1:0]                                 = pending_q.dec[seg].start_code;
        reg_data[SEG_SHIFT_LSB+:$bits(pending_q.dec[seg].shift)] = pending_q.dec[seg].shift;
      end
    end else if (enc_region) begin
      if (seg_high) begin
        reg_data[MSA_OUT_W-1:0] = pending_q.enc[seg].start_value;
      end else begin
        reg_data[MSA_CODE_W-1:0]                                 = pending_q.enc[seg].start_code;
        reg_data[SEG_SHIFT_LSB+:$bits(pending_q.enc[seg].shift)] = pending_q.enc[seg].shift;
      end
    end else if (ref_region) begin
      if (seg_high) begin
        reg_data[MSA_REF_LIN_W-1:0] = pending_q.refc[seg].start_value;
      end else begin
        reg_data[MSA_REF_CODE_W-1:0]                              = pending_q.refc[seg].start_code;
        reg_data[SEG_SHIFT_LSB+:$bits(pending_q.refc[seg].shift)] = pending_q.refc[seg].shift;
      end
    end else if (mot_a_region) begin
      reg_data[23:0] = pending_q.mot_a[channel];
    end else if (mot_b_region) begin
      reg_data = pending_q.mot_b[channel];
    end else if (mot2_a_region) begin
      reg_data[23:0] = pending_q.mot2_a[channel];
    end else if (mot2_b_region) begin
      reg_data = pending_q.mot2_b[channel];
    end else if (counter_region) begin
      reg_data[MSA_CNT_W-1:0] = counter_words[counter_index];
    end else begin
      case (addr)
        MSA_REG_ID: reg_data = ID_VALUE;
        MSA_REG_CTRL: begin
          reg_data[CTRL_ENABLE]   = pending_q.enable;
          reg_data[CTRL_LINEAR]   = pending_q.linear_force;
          reg_data[CTRL_TNR_EN]   = pending_q.tnr_en;
          reg_data[CTRL_STATS_EN] = pending_q.stats_en;
          reg_data[CTRL_MOTION]   = pending_q.motion_en;
          reg_data[CTRL_TRIPLE]   = pending_q.triple;
          reg_data[CTRL_LFM]      = pending_q.lfm;
          reg_data[CTRL_SPLIT]    = pending_q.split;
          reg_data[CTRL_REF_COMP] = pending_q.ref_comp;
          reg_data[CTRL_MC]       = pending_q.mc;
        end
        MSA_REG_SHADOW: reg_data[SHADOW_HOLD] = shadow_hold_q;
        MSA_REG_STATUS: reg_data[STATUS_W-1:0] = status_bits;
        MSA_REG_EVENT: reg_data[MSA_NUM_EVENTS-1:0] = event_status;
        MSA_REG_IRQ_ENABLE: reg_data[MSA_NUM_EVENTS-1:0] = irq_enable;
        MSA_REG_IRQ_STATUS: reg_data[MSA_NUM_EVENTS-1:0] = event_status & irq_enable;
        MSA_REG_ECC_INJECT: reg_data[INJECT_W-1:0] = inject_q;
        MSA_REG_WIDTH: reg_data[MSA_COL_W-1:0] = pending_q.width;
        MSA_REG_HEIGHT: reg_data[MSA_ROW_W-1:0] = pending_q.height;
        MSA_REG_STAGGER: reg_data[5:0] = pending_q.stagger;
        MSA_REG_LINE_GAP_MAX: reg_data[19:0] = pending_q.line_gap_max;
        MSA_REG_CFA: begin
          reg_data[CFA_PATTERN]      = pending_q.cfa_pattern;
          reg_data[CFA_PHASE_LSB+:2] = pending_q.cfa_phase;
        end
        MSA_REG_RATIO: reg_data[15:0] = pending_q.ratio;
        MSA_REG_BLACK_LEVEL01: reg_data = {pending_q.black_level[1], pending_q.black_level[0]};
        MSA_REG_BLACK_LEVEL23: reg_data = {pending_q.black_level[3], pending_q.black_level[2]};
        MSA_REG_CLIP_LO: reg_data[MSA_LIN_W-1:0] = pending_q.clip_lo;
        MSA_REG_CLIP_HI: reg_data[MSA_LIN_W-1:0] = pending_q.clip_hi;
        MSA_REG_CLIP_GAIN: begin
          reg_data[15:0]              = pending_q.clip_gain;
          reg_data[GAIN_SHIFT_LSB+:5] = pending_q.clip_shift;
        end
        MSA_REG_MOT_PARAM: begin
          reg_data[11:0]               = pending_q.mot_gain.offset;
          reg_data[PARAM_GAIN_LSB+:8]  = pending_q.mot_gain.gain;
          reg_data[PARAM_SHIFT_LSB+:4] = pending_q.mot_gain.shift;
        end
        MSA_REG_LEAN_LEVEL: reg_data[MSA_LIN_W-1:0] = pending_q.lean_level;
        MSA_REG_TNR_A: reg_data[23:0] = pending_q.tnr_a;
        MSA_REG_TNR_B: reg_data = pending_q.tnr_b;
        MSA_REG_TNR_PARAM: begin
          reg_data[11:0]               = pending_q.tnr_gain.offset;
          reg_data[PARAM_GAIN_LSB+:8]  = pending_q.tnr_gain.gain;
          reg_data[PARAM_SHIFT_LSB+:4] = pending_q.tnr_gain.shift;
        end
        MSA_REG_TNR_K: begin
          reg_data[MSA_WEIGHT_W-1:0]            = pending_q.k_min;
          reg_data[HIGH_HALF_LSB+:MSA_WEIGHT_W] = pending_q.k_max;
        end
        MSA_REG_REF_BASE: reg_data[DATA_W-1:ALIGN_W] = pending_q.ref_base[MSA_AXI_ADDR_W-1:ALIGN_W];
        MSA_REG_REF_STRIDE: reg_data[23:ALIGN_W] = pending_q.ref_stride[23:ALIGN_W];
        MSA_REG_DMA_LIMIT: begin
          reg_data[3:0]           = pending_q.la_max;
          reg_data[WR_MAX_LSB+:4] = pending_q.wr_max;
        end
        MSA_REG_REF_BASE_B: begin
          reg_data[DATA_W-1:ALIGN_W] = pending_q.ref_base_b[MSA_AXI_ADDR_W-1:ALIGN_W];
        end
        MSA_REG_STATS_ZONE: begin
          reg_data[MSA_COL_W-1:0]            = pending_q.zone_width;
          reg_data[HIGH_HALF_LSB+:MSA_ROW_W] = pending_q.zone_height;
        end
        MSA_REG_MC_VEC: begin
          reg_data[MSA_MC_DX_W-1:0]        = pending_q.mc_dx;
          reg_data[MC_DY_LSB+:MSA_MC_DY_W] = pending_q.mc_dy;
        end
        MSA_REG_PWL_NSEG: begin
          reg_data[MSA_SEG_W-1:0]           = pending_q.dec_nseg;
          reg_data[ENC_NSEG_LSB+:MSA_SEG_W] = pending_q.enc_nseg;
          reg_data[REF_NSEG_LSB+:MSA_SEG_W] = pending_q.ref_nseg;
        end
        MSA_REG_STAGGER_VS: reg_data[3:0] = pending_q.stagger_vs;
        MSA_REG_RATIO_VS: reg_data[15:0] = pending_q.ratio_vs;
        MSA_REG_LEAN_LEVEL2: reg_data[23:0] = pending_q.lean_level2;
        MSA_REG_LFM: reg_data[MSA_CONF_W-1:0] = pending_q.lfm_min;
        MSA_REG_CLIP2_LO: reg_data[MSA_LIN_W-1:0] = pending_q.clip2_lo;
        MSA_REG_CLIP2_HI: reg_data[MSA_LIN_W-1:0] = pending_q.clip2_hi;
        MSA_REG_CLIP2_GAIN: begin
          reg_data[15:0]              = pending_q.clip2_gain;
          reg_data[GAIN_SHIFT_LSB+:5] = pending_q.clip2_shift;
        end
        MSA_REG_BLACK_S01: reg_data = {pending_q.black_s[1], pending_q.black_s[0]};
        MSA_REG_BLACK_S23: reg_data = {pending_q.black_s[3], pending_q.black_s[2]};
        MSA_REG_BLACK_VS01: reg_data = {pending_q.black_vs[1], pending_q.black_vs[0]};
        MSA_REG_BLACK_VS23: reg_data = {pending_q.black_vs[3], pending_q.black_vs[2]};
        default: reg_hit = 1'b0;
      endcase
    end
  end

  // transfer control
  // The early copies of the resets are low whenever the resets are, and one clock sooner, so no
  // transfer completes in the clock that a reset reaches the registers.
  assign core_down = ~core_rst_early_n;
  assign window_read = access & in_window & ~pwrite & aligned;
  assign window_abort = core_down | status.blanking;

  // A transfer is sampled in its first access clock, or a window read in the clock that the
  // statistics unit answers, and completes in the next clock from the response registers, so no
  // path runs from an APB input to an APB output. A waiting window read ends with an error as
  // soon as the core enters reset or blanking, so the statistics unit can never hold the bus.
  assign respond = access & ~pready_q & apb_rst_early_n & ~stopped &
      (~window_read | window_abort | stats_rsp.ready);

  always_comb begin
    if (in_window) begin
      error = pwrite | ~aligned | window_abort | stats_rsp.error;
    end else begin
      error = ~reg_hit | (addr == MSA_REG_STATUS & core_down);
    end
  end

  always_comb begin
    read_data = '0;
    if (!pwrite && !error) begin
      read_data = in_window ? stats_rsp.data : reg_data;
    end
  end

  // apb response
  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= respond;
      pslverr_q <= respond & error;
    end
  end

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      prdata_q <= '0;
    end else if (respond) begin
      prdata_q <= read_data;
    end
  end

  // The early copy of the register reset is itself a register, so masking PREADY with it keeps
  // the port registered and holds back a transfer in the clock before the reset.
  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = pready_q & apb_rst_early_n;
    apb_rsp_o.pslverr = pslverr_q;
    apb_rsp_o.prdata  = prdata_q;
  end

  assign stats_req.valid = window_read & ~pready_q & ~window_abort & apb_rst_early_n & ~stopped;
  assign stats_req.addr = addr;

  // register writes
  // A write is sampled with its response in the first access clock and takes effect in the
  // clock that the transfer completes. The enables come from registers, so PSEL and the decode
  // stay out of the pending set's load path. The value is merged from the register in the
  // sampling clock, which only a completing APB write could change.
  assign merged_value = (reg_data & ~byte_mask) | (pwdata & byte_mask);
  assign merged_ones = pwdata[MSA_NUM_EVENTS-1:0] & byte_mask[MSA_NUM_EVENTS-1:0];

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= respond & pwrite & ~in_window & aligned;
    end
  end

  always_ff @(posedge clk) begin
    if (respond && pwrite) begin
      write_value <= merged_value;
      write_ones  <= merged_ones;
    end
  end

  assign write_fire = write_q & apb_rst_early_n;

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      pending_q <= CFG_RESET;
    end else if (write_fire) begin
      if (dec_region) begin
        if (seg_high) begin
          pending_q.dec[seg].start_value <= write_value[MSA_LIN_W-1:0];
        end else begin
          pending_q.dec[seg].start_code <= write_value[MSA_CODE_W-1:0];
          pending_q.dec[seg].shift      <= write_value[SEG_SHIFT_LSB+:4];
        end
      end else if (enc_region) begin
        if (seg_high) begin
          pending_q.enc[seg].start_value <= write_value[MSA_OUT_W-1:0];
        end else begin
          pending_q.enc[seg].start_code <= write_value[MSA_CODE_W-1:0];
          pending_q.enc[seg].shift      <= write_value[SEG_SHIFT_LSB+:5];
        end
      end else if (ref_region) begin
        if (seg_high) begin
          pending_q.refc[seg].start_value <= write_value[MSA_REF_LIN_W-1:0];
        end else begin
          pending_q.refc[seg].start_code <= write_value[MSA_REF_CODE_W-1:0];
          pending_q.refc[seg].shift      <= write_value[SEG_SHIFT_LSB+:5];
        end
      end else if (mot_a_region) begin
        pending_q.mot_a[channel] <= write_value[23:0];
      end else if (mot_b_region) begin
        pending_q.mot_b[channel] <= write_value;
      end else if (mot2_a_region) begin
        pending_q.mot2_a[channel] <= write_value[23:0];
      end else if (mot2_b_region) begin
        pending_q.mot2_b[channel] <= write_value;
      end else begin
        case (addr)
          MSA_REG_CTRL: begin
            pending_q.enable       <= write_value[CTRL_ENABLE];
            pending_q.linear_force <= write_value[CTRL_LINEAR];
            pending_q.tnr_en       <= write_value[CTRL_TNR_EN];
            pending_q.stats_en     <= write_value[CTRL_STATS_EN];
            pending_q.motion_en    <= write_value[CTRL_MOTION];
            pending_q.triple       <= write_value[CTRL_TRIPLE];
            pending_q.lfm          <= write_value[CTRL_LFM];
            pending_q.split        <= write_value[CTRL_SPLIT];
            pending_q.ref_comp     <= write_value[CTRL_REF_COMP];
            pending_q.mc           <= write_value[CTRL_MC];
          end
          MSA_REG_WIDTH: pending_q.width <= write_value[MSA_COL_W-1:0];
          MSA_REG_HEIGHT: pending_q.height <= write_value[MSA_ROW_W-1:0];
          MSA_REG_STAGGER: pending_q.stagger <= write_value[5:0];
          MSA_REG_LINE_GAP_MAX: pending_q.line_gap_max <= write_value[19:0];
          MSA_REG_CFA: begin
            pending_q.cfa_pattern <= msa_cfa_pattern_e'(write_value[CFA_PATTERN]);
            pending_q.cfa_phase   <= write_value[CFA_PHASE_LSB+:2];
          end
          MSA_REG_RATIO: pending_q.ratio <= write_value[15:0];
          MSA_REG_BLACK_LEVEL01: begin
            pending_q.black_level[0] <= write_value[MSA_LIN_W-1:0];
            pending_q.black_level[1] <= write_value[HIGH_HALF_LSB+:MSA_LIN_W];
          end
          MSA_REG_BLACK_LEVEL23: begin
            pending_q.black_level[2] <= write_value[MSA_LIN_W-1:0];
            pending_q.black_level[3] <= write_value[HIGH_HALF_LSB+:MSA_LIN_W];
          end
          MSA_REG_CLIP_LO: pending_q.clip_lo <= write_value[MSA_LIN_W-1:0];
          MSA_REG_CLIP_HI: pending_q.clip_hi <= write_value[MSA_LIN_W-1:0];
          MSA_REG_CLIP_GAIN: begin
            pending_q.clip_gain  <= write_value[15:0];
            pending_q.clip_shift <= write_value[GAIN_SHIFT_LSB+:5];
          end
          MSA_REG_MOT_PARAM: begin
            pending_q.mot_gain.offset <= write_value[11:0];
            pending_q.mot_gain.gain   <= write_value[PARAM_GAIN_LSB+:8];
            pending_q.mot_gain.shift  <= write_value[PARAM_SHIFT_LSB+:4];
          end
          MSA_REG_LEAN_LEVEL: pending_q.lean_level <= write_value[MSA_LIN_W-1:0];
          MSA_REG_TNR_A: pending_q.tnr_a <= write_value[23:0];
          MSA_REG_TNR_B: pending_q.tnr_b <= write_value;
          MSA_REG_TNR_PARAM: begin
            pending_q.tnr_gain.offset <= write_value[11:0];
            pending_q.tnr_gain.gain   <= write_value[PARAM_GAIN_LSB+:8];
            pending_q.tnr_gain.shift  <= write_value[PARAM_SHIFT_LSB+:4];
          end
          MSA_REG_TNR_K: begin
            pending_q.k_min <= write_value[MSA_WEIGHT_W-1:0];
            pending_q.k_max <= write_value[HIGH_HALF_LSB+:MSA_WEIGHT_W];
          end
          MSA_REG_REF_BASE: pending_q.ref_base <= {write_value[DATA_W-1:ALIGN_W], ALIGN_W'(0)};
          MSA_REG_REF_STRIDE: pending_q.ref_stride <= {write_value[23:ALIGN_W], ALIGN_W'(0)};
          MSA_REG_DMA_LIMIT: begin
            pending_q.la_max <= write_value[3:0];
            pending_q.wr_max <= write_value[WR_MAX_LSB+:4];
          end
          MSA_REG_REF_BASE_B: pending_q.ref_base_b <= {write_value[DATA_W-1:ALIGN_W], ALIGN_W'(0)};
          MSA_REG_STATS_ZONE: begin
            pending_q.zone_width  <= write_value[MSA_COL_W-1:0];
            pending_q.zone_height <= write_value[HIGH_HALF_LSB+:MSA_ROW_W];
          end
          MSA_REG_MC_VEC: begin
            pending_q.mc_dx <= write_value[MSA_MC_DX_W-1:0];
            pending_q.mc_dy <= write_value[MC_DY_LSB+:MSA_MC_DY_W];
          end
          MSA_REG_PWL_NSEG: begin
            pending_q.dec_nseg <= write_value[MSA_SEG_W-1:0];
            pending_q.enc_nseg <= write_value[ENC_NSEG_LSB+:MSA_SEG_W];
            pending_q.ref_nseg <= write_value[REF_NSEG_LSB+:MSA_SEG_W];
          end
          MSA_REG_STAGGER_VS: pending_q.stagger_vs <= write_value[3:0];
          MSA_REG_RATIO_VS: pending_q.ratio_vs <= write_value[15:0];
          MSA_REG_LEAN_LEVEL2: pending_q.lean_level2 <= write_value[23:0];
          MSA_REG_LFM: pending_q.lfm_min <= write_value[MSA_CONF_W-1:0];
          MSA_REG_CLIP2_LO: pending_q.clip2_lo <= write_value[MSA_LIN_W-1:0];
          MSA_REG_CLIP2_HI: pending_q.clip2_hi <= write_value[MSA_LIN_W-1:0];
          MSA_REG_CLIP2_GAIN: begin
            pending_q.clip2_gain  <= write_value[15:0];
            pending_q.clip2_shift <= write_value[GAIN_SHIFT_LSB+:5];
          end
          MSA_REG_BLACK_S01: begin
            pending_q.black_s[0] <= write_value[MSA_LIN_W-1:0];
            pending_q.black_s[1] <= write_value[HIGH_HALF_LSB+:MSA_LIN_W];
          end
          MSA_REG_BLACK_S23: begin
            pending_q.black_s[2] <= write_value[MSA_LIN_W-1:0];
            pending_q.black_s[3] <= write_value[HIGH_HALF_LSB+:MSA_LIN_W];
          end
          MSA_REG_BLACK_VS01: begin
            pending_q.black_vs[0] <= write_value[MSA_LIN_W-1:0];
            pending_q.black_vs[1] <= write_value[HIGH_HALF_LSB+:MSA_LIN_W];
          end
          MSA_REG_BLACK_VS23: begin
            pending_q.black_vs[2] <= write_value[MSA_LIN_W-1:0];
            pending_q.black_vs[3] <= write_value[HIGH_HALF_LSB+:MSA_LIN_W];
          end
          default: ;
        endcase
      end
    end
  end

  // live registers
  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      shadow_hold_q <= 1'b0;
    end else if (write_fire && addr == MSA_REG_SHADOW) begin
      shadow_hold_q <= write_value[SHADOW_HOLD];
    end
  end

  assign event_clear = (write_fire && addr == MSA_REG_EVENT) ? write_ones : '0;
  assign irq_enable_load = write_fire && addr == MSA_REG_IRQ_ENABLE;

  for (genvar index = 0; index < MSA_NUM_COUNTERS; index++) begin : g_counter_clear
    assign counter_clear[index] = write_fire & counter_region & (32'(counter_index) == index);
  end

  // ecc injection, an arm in the clock of an acknowledge stays armed
  assign ack = core_rst_early_n ? msa_inject_t'(inject_ack) : '0;

  always_comb begin
    inject_done                        = '0;
    inject_done[INJECT_STG_SINGLE]     = ack.stg_single;
    inject_done[INJECT_STG_DOUBLE]     = ack.stg_double;
    inject_done[INJECT_LBUF_SINGLE]    = ack.lbuf_single;
    inject_done[INJECT_LBUF_DOUBLE]    = ack.lbuf_double;
    inject_done[INJECT_LBUF_VS_SINGLE] = ack.lbuf_vs_single;
    inject_done[INJECT_LBUF_VS_DOUBLE] = ack.lbuf_vs_double;
  end

  assign inject_set = (write_fire && addr == MSA_REG_ECC_INJECT) ? write_ones[INJECT_W-1:0] : '0;

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      inject_q <= '0;
    end else if (|{inject_set, inject_done}) begin
      inject_q <= (inject_q & ~inject_done) | inject_set;
    end
  end

  always_comb begin
    inject                = '0;
    inject.stg_single     = inject_q[INJECT_STG_SINGLE];
    inject.stg_double     = inject_q[INJECT_STG_DOUBLE];
    inject.lbuf_single    = inject_q[INJECT_LBUF_SINGLE];
    inject.lbuf_double    = inject_q[INJECT_LBUF_DOUBLE];
    inject.lbuf_vs_single = inject_q[INJECT_LBUF_VS_SINGLE];
    inject.lbuf_vs_double = inject_q[INJECT_LBUF_VS_DOUBLE];
  end

  // events, counters and interrupt
  msa_ctrl_event u_event (
      .clk             (clk),
      .rst_n           (apb_rst_n),
      .capture_en      (core_rst_early_n),
      .events          (events),
      .frame_start     (commit),
      .clamp_count     (commit_clamps),
      .q_deny          (q_deny),
      .event_clear     (event_clear),
      .irq_enable_load (irq_enable_load),
      .irq_enable_value(write_value[MSA_NUM_EVENTS-1:0]),
      .counter_clear   (counter_clear),
      .event_status    (event_status),
      .irq_enable      (irq_enable),
      .counters        (counters),
      .irq             (irq)
  );

  // status
  always_comb begin
    status_bits                      = '0;
    status_bits[STATUS_INPUT_ACTIVE] = status.input_active;
    status_bits[STATUS_HEAD_ACTIVE]  = status.head_active;
    status_bits[STATUS_BLANKING]     = status.blanking;
    status_bits[STATUS_STOPPED]      = stopped;
    status_bits[STATUS_REF_VALID]    = status.ref_valid;
    status_bits[STATUS_LINEAR]       = status.linear;
    status_bits[STATUS_TRIPLE]       = status.triple;
    status_bits[STATUS_SPLIT]        = status.split;
    status_bits[STATUS_BUF]          = FRONT & status.ref_buffer;
  end

  assign pending     = pending_q;
  assign shadow_hold = shadow_hold_q;

  // assertions
  // Antecedents also carry the sampled reset, because disable iff sees the reset after the edge
  // that releases it.
  // verilog_format: off
  // presetn is synchronized to the ungated clk, so no reset slips between two edges
  a_apb_setup_to_access :
  assert property (@(posedge clk) disable iff (apb_rst_n !== 1'b1)
      apb_rst_n && psel && !apb_req_i.penable |=> psel && apb_req_i.penable);

  // presetn is synchronized to the ungated clk, so no reset slips between two edges
  a_apb_address_held :
  assert property (@(posedge clk) disable iff (apb_rst_n !== 1'b1)
      setup |=> $stable(apb_req_i.paddr) && $stable(pwrite));

  // presetn is synchronized to the ungated clk, so no reset slips between two edges
  a_apb_stable_in_access :
  assert property (@(posedge clk) disable iff (apb_rst_n !== 1'b1)
      apb_rst_n && access && !apb_rsp_o.pready
      |=> access && $stable({apb_req_i.paddr, pwrite, pwdata, pstrb}));

  a_response_in_access :
  assert property (@(posedge clk) disable iff (apb_rst_n !== 1'b1) pready_q |-> access);

  // presetn is synchronized to the ungated clk, so no reset slips between two edges
  a_response_one_clock :
  assert property (@(posedge clk) disable iff (apb_rst_n !== 1'b1) pready_q |=> !pready_q);

  a_response_not_stopped :
  assert property (@(posedge clk) disable iff (apb_rst_n !== 1'b1) pready_q |-> !stopped);

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (apb_rst_n !== 1'b1) pslverr_q |-> pready_q);

  a_pready_low_in_reset :
  assert property (@(posedge clk) !apb_rst_n |-> !apb_rsp_o.pready);

  a_pready_low_stopped :
  assert property (@(posedge clk) stopped |-> !apb_rsp_o.pready);

  a_stats_req_in_access :
  assert property (@(posedge clk) disable iff (apb_rst_n !== 1'b1)
      stats_req.valid |-> window_read && !pready_q && !status.blanking && !core_down);

  // both resets are synchronized to the ungated clk, so none slips between two edges
  a_stats_req_held :
  assert property (@(posedge clk) disable iff (apb_rst_n !== 1'b1)
      apb_rst_n && stats_req.valid && !stats_rsp.ready
      |=> stats_req.valid || window_abort || stopped || !apb_rst_early_n);

  // both resets are synchronized to the ungated clk, so none slips between two edges
  a_inject_held :
  assert property (@(posedge clk) disable iff (apb_rst_n !== 1'b1)
      apb_rst_n && inject_done == '0 |=> (inject_q & $past(inject_q)) == $past(inject_q));

  a_status_split_in_head :
  assert property (@(posedge clk) disable iff (apb_rst_n !== 1'b1)
      status_bits[STATUS_SPLIT] |-> status_bits[STATUS_HEAD_ACTIVE] && !status_bits[STATUS_LINEAR]);

  // captures across a core reset
  a_deny_captured :
  assert property (@(posedge clk) disable iff (apb_rst_n !== 1'b1)
      apb_rst_n && q_deny |=> event_status[MSA_EV_Q_DENY]);

  a_core_reset_no_capture :
  assert property (@(posedge clk) disable iff (apb_rst_n !== 1'b1)
      apb_rst_n && !core_rst_early_n
      |=> (event_status & ~$past(event_status) & ~(MSA_NUM_EVENTS'(1) << MSA_EV_Q_DENY)) == '0);

  for (genvar index = 0; index < MSA_NUM_COUNTERS; index++) begin : g_counter_reset_check
    a_core_reset_no_count :
    assert property (@(posedge clk) disable iff (apb_rst_n !== 1'b1)
        apb_rst_n && !core_rst_early_n |=> counters[index] <= $past(counters[index]));
  end

  // presetn is synchronized to the ungated clk, so no reset slips between two edges
  a_ctrl_split_read_back :
  assert property (@(posedge clk) disable iff (apb_rst_n !== 1'b1)
      apb_rst_n && write_fire && addr == MSA_REG_CTRL
      |=> pending_q.split == $past(write_value[CTRL_SPLIT]));
  // verilog_format: on

endmodule
