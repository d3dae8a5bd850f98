// SIG parser and PPDU end

module kd_sig
  import kd_pkg::*;
#(
    parameter kd_bw_e MAX_BW = BW_8MHZ,
    parameter int unsigned MAX_MCS = 9
) (
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    input kd_cfg_t cfg,
    kd_table_if.sig tables,
    kd_det_if.sink detection,
    kd_sto_if.dst timing_offset,
    kd_eq_status_if.sink eq_status,
    kd_bit_if.dst bits,
    kd_sig_if.sig result,
    kd_event_if.src event_out
);

  localparam int unsigned BIT_COUNT_W = $clog2(SIG_BITS + 1);
  localparam int unsigned FIELD_W = 9;
  localparam int unsigned CRC_W = 8;
  localparam int unsigned NUMERATOR_W = 13;
  localparam int unsigned PRODUCT_W = NUMERATOR_W + kd_sig_rate_pkg::RECIPROCAL_W;
  localparam int unsigned QUOTIENT_W = NSYM_W;
  localparam int unsigned FULL_NDBPS_W = kd_sig_rate_pkg::FULL_NDBPS_W;
  localparam int unsigned UNITS_W = 14;
  localparam int unsigned PIPE_STAGES = 5;

  // Durations in eighths of T_u (half a short guard interval)
  localparam int unsigned UNITS_LTF1 = 20;
  localparam int unsigned UNITS_SIG = 20;
  localparam int unsigned UNITS_LTF1_1MHZ = 40;
  localparam int unsigned UNITS_SIG_1MHZ = 60;
  localparam int unsigned UNITS_SYMBOL = 10;
  localparam int unsigned UNITS_SHORT_SYMBOL = 9;
  localparam int unsigned UNITS_PER_TU_LOG2 = 3;

  typedef logic [FIELD_W-1:0] field_t;

  // Width of the PPDU
  logic narrow;
  logic [BIT_COUNT_W-1:0] sig_length;
  kd_fmt_e format_now;
  logic [2:0] rate_width;

  // Collection state
  logic [SIG_BITS-1:0] sig_bits;
  logic [BIT_COUNT_W-1:0] bit_count;
  logic [CRC_W-1:0] crc_register;
  logic collected;
  logic format_seen;
  kd_fmt_e format_latched;
  logic stf_seen;
  logic [INDEX_W-1:0] stf_end;
  logic offset_seen;
  logic signed [STO_W-1:0] offset;
  logic [TAG_W-1:0] offset_tag;
  logic offset_own;

  // Pipeline
  logic [PIPE_STAGES-1:0] stage_valid;
  logic parse_start;
  logic result_pending;
  logic publish;

  // Stage 1: fields and CRC
  kd_sig_fields_t fields_1;
  logic crc_ok_1;

  // Stage 2: checks and table lookups
  kd_sig_fields_t fields_2;
  logic crc_ok_2;
  logic supported_2;
  logic id_match_2;
  logic end_valid_2;
  logic [FULL_NDBPS_W-1:0] n_dbps_2;
  logic [kd_sig_rate_pkg::FULL_NCBPS_W-1:0] n_cbps_2;
  logic [kd_sig_rate_pkg::RECIPROCAL_W-1:0] reciprocal_2;
  logic [NUMERATOR_W-1:0] numerator_2;
  logic [2:0] n_ltf_2;

  // Stage 3 and 4: quotient estimate and remainder
  logic [PRODUCT_W-1:0] product_3;
  logic [QUOTIENT_W-1:0] quotient_4;
  logic [NUMERATOR_W:0] remainder_4;

  // Stage 5: symbol count
  logic [NSYM_W-1:0] n_sym_5;
  logic [NSYM_W-1:0] n_sym_init_5;

  // Stage 6: durations and data bits
  logic [UNITS_W-1:0] preamble_units_6;
  logic [UNITS_W-1:0] total_units_6;
  logic [DATA_BITS_W-1:0] n_data_bits_6;

  // LDPC codeword layout
  logic ldpc_done;
  logic ldpc_idle;
  kd_ldpc_params_t ldpc_params;

  // The 1 MHz format follows from the width, with its own SIG length and layout
  assign narrow = (cfg.bw == BW_1MHZ);
  assign sig_length = narrow ? BIT_COUNT_W'(SIG_1M_BITS) : BIT_COUNT_W'(SIG_BITS);
  assign format_now = narrow ? FMT_1M : format_latched;
  assign rate_width = narrow ? 3'(BW_1MHZ) : 3'(fields_1.bw);

  // Latch the STF end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stf_seen <= 1'b0;
      stf_end  <= '0;
    end else if (unit.enable) begin
      if (unit.flush || publish) begin
        stf_seen <= 1'b0;
      end else if (detection.detect) begin
        stf_seen <= 1'b1;
        stf_end  <= detection.stf_end;
      end else if (!stf_seen && bits.valid && bits.sig_mode && bit_count == '0) begin
        // The detector holds its report until the next listen, so a SIG that
        // starts without a seen detection takes the STF end from the port.
        stf_seen <= 1'b1;
        stf_end  <= detection.stf_end;
      end
    end
  end

  // Latch the timing offset with its tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_seen <= 1'b0;
      offset <= '0;
      offset_tag <= '0;
    end else if (unit.enable) begin
      if (unit.flush || detection.detect) begin
        offset_seen <= 1'b0;
      end else if (timing_offset.valid && timing_offset.tag == unit.tag) begin
        offset_seen <= 1'b1;
        offset <= timing_offset.offset;
        offset_tag <= timing_offset.tag;
      end else if (publish) begin
        offset_seen <= 1'b0;
      end
    end
  end

  assign offset_own = offset_seen && offset_tag == unit.tag;

  // Latch the format from the rotation test
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      format_seen <= 1'b0;
      format_latched <= FMT_SHORT;
    end else if (unit.enable) begin
      if (unit.flush || parse_start) begin
        format_seen <= 1'b0;
      end else if (eq_status.format_valid) begin
        format_seen <= 1'b1;
        format_latched <= eq_status.format;
      end
    end
  end

  // Collect the SIG bits and run the CRC
  always_ff @(posedge clk) begin
    logic [BIT_COUNT_W-1:0] position;
    logic [CRC_W-1:0] register;
    if (!rst_n) begin
      bit_count <= '0;
      collected <= 1'b0;
      crc_register <= '0;
    end else if (unit.enable) begin
      if (unit.flush || parse_start) begin
        bit_count <= '0;
        collected <= 1'b0;
      end else if (bits.valid && bits.sig_mode && !collected) begin
        position = bit_count;
        register = (bit_count == '0) ? tables.crc.init : crc_register;
        for (int k = 0; k < MAX_BITS_PER_BEAT; k++) begin
          if (k < int'(bits.count) && position < sig_length) begin
            if (position < BIT_COUNT_W'(tables.crc.covered_bits)) begin
              register = crc_step(register, bits.bits[k], tables.crc.polynomial);
            end
            position = position + 1'b1;
          end
        end
        bit_count <= position;
        crc_register <= register;
        collected <= bits.last || position == sig_length;
      end
    end
  end

  // Store the SIG bits
  always_ff @(posedge clk) begin
    if (unit.enable && bits.valid && bits.sig_mode && !collected) begin
      for (int k = 0; k < MAX_BITS_PER_BEAT; k++) begin
        if (k < int'(bits.count) && int'(bit_count) + k < int'(sig_length)) begin
          sig_bits[int'(bit_count)+k] <= bits.bits[k];
        end
      end
    end
  end

  assign parse_start = collected && (format_seen || narrow);

  // Stage 1: extract the fields
  always_ff @(posedge clk) begin
    kd_field_pos_t layout[SIG_FIELDS];
    logic [CRC_W-1:0] crc_result;
    logic [FIELD_W-1:0] crc_received;
    logic [FIELD_W-1:0] crc_expected;
    if (unit.enable && parse_start) begin
      layout = tables.sig_layout[format_now];
      fields_1.fmt <= format_now;
      fields_1.mu <= field_value(sig_bits, layout[FIELD_MU_SU]) != '0;
      fields_1.stbc <= field_value(sig_bits, layout[FIELD_STBC]) != '0;
      fields_1.uplink <= field_value(sig_bits, layout[FIELD_UPLINK]) != '0;
      fields_1.bw <= 2'(field_value(sig_bits, layout[FIELD_BW]));
      fields_1.nsts <= 2'(field_value(sig_bits, layout[FIELD_NSTS]));
      fields_1.id <= ID_W'(field_value(sig_bits, layout[FIELD_ID]));
      fields_1.sgi <= field_value(sig_bits, layout[FIELD_SGI]) != '0;
      fields_1.coding <= field_value(sig_bits, layout[FIELD_CODING]) != '0;
      fields_1.ldpc_extra <= field_value(sig_bits, layout[FIELD_LDPC_EXTRA]) != '0;
      fields_1.mcs <= MCS_W'(field_value(sig_bits, layout[FIELD_MCS]));
      fields_1.smoothing <= field_value(sig_bits, layout[FIELD_SMOOTHING]) != '0;
      fields_1.aggregation <= field_value(sig_bits, layout[FIELD_AGGREGATION]) != '0;
      fields_1.length <= LENGTH_W'(field_value(sig_bits, layout[FIELD_LENGTH]));
      fields_1.response <= 2'(field_value(sig_bits, layout[FIELD_RESPONSE]));
      fields_1.traveling <= field_value(sig_bits, layout[FIELD_TRAVELING]) != '0;
      fields_1.ndp <= field_value(sig_bits, layout[FIELD_NDP]) != '0;

      // Compare the CRC field, result bit 7 first in air
      crc_result   = crc_register ^ tables.crc.xor_out;
      crc_received = field_value(sig_bits, layout[FIELD_CRC]);
      for (int i = 0; i < FIELD_W; i++) begin
        crc_expected[i] = (i < CRC_W) ? crc_result[CRC_W-1-i] : 1'b0;
      end
      crc_ok_1 <= ((crc_received ^ crc_expected) & field_mask(
          layout[FIELD_CRC].width
      )) == '0 && bit_count == sig_length;
    end
  end

  // Stage 2: support, filter and rate lookup
  always_ff @(posedge clk) begin
    logic [1:0] n_ss_index;
    logic odd_stbc;
    logic [FULL_NDBPS_W-1:0] n_dbps;
    logic pair_match0;
    logic pair_match1;
    logic ldpc_allowed;
    logic bcc_allowed;
    logic width_ok;
    logic mcs_ok;
    if (unit.enable && stage_valid[0]) begin
      n_ss_index = fields_1.stbc ? {1'b0, fields_1.nsts[1]} : fields_1.nsts;
      odd_stbc = fields_1.stbc && !fields_1.nsts[0];
      n_dbps = odd_stbc ? '0 : kd_sig_rate_pkg::N_DBPS_TABLE[rate_width][fields_1.mcs][n_ss_index];

      // A 1 MHz SIG has no bandwidth field, and MCS 10 exists there in both builds
      width_ok = narrow || (kd_bw_e'(fields_1.bw) == cfg.bw && kd_bw_e'(fields_1.bw) <= MAX_BW);
      mcs_ok = 32'(fields_1.mcs) <= MAX_MCS || (narrow && fields_1.mcs == 4'd10);

      // Take LDPC only when enabled and the SIG leaves at least one data symbol to map
      ldpc_allowed = cfg.ldpc_enable && (fields_1.aggregation ?
          fields_1.length > LENGTH_W'(fields_1.ldpc_extra) : fields_1.length != '0);

      // Take aggregated BCC only when the data field leaves a bit after the tail. N_DBPS is at
      // least the tail length, so only LENGTH 0, or LENGTH 1 with N_DBPS equal to it, leaves none.
      bcc_allowed = !fields_1.aggregation || fields_1.length > LENGTH_W'(1) ||
          (fields_1.length != '0 && n_dbps > FULL_NDBPS_W'(TAIL_BITS));

      pair_match0 = cfg.match_enable0 && fields_1.id == cfg.match_id0
          && fields_1.uplink == cfg.match_uplink0;
      pair_match1 = cfg.match_enable1 && fields_1.id == cfg.match_id1
          && fields_1.uplink == cfg.match_uplink1;

      fields_2 <= fields_1;
      crc_ok_2 <= crc_ok_1;
      end_valid_2 <= crc_ok_1 && n_dbps != '0;
      supported_2 <= crc_ok_1 && n_dbps != '0 && (fields_1.coding ? ldpc_allowed : bcc_allowed)
          && !fields_1.mu && !fields_1.stbc && fields_1.nsts == '0 && !fields_1.ndp && width_ok
          && mcs_ok;

      // A 1 MHz SIG carries no ID, so it passes the ID filter
      id_match_2 <= !cfg.id_filter_enable || narrow || pair_match0 || pair_match1;
      n_dbps_2 <= n_dbps;
      n_cbps_2 <= kd_sig_rate_pkg::N_CBPS_TABLE[rate_width][fields_1.mcs][n_ss_index];
      reciprocal_2 <= kd_sig_rate_pkg::RECIPROCAL_TABLE[rate_width][fields_1.mcs][n_ss_index];
      numerator_2 <= NUMERATOR_W'(SERVICE_BITS) + {fields_1.length, 3'b000}
          + (fields_1.coding ? NUMERATOR_W'(0) : NUMERATOR_W'(TAIL_BITS));
      n_ltf_2 <= (fields_1.nsts == 2'd0) ? 3'd1 : (fields_1.nsts == 2'd1) ? 3'd2 : 3'd4;
    end
  end

  // Stage 3: quotient estimate from the reciprocal
  always_ff @(posedge clk) begin
    if (unit.enable && stage_valid[1]) begin
      product_3 <= PRODUCT_W'(numerator_2) * PRODUCT_W'(reciprocal_2);
    end
  end

  // Stage 4: remainder of the estimate
  always_ff @(posedge clk) begin
    logic [QUOTIENT_W-1:0] estimate;
    logic [ NUMERATOR_W:0] back;
    if (unit.enable && stage_valid[2]) begin
      estimate = QUOTIENT_W'(product_3 >> kd_sig_rate_pkg::RECIPROCAL_SHIFT);
      back = (NUMERATOR_W + 1)'((NUMERATOR_W + FULL_NDBPS_W)'(estimate)
          * (NUMERATOR_W + FULL_NDBPS_W)'(n_dbps_2));
      quotient_4  <= estimate;
      remainder_4 <= (NUMERATOR_W + 1)'(numerator_2) - back;
    end
  end

  // Stage 5: correct, round up and apply the coding rules
  always_ff @(posedge clk) begin
    logic [QUOTIENT_W-1:0] quotient;
    logic [NUMERATOR_W:0] remainder;
    logic [NSYM_W-1:0] n_sym;
    if (unit.enable && stage_valid[3]) begin
      quotient  = quotient_4;
      remainder = remainder_4;
      if (remainder >= (NUMERATOR_W + 1)'(n_dbps_2)) begin
        quotient  = quotient + 1'b1;
        remainder = remainder - (NUMERATOR_W + 1)'(n_dbps_2);
      end
      n_sym = NSYM_W'(quotient) + NSYM_W'(remainder != '0);
      if (fields_2.aggregation) begin
        n_sym_init_5 <= (fields_2.length > LENGTH_W'(fields_2.ldpc_extra)) ?
            NSYM_W'(fields_2.length) - NSYM_W'(fields_2.ldpc_extra) : '0;
      end else begin
        n_sym_init_5 <= n_sym;
      end
      if (fields_2.stbc) begin
        n_sym = n_sym + NSYM_W'(n_sym[0]);
      end
      if (fields_2.coding && fields_2.ldpc_extra) begin
        n_sym = n_sym + (fields_2.stbc ? NSYM_W'(2) : NSYM_W'(1));
      end
      if (fields_2.aggregation) begin
        n_sym = NSYM_W'(fields_2.length);
      end
      if (fields_2.ndp) begin
        n_sym = '0;
      end
      n_sym_5 <= n_sym;
    end
  end

  // Stage 6: preamble and data durations
  always_ff @(posedge clk) begin
    logic [UNITS_W-1:0] preamble;
    logic [UNITS_W-1:0] data;
    logic [UNITS_W-1:0] later_symbols;
    logic [DATA_BITS_W-1:0] aggregate_bits;
    logic [DATA_BITS_W-1:0] symbol_bits;
    if (unit.enable && stage_valid[4]) begin
      preamble = UNITS_W'(UNITS_LTF1 + UNITS_SIG);
      if (fields_2.fmt == FMT_1M) begin
        preamble = UNITS_W'(UNITS_LTF1_1MHZ + UNITS_SIG_1MHZ) +
            UNITS_W'(UNITS_SYMBOL) * (UNITS_W'(n_ltf_2) - UNITS_W'(1));
      end else if (fields_2.fmt == FMT_LONG) begin
        preamble = preamble + UNITS_W'(UNITS_SYMBOL) * (UNITS_W'(n_ltf_2) + UNITS_W'(2));
      end else begin
        preamble = preamble + UNITS_W'(UNITS_SYMBOL) * (UNITS_W'(n_ltf_2) - UNITS_W'(1));
      end
      later_symbols = UNITS_W'(n_sym_5) - UNITS_W'(1);
      if (n_sym_5 == '0) begin
        data = '0;
      end else if (fields_2.sgi) begin
        data = UNITS_W'(UNITS_SYMBOL) + UNITS_W'(UNITS_SHORT_SYMBOL) * later_symbols;
      end else begin
        data = UNITS_W'(UNITS_SYMBOL) + UNITS_W'(UNITS_SYMBOL) * later_symbols;
      end
      preamble_units_6 <= preamble;
      total_units_6 <= preamble + data;

      // Stop at 0 for a data field shorter than the tail, which is unsupported
      symbol_bits = DATA_BITS_W'(n_sym_5) * DATA_BITS_W'(n_dbps_2);
      aggregate_bits = (symbol_bits > DATA_BITS_W'(TAIL_BITS)) ?
          symbol_bits - DATA_BITS_W'(TAIL_BITS) : '0;
      n_data_bits_6 <= fields_2.aggregation ? aggregate_bits :
          DATA_BITS_W'(SERVICE_BITS) + DATA_BITS_W'({fields_2.length, 3'b000});
    end
  end

  // Advance the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (unit.enable) begin
      if (unit.flush) begin
        stage_valid <= '0;
      end else begin
        stage_valid <= {stage_valid[PIPE_STAGES-2:0], parse_start};
      end
    end
  end

  // Compute the LDPC codeword layout of every SIG, used only for LDPC PPDUs
  kd_sig_ldpc u_ldpc (
      .clk(clk),
      .rst_n(rst_n),
      .enable(unit.enable),
      .flush(unit.flush),
      .start(stage_valid[PIPE_STAGES-1]),
      .rate(mcs_rate(fields_2.mcs)),
      .ldpc_extra(fields_2.ldpc_extra),
      .n_sym_init(n_sym_init_5),
      .n_dbps(n_dbps_2),
      .n_cbps(n_cbps_2),
      .done(ldpc_done),
      .idle(ldpc_idle),
      .params(ldpc_params)
  );

  // Hold the result until the layout is ready
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_pending <= 1'b0;
    end else if (unit.enable) begin
      if (unit.flush || publish) begin
        result_pending <= 1'b0;
      end else if (stage_valid[PIPE_STAGES-1]) begin
        result_pending <= 1'b1;
      end
    end
  end

  assign publish = unit.enable && result_pending && ldpc_done;

  // Publish the result and the context
  always_ff @(posedge clk) begin
    // The pulses drop even with the enable low, so a stalled unit never repeats them
    if (!rst_n) begin
      result.done <= 1'b0;
      event_out.valid <= 1'b0;
    end else begin
      result.done <= publish && !unit.flush;
      event_out.valid <= publish && !unit.flush && !(crc_ok_2 && supported_2 && id_match_2);
    end
  end

  always_ff @(posedge clk) begin
    int unsigned shift;
    logic [INDEX_W-1:0] start;
    if (publish) begin
      shift = fft_log2(cfg.bw) - UNITS_PER_TU_LOG2;
      start = offset_own ? stf_end + INDEX_W'(offset) : stf_end;
      result.crc_ok <= crc_ok_2;
      result.supported <= supported_2;
      result.id_match <= id_match_2;
      result.end_valid <= end_valid_2;
      result.end_index <= start + (INDEX_W'(total_units_6) << shift);
      result.data_start <= start + (INDEX_W'(preamble_units_6) << shift);
      result.fields <= fields_2;

      result.ctx.tag <= unit.tag;
      result.ctx.fmt <= fields_2.fmt;
      result.ctx.bw <= (fields_2.fmt == FMT_1M) ? BW_1MHZ : kd_bw_e'(fields_2.bw);
      result.ctx.mcs <= fields_2.mcs;
      result.ctx.modulation <= mcs_modulation(fields_2.mcs);
      result.ctx.rate <= mcs_rate(fields_2.mcs);
      result.ctx.sgi <= fields_2.sgi;
      result.ctx.aggregation <= fields_2.aggregation;
      result.ctx.length <= fields_2.length;
      result.ctx.smoothing <= fields_2.smoothing;
      result.ctx.traveling <= fields_2.traveling;
      result.ctx.n_sym <= n_sym_5;
      result.ctx.n_dbps <= NDBPS_W'(n_dbps_2);
      result.ctx.n_data_bits <= fields_2.coding ? ldpc_params.n_pld : n_data_bits_6;
      result.ctx.ldpc <= fields_2.coding;
      result.ctx.ldpc_params <= fields_2.coding ? ldpc_params : '0;

      event_out.tag <= unit.tag;
      if (!crc_ok_2) begin
        event_out.event_code <= EV_SIG_CRC;
      end else if (!supported_2) begin
        event_out.event_code <= EV_UNSUPPORTED;
      end else begin
        event_out.event_code <= EV_ID_FILTER;
      end
    end
  end

  // Only some configuration fields matter here
  logic unused_cfg;
  assign unused_cfg = ^cfg;

  assign unit.idle = bit_count == '0 && !collected && stage_valid == '0 && !result_pending
      && ldpc_idle;

  // One step of the table-driven CRC
  function automatic logic [CRC_W-1:0] crc_step(logic [CRC_W-1:0] register, logic bit_in,
                                                logic [CRC_W-1:0] polynomial);
    logic feedback;
    feedback = bit_in ^ register[CRC_W-1];
    return {register[CRC_W-2:0], 1'b0} ^ (feedback ? polynomial : '0);
  endfunction

  function automatic field_t field_mask(logic [3:0] width);
    field_t mask;
    for (int i = 0; i < FIELD_W; i++) begin
      mask[i] = i < int'(width);
    end
    return mask;
  endfunction

  function automatic field_t field_value(logic [SIG_BITS-1:0] sig, kd_field_pos_t position);
    field_t shifted;
    shifted = FIELD_W'(sig >> position.offset);
    return shifted & field_mask(position.width);
  endfunction

endmodule
