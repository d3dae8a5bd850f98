// LDPC bank handoff proof harness

module kd_ldpc_handoff_formal
  import kd_pkg::*;
  import kd_ldpc_core_pkg::*;
#(
    parameter int unsigned COLUMNS = 4,
    parameter int unsigned COUNT_W = 3,
    parameter int unsigned DECODE_CYCLES = 4,
    parameter int unsigned DRAIN_CYCLES = 6
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,
    input kd_cfg_t cfg,
    input kd_ppdu_ctx_t ctx,

    // Free choices of the assembly
    input logic                   open_request,
    input logic                   fill_request,
    input logic [LDPC_SLOT_W-1:0] fill_group,
    input logic [LDPC_LINE_W-1:0] fill_line,
    input logic [ LDPC_Z_MAX-1:0] fill_lanes,
    input logic                   close_request,
    input logic                   codeword_final,
    input logic [ LDPC_BIT_W-1:0] codeword_bits,
    input logic                   hold_valid,

    // Free choices of the decoder and the output
    input logic                   stop_request,
    input logic [    COLUMNS-1:0] slot_request,
    input logic [LDPC_LINE_W-1:0] slot_read_line [COLUMNS],
    input logic [LDPC_LINE_W-1:0] slot_write_line[COLUMNS],
    input logic [ LDPC_Z_MAX-1:0] slot_lanes,
    input logic [LDPC_SLOT_W-1:0] drain_group,
    input logic [LDPC_LINE_W-1:0] drain_line,
    input logic                   end_request
);

  localparam int unsigned JOB_W = $clog2(DECODE_CYCLES + 1);
  localparam int unsigned BEAT_W = $clog2(DRAIN_CYCLES + 1);
  localparam int unsigned BANKS = 2;

  kd_unit_if unit ();
  kd_sig_if sig_result ();
  kd_ldpc_status_if status ();

  assign unit.enable = enable;
  assign unit.flush = flush;
  assign unit.tag = '0;
  assign sig_result.ctx = ctx;

  // Handoff
  kd_ldpc_len_e                  length;
  kd_rate_e                      rate;
  logic                          ppdu_open;
  logic                          ppdu_start;
  logic                          start_allowed;
  logic                          bank_free;
  logic                          fill_bank;
  logic                          fill_write;
  logic                          codeword_complete;
  logic                          start;
  logic                          start_bank;
  logic                          drain_ready;
  logic                          drain_bank;
  logic         [LDPC_BIT_W-1:0] drain_bits;
  logic                          drain_final;

  // Decoder
  logic                          running;
  logic                          done;
  logic                          decode_bank;
  logic         [     JOB_W-1:0] job_cycles;
  logic                          stop;
  logic         [   COLUMNS-1:0] slot_write;

  // Output
  logic                          load;
  logic         [    BEAT_W-1:0] beats;
  logic                          drained;
  logic                          ppdu_end;
  logic                          beat_pending;

  kd_ldpc_handoff u_handoff (
      .clk(clk),
      .rst_n(rst_n),
      .unit(unit),
      .cfg(cfg),
      .sig_result(sig_result),
      .ppdu_open(ppdu_open),
      .length(length),
      .rate(rate),
      .n_cw(),
      .shorten_base(),
      .shorten_extra(),
      .puncture_base(),
      .puncture_extra(),
      .repeat_base(),
      .repeat_extra(),
      .iteration_cap(),
      .tag(),
      .ppdu_start(ppdu_start),
      .start_allowed(start_allowed),
      .bank_free(bank_free),
      .fill_bank(fill_bank),
      .codeword_complete(codeword_complete),
      .codeword_final(codeword_final),
      .codeword_bits(codeword_bits),
      .hold_valid(hold_valid),
      .start(start),
      .start_bank(start_bank),
      .busy(running),
      .done(done),
      .parity_ok(1'b1),
      .iterations('0),
      .drain_ready(drain_ready),
      .drain_bank(drain_bank),
      .drain_bits(drain_bits),
      .drain_final(drain_final),
      .drained(drained),
      .ppdu_end(ppdu_end),
      .beat_pending(beat_pending),
      .status(status)
  );

  // Start in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  // Assembly: open a PPDU only when allowed, write only while the filling bank is free, and
  // complete a codeword with the write of its closing line
  assign ppdu_start = open_request && enable && !flush && !ppdu_open && start_allowed;
  assign fill_write = fill_request && enable && !flush && bank_free;
  assign codeword_complete = close_request && fill_write;

  // Decoder: busy from the cycle after start to the cycle before done, done within
  // DECODE_CYCLES enabled cycles of start, and slot writes only within the job
  assign stop = stop_request || job_cycles == JOB_W'(DECODE_CYCLES - 2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      done <= 1'b0;
      decode_bank <= 1'b0;
      job_cycles <= '0;
    end else if (enable) begin
      done <= 1'b0;
      if (flush) begin
        running <= 1'b0;
      end else if (start && !running) begin
        running <= 1'b1;
        decode_bank <= start_bank;
        job_cycles <= '0;
      end else if (running && stop) begin
        running <= 1'b0;
        done <= 1'b1;
      end else if (running) begin
        job_cycles <= job_cycles + 1'b1;
      end
    end
  end

  always_comb begin
    for (int group = 0; group < COLUMNS; group++) begin
      slot_write[group] = slot_request[group] && enable && running;
    end
  end

`ifdef KD_HANDOFF_OUTPUT
  // Output as it is, on the code of the PPDU context and with at most SHORT_BITS information
  // bits a codeword, so that a codeword leaves in a few beats
  localparam int unsigned SHORT_BITS = 100;

  logic                          finished;
  int unsigned                   info_most;
  logic        [LDPC_SLOT_W-1:0] output_group;
  logic        [LDPC_LINE_W-1:0] output_line;
  logic        [ LDPC_Z_MAX-1:0] output_hard;
  kd_bit_if out ();

  assign load = u_output.load;
  assign output_hard = '0;

  kd_ldpc_output #(
      .COLUMNS(COLUMNS)
  ) u_output (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .flush(flush),
      .bank_ready(drain_ready),
      .info_bits(drain_bits),
      .final_codeword(drain_final),
      .length(length),
      .rate(rate),
      .tag('0),
      .drain_group(output_group),
      .drain_line(output_line),
      .drain_hard(output_hard),
      .drained(drained),
      .ppdu_end(ppdu_end),
      .beat_pending(beat_pending),
      .out(out)
  );

  // Complete codewords only inside a PPDU and up to its final one, as the assembly does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finished <= 1'b0;
    end else if (enable) begin
      if (flush || ppdu_start) begin
        finished <= 1'b0;
      end else if (codeword_complete && codeword_final) begin
        finished <= 1'b1;
      end
    end
  end

  assign info_most = ldpc_z(length) * ldpc_info_columns(rate);

  always_comb begin
    if (ppdu_start) assume (ctx.ldpc_params.length != 2'd3);
    if (close_request) begin
      assume (ppdu_open && !finished);
      assume (codeword_bits != '0 && 32'(codeword_bits) <= SHORT_BITS &&
              32'(codeword_bits) <= info_most);
    end
  end

`else
  // Output: read the decoded bank in every enabled cycle and leave it after 1 to DRAIN_CYCLES
  // beats
  assign load = enable && !flush && drain_ready;
  assign drained = load && (end_request || beats == BEAT_W'(DRAIN_CYCLES - 1));
  assign ppdu_end = drained && drain_final;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats <= '0;
      beat_pending <= 1'b0;
    end else if (enable) begin
      beat_pending <= load;
      if (flush || drained) begin
        beats <= '0;
      end else if (load) begin
        beats <= beats + 1'b1;
      end
    end
  end

`endif

`ifndef KD_HANDOFF_COVER
  // Banks as they are, with every posterior at zero, which the properties do not read
  logic                         slot_write_each[   COLUMNS];
  logic signed [LDPC_LLR_W-1:0] slot_data      [   COLUMNS] [LDPC_Z_MAX];
  logic signed [LDPC_LLR_W-1:0] fill_data      [LDPC_Z_MAX];
  logic signed [LDPC_LLR_W-1:0] fill_read      [LDPC_Z_MAX];
  logic signed [LDPC_LLR_W-1:0] read_a         [   COLUMNS] [     BANKS] [LDPC_Z_MAX];
  logic signed [LDPC_LLR_W-1:0] read_b         [   COLUMNS] [     BANKS] [LDPC_Z_MAX];
  logic        [LDPC_Z_MAX-1:0] drain_hard;

  assign slot_data = '{default: '{default: '0}};
  assign fill_data = '{default: '0};

  always_comb begin
    for (int group = 0; group < COLUMNS; group++) begin
      slot_write_each[group] = slot_write[group];
    end
  end

  kd_ldpc_banks #(
      .COLUMNS(COLUMNS)
  ) u_banks (
      .clk            (clk),
      .enable         (enable),
      .busy           (running),
      .decode_bank    (decode_bank),
      .slot_read_line (slot_read_line),
      .slot_write     (slot_write_each),
      .slot_write_line(slot_write_line),
      .slot_lanes     (slot_lanes),
      .slot_data      (slot_data),
      .read_a         (read_a),
      .read_b         (read_b),
      .fill_bank      (fill_bank),
      .fill_write     (fill_write),
      .fill_group     (fill_group),
      .fill_line      (fill_line),
      .fill_lanes     (fill_lanes),
      .fill_data      (fill_data),
      .fill_read      (fill_read),
      .drain_bank     (drain_bank),
      .drain_group    (drain_group),
      .drain_line     (drain_line),
      .drain_hard     (drain_hard)
  );

  // Every write of the fill port and of a slot reaches the lines it names
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar group = 0; group < COLUMNS; group++) begin : g_group
      logic fill_here;
      logic slot_here;

      assign fill_here = fill_write && fill_bank == 1'(bank) && fill_group == LDPC_SLOT_W'(group);
      assign slot_here = slot_write[group] && decode_bank == 1'(bank);

      a_fill_lands :
      assert property (@(posedge clk) !rst_n || !fill_here ||
                       (u_banks.g_bank[bank].g_group[group].u_lines.write &&
                        !u_banks.g_bank[bank].g_group[group].u_lines.decoding &&
                        u_banks.g_bank[bank].g_group[group].u_lines.write_line == fill_line));

      a_slot_lands :
      assert property (@(posedge clk) !rst_n || !slot_here ||
                       (u_banks.g_bank[bank].g_group[group].u_lines.write &&
                        u_banks.g_bank[bank].g_group[group].u_lines.decoding &&
                        u_banks.g_bank[bank].g_group[group].u_lines.write_line ==
                        slot_write_line[group]));
    end
  end

`else
  // Owner codes of the checker
  localparam logic [1:0] WAITING = 2'd1;
  localparam logic [1:0] OUTPUT = 2'd3;

  // Reach every overlap of the units, each bound and a wrap of the codeword count
  always_comb begin
    if (rst_n) begin
      c_start_on_complete : cover (start && codeword_complete);
      c_decode_and_drain : cover (running && load);
      c_fill_and_slot : cover (fill_write && slot_write[fill_group]);
      c_two_decoded : cover (u_check.owner == {OUTPUT, OUTPUT});
      c_full_behind_job : cover (running && u_check.owner[!decode_bank] == WAITING);
      c_start_bound :
      cover (32'(u_check.bank_wait[1]) == DECODE_CYCLES - 1 && u_check.owner[1] == WAITING);
      c_drain_bound :
      cover (32'(u_check.bank_wait[1]) == 2 * DRAIN_CYCLES - 4 && u_check.owner[1] == OUTPUT);
      c_count_wrap : cover (drained && u_check.drained_count == '1);
      c_flush_in_job : cover (enable && flush && running && drain_ready);
    end
  end

`endif
  kd_ldpc_handoff_check #(
      .COLUMNS(COLUMNS),
      .COUNT_W(COUNT_W),
      .DECODE_CYCLES(DECODE_CYCLES),
      .DRAIN_CYCLES(DRAIN_CYCLES)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .flush(flush),
      .bank_free(bank_free),
      .fill_write(fill_write),
      .fill_bank(fill_bank),
      .fill_group(fill_group),
      .complete(codeword_complete),
      .start(start),
      .start_bank(start_bank),
      .busy(running),
      .done(done),
      .decode_bank(decode_bank),
      .slot_write(slot_write),
      .drain_ready(drain_ready),
      .drain_bank(drain_bank),
      .drain_load(load),
      .drained(drained)
  );

endmodule
