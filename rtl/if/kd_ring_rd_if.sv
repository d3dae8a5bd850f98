// Sample ring read port, words of four samples per chain

interface kd_ring_rd_if #(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned WORD_ADDR_W = 8
);
  import kd_pkg::*;

  localparam int unsigned SAMPLES_PER_WORD = 4;
  localparam int unsigned WORD_W = SAMPLES_PER_WORD * 2 * ADC_W;

  logic                   request;
  logic [WORD_ADDR_W-1:0] word_address;
  logic                   grant;
  logic                   read_valid;
  logic [WORD_W-1:0]      read_data[CHAINS];

  modport reader(
      output request,
      output word_address,
      input grant,
      input read_valid,
      input read_data
  );
  modport ring(
      input request,
      input word_address,
      output grant,
      output read_valid,
      output read_data
  );
endinterface
