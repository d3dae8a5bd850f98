// SIG layout, CRC and traveling-pilot tables

interface kd_table_if;
  import kd_pkg::*;

  kd_field_pos_t            sig_layout[SIG_FORMATS][SIG_FIELDS];
  kd_crc_cfg_t              crc;
  logic [TP_PATTERN_W:0]    tp_count[TP_WIDTHS];

  // one-cycle read of one pattern
  logic                           tp_read;
  kd_bw_e                         tp_bw;
  logic [TP_PATTERN_W-1:0]        tp_pattern;
  logic signed [SUBCARRIER_W-1:0] tp_pilot[TP_MAX_PILOTS];

  modport ctl(
      output sig_layout,
      output crc,
      output tp_count,
      input tp_read,
      input tp_bw,
      input tp_pattern,
      output tp_pilot
  );
  modport sig(input sig_layout, input crc);
  modport eq(
      input tp_count,
      output tp_read,
      output tp_bw,
      output tp_pattern,
      input tp_pilot
  );
endinterface
