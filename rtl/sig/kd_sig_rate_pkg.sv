// Data bits per symbol, their reciprocals and LDPC constants

package kd_sig_rate_pkg;
  import kd_pkg::*;

  localparam int unsigned WIDTHS = 5;
  localparam int unsigned WIDTH_1MHZ = 4;
  localparam int unsigned MCS_REPEAT = 10;
  localparam int unsigned RATE_MCS = 16;
  localparam int unsigned STREAMS = 4;
  localparam int unsigned FULL_NDBPS_W = 14;
  localparam int unsigned RECIPROCAL_SHIFT = 26;
  localparam int unsigned RECIPROCAL_W = 24;
  localparam int unsigned FULL_NCBPS_W = 14;

  typedef logic [WIDTHS-1:0][RATE_MCS-1:0][STREAMS-1:0][FULL_NDBPS_W-1:0] ndbps_table_t;
  typedef logic [WIDTHS-1:0][RATE_MCS-1:0][STREAMS-1:0][FULL_NCBPS_W-1:0] ncbps_table_t;
  typedef logic [WIDTHS-1:0][RATE_MCS-1:0][STREAMS-1:0][RECIPROCAL_W-1:0] reciprocal_table_t;

  // Data tones at 2, 4, 8, 16 and 1 MHz, rows in kd_bw_e order
  function automatic int data_tones(int width);
    case (width)
      0: return 52;
      1: return 108;
      2: return 234;
      3: return 468;
      default: return 24;
    endcase
  endfunction

  // Coded bits per tone, rate numerator and denominator
  function automatic int mcs_bits(int mcs);
    case (mcs)
      0: return 1;
      1, 2: return 2;
      3, 4: return 4;
      5, 6, 7: return 6;
      default: return 8;
    endcase
  endfunction

  function automatic int mcs_numerator(int mcs);
    case (mcs)
      0, 1, 3: return 1;
      5: return 2;
      2, 4, 6, 8: return 3;
      default: return 5;
    endcase
  endfunction

  function automatic int mcs_denominator(int mcs);
    case (mcs)
      0, 1, 3: return 2;
      5: return 3;
      2, 4, 6, 8: return 4;
      default: return 6;
    endcase
  endfunction

  // Zero marks a reserved MCS, or a width, MCS and stream count whose N_DBPS is not an integer
  function automatic int n_dbps_entry(int width, int mcs, int streams);
    int coded;
    if (width == WIDTH_1MHZ && mcs == MCS_REPEAT) return 6 * streams;
    if (mcs > 9) return 0;
    coded = data_tones(width) * mcs_bits(mcs) * streams * mcs_numerator(mcs);
    if (coded % mcs_denominator(mcs) != 0) return 0;
    return coded / mcs_denominator(mcs);
  endfunction

  function automatic ndbps_table_t build_n_dbps();
    ndbps_table_t table_out;
    for (int w = 0; w < WIDTHS; w++) begin
      for (int m = 0; m < RATE_MCS; m++) begin
        for (int s = 0; s < STREAMS; s++) begin
          table_out[w][m][s] = FULL_NDBPS_W'(n_dbps_entry(w, m, s + 1));
        end
      end
    end
    return table_out;
  endfunction

  // Reciprocal rounded down, so the quotient estimate is low by at most one
  function automatic reciprocal_table_t build_reciprocal();
    reciprocal_table_t table_out;
    int n_dbps;
    for (int w = 0; w < WIDTHS; w++) begin
      for (int m = 0; m < RATE_MCS; m++) begin
        for (int s = 0; s < STREAMS; s++) begin
          n_dbps = n_dbps_entry(w, m, s + 1);
          table_out[w][m][s] = (n_dbps == 0) ? '0 :
              RECIPROCAL_W'((64'(1) << RECIPROCAL_SHIFT) / 64'(n_dbps));
        end
      end
    end
    return table_out;
  endfunction

  // Coded bits per symbol, 0 for a reserved MCS. MCS 10 gives the bits before the repetition,
  // which is what the LDPC layout takes.
  function automatic ncbps_table_t build_n_cbps();
    ncbps_table_t table_out;
    for (int w = 0; w < WIDTHS; w++) begin
      for (int m = 0; m < RATE_MCS; m++) begin
        for (int s = 0; s < STREAMS; s++) begin
          if (w == WIDTH_1MHZ && m == MCS_REPEAT) begin
            table_out[w][m][s] = FULL_NCBPS_W'(12 * (s + 1));
          end else begin
            table_out[w][m][s] = (m > 9) ? '0 : FULL_NCBPS_W'(data_tones(w) * mcs_bits(m) * (s + 1));
          end
        end
      end
    end
    return table_out;
  endfunction

  localparam ndbps_table_t N_DBPS_TABLE = build_n_dbps();
  localparam reciprocal_table_t RECIPROCAL_TABLE = build_reciprocal();
  localparam ncbps_table_t N_CBPS_TABLE = build_n_cbps();

  // LDPC codeword sizes by length and rate
  localparam int unsigned LDPC_RATES = 4;
  localparam int unsigned LDPC_LENGTHS = 1 << $bits(kd_ldpc_len_e);
  localparam int unsigned LDPC_COUNT_W = 12;
  localparam int unsigned LDPC_CW_RECIPROCAL_SHIFT = 24;
  localparam int unsigned LDPC_CW_RECIPROCAL_W = 15;

  typedef logic [LDPC_LENGTHS-1:0][LDPC_RATES-1:0][LDPC_COUNT_W-1:0] ldpc_size_table_t;
  typedef logic [LDPC_RATES-1:0][LDPC_COUNT_W-1:0] ldpc_rate_table_t;
  typedef logic [LDPC_RATES-1:0][LDPC_CW_RECIPROCAL_W-1:0] ldpc_reciprocal_table_t;

  function automatic int ldpc_rate_numerator(int rate);
    case (rate)
      0: return 1;
      1: return 2;
      2: return 3;
      default: return 5;
    endcase
  endfunction

  function automatic int ldpc_rate_denominator(int rate);
    case (rate)
      0: return 2;
      1: return 3;
      2: return 4;
      default: return 6;
    endcase
  endfunction

  // The unused length code reads as 1944, like ldpc_length_value
  function automatic int ldpc_length_bits(int length);
    return (length > 2) ? 1944 : 648 * (length + 1);
  endfunction

  // Information bits of one codeword
  function automatic ldpc_size_table_t build_ldpc_info();
    ldpc_size_table_t table_out;
    for (int l = 0; l < LDPC_LENGTHS; l++) begin
      for (int r = 0; r < LDPC_RATES; r++) begin
        table_out[l][r] =
            LDPC_COUNT_W'(ldpc_length_bits(l) * ldpc_rate_numerator(r) / ldpc_rate_denominator(r));
      end
    end
    return table_out;
  endfunction

  // X (1 - R) for the length selection, exact at every rate for X = 912, 1464 and 2916
  function automatic ldpc_rate_table_t build_ldpc_margin(int bits);
    ldpc_rate_table_t table_out;
    int parity_share;
    for (int r = 0; r < LDPC_RATES; r++) begin
      parity_share = ldpc_rate_denominator(r) - ldpc_rate_numerator(r);
      table_out[r] = LDPC_COUNT_W'(bits * parity_share / ldpc_rate_denominator(r));
    end
    return table_out;
  endfunction

  // Reciprocal of the information bits of a 1944-bit codeword, rounded down, so the codeword
  // count estimate of a payload below 2^24 bits is low by at most one
  function automatic ldpc_reciprocal_table_t build_ldpc_reciprocal();
    ldpc_reciprocal_table_t table_out;
    int info;
    for (int r = 0; r < LDPC_RATES; r++) begin
      info = 1944 * ldpc_rate_numerator(r) / ldpc_rate_denominator(r);
      table_out[r] = LDPC_CW_RECIPROCAL_W'((64'(1) << LDPC_CW_RECIPROCAL_SHIFT) / 64'(info));
    end
    return table_out;
  endfunction

  function automatic logic [LDPC_COUNT_W-1:0] ldpc_length_value(kd_ldpc_len_e length);
    case (length)
      LDPC_648:  return LDPC_COUNT_W'(648);
      LDPC_1296: return LDPC_COUNT_W'(1296);
      default:   return LDPC_COUNT_W'(1944);
    endcase
  endfunction

  localparam ldpc_size_table_t LDPC_INFO_TABLE = build_ldpc_info();
  localparam ldpc_rate_table_t LDPC_MARGIN_648 = build_ldpc_margin(912);
  localparam ldpc_rate_table_t LDPC_MARGIN_1296 = build_ldpc_margin(1464);
  localparam ldpc_rate_table_t LDPC_MARGIN_2592 = build_ldpc_margin(2916);
  localparam ldpc_reciprocal_table_t LDPC_CW_RECIPROCAL = build_ldpc_reciprocal();

endpackage
