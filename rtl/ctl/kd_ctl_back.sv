// Back receive state machine, unit enables and flushes

module kd_ctl_back
  import kd_pkg::*;
#(
    parameter int unsigned DRAIN_QUIET  = 4,
    parameter int unsigned DRAIN_LIMIT  = 4096,
    parameter int unsigned BURST_SETTLE = 32
) (
    input logic clk,
    input logic rst_n,

    // Front state and requests
    input logic                  rx_enable,
    input kd_front_e             front_state,
    input logic      [TAG_W-1:0] front_tag,
    input logic                  det_enable,
    input logic                  detect_accept,
    input logic                  sig_window,
    input logic                  sig_offset,
    input logic                  preamble_abort,
    input logic                  data_abort,
    input logic                  enter_data,
    input logic                  leave_data,
    input logic                  data_ldpc,

    // Window bursts of a 1 MHz preamble
    input logic                narrow,
    input logic                window_issue,
    input kd_sym_e             window_sym,
    input logic    [TAG_W-1:0] window_tag,

    // First RA filter event of a PPDU
    input logic             ra_accept,
    input logic [TAG_W-1:0] ra_accept_tag,

    // Units
    input  logic             unit_idle  [NUM_UNITS],
    output logic             unit_enable[NUM_UNITS],
    output logic             unit_flush [NUM_UNITS],
    output logic [TAG_W-1:0] unit_tag   [NUM_UNITS],

    // State
    output kd_back_e                 back_state,
    output logic     [    TAG_W-1:0] back_tag,
    output logic                     sig_drain,
    output logic                     flush_busy,
    output logic     [NUM_UNITS-1:0] flush_units,
    output logic                     forced_end_valid,
    output logic                     drain_start,

    // Paths held for an earlier PPDU
    output logic ldpc_hold,
    output logic bcc_hold
);

  localparam logic [NUM_UNITS-1:0] FRONT_GROUP =
      (NUM_UNITS'(1) << UNIT_SYNC) | (NUM_UNITS'(1) << UNIT_FFT) | (NUM_UNITS'(1) << UNIT_CHEST);
  localparam logic [NUM_UNITS-1:0] SHARED_GROUP =
      (NUM_UNITS'(1) << UNIT_EQ) | (NUM_UNITS'(1) << UNIT_DEMAP);
  localparam logic [NUM_UNITS-1:0] BCC_GROUP =
      (NUM_UNITS'(1) << UNIT_DINT) | (NUM_UNITS'(1) << UNIT_VIT);
  localparam logic [NUM_UNITS-1:0] LDPC_GROUP = NUM_UNITS'(1) << UNIT_LDPC;
  localparam logic [NUM_UNITS-1:0] DECODE_GROUP = SHARED_GROUP | BCC_GROUP;
  localparam logic [NUM_UNITS-1:0] BACK_GROUP =
      DECODE_GROUP | LDPC_GROUP | (NUM_UNITS'(1) << UNIT_MPDU);
  localparam logic [NUM_UNITS-1:0] DRAIN_GROUP = FRONT_GROUP | BACK_GROUP;
  localparam int unsigned QUIET_W = $clog2(DRAIN_QUIET + 1);
  localparam int unsigned LIMIT_W = $clog2(DRAIN_LIMIT + 1);
  localparam int unsigned SETTLE_W = $clog2(BURST_SETTLE + 1);
  localparam logic [NUM_UNITS-1:0] SIG_BURST_GROUP =
      (NUM_UNITS'(1) << UNIT_FFT) | DECODE_GROUP | (NUM_UNITS'(1) << UNIT_SIG);
  localparam logic [NUM_UNITS-1:0] LTF_BURST_GROUP =
      (NUM_UNITS'(1) << UNIT_FFT) | (NUM_UNITS'(1) << UNIT_CHEST);

  kd_back_e                 back_next;
  logic                     back_flush;
  logic     [NUM_UNITS-1:0] flush_request;
  logic     [NUM_UNITS-1:0] flush_now;
  logic     [NUM_UNITS-1:0] flush_pending;
  logic     [NUM_UNITS-1:0] idle_mask;
  logic     [NUM_UNITS-1:0] state_enable;
  logic                     drain_idle;
  logic                     drain_done;
  logic     [  QUIET_W-1:0] quiet_count;
  logic     [  LIMIT_W-1:0] drain_age;
  logic                     drain_stuck;
  logic                     front_active;
  logic                     back_active;
  logic                     bcc_idle;
  logic                     back_ldpc;
  logic                     own_window;
  logic                     sig_burst;
  logic                     ltf_burst;
  logic     [ SETTLE_W-1:0] burst_age;
  logic                     burst_settled;
  logic                     decode_window;
  logic                     chest_window;

  assign front_active = (front_state == FRONT_PREAMBLE) || (front_state == FRONT_DATA);
  assign back_active  = (back_state != BACK_IDLE);

  // Flush the back end on a late RA filter
  assign back_flush   = ra_accept && (back_state == BACK_DRAIN) && (ra_accept_tag == back_tag);

  always_comb begin
    flush_request = '0;
    if (preamble_abort) begin
      flush_request = flush_request | FRONT_GROUP | (NUM_UNITS'(1) << UNIT_SIG);
      if (!back_active) begin
        flush_request = flush_request | DECODE_GROUP;
      end else if (back_ldpc && !bcc_hold) begin
        // The deinterleaver and decoder hold only this SIG while an LDPC PPDU drains
        flush_request = flush_request | BCC_GROUP;
      end
    end
    if (data_abort) begin
      flush_request = flush_request | FRONT_GROUP | BACK_GROUP;
    end
    if (back_flush || drain_stuck) begin
      flush_request = flush_request | BACK_GROUP;
      if (front_state == FRONT_LISTEN) begin
        flush_request = flush_request | FRONT_GROUP;
      end
    end
  end

  // Hold each flushed unit enabled until it reports idle
  for (genvar unit = 0; unit < NUM_UNITS; unit++) begin : g_flush
    assign idle_mask[unit] = unit_idle[unit];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flush_now[unit]     <= 1'b0;
        flush_pending[unit] <= 1'b0;
      end else begin
        flush_now[unit] <= flush_request[unit];
        if (flush_now[unit]) begin
          flush_pending[unit] <= 1'b1;
        end else if (unit_idle[unit]) begin
          flush_pending[unit] <= 1'b0;
        end
      end
    end

    assign unit_flush[unit]  = flush_now[unit];
    assign unit_enable[unit] = state_enable[unit] || flush_now[unit] || flush_pending[unit];
  end

  assign flush_units = flush_now | flush_pending;
  assign flush_busy = |flush_units;

  // Follow the window bursts of a 1 MHz preamble. A symbol there lasts 1,280 cycles and its work
  // about 150, so the SIG units and the estimator run for each burst only, from its start until
  // the units that take it report idle. The settling time covers the burst's way into the FFT.
  assign own_window = narrow && window_issue && (window_tag == front_tag) &&
      (front_state == FRONT_PREAMBLE);
  assign burst_settled = (burst_age == SETTLE_W'(BURST_SETTLE));

  always_ff @(posedge clk) begin
    if (!rst_n || (front_state != FRONT_PREAMBLE)) begin
      sig_burst <= 1'b0;
      ltf_burst <= 1'b0;
      burst_age <= '0;
    end else begin
      if (own_window && is_sig_symbol(window_sym)) begin
        sig_burst <= 1'b1;
      end else if (burst_settled && ((idle_mask & SIG_BURST_GROUP) == SIG_BURST_GROUP)) begin
        sig_burst <= 1'b0;
      end
      if (own_window && is_ltf1_symbol(window_sym)) begin
        ltf_burst <= 1'b1;
      end else if (burst_settled && ((idle_mask & LTF_BURST_GROUP) == LTF_BURST_GROUP)) begin
        ltf_burst <= 1'b0;
      end
      if (own_window) begin
        burst_age <= '0;
      end else if (!burst_settled) begin
        burst_age <= burst_age + 1'b1;
      end
    end
  end

  // The equalizer reads the channel weights during each SIG burst, so the estimator runs then
  // too, and it takes a good SIG report for its smoothing pass in the report cycle
  assign decode_window = sig_window && (!narrow || sig_burst);
  assign chest_window = !narrow || (front_state != FRONT_PREAMBLE) || ltf_burst || sig_burst ||
      enter_data;

  // Enable units by state
  always_comb begin
    state_enable = '0;
    state_enable[UNIT_AGC] = rx_enable || (front_state != FRONT_LISTEN);
    state_enable[UNIT_RING] = rx_enable || (front_state != FRONT_LISTEN);
    state_enable[UNIT_DET] = det_enable;
    if (front_active || detect_accept || back_active) begin
      state_enable = state_enable | FRONT_GROUP;
      state_enable[UNIT_CHEST] = chest_window || back_active;
    end
    if (decode_window) begin
      state_enable = state_enable | DECODE_GROUP;
    end
    if (back_active) begin
      state_enable = state_enable | SHARED_GROUP | (back_ldpc ? LDPC_GROUP : BCC_GROUP);
    end
    if (ldpc_hold) begin
      state_enable = state_enable | LDPC_GROUP;
    end
    if (bcc_hold) begin
      state_enable = state_enable | BCC_GROUP;
    end
    state_enable[UNIT_SIG]  = decode_window || sig_drain || sig_offset;
    state_enable[UNIT_MPDU] = back_active;
  end

  // Tag each unit with the PPDU it works on
  for (genvar unit = 0; unit < NUM_UNITS; unit++) begin : g_tag
    if (BACK_GROUP[unit]) begin : g_back
      assign unit_tag[unit] = back_active ? back_tag : front_tag;
    end else begin : g_front
      assign unit_tag[unit] = front_tag;
    end
  end

  // Let the SIG parser finish after a good SIG
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sig_drain <= 1'b0;
    end else if (enter_data) begin
      sig_drain <= 1'b1;
    end else if (unit_idle[UNIT_SIG]) begin
      sig_drain <= 1'b0;
    end
  end

  // Let the path the new PPDU leaves finish its earlier work
  assign bcc_idle = unit_idle[UNIT_DINT] && unit_idle[UNIT_VIT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ldpc_hold <= 1'b0;
      bcc_hold  <= 1'b0;
    end else begin
      if (enter_data && !data_ldpc && back_active && back_ldpc && !unit_idle[UNIT_LDPC]) begin
        ldpc_hold <= 1'b1;
      end else if (unit_idle[UNIT_LDPC]) begin
        ldpc_hold <= 1'b0;
      end
      if (enter_data && data_ldpc && !bcc_idle) begin
        bcc_hold <= 1'b1;
      end else if (bcc_idle) begin
        bcc_hold <= 1'b0;
      end
    end
  end

  // Mark the PPDU whose data has ended, for its own drain count
  assign drain_start = (back_state == BACK_RUN) && (data_abort || leave_data);

  // Count quiet cycles while draining
  assign drain_idle  = ((idle_mask & DRAIN_GROUP) == DRAIN_GROUP) && !flush_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_count <= '0;
    end else if ((back_state == BACK_DRAIN) && drain_idle && !enter_data) begin
      if (quiet_count != QUIET_W'(DRAIN_QUIET)) begin
        quiet_count <= quiet_count + 1'b1;
      end
    end else begin
      quiet_count <= '0;
    end
  end

  // Flush a back end that is still in DRAIN after DRAIN_LIMIT cycles. The PPDU bookkeeping ends
  // the PPDU on a count of its own from the same cycle, so this flush only returns the units to
  // idle. A codeword report restarts neither count, because a faulty decoder could report for
  // ever.
  always_ff @(posedge clk) begin
    if (!rst_n || (back_state != BACK_DRAIN) || enter_data) begin
      drain_age <= '0;
    end else if (drain_age != LIMIT_W'(DRAIN_LIMIT)) begin
      drain_age <= drain_age + 1'b1;
    end
  end

  assign drain_stuck = (back_state == BACK_DRAIN) && !enter_data &&
      (drain_age == LIMIT_W'(DRAIN_LIMIT - 1));

  // End a PPDU whose back end went quiet with no terminal event. This holds also when the next
  // PPDU enters its data in that cycle, which otherwise leaves the PPDU to its drain count.
  assign drain_done = (back_state == BACK_DRAIN) && drain_idle &&
      (quiet_count == QUIET_W'(DRAIN_QUIET));
  assign forced_end_valid = drain_done;

  // Choose the next back state
  always_comb begin
    back_next = back_state;
    unique case (back_state)
      BACK_IDLE: begin
        if (enter_data) begin
          back_next = BACK_RUN;
        end
      end
      BACK_RUN: begin
        if (data_abort || leave_data) begin
          back_next = BACK_DRAIN;
        end
      end
      BACK_DRAIN: begin
        if (enter_data) begin
          back_next = BACK_RUN;
        end else if (drain_done) begin
          back_next = BACK_IDLE;
        end
      end
      default: back_next = BACK_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      back_state <= BACK_IDLE;
      back_tag   <= '0;
      back_ldpc  <= 1'b0;
    end else begin
      back_state <= back_next;
      if (enter_data) begin
        back_tag  <= front_tag;
        back_ldpc <= data_ldpc;
      end
    end
  end

endmodule
