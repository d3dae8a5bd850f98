// Codeword status of the LDPC handoff, design and mutant M31

module m31_gold
  import kd_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   enable,
    input  logic                   flush,
    input  logic                   decoding,
    input  logic                   done,
    input  logic                   parity_ok,
    input  logic [LDPC_ITER_W-1:0] iterations,
    input  logic [      TAG_W-1:0] tag,
    output logic                   codeword_done,
    output logic                   status_parity_ok,
    output logic [LDPC_ITER_W-1:0] status_iterations,
    output logic [      TAG_W-1:0] status_tag
);
  logic decode_finish;
  logic status_valid;

  assign decode_finish = enable && !flush && decoding && done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_valid <= 1'b0;
    end else if (enable) begin
      status_valid <= decode_finish;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && decode_finish) begin
      status_parity_ok  <= parity_ok;
      status_iterations <= iterations;
      status_tag        <= tag;
    end
  end

  assign codeword_done = rst_n && enable && status_valid;
endmodule

module m31_gate
  import kd_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   enable,
    input  logic                   flush,
    input  logic                   decoding,
    input  logic                   done,
    input  logic                   parity_ok,
    input  logic [LDPC_ITER_W-1:0] iterations,
    input  logic [      TAG_W-1:0] tag,
    output logic                   codeword_done,
    output logic                   status_parity_ok,
    output logic [LDPC_ITER_W-1:0] status_iterations,
    output logic [      TAG_W-1:0] status_tag
);
  logic decode_finish;
  logic status_valid;

  assign decode_finish = enable && !flush && decoding && done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_valid <= 1'b0;
    end else if (enable) begin
      status_valid <= decode_finish;
    end
  end

  always_ff @(posedge clk) begin
    if (enable || decode_finish) begin
      status_parity_ok  <= parity_ok;
      status_iterations <= iterations;
      status_tag        <= tag;
    end
  end

  assign codeword_done = rst_n && enable && status_valid;
endmodule

// The status fields are defined only with codeword_done, and kd_ctl reads them only then, so
// the miter compares them in those cycles. Both copies start from reset.
module m31_miter
  import kd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   enable,
    input logic                   flush,
    input logic                   decoding,
    input logic                   done,
    input logic                   parity_ok,
    input logic [LDPC_ITER_W-1:0] iterations,
    input logic [      TAG_W-1:0] tag
);
  logic                   gold_done;
  logic                   gold_parity_ok;
  logic [LDPC_ITER_W-1:0] gold_iterations;
  logic [      TAG_W-1:0] gold_tag;
  logic                   gate_done;
  logic                   gate_parity_ok;
  logic [LDPC_ITER_W-1:0] gate_iterations;
  logic [      TAG_W-1:0] gate_tag;
  logic                   started = 1'b0;

  m31_gold u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .flush(flush),
      .decoding(decoding),
      .done(done),
      .parity_ok(parity_ok),
      .iterations(iterations),
      .tag(tag),
      .codeword_done(gold_done),
      .status_parity_ok(gold_parity_ok),
      .status_iterations(gold_iterations),
      .status_tag(gold_tag)
  );

  m31_gate u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .flush(flush),
      .decoding(decoding),
      .done(done),
      .parity_ok(parity_ok),
      .iterations(iterations),
      .tag(tag),
      .codeword_done(gate_done),
      .status_parity_ok(gate_parity_ok),
      .status_iterations(gate_iterations),
      .status_tag(gate_tag)
  );

  // Hold reset in the first cycle
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Compare the pulse, and the fields while it is high
  always_comb begin
    if (started) begin
      assert (gold_done == gate_done);
      if (gold_done) begin
        assert (gold_parity_ok == gate_parity_ok);
        assert (gold_iterations == gate_iterations);
        assert (gold_tag == gate_tag);
      end
    end
  end
endmodule
