// APB4 register file

module kd_ctl_regs
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter kd_bw_e MAX_BW = BW_8MHZ,
    parameter int unsigned MAX_MCS = 9,
    parameter int unsigned FFT_LOG2_MAX = 8,
    parameter int unsigned IRQ_W = IRQ_BITS,
    parameter int unsigned ERR_W = 2
) (
    input logic clk,
    input logic rst_n,

    kd_apb_if.slave apb,

    // Tables
    input  logic                  table_hit,
    input  logic                  table_ready,
    input  logic [APB_DATA_W-1:0] table_read_data,
    output logic                  table_write_allowed,

    // Status
    input kd_front_e               front_state,
    input kd_back_e                back_state,
    input logic                    outstanding,
    input logic                    cca_busy,
    input kd_rxv_t                 rxv,
    input logic      [INDEX_W-1:0] sample_count,
    input logic      [       31:0] duty_count     [         NUM_UNITS],
    input logic      [       31:0] event_count    [NUM_EVENT_COUNTERS],
    input logic      [       31:0] ldpc_codewords,
    input logic      [       31:0] ldpc_failed,
    input logic      [       31:0] ldpc_iterations,

    // Status bits set by hardware
    input logic [IRQ_W-1:0] irq_set,
    input logic [ERR_W-1:0] err_set,

    // Configuration and interrupt
    output kd_cfg_t reg_cfg,
    output logic    count_clear,
    output logic    irq
);

  localparam int unsigned CTRL_W = 6;
  localparam int unsigned ID_MATCH_W = ID_W + 2;
  localparam int unsigned DUTY_INDEX_W = $clog2(NUM_UNITS);
  localparam int unsigned EVENT_INDEX_W = $clog2(NUM_EVENT_COUNTERS);
  localparam int unsigned ID_ENABLE_BIT = ID_W + 1;

  // Registers
  logic   [       CTRL_W-1:0] ctrl;
  kd_bw_e                     chan;
  logic   [   ID_MATCH_W-1:0] id_match0;
  logic   [   ID_MATCH_W-1:0] id_match1;
  logic   [             31:0] mac_low;
  logic   [             15:0] mac_high;
  logic   [             15:0] det_cfg;
  logic   [              6:0] agc_target;
  logic   [              6:0] ed_threshold;
  logic   [       GAIN_W-1:0] manual_gain;
  logic   [              7:0] carrier_margin;
  logic   [  LDPC_ITER_W-1:0] ldpc_cap_2mhz;
  logic   [  LDPC_ITER_W-1:0] ldpc_cap_4mhz;
  logic   [  LDPC_ITER_W-1:0] ldpc_cap_8mhz;
  logic   [  LDPC_ITER_W-1:0] ldpc_cap_1mhz;
  logic   [        IRQ_W-1:0] irq_enable;
  logic   [        IRQ_W-1:0] irq_status;
  logic   [        ERR_W-1:0] err_status;

  // Decode
  logic                       access;
  logic                       table_space;
  logic                       mapped;
  logic                       read_only;
  logic                       ready;
  logic                       error;
  logic                       write_strobe;
  logic                       config_write;
  logic   [   APB_DATA_W-1:0] byte_mask;
  logic   [   APB_DATA_W-1:0] register_image;
  logic   [   APB_DATA_W-1:0] written;
  logic   [        IRQ_W-1:0] clear_bits;
  logic                       duty_hit;
  logic                       event_hit;
  logic   [   APB_ADDR_W-1:0] duty_offset;
  logic   [   APB_ADDR_W-1:0] event_offset;
  logic   [ DUTY_INDEX_W-1:0] duty_index;
  logic   [EVENT_INDEX_W-1:0] event_index;
  logic                       chan_refused;
  logic                       receiver_idle;

  assign access = rst_n && apb.psel && apb.penable;
  assign table_space = apb.paddr >= TBL_SIG_LAYOUT;

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    assign byte_mask[8*lane+:8] = {8{apb.pstrb[lane]}};
  end

  // Locate counters
  assign duty_offset = apb.paddr - REG_DUTY_BASE;
  assign event_offset = apb.paddr - REG_EVENT_BASE;
  assign duty_index = duty_offset[2+:DUTY_INDEX_W];
  assign event_index = event_offset[2+:EVENT_INDEX_W];
  assign duty_hit = (apb.paddr >= REG_DUTY_BASE) && (32'(duty_offset) < 4 * NUM_UNITS) &&
      (apb.paddr[1:0] == 2'b00);
  assign event_hit = (apb.paddr >= REG_EVENT_BASE) &&
      (32'(event_offset) < 4 * NUM_EVENT_COUNTERS) && (apb.paddr[1:0] == 2'b00);

  // Read the addressed register
  always_comb begin
    register_image = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    unique case (apb.paddr)
      REG_BUILD: begin
        register_image = {
          BUILD_MAGIC, BUILD_VERSION, 2'(CHAINS), 2'(MAX_BW), 4'(MAX_MCS), 4'(FFT_LOG2_MAX)
        };
        read_only = 1'b1;
      end
      REG_CTRL: register_image[CTRL_W-1:0] = ctrl;
      REG_CHAN: register_image[2:0] = chan;
      REG_ID_MATCH0: register_image[ID_MATCH_W-1:0] = id_match0;
      REG_ID_MATCH1: register_image[ID_MATCH_W-1:0] = id_match1;
      REG_MAC_LO: register_image = mac_low;
      REG_MAC_HI: register_image[15:0] = mac_high;
      REG_DET_CFG: register_image[15:0] = det_cfg;
      REG_AGC_CFG: begin
        register_image[6:0]   = agc_target;
        register_image[14:8]  = ed_threshold;
        register_image[22:16] = manual_gain;
      end
      REG_CARRIER_CFG: register_image[7:0] = carrier_margin;
      REG_STATUS: begin
        register_image[1:0] = front_state;
        register_image[3:2] = back_state;
        register_image[4] = receiver_idle;
        register_image[5] = cca_busy;
        register_image[6] = outstanding;
        read_only = 1'b1;
      end
      REG_IRQ_ENABLE: register_image[IRQ_W-1:0] = irq_enable;
      REG_IRQ_STATUS: register_image[IRQ_W-1:0] = irq_status;
      REG_RXV0: begin
        register_image = {
          rxv.sig.id,
          rxv.sig.uplink,
          rxv.sig.response,
          rxv.sig.traveling,
          rxv.sig.smoothing,
          rxv.sig.sgi,
          rxv.sig.aggregation,
          rxv.sig.fmt == FMT_LONG,
          rxv.sig.bw,
          rxv.sig.mcs,
          rxv.sig.length
        };
        read_only = 1'b1;
      end
      REG_RXV3: begin
        register_image[1:0] = rxv.sig.fmt;
        read_only = 1'b1;
      end
      REG_RXV1: begin
        register_image = {rxv.rssi, rxv.cfo};
        read_only = 1'b1;
      end
      REG_RXV2: begin
        register_image = {
          rxv.sig.ndp, rxv.sig.mu, rxv.sig.stbc, rxv.sig.coding, rxv.seq, rxv.snr, rxv.sfo
        };
        read_only = 1'b1;
      end
      REG_ERR_STATUS: register_image[ERR_W-1:0] = err_status;
      REG_COUNT_CLEAR: register_image = '0;
      REG_SAMPLE_COUNT: begin
        register_image[INDEX_W-1:0] = sample_count;
        read_only = 1'b1;
      end
      REG_LDPC_CFG: begin
        register_image[LDPC_CAP_2MHZ_LSB+:LDPC_ITER_W] = ldpc_cap_2mhz;
        register_image[LDPC_CAP_4MHZ_LSB+:LDPC_ITER_W] = ldpc_cap_4mhz;
        register_image[LDPC_CAP_8MHZ_LSB+:LDPC_ITER_W] = ldpc_cap_8mhz;
        register_image[LDPC_CAP_1MHZ_LSB+:LDPC_ITER_W] = ldpc_cap_1mhz;
      end
      REG_LDPC_CODEWORDS: begin
        register_image = ldpc_codewords;
        read_only = 1'b1;
      end
      REG_LDPC_FAILED: begin
        register_image = ldpc_failed;
        read_only = 1'b1;
      end
      REG_LDPC_ITERATIONS: begin
        register_image = ldpc_iterations;
        read_only = 1'b1;
      end
      default: begin
        if (duty_hit) begin
          for (int unit = 0; unit < NUM_UNITS; unit++) begin
            if (32'(duty_index) == unit) begin
              register_image = duty_count[unit];
            end
          end
          read_only = 1'b1;
        end else if (event_hit) begin
          for (int counter = 0; counter < NUM_EVENT_COUNTERS; counter++) begin
            if (32'(event_index) == counter) begin
              register_image = event_count[counter];
            end
          end
          read_only = 1'b1;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  assign written = (register_image & ~byte_mask) | (apb.pwdata & byte_mask);
  assign clear_bits = apb.pwdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0];

  // Check the transfer
  assign receiver_idle = (front_state == FRONT_LISTEN) && (back_state == BACK_IDLE) && !outstanding;
  assign table_write_allowed = !ctrl[CTRL_RX_ENABLE] && receiver_idle;
  assign chan_refused = (apb.paddr == REG_CHAN) && !width_in_build(kd_bw_e'(written[2:0]), MAX_BW);

  always_comb begin
    if (table_space) begin
      ready = table_ready;
      error = !table_hit || (apb.pwrite && !table_write_allowed);
    end else begin
      ready = 1'b1;
      error = !mapped || (apb.pwrite && (read_only || chan_refused));
    end
  end

  assign apb.pready   = access && ready;
  assign apb.pslverr  = access && ready && error;
  assign apb.prdata   = table_space ? table_read_data : register_image;
  assign write_strobe = access && ready && apb.pwrite && !error && !table_space;
  assign count_clear  = write_strobe && (apb.paddr == REG_COUNT_CLEAR) && written[0];

  // Leave the reset out of the register enable, where the reset branch takes priority anyway,
  // because an enable that holds it makes the reset and the write exclusive branches, which
  // the equivalence reference writes with an x default
  assign config_write = apb.psel && apb.penable && ready && apb.pwrite && !error && !table_space;

  // Write control registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl           <= CTRL_W'(1) << CTRL_AGC_ENABLE;
      chan           <= BW_2MHZ;
      id_match0      <= '0;
      id_match1      <= '0;
      mac_low        <= '0;
      mac_high       <= '0;
      det_cfg        <= 16'h0380;
      agc_target     <= 7'd51;
      ed_threshold   <= 7'd40;
      manual_gain    <= 7'd64;
      carrier_margin <= 8'd2;
      ldpc_cap_2mhz  <= LDPC_CAP_2MHZ_RESET;
      ldpc_cap_4mhz  <= LDPC_CAP_4MHZ_RESET;
      ldpc_cap_8mhz  <= LDPC_CAP_8MHZ_RESET;
      ldpc_cap_1mhz  <= LDPC_CAP_1MHZ_RESET;
      irq_enable     <= '0;
    end else if (config_write) begin
      unique case (apb.paddr)
        REG_CTRL: ctrl <= written[CTRL_W-1:0];
        REG_CHAN: chan <= kd_bw_e'(written[2:0]);
        REG_ID_MATCH0: id_match0 <= written[ID_MATCH_W-1:0];
        REG_ID_MATCH1: id_match1 <= written[ID_MATCH_W-1:0];
        REG_MAC_LO: mac_low <= written;
        REG_MAC_HI: mac_high <= written[15:0];
        REG_DET_CFG: det_cfg <= written[15:0];
        REG_AGC_CFG: begin
          agc_target   <= written[6:0];
          ed_threshold <= written[14:8];
          manual_gain  <= written[22:16];
        end
        REG_CARRIER_CFG: carrier_margin <= written[7:0];
        REG_LDPC_CFG: begin
          ldpc_cap_2mhz <= written[LDPC_CAP_2MHZ_LSB+:LDPC_ITER_W];
          ldpc_cap_4mhz <= written[LDPC_CAP_4MHZ_LSB+:LDPC_ITER_W];
          ldpc_cap_8mhz <= written[LDPC_CAP_8MHZ_LSB+:LDPC_ITER_W];
          ldpc_cap_1mhz <= written[LDPC_CAP_1MHZ_LSB+:LDPC_ITER_W];
        end
        REG_IRQ_ENABLE: irq_enable <= written[IRQ_W-1:0];
        default: ;
      endcase
    end
  end

  // Set and clear status bits, hardware first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      err_status <= '0;
    end else begin
      if (write_strobe && (apb.paddr == REG_IRQ_STATUS)) begin
        irq_status <= (irq_status & ~clear_bits) | irq_set;
      end else begin
        irq_status <= irq_status | irq_set;
      end
      if (write_strobe && (apb.paddr == REG_ERR_STATUS)) begin
        err_status <= (err_status & ~clear_bits[ERR_W-1:0]) | err_set;
      end else begin
        err_status <= err_status | err_set;
      end
    end
  end

  assign irq = |(irq_status & irq_enable);

  // Present the configuration
  always_comb begin
    reg_cfg = '0;
    reg_cfg.rx_enable = ctrl[CTRL_RX_ENABLE];
    reg_cfg.id_filter_enable = ctrl[CTRL_ID_FILTER];
    reg_cfg.ra_filter_enable = ctrl[CTRL_RA_FILTER];
    reg_cfg.smoothing_enable = ctrl[CTRL_SMOOTHING];
    reg_cfg.agc_enable = ctrl[CTRL_AGC_ENABLE];
    reg_cfg.bw = chan;
    reg_cfg.match_id0 = id_match0[ID_W-1:0];
    reg_cfg.match_uplink0 = id_match0[ID_W];
    reg_cfg.match_enable0 = id_match0[ID_ENABLE_BIT];
    reg_cfg.match_id1 = id_match1[ID_W-1:0];
    reg_cfg.match_uplink1 = id_match1[ID_W];
    reg_cfg.match_enable1 = id_match1[ID_ENABLE_BIT];
    reg_cfg.mac_address = {mac_high, mac_low};
    reg_cfg.det_threshold = det_cfg[7:0];
    reg_cfg.det_rise_db = det_cfg[15:8];
    reg_cfg.agc_target_db = agc_target;
    reg_cfg.ed_threshold_db = ed_threshold;
    reg_cfg.manual_gain = manual_gain;
    reg_cfg.carrier_margin_db = carrier_margin;
    reg_cfg.ldpc_enable = ctrl[CTRL_LDPC_ENABLE];
    reg_cfg.ldpc_iteration_cap[0] = at_least_one(ldpc_cap_2mhz);
    reg_cfg.ldpc_iteration_cap[1] = at_least_one(ldpc_cap_4mhz);
    reg_cfg.ldpc_iteration_cap[2] = at_least_one(ldpc_cap_8mhz);
    reg_cfg.ldpc_iteration_cap[3] = at_least_one(ldpc_cap_1mhz);
  end

  // Take an iteration cap of 0 as 1
  function automatic logic [LDPC_ITER_W-1:0] at_least_one(logic [LDPC_ITER_W-1:0] cap);
    return (cap == '0) ? LDPC_ITER_W'(1) : cap;
  endfunction

endmodule
