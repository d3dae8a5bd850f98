// Equalizer checker

module kd_eq_check
  import kd_pkg::*;
#(
    parameter int unsigned OUT_W = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             enable,
    input logic             flush,
    input logic             symbol_start,
    input logic             pipeline_busy,
    input logic             buffer_write,
    input logic             buffer_last,
    input logic             write_bank,
    input logic             fit_busy,
    input logic             fit_bank,
    input logic             pending,
    input logic             pending_bank,
    input logic             reorder_busy,
    input logic             reorder_bank,
    input logic             pass_in_flight,
    input logic             data_fit_start,
    input logic             context_known,
    input logic             context_match,
    input logic             read_enable,
    input logic             estimate_ready,
    input logic             queue_fit,
    input logic             queue_sig,
    input logic             scale_ready,
    input logic             pass_start,
    input logic             scale_load,
    input logic             beat_push,
    input logic             sig_fitted,
    input logic             slope_zero,
    input logic             sig_sum_take,
    input logic             fit_sum,
    input logic             pilot_reading,
    input logic             out_valid,
    input logic             out_ready,
    input logic [OUT_W-1:0] out_payload
);

  // A symbol starts only after the previous one left the input pipeline
  a_symbol_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || flush) symbol_start |-> !pipeline_busy);

  // The last tone of a symbol finds the fit free, so no symbol is dropped
  a_symbol_taken :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   buffer_write && buffer_last |-> !fit_busy);

  // Pass 1 never writes a bank that the fit, the queue or pass 2 still holds
  a_pingpong :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   buffer_write && reorder_busy |-> write_bank != reorder_bank);

  a_pingpong_fit :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   buffer_write && fit_busy |-> write_bank != fit_bank);

  a_pingpong_pending :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   buffer_write && pending |-> write_bank != pending_bank);

  // The SIG context of this PPDU is known before a data symbol is fitted
  a_context_before_data :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   data_fit_start |-> context_known && context_match);

  // Weight reads only against a complete estimate
  a_weights_ready :
  assert property (@(posedge clk) disable iff (!rst_n || flush) read_enable |-> estimate_ready);

  // A beat holds until taken or flushed. The disable condition reads current values, and an
  // attempt that starts at the end of the flush cycle no longer sees the pulse, so exclude it here.
  a_out_valid_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   out_valid && !out_ready && !flush |=> !rst_n || out_valid);

  a_out_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   out_valid && !out_ready && !flush |=> !rst_n || $stable(
      out_payload
  ));

  // The queue holds while the unit is disabled
  a_out_hold_disabled :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !enable |=> $stable(
      out_valid
  ) && $stable(
      out_payload
  ));

  // Pass 2 starts before the noise step ends, and the scale must still reach the first beat
  logic queued_scale_known;
  logic scale_known;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      queued_scale_known <= 1'b0;
      scale_known <= 1'b0;
    end else if (enable) begin
      if (queue_fit) begin
        queued_scale_known <= queue_sig;
      end else if (scale_ready) begin
        queued_scale_known <= 1'b1;
      end
      if (scale_load) begin
        scale_known <= 1'b1;
      end else if (pass_start) begin
        scale_known <= queued_scale_known;
      end
    end
  end

  a_scale_before_beat :
  assert property (@(posedge clk) disable iff (!rst_n || flush) beat_push |-> scale_known);

  // The CORDIC takes the SIG pilot sum only once every pilot is in it
  a_sig_sum_whole :
  assert property (@(posedge clk) disable iff (!rst_n || flush) sig_sum_take |-> !pilot_reading);

  // The fit sums a pilot only once every pilot's CSI is read, so that each weight is taken
  // against the largest exponent of the whole symbol
  a_fit_sum_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n || flush) fit_sum |-> !pilot_reading);

  // A SIG symbol leaves no slope
  a_sig_no_slope :
  assert property (@(posedge clk) disable iff (!rst_n || flush) sig_fitted |-> slope_zero);

  // Nothing of a flushed symbol leaves after the flush
  logic quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet <= 1'b0;
    end else if (flush) begin
      quiet <= 1'b1;
    end else if (symbol_start) begin
      quiet <= 1'b0;
    end
  end

  a_quiet_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> !out_valid);

  // Pass 2 has no beat between its read and its output queue once it is idle
  a_pass_drained :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !reorder_busy |-> !pass_in_flight);

  // No beat in reset
  a_out_reset :
  assert property (@(posedge clk) !rst_n |=> !out_valid);

endmodule
