// Detection report

interface kd_det_if;
  import kd_pkg::*;

  logic                     detect;
  logic        [INDEX_W-1:0] stf_end;
  logic signed [CFO_W-1:0]   coarse_cfo;
  logic        [15:0]        metric;
  logic                      ready;

  modport det(output detect, output stf_end, output coarse_cfo, output metric, output ready);
  modport sink(input detect, input stf_end, input coarse_cfo, input metric, input ready);
endinterface
