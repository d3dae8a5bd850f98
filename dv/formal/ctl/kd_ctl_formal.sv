// Controller proof harness

`default_nettype none

module kd_ctl_formal
  import kd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Free stimulus
    input logic                         sample_valid,
    input logic                         rx_enable,
    input logic                         id_filter_enable,
    input logic                         detect,
    input logic                         sig_start,
    input logic                         offset_valid,
    input logic           [  TAG_W-1:0] offset_tag,
    input logic                         sig_done,
    input logic                         sig_crc_ok,
    input logic                         sig_supported,
    input logic                         sig_id_match,
    input logic                         sig_end_valid,
    input logic                         end_reached,
    input logic                         symbol_power_valid,
    input logic           [POWER_W-1:0] symbol_power_db,
    input logic           [POWER_W-1:0] noise_floor_db,
    input logic           [        7:0] carrier_margin_db,
    input logic                         sig_event_valid,
    input logic           [  TAG_W-1:0] sig_event_tag,
    input kd_event_e                    sig_event_code,
    input logic                         mpdu_event_valid,
    input logic           [  TAG_W-1:0] mpdu_event_tag,
    input kd_event_e                    mpdu_event_code,
    input kd_sig_fields_t               sig_fields,
    input logic signed    [ RSSI_W-1:0] rssi,
    input logic signed    [  CFO_W-1:0] cfo,
    input logic                         quality_valid,
    input logic           [  TAG_W-1:0] quality_tag,
    input logic           [  SNR_W-1:0] snr,
    input logic signed    [  SFO_W-1:0] sfo,
    input logic                         data_ldpc,
    input logic           [  TAG_W-1:0] watch_tag,
    input logic                         width_fail,
    input logic                         narrow,
    input logic                         window_issue,
    input kd_sym_e                      window_sym,
    input logic           [  TAG_W-1:0] window_tag,
    input logic                         unit_idle         [NUM_UNITS]
);

  localparam int unsigned LISTEN_BOUND = 64;
  localparam int unsigned DRAIN_LIMIT = 16;
  localparam int unsigned END_SLACK = 8;
  localparam int unsigned WATCH_W = $clog2(DRAIN_LIMIT + END_SLACK + 2);
  localparam int unsigned TAGS = 1 << TAG_W;

  // Front
  kd_front_e             front_state;
  logic      [TAG_W-1:0] front_tag;
  logic      [TAG_W-1:0] next_tag;
  logic                  det_enable;
  logic                  detect_accept;
  logic                  sig_window;
  logic                  sig_offset;
  logic                  ppdu_busy;
  logic                  preamble_abort;
  logic                  data_abort;
  logic                  enter_data;
  logic                  leave_data;
  logic                  local_event_valid;
  kd_event_e             local_event_code;
  logic                  sig_known;
  logic                  carrier_lost;
  logic                  preamble_timeout;
  logic                  end_load;
  logic                  end_clear;

  // Back
  kd_back_e              back_state;
  logic      [TAG_W-1:0] back_tag;
  logic                  sig_drain;
  logic                  flush_busy;
  logic      [NUM_UNITS-1:0] flush_units;
  logic                  forced_end_valid;
  logic                  drain_start;
  logic                  ldpc_hold;
  logic                  bcc_hold;
  logic                  unit_enable       [NUM_UNITS];
  logic                  unit_flush        [NUM_UNITS];
  logic      [TAG_W-1:0] unit_tag          [NUM_UNITS];

  // PPDU bookkeeping
  logic                  front_ended;
  logic                  front_open;
  logic                  start_pending;
  logic                  outstanding;
  logic                  ra_accept;
  logic      [TAG_W-1:0] ra_accept_tag;
  logic                  forced_accept;
  logic                  rx_start;
  logic                  rx_end;
  kd_end_e               rx_end_reason;
  logic                  rxv_sig_valid;
  logic                  rxv_quality_valid;
  kd_rxv_t               rxv;

  kd_ctl_front u_front (
      .clk(clk),
      .rst_n(rst_n),
      .sample_valid(sample_valid),
      .rx_enable(rx_enable),
      .id_filter_enable(id_filter_enable),
      .start_blocked(start_pending),
      .detect(detect),
      .sig_start(sig_start),
      .sig_done(sig_done),
      .sig_crc_ok(sig_crc_ok),
      .sig_supported(sig_supported),
      .sig_id_match(sig_id_match),
      .sig_end_valid(sig_end_valid),
      .width_fail(width_fail),
      .end_reached(end_reached),
      .end_load(end_load),
      .end_clear(end_clear),
      .front_ended(front_ended),
      .symbol_power_valid(symbol_power_valid),
      .symbol_power_db(symbol_power_db),
      .noise_floor_db(noise_floor_db),
      .carrier_margin_db(carrier_margin_db),
      .front_state(front_state),
      .front_tag(front_tag),
      .next_tag(next_tag),
      .det_enable(det_enable),
      .detect_accept(detect_accept),
      .sig_window(sig_window),
      .ppdu_busy(ppdu_busy),
      .preamble_abort(preamble_abort),
      .data_abort(data_abort),
      .enter_data(enter_data),
      .leave_data(leave_data),
      .local_event_valid(local_event_valid),
      .local_event_code(local_event_code),
      .sig_known(sig_known),
      .carrier_lost(carrier_lost),
      .preamble_timeout(preamble_timeout)
  );

  assign sig_offset = (front_state == FRONT_PREAMBLE) && offset_valid && (offset_tag == front_tag);

  kd_ctl_back #(
      .DRAIN_LIMIT(DRAIN_LIMIT)
  ) u_back (
      .clk(clk),
      .rst_n(rst_n),
      .rx_enable(rx_enable),
      .front_state(front_state),
      .front_tag(front_tag),
      .det_enable(det_enable),
      .detect_accept(detect_accept),
      .sig_window(sig_window),
      .sig_offset(sig_offset),
      .preamble_abort(preamble_abort),
      .data_abort(data_abort),
      .enter_data(enter_data),
      .leave_data(leave_data),
      .data_ldpc(data_ldpc),
      .narrow(narrow),
      .window_issue(window_issue),
      .window_sym(window_sym),
      .window_tag(window_tag),
      .ra_accept(ra_accept),
      .ra_accept_tag(ra_accept_tag),
      .unit_idle(unit_idle),
      .unit_enable(unit_enable),
      .unit_flush(unit_flush),
      .unit_tag(unit_tag),
      .back_state(back_state),
      .back_tag(back_tag),
      .sig_drain(sig_drain),
      .flush_busy(flush_busy),
      .flush_units(flush_units),
      .forced_end_valid(forced_end_valid),
      .drain_start(drain_start),
      .ldpc_hold(ldpc_hold),
      .bcc_hold(bcc_hold)
  );

  kd_ctl_ppdu #(
      .DRAIN_LIMIT(DRAIN_LIMIT)
  ) u_ppdu (
      .clk(clk),
      .rst_n(rst_n),
      .detect_accept(detect_accept),
      .new_tag(next_tag),
      .local_event_valid(local_event_valid),
      .local_event_tag(front_tag),
      .local_event_code(local_event_code),
      .sig_event_valid(sig_event_valid),
      .sig_event_tag(sig_event_tag),
      .sig_event_code(sig_event_code),
      .mpdu_event_valid(mpdu_event_valid),
      .mpdu_event_tag(mpdu_event_tag),
      .mpdu_event_code(mpdu_event_code),
      .forced_end_valid(forced_end_valid),
      .forced_end_tag(back_tag),
      .drain_start(drain_start),
      .drain_tag(back_tag),
      .sig_known(sig_known),
      .sig_known_tag(front_tag),
      .sig_fields(sig_fields),
      .rssi(rssi),
      .cfo(cfo),
      .quality_valid(quality_valid),
      .quality_tag(quality_tag),
      .snr(snr),
      .sfo(sfo),
      .query_tag(front_tag),
      .query_ended(front_ended),
      .query_open(front_open),
      .start_pending(start_pending),
      .outstanding(outstanding),
      .ra_accept(ra_accept),
      .ra_accept_tag(ra_accept_tag),
      .forced_accept(forced_accept),
      .rx_start(rx_start),
      .rx_end(rx_end),
      .rx_end_reason(rx_end_reason),
      .rxv_sig_valid(rxv_sig_valid),
      .rxv_quality_valid(rxv_quality_valid),
      .rxv(rxv)
  );

  // Start from reset
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Keep the end comparator reached until it is cleared or reloaded
  logic end_held = 1'b0;

  always @(posedge clk) begin
    end_held <= rst_n && end_reached && !end_clear && !end_load;
  end

  always_comb begin
    if (end_held && rst_n) begin
      assume (end_reached);
    end
  end

  // Count cycles from the computed end
  logic [6:0] since_end = '0;
  logic       front_busy;

  assign front_busy = (front_state == FRONT_DATA) || (front_state == FRONT_SLEEP);

  always @(posedge clk) begin
    if (!rst_n || front_state == FRONT_LISTEN) begin
      since_end <= '0;
    end else if ((since_end != '0) || (front_busy && end_reached)) begin
      if (since_end != '1) begin
        since_end <= since_end + 1'b1;
      end
    end
  end

  // Balance rx_start against rx_end
  logic [1:0] balance = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      balance <= '0;
    end else begin
      balance <= balance + 2'(rx_start) - 2'(rx_end);
    end
  end

  // Track outstanding tags
  logic [TAGS-1:0] tag_open = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_open <= '0;
    end else begin
      if (rx_end) begin
        tag_open[rxv.seq] <= 1'b0;
      end
      if (detect_accept) begin
        tag_open[next_tag] <= 1'b1;
      end
    end
  end

  // Record the coding of every PPDU that enters its data
  logic [TAGS-1:0] tag_ldpc = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_ldpc <= '0;
    end else if (enter_data) begin
      tag_ldpc[front_tag] <= data_ldpc;
    end
  end

  // Watch one tag, fixed after reset, from the end of its data to its rx_end
  logic [TAG_W-1:0] watch_last;
  logic             watch_draining = 1'b0;
  logic [WATCH_W-1:0] watch_age = '0;

  always @(posedge clk) begin
    watch_last <= watch_tag;
  end

  always_comb begin
    if (started) begin
      assume (watch_tag == watch_last);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || (rx_end && rxv.seq == watch_tag)) begin
      watch_draining <= 1'b0;
    end else if (drain_start && back_tag == watch_tag && tag_open[watch_tag]) begin
      watch_draining <= 1'b1;
    end
    if (!rst_n || !watch_draining) begin
      watch_age <= '0;
    end else if (watch_age != '1) begin
      watch_age <= watch_age + 1'b1;
    end
  end

  // Enables for a PPDU's data, without holds, flushes and the SIG window
  logic back_active;
  logic ldpc_data;
  logic bcc_data;

  assign back_active = (back_state != BACK_IDLE);
  assign ldpc_data = unit_enable[UNIT_LDPC] && !ldpc_hold && !flush_units[UNIT_LDPC];
  assign bcc_data = (unit_enable[UNIT_DINT] || unit_enable[UNIT_VIT]) && !sig_window &&
      !bcc_hold && !flush_units[UNIT_DINT] && !flush_units[UNIT_VIT];

  // Properties
  a_listen_bound :
  assert property (@(posedge clk) !rst_n || since_end <= 7'(LISTEN_BOUND));

  a_end_never_ahead :
  assert property (@(posedge clk) !rst_n || !rx_end || (balance == 2'd1 && !rx_start));

  a_one_per_tag :
  assert property (@(posedge clk) !rst_n || !detect_accept || !tag_open[next_tag]);

  a_ldpc_for_ldpc :
  assert property (@(posedge clk) !rst_n || !ldpc_data || (back_active && tag_ldpc[back_tag]));

  a_bcc_for_bcc :
  assert property (@(posedge clk) !rst_n || !bcc_data || (back_active && !tag_ldpc[back_tag]));

  a_one_data_path :
  assert property (@(posedge clk) !rst_n || !(ldpc_data && bcc_data));

  a_drain_bounded :
  assert property (@(posedge clk) !rst_n || watch_age <= WATCH_W'(DRAIN_LIMIT + END_SLACK));

  a_hold_in_back :
  assert property (@(posedge clk) !rst_n || !(ldpc_hold || bcc_hold) || back_active);

endmodule

`default_nettype wire
