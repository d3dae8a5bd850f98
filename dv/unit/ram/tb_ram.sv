// RAM wrapper testbench

`timescale 1ns / 1ps

module tb_ram;

  // Shapes in use by the units, plus odd ones and both sides of the flop limit
  // verilog_format: off
  localparam int unsigned SP_CASES = 13;
  localparam int unsigned SP_WORDS[SP_CASES] = '{96, 128, 256, 128, 256, 256, 1024, 1024, 200, 100, 300, 64, 128};
  localparam int unsigned SP_WIDTH[SP_CASES] = '{72, 96, 96, 48, 80, 32, 51, 36, 40, 41, 17, 32, 32};
  localparam int unsigned DUAL_CASES = 13;
  localparam int unsigned DUAL_WORDS[DUAL_CASES] = '{128, 64, 128, 24, 48, 64, 40, 96, 256, 300, 512, 24, 32};
  localparam int unsigned DUAL_WIDTH[DUAL_CASES] = '{102, 102, 64, 256, 512, 65, 130, 33, 32, 20, 70, 128, 128};
  // verilog_format: on

  localparam int unsigned RANDOM_CYCLES = 4000;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;
  localparam int unsigned REPORT_LIMIT = 4;
  localparam int unsigned SEED = 7;

  logic        clk = 1'b0;
  int unsigned sp_checks  [  SP_CASES];
  int unsigned sp_errors  [  SP_CASES];
  bit          sp_done    [  SP_CASES];
  int unsigned dual_checks[DUAL_CASES];
  int unsigned dual_errors[DUAL_CASES];
  bit          dual_done  [DUAL_CASES];

  always #15.625 clk = ~clk;

  // Single-port cases
  for (genvar index = 0; index < SP_CASES; index++) begin : g_sp
    localparam int unsigned WORDS = SP_WORDS[index];
    localparam int unsigned WIDTH = SP_WIDTH[index];
    localparam int unsigned ADDR_W = $clog2(WORDS);
    localparam int unsigned CHUNKS = (WIDTH + 31) / 32;

    logic              enable = 1'b0;
    logic              write = 1'b0;
    logic [ADDR_W-1:0] address = '0;
    logic [ WIDTH-1:0] write_data = '0;
    logic [ WIDTH-1:0] read_data;
    logic [ WIDTH-1:0] reference           [WORDS];
    logic [ WIDTH-1:0] expected;
    bit                expect_valid = 1'b0;

    kd_ram_sp #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk(clk),
        .enable(enable),
        .write(write),
        .address(address),
        .write_data(write_data),
        .read_data(read_data)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [CHUNKS*32-1:0] value;
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        value[chunk*32+:32] = $urandom();
      end
      return value[WIDTH-1:0];
    endfunction

    // Compare the read port with the reference after every edge
    task automatic check_read();
      if (expect_valid) begin
        sp_checks[index]++;
        if (read_data !== expected) begin
          sp_errors[index]++;
          if (sp_errors[index] <= REPORT_LIMIT) begin
            $display("tb_ram: sp %0dx%0d at %0t: read %h, expected %h", WORDS, WIDTH, $time,
                     read_data, expected);
          end
        end
      end
    endtask

    initial begin
      void'($urandom(SEED + index));

      // Write every word once
      for (int word = 0; word < WORDS; word++) begin
        @(negedge clk);
        enable = 1'b1;
        write = 1'b1;
        address = ADDR_W'(word);
        write_data = random_word();
        reference[word] = write_data;
      end

      // Mix reads, writes and idle cycles at random addresses
      for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
        @(negedge clk);
        check_read();
        enable = $urandom_range(9) < 7;
        write = $urandom_range(1) == 1;
        address = ADDR_W'($urandom_range(WORDS - 1));
        write_data = random_word();
        if (enable && write) begin
          reference[address] = write_data;
        end else if (enable) begin
          expected = reference[address];
          expect_valid = 1'b1;
        end
      end

      // Idle to the end, so the held output is checked too
      for (int cycle = 0; cycle < 3; cycle++) begin
        @(negedge clk);
        check_read();
        enable = 1'b0;
      end
      $display("tb_ram: sp %0dx%0d: %0d checks, %0d mismatches", WORDS, WIDTH, sp_checks[index],
               sp_errors[index]);
      sp_done[index] = 1'b1;
    end
  end

  // One-read one-write cases
  for (genvar index = 0; index < DUAL_CASES; index++) begin : g_dual
    localparam int unsigned WORDS = DUAL_WORDS[index];
    localparam int unsigned WIDTH = DUAL_WIDTH[index];
    localparam int unsigned ADDR_W = $clog2(WORDS);
    localparam int unsigned CHUNKS = (WIDTH + 31) / 32;

    logic              write_enable = 1'b0;
    logic [ADDR_W-1:0] write_address = '0;
    logic [ WIDTH-1:0] write_data = '0;
    logic              read_enable = 1'b0;
    logic [ADDR_W-1:0] read_address = '0;
    logic [ WIDTH-1:0] read_data;
    logic [ WIDTH-1:0] reference           [WORDS];
    logic [ WIDTH-1:0] expected;
    bit                expect_valid = 1'b0;

    kd_ram_1r1w #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk(clk),
        .write_enable(write_enable),
        .write_address(write_address),
        .write_data(write_data),
        .read_enable(read_enable),
        .read_address(read_address),
        .read_data(read_data)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [CHUNKS*32-1:0] value;
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        value[chunk*32+:32] = $urandom();
      end
      return value[WIDTH-1:0];
    endfunction

    // Compare the read port with the reference after every edge
    task automatic check_read();
      if (expect_valid) begin
        dual_checks[index]++;
        if (read_data !== expected) begin
          dual_errors[index]++;
          if (dual_errors[index] <= REPORT_LIMIT) begin
            $display("tb_ram: 1r1w %0dx%0d at %0t: read %h, expected %h", WORDS, WIDTH, $time,
                     read_data, expected);
          end
        end
      end
    endtask

    initial begin
      void'($urandom(SEED + 100 + index));

      // Write every word once
      for (int word = 0; word < WORDS; word++) begin
        @(negedge clk);
        write_enable = 1'b1;
        write_address = ADDR_W'(word);
        write_data = random_word();
        reference[word] = write_data;
      end

      // Read and write together, a quarter of the reads on the word being written
      for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
        @(negedge clk);
        check_read();
        write_enable = $urandom_range(3) != 0;
        write_address = ADDR_W'($urandom_range(WORDS - 1));
        write_data = random_word();
        read_enable = $urandom_range(3) != 0;
        read_address = $urandom_range(3) == 0 ? write_address : ADDR_W'($urandom_range(WORDS - 1));
        if (read_enable) begin
          expected = reference[read_address];
          expect_valid = 1'b1;
        end
        if (write_enable) begin
          reference[write_address] = write_data;
        end
      end

      // Keep writing with the read port idle, so the held output is checked too
      for (int cycle = 0; cycle < 3; cycle++) begin
        @(negedge clk);
        check_read();
        read_enable = 1'b0;
        write_enable = 1'b1;
        write_address = ADDR_W'($urandom_range(WORDS - 1));
        write_data = random_word();
      end
      $display("tb_ram: 1r1w %0dx%0d: %0d checks, %0d mismatches", WORDS, WIDTH,
               dual_checks[index], dual_errors[index]);
      dual_done[index] = 1'b1;
    end
  end

  // Wait for every case, then count the results
  initial begin
    static int unsigned passed = 0;
    static int unsigned failed = 0;
    static bit all_done = 1'b0;

`ifdef KD_RAM_MACROS
    $display("tb_ram: arrays over 4096 bits run on the macro models");
`else
    $display("tb_ram: KD_RAM_MACROS is not defined, so the macro tiling is not under test");
    failed++;
`endif

    for (int cycle = 0; cycle < WATCHDOG_CYCLES && !all_done; cycle++) begin
      @(posedge clk);
      all_done = 1'b1;
      foreach (sp_done[index]) all_done &= sp_done[index];
      foreach (dual_done[index]) all_done &= dual_done[index];
    end
    if (!all_done) begin
      $display("tb_ram: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    end

    foreach (sp_done[index]) begin
      if (sp_done[index] && sp_checks[index] > 0 && sp_errors[index] == 0) passed++;
      else failed++;
    end
    foreach (dual_done[index]) begin
      if (dual_done[index] && dual_checks[index] > 0 && dual_errors[index] == 0) passed++;
      else failed++;
    end

    $display("tb_ram: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ram: failures");
    $finish;
  end

endmodule
