// Unit enable, flush and idle

interface kd_unit_if;
  import kd_pkg::*;

  logic             enable;
  logic             flush;
  logic [TAG_W-1:0] tag;
  logic             idle;

  modport ctl(output enable, output flush, output tag, input idle);
  modport unit(input enable, input flush, input tag, output idle);
endinterface
