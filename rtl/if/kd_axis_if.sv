// MPDU byte stream

interface kd_axis_if;
  import kd_pkg::*;

  logic                   tvalid;
  logic                   tready;
  logic [AXIS_DATA_W-1:0] tdata;
  logic [AXIS_KEEP_W-1:0] tkeep;
  logic                   tlast;
  logic [TUSER_W-1:0]     tuser;

  modport master(output tvalid, input tready, output tdata, output tkeep, output tlast, output tuser);
  modport slave(input tvalid, output tready, input tdata, input tkeep, input tlast, input tuser);
endinterface
