// Controller assertions

module kd_ctl_check
  import kd_pkg::*;
#(
    parameter int unsigned DRAIN_LIMIT = 4096
) (
    input logic clk,
    input logic rst_n,

    // Register port
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,

    // Receive events
    input logic             rx_start,
    input logic             rx_end,
    input logic [TAG_W-1:0] rxv_seq,
    input logic [TAG_W-1:0] new_tag,

    // State
    input kd_front_e front_state,
    input kd_back_e  back_state,
    input logic      end_reached,
    input logic      rx_enable,
    input logic      start_pending,
    input logic      det_enable,
    input logic      detect_accept,
    input logic      sig_window,
    input logic      sig_offset,
    input logic      sig_drain,
    input logic      flush_busy,
    input logic      agc_freeze,
    input logic      unit_enable  [NUM_UNITS],
    input logic      unit_flush   [NUM_UNITS],
    input logic      width_fail,
    input logic      narrow,
    input logic      drain_start,

    // LDPC path
    input logic                   enter_data,
    input logic                   data_ldpc,
    input logic [      TAG_W-1:0] front_tag,
    input logic [      TAG_W-1:0] back_tag,
    input logic                   ldpc_enable,
    input logic                   ldpc_hold,
    input logic                   bcc_hold,
    input logic [  NUM_UNITS-1:0] flush_units,
    input logic                   codeword_done,
    input logic [LDPC_ITER_W-1:0] iterations
);

  localparam int unsigned LISTEN_BOUND = 64;
  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned END_SLACK = 8;

  logic [     1:0] open_count;
  logic [TAGS-1:0] tag_open;
  logic            front_busy;
  logic            decode_enabled;
  logic            back_active;
  logic            ldpc_data;
  logic            bcc_data;
  logic [TAGS-1:0] tag_ldpc;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Register port protocol
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr);

  a_ready_in_access :
  assert property (pready |-> psel && penable);

  a_error_with_ready :
  assert property (pslverr |-> pready);

  a_responses_known :
  assert property (!$isunknown({pready, pslverr}));

  // Pilot words read before they are written come from an unreset RAM
  a_read_data_known :
  assert property (pready && !pwrite && (paddr < TBL_TP_PILOTS) |-> !$isunknown(prdata));

  a_setup_then_access :
  assert property (psel && !penable |=> psel && penable);

  a_request_stable :
  assert property (psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  // Pair rx_start and rx_end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_count <= '0;
    end else begin
      open_count <= open_count + 2'(rx_start) - 2'(rx_end);
    end
  end

  a_end_after_start :
  assert property (rx_end |-> open_count == 2'd1);

  a_one_start_open :
  assert property (rx_start |-> open_count == 2'd0);

  a_not_both :
  assert property (!(rx_start && rx_end));

  a_open_bounded :
  assert property (open_count <= 2'd1);

  // Keep one outstanding PPDU per tag
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_open <= '0;
    end else begin
      if (rx_end) begin
        tag_open[rxv_seq] <= 1'b0;
      end
      if (detect_accept) begin
        tag_open[new_tag] <= 1'b1;
      end
    end
  end

  a_one_per_tag :
  assert property (detect_accept |-> !tag_open[new_tag]);

  // Give every PPDU its rx_end within the drain limit of the end of its data
  for (genvar tag = 0; tag < TAGS; tag++) begin : g_drain
    int unsigned age;

    always_ff @(posedge clk) begin
      if (!rst_n || !tag_open[tag] || (rx_end && (rxv_seq == TAG_W'(tag)))) begin
        age <= 0;
      end else if ((age != 0) || (drain_start && (back_tag == TAG_W'(tag)))) begin
        age <= age + 1;
      end
    end

    a_drain_bounded :
    assert property (age <= DRAIN_LIMIT + END_SLACK);
  end

  // Return to listen after the computed end
  assign front_busy = (front_state == FRONT_DATA) || (front_state == FRONT_SLEEP);

  a_listen_after_end :
  assert property (front_busy && end_reached |-> ##[1:LISTEN_BOUND] front_state == FRONT_LISTEN);

  // Legal state moves
  a_back_legal :
  assert property (back_state inside {BACK_IDLE, BACK_RUN, BACK_DRAIN});

  a_back_from_idle :
  assert property (back_state == BACK_IDLE |=> back_state inside {BACK_IDLE, BACK_RUN});

  a_back_from_run :
  assert property (back_state == BACK_RUN |=> back_state inside {BACK_RUN, BACK_DRAIN});

  a_run_with_data :
  assert property (back_state == BACK_RUN |-> front_state == FRONT_DATA);

  a_front_from_listen :
  assert property (front_state == FRONT_LISTEN |=> front_state inside {FRONT_LISTEN,
                                                                       FRONT_PREAMBLE});

  a_front_from_data :
  assert property (front_state == FRONT_DATA |=> front_state != FRONT_PREAMBLE);

  a_front_from_sleep :
  assert property (front_state == FRONT_SLEEP |=> front_state inside {FRONT_SLEEP, FRONT_LISTEN});

  // Enables follow the states
  a_detector_in_listen :
  assert property (det_enable |-> front_state == FRONT_LISTEN);

  a_detector_rises :
  assert property (front_state == FRONT_LISTEN && $past(
      front_state
  ) != FRONT_LISTEN |-> !$past(
      det_enable
  ));

  a_detector_on_in_listen :
  assert property (front_state == FRONT_LISTEN && rx_enable && !start_pending |-> det_enable);

  a_ring_runs :
  assert property (front_state != FRONT_LISTEN |-> unit_enable[UNIT_AGC] && unit_enable[UNIT_RING]);

  a_gain_frozen :
  assert property (front_state != FRONT_LISTEN |-> agc_freeze);

  a_gain_free_in_listen :
  assert property (front_state == FRONT_LISTEN && !detect_accept |-> !agc_freeze);

  assign decode_enabled = unit_enable[UNIT_EQ] || unit_enable[UNIT_DEMAP] ||
      unit_enable[UNIT_DINT] || unit_enable[UNIT_VIT];

  a_decode_enable :
  assert property (decode_enabled |-> sig_window || back_state != BACK_IDLE || flush_busy);

  a_sig_enable :
  assert property (unit_enable[UNIT_SIG] |-> sig_window || sig_drain || sig_offset || flush_busy);

  a_sig_takes_offset :
  assert property (sig_offset |-> unit_enable[UNIT_SIG] && front_state == FRONT_PREAMBLE);

  a_mpdu_enable :
  assert property (unit_enable[UNIT_MPDU] |-> back_state != BACK_IDLE || flush_busy);

  // A failed width check ends the PPDU at once, and a 1 MHz preamble runs the SIG units only in
  // the SIG window
  a_width_fail_listen :
  assert property (front_state == FRONT_PREAMBLE && width_fail |=> front_state == FRONT_LISTEN);

  a_narrow_sig_window :
  assert property (narrow && front_state == FRONT_PREAMBLE && unit_enable[UNIT_SIG] |->
                   sig_window || sig_offset || sig_drain || flush_busy);

  a_sig_window_in_preamble :
  assert property (sig_window |-> front_state == FRONT_PREAMBLE);

  a_quiet_sleep :
  assert property (front_state == FRONT_SLEEP && back_state == BACK_IDLE && !flush_busy |->
                   !unit_enable[UNIT_SYNC] && !unit_enable[UNIT_FFT] &&
                   !unit_enable[UNIT_CHEST] && !decode_enabled && !unit_enable[UNIT_MPDU] &&
                   !unit_enable[UNIT_LDPC]);

  a_quiet_listen :
  assert property (front_state == FRONT_LISTEN && back_state == BACK_IDLE && !flush_busy &&
                   !detect_accept |-> !unit_enable[UNIT_SYNC] && !unit_enable[UNIT_FFT] &&
                   !unit_enable[UNIT_CHEST] && !decode_enabled && !unit_enable[UNIT_SIG] &&
                   !unit_enable[UNIT_LDPC]);

  // One data path per PPDU. The holds let the path an earlier PPDU used finish, and the SIG
  // window runs the next PPDU's SIG through the deinterleaver and decoder.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_ldpc <= '0;
    end else if (enter_data) begin
      tag_ldpc[front_tag] <= data_ldpc;
    end
  end

  assign back_active = (back_state != BACK_IDLE);
  assign ldpc_data = unit_enable[UNIT_LDPC] && !ldpc_hold && !flush_units[UNIT_LDPC];
  assign bcc_data = (unit_enable[UNIT_DINT] || unit_enable[UNIT_VIT]) && !sig_window &&
      !bcc_hold && !flush_units[UNIT_DINT] && !flush_units[UNIT_VIT];

  a_ldpc_for_ldpc :
  assert property (ldpc_data |-> back_active && tag_ldpc[back_tag]);

  a_bcc_for_bcc :
  assert property (bcc_data |-> back_active && !tag_ldpc[back_tag]);

  a_one_data_path :
  assert property (!(ldpc_data && bcc_data));

  a_ldpc_only_enabled :
  assert property (enter_data && data_ldpc |-> ldpc_enable);

  a_ldpc_hold_in_back :
  assert property (ldpc_hold || bcc_hold |-> back_active);

  a_ldpc_iterations :
  assert property (codeword_done |-> iterations != '0);

  for (genvar unit = 0; unit < NUM_UNITS; unit++) begin : g_unit
    a_flush_enabled :
    assert property (unit_flush[unit] |-> unit_enable[unit]);
  end

endmodule
