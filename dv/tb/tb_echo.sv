// Behavioural receiver for testbench self-checks

module tb_echo
  import kd_pkg::*;
  import kd_tb_pkg::*;
#(
    parameter int WIDEST_CHANNEL = 2
) (
    input  logic                   clk,
    input  logic                   rst_n,
    output logic [     GAIN_W-1:0] gain_index,
    output logic                   tvalid,
    input  logic                   tready,
    output logic [AXIS_DATA_W-1:0] tdata,
    output logic [AXIS_KEEP_W-1:0] tkeep,
    output logic                   tlast,
    output logic [    TUSER_W-1:0] tuser,
    input  logic                   psel,
    input  logic                   penable,
    input  logic                   pwrite,
    input  logic [ APB_ADDR_W-1:0] paddr,
    input  logic [ APB_DATA_W-1:0] pwdata,
    output logic [ APB_DATA_W-1:0] prdata,
    output logic                   pready,
    output logic                   pslverr,
    output logic                   rx_start,
    output logic                   rx_end,
    output logic [            2:0] rx_end_reason,
    output logic                   cca_busy,
    output logic                   irq,
    output logic                   rxv_sig_valid,
    output logic                   rxv_quality_valid,
    output logic [      TAG_W-1:0] rxv_seq,
    output logic [            1:0] rxv_format,
    output logic [            1:0] rxv_bw,
    output logic [      MCS_W-1:0] rxv_mcs,
    output logic [   LENGTH_W-1:0] rxv_length,
    output logic                   rxv_aggregated,
    output logic                   rxv_short_gi,
    output logic [       ID_W-1:0] rxv_id,
    output logic                   rxv_uplink,
    output logic [     RSSI_W-1:0] rxv_rssi,
    output logic [      CFO_W-1:0] rxv_cfo,
    output logic [      SNR_W-1:0] rxv_snr,
    output logic [      SFO_W-1:0] rxv_sfo
);

  // Event times after the PPDU's first sample and its computed end
  localparam int unsigned DETECT_LINES = 100;
  localparam int unsigned SIG_LINES = 300;
  localparam int unsigned END_DELAY_CYCLES = 200;
  localparam int unsigned STREAM_DELAY_CYCLES = 100;

  typedef struct {
    int     ppdu;
    longint start_cycle;
    longint sig_cycle;
    longint end_cycle;
    longint end_event_cycle;
    longint stream_cycle;
  } plan_t;

  plan_t plans[$];
  int next_plan;
  int open_plan = -1;
  int stream_mpdu = -1;
  int stream_offset;
  int stream_seq;
  int stream_queue[$];
  int stream_queue_seq[$];
  logic [TAG_W-1:0] seq;
  longint cca_until;
  logic [APB_DATA_W-1:0] registers[int];
  logic [IRQ_BITS-1:0] irq_status;
  int unsigned events[NUM_EVENT_COUNTERS];
  int unsigned ldpc_counts[3];

  // Take one play of the case
  function automatic void schedule_play(longint first_cycle, int cycles_per_sample);
    foreach (case_ppdus[i]) begin
      plan_t   plan;
      exp_ppdu ppdu = case_ppdus[i];
      plan.ppdu = i;
      plan.start_cycle = first_cycle + longint'(ppdu.start_line + DETECT_LINES) * cycles_per_sample;
      plan.sig_cycle = first_cycle + longint'(ppdu.start_line + SIG_LINES) * cycles_per_sample;
      plan.end_cycle = first_cycle + longint'(ppdu.end_line) * cycles_per_sample;
      if (plan.sig_cycle >= plan.end_cycle) plan.sig_cycle = plan.end_cycle - cycles_per_sample;
      if (ppdu.reason inside {REASON_SIG_CRC, REASON_UNSUPPORTED, REASON_FILTERED, REASON_CARRIER_LOST}) begin
        plan.end_event_cycle = plan.sig_cycle + 2;
      end else begin
        plan.end_event_cycle = plan.end_cycle + END_DELAY_CYCLES;
      end
      plan.stream_cycle = plan.end_cycle + STREAM_DELAY_CYCLES;
      plans.push_back(plan);
    end
  endfunction

  // Receive events
  always @(posedge clk) begin
    rx_start <= 1'b0;
    rx_end <= 1'b0;
    rxv_sig_valid <= 1'b0;
    rxv_quality_valid <= 1'b0;
    if (!rst_n) begin
      irq_status <= '0;
      foreach (events[k]) events[k] = 0;
      foreach (ldpc_counts[k]) ldpc_counts[k] = 0;
      next_plan = plans.size();
      open_plan = -1;
      stream_queue.delete();
      stream_queue_seq.delete();
      seq <= '0;
      cca_until = 0;
      cca_busy <= 1'b0;
      rx_end_reason <= '0;
    end else begin
      if (open_plan >= 0) begin
        automatic exp_ppdu ppdu = case_ppdus[plans[open_plan].ppdu];
        if (cycle == plans[open_plan].sig_cycle && ppdu.reason != REASON_SIG_CRC && !ppdu.width_fail) begin
          rxv_sig_valid <= 1'b1;
          irq_status[IRQ_SIG_VALID] <= 1'b1;
          rxv_format <= 2'(ppdu.fmt_code);
          rxv_bw <= 2'(bw_code(ppdu.bw_mhz));
          rxv_mcs <= MCS_W'(ppdu.mcs);
          rxv_length <= LENGTH_W'(ppdu.length);
          rxv_aggregated <= ppdu.aggregated;
          rxv_short_gi <= ppdu.short_gi;
          rxv_id <= ID_W'(ppdu.id);
          rxv_uplink <= ppdu.uplink;
          rxv_rssi <= ppdu.vector_given ? RSSI_W'($rtoi(ppdu.rssi_db + (ppdu.rssi_db < 0 ? -0.5 : 0.5))) : 8'd40;
          rxv_cfo <= ppdu.vector_given ? CFO_W'($rtoi(ppdu.cfo_hz * 16777216.0 / (ppdu.bw_mhz * 1.0e6))) : '0;
        end
        if (cycle == plans[open_plan].end_event_cycle) begin
          rx_end <= 1'b1;
          events[1+int'(ppdu.reason)]++;

          // Count the fewest codewords, failures and iterations the case allows
          if (ppdu.ldpc_given) begin
            ldpc_counts[0] += ppdu.ldpc_codewords_min;
            ldpc_counts[1] += ppdu.ldpc_failed_min;
            ldpc_counts[2] += ppdu.ldpc_codewords_min + ppdu.ldpc_failed_min * (ppdu.ldpc_cap - 1);
          end
          irq_status[IRQ_RX_END] <= 1'b1;
          if (ppdu.reason != REASON_GOOD) irq_status[IRQ_RX_ERROR] <= 1'b1;
          if (ppdu.reason == REASON_OVERFLOW) irq_status[IRQ_OVERFLOW] <= 1'b1;
          rx_end_reason <= 3'(ppdu.reason);
          if (ppdu.reason inside {REASON_GOOD, REASON_CARRIER_LOST, REASON_OVERFLOW}) begin
            rxv_quality_valid <= 1'b1;
            rxv_snr <= ppdu.quality_given ? SNR_W'($rtoi(ppdu.snr_db * 4.0 + 0.5)) : 8'd120;
            rxv_sfo <= ppdu.quality_given ? SFO_W'($rtoi(ppdu.sfo_ppm * 256.0)) : '0;
          end
          for (int i = 0; i < ppdu.mpdu_count; i++) begin
            stream_queue.push_back(ppdu.mpdu_first + i);
            stream_queue_seq.push_back(int'(seq));
          end
          open_plan = -1;
        end
      end else if (next_plan < plans.size() && cycle == plans[next_plan].start_cycle) begin
        rx_start <= 1'b1;
        events[0]++;
        irq_status[IRQ_RX_START] <= 1'b1;
        seq <= seq + 1'b1;
        rxv_seq <= seq + 1'b1;
        open_plan = next_plan;
        next_plan++;
        cca_until = plans[open_plan].end_cycle;
      end
      cca_busy <= (cycle < cca_until);
    end
  end

  // Stream the MPDUs of ended PPDUs
  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
      stream_mpdu = -1;
    end else begin
      if (tvalid && tready) begin
        if (tlast) stream_mpdu = -1;
        tvalid <= 1'b0;
      end
      if (stream_mpdu < 0 && stream_queue.size() > 0) begin
        stream_mpdu = stream_queue.pop_front();
        stream_seq = stream_queue_seq.pop_front();
        stream_offset = 0;
      end
      if (stream_mpdu >= 0 && (!tvalid || tready)) drive_beat();
    end
  end

  // Put the next four bytes on the stream
  function automatic void drive_beat();
    exp_mpdu mpdu = case_mpdus[stream_mpdu];
    int remaining = mpdu.data.size() - stream_offset;
    int count = (remaining > 4) ? 4 : remaining;
    logic [TUSER_W-1:0] user = '0;
    tvalid <= 1'b1;
    for (int lane = 0; lane < 4; lane++) begin
      tdata[8*lane+:8] <= (lane < count) ? mpdu.data[stream_offset+lane] : 8'h00;
    end
    tkeep <= AXIS_KEEP_W'((1 << count) - 1);
    tlast <= (remaining <= 4);
    user[TUSER_SEQ_LSB+:TAG_W] = TAG_W'(stream_seq);
    user[TUSER_SUBFRAME_LSB+:SUBFRAME_W] = SUBFRAME_W'(mpdu.subframe);
    user[TUSER_AGGREGATED] = mpdu.aggregated;
    user[TUSER_RESYNC] = mpdu.resync;
    if (remaining <= 4) begin
      user[TUSER_FCS_OK] = mpdu.fcs_good;
      user[TUSER_TRUNCATED] = mpdu.truncated;
    end
    tuser <= user;
    stream_offset += count;
  endfunction

  // Register port without wait states
  always @(posedge clk) begin
    pready  <= 1'b0;
    pslverr <= 1'b0;
    if (!rst_n) begin
      registers.delete();
    end else if (psel && !penable) begin
      pready <= 1'b1;
      if (refused(int'(paddr), pwrite, pwdata)) begin
        pslverr <= 1'b1;
      end else if (pwrite) begin
        if (paddr == REG_IRQ_STATUS) irq_status <= irq_status & ~pwdata[IRQ_BITS-1:0];
        else registers[int'(paddr)] = pwdata & writable_bits(int'(paddr));
      end else begin
        prdata <= read_register(int'(paddr));
      end
    end
  end

  function automatic bit refused(int address, bit write, logic [APB_DATA_W-1:0] data);
    bit enabled = registers.exists(REG_CTRL) && registers[REG_CTRL][CTRL_RX_ENABLE];
    if (address[1:0] != 2'b00) return 1'b1;
    if (address >= TBL_SIG_LAYOUT) return write && enabled;
    if (address >= REG_DUTY_BASE && address < REG_DUTY_BASE + 4 * NUM_UNITS) return write;
    if (!reset_values.exists(address)) return 1'b1;
    if (!write) return 1'b0;
    if (address inside {REG_BUILD, REG_STATUS, REG_RXV0, REG_RXV1, REG_RXV2, REG_RXV3, REG_SAMPLE_COUNT})
      return 1'b1;
    return address == REG_CHAN && data[2:0] > WIDEST_CHANNEL && data[2:0] != 3'd4;
  endfunction

  function automatic logic [APB_DATA_W-1:0] writable_bits(int address);
    case (address)
      REG_ID_MATCH0, REG_ID_MATCH1: return 32'h0000_07FF;
      REG_CHAN: return 32'h0000_0007;
      REG_COUNT_CLEAR: return 32'h0;
      default: return '1;
    endcase
  endfunction

  function automatic logic [APB_DATA_W-1:0] read_register(int address);
    if (address == REG_STATUS) return cca_busy ? 32'h0000_0062 : 32'h0000_0010;
    if (address == REG_IRQ_STATUS) return 32'(irq_status);
    if (address >= REG_EVENT_BASE && address < REG_EVENT_BASE + 4 * NUM_EVENT_COUNTERS) begin
      return events[(address-REG_EVENT_BASE)/4];
    end
    if (address == REG_LDPC_CODEWORDS) return ldpc_counts[0];
    if (address == REG_LDPC_FAILED) return ldpc_counts[1];
    if (address == REG_LDPC_ITERATIONS) return ldpc_counts[2];
    if (registers.exists(address)) return registers[address];
    if (reset_values.exists(address)) return reset_values[address];
    return '0;
  endfunction

  assign gain_index = 7'd64;
  assign irq = |(irq_status & registers_irq_enable());

  function automatic logic [IRQ_BITS-1:0] registers_irq_enable();
    return registers.exists(REG_IRQ_ENABLE) ? registers[REG_IRQ_ENABLE][IRQ_BITS-1:0] : '0;
  endfunction

endmodule
