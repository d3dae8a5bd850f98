// LDPC bank handoff assertions

module kd_ldpc_handoff_check
  import kd_ldpc_core_pkg::*;
#(
    parameter int unsigned COLUMNS = 4,
    parameter int unsigned COUNT_W = 4,
    parameter int unsigned DECODE_CYCLES = 4096,
    parameter int unsigned DRAIN_CYCLES = 51,
    localparam int unsigned START_BOUND = DECODE_CYCLES - 1,
    localparam int unsigned DRAIN_BOUND = 2 * DRAIN_CYCLES - 4,
    localparam int unsigned WAIT_W = $clog2(DECODE_CYCLES + DRAIN_BOUND + 2)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,

    // Assembly and the line port
    input logic                   bank_free,
    input logic                   fill_write,
    input logic                   fill_bank,
    input logic [LDPC_SLOT_W-1:0] fill_group,
    input logic                   complete,

    // Decoder
    input logic               start,
    input logic               start_bank,
    input logic               busy,
    input logic               done,
    input logic               decode_bank,
    input logic [COLUMNS-1:0] slot_write,

    // Output
    input logic drain_ready,
    input logic drain_bank,
    input logic drain_load,
    input logic drained
);

  localparam int unsigned BANKS = 2;

  typedef enum logic [1:0] {
    OWNER_ASSEMBLY = 2'd0,
    OWNER_WAITING  = 2'd1,
    OWNER_DECODER  = 2'd2,
    OWNER_OUTPUT   = 2'd3
  } owner_e;

  // Shadow of the banks, kept from the handoff events alone. The arrays are packed, because
  // the formal front end takes no unpacked array in an assertion.
  logic [  BANKS-1:0][        1:0] owner;
  logic [  BANKS-1:0][COUNT_W-1:0] bank_codeword;
  logic [  BANKS-1:0][ WAIT_W-1:0] bank_wait;
  logic                            fill_pointer;
  logic                            decode_pointer;
  logic                            drain_pointer;
  logic                            job_open;
  logic                            job_bank;
  logic [COUNT_W-1:0]              assembled;
  logic [COUNT_W-1:0]              started;
  logic [COUNT_W-1:0]              decoded;
  logic [COUNT_W-1:0]              drained_count;
  logic [ WAIT_W-1:0]              job_age;
  logic [ WAIT_W-1:0]              drain_beats;

  logic                            live;
  logic                            finish;
  logic                            start_now;
  logic [COUNT_W-1:0]              start_codeword;
  logic [COLUMNS-1:0]              line_clash;
  logic [COUNT_W-1:0]              in_decoder;
  logic [COUNT_W-1:0]              in_output;
  logic [COUNT_W-1:0]              in_flight;

  assign live = enable && !flush;
  assign finish = live && done;

  // A bank starts once full, or in the cycle that completes it
  assign start_now = complete && fill_pointer == start_bank;
  assign start_codeword = start_now ? assembled : bank_codeword[start_bank];

  // Codewords between each pair of stages, modulo the counter width
  assign in_decoder = started - decoded;
  assign in_output = decoded - drained_count;
  assign in_flight = assembled - drained_count;

  // Name every column group that the fill port and its slot both write
  always_comb begin
    for (int group = 0; group < COLUMNS; group++) begin
      line_clash[group] = fill_write && slot_write[group] && busy && fill_bank == decode_bank &&
          fill_group == LDPC_SLOT_W'(group);
    end
  end

  // Follow each bank through its owners
  always_ff @(posedge clk) begin
    if (!rst_n || (enable && flush)) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        owner[bank] <= OWNER_ASSEMBLY;
        bank_codeword[bank] <= '0;
      end
      fill_pointer <= 1'b0;
      decode_pointer <= 1'b0;
      drain_pointer <= 1'b0;
      job_open <= 1'b0;
      job_bank <= 1'b0;
      assembled <= '0;
      started <= '0;
      decoded <= '0;
      drained_count <= '0;
    end else if (enable) begin
      if (complete) begin
        owner[fill_pointer] <= OWNER_WAITING;
        bank_codeword[fill_pointer] <= assembled;
        fill_pointer <= !fill_pointer;
        assembled <= assembled + 1'b1;
      end
      if (start) begin
        owner[start_bank] <= OWNER_DECODER;
        decode_pointer <= !decode_pointer;
        job_open <= 1'b1;
        job_bank <= start_bank;
        started <= started + 1'b1;
      end
      if (finish) begin
        owner[job_bank] <= OWNER_OUTPUT;
        job_open <= 1'b0;
        decoded <= decoded + 1'b1;
      end
      if (drained) begin
        owner[drain_pointer] <= OWNER_ASSEMBLY;
        drain_pointer <= !drain_pointer;
        drained_count <= drained_count + 1'b1;
      end
    end
  end

  // Count the enabled cycles that each bank waits for the decoder or the output
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (!rst_n || (enable && flush)) begin
        bank_wait[bank] <= '0;
      end else if (enable) begin
        if (owner[bank] == OWNER_ASSEMBLY || owner[bank] == OWNER_DECODER) begin
          bank_wait[bank] <= '0;
        end else if (bank_wait[bank] != '1) begin
          bank_wait[bank] <= bank_wait[bank] + 1'b1;
        end
      end
    end
  end

  // Count the enabled cycles of the decoder's job and the beats of the codeword being drained
  always_ff @(posedge clk) begin
    if (!rst_n || (enable && flush)) begin
      job_age <= '0;
      drain_beats <= '0;
    end else if (enable) begin
      if (start) begin
        job_age <= '0;
      end else if (job_open && !finish && job_age != '1) begin
        job_age <= job_age + 1'b1;
      end
      if (drained) begin
        drain_beats <= '0;
      end else if (drain_load && drain_beats != '1) begin
        drain_beats <= drain_beats + 1'b1;
      end
    end
  end

  // Each property below is one boolean expression, so that a formal tool can take it as it is

  // Events come only in enabled cycles without a flush
  a_events_live :
  assert property (@(posedge clk) !rst_n || !(fill_write || complete || start || drained) || live);

  // Ownership of the assembly
  a_free_bank :
  assert property (@(posedge clk) !rst_n || !bank_free ||
                   (owner[fill_pointer] == OWNER_ASSEMBLY && fill_bank == fill_pointer));

  a_fill_owned :
  assert property (@(posedge clk) !rst_n || !fill_write || owner[fill_bank] == OWNER_ASSEMBLY);

  a_complete_owned :
  assert property (@(posedge clk) !rst_n || !complete ||
                   (fill_write && owner[fill_pointer] == OWNER_ASSEMBLY));

  // Ownership of the decoder, on the bank that the core's line ports give to it
  a_start_owned :
  assert property (@(posedge clk) !rst_n || !start ||
                   (!busy && !job_open && start_bank == decode_pointer &&
                    (owner[start_bank] == OWNER_WAITING ||
                     (start_now && owner[start_bank] == OWNER_ASSEMBLY))));

  a_decode_owned :
  assert property (@(posedge clk) !rst_n || !busy ||
                   (job_open && decode_bank == job_bank && owner[decode_bank] == OWNER_DECODER));

  a_done_owned :
  assert property (@(posedge clk) !rst_n || !finish || job_open);

  // Ownership of the output
  a_drain_ready :
  assert property (@(posedge clk) !rst_n || (drain_bank == drain_pointer &&
                                             drain_ready == (owner[drain_pointer] == OWNER_OUTPUT)));

  a_drain_owned :
  assert property (@(posedge clk) !rst_n || !drain_load || owner[drain_bank] == OWNER_OUTPUT);

  // No two units on one bank. The fill port shares port A of a bank with the decoder, so it
  // never names the bank being decoded, written or not.
  a_fill_not_decoding :
  assert property (@(posedge clk) !rst_n || !busy || fill_bank != decode_bank);

  a_fill_not_drained :
  assert property (@(posedge clk) !rst_n || !(fill_write && drain_load) || fill_bank != drain_bank);

  a_drain_not_decoding :
  assert property (@(posedge clk) !rst_n || !(busy && drain_load) || drain_bank != decode_bank);

  // No two writers on one line port, and no write-back outside a job, which the lines drop
  a_one_writer :
  assert property (@(posedge clk) !rst_n || line_clash == '0);

  a_slot_in_job :
  assert property (@(posedge clk) !rst_n || slot_write == '0 || busy);

  // Every codeword decoded once and delivered in order
  a_start_order :
  assert property (@(posedge clk) !rst_n || !start || (in_decoder == '0 &&
                                                       start_codeword == started));

  a_decode_once :
  assert property (@(posedge clk) !rst_n || !finish || in_decoder == COUNT_W'(1));

  a_drain_order :
  assert property (@(posedge clk) !rst_n || !drained || (in_output != '0 &&
                                                         bank_codeword[drain_pointer] ==
                                                         drained_count));

  a_in_flight :
  assert property (@(posedge clk) !rst_n || (in_flight <= COUNT_W'(BANKS) &&
                                             in_decoder + in_output <= in_flight &&
                                             in_decoder <= COUNT_W'(1)));

  // The decoder ends a job 2 to DECODE_CYCLES enabled cycles after its start and the output
  // drains a codeword in at most DRAIN_CYCLES beats, which the proof assumes of its environment
  a_decode_within :
  assert property (@(posedge clk) !rst_n || !job_open || (job_age < WAIT_W'(DECODE_CYCLES) &&
                                                          (!finish || job_age != '0)));

  a_drain_within :
  assert property (@(posedge clk) !rst_n || !drain_load || drain_beats < WAIT_W'(DRAIN_CYCLES));

  // Progress: a full bank starts within START_BOUND enabled cycles and a decoded bank is
  // drained within DRAIN_BOUND
  a_start_progress :
  assert property (@(posedge clk) !rst_n ||
                   ((owner[0] != OWNER_WAITING || bank_wait[0] <= WAIT_W'(START_BOUND)) &&
                    (owner[1] != OWNER_WAITING || bank_wait[1] <= WAIT_W'(START_BOUND))));

  a_drain_progress :
  assert property (@(posedge clk) !rst_n ||
                   ((owner[0] != OWNER_OUTPUT || bank_wait[0] <= WAIT_W'(DRAIN_BOUND)) &&
                    (owner[1] != OWNER_OUTPUT || bank_wait[1] <= WAIT_W'(DRAIN_BOUND))));

endmodule
