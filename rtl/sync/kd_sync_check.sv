// Synchronizer assertions

module kd_sync_check
  import kd_pkg::*;
#(
    parameter int unsigned WORD_ADDR_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,
    input logic detect,
    input logic [INDEX_W-1:0] detect_stf_end,

    // Ring writes
    input logic               sample_valid,
    input logic [INDEX_W-1:0] sample_index,

    // Ring ports as a reader
    input logic                   cfo_request,
    input logic [WORD_ADDR_W-1:0] cfo_address,
    input logic                   cfo_grant,
    input logic                   cfo_read_valid,
    input logic                   burst_request,
    input logic [WORD_ADDR_W-1:0] burst_address,
    input logic                   burst_grant,
    input logic                   burst_read_valid,
    input logic                   burst_word_taken,

    // Window bursts
    input logic       window_valid,
    input logic       window_first,
    input logic       window_last,
    input logic [3:0] window_size_log2,
    input logic       burst_gap,

    // Timing offset
    input logic                    offset_valid,
    input logic                    offset_foreign,
    input logic signed [STO_W-1:0] offset_taken,

    // Schedule
    input logic        window_issue,
    input kd_sym_tag_t window_tag,
    input logic        sig_start,
    input logic        schedule_done,

    // Schedule state
    input logic               sig_known,
    input logic               burst_start,
    input logic [INDEX_W-1:0] planned_first,
    input logic [        3:0] planned_size,
    input logic [INDEX_W-1:0] window_age,

    // CORDICs
    input logic angle_start,
    input logic angle_valid,
    input logic nco_start,
    input logic nco_valid
);

  localparam int unsigned COUNT_W = 9;
  localparam int unsigned RING_SAMPLES = 4 << WORD_ADDR_W;

  // Four words of the ring may be rewritten while the first read of a burst waits
  localparam int unsigned RING_MARGIN = 16;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || flush);

  // Ring ports: hold the request and address until granted
  a_cfo_request_held :
  assert property (cfo_request && !cfo_grant |=> cfo_request && $stable(cfo_address));

  a_burst_request_held :
  assert property (burst_request && !burst_grant |=> burst_request && $stable(burst_address));

  a_cfo_grant_requested :
  assert property (cfo_grant |-> cfo_request);

  a_burst_grant_requested :
  assert property (burst_grant |-> burst_request);

  // Every returned word was asked for. Reads granted before a flush still return after it.
  logic [1:0] cfo_pending;
  logic [1:0] burst_pending;
  logic [1:0] burst_fresh;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfo_pending   <= '0;
      burst_pending <= '0;
    end else begin
      cfo_pending   <= cfo_pending + 2'(cfo_grant) - 2'(cfo_read_valid);
      burst_pending <= burst_pending + 2'(burst_grant) - 2'(burst_read_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      burst_fresh <= '0;
    end else begin
      burst_fresh <= burst_fresh + 2'(burst_grant) - 2'(burst_word_taken);
    end
  end

  a_cfo_return_asked :
  assert property (disable iff (!rst_n) cfo_read_valid |-> cfo_pending != '0);

  a_burst_return_asked :
  assert property (disable iff (!rst_n) burst_read_valid |-> burst_pending != '0);

  // A word asked for before a flush never enters the burst buffer
  a_burst_word_fresh :
  assert property (disable iff (!rst_n) burst_word_taken |-> burst_fresh != '0 && !flush);

  // Window bursts: contiguous, 2^size samples, first and last at the ends
  logic               burst_open;
  logic [COUNT_W-1:0] burst_count;
  logic [        3:0] burst_size;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      burst_open  <= 1'b0;
      burst_count <= '0;
      burst_size  <= '0;
    end else if (window_valid) begin
      burst_open  <= !window_last;
      burst_count <= window_first ? COUNT_W'(1) : burst_count + 1'b1;
      if (window_first) begin
        burst_size <= window_size_log2;
      end
    end
  end

  a_window_contiguous :
  assert property (burst_open && enable |-> window_valid);

  a_window_first :
  assert property (window_valid |-> window_first == !burst_open);

  a_window_length :
  assert property (window_valid && burst_open |->
                   window_last == (burst_count == COUNT_W'((1 << burst_size) - 1)));

  a_window_steady_size :
  assert property (window_valid && burst_open |-> window_size_log2 == burst_size);

  a_burst_no_gap :
  assert property (!burst_gap);

  // An offset with another PPDU's tag is ignored
  a_offset_foreign_ignored :
  assert property (offset_valid && offset_foreign && enable |=> $stable(offset_taken));

  // Schedule order
  logic    issued_any;
  kd_sym_e last_sym;
  logic [DATA_INDEX_W-1:0] last_index;
  logic    done_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      issued_any <= 1'b0;
      last_sym   <= SYM_LTF1A;
      last_index <= '0;
      done_seen  <= 1'b0;
    end else if (enable) begin
      if (detect) begin
        issued_any <= 1'b0;
        done_seen  <= 1'b0;
      end else begin
        if (window_issue) begin
          issued_any <= 1'b1;
          last_sym   <= window_tag.sym;
          last_index <= window_tag.data_index;
        end
        if (schedule_done) begin
          done_seen <= 1'b1;
        end
      end
    end
  end

  function automatic logic follows(kd_sym_e previous, logic [DATA_INDEX_W-1:0] previous_index,
                                   kd_sym_e next, logic [DATA_INDEX_W-1:0] next_index);
    case (next)
      SYM_LTF1B: return previous == SYM_LTF1A;
      SYM_LTF1C: return previous == SYM_LTF1B;
      SYM_LTF1D: return previous == SYM_LTF1C;
      SYM_SIG1:  return previous == SYM_LTF1B || previous == SYM_LTF1D;
      SYM_SIG2:  return previous == SYM_SIG1;
      SYM_SIG3:  return previous == SYM_SIG2;
      SYM_SIG4:  return previous == SYM_SIG3;
      SYM_SIG5:  return previous == SYM_SIG4;
      SYM_SIG6:  return previous == SYM_SIG5;
      SYM_DLTF:  return previous == SYM_SIG2;
      SYM_SIGB:  return previous == SYM_DLTF;
      SYM_DATA: begin
        if (next_index == '0) return previous inside {SYM_SIG2, SYM_SIGB, SYM_SIG6};
        return previous == SYM_DATA && next_index == previous_index + 1'b1;
      end
      default:   return 1'b0;
    endcase
  endfunction

  a_schedule_starts_with_ltf1a :
  assert property (window_issue && !issued_any |-> window_tag.sym == SYM_LTF1A);

  a_schedule_order :
  assert property (window_issue && issued_any |-> follows(
      last_sym, last_index, window_tag.sym, window_tag.data_index
  ));

  a_no_dstf_window :
  assert property (window_issue |-> window_tag.sym != SYM_DSTF);

  a_sig_start_with_sig1 :
  assert property (sig_start |-> window_issue && window_tag.sym == SYM_SIG1);

  a_done_after_data :
  assert property (schedule_done |->
                   issued_any && last_sym inside {SYM_DATA, SYM_SIG2, SYM_SIGB, SYM_SIG6});

  a_nothing_after_done :
  assert property (done_seen |-> !window_issue);

  // The PPDU tag of a window is checked by the bench
  logic unused_window_tag;

  assign unused_window_tag = ^window_tag.tag;

  // Short GI applies from the second data window, so that window needs the SIG
  a_second_data_after_sig :
  assert property (window_issue && window_tag.sym == SYM_DATA && window_tag.data_index != '0
                   |-> sig_known);

  // A window that starts late must still be in the ring
  logic window_overwritten;

  assign window_overwritten = $signed(window_age) >= $signed(INDEX_W'(RING_SAMPLES - RING_MARGIN));

  // Age the STF end at the first sample after the detection. A detection that comes after its STF
  // end has left the ring cannot be synchronized, and its windows read newer samples, so only the
  // windows of a detection that came in time must be in the ring. The LTF1A window follows the
  // STF end by 1.5 T_cp, which is longer than the CFO estimate before its burst.
  logic               detection_aging;
  logic [INDEX_W-1:0] detection_end;
  logic [INDEX_W-1:0] detection_age;
  logic               detection_late;

  assign detection_age = sample_index - detection_end;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      detection_aging <= 1'b0;
      detection_end   <= '0;
      detection_late  <= 1'b0;
    end else if (detect) begin
      detection_aging <= 1'b1;
      detection_end   <= detect_stf_end;
      detection_late  <= 1'b0;
    end else if (detection_aging && sample_valid && enable) begin
      detection_aging <= 1'b0;
      detection_late  <= $signed(detection_age) >= $signed(INDEX_W'(RING_SAMPLES - RING_MARGIN));
    end
  end

  a_window_in_ring :
  assert property (burst_start && !detection_late |-> !window_overwritten);

  // A burst reads a word only once the window's samples in it are written. The ring serves a
  // sample strobed in the grant cycle from its assembly register, so that strobe counts too.
  logic               sample_taken;
  logic [INDEX_W-1:0] written_index;
  logic               written_known;
  logic [INDEX_W-1:0] written_now;
  logic [INDEX_W-3:0] read_word;
  logic [INDEX_W-1:0] read_last;
  logic [INDEX_W-1:0] read_needed;
  logic               read_written;

  // The ring keeps its samples through a flush
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_index <= '0;
      written_known <= 1'b0;
    end else if (sample_taken) begin
      written_index <= sample_index;
      written_known <= 1'b1;
    end
  end

  assign sample_taken = enable && sample_valid;
  assign written_now  = sample_taken ? sample_index : written_index;

  // Full index of the word each grant reads
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_word <= '0;
      read_last <= '0;
    end else if (enable) begin
      if (burst_start) begin
        read_word <= planned_first[INDEX_W-1:2];
        read_last <= planned_first + (INDEX_W'(1) << planned_size) - 1'b1;
      end else if (burst_grant) begin
        read_word <= read_word + 1'b1;
      end
    end
  end

  assign read_needed  = (read_word == read_last[INDEX_W-1:2]) ? read_last : {read_word, 2'b11};
  assign read_written = (written_known || sample_taken) && index_reached(written_now, read_needed);

  a_burst_read_address :
  assert property (burst_grant |-> burst_address == read_word[WORD_ADDR_W-1:0]);

  a_burst_read_written :
  assert property (burst_grant |-> read_written);

  // Count the CORDIC results in flight
  localparam int unsigned FLIGHT_W = 6;

  logic                cordic_step;
  logic [FLIGHT_W-1:0] angle_in_flight;
  logic [FLIGHT_W-1:0] nco_in_flight;

  assign cordic_step = enable && !flush;

  // Keep the angle count through a flush, because that CORDIC has no flush
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      angle_in_flight <= '0;
    end else if (cordic_step) begin
      angle_in_flight <= angle_in_flight + FLIGHT_W'(angle_start) - FLIGHT_W'(angle_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      nco_in_flight <= '0;
    end else if (cordic_step) begin
      nco_in_flight <= nco_in_flight + FLIGHT_W'(nco_start) - FLIGHT_W'(nco_valid);
    end
  end

  // A CFO estimate never meets an angle left from before a flush
  a_angle_start_empty :
  assert property (disable iff (!rst_n) cordic_step && angle_start |-> angle_in_flight == '0);

  // No derotated sample leaves that entered before a flush
  a_nco_valid_after_flush :
  assert property (disable iff (!rst_n) cordic_step && nco_valid |-> nco_in_flight != '0);

  a_nco_quiet_after_flush :
  assert property (disable iff (!rst_n) flush |=> !nco_valid);

endmodule
