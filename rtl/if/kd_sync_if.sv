// Synchronizer status

interface kd_sync_if;
  import kd_pkg::*;

  logic                      cfo_valid;
  logic signed [CFO_W-1:0]   cfo;
  logic                      sig_start;
  logic                      window_issue;
  kd_sym_tag_t               window_tag;
  logic                      schedule_done;

  modport sync(
      output cfo_valid,
      output cfo,
      output sig_start,
      output window_issue,
      output window_tag,
      output schedule_done
  );
  modport sink(
      input cfo_valid,
      input cfo,
      input sig_start,
      input window_issue,
      input window_tag,
      input schedule_done
  );
endinterface
