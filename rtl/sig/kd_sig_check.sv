// SIG parser assertions

module kd_sig_check
  import kd_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  enable,
    input logic                  flush,
    input logic                  idle,
    input logic                  done,
    input logic                  crc_ok,
    input logic                  supported,
    input logic                  id_match,
    input logic                  end_valid,
    input logic      [TAG_W-1:0] ctx_tag,
    input logic                  event_valid,
    input kd_event_e             event_code,
    input logic      [TAG_W-1:0] event_tag
);

  // Result handshake
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);

  a_supported_has_end :
  assert property (@(posedge clk) disable iff (!rst_n) done && supported |-> crc_ok && end_valid);

  a_crc_fail_no_end :
  assert property (@(posedge clk) disable iff (!rst_n) done && !crc_ok |-> !end_valid);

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

  // Flush reaches idle at once
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) enable && flush |=> idle);

endmodule
