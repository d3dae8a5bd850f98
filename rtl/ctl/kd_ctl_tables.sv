// SIG, CRC and traveling-pilot tables

module kd_ctl_tables
  import kd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register port
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic                  write_allowed,
    output logic                  hit,
    output logic                  ready,
    output logic [APB_DATA_W-1:0] read_data,

    // Readers
    input kd_bw_e bw,
    input logic eq_enable,
    kd_table_if.ctl tables
);

  localparam int unsigned PILOT_WORDS = TP_WIDTHS * TP_MAX_PATTERNS;
  localparam int unsigned PILOT_WORD_W = TP_MAX_PILOTS * SUBCARRIER_W;
  localparam int unsigned PILOT_ADDR_W = $clog2(PILOT_WORDS);
  localparam int unsigned PAIR_W = 2 * SUBCARRIER_W;
  localparam int unsigned FIELD_INDEX_W = 5;

  kd_field_pos_t                     layout              [SIG_FORMATS] [SIG_FIELDS];
  kd_crc_cfg_t                       crc;
  kd_crc_cfg_t                       crc_1mhz;
  logic          [   TP_PATTERN_W:0] tp_count            [  TP_WIDTHS];

  logic                              aligned;
  logic                              layout_hit;
  logic                              crc_hit;
  logic                              crc_1mhz_hit;
  logic                              count_hit;
  logic                              pilot_hit;
  logic          [              1:0] layout_format;
  logic          [FIELD_INDEX_W-1:0] layout_field;
  logic          [              1:0] count_width;
  logic          [              1:0] pilot_width;
  logic          [ TP_PATTERN_W-1:0] pilot_pattern;
  logic          [              1:0] pilot_pair;
  logic          [   APB_DATA_W-1:0] byte_mask;
  logic          [   APB_DATA_W-1:0] image;
  logic          [   APB_DATA_W-1:0] written;
  logic                              write_strobe;
  logic                              unused_written;

  logic                              eq_read;
  logic          [ PILOT_ADDR_W-1:0] eq_address;
  logic          [ PILOT_ADDR_W-1:0] apb_address;
  logic                              ram_enable;
  logic                              ram_write;
  logic          [ PILOT_ADDR_W-1:0] ram_address;
  logic          [ PILOT_WORD_W-1:0] ram_write_data;
  logic          [ PILOT_WORD_W-1:0] ram_read_data;
  logic                              apb_returning;
  logic                              apb_have;
  logic          [ PILOT_WORD_W-1:0] apb_word;
  logic          [ PILOT_WORD_W-1:0] current_word;
  logic                              word_available;
  logic                              pilot_access;
  logic                              pilot_write_refused;
  logic                              apb_read_issue;
  logic                              apb_write_issue;
  logic          [ PILOT_WORD_W-1:0] merged_word;
  logic                              apb_wants;
  logic                              eq_repeat;
  logic                              eq_served;
  logic                              eq_returning;
  logic                              eq_word_valid;
  logic          [ PILOT_ADDR_W-1:0] eq_word_address;
  logic          [ PILOT_WORD_W-1:0] eq_word;
  logic          [ PILOT_WORD_W-1:0] eq_read_data;

  // Decode the table space
  assign aligned = (paddr[1:0] == 2'b00);
  assign layout_format = paddr[8] ? 2'(SIG_LAYOUT_1M) : {1'b0, paddr[7]};
  assign layout_field = paddr[6:2];
  assign layout_hit = aligned && ((paddr[11:8] == TBL_SIG_LAYOUT[11:8]) ||
      (paddr[11:7] == TBL_SIG_LAYOUT_1M[11:7])) && (32'(layout_field) < SIG_FIELDS);
  assign crc_hit = (paddr == TBL_SIG_CRC);
  assign crc_1mhz_hit = (paddr == TBL_SIG_CRC_1M);
  assign count_width = paddr[3:2];
  assign count_hit = aligned && (paddr[11:4] == TBL_TP_COUNT[11:4]) &&
      (32'(count_width) < TP_WIDTHS);
  assign pilot_width = paddr[10:9];
  assign pilot_pattern = paddr[8:4];
  assign pilot_pair = paddr[3:2];
  assign pilot_hit = aligned && paddr[11] && (32'(pilot_width) < TP_WIDTHS);
  assign hit = layout_hit || crc_hit || crc_1mhz_hit || count_hit || pilot_hit;

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    assign byte_mask[8*lane+:8] = {8{pstrb[lane]}};
  end

  // Read the addressed entry
  always_comb begin
    image = '0;
    if (layout_hit) begin
      for (int format = 0; format < SIG_FORMATS; format++) begin
        for (int field = 0; field < SIG_FIELDS; field++) begin
          if (32'(layout_format) == format && 32'(layout_field) == field) begin
            image[5:0]  = layout[format][field].offset;
            image[11:8] = layout[format][field].width;
          end
        end
      end
    end else if (crc_hit) begin
      image[29:0] = crc;
    end else if (crc_1mhz_hit) begin
      image[29:0] = crc_1mhz;
    end else if (count_hit) begin
      for (int width = 0; width < TP_WIDTHS; width++) begin
        if (32'(count_width) == width) begin
          image[TP_PATTERN_W:0] = tp_count[width];
        end
      end
    end else if (pilot_hit) begin
      image[SUBCARRIER_W-1:0] = current_word[PAIR_W*pilot_pair+:SUBCARRIER_W];
      image[16+:SUBCARRIER_W] = current_word[PAIR_W*pilot_pair+SUBCARRIER_W+:SUBCARRIER_W];
    end
  end

  assign read_data = image;
  assign written = (image & ~byte_mask) | (pwdata & byte_mask);
  assign unused_written = ^written[APB_DATA_W-1:30];

  // Serve the pilot table, the equalizer first
  assign eq_read = tables.tp_read && eq_enable && (tables.tp_bw != BW_16MHZ) &&
      (tables.tp_bw <= BW_1MHZ);
  assign eq_address = PILOT_ADDR_W'({width_index(tables.tp_bw), tables.tp_pattern});
  assign apb_address = PILOT_ADDR_W'({pilot_width, pilot_pattern});

  assign pilot_access = rst_n && psel && pilot_hit;
  assign pilot_write_refused = pwrite && !write_allowed;
  assign word_available = apb_returning || apb_have;
  assign current_word = apb_returning ? ram_read_data : apb_word;

  // The equalizer reads in every cycle it waits for tones, mostly the same word again. Give a
  // transfer the RAM in such a repeated read and hand the equalizer its held copy, so that a
  // transfer never waits for a whole symbol.
  assign apb_wants = pilot_access && !pilot_write_refused && (!word_available || (penable &&
      pwrite));
  assign eq_repeat = eq_read && eq_word_valid && (eq_address == eq_word_address);
  assign eq_served = eq_read && !(eq_repeat && apb_wants);

  assign apb_read_issue = pilot_access && !pilot_write_refused && !word_available && !eq_served;
  assign apb_write_issue = pilot_access && penable && pwrite && write_allowed && word_available &&
      !eq_served;

  always_comb begin
    merged_word = current_word;
    merged_word[PAIR_W*pilot_pair+:SUBCARRIER_W] = written[SUBCARRIER_W-1:0];
    merged_word[PAIR_W*pilot_pair+SUBCARRIER_W+:SUBCARRIER_W] = written[16+:SUBCARRIER_W];
  end

  assign ram_enable = eq_served || apb_read_issue || apb_write_issue;
  assign ram_write = !eq_served && apb_write_issue;
  assign ram_address = eq_served ? eq_address : apb_address;
  assign ram_write_data = merged_word;

  kd_ram_sp #(
      .WORDS(PILOT_WORDS),
      .WIDTH(PILOT_WORD_W)
  ) u_pilots (
      .clk(clk),
      .enable(ram_enable),
      .write(ram_write),
      .address(ram_address),
      .write_data(ram_write_data),
      .read_data(ram_read_data)
  );

  // Complete pilot transfers
  always_comb begin
    if (!pilot_hit) begin
      ready = 1'b1;
    end else if (pwrite) begin
      ready = !write_allowed || (word_available && !eq_served);
    end else begin
      ready = word_available;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_returning <= 1'b0;
      apb_have      <= 1'b0;
    end else begin
      apb_returning <= apb_read_issue;
      if (!pilot_access || (penable && ready)) begin
        apb_have <= 1'b0;
      end else if (apb_returning) begin
        apb_have <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apb_returning) begin
      apb_word <= ram_read_data;
    end
  end

  // Keep the equalizer's last word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eq_returning  <= 1'b0;
      eq_word_valid <= 1'b0;
    end else begin
      eq_returning <= eq_served;
      if (ram_write) begin
        eq_word_valid <= 1'b0;
      end else if (eq_served) begin
        eq_word_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (eq_served) begin
      eq_word_address <= eq_address;
    end
    if (eq_returning) begin
      eq_word <= ram_read_data;
    end
  end

  assign eq_read_data = eq_returning ? ram_read_data : eq_word;

  // Write the flop tables
  assign write_strobe = psel && penable && pwrite && ready && write_allowed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int format = 0; format < SIG_FORMATS; format++) begin
        for (int field = 0; field < SIG_FIELDS; field++) begin
          layout[format][field] <= '0;
        end
      end
      crc <= '0;
      crc_1mhz <= '0;
      for (int width = 0; width < TP_WIDTHS; width++) begin
        tp_count[width] <= '0;
      end
    end else if (write_strobe) begin
      for (int format = 0; format < SIG_FORMATS; format++) begin
        for (int field = 0; field < SIG_FIELDS; field++) begin
          if (layout_hit && 32'(layout_format) == format && 32'(layout_field) == field) begin
            layout[format][field] <= '{width: written[11:8], offset: written[5:0]};
          end
        end
      end
      if (crc_hit) begin
        crc <= written[29:0];
      end
      if (crc_1mhz_hit) begin
        crc_1mhz <= written[29:0];
      end
      for (int width = 0; width < TP_WIDTHS; width++) begin
        if (count_hit && (32'(count_width) == width)) begin
          tp_count[width] <= written[TP_PATTERN_W:0];
        end
      end
    end
  end

  // Drive the table port
  always_comb begin
    for (int format = 0; format < SIG_FORMATS; format++) begin
      for (int field = 0; field < SIG_FIELDS; field++) begin
        tables.sig_layout[format][field] = layout[format][field];
      end
    end
    for (int width = 0; width < TP_WIDTHS; width++) begin
      tables.tp_count[width] = tp_count[width];
    end
  end

  // Give the SIG parser the CRC of the configured width's SIG
  assign tables.crc = (bw == BW_1MHZ) ? crc_1mhz : crc;

  for (genvar pilot = 0; pilot < TP_MAX_PILOTS; pilot++) begin : g_pilot
    assign tables.tp_pilot[pilot] = eq_read_data[SUBCARRIER_W*pilot+:SUBCARRIER_W];
  end

endmodule
