// Demapper layout block
// Written by syn/gen_blocks.py from rtl/top/kd_rx_core.sv, not by hand

module kd_demap_pnr
  import kd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  kd_cfg_t                 cfg,
    input  logic                    unit_enable,
    input  logic                    unit_flush,
    input  logic [TAG_W-1:0]        unit_tag,
    output logic                    unit_idle,
    input  logic                    sig_result_done,
    input  logic                    sig_result_crc_ok,
    input  logic                    sig_result_supported,
    input  logic                    sig_result_id_match,
    input  logic                    sig_result_end_valid,
    input  logic [INDEX_W-1:0]      sig_result_end_index,
    input  logic [INDEX_W-1:0]      sig_result_data_start,
    input  kd_sig_fields_t          sig_result_fields,
    input  kd_ppdu_ctx_t            sig_result_ctx,
    input  logic                    in_valid,
    output logic                    in_ready,
    input  logic signed [ EQ_W-1:0] in_re,
    input  logic signed [ EQ_W-1:0] in_im,
    input  logic [CSI_W-1:0]        in_csi,
    input  kd_mod_e                 in_modulation,
    input  logic                    in_sig_mode,
    input  logic                    in_symbol_last,
    input  kd_sym_tag_t             in_tag,
    output logic                    out_valid,
    input  logic                    out_ready,
    output logic signed [LLR_W-1:0] out_llr[MAX_BPSCS],
    output logic [3:0]              out_count,
    output logic                    out_sig_mode,
    output logic                    out_symbol_last,
    output kd_sym_tag_t             out_tag,
    output logic                    ldpc_out_valid,
    input  logic                    ldpc_out_ready,
    output logic signed [LLR_W-1:0] ldpc_out_llr[MAX_BPSCS],
    output logic [3:0]              ldpc_out_count,
    output logic                    ldpc_out_sig_mode,
    output logic                    ldpc_out_symbol_last,
    output kd_sym_tag_t             ldpc_out_tag
);

  kd_unit_if unit ();
  kd_sig_if sig_result ();
  kd_eq_if in ();
  kd_llr_if out ();
  kd_llr_if ldpc_out ();

  // Flatten the interfaces onto the block pins
  assign unit.enable = unit_enable;
  assign unit.flush = unit_flush;
  assign unit.tag = unit_tag;
  assign unit_idle = unit.idle;

  assign sig_result.done = sig_result_done;
  assign sig_result.crc_ok = sig_result_crc_ok;
  assign sig_result.supported = sig_result_supported;
  assign sig_result.id_match = sig_result_id_match;
  assign sig_result.end_valid = sig_result_end_valid;
  assign sig_result.end_index = sig_result_end_index;
  assign sig_result.data_start = sig_result_data_start;
  assign sig_result.fields = sig_result_fields;
  assign sig_result.ctx = sig_result_ctx;

  assign in.valid = in_valid;
  assign in_ready = in.ready;
  assign in.re = in_re;
  assign in.im = in_im;
  assign in.csi = in_csi;
  assign in.modulation = in_modulation;
  assign in.sig_mode = in_sig_mode;
  assign in.symbol_last = in_symbol_last;
  assign in.tag = in_tag;

  assign out_valid = out.valid;
  assign out.ready = out_ready;
  assign out_llr = out.llr;
  assign out_count = out.count;
  assign out_sig_mode = out.sig_mode;
  assign out_symbol_last = out.symbol_last;
  assign out_tag = out.tag;

  assign ldpc_out_valid = ldpc_out.valid;
  assign ldpc_out.ready = ldpc_out_ready;
  assign ldpc_out_llr = ldpc_out.llr;
  assign ldpc_out_count = ldpc_out.count;
  assign ldpc_out_sig_mode = ldpc_out.sig_mode;
  assign ldpc_out_symbol_last = ldpc_out.symbol_last;
  assign ldpc_out_tag = ldpc_out.tag;

  kd_demap u_demap (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .unit(unit),
      .sig_result(sig_result),
      .in(in),
      .out(out),
      .ldpc_out(ldpc_out)
  );

endmodule
