// APB4 master

module tb_apb
  import kd_pkg::*;
  import kd_tb_pkg::*;
(
    input  logic                  clk,
    output logic                  psel,
    output logic                  penable,
    output logic                  pwrite,
    output logic [APB_ADDR_W-1:0] paddr,
    output logic [APB_DATA_W-1:0] pwdata,
    output logic [           3:0] pstrb,
    output logic [           2:0] pprot,
    input  logic [APB_DATA_W-1:0] prdata,
    input  logic                  pready,
    input  logic                  pslverr
);

  localparam int unsigned READY_TIMEOUT_CYCLES = 256;

  bit busy;
  int unsigned transfers;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Run one transfer, starting at the next edge or at this one
  task automatic access (input bit write, input logic [APB_ADDR_W-1:0] address,
                         input logic [APB_DATA_W-1:0] data, output logic [APB_DATA_W-1:0] read_data,
                         output logic error, output bit timed_out, input bit at_edge = 1'b0);
    int unsigned waited = 0;
    while (busy) @(posedge clk);
    busy = 1'b1;
    if (!at_edge) @(posedge clk);

    // Drive the setup phase
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= write ? data : '0;
    pstrb <= write ? 4'hF : 4'h0;
    pprot <= 3'b000;

    // Enter the access phase and wait for the completer
    @(posedge clk);
    penable <= 1'b1;
    timed_out = 1'b0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > READY_TIMEOUT_CYCLES) begin
        timed_out = 1'b1;
        break;
      end
    end while (pready !== 1'b1);
    read_data = prdata;
    error = pslverr;

    // Only the pilot table may insert wait states
    if (!timed_out && address < TBL_TP_PILOTS) begin
      check(waited == 32'(1 + corrupt("apb_wait")), "apb_wait", $sformatf(
            "transfer to 0x%03x took %0d wait states", address, waited - 1));
    end

    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
    transfers++;
    busy = 1'b0;
  endtask

  // Write and check the completion
  task automatic write(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] data,
                       input string name = "apb_write", input bit expect_error = 1'b0);
    logic [APB_DATA_W-1:0] ignored;
    logic error;
    bit timed_out;
    access (1'b1, address, data, ignored, error, timed_out);
    check(!timed_out, name, $sformatf(
          "write 0x%03x: no PREADY within %0d cycles", address, READY_TIMEOUT_CYCLES));
    if (!timed_out) begin
      check(error === (expect_error ^ corrupt(name)), name, $sformatf(
            "write 0x%03x = 0x%08x: PSLVERR %b, expected %b", address, data, error, expect_error));
    end
  endtask

  // Read and return the data
  task automatic read(input logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data,
                      input string name = "apb_read");
    logic error;
    bit   timed_out;
    access (1'b0, address, '0, data, error, timed_out);
    check(!timed_out, name, $sformatf(
          "read 0x%03x: no PREADY within %0d cycles", address, READY_TIMEOUT_CYCLES));
    if (!timed_out) begin
      check(error === corrupt(name), name, $sformatf("read 0x%03x: PSLVERR %b", address, error));
    end
  endtask

endmodule
