// Pilot fit and pass-2 scheduling

module kd_eq_schedule
  import kd_pkg::*;
#(
    parameter kd_bw_e MAX_BW = BW_8MHZ,
    parameter int unsigned PHASE_ACC_W = 24,
    parameter int unsigned NOISE_SCALE_W = 32,
    localparam int unsigned DATA_PILOTS = n_pilot_tones(MAX_BW)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,
    kd_table_if.eq tables,

    // SIG result
    input logic                 sig_done,
    input logic                 sig_crc_ok,
    input logic    [ TAG_W-1:0] sig_tag,
    input logic                 sig_traveling,
    input logic    [NSYM_W-1:0] sig_n_sym,
    input kd_mod_e              sig_modulation,
    input logic                 sig_ldpc,

    // Tones at the input
    input logic    tone_valid,
    input logic    tone_first,
    input kd_sym_e tone_symbol,

    // Symbol in pass 1
    input logic              input_valid,
    input logic              pipeline_busy,
    input logic              scaled_valid,
    input logic              scaled_last,
    input kd_sym_tag_t       symbol_tag,
    input logic        [3:0] symbol_size_log2,
    input logic              symbol_sig,
    input logic              write_bank,
    input logic              symbol_smoothed,

    // Rotation test
    input  logic long_format,
    output logic sig_waiting,
    output logic queue_fit,

    // Pilot fit request
    output logic                           pilot_start,
    output kd_sym_tag_t                    fit_tag,
    output logic                           fit_sig,
    output logic                           fit_bank,
    output logic                           fit_restart,
    output logic                           fit_first_data,
    output logic                           fit_last_data,
    output logic                           fit_traveling,
    output logic                           fit_smoothed,
    output logic        [             3:0] fit_size_log2,
    output logic                           fit_narrow,
    output logic        [             3:0] pilot_count,
    output logic signed [SUBCARRIER_W-1:0] data_pilot    [DATA_PILOTS],
    output logic        [ DATA_PILOTS-1:0] data_negative,
    output logic                           applying,

    // Pilot fit results
    input logic                            pilot_busy,
    input logic                            pilot_fitted,
    input logic                            pilot_scaled,
    input logic                            pilot_done,
    input logic signed [  PHASE_ACC_W-1:0] fit_phase,
    input logic signed [  PHASE_ACC_W-1:0] fit_slope,
    input logic        [NOISE_SCALE_W-1:0] fit_scale,

    // Pass 2 request
    output logic                            reorder_start,
    output logic                            pending_bank,
    output logic                            pending_sig,
    output logic        [              3:0] pending_size_log2,
    output logic signed [  PHASE_ACC_W-1:0] pending_phase,
    output logic signed [  PHASE_ACC_W-1:0] pending_slope,
    output logic        [              8:0] pending_pilot_used [DATA_PILOTS],
    output logic        [              3:0] pending_pilot_count,
    output kd_mod_e                         pending_modulation,
    output logic                            pending_ldpc,
    output logic        [NOISE_SCALE_W-1:0] pending_scale,
    output logic                            pending_scale_known,
    output kd_sym_tag_t                     pending_tag,
    output logic                            scale_load,
    input  logic                            reorder_busy,

    // Unit state
    input  logic out_valid,
    output logic idle
);

  localparam logic [NOISE_SCALE_W-1:0] SCALE_ONE = NOISE_SCALE_W'(1) << (NOISE_SCALE_W - 8);

  // Pilot polarity p_n, bit n set where p_n = -1, padded to 128 entries
  localparam logic [127:0] POLARITY = {
    1'b0,
    127'b1111111000111011000101001011111010101000010110111100111001010110011000001101101011101000110010001000000100100110100111101110000
  };

  // Pilot rotation Psi per width, bit j set where Psi_j = -1
  localparam logic [7:0] PSI_1MHZ = 8'b0000_0010;
  localparam logic [7:0] PSI_2MHZ = 8'b0000_1000;
  localparam logic [7:0] PSI_4MHZ = 8'b0001_1000;
  localparam logic [7:0] PSI_8MHZ = 8'b0001_1000;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_WAIT,
    ST_FIT,
    ST_APPLY
  } state_e;

  state_e                         state;
  logic                           accept;
  logic                           ppdu_start;
  logic                           context_known;
  logic                           fit_busy;
  logic        [             3:0] psi_phase;
  logic        [             6:0] polarity_index;
  logic        [             3:0] sequence_phase;
  logic        [             6:0] sequence_index;
  logic                           narrow;
  logic        [TP_PATTERN_W-1:0] pattern_index;
  logic        [  TP_PATTERN_W:0] pattern_count;
  logic signed [SUBCARRIER_W-1:0] pattern_pilot  [DATA_PILOTS];
  logic                           tp_read_q;
  kd_fmt_e                        format;
  logic                           pending;
  logic                           scale_ready;

  function automatic logic signed [SUBCARRIER_W-1:0] fixed_pilot(logic [3:0] size_log2,
                                                                 logic [2:0] index);
    logic signed [SUBCARRIER_W-1:0] table_2mhz[4];
    logic signed [SUBCARRIER_W-1:0] table_4mhz[8];
    logic signed [SUBCARRIER_W-1:0] table_8mhz[8];
    table_2mhz = '{-9'sd21, -9'sd7, 9'sd7, 9'sd21};
    table_4mhz = '{-9'sd53, -9'sd25, -9'sd11, 9'sd11, 9'sd25, 9'sd53, 9'sd0, 9'sd0};
    table_8mhz = '{-9'sd103, -9'sd75, -9'sd39, -9'sd11, 9'sd11, 9'sd39, 9'sd75, 9'sd103};
    case (size_log2)
      4'd5: return index[0] ? 9'sd7 : -9'sd7;
      4'd6: return table_2mhz[index[1:0]];
      4'd7: return table_4mhz[index];
      default: return table_8mhz[index];
    endcase
  endfunction

  function automatic logic [8:0] used_index(logic [3:0] size_log2,
                                            logic signed [SUBCARRIER_W-1:0] subcarrier);
    case (size_log2)
      4'd5: return 9'(subcarrier + ((subcarrier < 0) ? 9'sd13 : 9'sd12));
      4'd6: return 9'(subcarrier + ((subcarrier < 0) ? 9'sd28 : 9'sd27));
      4'd7: return 9'(subcarrier + ((subcarrier < 0) ? 9'sd58 : 9'sd55));
      default: return 9'(subcarrier + ((subcarrier < 0) ? 9'sd122 : 9'sd119));
    endcase
  endfunction

  // Decode the input tones
  assign accept = enable && tone_valid && (is_sig_symbol(tone_symbol) || tone_symbol == SYM_DATA);
  assign ppdu_start = accept && tone_first && tone_symbol == SYM_SIG1;

  // Note the SIG result of this PPDU, data pilots depend on it
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      context_known <= 1'b0;
    end else if (enable) begin
      if (ppdu_start) begin
        context_known <= 1'b0;
      end else if (sig_done && sig_crc_ok && sig_tag == symbol_tag.tag) begin
        context_known <= 1'b1;
      end
    end
  end

  // Hold the written symbol until its fit may start
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= ST_IDLE;
    end else if (enable) begin
      case (state)
        ST_IDLE: if (scaled_valid && scaled_last) state <= ST_WAIT;
        ST_WAIT: if (fit_sig || context_known) state <= ST_FIT;
        ST_FIT:  if (pilot_done) state <= ST_APPLY;
        default: state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (enable && state == ST_IDLE && scaled_valid && scaled_last) begin
      fit_tag <= symbol_tag;
      fit_sig <= symbol_sig;
      fit_bank <= write_bank;
      fit_smoothed <= symbol_smoothed;
    end
  end

  // Size of the fitted symbol, which selects the pilot table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fit_size_log2 <= '0;
    end else if (enable && state == ST_IDLE && scaled_valid && scaled_last) begin
      fit_size_log2 <= symbol_size_log2;
    end
  end

  assign fit_busy = state != ST_IDLE;
  assign sig_waiting = state == ST_WAIT && fit_sig;
  assign applying = state == ST_APPLY;

  assign fit_traveling = !fit_sig && sig_traveling;
  assign fit_last_data = !fit_sig && NSYM_W'(fit_tag.data_index) == sig_n_sym - 1'b1;
  assign fit_first_data = !fit_sig && fit_tag.data_index == '0;
  assign narrow = fit_size_log2 == 4'd5;
  assign fit_narrow = narrow;
  assign fit_restart = fit_tag.sym == SYM_SIG1 ||
      (fit_tag.sym == SYM_DATA && fit_tag.data_index == '0 && (format == FMT_LONG || narrow));
  assign pilot_start = enable && state == ST_WAIT && (fit_sig || context_known);

  // Step the pilot sequences after each data symbol
  always_comb begin
    case (fit_size_log2)
      4'd5: pilot_count = 4'd2;
      4'd6: pilot_count = 4'd4;
      4'd7: pilot_count = 4'd6;
      default: pilot_count = 4'd8;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      psi_phase <= '0;
      polarity_index <= 7'd2;
      pattern_index <= '0;
      format <= FMT_SHORT;
    end else if (enable) begin
      if (ppdu_start) begin
        psi_phase <= '0;
        polarity_index <= 7'd2;
        pattern_index <= '0;
      end else if (state == ST_APPLY && !fit_sig) begin
        psi_phase <= (psi_phase == pilot_count - 1'b1) ? '0 : psi_phase + 1'b1;
        polarity_index <= (polarity_index == 7'd126) ? '0 : polarity_index + 1'b1;
        if ((TP_PATTERN_W + 1)'(pattern_index) + 1'b1 >= pattern_count) begin
          pattern_index <= '0;
        end else begin
          pattern_index <= pattern_index + 1'b1;
        end
      end else if (state == ST_APPLY && fit_tag.sym == SYM_SIG2) begin
        format <= long_format ? FMT_LONG : FMT_SHORT;
      end
    end
  end

  // Prefetch the next traveling-pilot pattern between symbols
  always_comb begin
    case (fit_size_log2)
      4'd5: pattern_count = tables.tp_count[width_index(BW_1MHZ)];
      4'd6: pattern_count = tables.tp_count[0];
      4'd7: pattern_count = tables.tp_count[1];
      default: pattern_count = tables.tp_count[2];
    endcase
  end

  assign tables.tp_read = enable && !input_valid && !accept;
  assign tables.tp_bw = narrow ? BW_1MHZ : (fit_size_log2 == 4'd6) ? BW_2MHZ :
      (fit_size_log2 == 4'd7) ? BW_4MHZ : BW_8MHZ;
  assign tables.tp_pattern = pattern_index;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tp_read_q <= 1'b0;
    end else if (enable) begin
      tp_read_q <= tables.tp_read;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && tp_read_q) begin
      for (int pilot = 0; pilot < DATA_PILOTS; pilot++) begin
        pattern_pilot[pilot] <= tables.tp_pilot[pilot];
      end
    end
  end

  // Index the sequences at 1 MHz by the six SIG symbols, p_i for SIG symbol i and p_(n+6) for
  // data symbol n
  always_comb begin
    sequence_phase = psi_phase;
    sequence_index = polarity_index;
    if (narrow) begin
      sequence_index = (polarity_index >= 7'd123) ? polarity_index - 7'd123 : polarity_index + 7'd4;
      if (fit_sig) begin
        case (fit_tag.sym)
          SYM_SIG1: sequence_index = 7'd0;
          SYM_SIG2: sequence_index = 7'd1;
          SYM_SIG3: sequence_index = 7'd2;
          SYM_SIG4: sequence_index = 7'd3;
          SYM_SIG5: sequence_index = 7'd4;
          default:  sequence_index = 7'd5;
        endcase
        sequence_phase = {3'b000, sequence_index[0]};
      end
    end
  end

  // Pilot positions and values P_n p_(n+2) of the data symbol
  always_comb begin
    for (int pilot = 0; pilot < DATA_PILOTS; pilot++) begin
      logic [3:0] rotation;
      logic psi_negative;
      data_pilot[pilot] = fit_traveling ? pattern_pilot[pilot] :
          fixed_pilot(fit_size_log2, 3'(pilot));
      rotation = sequence_phase + 4'(pilot);
      if (rotation >= pilot_count) rotation = rotation - pilot_count;
      case (fit_size_log2)
        4'd5: psi_negative = PSI_1MHZ[rotation[2:0]];
        4'd6: psi_negative = PSI_2MHZ[rotation[2:0]];
        4'd7: psi_negative = PSI_4MHZ[rotation[2:0]];
        default: psi_negative = PSI_8MHZ[rotation[2:0]];
      endcase
      data_negative[pilot] = psi_negative ^ POLARITY[sequence_index];
    end
  end

  // Queue the symbol for pass 2 as soon as its phase is fitted
  assign queue_fit   = enable && state == ST_FIT && pilot_fitted;
  assign scale_ready = enable && state == ST_FIT && pilot_scaled;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pending <= 1'b0;
    end else if (enable) begin
      if (queue_fit) begin
        pending <= 1'b1;
      end else if (reorder_start) begin
        pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_fit) begin
      pending_bank <= fit_bank;
      pending_sig <= fit_sig;
      pending_phase <= fit_phase;
      pending_slope <= fit_slope;
      pending_modulation <= fit_sig ? MOD_BPSK : sig_modulation;
      pending_ldpc <= !fit_sig && sig_ldpc;
      pending_tag <= fit_tag;
      pending_size_log2 <= fit_size_log2;
      pending_pilot_count <= pilot_count;
      for (int pilot = 0; pilot < DATA_PILOTS; pilot++) begin
        pending_pilot_used[pilot] <= used_index(fit_size_log2, data_pilot[pilot]);
      end
    end
  end

  // Follow with the noise scale of a data symbol
  always_ff @(posedge clk) begin
    if (queue_fit) begin
      pending_scale <= SCALE_ONE;
      pending_scale_known <= fit_sig;
    end else if (scale_ready) begin
      pending_scale <= fit_scale;
      pending_scale_known <= 1'b1;
    end
  end

  // Load the scale into pass 2 once pass 2 holds the symbol. Pass 2 reads a data symbol only
  // once its scale is in place.
  assign scale_load = scale_ready && (!pending || reorder_start);

  assign reorder_start = pending && !reorder_busy;

  assign idle = !fit_busy && !pilot_busy && !pending && !reorder_busy && !pipeline_busy &&
      !out_valid;

endmodule
