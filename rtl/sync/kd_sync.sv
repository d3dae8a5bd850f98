// Synchronizer and symbol scheduler

module kd_sync
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter kd_bw_e MAX_BW = BW_8MHZ,
    parameter int unsigned RING_LOG2 = 10
) (
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    input kd_cfg_t cfg,
    kd_sample_if.dst samples,
    kd_det_if.sink detection,
    kd_ring_rd_if.reader cfo_ring,
    kd_ring_rd_if.reader burst_ring,
    kd_sto_if.dst timing_offset,
    kd_sig_if.sink sig_result,
    kd_eq_status_if.sink eq_status,
    kd_win_if.src window,
    kd_sync_if.sync status
);

  localparam int unsigned SIZE_W = 4;
  localparam int unsigned SIZE_MAX = fft_log2(MAX_BW);
  localparam int unsigned PEAK_BITS_W = 4;
  localparam int unsigned SPACING_W = 6;
  localparam int unsigned REMAINING_W = 9;
  localparam int unsigned ARRIVAL_W = REMAINING_W + SPACING_W;
  localparam logic [SIZE_W-1:0] SIZE_1MHZ = SIZE_W'(5);

  // Cycles from the start decision to the burst's first read
  localparam int unsigned BURST_SETUP = 7;

  // Cycles from a strobe to the first read of its word, with the grant in the strobe cycle
  localparam int unsigned RING_DELAY = 3;

  typedef enum logic [3:0] {
    SCHEDULE_IDLE,
    SCHEDULE_CFO,
    SCHEDULE_PLAN,
    SCHEDULE_ARM,
    SCHEDULE_START,
    SCHEDULE_BURST,
    SCHEDULE_WAIT_STO,
    SCHEDULE_WAIT_FORMAT,
    SCHEDULE_NEXT,
    SCHEDULE_DONE
  } schedule_state_e;

  logic clear;
  logic enable;
  logic detect;

  assign clear  = unit.flush;
  assign enable = unit.enable && !clear;
  assign detect = enable && detection.detect;

  // Only the channel width is taken from the configuration
  logic unused_config;

  assign unused_config = ^{cfg.rx_enable, cfg.id_filter_enable, cfg.ra_filter_enable,
                           cfg.smoothing_enable, cfg.agc_enable, cfg.match_id0, cfg.match_uplink0,
                           cfg.match_enable0, cfg.match_id1, cfg.match_uplink1, cfg.match_enable1,
                           cfg.mac_address, cfg.det_threshold, cfg.det_rise_db, cfg.agc_target_db,
                           cfg.ed_threshold_db, cfg.manual_gain, cfg.carrier_margin_db, cfg.ldpc_enable,
                           cfg.ldpc_iteration_cap};

  // Latest sample index in the ring
  logic [INDEX_W-1:0] arrived_index;
  logic               arrived_known;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      arrived_index <= '0;
      arrived_known <= 1'b0;
    end else if (enable && samples.valid) begin
      arrived_index <= samples.index;
      arrived_known <= 1'b1;
    end
  end

  // Track the widest strobe spacing of this PPDU. Bursts are timed with it, so that strobes
  // that come later than the nominal rate do not let a burst overtake the samples it reads.
  logic [SPACING_W-1:0] since_strobe;
  logic [SPACING_W-1:0] spacing;
  logic [SPACING_W-1:0] spacing_max;

  assign spacing = (since_strobe == '1) ? since_strobe : since_strobe + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      since_strobe <= '0;
      spacing_max  <= SPACING_W'(CYCLES_PER_SAMPLE_2MHZ);
    end else if (enable) begin
      if (detect) begin
        since_strobe <= '0;
        spacing_max  <= SPACING_W'(cycles_per_sample(cfg.bw));
      end else if (samples.valid) begin
        since_strobe <= '0;
        if (spacing > spacing_max) begin
          spacing_max <= spacing;
        end
      end else if (since_strobe != '1) begin
        since_strobe <= since_strobe + 1'b1;
      end
    end
  end

  // PPDU parameters and the results that steer the schedule
  schedule_state_e                    state;
  kd_sym_e                            kind;
  logic            [     INDEX_W-1:0] stf_end;
  logic            [      SIZE_W-1:0] size_log2;
  logic            [     INDEX_W-1:0] symbol_start;
  logic            [DATA_INDEX_W-1:0] data_index;
  logic signed     [       STO_W-1:0] sto;
  logic                               sto_known;
  logic                               format_known;
  kd_fmt_e                            format;
  logic                               sig_known;
  logic                               short_gi;
  logic            [      NSYM_W-1:0] n_sym;
  logic signed     [       CFO_W-1:0] cfo;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sto <= '0;
      sto_known <= 1'b0;
      format_known <= 1'b0;
      format <= FMT_SHORT;
      sig_known <= 1'b0;
      short_gi <= 1'b0;
      n_sym <= '0;
    end else if (enable) begin
      if (detect) begin
        sto_known <= 1'b0;
        format_known <= 1'b0;
        sig_known <= 1'b0;
      end else if (state != SCHEDULE_IDLE) begin
        if (timing_offset.valid && timing_offset.tag == unit.tag) begin
          sto <= timing_offset.offset;
          sto_known <= 1'b1;
        end
        if (eq_status.format_valid) begin
          format <= eq_status.format;
          format_known <= 1'b1;
        end
        if (sig_result.done) begin
          short_gi <= sig_result.fields.sgi;
          n_sym <= sig_result.ctx.n_sym;
          sig_known <= 1'b1;
        end
      end
    end
  end

  // Durations of the current width, in samples
  logic               narrow;
  logic [INDEX_W-1:0] useful;
  logic [INDEX_W-1:0] guard;
  logic [INDEX_W-1:0] symbol_guard;

  assign narrow = size_log2 == SIZE_1MHZ;
  assign useful = INDEX_W'(1) << size_log2;
  assign guard = useful >> 2;

  // Normal GI through the first data symbol, short GI from the second when the SIG says so
  assign symbol_guard = (kind == SYM_DATA && data_index != '0 && sig_known && short_gi) ?
      (guard >> 1) : guard;

  // Plan the next window
  logic [INDEX_W-1:0] window_start;
  logic [INDEX_W-1:0] window_end;
  logic [INDEX_W-1:0] planned_start;
  logic [INDEX_W-1:0] planned_end;
  logic [PHASE_W-1:0] planned_phase;
  logic [INDEX_W-1:0] phase_product;

  always_comb begin
    case (kind)
      SYM_LTF1A: window_start = stf_end + guard + (guard >> 1);
      SYM_LTF1B: window_start = stf_end + guard + (guard >> 1) + useful;
      default: begin
        window_start = symbol_start + symbol_guard - (guard >> 2) + INDEX_W'(sto);
      end
    endcase
  end

  assign window_end = window_start + useful - 1'b1;
  assign phase_product = (window_start - stf_end) * INDEX_W'(cfo);

  // Start a burst so that it reads the window's last sample as soon as the ring can return it,
  // one cycle later for each earlier sample of its word. Every sample still to come is counted
  // at the widest spacing seen.
  logic [  INDEX_W-1:0] remaining;
  logic [ARRIVAL_W-1:0] arrival_cycles;
  logic [ARRIVAL_W-1:0] burst_budget;
  logic                 window_due;

  assign remaining = planned_end - arrived_index;
  assign arrival_cycles = ARRIVAL_W'(remaining[REMAINING_W-1:0]) * ARRIVAL_W'(spacing_max);
  assign burst_budget = ARRIVAL_W'(useful) + ARRIVAL_W'(BURST_SETUP) - ARRIVAL_W'(RING_DELAY) -
      ARRIVAL_W'(planned_end[1:0]) + ARRIVAL_W'(since_strobe);
  assign window_due = arrived_known && (remaining[INDEX_W-1] || (
      remaining[INDEX_W-2:REMAINING_W] == '0 && arrival_cycles <= burst_budget));

  // Block exponent from the peak part read so far in this PPDU
  logic [      ADC_W-1:0] cfo_peak;
  logic [      ADC_W-1:0] burst_peak;
  logic [      ADC_W-1:0] peak;
  logic [PEAK_BITS_W-1:0] peak_bits;
  logic [PEAK_BITS_W-1:0] peak_limit;
  logic [      EXP_W-1:0] exponent;

  assign peak = (cfo_peak > burst_peak) ? cfo_peak : burst_peak;
  always_comb begin
    case (size_log2)
      SIZE_1MHZ: peak_limit = PEAK_BITS_W'(12);
      4'd8: peak_limit = PEAK_BITS_W'(10);
      default: peak_limit = PEAK_BITS_W'(11);
    endcase
  end

  always_comb begin
    peak_bits = '0;
    for (int bit_index = 0; bit_index < ADC_W; bit_index++) begin
      if (peak[bit_index]) peak_bits = PEAK_BITS_W'(bit_index + 1);
    end
  end

  assign exponent = (peak_bits > peak_limit) ? EXP_W'(peak_bits - peak_limit) : '0;

  // Units
  logic cfo_done;
  logic cfo_busy;
  logic signed [CFO_W-1:0] cfo_estimate;
  logic burst_start;
  logic burst_busy;
  logic burst_done;
  kd_sym_tag_t burst_tag;

  kd_sync_cfo #(
      .CHAINS   (CHAINS),
      .RING_LOG2(RING_LOG2)
  ) u_cfo (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .clear        (clear),
      .start        (detect),
      .stf_end      (detection.stf_end),
      .coarse_cfo   (detection.coarse_cfo),
      .size_log2    (size_of(cfg.bw)),
      .arrived_index(arrived_index),
      .arrived_known(arrived_known),
      .ring         (cfo_ring),
      .done         (cfo_done),
      .cfo          (cfo_estimate),
      .peak         (cfo_peak),
      .busy         (cfo_busy)
  );

  assign burst_tag.sym = kind;
  assign burst_tag.data_index = (kind == SYM_DATA) ? data_index : '0;
  assign burst_tag.tag = unit.tag;

  kd_sync_burst #(
      .CHAINS   (CHAINS),
      .RING_LOG2(RING_LOG2)
  ) u_burst (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .clear        (clear),
      .start        (burst_start),
      .first_index  (planned_start),
      .size_log2    (size_log2),
      .exponent     (exponent),
      .tag          (burst_tag),
      .first_phase  (planned_phase),
      .cfo          (cfo),
      .arrived_index(arrived_index),
      .sample_valid (samples.valid),
      .sample_index (samples.index),
      .peak_clear   (detect),
      .ring         (burst_ring),
      .window       (window),
      .peak         (burst_peak),
      .busy         (burst_busy),
      .done         (burst_done)
  );

  function automatic logic [SIZE_W-1:0] size_of(kd_bw_e bw);
    if (fft_log2(bw) > SIZE_MAX) return SIZE_W'(SIZE_MAX);
    return SIZE_W'(fft_log2(bw));
  endfunction

  assign burst_start = enable && state == SCHEDULE_START && !burst_busy;

  // Schedule the symbols
  logic finished;
  logic sig_waiting;

  assign finished = sig_known && kind == SYM_DATA && {1'b0, data_index} >= (DATA_INDEX_W + 1)'(n_sym);
  assign sig_waiting = !sig_known && kind == SYM_DATA && data_index != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= SCHEDULE_IDLE;
      kind <= SYM_LTF1A;
      stf_end <= '0;
      size_log2 <= SIZE_W'(6);
      symbol_start <= '0;
      data_index <= '0;
      cfo <= '0;
      planned_start <= '0;
      planned_end <= '0;
      planned_phase <= '0;
    end else if (enable) begin
      if (detect) begin
        kind <= SYM_LTF1A;
        stf_end <= detection.stf_end;
        size_log2 <= size_of(cfg.bw);
        data_index <= '0;
        state <= SCHEDULE_CFO;
      end else begin
        case (state)
          SCHEDULE_CFO: begin
            if (cfo_done) begin
              cfo   <= cfo_estimate;
              state <= SCHEDULE_PLAN;
            end
          end

          // The second data window waits for the SIG, which sets its guard interval
          SCHEDULE_PLAN: begin
            if (finished) begin
              state <= SCHEDULE_DONE;
            end else if (!sig_waiting) begin
              planned_start <= window_start;
              planned_end <= window_end;
              planned_phase <= PHASE_W'(-phase_product);
              state <= SCHEDULE_ARM;
            end
          end

          SCHEDULE_ARM: begin
            if (window_due) begin
              state <= SCHEDULE_START;
            end
          end

          SCHEDULE_START: begin
            if (!burst_busy) begin
              state <= SCHEDULE_BURST;
            end
          end

          SCHEDULE_BURST: begin
            if (burst_done) begin
              state <= SCHEDULE_NEXT;
            end
          end

          // Step to the next symbol
          SCHEDULE_NEXT: begin
            case (kind)
              SYM_LTF1A: begin
                kind  <= SYM_LTF1B;
                state <= SCHEDULE_PLAN;
              end
              // The timing offset comes from LTF1A and LTF1B, and moves every later window
              SYM_LTF1B: begin
                kind <= narrow ? SYM_LTF1C : SYM_SIG1;
                symbol_start <= stf_end + (guard << 1) + (useful << 1);
                state <= SCHEDULE_WAIT_STO;
              end
              SYM_LTF1C: begin
                kind <= SYM_LTF1D;
                symbol_start <= symbol_start + guard + useful;
                state <= SCHEDULE_PLAN;
              end
              SYM_LTF1D: begin
                kind <= SYM_SIG1;
                symbol_start <= symbol_start + guard + useful;
                state <= SCHEDULE_PLAN;
              end
              SYM_SIG1: begin
                kind <= SYM_SIG2;
                symbol_start <= symbol_start + guard + useful;
                state <= SCHEDULE_PLAN;
              end

              // The format follows from the width at 1 MHz, which has four more SIG symbols
              SYM_SIG2: begin
                kind <= narrow ? SYM_SIG3 : SYM_SIG2;
                symbol_start <= symbol_start + guard + useful;
                state <= narrow ? SCHEDULE_PLAN : SCHEDULE_WAIT_FORMAT;
              end
              SYM_SIG3, SYM_SIG4, SYM_SIG5: begin
                kind <= kd_sym_e'(kind + 1'b1);
                symbol_start <= symbol_start + guard + useful;
                state <= SCHEDULE_PLAN;
              end
              SYM_SIG6: begin
                kind <= SYM_DATA;
                symbol_start <= symbol_start + guard + useful;
                state <= SCHEDULE_PLAN;
              end
              SYM_DLTF: begin
                kind <= SYM_SIGB;
                symbol_start <= symbol_start + guard + useful;
                state <= SCHEDULE_PLAN;
              end
              SYM_SIGB: begin
                kind <= SYM_DATA;
                symbol_start <= symbol_start + guard + useful;
                state <= SCHEDULE_PLAN;
              end
              default: begin
                kind <= SYM_DATA;
                symbol_start <= symbol_start + symbol_guard + useful;
                data_index <= data_index + 1'b1;
                state <= SCHEDULE_PLAN;
              end
            endcase
          end

          SCHEDULE_WAIT_STO: begin
            if (sto_known) begin
              state <= SCHEDULE_PLAN;
            end
          end

          // The D-STF of an S1G_LONG PPDU gets no window
          SCHEDULE_WAIT_FORMAT: begin
            if (format_known) begin
              if (format == FMT_LONG) begin
                kind <= SYM_DLTF;
                symbol_start <= symbol_start + guard + useful;
              end else begin
                kind <= SYM_DATA;
              end
              state <= SCHEDULE_PLAN;
            end
          end

          default: ;
        endcase
      end
    end
  end

  // Status pulses, presented only in enabled cycles so that a held pulse is seen once
  logic                    cfo_valid_q;
  logic                    sig_start_q;
  logic                    window_issue_q;
  logic                    schedule_done_q;
  logic signed [CFO_W-1:0] cfo_report;
  kd_sym_tag_t             window_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      cfo_valid_q <= 1'b0;
      sig_start_q <= 1'b0;
      window_issue_q <= 1'b0;
      schedule_done_q <= 1'b0;
      cfo_report <= '0;
      window_tag_q <= '0;
    end else if (enable) begin
      cfo_valid_q <= state == SCHEDULE_CFO && cfo_done;
      sig_start_q <= burst_start && kind == SYM_SIG1;
      window_issue_q <= burst_start;
      schedule_done_q <= state == SCHEDULE_PLAN && finished;
      if (state == SCHEDULE_CFO && cfo_done) begin
        cfo_report <= cfo_estimate;
      end
      if (burst_start) begin
        window_tag_q <= burst_tag;
      end
    end
  end

  assign status.cfo_valid = cfo_valid_q && unit.enable && rst_n;
  assign status.cfo = cfo_report;
  assign status.sig_start = sig_start_q && unit.enable && rst_n;
  assign status.window_issue = window_issue_q && unit.enable && rst_n;
  assign status.window_tag = window_tag_q;
  assign status.schedule_done = schedule_done_q && unit.enable && rst_n;

  assign unit.idle = (state == SCHEDULE_IDLE || state == SCHEDULE_DONE) && !burst_busy && !cfo_busy;

endmodule
