// Soft demapper

module kd_demap
  import kd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input kd_cfg_t cfg,
    kd_unit_if.unit unit,
    kd_sig_if.sink sig_result,
    kd_eq_if.dst in,
    kd_llr_if.src out,
    kd_llr_if.src ldpc_out
);

  localparam int unsigned AXIS_BITS = MAX_BPSCS / 2;
  localparam int unsigned METRIC_W = EQ_W + 1;
  localparam int unsigned SPACING_W = 13;
  localparam int unsigned PRODUCT_W = SPACING_W + CSI_W;
  localparam int unsigned BIT_WEIGHT_W = 19;
  localparam int unsigned LLR_PRODUCT_W = METRIC_W + BIT_WEIGHT_W + 1;
  localparam int signed LLR_LIMIT = 31;
  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned BLOCK = 12;
  localparam int unsigned POSITION_W = $clog2(2 * BLOCK);
  localparam int unsigned SUM_W = LLR_W + 1;

  // Pattern of the repeated block, bit i applies to coded bit i
  localparam logic [BLOCK-1:0] REPEAT_MASK = 12'b1110_1010_0001;

  // LLR = spacing * metric * csi / 2^27, which is twice the max-log LLR
  localparam int unsigned WEIGHT_SHIFT = 7;
  localparam int unsigned LLR_SHIFT = 20;
  localparam int unsigned WEIGHT_SCALED_W = PRODUCT_W - WEIGHT_SHIFT;

  // Half the distance between neighbouring levels, Q3.12 at unit average energy
  localparam logic [SPACING_W-1:0] SPACING_BPSK = 13'd4096;
  localparam logic [SPACING_W-1:0] SPACING_QPSK = 13'd2896;
  localparam logic [SPACING_W-1:0] SPACING_16QAM = 13'd1295;
  localparam logic [SPACING_W-1:0] SPACING_64QAM = 13'd632;
  localparam logic [SPACING_W-1:0] SPACING_256QAM = 13'd314;

  // Decision thresholds, Q3.12
  localparam int signed EDGE_16QAM = 2591;
  localparam int signed OUTER_64QAM = 2528;
  localparam int signed INNER_64QAM = 1264;
  localparam int signed OUTER_256QAM = 2513;
  localparam int signed MIDDLE_256QAM = 1257;
  localparam int signed INNER_256QAM = 628;

  // Metric stage
  logic                              metric_valid;
  logic signed [       METRIC_W-1:0] metric             [MAX_BPSCS];
  logic        [   BIT_WEIGHT_W-1:0] bit_weight;
  logic        [                3:0] metric_count;
  logic                              metric_sig_mode;
  logic                              metric_symbol_last;
  kd_sym_tag_t                       metric_tag;
  logic                              metric_ldpc;
  logic                              metric_repeat;
  logic        [     POSITION_W-1:0] metric_position;

  // Output stage
  logic                              out_valid;
  logic                              out_ldpc;
  logic signed [          LLR_W-1:0] out_llr            [MAX_BPSCS];
  logic        [                3:0] out_count;
  logic                              out_sig_mode;
  logic                              out_symbol_last;
  kd_sym_tag_t                       out_tag;

  logic                              out_ready;
  logic                              advance_out;
  logic                              accept;
  logic                              in_ldpc;
  logic                              tone_ldpc;
  logic        [           TAGS-1:0] tag_ldpc;
  kd_mod_e                           modulation;
  logic        [      SPACING_W-1:0] spacing;
  logic        [WEIGHT_SCALED_W-1:0] weight_scaled;
  logic        [   BIT_WEIGHT_W-1:0] bit_weight_next;
  logic signed [       METRIC_W-1:0] axis_metric        [        2] [AXIS_BITS];
  logic signed [       METRIC_W-1:0] tone_metric        [MAX_BPSCS];
  logic signed [  LLR_PRODUCT_W-1:0] llr_product        [MAX_BPSCS];
  logic signed [          LLR_W-1:0] llr_value          [MAX_BPSCS];

  // Repetition combiner
  logic        [           TAGS-1:0] tag_repeat;
  logic                              tone_repeat;
  logic                              in_repeat;
  logic        [     POSITION_W-1:0] position;
  logic signed [          LLR_W-1:0] first_copy         [    BLOCK];
  logic                              hold_copy;
  logic signed [          LLR_W-1:0] combined;

  // Stall on the port that holds the tone
  assign out_ready = out_ldpc ? ldpc_out.ready : out.ready;
  assign advance_out = metric_valid && (!out_valid || out_ready);
  assign in.ready = rst_n && unit.enable && !unit.flush && (!metric_valid || advance_out);
  assign accept = in.valid && in.ready;

  // Repeat the blocks of MCS 10
  function automatic logic ctx_repeat(kd_bw_e bw, logic [MCS_W-1:0] mcs);
    return (bw == BW_1MHZ) && (mcs == MCS_W'(10));
  endfunction

  // Keep the coding of every PPDU tag that the context has carried
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_ldpc   <= '0;
      tag_repeat <= '0;
    end else if (unit.enable) begin
      tag_ldpc[sig_result.ctx.tag]   <= sig_result.ctx.ldpc;
      tag_repeat[sig_result.ctx.tag] <= ctx_repeat(sig_result.ctx.bw, sig_result.ctx.mcs);
    end
  end

  // Route each tone by its own PPDU tag. A context that has just arrived is not in the record
  // yet, so its own tag reads it directly.
  assign tone_ldpc = (in.tag.tag == sig_result.ctx.tag) ? sig_result.ctx.ldpc :
      tag_ldpc[in.tag.tag];

  // Send data tones of an LDPC PPDU to the LDPC decoder
  assign in_ldpc = !in.sig_mode && tone_ldpc;

  // Combine the two copies of MCS 10 data and of every 1 MHz SIG symbol
  assign tone_repeat = (in.tag.tag == sig_result.ctx.tag) ? ctx_repeat(
      sig_result.ctx.bw, sig_result.ctx.mcs
  ) : tag_repeat[in.tag.tag];
  assign in_repeat = in.sig_mode ? (cfg.bw == BW_1MHZ) : tone_repeat;

  // Count the tones of a repeated symbol
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position <= '0;
    end else if (unit.enable) begin
      if (unit.flush) begin
        position <= '0;
      end else if (accept) begin
        if (!in_repeat || in.symbol_last || position == POSITION_W'(2 * BLOCK - 1)) begin
          position <= '0;
        end else begin
          position <= position + 1'b1;
        end
      end
    end
  end

  // Pick the constellation, SIG tones are BPSK
  always_comb begin
    modulation = in.sig_mode ? MOD_BPSK : in.modulation;
    case (modulation)
      MOD_BPSK:  spacing = SPACING_BPSK;
      MOD_QPSK:  spacing = SPACING_QPSK;
      MOD_16QAM: spacing = SPACING_16QAM;
      MOD_64QAM: spacing = SPACING_64QAM;
      default:   spacing = SPACING_256QAM;
    endcase
  end

  // Scale the tone weight
  always_comb begin
    weight_scaled = WEIGHT_SCALED_W'((PRODUCT_W'(spacing) * PRODUCT_W'(in.csi)) >> WEIGHT_SHIFT);
    if (weight_scaled[WEIGHT_SCALED_W-1:BIT_WEIGHT_W] != '0) begin
      bit_weight_next = '1;
    end else begin
      bit_weight_next = weight_scaled[BIT_WEIGHT_W-1:0];
    end
  end

  // Form piecewise-linear metrics per axis
  for (genvar axis = 0; axis < 2; axis++) begin : g_axis
    logic signed [METRIC_W-1:0] level;
    logic signed [METRIC_W-1:0] magnitude;
    logic signed [METRIC_W-1:0] fold_outer;
    logic signed [METRIC_W-1:0] fold_middle;

    assign level = (axis == 0) ? METRIC_W'(in.re) : METRIC_W'(in.im);

    always_comb begin
      magnitude = (level < 0) ? -level : level;
      for (int bit_index = 0; bit_index < AXIS_BITS; bit_index++) begin
        axis_metric[axis][bit_index] = '0;
      end
      axis_metric[axis][0] = level;
      fold_outer = '0;
      fold_middle = '0;
      case (modulation)
        MOD_16QAM: begin
          axis_metric[axis][1] = METRIC_W'(EDGE_16QAM) - magnitude;
        end
        MOD_64QAM: begin
          fold_outer = magnitude - METRIC_W'(OUTER_64QAM);
          axis_metric[axis][1] = -fold_outer;
          axis_metric[axis][2] = METRIC_W'(INNER_64QAM) - ((fold_outer < 0) ? -fold_outer : fold_outer);
        end
        MOD_256QAM: begin
          fold_outer = magnitude - METRIC_W'(OUTER_256QAM);
          axis_metric[axis][1] = -fold_outer;
          fold_middle = ((fold_outer < 0) ? -fold_outer : fold_outer) - METRIC_W'(MIDDLE_256QAM);
          axis_metric[axis][2] = -fold_middle;
          axis_metric[axis][3] = METRIC_W'(INNER_256QAM) - ((fold_middle < 0) ? -fold_middle :
              fold_middle);
        end
        default: begin
        end
      endcase
    end
  end

  // Order bits: the first half on I, the second on Q
  always_comb begin
    for (int bit_index = 0; bit_index < MAX_BPSCS; bit_index++) begin
      tone_metric[bit_index] = '0;
    end
    case (modulation)
      MOD_BPSK: begin
        tone_metric[0] = axis_metric[0][0];
      end
      MOD_QPSK: begin
        tone_metric[0] = axis_metric[0][0];
        tone_metric[1] = axis_metric[1][0];
      end
      MOD_16QAM: begin
        for (int bit_index = 0; bit_index < 2; bit_index++) begin
          tone_metric[bit_index]   = axis_metric[0][bit_index];
          tone_metric[bit_index+2] = axis_metric[1][bit_index];
        end
      end
      MOD_64QAM: begin
        for (int bit_index = 0; bit_index < 3; bit_index++) begin
          tone_metric[bit_index]   = axis_metric[0][bit_index];
          tone_metric[bit_index+3] = axis_metric[1][bit_index];
        end
      end
      default: begin
        for (int bit_index = 0; bit_index < 4; bit_index++) begin
          tone_metric[bit_index]   = axis_metric[0][bit_index];
          tone_metric[bit_index+4] = axis_metric[1][bit_index];
        end
      end
    endcase
  end

  // Register metrics and weight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      metric_valid <= 1'b0;
    end else if (unit.enable) begin
      if (unit.flush) begin
        metric_valid <= 1'b0;
      end else if (accept) begin
        metric_valid <= 1'b1;
      end else if (advance_out) begin
        metric_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (unit.enable && accept) begin
      metric <= tone_metric;
      bit_weight <= bit_weight_next;
      metric_count <= 4'(bits_per_tone(modulation));
      metric_sig_mode <= in.sig_mode;
      metric_symbol_last <= in.symbol_last;
      metric_tag <= in.tag;
      metric_ldpc <= in_ldpc;
      metric_repeat <= in_repeat;
      metric_position <= position;
    end
  end

  // Weight, round and saturate
  always_comb begin
    for (int bit_index = 0; bit_index < MAX_BPSCS; bit_index++) begin
      llr_product[bit_index] = (LLR_PRODUCT_W'(metric[bit_index]) *
                                LLR_PRODUCT_W'(signed'({1'b0, bit_weight})) +
                                LLR_PRODUCT_W'(1 << (LLR_SHIFT - 1))) >>> LLR_SHIFT;
      if (llr_product[bit_index] > LLR_PRODUCT_W'(LLR_LIMIT)) begin
        llr_value[bit_index] = LLR_W'(LLR_LIMIT);
      end else if (llr_product[bit_index] < -LLR_PRODUCT_W'(LLR_LIMIT)) begin
        llr_value[bit_index] = -LLR_W'(LLR_LIMIT);
      end else begin
        llr_value[bit_index] = LLR_W'(llr_product[bit_index]);
      end
      if (4'(bit_index) >= metric_count) begin
        llr_value[bit_index] = '0;
      end
    end
  end

  // Keep the first copy, then add the second with the pattern undone. The sum is halved with
  // rounding away from zero, so it never saturates and a sum of 1 keeps its sign.
  assign hold_copy = metric_repeat && (metric_position < POSITION_W'(BLOCK));

  always_comb begin
    logic [POSITION_W-1:0] copy_index;
    logic signed [SUM_W-1:0] first;
    logic signed [SUM_W-1:0] second;
    logic signed [SUM_W-1:0] sum;
    copy_index = metric_position - POSITION_W'(BLOCK);
    first = '0;
    second = SUM_W'(llr_value[0]);
    for (int index = 0; index < BLOCK; index++) begin
      if (copy_index == POSITION_W'(index)) begin
        first = SUM_W'(first_copy[index]);
        if (REPEAT_MASK[index]) begin
          second = -SUM_W'(llr_value[0]);
        end
      end
    end
    sum = first + second;
    combined = LLR_W'((sum + SUM_W'(sum > 0)) >>> 1);
  end

  always_ff @(posedge clk) begin
    if (unit.enable && advance_out && hold_copy) begin
      for (int index = 0; index < BLOCK; index++) begin
        if (metric_position == POSITION_W'(index)) begin
          first_copy[index] <= llr_value[0];
        end
      end
    end
  end

  // Register the tone
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (unit.enable) begin
      if (unit.flush) begin
        out_valid <= 1'b0;
      end else if (advance_out) begin
        out_valid <= !hold_copy;
      end else if (out_ready) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (unit.enable && advance_out && !hold_copy) begin
      out_llr <= llr_value;
      if (metric_repeat) begin
        out_llr[0] <= combined;
      end
      out_count <= metric_count;
      out_sig_mode <= metric_sig_mode;
      out_symbol_last <= metric_symbol_last;
      out_tag <= metric_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_ldpc <= 1'b0;
    end else if (unit.enable && advance_out && !hold_copy) begin
      out_ldpc <= metric_ldpc;
    end
  end

  // Drive both ports from the output stage
  assign out.valid = rst_n && unit.enable && out_valid && !out_ldpc;
  assign out.llr = out_llr;
  assign out.count = out_count;
  assign out.sig_mode = out_sig_mode;
  assign out.symbol_last = out_symbol_last;
  assign out.tag = out_tag;

  assign ldpc_out.valid = rst_n && unit.enable && out_valid && out_ldpc;
  assign ldpc_out.llr = out_llr;
  assign ldpc_out.count = out_count;
  assign ldpc_out.sig_mode = out_sig_mode;
  assign ldpc_out.symbol_last = out_symbol_last;
  assign ldpc_out.tag = out_tag;

  assign unit.idle = !metric_valid && !out_valid && (position == '0);

  // Only the width of the configuration is used
  logic unused_cfg;
  assign unused_cfg = ^cfg;

endmodule
