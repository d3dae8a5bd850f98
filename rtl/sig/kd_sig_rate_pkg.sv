// Data bits per symbol and their reciprocals

package kd_sig_rate_pkg;

  localparam int unsigned WIDTHS = 4;
  localparam int unsigned RATE_MCS = 16;
  localparam int unsigned STREAMS = 4;
  localparam int unsigned FULL_NDBPS_W = 14;
  localparam int unsigned RECIPROCAL_SHIFT = 26;
  localparam int unsigned RECIPROCAL_W = 22;

  typedef logic [WIDTHS-1:0][RATE_MCS-1:0][STREAMS-1:0][FULL_NDBPS_W-1:0] ndbps_table_t;
  typedef logic [WIDTHS-1:0][RATE_MCS-1:0][STREAMS-1:0][RECIPROCAL_W-1:0] reciprocal_table_t;

  // Data tones at 2, 4, 8 and 16 MHz
  function automatic int data_tones(int width);
    case (width)
      0: return 52;
      1: return 108;
      2: return 234;
      default: return 468;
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

  localparam ndbps_table_t N_DBPS_TABLE = build_n_dbps();
  localparam reciprocal_table_t RECIPROCAL_TABLE = build_reciprocal();

endpackage
