// Cover points of the top-level test plan

module tb_cover
  import kd_pkg::*;
  import kd_tb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   rx_end,
    input logic [            2:0] rx_end_reason,
    input logic [            1:0] rxv_format,
    input logic [            1:0] rxv_bw,
    input logic [      MCS_W-1:0] rxv_mcs,
    input logic                   rxv_short_gi,
    input logic                   tvalid,
    input logic                   tready,
    input logic                   tlast,
    input logic [    TUSER_W-1:0] tuser,
    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic [ APB_ADDR_W-1:0] paddr,
    input logic                   pready,
    input logic                   pslverr
);

  // Sampled values
  int mode;
  bit long_format;
  bit short_gi;
  int reason;
  int subframe_slot;
  int stall_cycles;
  int beat_position;
  int register_word;
  int front_state;
  int back_state;
  overflow_e overflow_case;
  bit pattern_wrap;
  bit polarity_wrap;

  // Width and MCS of each build, as bandwidth code x 10 + MCS. 2 MHz MCS 9 does not exist.
`ifdef KD_BUILD_STA
  covergroup cg_sta_modes;
    option.per_instance = 1;
    width_mcs: coverpoint mode {
      bins w2_mcs[] = {[0 : 7]};
      bins w4_mcs[] = {[10 : 17]};
    }
    format: coverpoint long_format {bins short_format = {0}; bins long_format = {1};}
    guard: coverpoint short_gi {bins normal_gi = {0}; bins short_gi = {1};}
    modes: cross width_mcs, format, guard;
  endgroup
  cg_sta_modes modes = new();
`else
  covergroup cg_ap_modes;
    option.per_instance = 1;
    width_mcs: coverpoint mode {
      bins w2_mcs[] = {[0 : 8]};
      bins w4_mcs[] = {[10 : 19]};
      bins w8_mcs[] = {[20 : 29]};
    }
    format: coverpoint long_format {bins short_format = {0}; bins long_format = {1};}
    guard: coverpoint short_gi {bins normal_gi = {0}; bins short_gi = {1};}
    modes: cross width_mcs, format, guard;
  endgroup
  cg_ap_modes modes = new();
