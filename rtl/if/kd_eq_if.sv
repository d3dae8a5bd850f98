// Equalized tones in interleaver column order

interface kd_eq_if;
  import kd_pkg::*;

  logic                    valid;
  logic                    ready;
  logic signed [ EQ_W-1:0] re;
  logic signed [ EQ_W-1:0] im;
  logic        [CSI_W-1:0] csi;
  kd_mod_e                 modulation;
  logic                    sig_mode;
  logic                    symbol_last;
  kd_sym_tag_t             tag;

  modport src(
      output valid,
      input ready,
      output re,
      output im,
      output csi,
      output modulation,
      output sig_mode,
      output symbol_last,
      output tag
  );
  modport dst(
      input valid,
      output ready,
      input re,
      input im,
      input csi,
      input modulation,
      input sig_mode,
      input symbol_last,
      input tag
  );
endinterface
