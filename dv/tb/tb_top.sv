// Receiver top-level testbench

module tb_top;
  import kd_pkg::*;
  import kd_tb_pkg::*;

`ifdef KD_BUILD_STA
  localparam int unsigned CHAINS = 1;
  localparam string BUILD_NAME = "sta";
`else
  localparam int unsigned CHAINS = 2;
  localparam string BUILD_NAME = "ap";
`endif

  localparam longint DEFAULT_MAX_CYCLES = 3_000_000;
  localparam int unsigned RESET_CYCLES = 16;
  localparam longint WATCHDOG_BROKEN_BUDGET = 5000;
  localparam int STATUS_READ_CYCLES = 2;
  localparam int IDLE_STREAM_CYCLES = 256;

  logic clk;
  logic rst_n;

  // ADC side
  logic              strobe;
  int                antenna_re    [TB_CHAINS];
  int                antenna_im    [TB_CHAINS];
  logic              adc_valid     [TB_CHAINS];
  logic [ADC_W-1:0]  adc_i         [TB_CHAINS];
  logic [ADC_W-1:0]  adc_q         [TB_CHAINS];
  logic [GAIN_W-1:0] gain_index    [TB_CHAINS];
  logic              lone_strobe = 1'b0;

  // Stream, register port and events
  logic                   m_axis_tvalid;
  logic                   m_axis_tready;
  logic [AXIS_DATA_W-1:0] m_axis_tdata;
  logic [AXIS_KEEP_W-1:0] m_axis_tkeep;
  logic                   m_axis_tlast;
  logic [    TUSER_W-1:0] m_axis_tuser;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [ APB_ADDR_W-1:0] paddr;
  logic [ APB_DATA_W-1:0] pwdata;
  logic [            3:0] pstrb;
  logic [            2:0] pprot;
  logic [ APB_DATA_W-1:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   rx_start;
  logic                   rx_end;
  logic [            2:0] rx_end_reason;
  logic                   cca_busy;
  logic                   irq;
  logic                   rxv_sig_valid;
  logic                   rxv_quality_valid;
  logic [      TAG_W-1:0] rxv_seq;
  logic [            1:0] rxv_format;
  logic [            1:0] rxv_bw;
  logic [      MCS_W-1:0] rxv_mcs;
  logic [   LENGTH_W-1:0] rxv_length;
  logic                   rxv_aggregated;
  logic                   rxv_short_gi;
  logic [       ID_W-1:0] rxv_id;
  logic                   rxv_uplink;
  logic                   rxv_smoothing;
  logic                   rxv_traveling_pilots;
  logic [            1:0] rxv_response;
  logic [     RSSI_W-1:0] rxv_rssi;
  logic [      CFO_W-1:0] rxv_cfo;
  logic [      SNR_W-1:0] rxv_snr;
  logic [      SFO_W-1:0] rxv_sfo;

  // Device and self-check outputs
  logic dut_m_axis_tvalid;
  logic echo_m_axis_tvalid;
  logic [AXIS_DATA_W-1:0] dut_m_axis_tdata;
  logic [AXIS_DATA_W-1:0] echo_m_axis_tdata;
  logic [AXIS_KEEP_W-1:0] dut_m_axis_tkeep;
  logic [AXIS_KEEP_W-1:0] echo_m_axis_tkeep;
  logic dut_m_axis_tlast;
  logic echo_m_axis_tlast;
  logic [TUSER_W-1:0] dut_m_axis_tuser;
  logic [TUSER_W-1:0] echo_m_axis_tuser;
  logic [APB_DATA_W-1:0] dut_prdata;
  logic [APB_DATA_W-1:0] echo_prdata;
  logic dut_pready;
  logic echo_pready;
  logic dut_pslverr;
  logic echo_pslverr;
  logic dut_rx_start;
  logic echo_rx_start;
  logic dut_rx_end;
  logic echo_rx_end;
  logic [2:0] dut_rx_end_reason;
  logic [2:0] echo_rx_end_reason;
  logic dut_cca_busy;
  logic echo_cca_busy;
  logic dut_irq;
  logic echo_irq;
  logic dut_rxv_sig_valid;
  logic echo_rxv_sig_valid;
  logic dut_rxv_quality_valid;
  logic echo_rxv_quality_valid;
  logic [TAG_W-1:0] dut_rxv_seq;
  logic [TAG_W-1:0] echo_rxv_seq;
  logic [1:0] dut_rxv_format;
  logic [1:0] echo_rxv_format;
  logic [1:0] dut_rxv_bw;
  logic [1:0] echo_rxv_bw;
  logic [MCS_W-1:0] dut_rxv_mcs;
  logic [MCS_W-1:0] echo_rxv_mcs;
  logic [LENGTH_W-1:0] dut_rxv_length;
  logic [LENGTH_W-1:0] echo_rxv_length;
  logic dut_rxv_aggregated;
  logic echo_rxv_aggregated;
  logic dut_rxv_short_gi;
  logic echo_rxv_short_gi;
  logic [ID_W-1:0] dut_rxv_id;
  logic [ID_W-1:0] echo_rxv_id;
  logic dut_rxv_uplink;
  logic echo_rxv_uplink;
  logic [RSSI_W-1:0] dut_rxv_rssi;
  logic [RSSI_W-1:0] echo_rxv_rssi;
  logic [CFO_W-1:0] dut_rxv_cfo;
  logic [CFO_W-1:0] echo_rxv_cfo;
  logic [SNR_W-1:0] dut_rxv_snr;
  logic [SNR_W-1:0] echo_rxv_snr;
  logic [SFO_W-1:0] dut_rxv_sfo;
  logic [SFO_W-1:0] echo_rxv_sfo;
  logic [GAIN_W-1:0] dut_gain_index[TB_CHAINS];
  logic [GAIN_W-1:0] echo_gain_index;
  bit echo_mode;
  logic dut_rst_n;
  logic dut_psel;

  // Run settings
  string case_stem;
  string tables_path;
  string out_dir;
  string scenario;
  longint max_cycles;
  int cycles_per_sample;
  int repeat_count;
  int pre_lines;
  int post_lines;
  int pad_noise;
  int drain_cycles;
  int reset_line;
  int chan_between;
  string next_case;
  string pilot_tables;
  bit finished;
  bit reset_on_stream;
  bit irq_checks;
  bit read_back_all;
  int enable_line;
  int disable_line;
  string reset_state;

  // Player state
  bit play_active;
  int play_line;
  int play_lines;
  int strobe_phase;
  int unsigned noise_state = 32'h9e37_79b9;
  int current_play;
  int antenna_line = -1;
  int antenna_play = -1;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
`ifdef KD_BUILD_STA
  kd_rx_sta u_dut (
      .clk(clk),
      .rst_n(dut_rst_n),
      .adc0_valid(adc_valid[0]),
      .adc0_i(adc_i[0]),
      .adc0_q(adc_q[0]),
      .gain0_index(dut_gain_index[0]),
`else
  kd_rx_ap u_dut (
      .clk(clk),
      .rst_n(dut_rst_n),
      .adc0_valid(adc_valid[0]),
      .adc0_i(adc_i[0]),
      .adc0_q(adc_q[0]),
      .gain0_index(dut_gain_index[0]),
      .adc1_valid(adc_valid[1] | lone_strobe),
      .adc1_i(adc_i[1]),
      .adc1_q(adc_q[1]),
      .gain1_index(dut_gain_index[1]),
`endif
      .m_axis_tvalid(dut_m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(dut_m_axis_tdata),
      .m_axis_tkeep(dut_m_axis_tkeep),
      .m_axis_tlast(dut_m_axis_tlast),
      .m_axis_tuser(dut_m_axis_tuser),
      .psel(dut_psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(dut_prdata),
      .pready(dut_pready),
      .pslverr(dut_pslverr),
      .rx_start(dut_rx_start),
      .rx_end(dut_rx_end),
      .rx_end_reason(dut_rx_end_reason),
      .cca_busy(dut_cca_busy),
      .irq(dut_irq),
      .rxv_sig_valid(dut_rxv_sig_valid),
      .rxv_quality_valid(dut_rxv_quality_valid),
      .rxv_seq(dut_rxv_seq),
      .rxv_format(dut_rxv_format),
      .rxv_bw(dut_rxv_bw),
      .rxv_mcs(dut_rxv_mcs),
      .rxv_length(dut_rxv_length),
      .rxv_aggregated(dut_rxv_aggregated),
      .rxv_short_gi(dut_rxv_short_gi),
      .rxv_id(dut_rxv_id),
      .rxv_uplink(dut_rxv_uplink),
      .rxv_smoothing(rxv_smoothing),
      .rxv_traveling_pilots(rxv_traveling_pilots),
      .rxv_response(rxv_response),
      .rxv_rssi(dut_rxv_rssi),
      .rxv_cfo(dut_rxv_cfo),
      .rxv_snr(dut_rxv_snr),
      .rxv_sfo(dut_rxv_sfo)
  );

`ifdef KD_BUILD_STA
  assign dut_gain_index[1] = 7'd64;
`endif

  // Select the device or the behavioural receiver, which keeps the device in reset
  assign dut_rst_n = rst_n && !echo_mode;
  assign dut_psel = psel && !echo_mode;
  assign m_axis_tvalid = echo_mode ? echo_m_axis_tvalid : dut_m_axis_tvalid;
  assign m_axis_tdata = echo_mode ? echo_m_axis_tdata : dut_m_axis_tdata;
  assign m_axis_tkeep = echo_mode ? echo_m_axis_tkeep : dut_m_axis_tkeep;
  assign m_axis_tlast = echo_mode ? echo_m_axis_tlast : dut_m_axis_tlast;
  assign m_axis_tuser = echo_mode ? echo_m_axis_tuser : dut_m_axis_tuser;
  assign prdata = echo_mode ? echo_prdata : dut_prdata;
  assign pready = echo_mode ? echo_pready : dut_pready;
  assign pslverr = echo_mode ? echo_pslverr : dut_pslverr;
  assign rx_start = echo_mode ? echo_rx_start : dut_rx_start;
  assign rx_end = echo_mode ? echo_rx_end : dut_rx_end;
  assign rx_end_reason = echo_mode ? echo_rx_end_reason : dut_rx_end_reason;
  assign cca_busy = echo_mode ? echo_cca_busy : dut_cca_busy;
  assign irq = echo_mode ? echo_irq : dut_irq;
  assign rxv_sig_valid = echo_mode ? echo_rxv_sig_valid : dut_rxv_sig_valid;
  assign rxv_quality_valid = echo_mode ? echo_rxv_quality_valid : dut_rxv_quality_valid;
  assign rxv_seq = echo_mode ? echo_rxv_seq : dut_rxv_seq;
  assign rxv_format = echo_mode ? echo_rxv_format : dut_rxv_format;
  assign rxv_bw = echo_mode ? echo_rxv_bw : dut_rxv_bw;
  assign rxv_mcs = echo_mode ? echo_rxv_mcs : dut_rxv_mcs;
  assign rxv_length = echo_mode ? echo_rxv_length : dut_rxv_length;
  assign rxv_aggregated = echo_mode ? echo_rxv_aggregated : dut_rxv_aggregated;
  assign rxv_short_gi = echo_mode ? echo_rxv_short_gi : dut_rxv_short_gi;
  assign rxv_id = echo_mode ? echo_rxv_id : dut_rxv_id;
  assign rxv_uplink = echo_mode ? echo_rxv_uplink : dut_rxv_uplink;
  assign rxv_rssi = echo_mode ? echo_rxv_rssi : dut_rxv_rssi;
  assign rxv_cfo = echo_mode ? echo_rxv_cfo : dut_rxv_cfo;
  assign rxv_snr = echo_mode ? echo_rxv_snr : dut_rxv_snr;
  assign rxv_sfo = echo_mode ? echo_rxv_sfo : dut_rxv_sfo;
  for (genvar chain = 0; chain < TB_CHAINS; chain++) begin : g_gain
    assign gain_index[chain] = echo_mode ? echo_gain_index : dut_gain_index[chain];
  end

  // ADC models
  for (genvar chain = 0; chain < TB_CHAINS; chain++) begin : g_adc
    tb_adc #(
        .CHAIN(chain)
    ) u_adc (
        .clk(clk),
        .rst_n(rst_n),
        .strobe(strobe),
        .antenna_re(antenna_re[chain]),
        .antenna_im(antenna_im[chain]),
        .gain_index(gain_index[chain]),
        .adc_valid(adc_valid[chain]),
        .adc_i(adc_i[chain]),
        .adc_q(adc_q[chain])
    );
  end

  tb_echo #(
      .WIDEST_CHANNEL(CHAINS == 1 ? 1 : 2)
  ) u_echo (
      .clk(clk),
      .rst_n(rst_n),
      .gain_index(echo_gain_index),
      .tvalid(echo_m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata(echo_m_axis_tdata),
      .tkeep(echo_m_axis_tkeep),
      .tlast(echo_m_axis_tlast),
      .tuser(echo_m_axis_tuser),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(echo_prdata),
      .pready(echo_pready),
      .pslverr(echo_pslverr),
      .rx_start(echo_rx_start),
      .rx_end(echo_rx_end),
      .rx_end_reason(echo_rx_end_reason),
      .cca_busy(echo_cca_busy),
      .irq(echo_irq),
      .rxv_sig_valid(echo_rxv_sig_valid),
      .rxv_quality_valid(echo_rxv_quality_valid),
      .rxv_seq(echo_rxv_seq),
      .rxv_format(echo_rxv_format),
      .rxv_bw(echo_rxv_bw),
      .rxv_mcs(echo_rxv_mcs),
      .rxv_length(echo_rxv_length),
      .rxv_aggregated(echo_rxv_aggregated),
      .rxv_short_gi(echo_rxv_short_gi),
      .rxv_id(echo_rxv_id),
      .rxv_uplink(echo_rxv_uplink),
      .rxv_rssi(echo_rxv_rssi),
      .rxv_cfo(echo_rxv_cfo),
      .rxv_snr(echo_rxv_snr),
      .rxv_sfo(echo_rxv_sfo)
  );

  tb_gain #(
      .CHAINS(CHAINS)
  ) u_gain (
      .clk(clk),
      .rst_n(rst_n),
      .strobe(strobe),
      .line(antenna_line),
      .play(antenna_play),
      .adc_valid(adc_valid),
      .adc_i(adc_i),
      .adc_q(adc_q),
      .gain(gain_index)
  );

  tb_apb u_apb (
      .clk(clk),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  tb_axis_sink u_sink (
      .clk(clk),
      .rst_n(rst_n),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata(m_axis_tdata),
      .tkeep(m_axis_tkeep),
      .tlast(m_axis_tlast),
      .tuser(m_axis_tuser)
  );

  tb_scoreboard u_scoreboard (
      .clk(clk),
      .rst_n(rst_n),
      .rx_start(rx_start),
      .rx_end(rx_end),
      .rx_end_reason(rx_end_reason),
      .cca_busy(cca_busy),
      .rxv_sig_valid(rxv_sig_valid),
      .rxv_quality_valid(rxv_quality_valid),
      .rxv_seq(rxv_seq),
      .rxv_format(rxv_format),
      .rxv_bw(rxv_bw),
      .rxv_mcs(rxv_mcs),
      .rxv_length(rxv_length),
      .rxv_aggregated(rxv_aggregated),
      .rxv_short_gi(rxv_short_gi),
      .rxv_id(rxv_id),
      .rxv_uplink(rxv_uplink),
      .rxv_rssi(rxv_rssi),
      .rxv_cfo(rxv_cfo),
      .rxv_snr(rxv_snr),
      .rxv_sfo(rxv_sfo)
  );

  tb_cover u_cover (
      .clk(clk),
      .rst_n(rst_n),
      .rx_end(rx_end),
      .rx_end_reason(rx_end_reason),
      .rxv_format(rxv_format),
      .rxv_bw(rxv_bw),
      .rxv_mcs(rxv_mcs),
      .rxv_short_gi(rxv_short_gi),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tlast(m_axis_tlast),
      .tuser(m_axis_tuser),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pready(pready),
      .pslverr(pslverr)
  );

  // A beat taken frees the buffer that an overflow left full
  always @(posedge clk) begin
    if (rst_n !== 1'b1 || (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1)) u_scoreboard.buffer_full = 1'b0;
  end

  // Pilot pattern and polarity wraps of every good PPDU
  always @(posedge clk) begin
    if (rst_n === 1'b1 && rx_end === 1'b1 && rx_end_reason === 3'(REASON_GOOD)) begin
      automatic bit traveling = rxv_traveling_pilots === 1'b1;
      fork
        begin
          @(posedge clk);
          if (u_scoreboard.last_closed >= 0) sample_pilots(u_scoreboard.ppdus[u_scoreboard.last_closed], traveling);
        end
      join_none
    end
  end

  function automatic void sample_pilots(exp_ppdu ppdu, bit traveling);
    int patterns = 0;
    foreach (write_addr[i]) begin
      if (write_addr[i] == int'(TBL_TP_COUNT) + 4 * table_index(ppdu.bw_mhz)) patterns = write_data[i] & 32'h3F;
    end
    u_cover.sample_pilots(traveling && patterns > 0 && ppdu.n_sym > patterns, ppdu.n_sym > 127);
  endfunction

  // Outputs inactive in reset, from the second reset cycle on
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    reset_seen <= (rst_n === 1'b0);
    if (rst_n === 1'b0 && reset_seen) begin
      check({rx_start, rx_end, rxv_sig_valid, rxv_quality_valid, cca_busy, irq, pready, pslverr}
            === {corrupt("reset_outputs"), 7'b0},
            "reset_outputs",
            $sformatf("in reset: rx_start %b rx_end %b sig_valid %b quality_valid %b cca %b irq %b pready %b pslverr %b",
                      rx_start, rx_end, rxv_sig_valid, rxv_quality_valid, cca_busy, irq, pready,
                      pslverr));
      for (int chain = 0; chain < CHAINS; chain++) begin
        check(gain_index[chain] === 7'd64, "reset_outputs",
              $sformatf("in reset: gain%0d_index %0d, expected 64", chain, gain_index[chain]));
      end
    end
  end

  // Draw one Gaussian value of the given rms
  function automatic int gaussian(int rms);
    real u1;
    real u2;
    u1 = (real'(xorshift(noise_state) % 32'hFFFFFF) + 1.0) / real'(32'h1000000);
    u2 = real'(xorshift(noise_state) % 32'hFFFFFF) / real'(32'h1000000);
    return int'($sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2) * rms);
  endfunction

  // Sample player, one strobe every cycles_per_sample
  always @(posedge clk) begin
    if (strobe_phase >= cycles_per_sample - 1) strobe_phase <= 0;
    else strobe_phase <= strobe_phase + 1;
    strobe <= (strobe_phase == 0);
    if (strobe_phase == 0) begin
      if (play_active) begin
        for (int chain = 0; chain < TB_CHAINS; chain++) begin
          automatic int source = (chain < file_chains) ? chain : 0;
          antenna_re[chain] <= at_play_level(sample_re[source][play_line]);
          antenna_im[chain] <= at_play_level(sample_im[source][play_line]);
        end
        antenna_line <= play_line;
        antenna_play <= current_play;
        play_line++;
        if (play_line >= play_lines) play_active = 1'b0;
      end else begin
        antenna_line <= -1;
        for (int chain = 0; chain < TB_CHAINS; chain++) begin
          antenna_re[chain] <= (pad_noise > 0) ? gaussian(pad_noise) : 0;
          antenna_im[chain] <= (pad_noise > 0) ? gaussian(pad_noise) : 0;
        end
      end
    end
  end

  // Scale a sample by the level of the current play, given by +play_levels in dB
  real play_levels_db[$];
  real play_factor = 1.0;

  function automatic int at_play_level(int value);
    if (play_factor == 1.0) return value;
    return int'($floor(value * play_factor + 0.5));
  endfunction

  function automatic void set_play_level(int play);
    real level_db;
    if (play_levels_db.size() == 0) return;
    level_db = play_levels_db[play < play_levels_db.size() ? play : play_levels_db.size() - 1];
    play_factor = $pow(10.0, level_db / 20.0);
    note($sformatf("play %0d at %.1f dB against the case's samples", play, level_db));
  endfunction

  // Interrupt checks after every rx_end
  always @(posedge clk) begin
    if (irq_checks && rst_n === 1'b1 && rx_end === 1'b1) begin
      fork
        begin
          @(posedge clk);
          if (u_scoreboard.last_closed >= 0) check_interrupts(u_scoreboard.ppdus[u_scoreboard.last_closed]);
        end
      join_none
    end
  end

  // Read STATUS when the receiver must be back in listen
  int next_probe;
  always @(posedge clk) begin
    while (next_probe < u_scoreboard.ppdus.size()
           && cycle > u_scoreboard.release_due(next_probe) - STATUS_READ_CYCLES)
      next_probe++;
    if (rst_n === 1'b1 && next_probe < u_scoreboard.ppdus.size()
        && cycle == u_scoreboard.release_due(next_probe) - STATUS_READ_CYCLES
        && !u_scoreboard.ppdus[next_probe].aborted && !u_scoreboard.next_in_air(next_probe)
        && !u_scoreboard.open_outcome(next_probe) && !u_scoreboard.listen_after_end(next_probe)) begin
      fork
        probe_listen(next_probe);
      join_none
    end
  end

  // Read STATUS 64 cycles after the later of the computed end and the rx_end of a PPDU with no
  // data symbol
  always @(posedge clk) begin
    if (rst_n === 1'b1 && rx_end === 1'b1) begin
      fork
        begin
          @(posedge clk);
          if (u_scoreboard.last_closed >= 0 && u_scoreboard.listen_after_end(u_scoreboard.last_closed)) begin
            automatic int index = u_scoreboard.last_closed;
            automatic longint due = cycle + LISTEN_LIMIT_CYCLES - STATUS_READ_CYCLES - 1;
            if (u_scoreboard.release_due(index) - STATUS_READ_CYCLES > due) due = u_scoreboard.release_due(index) - STATUS_READ_CYCLES;
            while (cycle < due) @(posedge clk);
            probe_listen(index);
          end
        end
      join_none
    end
  end

  task automatic probe_listen(int index);
    logic [APB_DATA_W-1:0] data;
    exp_ppdu ppdu = u_scoreboard.ppdus[index];
    u_apb.read(REG_STATUS, data, "listen_status");
    void'(corrupt("listen_status"));
    check(data[1:0] === 2'd0, "listen_status",
          $sformatf("PPDU %0d of play %0d: STATUS 0x%08x, front state %0d at %0d cycles after the computed end",
                    ppdu.index, ppdu.play, data, data[1:0], cycle - ppdu.end_cycle));
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle == ((break_name == "watchdog") ? WATCHDOG_BROKEN_BUDGET : max_cycles)) begin
      void'(corrupt("watchdog"));
      check(0, "watchdog", $sformatf("cycle budget of %0d used up in scenario %s", max_cycles, scenario));
      finish_run();
    end
  end

  // Wait for a number of sample strobes
  task automatic wait_lines(int lines);
    repeat (lines * cycles_per_sample) @(posedge clk);
  endtask

  // Play the case's sample file once and register its expectations
  task automatic play_case(int play);
    while (strobe_phase != cycles_per_sample - 1) @(posedge clk);
    play_line = 0;
    current_play = play;
    set_play_level(play);
    play_lines = sample_re[0].size();
    play_active = 1'b1;
    @(posedge clk);
    u_scoreboard.schedule_play(cycle + 2, cycles_per_sample, play);
    u_echo.schedule_play(cycle + 2, cycles_per_sample);
    note($sformatf("play %0d of %s: %0d sample lines", play, case_stem, play_lines));
  endtask

  task automatic wait_play_done();
    while (play_active) @(posedge clk);
  endtask

  // Reset for a number of cycles, returning in the edge where rst_n is driven high
  task automatic apply_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    play_active = 1'b0;
    repeat (cycles) @(posedge clk);
    u_scoreboard.abort_all();
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Load the boot tables and the case configuration
  task automatic boot();
    note($sformatf("booting %0d table writes", write_addr.size()));
    foreach (write_addr[i]) u_apb.write(write_addr[i][APB_ADDR_W-1:0], write_data[i], "table_write");
    note($sformatf("writing %0d configuration registers", cfg_addr.size()));
    foreach (cfg_addr[i]) u_apb.write(cfg_addr[i][APB_ADDR_W-1:0], cfg_data[i], "config_write");
  endtask

  // Wait until the stream has been idle for a while, within the drain limit
  task automatic wait_stream_idle();
    longint deadline = cycle + drain_cycles;
    int idle = 0;
    while (idle < IDLE_STREAM_CYCLES && cycle < deadline) begin
      @(posedge clk);
      idle = (m_axis_tvalid === 1'b1) ? 0 : idle + 1;
    end
    note($sformatf("stream idle at cycle %0d", cycle));
  endtask

  // Let the last PPDUs finish
  task automatic drain();
    longint deadline = cycle + drain_cycles;
    longint last_end = 0;
    foreach (u_scoreboard.ppdus[i]) begin
      if (u_scoreboard.ppdus[i].end_cycle > last_end) last_end = u_scoreboard.ppdus[i].end_cycle;
    end
    wait_lines(post_lines);
    while (cycle < deadline && (cycle < last_end + 2 * LISTEN_LIMIT_CYCLES || !settled())) @(posedge clk);
    note($sformatf("drain finished at cycle %0d, %s", cycle, settled() ? "settled" : "not settled"));
  endtask

  function automatic bit settled();
    if (u_scoreboard.open_ppdu != u_scoreboard.NO_PPDU || delivered_q.size() > 0 || m_axis_tvalid === 1'b1) return 1'b0;
    foreach (u_scoreboard.ppdus[i]) begin
      if (!u_scoreboard.ppdus[i].aborted && !u_scoreboard.ppdus[i].ended) return 1'b0;
    end
    foreach (u_scoreboard.mpdus[i]) begin
      if (!u_scoreboard.mpdus[i].aborted && !u_scoreboard.mpdus[i].delivered) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Scenarios
  // Set CTRL.RX_EN at a sample line of the first play, clearing it first when asked
  task automatic drive_enable();
    logic [APB_DATA_W-1:0] ctrl = 32'h1;
    foreach (cfg_addr[i]) if (cfg_addr[i] == REG_CTRL) ctrl = cfg_data[i] | 32'h1;
    if (disable_line >= 0) begin
      while (!(play_active && play_line >= disable_line)) @(posedge clk);
      u_apb.write(REG_CTRL, ctrl & ~32'h1, "config_write");
      note($sformatf("CTRL.RX_EN cleared at sample line %0d", play_line));
    end
    while (!(play_active && play_line >= enable_line)) @(posedge clk);
    u_apb.write(REG_CTRL, ctrl, "config_write");
    note($sformatf("CTRL.RX_EN set at sample line %0d, %0d lines before the first PPDU", play_line,
                   case_ppdus[0].start_line - play_line));
  endtask

  task automatic scenario_play();
    if (irq_checks) u_apb.write(REG_IRQ_ENABLE, 32'h3F, "irq");
    if (enable_line >= 0) begin
      fork
        drive_enable();
      join_none
    end
    for (int play = 0; play < repeat_count; play++) begin
      play_case(play);
      wait_play_done();
      if (chan_between >= 0 && play + 1 < repeat_count) change_width_between();
    end
    if (next_case != "") play_next_case();
    drain();
  endtask

  // Set another width for 64 sample lines between two plays, then the case's own again
  task automatic change_width_between();
    logic [APB_DATA_W-1:0] own = '0;
    foreach (cfg_addr[i]) if (cfg_addr[i] == REG_CHAN) own = cfg_data[i];
    u_apb.write(REG_CHAN, APB_DATA_W'(chan_between), "config_write");
    note($sformatf("CHAN set to %0d between plays", chan_between));
    wait_lines(64);
    u_apb.write(REG_CHAN, own, "config_write");
    note($sformatf("CHAN set back to %0d", own));
  endtask

  // Write the CHAN value of another case while listening and play that case at its own rate
  task automatic play_next_case();
    int next_addr[$];
    int next_data[$];
    int chan = -1;
    int mpdu_base = u_scoreboard.mpdus.size();
    string next_stem = next_case;

    // Find the next case in the folder of the first
    for (int i = case_stem.len() - 1; i >= 0; i--) begin
      if (case_stem[i] == "/") begin
        next_stem = {case_stem.substr(0, i), next_case};
        break;
      end
    end
    void'(read_writes({next_stem, ".cfg"}, next_addr, next_data));
    foreach (next_addr[i]) if (next_addr[i] == REG_CHAN) chan = next_data[i];
    check(chan >= 0, "file", $sformatf("%s.cfg writes no CHAN", next_stem));
    foreach (sample_re[chain]) begin
      sample_re[chain].delete();
      sample_im[chain].delete();
    end
    case_ppdus.delete();
    case_mpdus.delete();
    void'(read_samples({next_stem, ".smp"}));
    void'(read_expected({next_stem, ".exp"}));
    check(sample_re[0].size() > 0 && case_ppdus.size() > 0, "file",
          $sformatf("next case has %0d sample lines and %0d PPDUs", sample_re[0].size(), case_ppdus.size()));

    // Move the ADC to the new rate in the cycle after the write
    u_apb.write(REG_CHAN, APB_DATA_W'(chan), "config_write");
    channel_width = chan & 7;
    cycles_per_sample = cycles_per_sample_of(channel_width);
    note($sformatf("CHAN set to %0d for %s, %0d cycles per sample", chan, next_stem, cycles_per_sample));
    play_case(repeat_count);

    // List its MPDUs as unpaired in the capture plan, which names the first case's MPDUs only
    for (int i = mpdu_base; i < u_scoreboard.mpdus.size(); i++) u_scoreboard.mpdus[i].case_index = -1;
    wait_play_done();
  endtask

  // Replace or add the table writes of a second table file
  function automatic void merge_table_file(string path);
    int extra_addr[$];
    int extra_data[$];
    int replaced = 0;
    void'(read_writes(path, extra_addr, extra_data));
    foreach (extra_addr[j]) begin
      int found = -1;
      foreach (write_addr[i]) if (write_addr[i] == extra_addr[j]) found = i;
      if (found >= 0) begin
        write_data[found] = extra_data[j];
        replaced++;
      end else begin
        write_addr.push_back(extra_addr[j]);
        write_data.push_back(extra_data[j]);
      end
    end
    note($sformatf("%s: %0d table writes, %0d of them replace booted ones", path, extra_addr.size(), replaced));
  endfunction

  task automatic scenario_overflow();
    u_scoreboard.expect_overflow = 1'b1;
    u_scoreboard.overflow_scenario = 1'b1;
    u_scoreboard.stream_stalled = 1'b1;
    u_sink.hold = 1'b1;
    if (irq_checks) u_apb.write(REG_IRQ_ENABLE, 32'h3F, "irq");
    note($sformatf("stream held for %0d plays", repeat_count));
    for (int play = 0; play < repeat_count; play++) begin
      play_case(play);
      wait_play_done();
    end
    u_sink.hold = 1'b0;
    note("stream released");
    wait_stream_idle();
    wait_lines(post_lines);
    u_scoreboard.expect_overflow = 1'b0;
    play_case(repeat_count);
    wait_play_done();
    drain();
  endtask

  task automatic scenario_reset();
    logic [APB_DATA_W-1:0] data;
    int line = reset_line;
    if (line < 0) line = (case_ppdus[0].start_line + case_ppdus[0].end_line) / 2;
    play_case(0);
    if (reset_state != "") begin
      wait_for_state(data);
    end else if (reset_on_stream) begin
      while (!(u_sink.assembling != null && u_sink.assembling.data.size() >= 8) && cycle < max_cycles)
        @(posedge clk);
      note($sformatf("reset asserted with %0d bytes of an MPDU taken",
                     u_sink.assembling == null ? 0 : u_sink.assembling.data.size()));
    end else begin
      while (play_active && play_line < line) @(posedge clk);
      note($sformatf("reset asserted at sample line %0d", play_line));
    end
    // Release reset and start an access in the same edge
    apply_reset(RESET_CYCLES);
    first_access();

    boot();
    play_case(1);
    wait_play_done();
    drain();
  endtask

  // Poll STATUS until the named front or back state shows, and sample it for the reset
  task automatic wait_for_state(output logic [APB_DATA_W-1:0] data);
    int colon = 0;
    string field;
    int wanted;
    bit seen = 1'b0;
    for (int i = 0; i < reset_state.len(); i++) if (reset_state[i] == ":") colon = i;
    field = reset_state.substr(0, colon - 1);
    wanted = reset_state.substr(colon + 1, reset_state.len() - 1).atoi();
    data = '0;
    while (!seen && cycle < max_cycles) begin
      u_apb.read(REG_STATUS, data, "reset_state");
      seen = (field == "front") ? (int'(data[1:0]) == wanted) : (int'(data[3:2]) == wanted);
    end
    check(seen ^ corrupt("reset_state"), "reset_state", $sformatf("STATUS never showed %s", reset_state));
    u_cover.sample_reset(int'(data[1:0]), int'(data[3:2]));
    note($sformatf("reset asserted after STATUS 0x%08x (front %0d, back %0d) at sample line %0d",
                   data, data[1:0], data[3:2], play_line));
  endtask

  task automatic scenario_registers();
    check_reset_values();
    check_access_rules();
    if (read_back_all) check_read_back();
    boot();
    scenario_play();
  endtask

  // Meetings of register writes and resets with an LDPC PPDU
  string meet_kind;
  int meet_codewords;
  int meet_beat;
  int meet_offsets[$];
  int meet_seen;

  // Read the meeting settings
  task automatic read_meet_settings();
    string text;
    int first = 0;
    if (!$value$plusargs("meet=%s", meet_kind)) meet_kind = "";
    if (!$value$plusargs("meet_codewords=%d", meet_codewords)) meet_codewords = -1;
    if (!$value$plusargs("meet_beat=%d", meet_beat)) meet_beat = 1;
    if (!$value$plusargs("meet_offsets=%s", text)) text = "0";
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        meet_offsets.push_back(text.substr(first, i - 1).atoi());
        first = i + 1;
      end
    end
  endtask

  // Index of PPDU i of a play in the scoreboard
  function automatic int meet_ppdu(int play, int index);
    return play * case_ppdus.size() + index;
  endfunction

  // Wait for the next rx_start or rxv_sig_valid of the device
  task automatic wait_rx_start();
    @(posedge clk iff (rst_n === 1'b1 && rx_start === 1'b1));
  endtask

  task automatic wait_sig_valid();
    @(posedge clk iff (rst_n === 1'b1 && rxv_sig_valid === 1'b1));
  endtask

  // Wait until the scoreboard has seen the PPDU's rx_end
  task automatic wait_ppdu_end(int index);
    while (!u_scoreboard.ppdus[index].ended && cycle < max_cycles) @(posedge clk);
  endtask

  // Write a register while a PPDU is open and read it back at once
  task automatic meet_write(logic [APB_ADDR_W-1:0] address, logic [APB_DATA_W-1:0] value, int index,
                            string what);
    logic [APB_DATA_W-1:0] data;
    exp_ppdu ppdu = u_scoreboard.ppdus[index];
    longint started = cycle;
    u_apb.write(address, value, "meet_write");
    check(ppdu.started && !ppdu.ended, "meet_timing",
          $sformatf("PPDU %0d of play %0d: %s came %s", ppdu.index, ppdu.play, what,
                    ppdu.ended ? "after its rx_end" : "before its rx_start"));
    u_apb.read(address, data, "meet_write");
    check(data === value, "meet_write",
          $sformatf("register 0x%03x reads 0x%08x right after writing 0x%08x", address, data, value));
    meet_seen++;
    note($sformatf("%s: 0x%03x = 0x%08x written at cycle %0d, %0d cycles after rx_start, %0d from the last sample",
                   what, address, value, started, started - ppdu.rx_start_cycle,
                   started - ppdu.last_sample_cycle));
  endtask

  // Poll STATUS after the air end until the front is back in LISTEN with the PPDU still open,
  // so that a write after it meets the decoding of the last codewords
  task automatic wait_decode_tail(int index);
    logic [APB_DATA_W-1:0] data = '0;
    bit seen = 1'b0;
    while (cycle < u_scoreboard.ppdus[index].last_sample_cycle) @(posedge clk);
    while (!seen && !u_scoreboard.ppdus[index].ended) begin
      yield_to_probe();
      u_apb.read(REG_STATUS, data, "meet_status");
      seen = data[1:0] == 2'd0 && data[6] === 1'b1;
    end
    check(seen, "meet_timing", $sformatf("PPDU %0d: rx_end came before STATUS showed LISTEN with the PPDU open",
                                         u_scoreboard.ppdus[index].index));
    note($sformatf("STATUS 0x%08x %0d cycles after the last sample", data,
                   cycle - u_scoreboard.ppdus[index].last_sample_cycle));
  endtask

  // Read the three LDPC counters
  task automatic read_ldpc_counts(output logic [APB_DATA_W-1:0] codewords, output logic [APB_DATA_W-1:0] failed,
                                  output logic [APB_DATA_W-1:0] iterations, input string name = "meet_counts");
    u_apb.read(REG_LDPC_CODEWORDS, codewords, name);
    u_apb.read(REG_LDPC_FAILED, failed, name);
    u_apb.read(REG_LDPC_ITERATIONS, iterations, name);
  endtask

  // Counter growth over one PPDU, read after its rx_end
  task automatic ppdu_counts(int index, input logic [APB_DATA_W-1:0] earlier[3],
                             output logic [APB_DATA_W-1:0] delta[3]);
    logic [APB_DATA_W-1:0] now[3];
    wait_ppdu_end(index);
    repeat (8) @(posedge clk);
    read_ldpc_counts(now[0], now[1], now[2]);
    foreach (delta[k]) delta[k] = now[k] - earlier[k];
    note($sformatf("PPDU %0d of play %0d: %0d codewords, %0d failed, %0d iterations", u_scoreboard.ppdus[index].index,
                   u_scoreboard.ppdus[index].play, delta[0], delta[1], delta[2]));
  endtask

  // Expect a PPDU of the case to end unsupported with nothing delivered
  function automatic void expect_unsupported(int index);
    exp_ppdu ppdu = u_scoreboard.ppdus[index];
    ppdu.reason = REASON_UNSUPPORTED;
    for (int k = 0; k < ppdu.mpdu_count; k++) u_scoreboard.mpdus[ppdu.mpdu_first+k].aborted = 1'b1;
    note($sformatf("PPDU %0d of play %0d now expected unsupported", ppdu.index, ppdu.play));
  endfunction

  // Expect a PPDU of the case to go undetected
  function automatic void expect_undetected(int index);
    exp_ppdu ppdu = u_scoreboard.ppdus[index];
    ppdu.aborted = 1'b1;
    for (int k = 0; k < ppdu.mpdu_count; k++) u_scoreboard.mpdus[ppdu.mpdu_first+k].aborted = 1'b1;
    note($sformatf("PPDU %0d of play %0d now expected undetected", ppdu.index, ppdu.play));
  endfunction

  function automatic logic [APB_DATA_W-1:0] case_ctrl();
    logic [APB_DATA_W-1:0] ctrl = 32'h1;
    foreach (cfg_addr[i]) if (cfg_addr[i] == REG_CTRL) ctrl = cfg_data[i];
    return ctrl;
  endfunction

  // Wait for the point of a PPDU that a meet write aims at
  task automatic wait_meet_point(string point, int index);
    case (point)
      "data": begin
        wait_sig_valid();
        repeat (200) @(posedge clk);
      end
      "rx_start": wait_rx_start();
      "tail": wait_decode_tail(index);
      default: check(0, "scenario", {"meet point ", point, " unknown"});
    endcase
  endtask

  // Play the case once, write a register at a point of its PPDU, and give the LDPC counter
  // growth over that PPDU
  task automatic meet_play(int play, string point, logic [APB_ADDR_W-1:0] address,
                           logic [APB_DATA_W-1:0] value, string what, bit unsupported,
                           output logic [APB_DATA_W-1:0] delta[3]);
    logic [APB_DATA_W-1:0] earlier[3];
    int index = meet_ppdu(play, 0);
    read_ldpc_counts(earlier[0], earlier[1], earlier[2]);
    play_case(play);
    if (unsupported) expect_unsupported(index);
    wait_meet_point(point, index);
    meet_write(address, value, index, what);
    ppdu_counts(index, earlier, delta);
  endtask

  // CTRL.LDPC_EN cleared and set during LDPC PPDUs, three plays of a one-PPDU case
  task automatic meet_ldpc_enable();
    logic [APB_DATA_W-1:0] ctrl = case_ctrl();
    logic [APB_DATA_W-1:0] disabled = ctrl & ~(32'd1 << CTRL_LDPC_ENABLE);
    logic [APB_DATA_W-1:0] delta[3];

    // Clear it during the data field, the PPDU is decoded
    meet_play(0, "data", REG_CTRL, disabled, "CTRL.LDPC_EN cleared in the data field", 1'b0, delta);
    check(delta[0] == meet_codewords && delta[1] == 0, "meet_ldpc_en",
          $sformatf("play 0: %0d codewords, %0d failed, expected %0d and 0", delta[0], delta[1], meet_codewords));
    wait_play_done();

    // Set it right after the detection of a PPDU that found it clear, which stays unsupported
    meet_play(1, "rx_start", REG_CTRL, ctrl, "CTRL.LDPC_EN set after rx_start", 1'b1, delta);
    check(delta[0] == 0 && delta[2] == 0, "meet_ldpc_en",
          $sformatf("play 1: %0d codewords and %0d iterations for an unsupported PPDU", delta[0], delta[2]));
    wait_play_done();

    // Clear it while the last codewords are decoded after the front is back in LISTEN
    meet_play(2, "tail", REG_CTRL, disabled, "CTRL.LDPC_EN cleared in the decode tail", 1'b0, delta);
    check(delta[0] == meet_codewords && delta[1] == 0, "meet_ldpc_en",
          $sformatf("play 2: %0d codewords, %0d failed, expected %0d and 0", delta[0], delta[1], meet_codewords));
    wait_play_done();
    drain();
  endtask

  // Check that the receiver has stopped after the rx_end of a PPDU that met a cleared RX_EN
  task automatic check_stopped(int index);
    logic [APB_DATA_W-1:0] data;
    wait_ppdu_end(index);
    repeat (LISTEN_LIMIT_CYCLES) @(posedge clk);
    u_apb.read(REG_STATUS, data, "meet_rx_en");
    check(data[4] === 1'b1 && data[6] === 1'b0 && data[3:0] === 4'h0, "meet_rx_en",
          $sformatf("STATUS 0x%08x %0d cycles after the rx_end, expected idle", data, LISTEN_LIMIT_CYCLES));
    note($sformatf("STATUS 0x%08x %0d cycles after the rx_end, cca_busy %b", data, LISTEN_LIMIT_CYCLES, cca_busy));
  endtask

  // CTRL.RX_EN cleared during LDPC PPDUs, three plays of a one-PPDU case
  task automatic meet_receive_enable();
    logic [APB_DATA_W-1:0] ctrl = case_ctrl() | 32'h1;
    int index;

    // Clear it in the data field, the PPDU completes and the receiver stops
    play_case(0);
    index = meet_ppdu(0, 0);
    wait_meet_point("data", index);
    meet_write(REG_CTRL, ctrl & ~32'h1, index, "CTRL.RX_EN cleared in the data field");
    check_stopped(index);
    wait_play_done();

    // Play once with the receiver stopped, then set it again
    play_case(1);
    expect_undetected(meet_ppdu(1, 0));
    wait_play_done();
    u_apb.write(REG_CTRL, ctrl, "meet_write");
    note($sformatf("CTRL.RX_EN set again, cca_busy %b", cca_busy));
    repeat (IDLE_STREAM_CYCLES) @(posedge clk);
    note($sformatf("cca_busy %b %0d cycles later", cca_busy, IDLE_STREAM_CYCLES));

    // Clear it while the last codewords are decoded
    play_case(2);
    index = meet_ppdu(2, 0);
    wait_meet_point("tail", index);
    meet_write(REG_CTRL, ctrl & ~32'h1, index, "CTRL.RX_EN cleared in the decode tail");
    check_stopped(index);
    wait_play_done();
    drain();
  endtask

  // Receiver stopped by CTRL.RX_EN during a PPDU. cca_busy is watched from the later of 64
  // cycles after the computed end and 64 cycles after the write, which allows the return to
  // listen and one energy-detect update, until the enable is set again.
  longint stop_from = -1;
  longint stop_checked;
  longint stop_first_high;
  int stop_intervals;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && stop_from >= 0 && cycle >= stop_from) begin
      stop_checked++;
      if (cca_busy !== corrupt("stopped_cca") && stop_first_high < 0) begin
        stop_first_high = cycle;
        check(0, "stopped_cca", $sformatf("cca_busy %b at cycle %0d with the receiver stopped, %0d cycles into the watch",
                                          cca_busy, cycle, cycle - stop_from));
      end
    end
  end

  // Start watching cca_busy once the PPDU that met the cleared enable is past its computed end
  function automatic void watch_stopped(int index);
    longint from = u_scoreboard.ppdus[index].end_cycle + LISTEN_LIMIT_CYCLES;
    if (cycle + LISTEN_LIMIT_CYCLES > from) from = cycle + LISTEN_LIMIT_CYCLES;
    stop_from = from;
    stop_checked = 0;
    stop_first_high = -1;
    stop_intervals++;
    note($sformatf("cca_busy must stay low from cycle %0d while the receiver is stopped", from));
  endfunction

  // End the watch when the enable is set again
  function automatic void end_watch();
    check(stop_checked > 0 && stop_first_high < 0, "stopped_cca",
          $sformatf("watch from cycle %0d: %0d cycles checked, cca_busy first high at %0d", stop_from,
                    stop_checked, stop_first_high));
    note($sformatf("cca_busy watched for %0d cycles with the receiver stopped%s", stop_checked,
                   stop_first_high < 0 ? ", always low" : $sformatf(", high from cycle %0d", stop_first_high)));
    stop_from = -1;
  endfunction

  // STATUS of a stopped receiver: idle, no PPDU open, cca_busy low
  task automatic check_stopped_status(string when);
    logic [APB_DATA_W-1:0] data;
    u_apb.read(REG_STATUS, data, "stopped_status");
    check(data[6:0] === (7'h10 ^ 7'(corrupt("stopped_status"))), "stopped_status",
          $sformatf("STATUS 0x%08x %s, expected 0x00000010 (idle, cca_busy low)", data, when));
    note($sformatf("STATUS 0x%08x %s, cca_busy %b", data, when, cca_busy));
  endtask

  // CTRL.RX_EN cleared in the data field and in the decode tail of a PPDU, and a play of the
  // case while the receiver is stopped
  task automatic meet_receive_stop();
    logic [APB_DATA_W-1:0] ctrl = case_ctrl() | 32'h1;
    int index;

    // Clear it in the data field, then the PPDU completes with its rx_end
    play_case(0);
    index = meet_ppdu(0, 0);
    wait_meet_point("data", index);
    meet_write(REG_CTRL, ctrl & ~32'h1, index, "CTRL.RX_EN cleared in the data field");
    watch_stopped(index);
    wait_ppdu_end(index);
    repeat (LISTEN_LIMIT_CYCLES) @(posedge clk);
    check_stopped_status($sformatf("%0d cycles after the rx_end", LISTEN_LIMIT_CYCLES));
    wait_play_done();

    // Play the case with the receiver stopped: no detection, and energy detect off on the PPDU
    play_case(1);
    index = meet_ppdu(1, 0);
    expect_undetected(index);
    while (cycle < (u_scoreboard.ppdus[index].start_cycle + u_scoreboard.ppdus[index].end_cycle) / 2) @(posedge clk);
    check_stopped_status("in the middle of a PPDU played while stopped");
    wait_play_done();
    end_watch();
    u_apb.write(REG_CTRL, ctrl, "meet_write");
    note("CTRL.RX_EN set again");

    // Clear it in the decode tail, after the front is back in LISTEN with the PPDU open
    play_case(2);
    index = meet_ppdu(2, 0);
    wait_meet_point("tail", index);
    meet_write(REG_CTRL, ctrl & ~32'h1, index, "CTRL.RX_EN cleared in the decode tail");
    watch_stopped(index);
    wait_ppdu_end(index);
    repeat (LISTEN_LIMIT_CYCLES) @(posedge clk);
    check_stopped_status($sformatf("%0d cycles after the rx_end", LISTEN_LIMIT_CYCLES));
    wait_play_done();
    drain();
    end_watch();
    check(stop_intervals == 2, "stopped_cca", $sformatf("%0d stopped intervals watched, expected 2", stop_intervals));
  endtask

  // Gain loop started in front of the STF of each play. doc/agc.rst (Start) counts 100 us from
  // the first sample after the start to the earliest STF that is detected as in listen, so the
  // start is placed that many samples before the case's first STF. With +agc_start=reset, reset
  // is released at the first sample line of the play, the tables and the configuration but CTRL
  // are booted while the case's noise plays, and CTRL.RX_EN is set with CTRL.AGC_EN at the start.
  // With +agc_start=enable, the gain loop is off before the play, which holds the manual index,
  // and CTRL.AGC_EN is set at the start.
  localparam int START_BOUND_US = 100;
  string agc_start;

  // Wait for the line that puts the first STF the start bound after the first strobe that
  // follows, and write CTRL there
  task automatic start_gain_loop(logic [APB_DATA_W-1:0] ctrl, int play);
    int line = case_ppdus[0].start_line - START_BOUND_US * (2 << channel_width);
    while (!(play_active && play_line >= line)) @(posedge clk);
    u_apb.write(REG_CTRL, ctrl, "config_write");
    note($sformatf("gain loop started by CTRL 0x%08x before sample line %0d of play %0d, %0d lines before the first STF",
                   ctrl, play_line, play, case_ppdus[0].start_line - play_line));
  endtask

  task automatic scenario_agc_start();
    logic [APB_DATA_W-1:0] ctrl = case_ctrl() | 32'h1 | (32'd1 << CTRL_AGC_ENABLE);
    logic [APB_DATA_W-1:0] manual = ctrl & ~(32'd1 << CTRL_AGC_ENABLE);
    for (int play = 0; play < repeat_count; play++) begin
      if (agc_start == "reset") begin
        @(posedge clk);
        rst_n <= 1'b0;
        repeat (RESET_CYCLES) @(posedge clk);
        u_scoreboard.abort_all();
        rst_n <= 1'b1;
        play_case(play);
        foreach (write_addr[i]) u_apb.write(write_addr[i][APB_ADDR_W-1:0], write_data[i], "table_write");
        foreach (cfg_addr[i]) if (cfg_addr[i] != REG_CTRL) u_apb.write(cfg_addr[i][APB_ADDR_W-1:0], cfg_data[i], "config_write");
        note($sformatf("reset released at the first sample line of play %0d, booted by line %0d", play, play_line));
      end else begin
        u_apb.write(REG_CTRL, manual, "config_write");
        wait_lines(64);
        play_case(play);
      end
      start_gain_loop(ctrl, play);
      wait_play_done();
      wait_lines(post_lines);
    end
    drain();
  endtask

  // Reset with the case already on the air, boot while it plays, and start the receiver at
  // +enable_line, so that the noise and any tone of the case are present before the reset
  localparam int BRING_UP_RESET_LINES = 16;

  // Write one register at a sample line of the play (+late_write=<line>,<address>,<data>)
  task automatic write_late();
    string text;
    int line;
    logic [APB_ADDR_W-1:0] address;
    logic [APB_DATA_W-1:0] data;
    if (!$value$plusargs("late_write=%s", text)) return;
    if ($sscanf(text, "%d,%h,%h", line, address, data) != 3) begin
      check(0, "scenario", {"+late_write=", text, " does not read as <line>,<address>,<data>"});
      return;
    end
    while (play_active && play_line < line) @(posedge clk);
    u_apb.write(address, data, "config_write");
    note($sformatf("0x%08x written to 0x%03x at sample line %0d", data, address, play_line));
  endtask

  task automatic scenario_bring_up();
    logic [APB_DATA_W-1:0] ctrl = case_ctrl() | 32'h1;
    int start_line;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    u_scoreboard.abort_all();
    play_case(0);
    wait_lines(BRING_UP_RESET_LINES);
    rst_n <= 1'b1;
    note($sformatf("reset released at sample line %0d", play_line));

    // Boot the tables and every register but CTRL
    foreach (write_addr[i]) u_apb.write(write_addr[i][APB_ADDR_W-1:0], write_data[i], "table_write");
    foreach (cfg_addr[i]) if (cfg_addr[i] != REG_CTRL) u_apb.write(cfg_addr[i][APB_ADDR_W-1:0], cfg_data[i], "config_write");
    note($sformatf("booted by sample line %0d", play_line));

    // Wait for +start_line, or start the gain loop alone first when the receiver starts later
    if ($value$plusargs("start_line=%d", start_line)) begin
      check(play_line < start_line, "scenario", $sformatf(
            "boot ended at sample line %0d, after +start_line=%0d", play_line, start_line));
      while (play_active && play_line < start_line) @(posedge clk);
    end else if (enable_line >= 0 && disable_line >= 0) begin
      // Listen from the boot, then stop the receiver until +enable_line
      u_apb.write(REG_CTRL, ctrl, "config_write");
      note($sformatf("CTRL 0x%08x written at sample line %0d", ctrl, play_line));
      check(play_line < disable_line, "scenario", $sformatf(
            "boot ended at sample line %0d, after +disable_line=%0d", play_line, disable_line));
      while (play_active && play_line < disable_line) @(posedge clk);
      u_apb.write(REG_CTRL, ctrl & ~32'h1, "config_write");
      note($sformatf("CTRL.RX_EN cleared at sample line %0d", play_line));
      while (play_active && play_line < enable_line) @(posedge clk);
    end else if (enable_line >= 0) begin
      u_apb.write(REG_CTRL, ctrl & ~32'h1, "config_write");
      note($sformatf("CTRL 0x%08x written at sample line %0d", ctrl & ~32'h1, play_line));
      check(play_line < enable_line, "scenario", $sformatf(
            "boot ended at sample line %0d, after +enable_line=%0d", play_line, enable_line));
      while (play_active && play_line < enable_line) @(posedge clk);
    end
    u_apb.write(REG_CTRL, ctrl, "config_write");
    note($sformatf("CTRL 0x%08x written at sample line %0d", ctrl, play_line));
    fork
      write_late();
    join_none
    foreach (case_ppdus[k]) begin
      if (case_ppdus[k].start_line < play_line) begin
        check(0, "scenario", $sformatf("PPDU %0d starts at line %0d, before the receiver", k,
                                       case_ppdus[k].start_line));
      end
    end
    wait_play_done();
    drain();
  endtask

  // LDPC_CFG written during LDPC PPDUs: the cap sampled at detection holds for every codeword
  task automatic meet_iteration_cap();
    logic [APB_DATA_W-1:0] low_cap = 32'h0001_0101;
    logic [APB_DATA_W-1:0] high_cap = 32'h0010_1010;
    logic [APB_DATA_W-1:0] delta[3];
    u_apb.write(REG_LDPC_CFG, low_cap, "meet_write");

    // Cap 1 at detection, 16 written before the first codeword
    meet_play(0, "rx_start", REG_LDPC_CFG, high_cap, "LDPC_CFG caps 16 after rx_start", 1'b0, delta);
    check(delta[0] == meet_codewords && delta[2] == delta[0], "meet_cap",
          $sformatf("play 0 at cap 1: %0d codewords in %0d iterations, expected %0d codewords of one iteration",
                    delta[0], delta[2], meet_codewords));
    wait_play_done();

    // Cap 16 at detection, 1 written before the first codeword
    meet_play(1, "rx_start", REG_LDPC_CFG, low_cap, "LDPC_CFG caps 1 after rx_start", 1'b0, delta);
    check(delta[0] == meet_codewords && delta[2] > delta[0] && delta[1] == 0, "meet_cap",
          $sformatf("play 1 at cap 16: %0d codewords in %0d iterations, %0d failed, expected %0d codewords and more iterations than one each",
                    delta[0], delta[2], delta[1], meet_codewords));
    wait_play_done();

    // Cap 1 from the write, 16 written in the decode tail
    meet_play(2, "tail", REG_LDPC_CFG, high_cap, "LDPC_CFG caps 16 in the decode tail", 1'b0, delta);
    check(delta[0] == meet_codewords && delta[2] == delta[0], "meet_cap",
          $sformatf("play 2 at cap 1: %0d codewords in %0d iterations, expected %0d codewords of one iteration",
                    delta[0], delta[2], meet_codewords));
    wait_play_done();
    drain();
  endtask

  // Hold off while the listen probe of the scoreboard is about to read STATUS
  task automatic yield_to_probe();
    while (next_probe < u_scoreboard.ppdus.size()
           && u_scoreboard.release_due(next_probe) - STATUS_READ_CYCLES - cycle inside {[-1 : 6]})
      @(posedge clk);
  endtask

  // Run one transfer whose setup phase starts at a given edge of the play, and say whether it
  // started there without another transfer in between. The call is made one edge early, so two
  // transfers are at least three edges apart.
  task automatic timed_access(bit write, logic [APB_ADDR_W-1:0] address, logic [APB_DATA_W-1:0] value,
                              longint origin, longint tick, output logic [APB_DATA_W-1:0] data,
                              output bit on_time);
    logic error;
    bit timed_out;
    int unsigned transfers;
    while (cycle - origin < tick - 1) @(posedge clk);
    on_time = !u_apb.busy && cycle - origin == tick - 1;
    transfers = u_apb.transfers;
    u_apb.access(write, address, value, data, error, timed_out);
    on_time &= u_apb.transfers == transfers + 1 && cycle - origin == tick + 2;
    check(!timed_out && error === 1'b0, "meet_counts",
          $sformatf("transfer to 0x%03x: timed out %b, PSLVERR %b", address, timed_out, error));
  endtask

  // Read LDPC_CODEWORDS on every third edge of one phase until the PPDU ends, and keep the
  // edge of the first read that shows each codeword report
  task automatic scan_reports(int index, longint origin, int phase, ref longint first_read[$]);
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] last;
    bit on_time;
    longint tick;
    u_apb.read(REG_LDPC_CODEWORDS, last, "meet_counts");
    tick = cycle - origin + 4;
    while (tick % 3 != phase) tick++;
    while (!u_scoreboard.ppdus[index].ended && cycle < max_cycles) begin
      yield_to_probe();
      while (cycle - origin > tick - 1) tick += 3;
      timed_access(1'b0, REG_LDPC_CODEWORDS, '0, origin, tick, value, on_time);
      if (value != last) begin
        check(value == last + 1 && on_time, "meet_count_clear",
              $sformatf("LDPC_CODEWORDS went from %0d to %0d at edge %0d of the play, on time %b", last, value,
                        tick, on_time));
        first_read.push_back(tick);
      end
      last = value;
      tick += 3;
    end
    note($sformatf("%0d codeword reports found by reads on edges of phase %0d", first_read.size(), phase));
  endtask

  // COUNT_CLEAR written at edges around each codeword report. Three plays find the edge of the
  // first read that shows each report, and the following plays clear at offsets d from it.
  // Write and read take effect at the same edge of their transfer. A read in the report's
  // cycle does not show it yet, so the first read that does comes one cycle after the report,
  // and d = -1 puts the clear in the report's cycle, which loses the count.
  task automatic meet_count_clear();
    longint found[3][$];
    longint scanned[$];
    longint first_read[$];
    longint origin;
    int offsets[2][$] = '{'{-3, -2, -1, 0, 1, 2, 3}, '{-1, 0, -1, 0, -1, 0, -2}};
    int index;
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] final_counts[3];
    bit on_time;
    bit timed;

    // Find the reports, reading on each phase of three edges in turn
    for (int play = 0; play < 3; play++) begin
      play_case(play);
      origin = cycle;
      index = meet_ppdu(play, 0);
      wait_sig_valid();
      scanned.delete();
      scan_reports(index, origin, play, scanned);
      found[play] = scanned;
      wait_play_done();
    end
    foreach (found[phase]) begin
      check(found[phase].size() == meet_codewords, "meet_count_clear",
            $sformatf("%0d codeword reports found on phase %0d, expected %0d", found[phase].size(), phase,
                      meet_codewords));
    end
    for (int k = 0; k < meet_codewords && k < found[0].size() && k < found[1].size() && k < found[2].size(); k++) begin
      longint low = found[0][k];
      longint high = found[0][k];
      for (int phase = 1; phase < 3; phase++) begin
        if (found[phase][k] < low) low = found[phase][k];
        if (found[phase][k] > high) high = found[phase][k];
      end
      check(high - low == 2, "meet_timing",
            $sformatf("report %0d first shown at edges %0d, %0d and %0d of the three phases", k, found[0][k],
                      found[1][k], found[2][k]));
      first_read.push_back(low);
    end

    // Clear at each offset from the first read that shows a report
    for (int sweep = 0; sweep < 2; sweep++) begin
      play_case(3 + sweep);
      origin = cycle;
      index = meet_ppdu(3 + sweep, 0);
      foreach (first_read[k]) begin
        automatic int offset = offsets[sweep][k % offsets[sweep].size()];
        automatic longint tick = first_read[k] + offset;
        timed_access(1'b0, REG_LDPC_CODEWORDS, '0, origin, tick - 3, data, timed);
        timed_access(1'b1, REG_COUNT_CLEAR, 32'h1, origin, tick, data, on_time);
        timed &= on_time;
        u_scoreboard.last_clear_cycle = cycle;
        timed_access(1'b0, REG_LDPC_CODEWORDS, '0, origin, tick + 16, final_counts[0], on_time);
        timed_access(1'b0, REG_LDPC_FAILED, '0, origin, tick + 19, final_counts[1], on_time);
        timed_access(1'b0, REG_LDPC_ITERATIONS, '0, origin, tick + 22, final_counts[2], on_time);
        check(timed, "meet_timing", $sformatf("play %0d: clear of report %0d not at its edge", 3 + sweep, k));
        check(final_counts[0] <= 1 && (final_counts[0] == 0) == (final_counts[2] == 0)
              && final_counts[1] <= final_counts[0] && final_counts[2] <= 16 * final_counts[0],
              "meet_count_clear", $sformatf("play %0d report %0d: after a clear at offset %0d, %0d codewords, %0d failed, %0d iterations",
                                            3 + sweep, k, offset, final_counts[0], final_counts[1], final_counts[2]));
        if (offset < -1) begin
          check(final_counts[0] == 1, "meet_count_clear",
                $sformatf("play %0d report %0d: clear %0d edges before its first read lost the count", 3 + sweep,
                          k, -offset));
        end else begin
          check(final_counts[0] == 0, "meet_count_clear",
                $sformatf("play %0d report %0d: clear at offset %0d from its first read kept the count", 3 + sweep,
                          k, offset));
        end
        note($sformatf("play %0d report %0d: clear at offset %0d from its first read leaves %0d codewords, %0d iterations",
                       3 + sweep, k, offset, final_counts[0], final_counts[2]));
      end
      wait_play_done();
    end
    drain();
  endtask

  // Reset at a point of an LDPC PPDU's decode, then an APB access in the first cycle after it.
  // An offset at or above 0 counts from beat meet_beat of the play. A negative one places the
  // reset before that beat, timed from a reference play, because the decoder's start shows at
  // no port.
  task automatic meet_reset();
    longint reference = -1;
    int first_play = 0;
    int play = 0;
    longint first_cycle;
    int unsigned first_beat;
    bit needs_reference = 1'b0;
    foreach (meet_offsets[i]) if (meet_offsets[i] < 0) needs_reference = 1'b1;

    // Reference play, received completely
    if (needs_reference) begin
      first_beat = u_sink.beats;
      play_case(play);
      first_cycle = cycle;
      while (u_sink.beats < first_beat + meet_beat && cycle < max_cycles) @(posedge clk);
      reference = cycle - first_cycle;
      note($sformatf("reference play: beat %0d taken %0d cycles after the play began", meet_beat, reference));
      wait_play_done();
      play++;
    end

    foreach (meet_offsets[i]) begin
      first_beat = u_sink.beats;
      play_case(play);
      first_cycle = cycle;
      if (meet_offsets[i] < 0) begin
        while (cycle < first_cycle + reference + meet_offsets[i]) @(posedge clk);
      end else begin
        while (u_sink.beats < first_beat + meet_beat && cycle < max_cycles) @(posedge clk);
        repeat (meet_offsets[i]) @(posedge clk);
      end
      note($sformatf("reset at offset %0d from beat %0d, %0d beats of the play taken, rx_start %0d, rx_end %0d", meet_offsets[i],
                     meet_beat, u_sink.beats - first_beat, u_scoreboard.starts, u_scoreboard.ends));
      check(u_scoreboard.open_ppdu >= 0, "meet_timing",
            $sformatf("reset at offset %0d found no PPDU open", meet_offsets[i]));
      apply_reset(RESET_CYCLES);
      first_access();
      boot();
      play++;
    end

    // Final play, received completely
    play_case(play);
    wait_play_done();
    drain();
  endtask

  // Read BUILD in the first cycle after reset
  task automatic first_access();
    logic [APB_DATA_W-1:0] data;
    logic error;
    bit timed_out;
    u_apb.access(1'b0, REG_BUILD, '0, data, error, timed_out, 1'b1);
    check(!timed_out && error === 1'b0, "apb_first_access",
          $sformatf("first read after reset: timed out %b, PSLVERR %b", timed_out, error));
    check(data === (reset_values[REG_BUILD] ^ 32'(corrupt("apb_first_access"))), "apb_first_access",
          $sformatf("first read after reset: BUILD 0x%08x, expected 0x%08x", data, reset_values[REG_BUILD]));
    note($sformatf("first access after reset read BUILD 0x%08x", data));
  endtask

  task automatic scenario_meet();
    case (meet_kind)
      "ldpc_en": meet_ldpc_enable();
      "rx_en": meet_receive_enable();
      "rx_en_stop": meet_receive_stop();
      "cap": meet_iteration_cap();
      "count_clear": meet_count_clear();
      "reset": meet_reset();
      default: check(0, "scenario", {"meeting ", meet_kind, " unknown"});
    endcase
    check(meet_seen > 0 || meet_kind inside {"count_clear", "reset"}, "meet_timing", "no write met a PPDU");
  endtask

  // List the captured MPDUs for the capture check
  function automatic void write_plan();
    int fd = $fopen({out_dir, "/", test_name, ".pcap.plan"}, "w");
    if (fd == 0) begin
      check(0, "pcap", "cannot write the capture plan");
      return;
    end
    $fdisplay(fd, "# MPDUs of %s in capture order: index in the case, bytes delivered, truncated",
              case_stem);
    foreach (u_scoreboard.plan_index[i]) begin
      $fdisplay(fd, "%0d %0d %0d", u_scoreboard.plan_index[i], u_scoreboard.plan_length[i],
                u_scoreboard.plan_truncated[i]);
    end
    $fclose(fd);
  endfunction

  // Finish with the summary line
  task automatic finish_run();
    bit caught;
    if (finished) return;
    finished = 1'b1;
    g_adc[0].u_adc.final_check();
    if (CHAINS > 1) g_adc[1].u_adc.final_check();
    u_gain.final_check();
    u_scoreboard.final_check();
    u_sink.close_pcap();
    write_plan();
    note($sformatf("stream: %0d beats, %0d stalled cycles, %0d partial MPDUs dropped by reset; APB: %0d transfers",
                   u_sink.beats, u_sink.stalled_cycles, u_sink.dropped_partial, u_apb.transfers));
    note($sformatf("last beats with 1, 2, 3 and 4 bytes kept: %0d, %0d, %0d, %0d", u_sink.last_keep_counts[1],
                   u_sink.last_keep_counts[2], u_sink.last_keep_counts[3], u_sink.last_keep_counts[4]));
    foreach (u_scoreboard.overflow_kinds[i]) u_cover.sample_overflow(u_scoreboard.overflow_kinds[i]);
    foreach (failures_by_check[name]) note($sformatf("check %s failed %0d times", name, failures_by_check[name]));
    $display("%s: %0d passed, %0d failed", test_name, pass_count, fail_count);

    // A run with a corrupted check passes only if that check failed
    if (break_name != "") begin
      caught = failures_by_check.exists(break_name) && break_hits > 0;
      $display("%s: break_check %s %s", test_name, break_name, caught ? "was seen to fail" : "did NOT fail");
      if (!caught) $fatal(1, "%s: corrupted check %s did not fail", test_name, break_name);
    end else if (fail_count > 0 || pass_count == 0) begin
      $fatal(1, "%s failed", test_name);
    end
    $finish;
  endtask

  // Register reset values
  function automatic void fill_reset_values();
`ifdef KD_BUILD_STA
    reset_values[REG_BUILD] = 32'h4B44_1577;
`else
    reset_values[REG_BUILD] = 32'h4B44_1A98;
`endif
    reset_values[REG_CTRL] = 32'h0000_0010;
    reset_values[REG_CHAN] = 32'h0;
    reset_values[REG_ID_MATCH0] = 32'h0;
    reset_values[REG_ID_MATCH1] = 32'h0;
    reset_values[REG_MAC_LO] = 32'h0;
    reset_values[REG_MAC_HI] = 32'h0;
    reset_values[REG_DET_CFG] = 32'h0000_0380;
    reset_values[REG_AGC_CFG] = 32'h0040_2833;
    reset_values[REG_CARRIER_CFG] = 32'h0000_0002;
    reset_values[REG_STATUS] = 32'h0000_0010;
    reset_values[REG_IRQ_ENABLE] = 32'h0;
    reset_values[REG_IRQ_STATUS] = 32'h0;
    reset_values[REG_RXV0] = 32'h0;
    reset_values[REG_RXV1] = 32'h0;
    reset_values[REG_RXV2] = 32'h0;
    reset_values[REG_RXV3] = 32'h0;
    reset_values[REG_ERR_STATUS] = 32'h0;
    reset_values[REG_COUNT_CLEAR] = 32'h0;
    reset_values[REG_LDPC_CFG] = 32'h0B05_080B;
    reset_values[REG_LDPC_CODEWORDS] = 32'h0;
    reset_values[REG_LDPC_FAILED] = 32'h0;
    reset_values[REG_LDPC_ITERATIONS] = 32'h0;
    for (int k = 0; k < NUM_EVENT_COUNTERS; k++) reset_values[REG_EVENT_BASE + 4 * k] = 32'h0;
  endfunction

  // Read every register with a reset value
  task automatic check_reset_values();
    logic [APB_DATA_W-1:0] data;
    foreach (reset_values[address]) begin
      u_apb.read(APB_ADDR_W'(address), data);
      check(data === (reset_values[address] ^ 32'(corrupt("reg_reset"))), "reg_reset",
            $sformatf("register 0x%03x reads 0x%08x after reset, expected 0x%08x", address, data,
                      reset_values[address]));
    end
    note($sformatf("%0d registers read after reset", reset_values.size()));
  endtask

  // Event counters against the expected PPDU outcomes
  task automatic check_event_counters();
    int expected[NUM_EVENT_COUNTERS];
    logic [APB_DATA_W-1:0] data;
    u_scoreboard.expected_events(expected);
    for (int k = 0; k < NUM_EVENT_COUNTERS; k++) begin
      u_apb.read(APB_ADDR_W'(REG_EVENT_BASE + 4 * k), data, "event_count");
      check(data === 32'(expected[k] + corrupt("event_count")), "event_count",
            $sformatf("EVENT[%0d] reads %0d, expected %0d", k, data, expected[k]));
    end
    u_apb.read(REG_ERR_STATUS, data, "event_count");
    check(data === 32'h0, "event_count", $sformatf("ERR_STATUS reads 0x%08x", data));
    note($sformatf("event counters read: %0d detections expected", expected[0]));
  endtask

  // LDPC counters against the codeword counts of the case
  task automatic check_ldpc_counters();
    int given;
    int counted;
    int cap_min;
    int cap_max;
    longint codewords_min;
    longint codewords_max;
    longint failed_min;
    longint failed_max;
    longint iterations_max;
    longint iterations_low;
    longint iterations_high;
    logic [APB_DATA_W-1:0] codewords;
    logic [APB_DATA_W-1:0] failed;
    logic [APB_DATA_W-1:0] iterations;
    u_scoreboard.expected_ldpc(given, counted, codewords_min, codewords_max, failed_min, failed_max,
                               iterations_max, cap_min, cap_max);
    if (given == 0) begin
      note("LDPC counters not checked: the case gives no codeword counts");
      return;
    end
    if (given != counted) begin
      check(0, "ldpc_counters", $sformatf("only %0d of %0d PPDUs give codeword counts", given, counted));
      return;
    end
    if (corrupt("ldpc_counters")) codewords_min = codewords_max + 1;
    read_ldpc_counts(codewords, failed, iterations, "ldpc_counters");
    if ($isunknown({codewords, failed, iterations})) begin
      check(0, "ldpc_counters", $sformatf("LDPC_CODEWORDS %h, LDPC_FAILED %h, LDPC_ITERATIONS %h not all known",
                                          codewords, failed, iterations));
      return;
    end

    // Each codeword runs one iteration at least, and a failed one runs to its cap
    iterations_low = longint'(codewords) + longint'(failed) * (cap_min - 1);
    iterations_high = longint'(codewords) * cap_max;
    if (iterations_max < iterations_high) iterations_high = iterations_max;
    check(codewords >= codewords_min && codewords <= codewords_max, "ldpc_counters",
          $sformatf("LDPC_CODEWORDS %0d, expected %0d to %0d", codewords, codewords_min, codewords_max));
    check(failed >= failed_min && failed <= failed_max && failed <= codewords, "ldpc_counters",
          $sformatf("LDPC_FAILED %0d, expected %0d to %0d and at most LDPC_CODEWORDS", failed,
                    failed_min, failed_max));
    check(iterations >= iterations_low && iterations <= iterations_high, "ldpc_counters",
          $sformatf("LDPC_ITERATIONS %0d, expected %0d to %0d for caps %0d to %0d", iterations,
                    iterations_low, iterations_high, cap_min, cap_max));
    note($sformatf("LDPC counters over %0d PPDUs: %0d codewords (%0d to %0d), %0d failed (%0d to %0d), %0d iterations (%0d to %0d)",
                   counted, codewords, codewords_min, codewords_max, failed, failed_min, failed_max,
                   iterations, iterations_low, iterations_high));
  endtask

  // Interrupt status after each PPDU, then cleared
  task automatic check_interrupts(exp_ppdu ppdu);
    logic [APB_DATA_W-1:0] data;
    logic [IRQ_BITS-1:0] expected;
    reason_e reason = ppdu.reason;

    // An overflow that the overflow scenario allowed in place of the case's reason
    if (u_scoreboard.overflow_scenario && ppdu.seen_reason == REASON_OVERFLOW) reason = REASON_OVERFLOW;
    expected = '0;
    expected[IRQ_RX_START] = 1'b1;
    expected[IRQ_SIG_VALID] = reason != REASON_SIG_CRC;
    expected[IRQ_RX_END] = 1'b1;
    expected[IRQ_RX_ERROR] = reason != REASON_GOOD;
    expected[IRQ_OVERFLOW] = reason == REASON_OVERFLOW;
    repeat (2) @(posedge clk);
    check(irq === 1'b1, "irq", $sformatf("PPDU %0d: irq %b after rx_end with every interrupt enabled", ppdu.index, irq));
    u_apb.read(REG_IRQ_STATUS, data, "irq");
    check(data[IRQ_BITS-1:0] === (expected ^ IRQ_BITS'(corrupt("irq"))), "irq",
          $sformatf("PPDU %0d: IRQ_STATUS 0x%02x, expected 0x%02x", ppdu.index, data[IRQ_BITS-1:0], expected));
    u_apb.write(REG_IRQ_STATUS, data, "irq");
    u_apb.read(REG_IRQ_STATUS, data, "irq");
    check(data === 32'h0 && irq === 1'b0, "irq",
          $sformatf("PPDU %0d: IRQ_STATUS 0x%08x and irq %b after clearing", ppdu.index, data, irq));
  endtask

  // Write ones and zeros to every writable register, read them back, then restore the reset value
  task automatic check_read_back();
    logic [APB_DATA_W-1:0] data;
    longint first_cycle;
    logic [APB_DATA_W-1:0] first_count;
    int addresses[$] = '{REG_CTRL, REG_CHAN, REG_ID_MATCH0, REG_ID_MATCH1, REG_MAC_LO, REG_MAC_HI,
                         REG_DET_CFG, REG_AGC_CFG, REG_CARRIER_CFG, REG_IRQ_ENABLE, REG_IRQ_STATUS,
                         REG_ERR_STATUS, REG_COUNT_CLEAR, REG_LDPC_CFG};
`ifdef KD_BUILD_STA
    logic [APB_DATA_W-1:0] chan_ones = 32'h1;
`else
    logic [APB_DATA_W-1:0] chan_ones = 32'h2;
`endif
    logic [APB_DATA_W-1:0] masks[$] = '{32'h3F, chan_ones, 32'h7FF, 32'h7FF, 32'hFFFF_FFFF, 32'hFFFF,
                                        32'hFFFF, 32'h007F_7F7F, 32'hFF, 32'h3F, 32'h0, 32'h0, 32'h0,
                                        32'h1F1F_1F1F};
    foreach (addresses[i]) begin
      automatic logic [APB_ADDR_W-1:0] address = APB_ADDR_W'(addresses[i]);
      u_apb.write(address, (address == REG_CHAN) ? chan_ones : 32'hFFFF_FFFF, "reg_read_back");
      u_apb.read(address, data, "reg_read_back");
      check(data === (masks[i] ^ 32'(corrupt("reg_read_back"))), "reg_read_back",
            $sformatf("register 0x%03x reads 0x%08x after writing ones, expected 0x%08x", address, data, masks[i]));
      u_apb.write(address, 32'h0, "reg_read_back");
      u_apb.read(address, data, "reg_read_back");
      check(data === 32'h0, "reg_read_back",
            $sformatf("register 0x%03x reads 0x%08x after writing zeros", address, data));
      if (reset_values.exists(addresses[i]) && !(address inside {REG_IRQ_STATUS, REG_ERR_STATUS, REG_COUNT_CLEAR}))
        u_apb.write(address, reset_values[addresses[i]], "reg_read_back");
    end

    // The sample counter follows the strobes, and every duty counter can be read
    first_cycle = cycle;
    u_apb.read(REG_SAMPLE_COUNT, first_count, "reg_read_back");
    repeat (64 * cycles_per_sample) @(posedge clk);
    u_apb.read(REG_SAMPLE_COUNT, data, "reg_read_back");
    check(data - first_count >= 63 && data - first_count <= 65, "reg_read_back",
          $sformatf("SAMPLE_COUNT went from %0d to %0d over %0d cycles of %0d per sample", first_count, data,
                    cycle - first_cycle, cycles_per_sample));
    for (int unit = 0; unit < NUM_UNITS; unit++) u_apb.read(APB_ADDR_W'(REG_DUTY_BASE + 4 * unit), data, "reg_read_back");
    note($sformatf("%0d writable registers read back, SAMPLE_COUNT %0d", addresses.size(), data));
  endtask

  // Access rules of the register port
  task automatic check_access_rules();
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] table_word;

    // Refused transfers
    u_apb.write(12'h060, 32'h1, "reg_error", 1'b1);
    u_apb.write(12'h005, 32'h1, "reg_error", 1'b1);
    u_apb.write(REG_BUILD, 32'h0, "reg_error", 1'b1);
`ifdef KD_BUILD_STA
    u_apb.write(REG_CHAN, 32'h2, "reg_error", 1'b1);
`else
    u_apb.write(REG_CHAN, 32'h3, "reg_error", 1'b1);
`endif
    u_apb.read(REG_CHAN, data, "reg_error");
    check(data === 32'h0, "reg_error", $sformatf("CHAN reads 0x%08x after a refused write", data));

    // Write and read back, unused bits read as 0
    u_apb.write(REG_ID_MATCH1, 32'hFFFF_FFFF, "reg_write");
    u_apb.read(REG_ID_MATCH1, data, "reg_write");
    check(data === (32'h0000_07FF ^ 32'(corrupt("reg_write"))), "reg_write",
          $sformatf("ID_MATCH1 reads 0x%08x after writing all ones", data));
    u_apb.write(REG_ID_MATCH1, 32'h0, "reg_write");
    u_apb.write(REG_COUNT_CLEAR, 32'h1, "reg_write");
    u_apb.read(REG_COUNT_CLEAR, data, "reg_write");
    check(data === 32'(corrupt("reg_write")), "reg_write", $sformatf("COUNT_CLEAR reads 0x%08x", data));

    // Refuse a table write while the receiver is enabled
    u_apb.read(TBL_SIG_CRC, table_word, "reg_table");
    u_apb.write(REG_CTRL, 32'h0000_0011, "reg_table");
    u_apb.write(TBL_SIG_CRC, ~table_word, "reg_table", 1'b1);
    u_apb.read(TBL_SIG_CRC, data, "reg_table");
    check(data === (table_word ^ 32'(corrupt("reg_table"))), "reg_table",
          $sformatf("SIG CRC table reads 0x%08x after a refused write, 0x%08x before", data, table_word));
    u_apb.write(REG_CTRL, 32'h0000_0010, "reg_table");
    repeat (64) @(posedge clk);
    u_apb.read(REG_STATUS, data, "reg_table");
    check(data[4] === !corrupt("reg_table"), "reg_table",
          $sformatf("STATUS 0x%08x not idle after clearing RX_EN", data));
  endtask

  // Test-plan rows: smoothing, front state after an early end, status collisions, chain-1
  // strobes, configuration written during a PPDU, pilot-table reads and duty counters
  string front_after_end;
  logic [APB_DATA_W-1:0] ctrl_set_bits;
  logic [APB_DATA_W-1:0] ctrl_clear_bits;
  int lone_strobes;

  // Set and clear CTRL bits of the case's configuration
  function automatic void apply_ctrl_plusargs();
    if (!$value$plusargs("ctrl_set=%h", ctrl_set_bits)) ctrl_set_bits = '0;
    if (!$value$plusargs("ctrl_clear=%h", ctrl_clear_bits)) ctrl_clear_bits = '0;
    if (!$value$plusargs("front_after_end=%s", front_after_end)) front_after_end = "";
    if (!$value$plusargs("lone_strobes=%d", lone_strobes)) lone_strobes = 0;
    if (ctrl_set_bits == 0 && ctrl_clear_bits == 0) return;
    foreach (cfg_addr[i]) begin
      if (cfg_addr[i] == REG_CTRL) cfg_data[i] = (cfg_data[i] | ctrl_set_bits) & ~ctrl_clear_bits;
    end
    note($sformatf("CTRL bits 0x%02x set and 0x%02x cleared in the case's configuration", ctrl_set_bits,
                   ctrl_clear_bits));
  endfunction

  // rxv_smoothing against the SIG smoothing bit of the case
  always @(posedge clk) begin
    if (rst_n === 1'b1 && rxv_sig_valid === 1'b1 && u_scoreboard.open_ppdu >= 0) begin
      automatic exp_ppdu ppdu = u_scoreboard.ppdus[u_scoreboard.open_ppdu];
      automatic bit wanted = ppdu.smoothing ^ corrupt("sig_smoothing");
      check(rxv_smoothing === wanted, "sig_smoothing",
            $sformatf("PPDU %0d of play %0d: rxv_smoothing %b, SIG bit %b", ppdu.index, ppdu.play,
                      rxv_smoothing, wanted));
    end
  end

  // Front state after the rx_end of each PPDU that +front_after_end names: S asleep to the
  // computed end, L back in listen
  always @(posedge clk) begin
    if (front_after_end != "" && rst_n === 1'b1 && rx_end === 1'b1) begin
      fork
        begin
          @(posedge clk);
          if (u_scoreboard.last_closed >= 0) check_front_after_end(u_scoreboard.ppdus[u_scoreboard.last_closed]);
        end
      join_none
    end
  end

  task automatic check_front_after_end(exp_ppdu ppdu);
    logic [APB_DATA_W-1:0] data;
    byte wanted;
    if (ppdu.index >= front_after_end.len()) return;
    wanted = front_after_end[ppdu.index];
    if (wanted == "-") return;
    repeat (LISTEN_LIMIT_CYCLES) @(posedge clk);
    u_apb.read(REG_STATUS, data, "front_after_end");
    if (corrupt("front_after_end")) wanted = (wanted == "S") ? "L" : "S";
    if (wanted == "S") begin
      check(cycle < ppdu.end_cycle - LISTEN_LIMIT_CYCLES, "front_after_end",
            $sformatf("PPDU %0d: STATUS read only %0d cycles before the computed end", ppdu.index,
                      ppdu.end_cycle - cycle));
      check(data[1:0] === 2'd3 && data[5] === 1'b1 && data[6] === 1'b0, "front_after_end",
            $sformatf("PPDU %0d of play %0d: STATUS 0x%08x after its rx_end, expected SLEEP with cca_busy",
                      ppdu.index, ppdu.play, data));
    end else begin
      check(data[1:0] === 2'd0 && data[6] === 1'b0, "front_after_end",
            $sformatf("PPDU %0d of play %0d: STATUS 0x%08x after its rx_end, expected LISTEN", ppdu.index,
                      ppdu.play, data));
    end
    note($sformatf("PPDU %0d of play %0d: STATUS 0x%08x %0d cycles after its rx_end, %0d before its computed end",
                   ppdu.index, ppdu.play, data, LISTEN_LIMIT_CYCLES + 4, ppdu.end_cycle - cycle));
  endtask

  // Wait for a chain-0 strobe and two more edges, so that the next strobes of chain 0 are at
  // least 13 edges away at 2 MHz
  task automatic wait_quiet_edge();
    @(posedge clk iff adc_valid[0] === 1'b1);
    repeat (2) @(posedge clk);
  endtask

  // Drive a chain-1 strobe without chain 0 in the given cycle from now, the first being the one
  // that ends at the next edge
  task automatic drive_lone_strobe(int edges);
    repeat (edges - 1) @(posedge clk);
    lone_strobe <= 1'b1;
    @(posedge clk);
    lone_strobe <= 1'b0;
  endtask

  // Drive a lone strobe in cycle 4 from a quiet edge, which sets the chain error bits in update
  // cycle 5, and a transfer whose access cycle is 5 + offset. A transfer started after an edge
  // has its setup phase in the second cycle and its access phase in the third.
  task automatic strobe_and_access(int offset, bit write, logic [APB_ADDR_W-1:0] address,
                                   logic [APB_DATA_W-1:0] value, output logic [APB_DATA_W-1:0] data);
    logic error;
    bit timed_out;
    longint started;
    wait_quiet_edge();
    started = cycle;
    check(!u_apb.busy, "collide_timing", "APB busy at the timed transfer");
    fork
      drive_lone_strobe(4);
      begin
        repeat (offset + 2) @(posedge clk);
        u_apb.access(write, address, value, data, error, timed_out);
      end
    join
    check(!timed_out && error === 1'b0 && cycle - started == ((offset + 5 > 4) ? offset + 5 : 4), "collide_timing",
          $sformatf("transfer to 0x%03x at offset %0d: %0d edges, PSLVERR %b", address, offset,
                    cycle - started, error));
  endtask

  // Set the chain error bits with a lone strobe and wait until they show
  task automatic set_chain_error();
    logic [APB_DATA_W-1:0] data;
    wait_quiet_edge();
    drive_lone_strobe(1);
    repeat (2) @(posedge clk);
    u_apb.read(REG_ERR_STATUS, data, "lone_strobe");
    check(data[0] === 1'b1, "lone_strobe", $sformatf("ERR_STATUS 0x%08x after a lone chain-1 strobe", data));
  endtask

  // Status bits set by a lone strobe in the same edge as a read or a write-1-to-clear
  task automatic scenario_collide();
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] status[2] = '{REG_ERR_STATUS, REG_IRQ_STATUS};
    logic [APB_DATA_W-1:0] mask[2] = '{32'h1, 32'h1 << IRQ_CHAIN_ERROR};
    string names[2] = '{"ERR_STATUS", "IRQ_STATUS"};
    bit expected;
    if (CHAINS < 2) begin
      check(0, "scenario", "the station build has no chain 1");
      return;
    end
    u_apb.write(REG_IRQ_ENABLE, 32'h1 << IRQ_CHAIN_ERROR, "collide");

    // A read whose access cycle is the update cycle misses the bit, and the next one shows it
    foreach (status[r]) begin
      for (int offset = 0; offset <= 1; offset++) begin
        u_apb.write(REG_ERR_STATUS, 32'h1, "collide");
        u_apb.write(REG_IRQ_STATUS, 32'h3F, "collide");
        strobe_and_access(offset, 1'b0, status[r], '0, data);
        expected = (offset >= 1) ^ corrupt("lone_strobe");
        check((data & mask[r]) == (expected ? mask[r] : 0), "lone_strobe",
              $sformatf("%s 0x%08x in a read %0d cycles after the update cycle", names[r], data, offset));
        u_apb.read(status[r], data, "lone_strobe");
        check((data & mask[r]) == mask[r] && irq === 1'b1, "lone_strobe",
              $sformatf("%s 0x%08x and irq %b after a lone strobe", names[r], data, irq));
        note($sformatf("%s read %0d cycles after the update cycle of a lone strobe", names[r], offset));
      end
    end

    // Write 1 to the bit in the cycles around the update cycle of a strobe that sets it again
    foreach (status[r]) begin
      for (int offset = -2; offset <= 2; offset++) begin
        set_chain_error();
        strobe_and_access(offset, 1'b1, status[r], mask[r], data);
        repeat (2) @(posedge clk);
        u_apb.read(status[r], data, "collide_status");
        expected = (offset <= 0) ^ corrupt("collide_status");
        check((data & mask[r]) == (expected ? mask[r] : 0), "collide_status",
              $sformatf("%s 0x%08x after a write of 0x%02x %0d cycles after the update cycle, expected the bit %s",
                        names[r], data, mask[r], offset, expected ? "set" : "clear"));
        note($sformatf("%s 0x%08x after a write %0d cycles after the update cycle", names[r], data, offset));
      end
    end

    // Lone strobes during a PPDU are dropped, and the PPDU is received
    u_apb.write(REG_ERR_STATUS, 32'h1, "collide");
    u_apb.write(REG_IRQ_STATUS, 32'h3F, "collide");
    play_case(0);
    wait_sig_valid();
    for (int k = 0; k < 32; k++) begin
      wait_quiet_edge();
      drive_lone_strobe(3);
    end
    note("32 lone chain-1 strobes driven in the data field");
    wait_ppdu_end(meet_ppdu(0, 0));
    repeat (4) @(posedge clk);
    u_apb.read(REG_ERR_STATUS, data, "lone_strobe");
    check(data === 32'h1, "lone_strobe", $sformatf("ERR_STATUS 0x%08x after the PPDU", data));

    // The write that meets the update clears the bits that hardware does not set
    u_apb.read(REG_IRQ_STATUS, data, "collide_status");
    check(data[IRQ_BITS-1:0] === 6'h27, "collide_status", $sformatf("IRQ_STATUS 0x%08x after the PPDU", data));
    strobe_and_access(0, 1'b1, REG_IRQ_STATUS, 32'h3F, data);
    repeat (2) @(posedge clk);
    u_apb.read(REG_IRQ_STATUS, data, "collide_status");
    check(data === (32'h1 << IRQ_CHAIN_ERROR ^ 32'(corrupt("collide_status"))), "collide_status",
          $sformatf("IRQ_STATUS 0x%08x after writing 0x3F in the update cycle, expected only bit %0d",
                    data, IRQ_CHAIN_ERROR));

    // Leave ERR_STATUS clear for the event counter check
    u_apb.write(REG_ERR_STATUS, 32'h1, "collide");
    u_apb.write(REG_IRQ_STATUS, 32'h3F, "collide");
    wait_play_done();
    drain();
  endtask

  // Expect a PPDU of the case to be filtered with nothing delivered
  function automatic void expect_filtered(int index);
    exp_ppdu ppdu = u_scoreboard.ppdus[index];
    ppdu.reason = REASON_FILTERED;
    for (int k = 0; k < ppdu.mpdu_count; k++) u_scoreboard.mpdus[ppdu.mpdu_first+k].aborted = 1'b1;
    note($sformatf("PPDU %0d of play %0d now expected filtered", ppdu.index, ppdu.play));
  endfunction

  // Gain index of every chain held while a PPDU is in progress
  task automatic watch_gain(int index, logic [GAIN_W-1:0] held);
    exp_ppdu ppdu = u_scoreboard.ppdus[index];
    bit moved = 1'b0;
    while (cycle < ppdu.end_cycle - LISTEN_LIMIT_CYCLES) begin
      @(posedge clk);
      for (int chain = 0; chain < CHAINS; chain++) moved |= gain_index[chain] !== held;
    end
    check(!moved ^ corrupt("meet_config"), "meet_config",
          $sformatf("PPDU %0d: gain index moved from %0d before its computed end", ppdu.index, held));
  endtask

  // Filters and manual gain written right after the rx_start of PPDU 0, which keeps the
  // configuration it found at detection. PPDUs 1 and 2 follow the filters, PPDU 3 the gain.
  task automatic scenario_config();
    logic [APB_DATA_W-1:0] ctrl = case_ctrl() | 32'h1 << CTRL_ID_FILTER | 32'h1 << CTRL_RA_FILTER;
    logic [APB_DATA_W-1:0] agc = reset_values[REG_AGC_CFG] & ~32'h007F_0000 | 32'd58 << 16;
    logic [GAIN_W-1:0] held;
    if (case_ppdus.size() != 4) begin
      check(0, "scenario", "the config scenario needs a case of four PPDUs");
      return;
    end
    play_case(0);
    wait_rx_start();
    held = gain_index[0];
    meet_write(REG_CTRL, ctrl, meet_ppdu(0, 0), "ID and RA filters on after rx_start");
    meet_write(REG_AGC_CFG, agc, meet_ppdu(0, 0), "manual gain 58 after rx_start");
    expect_filtered(meet_ppdu(0, 1));
    expect_filtered(meet_ppdu(0, 2));
    watch_gain(meet_ppdu(0, 0), held);
    while (!u_scoreboard.ppdus[meet_ppdu(0, 3)].started && cycle < max_cycles) @(posedge clk);
    for (int chain = 0; chain < CHAINS; chain++) begin
      check(gain_index[chain] === 7'd58, "meet_config",
            $sformatf("gain%0d_index %0d at the rx_start of PPDU 3, expected 58", chain, gain_index[chain]));
    end
    note($sformatf("gain index %0d during PPDU 0, %0d at PPDU 3", held, gain_index[0]));
    wait_play_done();
    drain();
  endtask

  // Read every pilot word of the case's width, in listen and while the equalizer reads the table
  task automatic scenario_pilot_read();
    int addresses[$];
    int words[$];
    int base = int'(TBL_TP_PILOTS) + 32'h200 * channel_width;
    int index = meet_ppdu(0, 0);
    int reads = 0;
    int waited = 0;
    int most = 0;
    int baseline;
    int elapsed;
    logic [APB_DATA_W-1:0] data;
    foreach (write_addr[i]) begin
      if (write_addr[i] >= base && write_addr[i] < base + 32'h200) begin
        addresses.push_back(write_addr[i]);
        words.push_back(write_data[i]);
      end
    end
    if (addresses.size() == 0) begin
      check(0, "pilot_read", "no pilot words booted for the case's width");
      return;
    end

    // Time a register read, which has no wait state, then every pilot word in listen
    timed_read(REG_BUILD, data, baseline);
    foreach (addresses[i]) begin
      timed_read(addresses[i][APB_ADDR_W-1:0], data, elapsed);
      check(data === words[i] && elapsed == baseline, "pilot_read",
            $sformatf("listen: pilot word 0x%03x reads 0x%08x in %0d edges, booted 0x%08x, %0d edges without wait",
                      addresses[i], data, elapsed, words[i], baseline));
    end

    // Read them in turn from the rx_start to the rx_end of a traveling-pilot PPDU
    play_case(0);
    wait_rx_start();
    while (!u_scoreboard.ppdus[index].ended && cycle < max_cycles) begin
      automatic int k = reads % addresses.size();
      yield_to_probe();
      timed_read(addresses[k][APB_ADDR_W-1:0], data, elapsed);
      check(data === (words[k] ^ 32'(corrupt("pilot_read"))) && elapsed <= baseline + 1, "pilot_read",
            $sformatf("pilot word 0x%03x reads 0x%08x during the PPDU in %0d edges, booted 0x%08x, at most %0d edges",
                      addresses[k], data, elapsed, words[k], baseline + 1));
      reads++;
      if (elapsed > baseline) waited++;
      if (elapsed - baseline > most) most = elapsed - baseline;
    end
    check(reads > 0, "pilot_read", "no pilot-table read during the PPDU");
    note($sformatf("%0d pilot-table reads during the PPDU, %0d with wait states, at most %0d", reads, waited, most));
    wait_play_done();
    drain();
  endtask

  // Start a transfer whose access cycle ends at the edge where cycle reads the given value
  task automatic access_ending_at(longint finish_at, bit write, logic [APB_ADDR_W-1:0] address,
                                  logic [APB_DATA_W-1:0] value, output logic [APB_DATA_W-1:0] data);
    logic error;
    bit timed_out;
    longint started;
    while (cycle < finish_at - 3) @(posedge clk);
    started = cycle;
    check(started == finish_at - 3 - corrupt("collide_timing") && !u_apb.busy, "collide_timing",
          $sformatf("transfer to 0x%03x due to start at %0d found cycle %0d, APB busy %b", address, finish_at - 3,
                    started, u_apb.busy));
    u_apb.access(write, address, value, data, error, timed_out);
    check(!timed_out && error === 1'b0 && cycle == finish_at, "collide_timing",
          $sformatf("transfer to 0x%03x ended at %0d, due at %0d, PSLVERR %b", address, cycle, finish_at, error));
  endtask

  // COUNT_CLEAR and reads in the update cycles of event counter 0 (the detection cycle, two
  // cycles before rx_start) and of the good rx_end event (the cycle of rx_end). A reference play
  // gives both cycles, and every later play must show its pulses at the same offsets.
  task automatic scenario_events_clear();
    // Offsets from the update cycle of each play's transfers, or 99 for none
    int detection_clears[5] = '{-1, 0, 1, 99, 99};
    int end_clears[5] = '{99, 99, -1, 0, 1};
    int end_reads[5] = '{0, 1, 99, 99, 99};
    longint origin;
    longint start_offset;
    longint end_offset;
    logic [APB_DATA_W-1:0] data;
    int index;
    int wanted;

    // Reference play
    play_case(0);
    origin = cycle;
    index = meet_ppdu(0, 0);
    wait_ppdu_end(index);
    start_offset = u_scoreboard.ppdus[index].rx_start_cycle - origin;
    end_offset = u_scoreboard.ppdus[index].rx_end_cycle - origin;
    note($sformatf("reference play: rx_start %0d and rx_end %0d cycles after the play began", start_offset,
                   end_offset));
    wait_play_done();

    foreach (detection_clears[k]) begin
      automatic int play = k + 1;
      automatic longint detection;
      automatic longint ended;
      play_case(play);
      origin = cycle;
      index = meet_ppdu(play, 0);
      detection = origin + start_offset - 2;
      ended = origin + end_offset;

      // Clear in the cycles around the detection, then read event counter 0
      if (detection_clears[k] != 99) begin
        access_ending_at(detection + detection_clears[k], 1'b1, REG_COUNT_CLEAR, 32'h1, data);
        u_scoreboard.last_clear_cycle = cycle;
        while (cycle < detection + 200) @(posedge clk);
        u_apb.read(REG_EVENT_BASE, data, "events_clear");
        wanted = (detection_clears[k] < 0) ^ corrupt("events_clear");
        check(data === 32'(wanted), "events_clear",
              $sformatf("play %0d: EVENT[0] %0d after a clear %0d cycles from the detection cycle, expected %0d",
                        play, data, detection_clears[k], wanted));
        note($sformatf("play %0d: EVENT[0] %0d after a clear %0d cycles from the detection cycle", play, data,
                       detection_clears[k]));
      end

      // Clear or read in the cycles around the rx_end, then read event counter 1
      if (end_clears[k] != 99) begin
        access_ending_at(ended + end_clears[k], 1'b1, REG_COUNT_CLEAR, 32'h1, data);
        u_scoreboard.last_clear_cycle = cycle;
        repeat (8) @(posedge clk);
        u_apb.read(REG_EVENT_BASE + 12'h4, data, "events_clear");
        wanted = (end_clears[k] < 0) ^ corrupt("events_clear");
        check(data === 32'(wanted), "events_clear",
              $sformatf("play %0d: EVENT[1] %0d after a clear %0d cycles from the rx_end, expected %0d", play,
                        data, end_clears[k], wanted));
        note($sformatf("play %0d: EVENT[1] %0d after a clear %0d cycles from the rx_end", play, data,
                       end_clears[k]));
      end else begin
        access_ending_at(ended + end_reads[k], 1'b0, REG_EVENT_BASE + 12'h4, '0, data);
        wanted = (end_reads[k] > 0) ^ corrupt("events_clear");
        check(data === 32'(wanted), "events_clear",
              $sformatf("play %0d: EVENT[1] reads %0d %0d cycles from the rx_end, expected %0d", play, data,
                        end_reads[k], wanted));
        note($sformatf("play %0d: EVENT[1] reads %0d %0d cycles from the rx_end", play, data, end_reads[k]));
      end
      repeat (2) @(posedge clk);
      check(u_scoreboard.ppdus[index].rx_start_cycle == detection + 2
            && u_scoreboard.ppdus[index].rx_end_cycle == ended, "collide_timing",
            $sformatf("play %0d: rx_start and rx_end at %0d and %0d, expected at %0d and %0d from the reference",
                      play, u_scoreboard.ppdus[index].rx_start_cycle - origin,
                      u_scoreboard.ppdus[index].rx_end_cycle - origin, start_offset, end_offset));
      wait_play_done();
    end

    // Clear once more in the quiet, so that the final event check starts from there
    repeat (LISTEN_LIMIT_CYCLES) @(posedge clk);
    u_apb.write(REG_COUNT_CLEAR, 32'h1, "events_clear");
    u_scoreboard.last_clear_cycle = cycle;
    drain();
  endtask

  // Words that leave back to back once tready rises after a stall of 256 cycles or more. Every
  // word of a PPDU whose rx_end came 3 cycles or more before the release can leave, so at least
  // those not yet taken must leave without a gap.
  longint low_since = -1;
  bit drain_counting;
  int drain_beats;
  int drain_waiting;
  int unsigned stalled_beats;
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      low_since = -1;
      drain_counting = 1'b0;
    end else if (m_axis_tready !== 1'b1) begin
      if (low_since < 0) low_since = cycle;
      stalled_beats = u_sink.beats;
      if (drain_counting) finish_drain("tready fell", 1'b0);
    end else begin
      if (low_since >= 0 && cycle - low_since >= 256) begin
        drain_waiting = waiting_words(cycle - 3);
        drain_beats = 0;
        drain_counting = drain_waiting >= 0;
        if (drain_waiting < 0) note("drain rate not checked after this stall: a PPDU ended early or overflowed");
      end
      low_since = -1;
      if (drain_counting) begin
        if (m_axis_tvalid === 1'b1) drain_beats++;
        else finish_drain("tvalid fell", 1'b1);
      end
    end
  end

  // A fall of tready ends the count with no gap, so only a fall of tvalid can fail it
  function automatic void finish_drain(string why, bit gap);
    int wanted = drain_waiting + corrupt("drain_rate");
    drain_counting = 1'b0;
    check(!gap || drain_beats >= wanted, "drain_rate",
          $sformatf("%0d beats back to back after the release until %s, %0d words of ended PPDUs were waiting",
                    drain_beats, why, wanted));
    note($sformatf("%0d beats back to back after the release, %0d words of ended PPDUs were waiting", drain_beats,
                   drain_waiting));
  endfunction

  // Words of the MPDUs of every PPDU that ended good by the given cycle, less the beats taken
  // before the stall ended, or -1 after a reset or when a PPDU ended in a way that leaves its
  // MPDU lengths open
  function automatic int waiting_words(longint by_cycle);
    int words = 0;
    if (u_scoreboard.last_reset_cycle > 0) return -1;
    foreach (u_scoreboard.ppdus[i]) begin
      automatic exp_ppdu ppdu = u_scoreboard.ppdus[i];
      if (!ppdu.ended || ppdu.rx_end_cycle > by_cycle || ppdu.rx_end_cycle < u_scoreboard.last_reset_cycle) continue;
      if (ppdu.seen_reason inside {REASON_CARRIER_LOST, REASON_OVERFLOW}) return -1;
      if (ppdu.seen_reason != REASON_GOOD) continue;
      for (int k = 0; k < ppdu.mpdu_count; k++) begin
        words += (u_scoreboard.mpdus[ppdu.mpdu_first+k].data.size() + 3) / 4;
      end
    end
    return words - int'(stalled_beats);
  endfunction

  // Duty counters against the enabled cycles of one PPDU, from its detection D (rx_start - 2),
  // SIG report S (rxv_sig_valid - 2, also for a PPDU refused at its SIG), last DRAIN cycle Q
  // (rx_end + 2) and E, the cycle after the strobe of the sample at the computed end. The first
  // cycle W of the SIG window shows at no port, so eq, demap, dint, vit and sig are checked
  // against one another. A read with access cycle r after a clear with access cycle c counts
  // the enabled cycles from c + 1 to r - 1.
  localparam int UNIT_AGC = 0, UNIT_RING = 1, UNIT_DET = 2, UNIT_SYNC = 3, UNIT_FFT = 4, UNIT_CHEST = 5,
                 UNIT_EQ = 6, UNIT_DEMAP = 7, UNIT_DINT = 8, UNIT_VIT = 9, UNIT_SIG = 10, UNIT_MPDU = 11,
                 UNIT_LDPC = 12;
  longint sig_valid_at[int];

  // Keep the cycle of each PPDU's rxv_sig_valid
  always @(posedge clk) begin
    if (rst_n === 1'b1 && rxv_sig_valid === 1'b1 && u_scoreboard.open_ppdu >= 0) sig_valid_at[u_scoreboard.open_ppdu] = cycle;
  end

  // Clear the counters and give the edge that ends the access cycle
  task automatic clear_counters(output longint cleared);
    u_apb.write(REG_COUNT_CLEAR, 32'h1, "duty");
    cleared = cycle;
    u_scoreboard.last_clear_cycle = cycle;
  endtask

  // Read every duty counter and give the edge that ends each access cycle
  task automatic read_duty(output logic [APB_DATA_W-1:0] values[NUM_UNITS], output longint read_at[NUM_UNITS]);
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      u_apb.read(APB_ADDR_W'(REG_DUTY_BASE + 4 * unit), values[unit], "duty");
      read_at[unit] = cycle;
    end
  endtask

  function automatic void check_duty(string where, int unit, logic [APB_DATA_W-1:0] value, longint wanted);
    wanted += corrupt("duty");
    check(value == wanted, "duty", $sformatf("%s: DUTY[%0d] %0d, expected %0d", where, unit, value, wanted));
  endfunction

  task automatic scenario_duty();
    logic [APB_DATA_W-1:0] values[NUM_UNITS];
    logic [APB_DATA_W-1:0] data;
    longint read_at[NUM_UNITS];
    longint cleared;
    string where;

    // Listen alone: agc, ring and det on, every other unit off
    clear_counters(cleared);
    repeat (1000) @(posedge clk);
    read_duty(values, read_at);
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      check_duty("listen", unit, values[unit], (unit <= UNIT_DET) ? read_at[unit] - cleared - 1 : 0);
    end
    note($sformatf("listen: DUTY[0] %0d over %0d cycles", values[0], read_at[0] - cleared - 1));

    // One clear before each PPDU of the play and the reads once the receiver is idle again
    play_case(0);
    foreach (case_ppdus[i]) begin
      automatic int index = meet_ppdu(0, i);
      automatic exp_ppdu ppdu = u_scoreboard.ppdus[index];
      automatic longint detection;
      automatic longint report;
      automatic longint drained;
      automatic longint away;
      automatic int slack = 2 * cycles_per_sample;
      automatic bit entered = ppdu.reason != REASON_UNSUPPORTED;
      automatic bit ldpc = ppdu.ldpc_given && ppdu.ldpc_codewords_max > 0;
      where = $sformatf("PPDU %0d (%s%s)", i, ldpc ? "LDPC " : "", reason_name(ppdu.reason));
      clear_counters(cleared);
      wait_ppdu_end(index);
      data = '0;
      while (data[4] !== 1'b1 && cycle < max_cycles) begin
        yield_to_probe();
        u_apb.read(REG_STATUS, data, "duty");
      end
      read_duty(values, read_at);
      if (!(ppdu.reason inside {REASON_GOOD, REASON_UNSUPPORTED}) || !sig_valid_at.exists(index)
          || ppdu.rx_start_cycle - 2 <= cleared) begin
        check(0, "duty", $sformatf("%s: outcome, SIG report or clear before the detection not as the scenario needs",
                                   where));
        continue;
      end
      detection = ppdu.rx_start_cycle - 2;
      report = sig_valid_at[index] - 2;
      drained = ppdu.rx_end_cycle + 2;

      // agc and ring count every cycle, det every cycle but D + 1 to E
      check_duty(where, UNIT_AGC, values[UNIT_AGC], read_at[UNIT_AGC] - cleared - 1);
      check_duty(where, UNIT_RING, values[UNIT_RING], read_at[UNIT_RING] - cleared - 1);
      away = (read_at[UNIT_DET] - cleared - 1) - values[UNIT_DET];
      check(detection + away >= ppdu.end_cycle - slack && detection + away <= ppdu.end_cycle + slack + 4, "duty",
            $sformatf("%s: det off for %0d cycles after the detection, up to %0d cycles from the true end, expected within %0d",
                      where, away, detection + away - ppdu.end_cycle, slack));

      // sync, fft and chest from D to Q, or to S + 2 for a PPDU refused at its SIG
      for (int unit = UNIT_SYNC; unit <= UNIT_CHEST; unit++) begin
        check_duty(where, unit, values[unit], (entered ? drained : report + 2) - detection + 1);
      end

      // eq and demap from W, dint and vit alike, sig from W to S + 1 and the offset cycle
      check_duty(where, UNIT_DEMAP, values[UNIT_DEMAP], values[UNIT_EQ]);
      check_duty(where, UNIT_VIT, values[UNIT_VIT], values[UNIT_DINT]);
      if (!entered) begin
        check_duty(where, UNIT_DINT, values[UNIT_DINT], values[UNIT_EQ]);
        check_duty(where, UNIT_SIG, values[UNIT_SIG], values[UNIT_EQ] + 1);
        check_duty(where, UNIT_MPDU, values[UNIT_MPDU], 0);
        check_duty(where, UNIT_LDPC, values[UNIT_LDPC], 0);
      end else begin
        check_duty(where, UNIT_DINT, values[UNIT_DINT], ldpc ? values[UNIT_EQ] - (drained - report) : values[UNIT_EQ]);
        check_duty(where, UNIT_SIG, values[UNIT_SIG], values[UNIT_EQ] - (drained - report) + 2);
        check_duty(where, UNIT_MPDU, values[UNIT_MPDU], drained - report);
        check_duty(where, UNIT_LDPC, values[UNIT_LDPC], ldpc ? drained - report : 0);
      end
      note($sformatf("%s: over %0d cycles DUTY %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d, det off %0d",
                     where, read_at[0] - cleared - 1, values[0], values[1], values[2], values[3], values[4], values[5],
                     values[6], values[7], values[8], values[9], values[10], values[11], values[12], away));
    end
    wait_play_done();
    drain();
  endtask

  task automatic timed_read(logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data,
                            output int elapsed);
    longint started = cycle;
    u_apb.read(address, data, "pilot_read");
    elapsed = int'(cycle - started);
  endtask

  // Main sequence
  initial begin
    string path;
    int minimum_ppdus;
    bit scenario_known;
    rst_n = 1'b0;
    strobe = 1'b0;
    foreach (antenna_re[chain]) begin
      antenna_re[chain] = 0;
      antenna_im[chain] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("case=%s", case_stem)) case_stem = "dv/tests/cases/mcs0_clean";
    if (!$value$plusargs("tables=%s", tables_path)) tables_path = "dv/tables/kd_tables.txt";
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "play";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = DEFAULT_MAX_CYCLES;
    if (!$value$plusargs("repeat=%d", repeat_count)) repeat_count = 1;
    if (!$value$plusargs("pre_lines=%d", pre_lines)) pre_lines = 0;
    if (!$value$plusargs("post_lines=%d", post_lines)) post_lines = 100;
    if (!$value$plusargs("pad_noise=%d", pad_noise)) pad_noise = 0;
    if (!$value$plusargs("drain_cycles=%d", drain_cycles)) drain_cycles = 40_000;
    if (!$value$plusargs("reset_line=%d", reset_line)) reset_line = -1;
    if (!$value$plusargs("chan_between=%d", chan_between)) chan_between = -1;
    if (!$value$plusargs("next_case=%s", next_case)) next_case = "";
    if (!$value$plusargs("pilot_tables=%s", pilot_tables)) pilot_tables = "";
    if (!$value$plusargs("break_check=%s", break_name)) break_name = "";
    echo_mode = $test$plusargs("echo");
    reset_on_stream = $test$plusargs("reset_on_stream");
    irq_checks = $test$plusargs("irq");
    read_back_all = $test$plusargs("read_back_all");
    u_scoreboard.overflow_rule = $test$plusargs("overflow_rule");
    u_scoreboard.end_check = $test$plusargs("cca_end");
    if (!$value$plusargs("enable_line=%d", enable_line)) enable_line = -1;
    if (!$value$plusargs("disable_line=%d", disable_line)) disable_line = -1;
    if (!$value$plusargs("reset_state=%s", reset_state)) reset_state = "";
    read_meet_settings();
    if (!$value$plusargs("agc_start=%s", agc_start)) agc_start = "enable";
    if (!$value$plusargs("outcome=%s", u_scoreboard.outcome_letters)) u_scoreboard.outcome_letters = "";
    u_scoreboard.false_detections = $test$plusargs("false_detections");
    begin
      string text;
      int first = 0;
      if ($value$plusargs("play_levels=%s", text)) begin
        for (int i = 0; i <= text.len(); i++) begin
          if (i == text.len() || text[i] == ",") begin
            play_levels_db.push_back(text.substr(first, i - 1).atoreal());
            first = i + 1;
          end
        end
      end
    end
    if (echo_mode) note("the behavioural receiver answers in place of the device");
    begin
      int percent;
      int seed;
      if (!$value$plusargs("stall_pct=%d", percent)) percent = 0;
      if (!$value$plusargs("stall_seed=%d", seed)) seed = 1;
      u_sink.configure(percent, seed);
      u_scoreboard.stream_stalled = (percent > 0);
    end
    begin
      int low;
      int high;
      int runs;
      if (!$value$plusargs("stall_low=%d", low)) low = 0;
      if (!$value$plusargs("stall_high=%d", high)) high = 1;
      if (!$value$plusargs("stall_runs=%d", runs)) runs = 0;
      u_sink.configure_pattern(low, high, runs);
      if (low > 0) u_scoreboard.stream_stalled = 1'b1;
    end
    note($sformatf("test %s, %s build, scenario %s, case %s", test_name, BUILD_NAME, scenario, case_stem));
    fill_reset_values();

    // Read the case
    void'(read_writes(tables_path, write_addr, write_data));
    if (pilot_tables != "") merge_table_file(pilot_tables);
    void'(read_writes({case_stem, ".cfg"}, cfg_addr, cfg_data));
    void'(read_samples({case_stem, ".smp"}));
    void'(read_expected({case_stem, ".exp"}));
    channel_width = 0;
    foreach (cfg_addr[i]) if (cfg_addr[i] == REG_CHAN) channel_width = cfg_data[i] & 7;

    // Run the gain loop in place of the manual gain when asked
    if ($test$plusargs("gain_loop")) begin
      foreach (cfg_addr[i]) begin
        if (cfg_addr[i] == REG_CTRL) cfg_data[i] = cfg_data[i] | (32'd1 << CTRL_AGC_ENABLE);
      end
      note("gain loop on");
    end
    // Boot with the receiver off when the enable test sets it, or on when it clears it first
    if (enable_line >= 0) begin
      foreach (cfg_addr[i]) begin
        if (cfg_addr[i] == REG_CTRL) cfg_data[i] = (disable_line >= 0) ? cfg_data[i] | 32'h1 : cfg_data[i] & ~32'h1;
      end
    end
    apply_ctrl_plusargs();
    cycles_per_sample = cycles_per_sample_of(channel_width);
    u_gain.configure();

    // Let the first PPDU be missed when its STF starts less than 4 L samples after the enable,
    // which the detector does not promise to find (L = 16 samples at 2 MHz)
    if (enable_line >= 0 && case_ppdus.size() > 0) begin
      u_scoreboard.optional_first = case_ppdus[0].start_line - enable_line
                                    < 4 * ((channel_width == 4) ? 8 : 16 << channel_width);
    end
    note($sformatf("%0d table writes, %0d configuration writes, %0d sample lines of %0d chains, %0d PPDUs, %0d MPDUs, %0d cycles per sample",
                   write_addr.size(), cfg_addr.size(), sample_re[0].size(), file_chains, case_ppdus.size(),
                   case_mpdus.size(), cycles_per_sample));
    minimum_ppdus = corrupt("file") ? case_ppdus.size() + 1 : 1;
    check(sample_re[0].size() > 0 && case_ppdus.size() >= minimum_ppdus, "file",
          $sformatf("case has %0d sample lines and %0d PPDUs", sample_re[0].size(), case_ppdus.size()));
    if (file_chains < CHAINS) note("the sample file has one chain, so chain 1 plays the same samples");
    u_sink.open_pcap({out_dir, "/", test_name, ".pcap"});

    // Check the scenario name
    scenario_known = scenario inside {"play", "overflow", "reset", "registers", "meet", "agc_start",
                                      "collide", "config", "pilot_read", "events_clear", "duty",
                                      "bring_up"};
    check(scenario_known ^ corrupt("scenario"), "scenario", $sformatf(
          "scenario %s, known %0b", scenario, scenario_known));

    // Reset and boot
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    if (scenario == "registers") begin
      scenario_registers();
    end else begin
      boot();
      wait_lines(pre_lines);
      case (scenario)
        "play": scenario_play();
        "overflow": scenario_overflow();
        "reset": scenario_reset();
        "meet": scenario_meet();
        "agc_start": scenario_agc_start();
        "collide": scenario_collide();
        "config": scenario_config();
        "pilot_read": scenario_pilot_read();
        "events_clear": scenario_events_clear();
        "duty": scenario_duty();
        "bring_up": scenario_bring_up();
        default: note({"scenario ", scenario, " not run"});
      endcase
      if (scenario != "overflow") check_event_counters();
      check_ldpc_counters();
    end
    finish_run();
  end

  function automatic int cycles_per_sample_of(int width);
    case (width)
      0: return CYCLES_PER_SAMPLE_2MHZ;
      1: return CYCLES_PER_SAMPLE_4MHZ;
      4: return CYCLES_PER_SAMPLE_1MHZ;
      default: return CYCLES_PER_SAMPLE_8MHZ;
    endcase
  endfunction

endmodule
