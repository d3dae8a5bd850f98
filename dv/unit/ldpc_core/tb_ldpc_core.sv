// LDPC decoder core testbench

`timescale 1ns / 1ps

module tb_ldpc_core;
  import kd_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic done_access;
  logic done_station;
  int   failed_access;
  int   failed_station;

  always #15.625 clk = ~clk;

  // Access-point and station widths side by side
  tb_ldpc_core_lane #(
      .COLUMNS(4)
  ) u_access (
      .clk(clk),
      .failed(failed_access),
      .done(done_access)
  );

  tb_ldpc_core_lane #(
      .COLUMNS(2)
  ) u_station (
      .clk(clk),
      .failed(failed_station),
      .done(done_station)
  );

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_ldpc_core: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    wait (done_access && done_station);
    if (failed_access + failed_station != 0) begin
      $fatal(1, "tb_ldpc_core: %0d jobs failed", failed_access + failed_station);
    end
    $display("tb_ldpc_core: every job matches the model");
    $finish;
  end

endmodule

module tb_ldpc_core_lane
  import kd_pkg::*;
  import kd_ldpc_core_pkg::*;
  import kd_ldpc_rom_pkg::*;
#(
    parameter int unsigned COLUMNS = 4
) (
    input  logic clk,
    output int   failed,
    output logic done
);

  localparam int unsigned MAX_JOBS = 64;
  localparam int unsigned FLUSH_AFTER = 37;
  localparam int unsigned RESET_AFTER = 23;
  localparam int unsigned BUDGET_CYCLES = 150;
  localparam int unsigned MAX_ITERATIONS = 32;

  logic                           rst_n;
  logic                           enable;
  logic                           flush;
  logic                           start;
  logic                           start_bank;
  kd_ldpc_len_e                   length;
  kd_rate_e                       rate;
  logic         [LDPC_ITER_W-1:0] iteration_cap;
  logic                           busy;
  logic                           core_done;
  logic                           parity_ok;
  logic         [LDPC_ITER_W-1:0] iterations;
  logic                           fill_bank;
  logic                           fill_write;
  logic         [LDPC_SLOT_W-1:0] fill_group;
  logic         [LDPC_LINE_W-1:0] fill_line;
  logic         [ LDPC_Z_MAX-1:0] fill_lanes;
  logic signed  [ LDPC_LLR_W-1:0] fill_data     [LDPC_Z_MAX];
  logic signed  [ LDPC_LLR_W-1:0] fill_read     [LDPC_Z_MAX];
  logic                           drain_bank;
  logic         [LDPC_SLOT_W-1:0] drain_group;
  logic         [LDPC_LINE_W-1:0] drain_line;
  logic         [ LDPC_Z_MAX-1:0] drain_hard;

  kd_ldpc_core #(
      .COLUMNS(COLUMNS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (enable),
      .flush        (flush),
      .start        (start),
      .start_bank   (start_bank),
      .length       (length),
      .rate         (rate),
      .iteration_cap(iteration_cap),
      .busy         (busy),
      .done         (core_done),
      .parity_ok    (parity_ok),
      .iterations   (iterations),
      .fill_bank    (fill_bank),
      .fill_write   (fill_write),
      .fill_group   (fill_group),
      .fill_line    (fill_line),
      .fill_lanes   (fill_lanes),
      .fill_data    (fill_data),
      .fill_read    (fill_read),
      .drain_bank   (drain_bank),
      .drain_group  (drain_group),
      .drain_line   (drain_line),
      .drain_hard   (drain_hard)
  );

  // Jobs and the model's results
  string job_name  [MAX_JOBS];
  int    job_length[MAX_JOBS];
  int    job_rate  [MAX_JOBS];
  int    job_cap   [MAX_JOBS];
  string job_kind  [MAX_JOBS];
  int    job_repeat[MAX_JOBS];
  int    first_pass[MAX_JOBS][LDPC_N_MAX];
  int    extra_pass[MAX_JOBS][LDPC_N_MAX];
  int    expect_iterations[MAX_JOBS];
  int    expect_ok[MAX_JOBS];
  string expect_bits[MAX_JOBS];
  int    jobs;
  int    starts_at_done;

  // Outcome of the job in flight
  int    seen_iterations;
  int    seen_ok;
  int    seen_cycles;
  int    iteration_ends[MAX_ITERATIONS];
  int    iteration_count;
  int    seen_ends[MAX_ITERATIONS];
  int    seen_count;
  int    job_cycle;

  function automatic int lifting(int index);
    return index == 0 ? 27 : (index == 1 ? 54 : 81);
  endfunction

  function automatic int code_index(int job);
    return 4 * job_length[job] + job_rate[job];
  endfunction

  // Place of a block column in the bank, and the cycles per iteration that the schedule gives
  function automatic kd_ldpc_place_t place(int job, int column);
    return COLUMNS == 4 ? LDPC_PLACE_4[code_index(job)][column] :
        LDPC_PLACE_2[code_index(job)][column];
  endfunction

  function automatic int schedule_cycles(int job);
    return COLUMNS == 4 ? LDPC_ITERATION_CYCLES_4[code_index(job)] :
        LDPC_ITERATION_CYCLES_2[code_index(job)];
  endfunction

  // Note the enabled cycle of every iteration's last write group
  always @(posedge clk) begin
    if (!rst_n || (enable && start && !busy)) begin
      job_cycle <= 0;
      iteration_count <= 0;
    end else if (enable) begin
      job_cycle <= job_cycle + 1;
      if (u_dut.u_decode.iteration_end && iteration_count < MAX_ITERATIONS) begin
        iteration_ends[iteration_count] <= job_cycle;
        iteration_count <= iteration_count + 1;
      end
    end
  end

  // Check that decode writes take exactly the lanes below Z of the job's code
  kd_ldpc_len_e                  started_length;
  int                            lane_errors;
  logic         [LDPC_Z_MAX-1:0] lanes_expected;

  always @(posedge clk) begin
    if (!rst_n) begin
      started_length <= LDPC_648;
    end else if (enable && !flush) begin
      if (start && !busy) started_length <= length;
      lanes_expected = {LDPC_Z_MAX{1'b1}} >> (LDPC_Z_MAX - lifting(int'(started_length)));
      for (int slot = 0; slot < COLUMNS; slot++) begin
        if (u_dut.slot_write[slot] && u_dut.write_lanes != lanes_expected) begin
          if (lane_errors == 0) begin
            $display("tb_ldpc_core: columns %0d: slot %0d writes lanes %h, Z = %0d", COLUMNS, slot,
                     u_dut.write_lanes, lifting(int'(started_length)));
          end
          lane_errors++;
        end
      end
    end
  end

  task automatic read_jobs();
    string build;
    int    jobs_file;
    int    expect_file;
    int    value;
    if (!$value$plusargs("build=%s", build)) build = ".";
    jobs_file   = $fopen({build, "/jobs.txt"}, "r");
    expect_file = $fopen({build, "/expect.txt"}, "r");
    if (jobs_file == 0 || expect_file == 0) $fatal(1, "tb_ldpc_core: no jobs in %s", build);
    jobs = 0;
    while ($fscanf(
        jobs_file,
        "%s %d %d %d %s %d",
        job_name[jobs],
        job_length[jobs],
        job_rate[jobs],
        job_cap[jobs],
        job_kind[jobs],
        job_repeat[jobs]
    ) == 6) begin
      int n;
      n = 24 * lifting(job_length[jobs]);
      for (int position = 0; position < n; position++) begin
        void'($fscanf(jobs_file, "%d", value));
        first_pass[jobs][position] = value;
      end
      for (int position = 0; position < n; position++) begin
        void'($fscanf(jobs_file, "%d", value));
        extra_pass[jobs][position] = value;
      end
      void'($fscanf(
          expect_file,
          "%s %d %d %s",
          job_name[jobs],
          expect_iterations[jobs],
          expect_ok[jobs],
          expect_bits[jobs]
      ));
      jobs++;
    end
    $fclose(jobs_file);
    $fclose(expect_file);
    $display("tb_ldpc_core: columns %0d, %0d jobs", COLUMNS, jobs);
  endtask

  // Write a job into a bank one line at a time, each line in two parts under random lane
  // masks with junk in the masked lanes, then add its repeated values through the read port
  task automatic fill(int job, logic bank);
    int z;
    z = lifting(job_length[job]);
    fill_bank = bank;
    for (int column = 0; column < 24; column++) begin
      logic [LDPC_Z_MAX-1:0] split;
      kd_ldpc_place_t where;
      where = place(job, column);
      for (int lane = 0; lane < LDPC_Z_MAX; lane++) split[lane] = $urandom_range(0, 1) != 0;
      for (int part = 0; part < 2; part++) begin
        fill_write = 1'b1;
        fill_group = where.group;
        fill_line  = where.line;
        for (int lane = 0; lane < LDPC_Z_MAX; lane++) begin
          fill_lanes[lane] = lane < z && (split[lane] == (part == 0));
          fill_data[lane]  = fill_lanes[lane] ? LDPC_LLR_W'(first_pass[job][column*z+lane]) :
              LDPC_LLR_W'($urandom_range(0, 255));
        end
        @(posedge clk);
        #1;
      end
    end
    if (job_repeat[job] != 0) begin
      for (int column = 0; column < 24; column++) begin
        kd_ldpc_place_t where;
        where = place(job, column);
        fill_write = 1'b1;
        fill_group = where.group;
        fill_line = where.line;
        #1;
        for (int lane = 0; lane < LDPC_Z_MAX; lane++) begin
          int sum;
          fill_lanes[lane] = lane < z && extra_pass[job][column*z+lane] != 0;
          sum = int'(fill_read[lane]) + (lane < z ? extra_pass[job][column*z+lane] : 0);
          sum = sum > 127 ? 127 : (sum < -127 ? -127 : sum);
          fill_data[lane] = LDPC_LLR_W'(sum);
        end
        @(posedge clk);
        #1;
      end
    end
    fill_write = 1'b0;
    fill_lanes = '0;
  endtask

  task automatic issue(int job, logic bank);
    length = kd_ldpc_len_e'(job_length[job]);
    rate = kd_rate_e'(job_rate[job]);
    iteration_cap = LDPC_ITER_W'(job_cap[job]);
    start_bank = bank;
    start = 1'b1;
    @(posedge clk);
    #1;
    start = 1'b0;
  endtask

  // Wait for done, counting cycles from the start
  task automatic finish(int job, logic gaps);
    int waited;
    waited = 1;
    while (!(core_done && enable)) begin
      if (!busy && !core_done) $fatal(1, "tb_ldpc_core: %s: busy fell before done", job_name[job]);
      if (gaps) enable = ($urandom_range(0, 5) != 0);
      @(posedge clk);
      #1;
      waited++;
      if (waited > 4000) $fatal(1, "tb_ldpc_core: %s: no done", job_name[job]);
    end
    seen_iterations = int'(iterations);
    seen_ok = int'(parity_ok);
    seen_cycles = waited;
    seen_ends = iteration_ends;
    seen_count = iteration_count;
  endtask

  // Compare the hard decisions, count and stop outcome with the model
  task automatic compare(int job, logic bank);
    int    z;
    int    wrong;
    int    first_wrong;
    string note;
    z = lifting(job_length[job]);
    drain_bank = bank;
    wrong = 0;
    first_wrong = -1;
    for (int column = 0; column < 24; column++) begin
      kd_ldpc_place_t where;
      where = place(job, column);
      drain_group = where.group;
      drain_line = where.line;
      #1;
      for (int lane = 0; lane < z; lane++) begin
        int position;
        position = column * z + lane;
        if ((drain_hard[lane] ? "1" : "0") != expect_bits[job].substr(position, position)) begin
          if (first_wrong < 0) first_wrong = position;
          wrong++;
        end
      end
    end
    note = "";
    if (wrong != 0) note = $sformatf(" %0d bits differ, first at %0d;", wrong, first_wrong);
    if (seen_iterations != expect_iterations[job]) begin
      note = {
        note, $sformatf(" %0d iterations, model %0d;", seen_iterations, expect_iterations[job])
      };
    end
    if (seen_ok != expect_ok[job]) note = {note, $sformatf(" parity_ok %0d;", seen_ok)};
    if (lane_errors != 0) begin
      note = {note, $sformatf(" %0d slot writes outside the lanes below Z;", lane_errors)};
      lane_errors = 0;
    end
    if (COLUMNS == 4 && job_length[job] == 2 && seen_iterations == 5 &&
        seen_cycles > BUDGET_CYCLES) begin
      note = {note, $sformatf(" %0d cycles for 5 iterations;", seen_cycles)};
    end

    // Every iteration after the first ends the schedule's cycles after the one before
    for (int index = 1; index < seen_count; index++) begin
      if (seen_ends[index] - seen_ends[index-1] != schedule_cycles(job)) begin
        note = {
          note,
          $sformatf(
              " iteration %0d took %0d cycles, schedule %0d;",
              index + 1,
              seen_ends[index] - seen_ends[index-1],
              schedule_cycles(
                  job
              )
          )
        };
        break;
      end
    end
    if (job_name[job].substr(0, 6) == "cycles_" && seen_count < 2) begin
      note = {note, " no two iterations to measure;"};
    end
    if (note != "") begin
      failed++;
      $display("check: %s_c%0d: FAIL%s", job_name[job], COLUMNS, note);
    end else begin
      $display("check: %s_c%0d: PASS, %0d iterations in %0d cycles%s", job_name[job], COLUMNS,
               seen_iterations, seen_cycles, seen_count > 1 ? $sformatf
               (", %0d per iteration", schedule_cycles(job)) : "");
    end
  endtask

  // Start a job, abandon it by flush or reset, then run it again from a fresh fill
  task automatic abandon(int job, logic bank);
    issue(job, bank);
    if (job_kind[job] == "flush") begin
      repeat (FLUSH_AFTER) @(posedge clk);
      #1;
      flush = 1'b1;
      @(posedge clk);
      #1;
      flush = 1'b0;
      if (busy) $fatal(1, "tb_ldpc_core: %s: busy after the flush", job_name[job]);
    end else begin
      repeat (RESET_AFTER) @(posedge clk);
      #1;
      rst_n = 1'b0;
      @(posedge clk);
      #1;
      rst_n = 1'b1;
    end
    repeat (5) begin
      if (core_done || busy) $fatal(1, "tb_ldpc_core: %s: active after the abort", job_name[job]);
      @(posedge clk);
      #1;
    end
  endtask

  initial begin
    logic bank;
    logic next_started;
    logic next_filled;
    failed = 0;
    lane_errors = 0;
    starts_at_done = 0;
    done = 1'b0;
    rst_n = 1'b0;
    enable = 1'b1;
    flush = 1'b0;
    start = 1'b0;
    start_bank = 1'b0;
    length = LDPC_648;
    rate = RATE_1_2;
    iteration_cap = '0;
    fill_bank = 1'b1;
    drain_bank = 1'b0;
    drain_group = '0;
    drain_line = '0;
    fill_write = 1'b0;
    fill_group = '0;
    fill_line = '0;
    fill_lanes = '0;
    fill_data = '{default: '0};

    read_jobs();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Run the jobs in turn, filling the other bank while one decodes
    bank  = 1'b0;
    fill(0, bank);
    next_started = 1'b0;
    for (int job = 0; job < jobs; job++) begin
      if (job_kind[job] == "flush" || job_kind[job] == "reset") begin
        abandon(job, bank);
        fill(job, bank);
      end
      if (!next_started) issue(job, bank);
      next_started = 1'b0;
      next_filled  = 1'b0;
      if (job_kind[job] == "enable" || job + 1 >= jobs) begin
        finish(job, job_kind[job] == "enable");
        enable = 1'b1;
        if (job + 1 < jobs) fill(job + 1, !bank);
      end else begin
        fork
          begin
            finish(job, 1'b0);

            // Start the next job in the cycle of done when its bank is already full
            if (next_filled && job_kind[job+1] == "run") begin
              length = kd_ldpc_len_e'(job_length[job+1]);
              rate = kd_rate_e'(job_rate[job+1]);
              iteration_cap = LDPC_ITER_W'(job_cap[job+1]);
              start_bank = !bank;
              start = 1'b1;
              next_started = 1'b1;
              starts_at_done++;
              @(posedge clk);
              #1;
              start = 1'b0;
            end
          end
          begin
            fill(job + 1, !bank);
            next_filled = 1'b1;
          end
        join
      end
      compare(job, bank);
      bank = !bank;
    end
    $display("tb_ldpc_core: columns %0d, %0d jobs started in the cycle of done", COLUMNS,
             starts_at_done);
    if (starts_at_done == 0) begin
      failed++;
      $display("check: start_at_done_c%0d: FAIL, no job started in the cycle of done", COLUMNS);
    end
    done = 1'b1;
  end

endmodule
