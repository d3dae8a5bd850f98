// Sample ring unit bench

module tb_ring;
  import kd_pkg::*;

  localparam int unsigned CHAINS = 2;
  localparam int unsigned RING_LOG2 = 6;
  localparam int unsigned WORD_ADDR_W = RING_LOG2 - 2;
  localparam int unsigned WORDS = 1 << WORD_ADDR_W;
  localparam int unsigned LANES = 4;
  localparam int unsigned WORD_W = LANES * 2 * ADC_W;
  localparam int unsigned PORTS = 3;
  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned PORT_DET = 0;
  localparam int unsigned PORT_CFO = 1;
  localparam int unsigned PORT_BURST = 2;

  typedef struct {
    logic [WORD_W-1:0] data[CHAINS];
    logic [LANES-1:0]  known;
    int                cycle;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   passed = 0;
  int   failed = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  kd_unit_if ring_unit ();
  kd_sample_if #(.CHAINS(CHAINS)) samples ();
  kd_ring_rd_if #(
      .CHAINS(CHAINS),
      .WORD_ADDR_W(WORD_ADDR_W)
  ) port[PORTS] ();

  kd_ring #(
      .CHAINS(CHAINS),
      .RING_LOG2(RING_LOG2)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .unit(ring_unit),
      .samples(samples),
      .det_port(port[PORT_DET]),
      .cfo_port(port[PORT_CFO]),
      .burst_port(port[PORT_BURST])
  );

  // Reference of the ring contents, word by word
  logic [WORD_W-1:0] model_ram[WORDS][CHAINS];
  logic [LANES-1:0] model_ram_known[WORDS];
  logic [WORD_W-1:0] model_assembly[CHAINS];
  logic [LANES-1:0] model_assembly_known;
  logic [WORD_ADDR_W-1:0] model_assembly_word;
  logic model_assembly_active;

  // Reader state per port
  logic request[PORTS];
  logic [WORD_ADDR_W-1:0] address[PORTS];
  logic grant[PORTS];
  logic read_valid[PORTS];
  logic [WORD_W-1:0] read_data[PORTS][CHAINS];
  expect_t pending[PORTS][$];
  int grants[PORTS];
  int bypass_reads = 0;
  bit reset_request_check = 1'b0;
  int reset_request_cycle = -1;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign port[p].request = request[p];
    assign port[p].word_address = address[p];
    assign grant[p] = port[p].grant;
    assign read_valid[p] = port[p].read_valid;
    for (genvar chain = 0; chain < CHAINS; chain++) begin : g_chain
      assign read_data[p][chain] = port[p].read_data[chain];
    end
  end

  // Expected word as seen by a read granted in this cycle
  function automatic expect_t expected_word(logic [WORD_ADDR_W-1:0] word);
    expect_t result;
    result.cycle = cycle;
    if (model_assembly_active && (word == model_assembly_word)) begin
      result.data  = model_assembly;
      result.known = model_assembly_known;
    end else begin
      result.data  = model_ram[word];
      result.known = model_ram_known[word];
    end
    return result;
  endfunction

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
      $display("tb_ring:   pass  %s", what);
    end else begin
      failed++;
      $display("tb_ring:   FAIL  %s", what);
    end
  endtask

  // Drive samples, readers and resets, and score every read
  int unsigned sample_index = 24'hFFFFC0;
  int gap = 0;
  int reset_at = CYCLES / 2;
  int disable_at = CYCLES / 4;

  initial begin
    for (int w = 0; w < WORDS; w++) model_ram_known[w] = '0;
    model_assembly_known = '0;
    model_assembly_active = 1'b0;
    ring_unit.enable = 1'b0;
    ring_unit.flush = 1'b0;
    ring_unit.tag = '0;
    samples.valid = 1'b0;
    samples.index = '0;
    for (int chain = 0; chain < CHAINS; chain++) begin
      samples.re[chain] = '0;
      samples.im[chain] = '0;
    end
    for (int p = 0; p < PORTS; p++) begin
      request[p] = 1'b0;
      address[p] = '0;
      grants[p]  = 0;
    end
    void'($urandom(7));
    $display("tb_ring: random traffic on three ports for %0d cycles", CYCLES);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    ring_unit.enable <= 1'b1;
  end

  always @(posedge clk) begin
    bit strobe;
    bit resetting;
    cycle <= cycle + 1;
    resetting = (cycle >= reset_at) && (cycle < reset_at + 3);

    // Score returned words
    for (int p = 0; p < PORTS; p++) begin
      if (rst_n && read_valid[p]) begin
        if (pending[p].size() == 0) begin
          errors++;
          $display("tb_ring: unexpected read_valid on port %0d at cycle %0d", p, cycle);
        end else begin
          expect_t item;
          item = pending[p].pop_front();
          for (int chain = 0; chain < CHAINS; chain++) begin
            for (int lane = 0; lane < LANES; lane++) begin
              if (item.known[lane] && (read_data[p][chain][24*lane+:24]
                                       !== item.data[chain][24*lane+:24])) begin
                errors++;
                if (errors < 10) begin
                  $display(
                      "tb_ring: port %0d chain %0d lane %0d read at cycle %0d: %h, expected %h", p,
                      chain, lane, item.cycle, read_data[p][chain][24*lane+:24],
                      item.data[chain][24*lane+:24]);
                end
              end
            end
          end
        end
      end
    end

    // Apply this cycle's sample to the model
    if (rst_n && ring_unit.enable && samples.valid) begin
      logic [WORD_ADDR_W-1:0] word;
      int lane;
      word = samples.index[RING_LOG2-1:2];
      lane = samples.index[1:0];
      if (!model_assembly_active || (word != model_assembly_word)) begin
        model_assembly_known = '0;
      end
      for (int chain = 0; chain < CHAINS; chain++) begin
        model_assembly[chain][24*lane+:24] = {samples.im[chain], samples.re[chain]};
      end
      model_assembly_known[lane] = 1'b1;
      model_assembly_word = word;
      model_assembly_active = 1'b1;
      if (lane == 3) begin
        model_ram[word] = model_assembly;
        model_ram_known[word] = model_assembly_known;
      end
    end

    // Record grants against the model, which includes this cycle's sample
    for (int p = 0; p < PORTS; p++) begin
      if (rst_n && request[p] && grant[p]) begin
        grants[p]++;
        pending[p].push_back(expected_word(address[p]));
        if (model_assembly_active && (address[p] == model_assembly_word)) bypass_reads++;
        if (reset_request_check && (cycle == reset_request_cycle)) begin
          reset_request_check = 1'b0;
          $display("tb_ring:   first-cycle request after reset granted at cycle %0d", cycle);
        end
      end
    end

    // Reset in mid-traffic
    if (cycle == reset_at) begin
      $display("tb_ring:   reset at cycle %0d with %0d reads in flight", cycle,
               pending[0].size() + pending[1].size() + pending[2].size());
      rst_n <= 1'b0;
    end
    if (cycle == reset_at + 3) begin
      rst_n <= 1'b1;
    end
    if (resetting || !rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        pending[p].delete();
        request[p] <= 1'b0;
      end
      // A reset drops the assembly state, so the word being built is read from the RAM
      model_assembly_active = 1'b0;
    end

    // Issue a burst request in the first cycle after the reset
    if (cycle == reset_at + 3) begin
      request[PORT_BURST] <= 1'b1;
      address[PORT_BURST] <= model_assembly_word - 1'b1;
      reset_request_check = 1'b1;
      reset_request_cycle = reset_at + 4;
    end

    // Drop the enable for a while
    if (cycle == disable_at) begin
      $display("tb_ring:   enable low for 40 cycles at cycle %0d with %0d reads in flight", cycle,
               pending[0].size() + pending[1].size() + pending[2].size());
      ring_unit.enable <= 1'b0;
    end
    if (cycle == disable_at + 40) ring_unit.enable <= 1'b1;

    // Readers: hold until granted, then pause at random
    if (!resetting && rst_n && (cycle != reset_at + 3)) begin
      for (int p = 0; p < PORTS; p++) begin
        if (!request[p] || grant[p]) begin
          if ($urandom_range(3) == 0) begin
            request[p] <= 1'b1;
            if ($urandom_range(1) == 0) begin
              address[p] <= model_assembly_word - WORD_ADDR_W'($urandom_range(1));
            end else begin
              address[p] <= WORD_ADDR_W'($urandom);
            end
          end else begin
            request[p] <= 1'b0;
          end
        end
      end
    end

    // Samples at random spacing of four cycles or more
    strobe = 1'b0;
    if (gap == 0) begin
      strobe = 1'b1;
      gap = 3 + $urandom_range(6);
    end else begin
      gap--;
    end
    samples.valid <= strobe;
    if (strobe) begin
      sample_index = (sample_index + 1) & 24'hFFFFFF;
      samples.index <= INDEX_W'(sample_index);
      for (int chain = 0; chain < CHAINS; chain++) begin
        samples.re[chain] <= ADC_W'($urandom);
        samples.im[chain] <= ADC_W'($urandom);
      end
    end

    if (cycle == CYCLES) begin
      $display("tb_ring: grants det %0d, cfo %0d, burst %0d, reads of the word in assembly %0d",
               grants[PORT_DET], grants[PORT_CFO], grants[PORT_BURST], bypass_reads);
      check(errors == 0, $sformatf("%0d read data or protocol errors", errors));
      check(grants[PORT_DET] > 100 && grants[PORT_CFO] > 100 && grants[PORT_BURST] > 100,
            "every port granted");
      check(bypass_reads > 100, "reads served from the assembly register");
      check(!reset_request_check, "request in the first cycle after reset granted");
      $display("tb_ring: %0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "tb_ring: failures");
      $finish;
    end
  end

endmodule
