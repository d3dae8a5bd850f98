// Window burst reader with NCO derotation

module kd_sync_burst
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned RING_LOG2 = 10
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              enable,
    input  logic                              clear,
    input  logic                              start,
    input  logic                [INDEX_W-1:0] first_index,
    input  logic                [        3:0] size_log2,
    input  logic                [  EXP_W-1:0] exponent,
    input  kd_sym_tag_t                       tag,
    input  logic                [PHASE_W-1:0] first_phase,
    input  logic signed         [  CFO_W-1:0] cfo,
    input  logic                [INDEX_W-1:0] arrived_index,
    input  logic                              sample_valid,
    input  logic                [INDEX_W-1:0] sample_index,
    input  logic                              peak_clear,
           kd_ring_rd_if.reader               ring,
           kd_win_if.src                      window,
    output logic                [  ADC_W-1:0] peak,
    output logic                              busy,
    output logic                              done
);

  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = 2 * ADC_W;
  localparam int unsigned WORD_W = LANES * LANE_W;
  localparam int unsigned BUFFER_DEPTH = 4;
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned SAMPLE_COUNT_W = 9;
  localparam int unsigned PREFETCH_WORDS = 2;

  // Burst bookkeeping
  logic                      all_valid;
  logic                      fetching;
  logic                      unpacking;
  logic                      draining;
  logic [       INDEX_W-3:0] fetch_word;
  logic [       INDEX_W-1:0] unpack_index;
  logic [       INDEX_W-1:0] last_index;
  logic [               1:0] in_flight;
  logic [               1:0] stale;
  logic                      word_taken;
  logic [BUFFER_COUNT_W-1:0] buffered;
  logic                      fetch_ready;
  logic [       INDEX_W-1:0] fetch_needed;
  logic                      fetch_reached;
  logic                      fetch_strobed;
  logic                      fetch_last;
  logic                      unpack_pop;
  logic                      unpack_last;
  logic                      buffer_empty;
  logic                      buffer_full;
  logic [        WORD_W-1:0] buffer_word   [CHAINS];
  logic [ CHAINS*WORD_W-1:0] buffer_in;
  logic [ CHAINS*WORD_W-1:0] buffer_out;
  logic [       PHASE_W-1:0] phase;

  // A word is fetched once its last sample of the window has arrived. The ring serves a sample
  // strobed in the grant cycle from its assembly register, so the strobe itself is enough.
  assign fetch_last = fetch_word == last_index[INDEX_W-1:2];
  assign fetch_needed = fetch_last ? last_index : {fetch_word, 2'b11};
  assign fetch_reached = index_reached(arrived_index, fetch_needed);
  assign fetch_strobed = sample_valid && sample_index == fetch_needed;
  assign fetch_ready = fetching && (fetch_reached || fetch_strobed) && !buffer_full &&
      (BUFFER_COUNT_W'(in_flight) + buffered < BUFFER_COUNT_W'(BUFFER_DEPTH));

  assign ring.request = enable && fetch_ready;
  assign ring.word_address = fetch_word[RING_LOG2-3:0];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fetching   <= 1'b0;
      fetch_word <= '0;
      last_index <= '0;
    end else if (enable) begin
      if (start) begin
        fetching   <= 1'b1;
        fetch_word <= first_index[INDEX_W-1:2];
        last_index <= first_index + (INDEX_W'(1) << size_log2) - 1'b1;
      end else if (ring.grant) begin
        fetching   <= !fetch_last;
        fetch_word <= fetch_word + 1'b1;
      end
    end
  end

  // Take every word the ring returns, even after the enable has dropped, because the ring keeps
  // running and will not send it again. The capture registers are clocked on read_valid too.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      in_flight <= '0;
    end else if (enable || word_taken) begin
      in_flight <= in_flight + 2'(ring.grant) - 2'(word_taken);
    end
  end

  // Drop the words of reads granted before a flush. They still return after it, and taken into
  // the buffer they would lead the next window by one word.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale <= '0;
    end else if (clear) begin
      stale <= stale + in_flight - 2'(ring.read_valid);
    end else if (ring.read_valid && stale != '0) begin
      stale <= stale - 1'b1;
    end
  end

  assign word_taken = ring.read_valid && stale == '0 && !clear;

  // Word buffer between the ring and the unpacker
  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_pack
    assign buffer_in[chain*WORD_W+:WORD_W] = ring.read_data[chain];
    assign buffer_word[chain] = buffer_out[chain*WORD_W+:WORD_W];
  end

  kd_fifo #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(CHAINS * WORD_W)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (clear),
      .push     (word_taken),
      .push_data(buffer_in),
      .full     (buffer_full),
      .pop      (enable && unpack_pop),
      .pop_data (buffer_out),
      .empty    (buffer_empty),
      .count    (buffered)
  );

  // Unpack one sample per cycle once two words are ahead
  logic [SAMPLE_COUNT_W-1:0] unpacked;
  logic                      unpack_valid;
  logic                      unpack_start;

  assign unpack_start = draining && !unpacking &&
      (buffered >= BUFFER_COUNT_W'(PREFETCH_WORDS) || (!fetching && !buffer_empty));
  assign unpack_valid = unpacking && !buffer_empty;
  assign unpack_last = unpack_index == last_index;
  assign unpack_pop = unpack_valid && (unpack_index[1:0] == 2'b11 || unpack_last);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      draining <= 1'b0;
      unpacking <= 1'b0;
      unpack_index <= '0;
      unpacked <= '0;
      phase <= '0;
    end else if (enable) begin
      if (start) begin
        draining <= 1'b1;
        unpack_index <= first_index;
        unpacked <= '0;
        phase <= first_phase;
      end else if (unpack_start) begin
        unpacking <= 1'b1;
      end else if (unpack_valid) begin
        unpack_index <= unpack_index + 1'b1;
        unpacked <= unpacked + 1'b1;
        phase <= phase - PHASE_W'(cfo);
        if (unpack_last) begin
          unpacking <= 1'b0;
          draining  <= 1'b0;
        end
      end
    end
  end

  // Track the peak part of every sample read
  logic [ADC_W-1:0] sample_peak;

  always_comb begin
    sample_peak = '0;
    for (int chain = 0; chain < CHAINS; chain++) begin
      logic signed [ADC_W-1:0] part_re;
      logic signed [ADC_W-1:0] part_im;
      part_re = buffer_word[chain][unpack_index[1:0]*LANE_W+:ADC_W];
      part_im = buffer_word[chain][unpack_index[1:0]*LANE_W+ADC_W+:ADC_W];
      if (magnitude_part(part_re) > sample_peak) sample_peak = magnitude_part(part_re);
      if (magnitude_part(part_im) > sample_peak) sample_peak = magnitude_part(part_im);
    end
  end

  function automatic logic [ADC_W-1:0] magnitude_part(logic signed [ADC_W-1:0] value);
    return value[ADC_W-1] ? ADC_W'(-value) : ADC_W'(value);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      peak <= '0;
    end else if (enable && peak_clear) begin
      peak <= '0;
    end else if (enable && unpack_valid && sample_peak > peak) begin
      peak <= sample_peak;
    end
  end

  // Derotate by the NCO phase, rounded to the CORDIC angle
  logic signed [ANGLE_W-1:0] angle;
  logic                      rotated_valid[CHAINS];
  logic signed [  WIN_W-1:0] rotated_re   [CHAINS];
  logic signed [  WIN_W-1:0] rotated_im   [CHAINS];

  assign angle = ANGLE_W'((phase + PHASE_W'(1 << (PHASE_W - ANGLE_W - 1))) >> (PHASE_W - ANGLE_W));

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_rotate
    logic signed [ADC_W-1:0] part_re;
    logic signed [ADC_W-1:0] part_im;

    assign part_re = buffer_word[chain][unpack_index[1:0]*LANE_W+:ADC_W];
    assign part_im = buffer_word[chain][unpack_index[1:0]*LANE_W+ADC_W+:ADC_W];

    kd_cordic_rotate #(
        .W      (WIN_W),
        .ANGLE_W(ANGLE_W)
    ) u_nco (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (clear),
        .enable   (enable),
        .in_valid (unpack_valid),
        .x        (WIN_W'(part_re)),
        .y        (WIN_W'(part_im)),
        .angle    (angle),
        .out_valid(rotated_valid[chain]),
        .x_out    (rotated_re[chain]),
        .y_out    (rotated_im[chain])
    );

    assign window.re[chain] = rotated_re[chain];
    assign window.im[chain] = rotated_im[chain];
  end

  // Mark the ends of the burst as it leaves the CORDIC
  logic [SAMPLE_COUNT_W-1:0] emitted;
  logic [SAMPLE_COUNT_W-1:0] emit_last;
  logic [               3:0] size_q;

  assign emit_last = SAMPLE_COUNT_W'((1 << size_q) - 1);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      emitted <= '0;
      size_q <= 4'd6;
      window.exponent <= '0;
      window.tag <= '0;
    end else if (enable) begin
      if (start) begin
        size_q <= size_log2;
        window.exponent <= exponent;
        window.tag <= tag;
      end
      if (all_valid) begin
        emitted <= (emitted == emit_last) ? '0 : emitted + 1'b1;
      end
    end
  end

  logic emitting;

  always_comb begin
    all_valid = 1'b1;
    for (int chain = 0; chain < CHAINS; chain++) begin
      all_valid = all_valid && rotated_valid[chain];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      emitting <= 1'b0;
    end else if (enable) begin
      if (start) begin
        emitting <= 1'b1;
      end else if (done) begin
        emitting <= 1'b0;
      end
    end
  end

  assign window.valid = all_valid && enable && rst_n;
  assign window.first = emitted == '0;
  assign window.last = emitted == emit_last;
  assign window.size_log2 = size_q;

  assign done = window.valid && window.last;
  assign busy = emitting;

endmodule
