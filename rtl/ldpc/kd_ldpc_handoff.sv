// LDPC bank handoff

module kd_ldpc_handoff
  import kd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    // Only the iteration caps are used here.
    // verilator lint_off UNUSEDSIGNAL
    input kd_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    kd_sig_if.sink sig_result,

    // PPDU context, taken with the first beat
    output logic                             ppdu_open,
    output kd_ldpc_len_e                     length,
    output kd_rate_e                         rate,
    output logic         [    LDPC_CW_W-1:0] n_cw,
    output logic         [   LDPC_BIT_W-1:0] shorten_base,
    output logic         [    LDPC_CW_W-1:0] shorten_extra,
    output logic         [   LDPC_BIT_W-1:0] puncture_base,
    output logic         [    LDPC_CW_W-1:0] puncture_extra,
    output logic         [LDPC_REPEAT_W-1:0] repeat_base,
    output logic         [    LDPC_CW_W-1:0] repeat_extra,
    output logic         [  LDPC_ITER_W-1:0] iteration_cap,
    output logic         [        TAG_W-1:0] tag,

    // Assembly
    input  logic                  ppdu_start,
    output logic                  start_allowed,
    output logic                  bank_free,
    output logic                  fill_bank,
    input  logic                  codeword_complete,
    input  logic                  codeword_final,
    input  logic [LDPC_BIT_W-1:0] codeword_bits,
    input  logic                  hold_valid,

    // Decoder
    output logic                   start,
    output logic                   start_bank,
    input  logic                   busy,
    input  logic                   done,
    input  logic                   parity_ok,
    input  logic [LDPC_ITER_W-1:0] iterations,

    // Output
    output logic                  drain_ready,
    output logic                  drain_bank,
    output logic [LDPC_BIT_W-1:0] drain_bits,
    output logic                  drain_final,
    input  logic                  drained,
    input  logic                  ppdu_end,
    input  logic                  beat_pending,

    kd_ldpc_status_if.src status
);

  localparam int unsigned BANKS = 2;

  typedef enum logic [1:0] {
    BANK_FREE    = 2'd0,
    BANK_FULL    = 2'd1,
    BANK_DECODE  = 2'd2,
    BANK_DECODED = 2'd3
  } bank_e;

  bank_e                  bank_state    [BANKS];
  logic  [LDPC_BIT_W-1:0] bank_bits     [BANKS];
  logic                   bank_final    [BANKS];
  logic                   fill_select;
  logic                   decode_select;
  logic                   drain_select;
  logic                   decoding;
  logic                   decode_bank;
  logic                   decode_finish;
  logic                   status_valid;

  // Track the open PPDU
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ppdu_open <= 1'b0;
    end else if (unit.enable) begin
      if (unit.flush) begin
        ppdu_open <= 1'b0;
      end else if (ppdu_start) begin
        ppdu_open <= 1'b1;
      end else if (ppdu_end) begin
        ppdu_open <= 1'b0;
      end
    end
  end

  // Take the context with the first beat
  always_ff @(posedge clk) begin
    if (unit.enable && ppdu_start) begin
      length <= sig_result.ctx.ldpc_params.length;
      n_cw <= sig_result.ctx.ldpc_params.n_cw;
      shorten_base <= sig_result.ctx.ldpc_params.shorten_base;
      shorten_extra <= sig_result.ctx.ldpc_params.shorten_extra;
      puncture_base <= sig_result.ctx.ldpc_params.puncture_base;
      puncture_extra <= sig_result.ctx.ldpc_params.puncture_extra;
      repeat_base <= sig_result.ctx.ldpc_params.repeat_base;
      repeat_extra <= sig_result.ctx.ldpc_params.repeat_extra;
      rate <= sig_result.ctx.rate;
      tag <= sig_result.ctx.tag;
      iteration_cap <= cfg.ldpc_iteration_cap[width_index(sig_result.ctx.bw)];
    end
  end

  // Open a PPDU only once the last one has left the decoder and the output
  assign start_allowed = !busy && !beat_pending;
  assign bank_free = bank_state[fill_select] == BANK_FREE;

  // Start the oldest full bank once the decoder is free, or the bank that completes in this
  // cycle. The core gives a bank to the decoder only from the cycle after start, so the last
  // line still reaches it through the line port.
  assign start = unit.enable && !unit.flush && !decoding && !busy &&
      ((bank_state[decode_select] == BANK_FULL) ||
       (codeword_complete && (fill_select == decode_select)));
  assign start_bank = decode_select;
  assign decode_finish = unit.enable && !unit.flush && decoding && done;

  // Point the line port away from the bank that the decoder reads, which shares its read port.
  // The assembly writes only while bank_free holds, so the flip never redirects a write.
  assign fill_bank = (decoding && (fill_select == decode_bank)) ? !fill_select : fill_select;

  // Hand the banks on from assembly to the decoder to the output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_state[bank] <= BANK_FREE;
      end
      fill_select <= 1'b0;
      decode_select <= 1'b0;
      drain_select <= 1'b0;
      decoding <= 1'b0;
      decode_bank <= 1'b0;
    end else if (unit.enable) begin
      if (unit.flush) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          bank_state[bank] <= BANK_FREE;
        end
        fill_select <= 1'b0;
        decode_select <= 1'b0;
        drain_select <= 1'b0;
        decoding <= 1'b0;
      end else begin
        if (codeword_complete) begin
          bank_state[fill_select] <= BANK_FULL;
          fill_select <= !fill_select;
        end
        if (start) begin
          bank_state[decode_select] <= BANK_DECODE;
          decode_select <= !decode_select;
          decoding <= 1'b1;
          decode_bank <= decode_select;
        end
        if (decode_finish) begin
          bank_state[decode_bank] <= BANK_DECODED;
          decoding <= 1'b0;
        end
        if (drained) begin
          bank_state[drain_select] <= BANK_FREE;
          drain_select <= !drain_select;
        end
      end
    end
  end

  // Keep each bank's information bits and final flag for the output
  always_ff @(posedge clk) begin
    if (unit.enable && codeword_complete) begin
      bank_bits[fill_select]  <= codeword_bits;
      bank_final[fill_select] <= codeword_final;
    end
  end

  // Show the drain pointer's bank to the output
  assign drain_ready = bank_state[drain_select] == BANK_DECODED;
  assign drain_bank  = drain_select;
  assign drain_bits  = bank_bits[drain_select];
  assign drain_final = bank_final[drain_select];

  // Report each decoded codeword
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_valid <= 1'b0;
    end else if (unit.enable) begin
      status_valid <= decode_finish;
    end
  end

  always_ff @(posedge clk) begin
    if (unit.enable && decode_finish) begin
      status.parity_ok  <= parity_ok;
      status.iterations <= iterations;
      status.tag        <= tag;
    end
  end

  assign status.codeword_done = rst_n && unit.enable && status_valid;
  assign unit.idle = !ppdu_open && !beat_pending && !status_valid && !busy && !hold_valid;

endmodule
