// Pilot phase fit and noise update

module kd_eq_pilot
  import kd_pkg::*;
#(
    parameter  int unsigned FFT_LOG2_MAX  = 8,
    parameter  int unsigned DATA_PILOTS   = 8,
    parameter  int unsigned PHASE_ACC_W   = 24,
    parameter  int unsigned NOISE_SCALE_W = 32,
    localparam int unsigned TONE_WORD_W   = 2 * EQ_W + CSI_W
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,

    // Symbol request
    input  logic                           start,
    input  logic                           start_sig,
    input  logic                           start_restart,
    input  logic                           start_first_data,
    input  logic                           start_last_data,
    input  logic                           start_sgi,
    input  logic                           start_traveling,
    input  logic                           start_smoothing,
    input  logic        [             3:0] start_size_log2,
    input  logic        [             3:0] start_pilot_count,
    input  logic signed [SUBCARRIER_W-1:0] start_pilot      [DATA_PILOTS],
    input  logic        [ DATA_PILOTS-1:0] start_negative,
    input  logic        [      NSYM_W-1:0] start_n_sym,
    output logic                           busy,
    output logic                           fitted,
    output logic                           scaled,
    output logic                           done,

    // Tone buffer read port
    output logic                    read,
    output logic [FFT_LOG2_MAX-1:0] read_address,
    input  logic [ TONE_WORD_W-1:0] read_data,

    // Results
    output logic signed [  PHASE_ACC_W-1:0] phase,
    output logic signed [  PHASE_ACC_W-1:0] slope,
    output logic        [NOISE_SCALE_W-1:0] scale,
    output logic signed [        SFO_W-1:0] sfo
);

  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned VECTOR_STAGES = 14;
  localparam int unsigned VECTOR_ITERATIONS = 7;
  localparam int unsigned VECTOR_LATENCY =
      (VECTOR_STAGES + VECTOR_ITERATIONS - 1) / VECTOR_ITERATIONS + 2;
  localparam int unsigned MAG_W = EQ_W + 1;
  localparam int unsigned SIG_PILOTS = 4 << (FFT_LOG2_MAX - 6);
  localparam int unsigned READ_PILOTS = (SIG_PILOTS > DATA_PILOTS) ? SIG_PILOTS : DATA_PILOTS;
  localparam int unsigned SLOT_W = $clog2(READ_PILOTS + 1);
  localparam int unsigned CSI_MANTISSA_W = 12;
  localparam int unsigned CSI_EXPONENT_W = CSI_W - CSI_MANTISSA_W;
  localparam int unsigned FIT_WEIGHT_W = CSI_MANTISSA_W;
  localparam int unsigned WEIGHT_SUM_W = FIT_WEIGHT_W + 5;
  localparam int unsigned PHI_SUM_W = FIT_WEIGHT_W + ANGLE_W + 5;
  localparam int unsigned KPHI_SUM_W = FIT_WEIGHT_W + ANGLE_W + SUBCARRIER_W + 4;
  localparam int unsigned K_SUM_W = FIT_WEIGHT_W + SUBCARRIER_W + 4;
  localparam int unsigned KK_SUM_W = FIT_WEIGHT_W + 2 * SUBCARRIER_W + 3;
  localparam int unsigned DELTA_W = 2 * K_SUM_W;
  localparam int unsigned NUMERATOR_W = KK_SUM_W + PHI_SUM_W + 2;
  localparam int unsigned FIT_PRODUCT_W = NUMERATOR_W + 17;
  localparam int unsigned ENERGY_W = 48;
  localparam int unsigned RECIP_W = ENERGY_W;
  localparam int unsigned RECIP_EXP_W = $clog2(RECIP_W);
  localparam int unsigned DOF_W = 13;
  localparam int unsigned ERROR_W = 16;
  localparam int unsigned SQUARE_W = 2 * ERROR_W;
  localparam int unsigned TERM_W = SQUARE_W + 1 + CSI_MANTISSA_W + (1 << CSI_EXPONENT_W) - 1;
  localparam int unsigned SCALE_PRODUCT_W = DOF_W + 16 + 16;
  localparam int unsigned NOISE_FRACTION_W = NOISE_SCALE_W - 8;
  localparam logic [NOISE_SCALE_W-1:0] SCALE_ONE = NOISE_SCALE_W'(1) << NOISE_FRACTION_W;
  localparam int unsigned SFO_PRODUCT_W = PHASE_ACC_W + 1 + 12 + 17;

  // CORDIC magnitude of a unit pilot and of a traveling pilot (gain 1.6468 included)
  localparam logic [MAG_W-1:0] UNIT_MAGNITUDE = MAG_W'(6745);
  localparam logic [MAG_W-1:0] TRAVELING_MAGNITUDE = MAG_W'(10118);
  // 2 pi in Q12, for the arc length of a phase error
  localparam logic [15:0] TWO_PI_Q12 = 16'd25736;
  // 256 * 64 * (1.6468 * 1024)^2 / 2^20, the expected energy of one degree of freedom
  localparam logic [15:0] NOISE_UNIT = 16'd44431;
  // Energy per degree of freedom that the estimate error adds to a traveling pilot beyond a unit
  // tone, (1.5^2 - 1) times the estimate's share of 1/2, or 6/32 when smoothed, in NOISE_UNIT * 2^12
  localparam logic [31:0] TRAVELING_EXCESS = 32'd113743360;
  localparam logic [31:0] TRAVELING_EXCESS_SMOOTHED = 32'd42653760;
  // At 1 MHz the degrees of freedom count in eighths. The reduced fit leaves the two radial parts
  // and (1 - 1/8)^2 / 2 of the arc energy, 11/8 per symbol. The LTF1 estimate enters as four
  // symbols, and the estimate's share of four averaged symbols is 1/4 (6/64 when smoothed).
  localparam logic [DOF_W-1:0] DOF_STEP_1MHZ = DOF_W'(11);
  localparam logic [DOF_W-1:0] DOF_PRIOR_1MHZ = DOF_W'(44);
  localparam logic [DOF_W-1:0] DOF_LIMIT_1MHZ = DOF_W'(8180);
  localparam logic [47:0] ENERGY_PRIOR_1MHZ = 48'd1000941568;
  localparam logic [31:0] TRAVELING_EXCESS_1MHZ = 32'd7108960;
  localparam logic [31:0] TRAVELING_EXCESS_SMOOTHED_1MHZ = 32'd2665860;
  // Slope loop gain at 1 MHz as a right shift, 1/8
  localparam int unsigned SLOPE_LOOP_SHIFT = 3;
  // 2^8 * 10^6 * N / (N + G) / 2^24 in Q8, normal and short guard interval
  localparam logic [11:0] SFO_NORMAL = 12'd3125;
  localparam logic [11:0] SFO_SHORT = 12'd3472;
  localparam logic signed [ERROR_W-1:0] ERROR_MAX = ERROR_W'((1 << (ERROR_W - 2)) - 1);
  localparam logic signed [ANGLE_W-1:0] ANGLE_MAX = ANGLE_W'(1 << 13);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_READ,
    ST_MEASURE,
    ST_FIT_RECIP,
    ST_SOLVE,
    ST_SIG_SUM,
    ST_SIG_VECTOR,
    ST_SIG_ANGLE,
    ST_UPDATE,
    ST_NOISE,
    ST_NOISE_DRAIN,
    ST_SCALE_RECIP,
    ST_SCALE,
    ST_DRIFT_RECIP,
    ST_DRIFT
  } state_e;

  state_e state;

  function automatic logic signed [SUBCARRIER_W-1:0] sig_pilot(logic [3:0] slot,
                                                               logic [3:0] size_log2);
    logic signed [SUBCARRIER_W-1:0] tone;
    logic signed [SUBCARRIER_W-1:0] offset;
    case (slot[1:0])
      2'd0: tone = -9'sd21;
      2'd1: tone = -9'sd7;
      2'd2: tone = 9'sd7;
      default: tone = 9'sd21;
    endcase
    case (size_log2)
      4'd7: offset = slot[2] ? 9'sd32 : -9'sd32;
      4'd8: begin
        case (slot[3:2])
          2'd0: offset = -9'sd96;
          2'd1: offset = -9'sd32;
          2'd2: offset = 9'sd32;
          default: offset = 9'sd96;
        endcase
      end
      default: offset = '0;
    endcase
    return tone + offset;
  endfunction

  // Held request
  logic                             sig;
  logic                             traveling;
  logic                             smoothing;
  logic                             last_data;
  logic                             first_data;
  logic                             sgi;
  logic                             narrow;
  logic                             loop;
  logic                             common_step;
  logic        [               3:0] size_log2;
  logic        [        SLOT_W-1:0] count;
  logic signed [  SUBCARRIER_W-1:0] pilot             [   DATA_PILOTS];
  logic        [   DATA_PILOTS-1:0] negative;
  logic        [         MAG_W-1:0] reference;
  logic        [        NSYM_W-1:0] n_sym;

  // Read and measure
  logic        [        SLOT_W-1:0] read_slot;
  logic                             read_q;
  logic signed [  SUBCARRIER_W-1:0] read_subcarrier;
  logic                             read_negative;
  logic signed [  SUBCARRIER_W-1:0] read_subcarrier_q;
  logic                             read_negative_q;
  logic        [        SLOT_W-1:0] read_slot_q;
  logic signed [          EQ_W-1:0] pilot_re;
  logic signed [          EQ_W-1:0] pilot_im;
  logic                             vector_in_valid;
  logic signed [          EQ_W-1:0] vector_x;
  logic signed [          EQ_W-1:0] vector_y;
  logic                             vector_valid;
  logic signed [       ANGLE_W-1:0] vector_angle;
  logic        [         MAG_W-1:0] vector_magnitude;
  logic signed [  SUBCARRIER_W-1:0] track_subcarrier  [VECTOR_LATENCY];
  logic        [        SLOT_W-1:0] track_slot        [VECTOR_LATENCY];
  logic        [         CSI_W-1:0] track_csi         [VECTOR_LATENCY];
  logic signed [   PHASE_ACC_W-1:0] predicted;
  logic signed [       ANGLE_W-1:0] residual;

  // Pilots of a data symbol kept for the sums and the noise step
  logic signed [       ANGLE_W-1:0] slot_residual     [   DATA_PILOTS];
  logic        [         MAG_W-1:0] slot_magnitude    [   DATA_PILOTS];
  logic signed [  SUBCARRIER_W-1:0] slot_subcarrier   [   DATA_PILOTS];
  logic        [         CSI_W-1:0] slot_csi          [   DATA_PILOTS];
  logic        [        SLOT_W-1:0] kept;
  logic        [        SLOT_W-1:0] walk_slot;
  logic signed [       ANGLE_W-1:0] walk_residual;
  logic        [         MAG_W-1:0] walk_magnitude;
  logic signed [  SUBCARRIER_W-1:0] walk_subcarrier;
  logic        [         CSI_W-1:0] walk_csi;

  // CSI-weighted pilot sum of a SIG symbol
  logic signed [          EQ_W-1:0] sig_sum_x;
  logic signed [          EQ_W-1:0] sig_sum_y;

  // Least-squares sums weighted by the CSI
  logic        [CSI_EXPONENT_W-1:0] top_exponent;
  logic                             top_known;
  logic                             sum_direct;
  logic                             sum_take;
  logic signed [       ANGLE_W-1:0] sum_residual;
  logic signed [  SUBCARRIER_W-1:0] sum_subcarrier;
  logic        [         CSI_W-1:0] sum_csi;
  logic        [  FIT_WEIGHT_W-1:0] fit_weight;
  logic        [  WEIGHT_SUM_W-1:0] sum_weight;
  logic signed [     PHI_SUM_W-1:0] sum_phi;
  logic signed [    KPHI_SUM_W-1:0] sum_kphi;
  logic signed [       K_SUM_W-1:0] sum_k;
  logic        [      KK_SUM_W-1:0] sum_kk;
  logic        [        SLOT_W-1:0] sum_count;
  logic signed [       DELTA_W-1:0] delta;

  // Shared reciprocal
  logic                             recip_in_valid;
  logic        [       RECIP_W-1:0] recip_value;
  logic                             recip_valid;
  logic        [              15:0] recip_mantissa;
  logic        [   RECIP_EXP_W-1:0] recip_exponent;
  logic        [              15:0] fit_mantissa;
  logic        [   RECIP_EXP_W-1:0] fit_exponent;
  logic signed [   NUMERATOR_W-1:0] numerator_phase;
  logic signed [   NUMERATOR_W-1:0] numerator_slope;
  logic signed [   PHASE_ACC_W-1:0] phase_step;
  logic signed [   PHASE_ACC_W-1:0] slope_step;
  logic signed [   PHASE_ACC_W-1:0] loop_slope_step;
  logic signed [   PHASE_ACC_W-1:0] measured_slope;
  logic signed [   PHASE_ACC_W-1:0] error_slope;
  logic signed [   NUMERATOR_W-1:0] numerator_common;

  // Noise step
  logic        [        SLOT_W-1:0] noise_slot;
  logic                             noise_issue;
  logic        [               3:0] noise_track;
  logic signed [       ANGLE_W-1:0] error_angle;
  logic signed [       ANGLE_W-1:0] error_angle_q;
  logic signed [       ERROR_W-1:0] error_radial_q;
  logic        [         MAG_W-1:0] error_magnitude_q;
  logic        [         CSI_W-1:0] error_csi_q;
  logic signed [ MAG_W+ANGLE_W-1:0] arc_q;
  logic signed [       ERROR_W-1:0] radial_q2;
  logic        [         CSI_W-1:0] csi_q2;
  logic signed [       ERROR_W-1:0] arc_q3;
  logic signed [       ERROR_W-1:0] radial_q3;
  logic        [         CSI_W-1:0] csi_q3;
  logic        [        TERM_W-1:0] term_q4;
  logic        [      ENERGY_W-1:0] energy;
  logic        [      ENERGY_W-1:0] excess;
  logic        [      ENERGY_W-1:0] energy_net;
  logic        [         DOF_W-1:0] dof;
  logic signed [   PHASE_ACC_W-1:0] first_slope;
  logic signed [   PHASE_ACC_W-1:0] last_slope;

  // Walk the request
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= ST_IDLE;
      read_slot <= '0;
      noise_slot <= '0;
      fitted <= 1'b0;
      scaled <= 1'b0;
      done <= 1'b0;
    end else if (enable) begin
      fitted <= (state == ST_UPDATE);
      scaled <= (state == ST_SCALE);
      done   <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_READ;
            read_slot <= '0;
          end
        end
        ST_READ: begin
          read_slot <= read_slot + 1'b1;
          if (read_slot == count - 1'b1) state <= sig ? ST_SIG_SUM : ST_MEASURE;
        end
        ST_MEASURE: if (sum_count == count) state <= ST_FIT_RECIP;
        ST_FIT_RECIP: if (recip_valid) state <= ST_SOLVE;
        ST_SOLVE: state <= (loop && !common_step) ? ST_FIT_RECIP : ST_UPDATE;
        ST_SIG_SUM: state <= ST_SIG_VECTOR;
        ST_SIG_VECTOR: state <= ST_SIG_ANGLE;
        ST_SIG_ANGLE: if (vector_valid) state <= ST_UPDATE;
        ST_UPDATE: begin
          noise_slot <= '0;
          if (sig) begin
            state <= ST_IDLE;
            done  <= 1'b1;
          end else begin
            state <= ST_NOISE;
          end
        end
        ST_NOISE: begin
          noise_slot <= noise_slot + 1'b1;
          if (noise_slot == count - 1'b1) state <= ST_NOISE_DRAIN;
        end
        ST_NOISE_DRAIN: if (noise_track == '0) state <= ST_SCALE_RECIP;
        ST_SCALE_RECIP: if (recip_valid) state <= ST_SCALE;
        ST_SCALE: begin
          if (last_data && n_sym > NSYM_W'(1)) begin
            state <= ST_DRIFT_RECIP;
          end else begin
            state <= ST_IDLE;
            done  <= 1'b1;
          end
        end
        ST_DRIFT_RECIP: if (recip_valid) state <= ST_DRIFT;
        default: begin
          state <= ST_IDLE;
          done  <= 1'b1;
        end
      endcase
    end
  end

  assign busy = (state != ST_IDLE);

  // Hold the request
  always_ff @(posedge clk) begin
    if (enable && start && state == ST_IDLE) begin
      sig <= start_sig;
      traveling <= start_traveling;
      smoothing <= start_smoothing;
      last_data <= start_last_data;
      first_data <= start_first_data;
      sgi <= start_sgi;
      size_log2 <= start_size_log2;
      narrow <= start_size_log2 == 4'd5;
      loop <= start_size_log2 == 4'd5 && !start_sig;
      count <= (start_sig && start_size_log2 != 4'd5) ? SLOT_W'(4 << (start_size_log2 - 4'd6)) :
          SLOT_W'(start_pilot_count);
      pilot <= start_pilot;
      negative <= start_negative;
      reference <= start_traveling ? TRAVELING_MAGNITUDE : UNIT_MAGNITUDE;
      n_sym <= start_n_sym;
    end
  end

  // Read each pilot of the symbol
  always_comb begin
    read_subcarrier = sig_pilot(4'(read_slot), size_log2);
    read_negative   = (read_slot[1:0] == 2'd3);
    if (!sig || narrow) begin
      read_subcarrier = '0;
      read_negative   = 1'b0;
      for (int slot = 0; slot < DATA_PILOTS; slot++) begin
        if (read_slot == SLOT_W'(slot)) begin
          read_subcarrier = pilot[slot];
          read_negative   = negative[slot];
        end
      end
    end
  end

  assign read = enable && state == ST_READ;
  assign read_address = FFT_LOG2_MAX'(read_subcarrier) & FFT_LOG2_MAX'((1 << size_log2) - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_q <= 1'b0;
    end else if (enable) begin
      read_q <= read;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && read) begin
      read_subcarrier_q <= read_subcarrier;
      read_negative_q <= read_negative;
      read_slot_q <= read_slot;
    end
  end

  // Measure the phase of each pilot against its known value
  assign pilot_re = read_negative_q ? -$signed(
      read_data[CSI_W+:EQ_W]
  ) : $signed(
      read_data[CSI_W+:EQ_W]
  );
  assign pilot_im = read_negative_q ? -$signed(
      read_data[CSI_W+EQ_W+:EQ_W]
  ) : $signed(
      read_data[CSI_W+EQ_W+:EQ_W]
  );

  // Sum the pilots of a SIG symbol as they pass
  kd_eq_sig_sum #(
      .PILOTS(SIG_PILOTS)
  ) u_sig_sum (
      .clk(clk),
      .enable(enable),
      .clear(start && state == ST_IDLE),
      .add(read_q && sig),
      .re(pilot_re),
      .im(pilot_im),
      .csi(read_data[CSI_W-1:0]),
      .x(sig_sum_x),
      .y(sig_sum_y)
  );

  // Share the CORDIC between the pilots of a data symbol and the sum of a SIG symbol
  assign vector_in_valid = sig ? (state == ST_SIG_VECTOR) : read_q;
  assign vector_x = sig ? sig_sum_x : pilot_re;
  assign vector_y = sig ? sig_sum_y : pilot_im;

  kd_cordic_vector #(
      .IN_W(EQ_W),
      .ANGLE_W(ANGLE_W),
      .STAGES(VECTOR_STAGES),
      .ITERATIONS(VECTOR_ITERATIONS)
  ) u_vector (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .enable(enable),
      .in_valid(vector_in_valid),
      .x(vector_x),
      .y(vector_y),
      .out_valid(vector_valid),
      .angle(vector_angle),
      .magnitude(vector_magnitude)
  );

  always_ff @(posedge clk) begin
    if (enable) begin
      track_subcarrier[0] <= read_subcarrier_q;
      track_slot[0] <= read_slot_q;
      track_csi[0] <= read_data[CSI_W-1:0];
      for (int stage = 1; stage < VECTOR_LATENCY; stage++) begin
        track_subcarrier[stage] <= track_subcarrier[stage-1];
        track_slot[stage] <= track_slot[stage-1];
        track_csi[stage] <= track_csi[stage-1];
      end
    end
  end

  // Residual against the previous polynomial
  assign predicted = phase + PHASE_ACC_W'(slope * PHASE_ACC_W'(track_subcarrier[VECTOR_LATENCY-1]));
  assign residual = vector_angle - ANGLE_W'(predicted >>> (PHASE_ACC_W - ANGLE_W));

  // Gather the largest CSI exponent of the symbol's pilots
  always_ff @(posedge clk) begin
    if (enable) begin
      if (start && state == ST_IDLE) begin
        top_exponent <= '0;
      end else if (read_q && read_data[CSI_W-1-:CSI_EXPONENT_W] > top_exponent) begin
        top_exponent <= read_data[CSI_W-1-:CSI_EXPONENT_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      top_known <= 1'b0;
    end else if (enable) begin
      if (start && state == ST_IDLE) begin
        top_known <= 1'b0;
      end else if (read_q && read_slot_q == count - 1'b1) begin
        top_known <= 1'b1;
      end
    end
  end

  // Keep the pilots of a data symbol
  always_ff @(posedge clk) begin
    if (enable && vector_valid && !sig) begin
      for (int slot = 0; slot < DATA_PILOTS; slot++) begin
        if (track_slot[VECTOR_LATENCY-1] == SLOT_W'(slot)) begin
          slot_residual[slot] <= residual;
          slot_magnitude[slot] <= vector_magnitude;
          slot_subcarrier[slot] <= track_subcarrier[VECTOR_LATENCY-1];
          slot_csi[slot] <= track_csi[VECTOR_LATENCY-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      kept <= '0;
    end else if (enable) begin
      if (start && state == ST_IDLE) begin
        kept <= '0;
      end else if (vector_valid && !sig) begin
        kept <= kept + 1'b1;
      end
    end
  end

  // Walk the kept pilots, for the sums and then for the noise step
  assign walk_slot = (state == ST_NOISE) ? noise_slot : sum_count;

  always_comb begin
    walk_residual   = slot_residual[0];
    walk_magnitude  = slot_magnitude[0];
    walk_subcarrier = slot_subcarrier[0];
    walk_csi        = slot_csi[0];
    for (int slot = 1; slot < DATA_PILOTS; slot++) begin
      if (walk_slot == SLOT_W'(slot)) begin
        walk_residual   = slot_residual[slot];
        walk_magnitude  = slot_magnitude[slot];
        walk_subcarrier = slot_subcarrier[slot];
        walk_csi        = slot_csi[slot];
      end
    end
  end

  // Sum the pilots in slot order only once the largest exponent is known, so that no weight
  // depends on the order of the pilots. At 4 and 8 MHz the first pilots have left the CORDIC by
  // then and are taken from the kept ones.
  assign sum_direct = vector_valid && track_slot[VECTOR_LATENCY-1] == sum_count;
  assign sum_take = enable && !sig && top_known && state == ST_MEASURE &&
      (sum_direct || sum_count < kept);
  assign sum_residual = sum_direct ? residual : walk_residual;
  assign sum_subcarrier = sum_direct ? track_subcarrier[VECTOR_LATENCY-1] : walk_subcarrier;
  assign sum_csi = sum_direct ? track_csi[VECTOR_LATENCY-1] : walk_csi;

  // Weight each pilot by its CSI against the strongest pilot of the symbol, as the model does
  always_comb begin
    fit_weight = sum_csi[CSI_MANTISSA_W-1:0] >> (top_exponent - sum_csi[CSI_W-1-:CSI_EXPONENT_W]);
    if (fit_weight == '0) fit_weight = FIT_WEIGHT_W'(1);
  end

  // Accumulate the sums of a data symbol
  always_ff @(posedge clk) begin
    logic signed [SUBCARRIER_W-1:0] k;
    logic signed [  FIT_WEIGHT_W:0] weight;
    k = sum_subcarrier;
    weight = $signed({1'b0, fit_weight});
    if (!rst_n || flush) begin
      sum_weight <= '0;
      sum_phi <= '0;
      sum_kphi <= '0;
      sum_k <= '0;
      sum_kk <= '0;
      sum_count <= '0;
    end else if (enable) begin
      if (start && state == ST_IDLE) begin
        sum_weight <= '0;
        sum_phi <= '0;
        sum_kphi <= '0;
        sum_k <= '0;
        sum_kk <= '0;
        sum_count <= '0;
      end else if (sum_take) begin
        sum_weight <= sum_weight + WEIGHT_SUM_W'(fit_weight);
        sum_phi <= sum_phi + PHI_SUM_W'(PHI_SUM_W'(sum_residual) * PHI_SUM_W'(weight));
        sum_kphi <= sum_kphi + KPHI_SUM_W'(KPHI_SUM_W'(sum_residual) * KPHI_SUM_W'(k) *
                                           KPHI_SUM_W'(weight));
        sum_k <= sum_k + K_SUM_W'(K_SUM_W'(k) * K_SUM_W'(weight));
        sum_kk <= sum_kk + KK_SUM_W'(KK_SUM_W'(k) * KK_SUM_W'(k) * KK_SUM_W'(fit_weight));
        sum_count <= sum_count + 1'b1;
      end
    end
  end

  // Share one reciprocal between the fit, the noise and the drift
  assign delta = DELTA_W'(DELTA_W'(sum_weight) * DELTA_W'(sum_kk)) -
      DELTA_W'(DELTA_W'(sum_k) * DELTA_W'(sum_k));

  always_comb begin
    recip_in_valid = 1'b0;
    recip_value = '0;
    if (state == ST_MEASURE && sum_count == count) begin
      recip_in_valid = 1'b1;
      recip_value = RECIP_W'(delta);
    end else if (state == ST_SOLVE && loop && !common_step) begin
      recip_in_valid = 1'b1;
      recip_value = RECIP_W'(sum_weight);
    end else if (state == ST_NOISE_DRAIN && noise_track == '0) begin
      recip_in_valid = 1'b1;
      recip_value = energy_net;
    end else if (state == ST_SCALE && last_data && n_sym > NSYM_W'(1)) begin
      recip_in_valid = 1'b1;
      recip_value = RECIP_W'(n_sym - 1'b1);
    end
  end

  kd_recip #(
      .IN_W  (RECIP_W),
      .MANT_W(16)
  ) u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .enable(enable),
      .in_valid(recip_in_valid),
      .value(recip_value),
      .out_valid(recip_valid),
      .mantissa(recip_mantissa),
      .exponent(recip_exponent)
  );

  // Solve the affine fit
  always_ff @(posedge clk) begin
    if (enable && state == ST_FIT_RECIP && recip_valid) begin
      fit_mantissa <= recip_mantissa;
      if (common_step) begin
        fit_exponent <= recip_exponent + RECIP_EXP_W'(PHASE_ACC_W - ANGLE_W);
        numerator_phase <= numerator_common;
      end else begin
        fit_exponent <= recip_exponent;
        numerator_phase <= NUMERATOR_W'(NUMERATOR_W'(sum_kk) * NUMERATOR_W'(sum_phi)) -
            NUMERATOR_W'(NUMERATOR_W'(sum_k) * NUMERATOR_W'(sum_kphi));
        numerator_slope <= NUMERATOR_W'(NUMERATOR_W'(sum_weight) * NUMERATOR_W'(sum_kphi)) -
            NUMERATOR_W'(NUMERATOR_W'(sum_k) * NUMERATOR_W'(sum_phi));
      end
    end
  end

  // At 1 MHz the two pilots fit an affine phase exactly. Move the slope by an eighth of the fitted
  // step, then solve the common phase through the weighted centroid of the pilots against that
  // slope, (sum_phi - slope * sum_k) / sum_weight.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      common_step <= 1'b0;
    end else if (enable) begin
      if (start && state == ST_IDLE) begin
        common_step <= 1'b0;
      end else if (state == ST_SOLVE && loop) begin
        common_step <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable && state == ST_SOLVE && loop && !common_step) begin
      if (sum_count > SLOT_W'(1) && delta > 0) begin
        loop_slope_step <= slope_step >>> SLOPE_LOOP_SHIFT;
        measured_slope  <= slope + slope_step;
      end else begin
        loop_slope_step <= '0;
        measured_slope  <= slope;
      end
    end
  end

  assign numerator_common = (NUMERATOR_W'(sum_phi) <<< (PHASE_ACC_W - ANGLE_W)) -
      NUMERATOR_W'(NUMERATOR_W'(loop_slope_step) * NUMERATOR_W'(sum_k));

  assign phase_step = PHASE_ACC_W'((FIT_PRODUCT_W'(numerator_phase) * $signed(
      {1'b0, fit_mantissa}
  )) >>> (7 + int'(fit_exponent)));
  assign slope_step = PHASE_ACC_W'((FIT_PRODUCT_W'(numerator_slope) * $signed(
      {1'b0, fit_mantissa}
  )) >>> (7 + int'(fit_exponent)));

  // Update q with r, restarting where the estimate was replaced. A SIG symbol takes the angle of
  // its pilot sum as the common phase and no slope.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      phase <= '0;
      slope <= '0;
    end else if (enable) begin
      if (start && state == ST_IDLE && start_restart) begin
        phase <= '0;
        slope <= '0;
      end else if (state == ST_SIG_ANGLE && vector_valid) begin
        phase <= {vector_angle, (PHASE_ACC_W - ANGLE_W)'(0)};
        slope <= '0;
      end else if (state == ST_SOLVE && loop) begin
        if (common_step) begin
          phase <= phase + phase_step;
          slope <= slope + loop_slope_step;
        end
      end else if (state == ST_SOLVE && sum_count > SLOT_W'(1) && delta > 0) begin
        phase <= phase + phase_step;
        slope <= slope + slope_step;
      end
    end
  end

  // Walk the kept pilots once the fit is known
  assign noise_issue = enable && state == ST_NOISE;
  assign error_slope = loop ? loop_slope_step : slope_step;

  assign error_angle = walk_residual - ANGLE_W'((phase_step + PHASE_ACC_W'(
      error_slope * PHASE_ACC_W'(walk_subcarrier))) >>> (PHASE_ACC_W - ANGLE_W));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      noise_track <= '0;
    end else if (enable) begin
      noise_track <= {noise_track[2:0], noise_issue};
    end
  end

  // Split the pilot error into radial and arc parts, normalized by the CSI
  always_ff @(posedge clk) begin
    if (enable && noise_issue) begin
      error_angle_q <= (error_angle > ANGLE_MAX) ? ANGLE_MAX :
          (error_angle < -ANGLE_MAX) ? -ANGLE_MAX : error_angle;
      error_magnitude_q <= walk_magnitude;
      error_csi_q <= walk_csi;
      error_radial_q <= ERROR_W'(($signed(
          {1'b0, walk_magnitude}
      ) - $signed(
          {1'b0, reference}
      )) >>> 2);
    end
  end

  always_ff @(posedge clk) begin
    if (enable && noise_track[0]) begin
      arc_q <= $signed({1'b0, error_magnitude_q}) * error_angle_q;
      radial_q2 <= error_radial_q;
      csi_q2 <= error_csi_q;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [MAG_W+ANGLE_W+16:0] arc_long;
    if (enable && noise_track[1]) begin
      arc_long = (MAG_W + ANGLE_W + 17)'(arc_q) * $signed({1'b0, TWO_PI_Q12});
      arc_long = arc_long >>> 30;
      arc_q3 <= (arc_long > (MAG_W + ANGLE_W + 17)'(ERROR_MAX)) ? ERROR_MAX :
          (arc_long < -(MAG_W + ANGLE_W + 17)'(ERROR_MAX)) ? -ERROR_MAX : ERROR_W'(arc_long);
      radial_q3 <= (radial_q2 > ERROR_MAX) ? ERROR_MAX :
          (radial_q2 < -ERROR_MAX) ? -ERROR_MAX : radial_q2;
      csi_q3 <= csi_q2;
    end
  end

  always_ff @(posedge clk) begin
    logic [SQUARE_W:0] square;
    if (enable && noise_track[2]) begin
      square = (SQUARE_W + 1)'(SQUARE_W'(arc_q3) * SQUARE_W'(arc_q3)) +
          (SQUARE_W + 1)'(SQUARE_W'(radial_q3) * SQUARE_W'(radial_q3));
      term_q4 <= (TERM_W'(square) * TERM_W'(csi_q3[CSI_MANTISSA_W-1:0])) <<
          csi_q3[CSI_W-1-:CSI_EXPONENT_W];
    end
  end

  // Accumulate over the data symbols of the PPDU, saturating. The fit takes two of the 2 * count
  // real degrees of freedom of a symbol, so count - 1 complex ones remain.
  always_ff @(posedge clk) begin
    logic [ENERGY_W-1:0] term;
    logic [ENERGY_W-1:0] step;
    term = (term_q4 > TERM_W'({ENERGY_W{1'b1}})) ? '1 : ENERGY_W'(term_q4);
    if (narrow) begin
      step = ENERGY_W'(DOF_STEP_1MHZ) *
          ENERGY_W'(smoothing ? TRAVELING_EXCESS_SMOOTHED_1MHZ : TRAVELING_EXCESS_1MHZ);
    end else begin
      step = ENERGY_W'(count - 1'b1) *
          ENERGY_W'(smoothing ? TRAVELING_EXCESS_SMOOTHED : TRAVELING_EXCESS);
    end
    if (!rst_n || flush) begin
      energy <= '0;
      excess <= '0;
      dof <= '0;
    end else if (enable) begin
      if (start && state == ST_IDLE && start_first_data && start_size_log2 == 4'd5) begin
        energy <= ENERGY_PRIOR_1MHZ;
        excess <= '0;
        dof <= DOF_PRIOR_1MHZ;
      end else if (start && state == ST_IDLE && (start_sig || start_first_data)) begin
        energy <= '0;
        excess <= '0;
        dof <= '0;
      end else begin
        if (noise_track[3]) begin
          energy <= (energy > ~term) ? '1 : energy + term;
        end
        if (state == ST_UPDATE && !sig && narrow && dof < DOF_LIMIT_1MHZ) begin
          dof <= dof + DOF_STEP_1MHZ;
          if (traveling) excess <= excess + step;
        end else if (state == ST_UPDATE && !sig && !narrow && dof < ~DOF_W'(8)) begin
          dof <= dof + DOF_W'(count) - DOF_W'(1);
          if (traveling) excess <= excess + step;
        end
      end
    end
  end

  // Take off the estimate error that the 1.5 amplitude of traveling pilots adds, keeping at least
  // an eighth of the energy
  assign energy_net = (energy - excess > (energy >> 3) && energy > excess) ? energy - excess :
      (energy >> 3);

  // Scale is the expected pilot energy over the measured one, with the degrees of freedom in
  // eighths at 1 MHz. Its 24 fraction bits keep a pilot noise far above the LTF noise from
  // rounding the scale to zero.
  always_ff @(posedge clk) begin
    logic [SCALE_PRODUCT_W-1:0] product;
    logic [SCALE_PRODUCT_W-1:0] shifted;
    logic [RECIP_EXP_W-1:0] scale_shift;
    if (!rst_n || flush) begin
      scale <= SCALE_ONE;
    end else if (enable) begin
      if (start && state == ST_IDLE && start_sig) begin
        scale <= SCALE_ONE;
      end else if (state == ST_SCALE_RECIP && recip_valid) begin
        product = SCALE_PRODUCT_W'(dof) * SCALE_PRODUCT_W'(NOISE_UNIT) *
            SCALE_PRODUCT_W'(recip_mantissa);
        scale_shift = RECIP_EXP_W'(narrow ? 2 : 5) + RECIP_EXP_W'(NOISE_FRACTION_W - 8);
        if (recip_exponent < scale_shift) begin
          shifted = (product == '0) ? '0 : '1;
        end else begin
          shifted = product >> (recip_exponent - scale_shift);
        end
        scale <= (shifted > SCALE_PRODUCT_W'({NOISE_SCALE_W{1'b1}})) ? '1 : NOISE_SCALE_W'(shifted);
      end
    end
  end

  // Slope drift per symbol gives the sampling offset
  always_ff @(posedge clk) begin
    if (enable && state == ST_SCALE && first_data) begin
      first_slope <= narrow ? measured_slope : slope;
    end
  end

  assign last_slope = narrow ? measured_slope : slope;

  always_ff @(posedge clk) begin
    logic signed [SFO_PRODUCT_W-1:0] product;
    logic signed [SFO_PRODUCT_W-1:0] drift;
    if (!rst_n || flush) begin
      sfo <= '0;
    end else if (enable && state == ST_SCALE && last_data && n_sym <= NSYM_W'(1)) begin
      sfo <= '0;
    end else if (enable && state == ST_DRIFT_RECIP && recip_valid) begin
      product = SFO_PRODUCT_W'(first_slope - last_slope) *
          $signed({1'b0, sgi ? SFO_SHORT : SFO_NORMAL});
      product = product * $signed({1'b0, recip_mantissa});
      drift = product >>> (23 + int'(recip_exponent));
      sfo <= (drift > SFO_PRODUCT_W'(32767)) ? SFO_W'(32767) :
          (drift < -SFO_PRODUCT_W'(32767)) ? -SFO_W'(32767) : SFO_W'(drift);
    end
  end

endmodule
