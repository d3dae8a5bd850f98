// Front receive state machine

module kd_ctl_front
  import kd_pkg::*;
#(
    parameter int unsigned PREAMBLE_SAMPLES = 4096
) (
    input logic clk,
    input logic rst_n,
    input logic sample_valid,

    // Control
    input logic rx_enable,
    input logic id_filter_enable,
    input logic start_blocked,

    // Detection and SIG
    input logic detect,
    input logic sig_start,
    input logic sig_done,
    input logic sig_crc_ok,
    input logic sig_supported,
    input logic sig_id_match,
    input logic sig_end_valid,

    // LTF1 of another width
    input logic width_fail,

    // End comparator
    input  logic end_reached,
    output logic end_load,
    output logic end_clear,

    // Terminal state of the front PPDU
    input logic front_ended,

    // Symbol power for carrier loss
    input logic               symbol_power_valid,
    input logic [POWER_W-1:0] symbol_power_db,
    input logic [POWER_W-1:0] noise_floor_db,
    input logic [        7:0] carrier_margin_db,

    // State
    output kd_front_e             front_state,
    output logic      [TAG_W-1:0] front_tag,
    output logic      [TAG_W-1:0] next_tag,
    output logic                  det_enable,
    output logic                  detect_accept,
    output logic                  sig_window,
    output logic                  ppdu_busy,

    // Requests to the back end
    output logic preamble_abort,
    output logic data_abort,
    output logic enter_data,
    output logic leave_data,

    // Locally decided terminal events and SIG report
    output logic      local_event_valid,
    output kd_event_e local_event_code,
    output logic      sig_known,
    output logic      carrier_lost,
    output logic      preamble_timeout
);

  localparam int unsigned PREAMBLE_W = $clog2(PREAMBLE_SAMPLES);

  kd_front_e                  front_next;
  logic                       sig_report;
  logic                       sig_fail;
  logic                       sig_refused;
  logic      [           1:0] low_run;
  logic                       symbol_low;
  logic      [           8:0] carrier_floor;
  logic      [PREAMBLE_W-1:0] preamble_count;

  assign det_enable = (front_state == FRONT_LISTEN) && rx_enable && !start_blocked;
  assign detect_accept = det_enable && detect;

  // Give up on a SIG that never comes
  always_ff @(posedge clk) begin
    if (!rst_n || (front_state != FRONT_PREAMBLE)) begin
      preamble_count <= '0;
    end else if (sample_valid) begin
      preamble_count <= preamble_count + 1'b1;
    end
  end

  assign preamble_timeout = (front_state == FRONT_PREAMBLE) && sample_valid && !sig_done &&
      (preamble_count == PREAMBLE_W'(PREAMBLE_SAMPLES - 1));

  // Classify the SIG report
  assign sig_report = (front_state == FRONT_PREAMBLE) && (sig_done || preamble_timeout);
  assign sig_fail = preamble_timeout || !sig_crc_ok || !sig_end_valid;
  assign sig_refused = !sig_supported || (id_filter_enable && !sig_id_match) || front_ended;
  assign sig_known = sig_report && !preamble_timeout && sig_crc_ok;

  // Detect carrier loss, two low symbols in a row
  assign carrier_floor = {1'b0, noise_floor_db} + {1'b0, carrier_margin_db};
  assign symbol_low = {1'b0, symbol_power_db} < carrier_floor;
  assign carrier_lost = (front_state == FRONT_DATA) && symbol_power_valid && symbol_low &&
      (low_run != 2'd0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_run <= '0;
    end else if (front_state != FRONT_DATA) begin
      low_run <= '0;
    end else if (symbol_power_valid) begin
      low_run <= symbol_low ? 2'd1 : 2'd0;
    end
  end

  // Choose the next state
  always_comb begin
    front_next = front_state;
    preamble_abort = 1'b0;
    data_abort = 1'b0;
    enter_data = 1'b0;
    leave_data = 1'b0;
    end_load = 1'b0;
    local_event_valid = 1'b0;
    local_event_code = EV_DONE;
    unique case (front_state)
      FRONT_LISTEN: begin
        if (detect_accept) begin
          front_next = FRONT_PREAMBLE;
        end
      end
      FRONT_PREAMBLE: begin
        if (width_fail) begin
          // No end is known yet, so the PPDU ends at once
          front_next = FRONT_LISTEN;
          preamble_abort = 1'b1;
          local_event_valid = 1'b1;
          local_event_code = EV_UNSUPPORTED;
        end else if (sig_report) begin
          if (sig_fail) begin
            front_next = FRONT_LISTEN;
            preamble_abort = 1'b1;
            local_event_valid = 1'b1;
            local_event_code = (sig_crc_ok && !preamble_timeout) ? EV_UNSUPPORTED : EV_SIG_CRC;
          end else if (sig_refused) begin
            front_next = FRONT_SLEEP;
            preamble_abort = 1'b1;
            end_load = 1'b1;
            local_event_valid = !front_ended;
            local_event_code = sig_supported ? EV_ID_FILTER : EV_UNSUPPORTED;
          end else begin
            front_next = FRONT_DATA;
            enter_data = 1'b1;
            end_load   = 1'b1;
          end
        end
      end
      FRONT_DATA: begin
        if (carrier_lost) begin
          front_next = FRONT_LISTEN;
          data_abort = 1'b1;
          local_event_valid = 1'b1;
          local_event_code = EV_CARRIER_LOST;
        end else if (front_ended) begin
          front_next = end_reached ? FRONT_LISTEN : FRONT_SLEEP;
          data_abort = 1'b1;
        end else if (end_reached) begin
          front_next = FRONT_LISTEN;
          leave_data = 1'b1;
        end
      end
      FRONT_SLEEP: begin
        if (end_reached) begin
          front_next = FRONT_LISTEN;
        end
      end
      default: front_next = FRONT_LISTEN;
    endcase
  end

  assign end_clear = detect_accept;

  // Advance state and tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_state <= FRONT_LISTEN;
      front_tag   <= '0;
      next_tag    <= '0;
    end else begin
      front_state <= front_next;
      if (detect_accept) begin
        front_tag <= next_tag;
        next_tag  <= next_tag + 1'b1;
      end
    end
  end

  // Open the SIG window. Close it with the move out of PREAMBLE, so that an abort leaves no
  // decode unit enabled in LISTEN.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sig_window <= 1'b0;
    end else if (front_next != FRONT_PREAMBLE) begin
      sig_window <= 1'b0;
    end else if (sig_start && (front_state == FRONT_PREAMBLE)) begin
      sig_window <= 1'b1;
    end
  end

  // Track the PPDU for clear channel assessment
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ppdu_busy <= 1'b0;
    end else if (detect_accept) begin
      ppdu_busy <= 1'b1;
    end else if ((front_state == FRONT_PREAMBLE && width_fail) || (sig_report && sig_fail) ||
                 end_reached) begin
      ppdu_busy <= 1'b0;
    end
  end

endmodule