`endif

  covergroup cg_ends;
    option.per_instance = 1;
    reasons: coverpoint reason {
      bins good = {REASON_GOOD};
      bins sig_crc = {REASON_SIG_CRC};
      bins unsupported = {REASON_UNSUPPORTED};
      bins filtered = {REASON_FILTERED};
      bins carrier_lost = {REASON_CARRIER_LOST};
      bins overflow = {REASON_OVERFLOW};
    }
  endgroup
  cg_ends ends = new();

  covergroup cg_subframes;
    option.per_instance = 1;
    subframes: coverpoint subframe_slot {
      bins unaggregated = {0};
      bins subframe_0 = {1};
      bins subframe_1 = {2};
      bins subframe_2 = {3};
      bins subframe_3_on = {4};
    }
  endgroup
  cg_subframes subframes = new();

  covergroup cg_stalls;
    option.per_instance = 1;
    length: coverpoint stall_cycles {
      bins one = {1};
      bins few = {[2 : 15]};
      bins many = {[16 : 255]};
      bins held = {[256 : $]};
    }
    burst: coverpoint stall_cycles {
      bins one = {1};
      bins few = {[2 : 15]};
      bins many = {[16 : $]};
    }
    position: coverpoint beat_position {bins first = {0}; bins middle = {1}; bins last = {2};}
    burst_position: cross burst, position;
  endgroup
  cg_stalls stalls = new();

  // Register words: BUILD 0 to SAMPLE_COUNT 18, DUTY 32 to 43, EVENT 48 to 54
  covergroup cg_writes;
    option.per_instance = 1;
    written: coverpoint register_word {
      bins ctrl = {1};
      bins chan = {2};
      bins id_match0 = {3};
      bins id_match1 = {4};
      bins mac_lo = {5};
      bins mac_hi = {6};
      bins det_cfg = {7};
      bins agc_cfg = {8};
      bins carrier_cfg = {9};
      bins irq_enable = {11};
      bins irq_status = {12};
      bins err_status = {16};
      bins count_clear = {17};
    }
  endgroup
  cg_writes writes = new();

  covergroup cg_read_back;
    option.per_instance = 1;
    read_back: coverpoint register_word {
      bins ctrl = {1};
      bins chan = {2};
      bins id_match0 = {3};
      bins id_match1 = {4};
      bins mac_lo = {5};
      bins mac_hi = {6};
      bins det_cfg = {7};
      bins agc_cfg = {8};
      bins carrier_cfg = {9};
      bins irq_enable = {11};
      bins irq_status = {12};
      bins err_status = {16};
      bins count_clear = {17};
    }
  endgroup
  cg_read_back read_back = new();

  covergroup cg_reads;
    option.per_instance = 1;
    read: coverpoint register_word {
      bins build = {0};
      bins status = {10};
      bins rxv0 = {13};
      bins rxv1 = {14};
      bins rxv2 = {15};
      bins sample_count = {18};
      bins duty[] = {[32 : 43]};
      bins event_count[] = {[48 : 54]};
    }
  endgroup
  cg_reads reads = new();

  covergroup cg_resets;
    option.per_instance = 1;
    front: coverpoint front_state {
      bins listen = {0};
      bins preamble = {1};
      bins data = {2};
      bins sleep = {3};
    }
    back: coverpoint back_state {bins idle = {0}; bins run = {1}; bins drain = {2};}
  endgroup
  cg_resets resets = new();

  covergroup cg_overflows;
    option.per_instance = 1;
    cases: coverpoint overflow_case {
      bins first_word = {OVERFLOW_FIRST_WORD};
      bins mid_mpdu = {OVERFLOW_MID_MPDU};
      bins at_close = {OVERFLOW_AT_CLOSE};
      bins four_bytes = {OVERFLOW_FOUR_BYTES};
      bins full_start = {OVERFLOW_FULL_START};
    }
  endgroup
  cg_overflows overflows = new();

  covergroup cg_pilots;
    option.per_instance = 1;
    pattern: coverpoint pattern_wrap {bins wrapped = {1};}
    polarity: coverpoint polarity_wrap {bins wrapped = {1};}
  endgroup
  cg_pilots pilots = new();

  // Every rx_end, and the mode of every good PPDU
  always @(posedge clk) begin
    if (rst_n === 1'b1 && rx_end === 1'b1 && !$isunknown(rx_end_reason)) begin
      reason = int'(rx_end_reason);
      ends.sample();
      // S1G_1M has no group here yet, and its rxv_bw of 0 would count as 2 MHz
      if (reason == REASON_GOOD && !$isunknown({rxv_bw, rxv_mcs, rxv_format, rxv_short_gi})
          && rxv_format != 2'd2) begin
        mode = 10 * int'(rxv_bw) + int'(rxv_mcs);
        long_format = rxv_format == 2'd1;
        short_gi = rxv_short_gi;
        modes.sample();
      end
    end
  end

  // Subframe of every MPDU and every stall on the stream
  bit in_mpdu;
  int stalled;
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      in_mpdu = 1'b0;
      stalled = 0;
    end else if (tvalid === 1'b1) begin
      if (tready !== 1'b1) begin
        stalled++;
      end else begin
        if (!in_mpdu) begin
          subframe_slot = (tuser[TUSER_AGGREGATED] === 1'b1)
              ? 1 + ((tuser[TUSER_SUBFRAME_LSB+:SUBFRAME_W] > 3) ? 3 : int'(tuser[TUSER_SUBFRAME_LSB+:SUBFRAME_W]))
              : 0;
          subframes.sample();
        end
        if (stalled > 0) begin
          stall_cycles = stalled;
          beat_position = !in_mpdu ? 0 : (tlast === 1'b1) ? 2 : 1;
          stalls.sample();
        end
        stalled = 0;
        in_mpdu = (tlast !== 1'b1);
      end
    end
  end

  // Register transfers, and read-back of a register written since reset
  bit written_since_reset[64];
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      foreach (written_since_reset[word]) written_since_reset[word] = 1'b0;
    end else if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pslverr === 1'b0
                 && paddr < TBL_SIG_LAYOUT) begin
      register_word = int'(paddr >> 2);
      if (pwrite === 1'b1) begin
        writes.sample();
        written_since_reset[register_word] = 1'b1;
      end else begin
        reads.sample();
        if (written_since_reset[register_word]) read_back.sample();
      end
    end
  end

  function automatic void sample_reset(int front, int back);
    front_state = front;
    back_state = back;
    resets.sample();
  endfunction

  function automatic void sample_overflow(overflow_e kind);
    overflow_case = kind;
    overflows.sample();
  endfunction

  function automatic void sample_pilots(bit pattern, bit polarity);
    pattern_wrap = pattern;
    polarity_wrap = polarity;
    if (pattern || polarity) pilots.sample();
  endfunction

endmodule
