// SIG parser assertions

module kd_sig_check
  import kd_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              enable,
    input logic                              flush,
    input logic                              idle,
    input logic                              offset_seen,
    input logic signed     [      STO_W-1:0] offset,
    input logic            [      TAG_W-1:0] offset_tag,
    input logic                              done,
    input logic                              crc_ok,
    input logic                              supported,
    input logic                              id_match,
    input logic                              end_valid,
    input logic            [      TAG_W-1:0] ctx_tag,
    input logic            [     NSYM_W-1:0] ctx_n_sym,
    input logic            [    NDBPS_W-1:0] ctx_n_dbps,
    input logic            [DATA_BITS_W-1:0] ctx_n_data_bits,
    input logic                              ctx_ldpc,
    input kd_rate_e                          ctx_rate,
    input kd_ldpc_params_t                   ldpc_params,
    input logic                              event_valid,
    input kd_event_e                         event_code,
    input logic            [      TAG_W-1:0] event_tag
);

  // Result handshake
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_supported_has_end :
  assert property (@(posedge clk) disable iff (!rst_n) done && supported |-> crc_ok && end_valid);

  a_crc_fail_no_end :
  assert property (@(posedge clk) disable iff (!rst_n) done && !crc_ok |-> !end_valid);

  // A supported PPDU leaves the MPDU unit at least one bit, and no more than its symbols carry
  a_data_bits_left :
  assert property (@(posedge clk) disable iff (!rst_n)
    done && supported |-> ctx_n_data_bits != '0
        && int'(ctx_n_data_bits) <= int'(ctx_n_sym) * int'(ctx_n_dbps));

  // One terminal event per parse, with the PPDU tag
  a_event_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid |-> done && event_tag == ctx_tag);

  a_event_when_rejected :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> event_valid == !(crc_ok && supported && id_match));

  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    event_valid |-> (event_code == EV_SIG_CRC) == !crc_ok
        && (event_code == EV_UNSUPPORTED) == (crc_ok && !supported)
        && (event_code == EV_ID_FILTER) == (crc_ok && supported && !id_match));

  // LDPC layout: the codewords carry N_pld information bits and fill N_avbits exactly
  function automatic int total(int base, int extra, int codewords);
    return base * codewords + extra;
  endfunction

  int codewords;
  int information;
  int coded;
  int shortened;
  int punctured;
  int repeated;

  assign codewords = int'(ldpc_params.n_cw);
  assign information = codewords * int'(ldpc_z(ldpc_params.length) * ldpc_info_columns(ctx_rate));
  assign coded = codewords * int'(ldpc_z(ldpc_params.length) * LDPC_BLOCK_COLUMNS);
  assign shortened = total(
      int'(ldpc_params.shorten_base), int'(ldpc_params.shorten_extra), codewords
  );
  assign punctured = total(
      int'(ldpc_params.puncture_base), int'(ldpc_params.puncture_extra), codewords
  );
  assign repeated = total(int'(ldpc_params.repeat_base), int'(ldpc_params.repeat_extra), codewords);

  a_ldpc_spread :
  assert property (@(posedge clk) disable iff (!rst_n)
    done && supported && ctx_ldpc |-> codewords != 0
        && int'(ldpc_params.shorten_extra) < codewords
        && int'(ldpc_params.puncture_extra) < codewords
        && int'(ldpc_params.repeat_extra) < codewords);

  a_ldpc_information :
  assert property (@(posedge clk) disable iff (!rst_n)
    done && supported && ctx_ldpc |-> information - shortened == int'(ldpc_params.n_pld));

  a_ldpc_coded :
  assert property (@(posedge clk) disable iff (!rst_n)
    done && supported && ctx_ldpc |->
        coded - shortened - punctured + repeated == int'(ldpc_params.n_avbits)
        && (punctured == 0 || repeated == 0));

  a_bcc_no_layout :
  assert property (@(posedge clk) disable iff (!rst_n) done && !ctx_ldpc |-> ldpc_params == '0);

  // The timing offset moves only under the enable
  a_offset_held :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> $stable(
      offset_seen
  ) && $stable(
      offset
  ) && $stable(
      offset_tag
  ));

  // Flush reaches idle at once
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) enable && flush |=> idle);

endmodule
