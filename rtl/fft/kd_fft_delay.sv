// FFT feedback delay line

module kd_fft_delay #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             advance,
    input  logic [WIDTH-1:0] write_data,
    output logic [WIDTH-1:0] read_data
);

  // Lines over this size go to a RAM macro
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  if (DEPTH == 1) begin : g_register
    // A single register needs no pointer
    logic unused_reset;

    assign unused_reset = rst_n;

    always_ff @(posedge clk) begin
      if (advance) begin
        read_data <= write_data;
      end
    end

  end else begin : g_circular
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic [ADDR_W-1:0] pointer;

    // Step the shared pointer
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pointer <= '0;
      end else if (advance) begin
        pointer <= pointer + 1'b1;
      end
    end

    if (DEPTH * WIDTH > FLOP_LIMIT_BITS) begin : g_ram
      // Read the next slot one cycle ahead to cover the RAM latency
      kd_ram_1r1w #(
          .WORDS(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk          (clk),
          .write_enable (advance),
          .write_address(pointer),
          .write_data   (write_data),
          .read_enable  (advance),
          .read_address (pointer + 1'b1),
          .read_data    (read_data)
      );
    end else begin : g_flops
      logic [WIDTH-1:0] line[DEPTH];

      assign read_data = line[pointer];

      always_ff @(posedge clk) begin
        if (advance) begin
          line[pointer] <= write_data;
        end
      end
    end

  end

endmodule
