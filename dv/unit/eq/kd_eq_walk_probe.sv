// Walk margin probe

module kd_eq_walk_probe
  import kd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic estimate_ready,
    input logic tone_valid,
    input logic tone_first,
    input logic tone_last,
    input kd_sym_e tone_symbol,
    input logic [DATA_INDEX_W-1:0] tone_index,
    input logic [3:0] tone_size_log2,
    input logic sig_done
);

  longint cycle;
  longint ready_rise;
  longint ready_fall;
  longint sig_last;
  longint symbol_last;
  kd_sym_e last_symbol;
  logic ready_q;
  logic walked;

  // Time the walks against the first tone of the next SIG or data symbol
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      ready_rise <= 0;
      ready_fall <= 0;
      sig_last <= 0;
      symbol_last <= 0;
      last_symbol <= SYM_LTF1A;
      ready_q <= 1'b0;
      walked <= 1'b0;
    end else begin
      cycle   <= cycle + 1;
      ready_q <= estimate_ready;
      if (!estimate_ready && ready_q) begin
        ready_fall <= cycle;
        walked <= 1'b1;
      end
      if (estimate_ready && !ready_q) ready_rise <= cycle;
      if (tone_valid && tone_last) begin
        symbol_last <= cycle;
        last_symbol <= tone_symbol;
        if (is_sig_symbol(tone_symbol)) sig_last <= cycle;
      end
      if (sig_done) begin
        $display("walk_probe: %m: SIG result %0d cycles after the last SIG tone", cycle - sig_last);
      end
      if (tone_valid && tone_first && (is_sig_symbol(tone_symbol) || tone_symbol == SYM_DATA)) begin
        if (walked) begin
          $display(
              "walk_probe: %m: %s", {
              $sformatf("%s %0d, %0d-point: estimate ready %0d cycles before the first tone, ",
                        tone_symbol.name(), tone_index, 1 << tone_size_log2,
                        estimate_ready ? cycle - ready_rise : -1),
              $sformatf("%0d cycles after the last tone of %s, last walk %0d cycles",
                        ready_rise - symbol_last, last_symbol.name(), ready_rise - ready_fall)});
        end
        walked <= 1'b0;
      end
    end
  end

endmodule

bind kd_eq kd_eq_walk_probe u_walk_probe (
    .clk(clk),
    .rst_n(rst_n),
    .estimate_ready(weights.estimate_ready),
    .tone_valid(tones.valid),
    .tone_first(tones.first),
    .tone_last(tones.last),
    .tone_symbol(tones.tag.sym),
    .tone_index(tones.tag.data_index),
    .tone_size_log2(tones.size_log2),
    .sig_done(sig_result.done)
);
