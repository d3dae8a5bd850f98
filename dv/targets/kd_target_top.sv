// Testbench with counter readout

module kd_target_top;
  import kd_pkg::*;
  import kd_tb_pkg::*;

  tb_top tb ();

  int unsigned rx_starts;
  int counter_wait;
  longint unsigned ldpc_beats;
  longint unsigned ldpc_stalls;
  longint unsigned eq_stalls;
  int unsigned codewords;

  // Count rx_start out of reset
  always @(posedge tb.clk) begin
    if (tb.rst_n === 1'b1 && tb.rx_start === 1'b1) rx_starts++;
  end

  // Count LLR beats offered to the LDPC decoder and the cycles it holds one back
  always @(posedge tb.clk) begin
    if (tb.rst_n === 1'b1 && tb.u_dut.u_core.ldpc_soft_bits.valid === 1'b1) begin
      if (tb.u_dut.u_core.ldpc_soft_bits.ready === 1'b1) ldpc_beats++;
      else ldpc_stalls++;
    end
    if (tb.rst_n === 1'b1 && tb.u_dut.u_core.equalized.valid === 1'b1 &&
        tb.u_dut.u_core.equalized.ready !== 1'b1) begin
      eq_stalls++;
    end
  end

  // Report each decoded LDPC codeword
  always @(posedge tb.clk) begin
    if (tb.rst_n === 1'b1 && tb.u_dut.u_core.ldpc_status.codeword_done === 1'b1) begin
      note($sformatf("ldpc codeword %0d done, parity %0d, %0d iterations", codewords,
                     tb.u_dut.u_core.ldpc_status.parity_ok,
                     tb.u_dut.u_core.ldpc_status.iterations));
      codewords++;
    end
  end

  // Read the counters once the sample file has played and the receiver has drained
  initial begin
    logic [APB_DATA_W-1:0] data;
    if (!$value$plusargs("counter_wait=%d", counter_wait)) counter_wait = 20000;
    wait (tb.play_active === 1'b1);
    wait (tb.play_active === 1'b0);
    repeat (counter_wait) @(posedge tb.clk);
    note("reading the counters");
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      tb.u_apb.read(REG_DUTY_BASE + APB_ADDR_W'(4 * unit), data, "counter_read");
      note($sformatf("counter duty %0d %0d", unit, data));
    end
    for (int event_index = 0; event_index < 7; event_index++) begin
      tb.u_apb.read(REG_EVENT_BASE + APB_ADDR_W'(4 * event_index), data, "counter_read");
      note($sformatf("counter event %0d %0d", event_index, data));
    end
    note($sformatf("counter rx_start %0d", rx_starts));
    note($sformatf("counter ldpc_beats %0d", ldpc_beats));
    note($sformatf("counter ldpc_stalls %0d", ldpc_stalls));
    note($sformatf("counter eq_stalls %0d", eq_stalls));
  end

endmodule
