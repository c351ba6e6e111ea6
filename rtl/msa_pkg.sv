package msa_pkg;

  // frame geometry
  localparam int unsigned MSA_MAX_WIDTH = 3840;
  localparam int unsigned MSA_MAX_HEIGHT = 4094;
  localparam int unsigned MSA_MIN_WIDTH = 8;
  localparam int unsigned MSA_MIN_HEIGHT = 3;
  localparam int unsigned MSA_MAX_STAGGER = 32;
  localparam int unsigned MSA_MAX_STAGGER_VS = 8;
  // STAGGER + STAGGER_VS of a triple frame
  localparam int unsigned MSA_MAX_DELAY = 32;
  localparam int unsigned MSA_COL_W = 12;
  localparam int unsigned MSA_ROW_W = 12;

  // pixel formats
  localparam int unsigned MSA_CODE_W = 12;
  localparam int unsigned MSA_LIN_W = 16;
  localparam int unsigned MSA_OUT_W = 24;
  localparam int unsigned MSA_REF_CODE_W = 16;
  localparam int unsigned MSA_REF_LIN_W = 28;
  localparam int unsigned MSA_WEIGHT_W = 9;
  localparam int unsigned MSA_CONF_W = 6;

  // stream words
  localparam int unsigned MSA_PIX_PER_BEAT = 4;
  localparam int unsigned MSA_IN_DATA_W = MSA_PIX_PER_BEAT * MSA_CODE_W;
  localparam int unsigned MSA_IN_USER_W = 3;
  localparam int unsigned MSA_CODES_PER_WORD = 8;
  localparam int unsigned MSA_WORD_DATA_W = MSA_CODES_PER_WORD * MSA_CODE_W;
  localparam int unsigned MSA_WORD_CHECK_W = 8;
  localparam int unsigned MSA_WORD_W = MSA_WORD_DATA_W + MSA_WORD_CHECK_W;
  localparam int unsigned MSA_WORDS_PER_LINE = MSA_MAX_WIDTH / MSA_CODES_PER_WORD;
  localparam int unsigned MSA_STAGGER_SLOTS = MSA_MAX_STAGGER + 3;
  // slots of a triple frame: D long, STAGGER_VS short and one very-short line, and the next
  // line of each exposure arriving while a triple is read
  localparam int unsigned MSA_STAGGER_SLOTS_TRIPLE = MSA_MAX_DELAY + MSA_MAX_STAGGER_VS + 4;
  localparam int unsigned MSA_LBUF_LINES = 4;
  localparam int unsigned MSA_FRONT_OUT_W = 32;
  localparam int unsigned MSA_COMP_OUT_W = 16;

  // merge latency from window to merged pixel, the longest mode's (triple)
  localparam int unsigned MSA_MERGE_LATENCY = 26;

  // pwl tables
  localparam int unsigned MSA_PWL_SEGS = 16;
  localparam int unsigned MSA_SEG_W = 5;

  // apb
  localparam int unsigned MSA_APB_ADDR_W = 13;
  localparam int unsigned MSA_APB_DATA_W = 32;

  // axi
  localparam int unsigned MSA_AXI_ID_W = 4;
  localparam int unsigned MSA_AXI_ADDR_W = 32;
  localparam int unsigned MSA_AXI_DATA_W = 128;
  localparam int unsigned MSA_AXI_STRB_W = MSA_AXI_DATA_W / 8;
  localparam int unsigned MSA_TRACKER_ENTRIES = 16;
  localparam int unsigned MSA_BURST_BYTES = 256;
  localparam int unsigned MSA_BEAT_BYTES = MSA_AXI_DATA_W / 8;
  localparam int unsigned MSA_BURST_BEATS = MSA_BURST_BYTES / MSA_BEAT_BYTES;
  localparam int unsigned MSA_REF_PIX_PER_BEAT = MSA_AXI_DATA_W / MSA_REF_CODE_W;
  localparam int unsigned MSA_REF_PIX_PER_BURST = MSA_BURST_BYTES / 2;
  localparam int unsigned MSA_REF_BURSTS_PER_ROW = MSA_MAX_WIDTH / MSA_REF_PIX_PER_BURST;
  localparam int unsigned MSA_REF_RD_SLOTS = 2 * MSA_REF_BURSTS_PER_ROW;
  localparam int unsigned MSA_REF_WR_SLOTS = 4;

  // reference compression: blocks of 8 codes, a 5-bit width, rows of at most W/8 beats
  localparam int unsigned MSA_REF_BLOCK = 8;
  localparam int unsigned MSA_REF_WIDTH_FIELD_W = 5;
  localparam int unsigned MSA_REF_MAX_WIDTH = 16;
  localparam int unsigned MSA_REF_BLOCKS_PER_ROW = MSA_MAX_WIDTH / MSA_REF_BLOCK;
  localparam int unsigned MSA_REF_BEATS_W = $clog2(MSA_REF_BLOCKS_PER_ROW + 1);
  localparam int unsigned MSA_REF_TABLE_DEPTH = MSA_MAX_HEIGHT;
  localparam int unsigned MSA_REF_WR_BEATS = MSA_REF_WR_SLOTS * MSA_BURST_BEATS;

  // global motion vector, in steps of two pixels
  localparam int unsigned MSA_MC_DX_W = 9;
  localparam int unsigned MSA_MC_DY_W = 7;
  localparam int MSA_MC_DX_MAX = 128;
  localparam int MSA_MC_DY_MAX = 32;

  typedef logic [MSA_CODE_W-1:0] msa_code_t;
  typedef logic [MSA_LIN_W-1:0] msa_lin_t;
  typedef logic [MSA_OUT_W-1:0] msa_out_t;
  typedef logic [MSA_WEIGHT_W-1:0] msa_weight_t;
  typedef logic [MSA_CONF_W-1:0] msa_conf_t;
  typedef logic [MSA_COL_W-1:0] msa_col_idx_t;
  typedef logic [MSA_ROW_W-1:0] msa_row_idx_t;

  // exposure id of TUSER[2:1]; id 3 is illegal
  typedef enum logic [1:0] {
    MSA_EXP_LONG    = 2'd0,
    MSA_EXP_SHORT   = 2'd1,
    MSA_EXP_VSHORT  = 2'd2,
    MSA_EXP_ILLEGAL = 2'd3
  } msa_exposure_e;

  typedef enum logic {
    MSA_CFA_RGGB = 1'b0,
    MSA_CFA_RCCB = 1'b1
  } msa_cfa_pattern_e;

  // pwl segments
  typedef struct packed {
    logic [MSA_CODE_W-1:0] start_code;
    logic [MSA_LIN_W-1:0]  start_value;
    logic [3:0]            shift;
  } msa_dec_seg_t;

  typedef struct packed {
    logic [MSA_CODE_W-1:0] start_code;
    logic [MSA_OUT_W-1:0]  start_value;
    logic [4:0]            shift;
  } msa_enc_seg_t;

  typedef struct packed {
    logic [MSA_REF_CODE_W-1:0] start_code;
    logic [MSA_REF_LIN_W-1:0]  start_value;
    logic [4:0]                shift;
  } msa_ref_seg_t;

  typedef msa_dec_seg_t [MSA_PWL_SEGS-1:0] msa_dec_table_t;
  typedef msa_enc_seg_t [MSA_PWL_SEGS-1:0] msa_enc_table_t;
  typedef msa_ref_seg_t [MSA_PWL_SEGS-1:0] msa_ref_table_t;

  // log2-domain gain parameters
  typedef struct packed {
    logic signed [11:0] offset;
    logic [7:0]         gain;
    logic [3:0]         shift;
  } msa_log_gain_t;

  // the configuration set: pending, frame and pipeline copies share this type
  typedef struct packed {
    logic                         enable;
    logic                         linear_force;
    logic                         tnr_en;
    logic                         stats_en;
    logic                         motion_en;
    logic [MSA_COL_W-1:0]         width;
    logic [MSA_ROW_W-1:0]         height;
    logic [5:0]                   stagger;
    logic [19:0]                  line_gap_max;
    msa_cfa_pattern_e             cfa_pattern;
    logic [1:0]                   cfa_phase;
    logic [3:0][MSA_LIN_W-1:0]    black_level;
    logic [15:0]                  ratio;
    logic [MSA_LIN_W-1:0]         clip_lo;
    logic [MSA_LIN_W-1:0]         clip_hi;
    logic [15:0]                  clip_gain;
    logic [4:0]                   clip_shift;
    logic [3:0][23:0]             mot_a;
    logic [3:0][31:0]             mot_b;
    msa_log_gain_t                mot_gain;
    logic [MSA_LIN_W-1:0]         lean_level;
    logic [23:0]                  tnr_a;
    logic [31:0]                  tnr_b;
    msa_log_gain_t                tnr_gain;
    logic [MSA_WEIGHT_W-1:0]      k_min;
    logic [MSA_WEIGHT_W-1:0]      k_max;
    logic [MSA_AXI_ADDR_W-1:0]    ref_base;
    logic [23:0]                  ref_stride;
    logic [3:0]                   la_max;
    logic [3:0]                   wr_max;
    logic [MSA_COL_W-1:0]         zone_width;
    logic [MSA_ROW_W-1:0]         zone_height;
    logic [MSA_SEG_W-1:0]         dec_nseg;
    logic [MSA_SEG_W-1:0]         enc_nseg;
    logic [MSA_SEG_W-1:0]         ref_nseg;
    msa_dec_table_t               dec;
    msa_enc_table_t               enc;
    msa_ref_table_t               refc;
    // three exposures and led-flicker mitigation
    logic                         triple;
    logic                         lfm;
    logic [3:0]                   stagger_vs;
    logic [15:0]                  ratio_vs;
    logic [3:0][23:0]             mot2_a;
    logic [3:0][31:0]             mot2_b;
    logic [23:0]                  lean_level2;
    logic [MSA_CONF_W-1:0]        lfm_min;
    // split-pixel frames
    logic                         split;
    logic [3:0][MSA_LIN_W-1:0]    black_s;
    logic [3:0][MSA_LIN_W-1:0]    black_vs;
    logic [MSA_LIN_W-1:0]         clip2_lo;
    logic [MSA_LIN_W-1:0]         clip2_hi;
    logic [15:0]                  clip2_gain;
    logic [4:0]                   clip2_shift;
    // reference compression
    logic                         ref_comp;
    // motion compensation
    logic                         mc;
    logic signed [MSA_MC_DX_W-1:0] mc_dx;
    logic signed [MSA_MC_DY_W-1:0] mc_dy;
    logic [MSA_AXI_ADDR_W-1:0]    ref_base_b;
  } msa_cfg_t;

  // length table entry of one reference row: its length in beats and the block at which plain
  // codes start (W/8 where every block is coded)
  typedef struct packed {
    logic [MSA_REF_BEATS_W-1:0] raw_start;
    logic [MSA_REF_BEATS_W-1:0] beats;
  } msa_ref_len_t;

  localparam int unsigned MSA_REF_LEN_W = $bits(msa_ref_len_t);

  // register map, byte addresses
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_ID = 13'h000;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_CTRL = 13'h004;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_SHADOW = 13'h008;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_STATUS = 13'h00C;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_EVENT = 13'h010;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_IRQ_ENABLE = 13'h014;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_IRQ_STATUS = 13'h018;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_ECC_INJECT = 13'h01C;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_WIDTH = 13'h020;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_HEIGHT = 13'h024;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_STAGGER = 13'h028;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_LINE_GAP_MAX = 13'h02C;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_CFA = 13'h030;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_RATIO = 13'h034;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_BLACK_LEVEL01 = 13'h038;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_BLACK_LEVEL23 = 13'h03C;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_CLIP_LO = 13'h040;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_CLIP_HI = 13'h044;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_CLIP_GAIN = 13'h048;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_MOT_A0 = 13'h050;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_MOT_B0 = 13'h060;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_MOT_PARAM = 13'h070;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_LEAN_LEVEL = 13'h074;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_TNR_A = 13'h080;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_TNR_B = 13'h084;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_TNR_PARAM = 13'h088;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_TNR_K = 13'h08C;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_REF_BASE = 13'h090;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_REF_STRIDE = 13'h094;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_DMA_LIMIT = 13'h098;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_REF_BASE_B = 13'h09C;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_STATS_ZONE = 13'h0A0;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_MC_VEC = 13'h0A4;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_PWL_NSEG = 13'h0B0;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_CLIP2_LO = 13'h0B4;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_CLIP2_HI = 13'h0B8;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_CLIP2_GAIN = 13'h0BC;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_STAGGER_VS = 13'h0C0;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_RATIO_VS = 13'h0C4;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_LEAN_LEVEL2 = 13'h0C8;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_LFM = 13'h0CC;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_MOT2_A0 = 13'h0D0;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_MOT2_B0 = 13'h0E0;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_BLACK_S01 = 13'h0F0;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_BLACK_S23 = 13'h0F4;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_BLACK_VS01 = 13'h0F8;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_BLACK_VS23 = 13'h0FC;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_DEC_SEG0 = 13'h100;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_ENC_SEG0 = 13'h180;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_REF_SEG0 = 13'h200;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_CNT0 = 13'h300;
  localparam logic [MSA_APB_ADDR_W-1:0] MSA_REG_STATS_BASE = 13'h1000;

  localparam logic [31:0] MSA_ID_FRONT = 32'h4D53_4101;
  localparam logic [31:0] MSA_ID_COMPANION = 32'h4D53_4102;

  // event bits, shared by EVENT, IRQ_ENABLE and IRQ_STATUS
  typedef enum int unsigned {
    MSA_EV_FRAME_START = 0,
    MSA_EV_FRAME_DONE  = 1,
    MSA_EV_FRAME_BAD   = 2,
    MSA_EV_TRUNC_LINE  = 3,
    MSA_EV_LONG_LINE   = 4,
    MSA_EV_SOF_ERR     = 5,
    MSA_EV_ORDER_ERR   = 6,
    MSA_EV_GAP_ERR     = 7,
    MSA_EV_OVERFLOW    = 8,
    MSA_EV_ECC_SEC     = 9,
    MSA_EV_ECC_DED     = 10,
    MSA_EV_AXI_ERR     = 11,
    MSA_EV_CFG_ERR     = 12,
    MSA_EV_Q_DENY      = 13,
    MSA_EV_LINEAR      = 14,
    MSA_EV_DUAL        = 15,
    MSA_EV_REF_FMT     = 16
  } msa_event_e;

  localparam int unsigned MSA_NUM_EVENTS = 17;

  // counters, in address order from MSA_REG_CNT0
  typedef enum int unsigned {
    MSA_CNT_FRAME     = 0,
    MSA_CNT_BAD_FRAME = 1,
    MSA_CNT_TRUNC     = 2,
    MSA_CNT_LONG      = 3,
    MSA_CNT_SOF_ERR   = 4,
    MSA_CNT_ORDER     = 5,
    MSA_CNT_GAP       = 6,
    MSA_CNT_OVERFLOW  = 7,
    MSA_CNT_STG_SEC   = 8,
    MSA_CNT_STG_DED   = 9,
    MSA_CNT_LBUF_SEC  = 10,
    MSA_CNT_LBUF_DED  = 11,
    MSA_CNT_AXI_RD    = 12,
    MSA_CNT_AXI_WR    = 13,
    MSA_CNT_CFG       = 14,
    MSA_CNT_REF_FMT   = 15
  } msa_counter_e;

  localparam int unsigned MSA_NUM_COUNTERS = 16;
  localparam int unsigned MSA_CNT_W = 16;

  // one-clock event pulses from the units to msa_ctrl
  typedef struct packed {
    logic       frame_start;
    logic       frame_done;
    logic       frame_bad;
    logic       trunc_line;
    logic       long_line;
    logic       sof_err;
    logic       order_err;
    logic       gap_err;
    logic       overflow;
    logic [1:0] stg_sec;
    logic [1:0] stg_ded;
    logic [3:0] lbuf_sec;
    logic [3:0] lbuf_ded;
    logic       axi_rd_err;
    logic       axi_wr_err;
    logic       linear_auto;
    logic       dual_auto;
    logic       ref_fmt_err;
  } msa_events_t;

  // ecc error injection, held by msa_ctrl until the unit acknowledges
  typedef struct packed {
    logic stg_single;
    logic stg_double;
    logic lbuf_single;
    logic lbuf_double;
    logic lbuf_vs_single;
    logic lbuf_vs_double;
  } msa_inject_t;

  // units with their own clock gate and run enable
  typedef struct packed {
    logic rx;
    logic stagger;
    logic lbuf_long;
    logic lbuf_short;
    logic merge;
    logic motion;
    logic tnr;
    logic refdma;
    logic stats;
    logic out;
    logic lbuf_vshort;
    logic stage2;
    logic motion2;
    logic ref_enc;
    logic ref_dec;
  } msa_unit_en_t;

  // live core state seen by msa_ctrl
  typedef struct packed {
    logic input_active;
    logic head_active;
    logic blanking;
    logic ref_valid;
    logic linear;
    logic triple;
    logic split;
    logic ref_buffer;
  } msa_core_status_t;

  // head issue: one window column per clock, head row r feeds output row r - 2
  typedef struct packed {
    logic         frame_start;
    logic         frame_end;
    logic         row_end;
    msa_row_idx_t row;
    msa_col_idx_t col;
    logic         fill;
    logic         linear;
    logic         filter;
    msa_code_t    code_long;
    msa_code_t    code_short;
    logic         err_long;
    logic         err_short;
    logic         triple;
    msa_code_t    code_vshort;
    logic         err_vshort;
  } msa_issue_t;

  // pixel position and framing carried beside the data after the window
  typedef struct packed {
    logic         sof;
    logic         eol;
    logic         eof;
    logic         fill;
    logic         linear;
    logic         filter;
    logic         err;
    logic [1:0]   channel;
    msa_row_idx_t row;
    msa_col_idx_t col;
    logic         triple;
  } msa_meta_t;

  // same-colour 3x3 taps, [row][col], index 1 is the centre, 0 is two rows or columns before
  typedef msa_lin_t [2:0][2:0] msa_tap3_t;

  typedef struct packed {
    msa_meta_t meta;
    msa_tap3_t taps_long;
    msa_tap3_t taps_short;
    msa_tap3_t taps_vshort;
  } msa_window_t;

  // the stage-2 fields are loaded in triple frames only
  typedef struct packed {
    msa_meta_t   meta;
    msa_lin_t    long_px;
    msa_lin_t    short_px;
    msa_out_t    short_norm;
    msa_weight_t clip_weight;
    logic        clipped;
    logic        long_at_clip;
    msa_lin_t    vshort_px;
    msa_out_t    vshort_norm;
    msa_weight_t short_clip_weight;
    logic        short_at_clip;
  } msa_sat_t;

  typedef struct packed {
    msa_conf_t confidence;
    msa_lin_t  mean_long;
    logic      flicker;
  } msa_motion_t;

  // stage-2 detector: the short mean normalized by RATIO is the longer exposure's mean
  typedef struct packed {
    msa_conf_t confidence;
    msa_out_t  mean_short;
    logic      flicker;
  } msa_motion2_t;

  typedef struct packed {
    msa_meta_t meta;
    msa_out_t  value;
    logic [7:0] side;
  } msa_merged_t;

  // side byte fields
  localparam int unsigned MSA_SIDE_CLIPPED = 4;
  // MOTION also reports flicker and the stage-2 confidence in triple frames
  localparam int unsigned MSA_SIDE_MOTION = 5;
  localparam int unsigned MSA_SIDE_BYPASS = 6;
  localparam int unsigned MSA_SIDE_ERROR = 7;

  // statistics window read port
  typedef struct packed {
    logic                      valid;
    logic [MSA_APB_ADDR_W-1:0] addr;
  } msa_stats_req_t;

  typedef struct packed {
    logic        ready;
    logic        error;
    logic [31:0] data;
  } msa_stats_rsp_t;

  // amba default bus structs
  typedef struct packed {
    logic [MSA_APB_ADDR_W-1:0] paddr;
    logic [2:0]                pprot;
    logic                      psel;
    logic                      penable;
    logic                      pwrite;
    logic [MSA_APB_DATA_W-1:0] pwdata;
    logic [3:0]                pstrb;
  } msa_apb_req_t;

  typedef struct packed {
    logic                      pready;
    logic [MSA_APB_DATA_W-1:0] prdata;
    logic                      pslverr;
  } msa_apb_rsp_t;

  typedef struct packed {
    logic [MSA_AXI_ID_W-1:0]   id;
    logic [MSA_AXI_ADDR_W-1:0] addr;
    logic [7:0]                len;
    logic [2:0]                size;
    logic [1:0]                burst;
    logic                      lock;
    logic [3:0]                cache;
    logic [2:0]                prot;
    logic [3:0]                qos;
  } msa_axi_ax_t;

  typedef struct packed {
    logic [MSA_AXI_DATA_W-1:0] data;
    logic [MSA_AXI_STRB_W-1:0] strb;
    logic                      last;
  } msa_axi_w_t;

  typedef struct packed {
    logic [MSA_AXI_ID_W-1:0] id;
    logic [1:0]              resp;
  } msa_axi_b_t;

  typedef struct packed {
    logic [MSA_AXI_ID_W-1:0]   id;
    logic [MSA_AXI_DATA_W-1:0] data;
    logic [1:0]                resp;
    logic                      last;
  } msa_axi_r_t;

  typedef struct packed {
    msa_axi_ax_t aw;
    logic        aw_valid;
    msa_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    msa_axi_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } msa_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    msa_axi_b_t b;
    logic       b_valid;
    logic       ar_ready;
    msa_axi_r_t r;
    logic       r_valid;
  } msa_axi_rsp_t;

  localparam logic [1:0] MSA_AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] MSA_AXI_RESP_OKAY = 2'b00;
  localparam logic [2:0] MSA_AXI_SIZE_16 = 3'd4;

  // cfa channel of a pixel: bit 1 from the row, bit 0 from the column, after the phase
  function automatic logic [1:0] msa_channel(input logic [1:0] phase, input msa_row_idx_t row,
                                             input msa_col_idx_t col);
    return {row[0] ^ phase[1], col[0] ^ phase[0]};
  endfunction

  // a split frame: SPLIT without LINEAR, which wins over it
  // lint_off: the predicate reads two fields of the set
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic msa_split_frame(input msa_cfg_t cfg);
    return cfg.split & ~cfg.linear_force;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // log2 with a four-bit mantissa: 16 x leading-one position + the next four bits
  function automatic logic [9:0] msa_log2q4(input logic [47:0] value);
    logic [5:0]  position;
    logic [51:0] padded;
    position = '0;
    for (int bit_index = 0; bit_index < 48; bit_index++) begin
      if (value[bit_index]) position = 6'(bit_index);
    end
    padded = {value, 4'b0000};
    return {position, padded[position+:4]};
  endfunction

endpackage
