// Sample timebase and end comparator

module kd_ctl_timebase
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2
) (
    input logic clk,
    input logic rst_n,

    // ADC
    input logic                    adc_valid[CHAINS],
    input logic signed [ADC_W-1:0] adc_re   [CHAINS],
    input logic signed [ADC_W-1:0] adc_im   [CHAINS],

    // Registered samples
    output logic                      sample_valid,
    output logic signed [  ADC_W-1:0] sample_re   [CHAINS],
    output logic signed [  ADC_W-1:0] sample_im   [CHAINS],
    output logic        [INDEX_W-1:0] sample_index,
    output logic        [INDEX_W-1:0] next_index,
    output logic                      chain_error,

    // End comparator
    input  logic               end_load,
    input  logic [INDEX_W-1:0] end_value,
    input  logic               end_clear,
    output logic               end_armed,
    output logic               end_reached
);

  logic               strobe;
  logic               orphan_strobe;
  logic [INDEX_W-1:0] end_index;

  // Chain 0 sets the sample instant
  assign strobe = adc_valid[0];

  if (CHAINS > 1) begin : g_orphan
    assign orphan_strobe = adc_valid[1] && !adc_valid[0];
  end else begin : g_no_orphan
    assign orphan_strobe = 1'b0;
  end

  // Stamp samples
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_valid <= 1'b0;
      sample_index <= '0;
      next_index   <= '0;
      chain_error  <= 1'b0;
    end else begin
      sample_valid <= strobe;
      chain_error  <= orphan_strobe;
      if (strobe) begin
        sample_index <= next_index;
        next_index   <= next_index + 1'b1;
      end
    end
  end

  // Capture sample data
  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
    always_ff @(posedge clk) begin
      if (strobe) begin
        sample_re[chain] <= adc_re[chain];
        sample_im[chain] <= adc_im[chain];
      end
    end
  end

  // Hold the computed end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_armed <= 1'b0;
      end_index <= '0;
    end else if (end_clear) begin
      end_armed <= 1'b0;
    end else if (end_load) begin
      end_armed <= 1'b1;
      end_index <= end_value;
    end
  end

  assign end_reached = end_armed && index_reached(sample_index, end_index);

endmodule
