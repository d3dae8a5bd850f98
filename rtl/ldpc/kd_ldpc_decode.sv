// LDPC decode control

module kd_ldpc_decode
  import kd_pkg::*;
  import kd_ldpc_core_pkg::*;
  import kd_ldpc_rom_pkg::*;
#(
    parameter int unsigned COLUMNS = 4,
    localparam int unsigned LINES = LDPC_BLOCK_COLUMNS / COLUMNS,
    localparam int unsigned LINE_INDEX_W = $clog2(LINES)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,

    // Decode job
    input  logic                           start,
    input  logic                           start_bank,
    input  kd_ldpc_len_e                   length,
    input  kd_rate_e                       rate,
    input  logic         [LDPC_ITER_W-1:0] iteration_cap,
    output logic                           busy,
    output logic                           done,
    output logic                           parity_ok,
    output logic         [LDPC_ITER_W-1:0] iterations,

    // Job settings for the datapath
    output logic                            decode_bank,
    output kd_ldpc_len_e                    job_length,
    output logic         [LDPC_LAYER_W-1:0] store_layer,
    output logic         [LDPC_LAYER_W-1:0] fetch_layer,

    // Read stage
    output kd_ldpc_slot_t read_entry          [COLUMNS],
    output logic          read_issue,
    output logic          read_group_first,
    output logic          read_first_iteration,
    output logic          store,
    input  logic          layer_failed,

    // Write stage
    output kd_ldpc_slot_t                  write_entry          [COLUMNS],
    output logic                           write_issue,
    output logic                           write_first_iteration,
    output logic                           slot_write           [COLUMNS],
    output logic          [LDPC_Z_MAX-1:0] write_lanes,
    input  logic                           changed              [COLUMNS],

    // Lines of the slots in the bank being decoded
    output logic [LDPC_LINE_W-1:0] read_line [COLUMNS],
    output logic [LDPC_LINE_W-1:0] write_line[COLUMNS]
);

  localparam int unsigned CODE_W = 4;
  localparam int unsigned COLUMN_SHIFT = $clog2(COLUMNS);
  localparam int unsigned PENDING_SLOTS = 2 ** LINE_INDEX_W;

  // Job
  logic                    running;
  logic                    checking;
  logic [      CODE_W-1:0] code;
  logic [ LDPC_ITER_W-1:0] job_cap;
  logic [LDPC_LAYER_W-1:0] last_layer;

  // Read stage
  logic                    read_active;
  logic [LDPC_LAYER_W-1:0] read_layer;
  logic [LDPC_GROUP_W-1:0] read_group;
  logic [ LDPC_ITER_W-1:0] read_iteration;
  logic                    read_checks_failed;
  logic                    iteration_checks_failed;

  // Write stage
  logic                    write_active;
  logic [LDPC_LAYER_W-1:0] write_layer;
  logic [LDPC_GROUP_W-1:0] write_group;
  logic [ LDPC_ITER_W-1:0] write_iteration;
  logic                    write_changed;

  // Lines of each slot read by a layer and not yet written back
  logic [       LINES-1:0] pending                 [COLUMNS];

  logic [LDPC_GROUP_W-1:0] read_groups;
  logic [LDPC_GROUP_W-1:0] write_groups;
  logic                    read_group_last;
  logic                    write_group_last;
  logic [     COLUMNS-1:0] slot_bypass;
  logic [     COLUMNS-1:0] slot_hazard;
  logic                    hazard;
  logic                    read_layer_end;
  logic                    iteration_end;
  logic                    group_changed;
  logic                    iteration_changed;
  logic                    iteration_ok;
  logic                    iteration_stop;
  logic                    check_end;

  // Look up the groups of both stages in the schedule
  always_comb begin
    read_groups = LDPC_GROUP_W'((int'(LDPC_WEIGHT[code][read_layer]) + COLUMNS - 1) >> COLUMN_SHIFT);
    write_groups = LDPC_GROUP_W'((int'(LDPC_WEIGHT[code][write_layer]) + COLUMNS - 1) >> COLUMN_SHIFT);
  end

  if (COLUMNS == 4) begin : g_four
    localparam int unsigned GROUP_LINE_INDEX_W = $clog2(LDPC_GROUP_SLOTS_4);
    always_comb begin
      for (int slot = 0; slot < COLUMNS; slot++) begin
        read_entry[slot] = LDPC_READ_4[code][read_layer][GROUP_LINE_INDEX_W'(read_group)][slot];
        write_entry[slot] = LDPC_WRITE_4[code][write_layer][GROUP_LINE_INDEX_W'(write_group)][slot];
      end
    end
  end else begin : g_two
    localparam int unsigned GROUP_LINE_INDEX_W = $clog2(LDPC_GROUP_SLOTS_2);
    always_comb begin
      for (int slot = 0; slot < COLUMNS; slot++) begin
        read_entry[slot] = LDPC_READ_2[code][read_layer][GROUP_LINE_INDEX_W'(read_group)][slot];
        write_entry[slot] = LDPC_WRITE_2[code][write_layer][GROUP_LINE_INDEX_W'(write_group)][slot];
      end
    end
  end

  // Hold a read group while one of its lines waits for a write-back in a later cycle. A line
  // written in this cycle is bypassed to the read within its slot. The pending lines are read
  // padded to a power of two, so that no read passes their end.
  always_comb begin
    for (int slot = 0; slot < COLUMNS; slot++) begin
      logic [PENDING_SLOTS-1:0] pending_row;
      pending_row = PENDING_SLOTS'(pending[slot]);
      slot_bypass[slot] = write_active && write_entry[slot].valid && read_entry[slot].valid &&
          write_entry[slot].line == read_entry[slot].line;
      slot_hazard[slot] = read_entry[slot].valid && read_entry[slot].line < LDPC_LINE_W'(LINES) &&
          pending_row[LINE_INDEX_W'(read_entry[slot].line)] && !slot_bypass[slot];
    end
  end

  // End a layer only in a cycle whose write group is the previous layer's last
  assign read_group_last = read_group == read_groups - 1'b1;
  assign write_group_last = write_group == write_groups - 1'b1;
  assign hazard = |slot_hazard;
  assign read_issue = enable && running && read_active && !hazard &&
      (!read_group_last || !write_active || write_group_last);
  assign read_layer_end = read_issue && read_group_last;
  assign store = read_layer_end && !checking;
  assign write_issue = enable && running && write_active;
  assign iteration_end = write_issue && write_group_last && write_layer == last_layer;
  assign check_end = read_layer_end && checking && (layer_failed || read_layer == last_layer);

  // Stop after an iteration whose checks held with no hard decision changed, or at the cap
  always_comb begin
    group_changed = 1'b0;
    for (int slot = 0; slot < COLUMNS; slot++) begin
      group_changed |= changed[slot];
    end
  end

  assign iteration_changed = write_changed || group_changed;
  assign iteration_ok = !iteration_checks_failed && !iteration_changed;
  assign iteration_stop = iteration_end && (iteration_ok || write_iteration == job_cap);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      checking <= 1'b0;
      code <= '0;
      job_length <= LDPC_648;
      job_cap <= '0;
      last_layer <= '0;
      decode_bank <= 1'b0;
      read_active <= 1'b0;
      read_layer <= '0;
      read_group <= '0;
      read_iteration <= '0;
      read_checks_failed <= 1'b0;
      iteration_checks_failed <= 1'b0;
      write_active <= 1'b0;
      write_layer <= '0;
      write_group <= '0;
      write_iteration <= '0;
      write_changed <= 1'b0;
      pending <= '{default: '0};
      done <= 1'b0;
      parity_ok <= 1'b0;
      iterations <= '0;
    end else if (enable) begin
      done <= 1'b0;
      if (flush) begin
        running <= 1'b0;
        checking <= 1'b0;
        read_active <= 1'b0;
        write_active <= 1'b0;
        pending <= '{default: '0};
      end else if (start && !running) begin
        running <= 1'b1;
        checking <= 1'b0;
        code <= {length, rate};
        job_length <= length;
        job_cap <= (iteration_cap == '0) ? LDPC_ITER_W'(1) : iteration_cap;
        last_layer <= LDPC_LAYERS[{length, rate}] - 1'b1;
        decode_bank <= start_bank;
        read_active <= 1'b1;
        read_layer <= '0;
        read_group <= '0;
        read_iteration <= LDPC_ITER_W'(1);
        read_checks_failed <= 1'b0;
        write_active <= 1'b0;
        write_changed <= 1'b0;
        pending <= '{default: '0};
      end else if (iteration_stop && iteration_ok) begin
        running <= 1'b0;
        read_active <= 1'b0;
        write_active <= 1'b0;
        pending <= '{default: '0};
        done <= 1'b1;
        parity_ok <= 1'b1;
        iterations <= write_iteration;
      end else if (iteration_stop) begin
        // Read the layers once more without writing, to check the final hard decisions
        checking <= 1'b1;
        read_active <= 1'b1;
        read_layer <= '0;
        read_group <= '0;
        write_active <= 1'b0;
        pending <= '{default: '0};
      end else if (check_end) begin
        running <= 1'b0;
        checking <= 1'b0;
        read_active <= 1'b0;
        done <= 1'b1;
        parity_ok <= !layer_failed;
        iterations <= job_cap;
      end else if (running) begin
        // Scoreboard
        for (int slot = 0; slot < COLUMNS; slot++) begin
          for (int line = 0; line < LINES; line++) begin
            if (read_issue && !checking && read_entry[slot].valid &&
                read_entry[slot].line == LDPC_LINE_W'(line)) begin
              pending[slot][line] <= 1'b1;
            end else if (write_issue && write_entry[slot].valid &&
                         write_entry[slot].line == LDPC_LINE_W'(line)) begin
              pending[slot][line] <= 1'b0;
            end
          end
        end

        // Read stage
        if (read_issue) begin
          if (read_group_last) begin
            read_group <= '0;
            if (read_layer == last_layer) begin
              read_layer <= '0;
              read_checks_failed <= 1'b0;
              iteration_checks_failed <= read_checks_failed || layer_failed;
              if (read_iteration == job_cap) begin
                read_active <= 1'b0;
              end else begin
                read_iteration <= read_iteration + 1'b1;
              end
            end else begin
              read_layer <= read_layer + 1'b1;
              read_checks_failed <= read_checks_failed || layer_failed;
            end
          end else begin
            read_group <= read_group + 1'b1;
          end
        end

        // Write stage, which takes each layer after its last read group
        if (store) begin
          write_active <= 1'b1;
          write_layer <= read_layer;
          write_group <= '0;
          write_iteration <= read_iteration;
        end else if (write_issue) begin
          if (write_group_last) begin
            write_active <= 1'b0;
          end else begin
            write_group <= write_group + 1'b1;
          end
        end
        if (write_issue) begin
          write_changed <= iteration_end ? 1'b0 : iteration_changed;
        end
      end
    end
  end

  assign busy = running;
  assign store_layer = read_layer;
  assign fetch_layer = (read_layer == last_layer) ? '0 : read_layer + 1'b1;
  assign read_group_first = read_group == '0;
  assign read_first_iteration = read_iteration == LDPC_ITER_W'(1);
  assign write_first_iteration = write_iteration == LDPC_ITER_W'(1);

  // Slot writes, on the lanes of the code
  always_comb begin
    for (int slot = 0; slot < COLUMNS; slot++) begin
      slot_write[slot] = write_issue && write_entry[slot].valid;
      read_line[slot]  = read_entry[slot].line;
      write_line[slot] = write_entry[slot].line;
    end
    for (int lane = 0; lane < LDPC_Z_MAX; lane++) begin
      write_lanes[lane] = lane < int'(ldpc_z(job_length));
    end
  end

endmodule
