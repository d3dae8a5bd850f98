// Terminal event report

interface kd_event_if;
  import kd_pkg::*;

  logic             valid;
  logic [TAG_W-1:0] tag;
  kd_event_e        event_code;

  modport src(output valid, output tag, output event_code);
  modport ctl(input valid, input tag, input event_code);
endinterface
