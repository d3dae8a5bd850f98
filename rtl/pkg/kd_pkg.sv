// Kedainiai-PHY shared definitions

package kd_pkg;

  // Timebase and ports
  localparam int unsigned INDEX_W = 24;
  localparam int unsigned ADC_W = 12;
  localparam int unsigned GAIN_W = 7;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned MAX_CHAINS = 2;

  // Datapath widths
  localparam int unsigned WIN_W = 14;
  localparam int unsigned EXP_W = 4;
  localparam int unsigned TONE_W = 16;
  localparam int unsigned BIN_W = 8;
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned CSI_W = 16;
  localparam int unsigned NOISE_W = 16;
  localparam int unsigned EQ_W = 16;
  localparam int unsigned SCALE_W = 16;
  localparam int unsigned LLR_W = 6;
  localparam int unsigned MAX_BPSCS = 8;
  localparam int unsigned MAX_BITS_PER_BEAT = 32;
  localparam int unsigned BEAT_COUNT_W = 6;
  localparam int unsigned PHASE_W = 24;
  localparam int unsigned CFO_W = 24;
  localparam int unsigned STO_W = 8;
  localparam int unsigned RSSI_W = 8;
  localparam int unsigned SNR_W = 8;
  localparam int unsigned SFO_W = 16;
  localparam int unsigned POWER_W = 8;

  // Data field framing
  localparam int unsigned SERVICE_BITS = 8;
  localparam int unsigned TAIL_BITS = 6;

  // SIG fields
  localparam int unsigned SIG_BITS = 48;
  localparam int unsigned SIG_1M_BITS = 36;
  localparam int unsigned ID_W = 9;
  localparam int unsigned LENGTH_W = 9;
  localparam int unsigned MCS_W = 4;
  localparam int unsigned DATA_INDEX_W = 10;
  localparam int unsigned NSYM_W = 10;
  localparam int unsigned NDBPS_W = 11;
  localparam int unsigned DATA_BITS_W = 20;

  // Output stream
  localparam int unsigned AXIS_DATA_W = 32;
  localparam int unsigned AXIS_KEEP_W = AXIS_DATA_W / 8;
  localparam int unsigned SUBFRAME_W = 6;
  localparam int unsigned TUSER_W = 14;
  localparam int unsigned TUSER_SEQ_LSB = 0;
  localparam int unsigned TUSER_SUBFRAME_LSB = 4;
  localparam int unsigned TUSER_AGGREGATED = 10;
  localparam int unsigned TUSER_RESYNC = 11;
  localparam int unsigned TUSER_FCS_OK = 12;
  localparam int unsigned TUSER_TRUNCATED = 13;
  localparam int unsigned OUT_BUFFER_BYTES = 4096;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Clock ratios
  localparam int unsigned CYCLES_PER_SAMPLE_1MHZ = 32;
  localparam int unsigned CYCLES_PER_SAMPLE_2MHZ = 16;
  localparam int unsigned CYCLES_PER_SAMPLE_4MHZ = 8;
  localparam int unsigned CYCLES_PER_SAMPLE_8MHZ = 4;

  // Channel width as coded in the CHAN register; values 0 to 3 are the SIG's bandwidth field,
  // and 1 MHz, which no SIG field signals, takes the first value above them
  typedef enum logic [2:0] {
    BW_2MHZ  = 3'd0,
    BW_4MHZ  = 3'd1,
    BW_8MHZ  = 3'd2,
    BW_16MHZ = 3'd3,
    BW_1MHZ  = 3'd4
  } kd_bw_e;

  typedef enum logic [1:0] {
    FMT_SHORT = 2'd0,
    FMT_LONG  = 2'd1,
    FMT_1M    = 2'd2
  } kd_fmt_e;

  typedef enum logic [2:0] {
    MOD_BPSK   = 3'd0,
    MOD_QPSK   = 3'd1,
    MOD_16QAM  = 3'd2,
    MOD_64QAM  = 3'd3,
    MOD_256QAM = 3'd4
  } kd_mod_e;

  typedef enum logic [1:0] {
    RATE_1_2 = 2'd0,
    RATE_2_3 = 2'd1,
    RATE_3_4 = 2'd2,
    RATE_5_6 = 2'd3
  } kd_rate_e;

  // Symbol types carried with every FFT window; LTF1C, LTF1D and SIG3 to SIG6 occur at 1 MHz only
  typedef enum logic [3:0] {
    SYM_LTF1A = 4'd0,
    SYM_LTF1B = 4'd1,
    SYM_SIG1  = 4'd2,
    SYM_SIG2  = 4'd3,
    SYM_DSTF  = 4'd4,
    SYM_DLTF  = 4'd5,
    SYM_SIGB  = 4'd6,
    SYM_DATA  = 4'd7,
    SYM_LTF1C = 4'd8,
    SYM_LTF1D = 4'd9,
    SYM_SIG3  = 4'd10,
    SYM_SIG4  = 4'd11,
    SYM_SIG5  = 4'd12,
    SYM_SIG6  = 4'd13
  } kd_sym_e;
  localparam int unsigned SIG_SYMBOLS_1M = 6;
  localparam int unsigned LTF1_SYMBOLS_1M = 4;

  typedef struct packed {
    kd_sym_e                 sym;
    logic [DATA_INDEX_W-1:0] data_index;
    logic [TAG_W-1:0]        tag;
  } kd_sym_tag_t;

  // rx_end reasons as seen at the port
  typedef enum logic [2:0] {
    END_GOOD         = 3'd0,
    END_SIG_CRC      = 3'd1,
    END_UNSUPPORTED  = 3'd2,
    END_FILTERED     = 3'd3,
    END_CARRIER_LOST = 3'd4,
    END_OVERFLOW     = 3'd5
  } kd_end_e;

  // Terminal events reported by the units
  typedef enum logic [2:0] {
    EV_SIG_CRC      = 3'd0,
    EV_UNSUPPORTED  = 3'd1,
    EV_ID_FILTER    = 3'd2,
    EV_RA_FILTER    = 3'd3,
    EV_CARRIER_LOST = 3'd4,
    EV_OVERFLOW     = 3'd5,
    EV_DONE         = 3'd6
  } kd_event_e;

  // Receive state machines
  typedef enum logic [1:0] {
    FRONT_LISTEN   = 2'd0,
    FRONT_PREAMBLE = 2'd1,
    FRONT_DATA     = 2'd2,
    FRONT_SLEEP    = 2'd3
  } kd_front_e;

  typedef enum logic [1:0] {
    BACK_IDLE  = 2'd0,
    BACK_RUN   = 2'd1,
    BACK_DRAIN = 2'd2
  } kd_back_e;

  // Unit enables, in duty counter order
  typedef enum logic [3:0] {
    UNIT_AGC   = 4'd0,
    UNIT_RING  = 4'd1,
    UNIT_DET   = 4'd2,
    UNIT_SYNC  = 4'd3,
    UNIT_FFT   = 4'd4,
    UNIT_CHEST = 4'd5,
    UNIT_EQ    = 4'd6,
    UNIT_DEMAP = 4'd7,
    UNIT_DINT  = 4'd8,
    UNIT_VIT   = 4'd9,
    UNIT_SIG   = 4'd10,
    UNIT_MPDU  = 4'd11,
    UNIT_LDPC  = 4'd12
  } kd_unit_e;
  localparam int unsigned NUM_UNITS = 13;

  // LDPC code and decoder sizes
  localparam int unsigned LDPC_BLOCK_COLUMNS = 24;
  localparam int unsigned LDPC_Z_MAX = 81;
  localparam int unsigned LDPC_N_MAX = LDPC_BLOCK_COLUMNS * LDPC_Z_MAX;
  localparam int unsigned LDPC_MAX_LAYERS = 12;
  localparam int unsigned LDPC_COLUMN_W = 5;
  localparam int unsigned LDPC_LANE_W = 7;
  localparam int unsigned LDPC_BIT_W = 11;
  localparam int unsigned LDPC_LLR_W = 8;
  localparam int unsigned LDPC_ITER_W = 5;
  localparam int unsigned LDPC_CW_W = 10;
  localparam int unsigned LDPC_REPEAT_W = 16;
  localparam int unsigned LDPC_WIDTHS = 4;

  typedef enum logic [1:0] {
    LDPC_648  = 2'd0,
    LDPC_1296 = 2'd1,
    LDPC_1944 = 2'd2
  } kd_ldpc_len_e;

  // Codeword layout of one LDPC PPDU; a count that does not divide evenly over the
  // codewords gives one more to each of the first *_extra codewords
  typedef struct packed {
    kd_ldpc_len_e             length;
    logic [LDPC_CW_W-1:0]     n_cw;
    logic [LDPC_BIT_W-1:0]    shorten_base;
    logic [LDPC_CW_W-1:0]     shorten_extra;
    logic [LDPC_BIT_W-1:0]    puncture_base;
    logic [LDPC_CW_W-1:0]     puncture_extra;
    logic [LDPC_REPEAT_W-1:0] repeat_base;
    logic [LDPC_CW_W-1:0]     repeat_extra;
    logic [DATA_BITS_W-1:0]   n_pld;
    logic [DATA_BITS_W-1:0]   n_avbits;
  } kd_ldpc_params_t;

  // SIG and SIG-A fields after the table-driven parse
  typedef struct packed {
    kd_fmt_e           fmt;
    logic              mu;
    logic              stbc;
    logic              uplink;
    logic [1:0]        bw;
    logic [1:0]        nsts;
    logic [ID_W-1:0]   id;
    logic              sgi;
    logic              coding;
    logic              ldpc_extra;
    logic [MCS_W-1:0]  mcs;
    logic              smoothing;
    logic              aggregation;
    logic [LENGTH_W-1:0] length;
    logic [1:0]        response;
    logic              traveling;
    logic              ndp;
  } kd_sig_fields_t;

  // Context of a decoded PPDU, latched by every unit after the SIG
  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    kd_fmt_e                fmt;
    kd_bw_e                 bw;
    logic [MCS_W-1:0]       mcs;
    kd_mod_e                modulation;
    kd_rate_e               rate;
    logic                   sgi;
    logic                   aggregation;
    logic [LENGTH_W-1:0]    length;
    logic                   smoothing;
    logic                   traveling;
    logic [NSYM_W-1:0]      n_sym;
    logic [NDBPS_W-1:0]     n_dbps;
    logic [DATA_BITS_W-1:0] n_data_bits;
    logic                   ldpc;
    kd_ldpc_params_t        ldpc_params;
  } kd_ppdu_ctx_t;


  // Receive vector
  typedef struct packed {
    kd_sig_fields_t           sig;
    logic [TAG_W-1:0]         seq;
    logic signed [RSSI_W-1:0] rssi;
    logic signed [CFO_W-1:0]  cfo;
    logic [SNR_W-1:0]         snr;
    logic signed [SFO_W-1:0]  sfo;
  } kd_rxv_t;

  // Register configuration, sampled by kd_ctl at detection
  typedef struct packed {
    logic               rx_enable;
    logic               id_filter_enable;
    logic               ra_filter_enable;
    logic               smoothing_enable;
    logic               agc_enable;
    kd_bw_e             bw;
    logic [ID_W-1:0]    match_id0;
    logic               match_uplink0;
    logic               match_enable0;
    logic [ID_W-1:0]    match_id1;
    logic               match_uplink1;
    logic               match_enable1;
    logic [47:0]        mac_address;
    logic [7:0]         det_threshold;
    logic [7:0]         det_rise_db;
    logic [6:0]         agc_target_db;
    logic [6:0]         ed_threshold_db;
    logic [GAIN_W-1:0]  manual_gain;
    logic [7:0]         carrier_margin_db;
    logic               ldpc_enable;
    logic [LDPC_WIDTHS-1:0][LDPC_ITER_W-1:0] ldpc_iteration_cap;
  } kd_cfg_t;

  // SIG layout table
  localparam int unsigned SIG_FIELDS = 19;
  localparam int unsigned SIG_FORMATS = 3;

  // Layout table of each SIG format
  localparam int unsigned SIG_LAYOUT_SHORT = 0;
  localparam int unsigned SIG_LAYOUT_LONG = 1;
  localparam int unsigned SIG_LAYOUT_1M = 2;

  typedef enum logic [4:0] {
    FIELD_MU_SU       = 5'd0,
    FIELD_STBC        = 5'd1,
    FIELD_UPLINK      = 5'd2,
    FIELD_BW          = 5'd3,
    FIELD_NSTS        = 5'd4,
    FIELD_ID          = 5'd5,
    FIELD_SGI         = 5'd6,
    FIELD_CODING      = 5'd7,
    FIELD_LDPC_EXTRA  = 5'd8,
    FIELD_MCS         = 5'd9,
    FIELD_SMOOTHING   = 5'd10,
    FIELD_AGGREGATION = 5'd11,
    FIELD_LENGTH      = 5'd12,
    FIELD_RESPONSE    = 5'd13,
    FIELD_TRAVELING   = 5'd14,
    FIELD_NDP         = 5'd15,
    FIELD_CRC         = 5'd16,
    FIELD_TAIL        = 5'd17,
    FIELD_RESERVED    = 5'd18
  } kd_sig_field_e;

  typedef struct packed {
    logic [3:0] width;
    logic [5:0] offset;
  } kd_field_pos_t;

  typedef struct packed {
    logic [5:0] covered_bits;
    logic [7:0] xor_out;
    logic [7:0] init;
    logic [7:0] polynomial;
  } kd_crc_cfg_t;

  // Traveling-pilot table
  localparam int unsigned TP_WIDTHS = 4;
  localparam int unsigned TP_MAX_PATTERNS = 32;
  localparam int unsigned TP_PATTERN_W = 5;
  localparam int unsigned TP_MAX_PILOTS = 8;
  localparam int unsigned SUBCARRIER_W = 9;

  // Register map, byte addresses
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CHAN = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_ID_MATCH0 = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_ID_MATCH1 = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_MAC_LO = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_MAC_HI = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_DET_CFG = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_AGC_CFG = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_CARRIER_CFG = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_RXV0 = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_RXV1 = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_RXV2 = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_CLEAR = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_SAMPLE_COUNT = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_LDPC_CFG = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_LDPC_CODEWORDS = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_LDPC_FAILED = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_LDPC_ITERATIONS = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_RXV3 = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_DUTY_BASE = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_EVENT_BASE = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] TBL_SIG_LAYOUT = 12'h400;
  localparam logic [APB_ADDR_W-1:0] TBL_SIG_CRC = 12'h500;
  localparam logic [APB_ADDR_W-1:0] TBL_SIG_CRC_1M = 12'h504;
  localparam logic [APB_ADDR_W-1:0] TBL_SIG_LAYOUT_1M = 12'h580;
  localparam logic [APB_ADDR_W-1:0] TBL_TP_COUNT = 12'h600;
  localparam logic [APB_ADDR_W-1:0] TBL_TP_PILOTS = 12'h800;
  localparam int unsigned NUM_EVENT_COUNTERS = 7;

  // CTRL bits
  localparam int unsigned CTRL_RX_ENABLE = 0;
  localparam int unsigned CTRL_ID_FILTER = 1;
  localparam int unsigned CTRL_RA_FILTER = 2;
  localparam int unsigned CTRL_SMOOTHING = 3;
  localparam int unsigned CTRL_AGC_ENABLE = 4;
  localparam int unsigned CTRL_LDPC_ENABLE = 5;

  // LDPC_CFG fields: iteration cap of each width, 0 taken as 1
  localparam int unsigned LDPC_CAP_2MHZ_LSB = 0;
  localparam int unsigned LDPC_CAP_4MHZ_LSB = 8;
  localparam int unsigned LDPC_CAP_8MHZ_LSB = 16;
  localparam int unsigned LDPC_CAP_1MHZ_LSB = 24;
  localparam logic [LDPC_ITER_W-1:0] LDPC_CAP_2MHZ_RESET = 5'd11;
  localparam logic [LDPC_ITER_W-1:0] LDPC_CAP_4MHZ_RESET = 5'd8;
  localparam logic [LDPC_ITER_W-1:0] LDPC_CAP_8MHZ_RESET = 5'd5;
  localparam logic [LDPC_ITER_W-1:0] LDPC_CAP_1MHZ_RESET = 5'd11;

  // Interrupt status bits
  localparam int unsigned IRQ_RX_START = 0;
  localparam int unsigned IRQ_SIG_VALID = 1;
  localparam int unsigned IRQ_RX_END = 2;
  localparam int unsigned IRQ_RX_ERROR = 3;
  localparam int unsigned IRQ_OVERFLOW = 4;
  localparam int unsigned IRQ_CHAIN_ERROR = 5;
  localparam int unsigned IRQ_BITS = 6;

  // Build identification
  localparam logic [15:0] BUILD_MAGIC = 16'h4B44;
  localparam logic [3:0] BUILD_VERSION = 4'd1;

  // Tone plan per width
  function automatic int unsigned fft_log2(kd_bw_e bw);
    case (bw)
      BW_1MHZ: return 5;
      BW_2MHZ: return 6;
      BW_4MHZ: return 7;
      default: return 8;
    endcase
  endfunction

  function automatic int unsigned n_data_tones(kd_bw_e bw);
    case (bw)
      BW_1MHZ: return 24;
      BW_2MHZ: return 52;
      BW_4MHZ: return 108;
      default: return 234;
    endcase
  endfunction

  function automatic int unsigned n_pilot_tones(kd_bw_e bw);
    case (bw)
      BW_1MHZ: return 2;
      BW_2MHZ: return 4;
      BW_4MHZ: return 6;
      default: return 8;
    endcase
  endfunction

  // Highest used subcarrier on each side of DC
  function automatic int unsigned edge_tone(kd_bw_e bw);
    case (bw)
      BW_1MHZ: return 13;
      BW_2MHZ: return 28;
      BW_4MHZ: return 58;
      default: return 122;
    endcase
  endfunction

  // Interleaver columns and the tones per column group
  function automatic int unsigned n_columns(kd_bw_e bw);
    case (bw)
      BW_1MHZ: return 8;
      BW_2MHZ: return 13;
      BW_4MHZ: return 18;
      default: return 26;
    endcase
  endfunction

  function automatic int unsigned tones_per_column(kd_bw_e bw);
    case (bw)
      BW_1MHZ: return 3;
      BW_2MHZ: return 4;
      BW_4MHZ: return 6;
      default: return 9;
    endcase
  endfunction

  function automatic int unsigned bits_per_tone(kd_mod_e modulation);
    case (modulation)
      MOD_BPSK:  return 1;
      MOD_QPSK:  return 2;
      MOD_16QAM: return 4;
      MOD_64QAM: return 6;
      default:   return 8;
    endcase
  endfunction

  // LDPC lifting size and information bits of a codeword
  function automatic int unsigned ldpc_z(kd_ldpc_len_e length);
    case (length)
      LDPC_648:  return 27;
      LDPC_1296: return 54;
      default:   return 81;
    endcase
  endfunction

  function automatic int unsigned ldpc_info_columns(kd_rate_e rate);
    case (rate)
      RATE_1_2: return 12;
      RATE_2_3: return 16;
      RATE_3_4: return 18;
      default:  return 20;
    endcase
  endfunction

  function automatic kd_mod_e mcs_modulation(logic [MCS_W-1:0] mcs);
    case (mcs)
      4'd0, 4'd10: return MOD_BPSK;
      4'd1, 4'd2: return MOD_QPSK;
      4'd3, 4'd4: return MOD_16QAM;
      4'd5, 4'd6, 4'd7: return MOD_64QAM;
      default:    return MOD_256QAM;
    endcase
  endfunction

  function automatic kd_rate_e mcs_rate(logic [MCS_W-1:0] mcs);
    case (mcs)
      4'd2, 4'd4, 4'd6, 4'd8: return RATE_3_4;
      4'd5:                   return RATE_2_3;
      4'd7, 4'd9:             return RATE_5_6;
      default:                return RATE_1_2;
    endcase
  endfunction

  // Data bits per symbol, one stream, 0 for an invalid pair; MCS 10 is the 1 MHz repetition mode
  function automatic logic [NDBPS_W-1:0] n_dbps_one_stream(kd_bw_e bw, logic [MCS_W-1:0] mcs);
    logic [NDBPS_W-1:0] table_1mhz[11];
    logic [NDBPS_W-1:0] table_2mhz[10];
    logic [NDBPS_W-1:0] table_4mhz[10];
    logic [NDBPS_W-1:0] table_8mhz[10];
    table_1mhz = '{11'd12, 11'd24, 11'd36, 11'd48, 11'd72, 11'd96, 11'd108, 11'd120, 11'd144, 11'd160,
                   11'd6};
    table_2mhz = '{11'd26, 11'd52, 11'd78, 11'd104, 11'd156, 11'd208, 11'd234, 11'd260, 11'd312, 11'd0};
    table_4mhz = '{11'd54, 11'd108, 11'd162, 11'd216, 11'd324, 11'd432, 11'd486, 11'd540, 11'd648,
                   11'd720};
    table_8mhz = '{11'd117, 11'd234, 11'd351, 11'd468, 11'd702, 11'd936, 11'd1053, 11'd1170, 11'd1404,
                   11'd1560};
    if (bw == BW_1MHZ) return (mcs > 4'd10) ? '0 : table_1mhz[mcs];
    if (mcs > 4'd9) return '0;
    case (bw)
      BW_2MHZ: return table_2mhz[mcs];
      BW_4MHZ: return table_4mhz[mcs];
      BW_8MHZ: return table_8mhz[mcs];
      default: return '0;
    endcase
  endfunction

  // Sample-rate helpers
  function automatic int unsigned cycles_per_sample(kd_bw_e bw);
    case (bw)
      BW_1MHZ: return CYCLES_PER_SAMPLE_1MHZ;
      BW_2MHZ: return CYCLES_PER_SAMPLE_2MHZ;
      BW_4MHZ: return CYCLES_PER_SAMPLE_4MHZ;
      default: return CYCLES_PER_SAMPLE_8MHZ;
    endcase
  endfunction

  // Index of a width in the per-width tables and caps (traveling pilots, LDPC_CFG)
  function automatic logic [1:0] width_index(kd_bw_e bw);
    return (bw == BW_1MHZ) ? 2'd3 : bw[1:0];
  endfunction

  // Widths that a build receives: 1 MHz and every SIG width up to its widest
  function automatic logic width_in_build(kd_bw_e bw, kd_bw_e max_bw);
    return bw == BW_1MHZ || (bw != BW_16MHZ && bw <= max_bw);
  endfunction

  function automatic logic is_sig_symbol(kd_sym_e sym);
    return sym inside {SYM_SIG1, SYM_SIG2, SYM_SIG3, SYM_SIG4, SYM_SIG5, SYM_SIG6};
  endfunction

  function automatic logic is_ltf1_symbol(kd_sym_e sym);
    return sym inside {SYM_LTF1A, SYM_LTF1B, SYM_LTF1C, SYM_LTF1D};
  endfunction

  // Modulo comparison of sample indices: has now reached or passed target
  function automatic logic index_reached(logic [INDEX_W-1:0] now, logic [INDEX_W-1:0] target);
    logic [INDEX_W-1:0] difference;
    difference = now - target;
    return ~difference[INDEX_W-1];
  endfunction

endpackage
