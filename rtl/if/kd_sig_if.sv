// SIG result and PPDU context

interface kd_sig_if;
  import kd_pkg::*;

  logic                 done;
  logic                 crc_ok;
  logic                 supported;
  logic                 id_match;
  logic                 end_valid;
  logic [INDEX_W-1:0]   end_index;
  logic [INDEX_W-1:0]   data_start;
  kd_sig_fields_t       fields;
  kd_ppdu_ctx_t         ctx;

  modport sig(
      output done,
      output crc_ok,
      output supported,
      output id_match,
      output end_valid,
      output end_index,
      output data_start,
      output fields,
      output ctx
  );
  modport sink(
      input done,
      input crc_ok,
      input supported,
      input id_match,
      input end_valid,
      input end_index,
      input data_start,
      input fields,
      input ctx
  );
endinterface
