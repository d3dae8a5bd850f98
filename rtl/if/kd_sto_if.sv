// Timing offset from LTF1

interface kd_sto_if;
  import kd_pkg::*;

  logic                    valid;
  logic signed [STO_W-1:0] offset;
  logic [TAG_W-1:0]        tag;

  modport src(output valid, output offset, output tag);
  modport dst(input valid, input offset, input tag);
endinterface
