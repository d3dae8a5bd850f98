// Sample ring

module kd_ring
  import kd_pkg::*;
#(
    parameter int unsigned CHAINS = 2,
    parameter int unsigned RING_LOG2 = 10
) (
    input logic clk,
    input logic rst_n,
    kd_unit_if.unit unit,
    kd_sample_if.dst samples,
    kd_ring_rd_if.ring det_port,
    kd_ring_rd_if.ring cfo_port,
    kd_ring_rd_if.ring burst_port
);

  localparam int unsigned WORD_ADDR_W = RING_LOG2 - 2;
  localparam int unsigned WORDS = 2 ** WORD_ADDR_W;
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = 2 * ADC_W;
  localparam int unsigned WORD_W = LANES * LANE_W;

  typedef enum logic [1:0] {
    PORT_DET   = 2'd0,
    PORT_CFO   = 2'd1,
    PORT_BURST = 2'd2
  } port_e;

  // Assembly register
  logic  [     WORD_W-1:0] assembly         [CHAINS];
  logic  [WORD_ADDR_W-1:0] assembly_address;
  logic                    assembly_active;
  logic                    write_pending;
  logic  [WORD_ADDR_W-1:0] write_address;

  // Port arbitration
  logic                    port_open;
  logic                    grant_burst;
  logic                    grant_cfo;
  logic                    grant_det;
  logic                    read_granted;
  logic  [WORD_ADDR_W-1:0] read_address;
  port_e                   read_port;

  // Read pipeline
  logic                    stage1_valid;
  port_e                   stage1_port;
  logic  [WORD_ADDR_W-1:0] stage1_address;
  logic                    stage2_valid;
  logic                    stage2_shown;
  port_e                   stage2_port;
  logic  [     WORD_W-1:0] stage2_data      [CHAINS];
  logic  [     WORD_W-1:0] ram_read_data    [CHAINS];
  logic                    ram_enable;
  logic  [WORD_ADDR_W-1:0] ram_address;

  // Grant by fixed priority
  assign port_open = rst_n && unit.enable && !write_pending;
  assign grant_burst = port_open && burst_port.request;
  assign grant_cfo = port_open && !burst_port.request && cfo_port.request;
  assign grant_det = port_open && !burst_port.request && !cfo_port.request && det_port.request;
  assign read_granted = grant_burst || grant_cfo || grant_det;

  assign burst_port.grant = grant_burst;
  assign cfo_port.grant = grant_cfo;
  assign det_port.grant = grant_det;

  always_comb begin
    if (burst_port.request) begin
      read_address = burst_port.word_address;
      read_port = PORT_BURST;
    end else if (cfo_port.request) begin
      read_address = cfo_port.word_address;
      read_port = PORT_CFO;
    end else begin
      read_address = det_port.word_address;
      read_port = PORT_DET;
    end
  end

  // Assemble four samples per word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      assembly_active <= 1'b0;
      write_pending <= 1'b0;
      assembly_address <= '0;
      write_address <= '0;
    end else if (unit.enable) begin
      if (samples.valid) begin
        assembly_active  <= 1'b1;
        assembly_address <= samples.index[RING_LOG2-1:2];
      end
      if (samples.valid && (samples.index[1:0] == 2'd3)) begin
        write_pending <= 1'b1;
        write_address <= samples.index[RING_LOG2-1:2];
      end else begin
        write_pending <= 1'b0;
      end
    end
  end

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_assembly
    always_ff @(posedge clk) begin
      if (unit.enable && samples.valid) begin
        assembly[chain][LANE_W*samples.index[1:0]+:LANE_W] <= {
          samples.im[chain], samples.re[chain]
        };
      end
    end
  end

  // Share the single port
  assign ram_enable  = unit.enable && (write_pending || read_granted);
  assign ram_address = write_pending ? write_address : read_address;

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_ram
    kd_ram_sp #(
        .WORDS(WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk(clk),
        .enable(ram_enable),
        .write(write_pending),
        .address(ram_address),
        .write_data(assembly[chain]),
        .read_data(ram_read_data[chain])
    );
  end

  // Track reads in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
    end else if (unit.enable) begin
      stage1_valid <= read_granted;
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (unit.enable && read_granted) begin
      stage1_port <= read_port;
      stage1_address <= read_address;
    end
  end

  // Serve the word being assembled from the assembly register. The match also covers a word
  // that completed in the grant cycle, because the port read it before its write.
  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_data
    always_ff @(posedge clk) begin
      if (unit.enable && stage1_valid) begin
        if (assembly_active && (stage1_address == assembly_address)) begin
          stage2_data[chain] <= assembly[chain];
        end else begin
          stage2_data[chain] <= ram_read_data[chain];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (unit.enable && stage1_valid) begin
      stage2_port <= stage1_port;
    end
  end

  // Return the word on the port that asked. A read in flight when the enable drops is
  // delivered once, in the first cycle after the enable returns.
  assign stage2_shown = stage2_valid && unit.enable;
  assign det_port.read_valid = stage2_shown && (stage2_port == PORT_DET);
  assign cfo_port.read_valid = stage2_shown && (stage2_port == PORT_CFO);
  assign burst_port.read_valid = stage2_shown && (stage2_port == PORT_BURST);

  for (genvar chain = 0; chain < CHAINS; chain++) begin : g_out
    assign det_port.read_data[chain]   = stage2_data[chain];
    assign cfo_port.read_data[chain]   = stage2_data[chain];
    assign burst_port.read_data[chain] = stage2_data[chain];
  end

  assign unit.idle = !write_pending && !stage1_valid && !stage2_valid;

endmodule
