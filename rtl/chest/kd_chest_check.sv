// Channel estimator checker

module kd_chest_check
  import kd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,
    input logic read_enable,
    input logic read_valid,
    input logic estimate_ready,
    input logic offset_valid,
    input logic weights_write
);

  // Weight reads only against a complete estimate
  a_read_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n || flush) read_enable |-> estimate_ready);

  // Reads and the weights pass never meet on the one port
  a_read_not_during_write :
  assert property (@(posedge clk) disable iff (!rst_n || flush) read_enable |-> !weights_write);

  // Read data two cycles after the request
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   read_enable && enable ##1 enable |-> ##1 read_valid);

  // One timing offset per estimate
  a_offset_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || flush) offset_valid |=> !offset_valid);

endmodule
