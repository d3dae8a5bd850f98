// MPDU unit testbench

module tb_mpdu;
  import kd_pkg::*;

  localparam int unsigned STALL_RANDOM = 0;
  localparam int unsigned STALL_UNTIL_EVENT = 1;
  localparam int unsigned STALL_NONE = 2;
  localparam int unsigned STALL_KEEP = 3;
  localparam int unsigned PORT_VIT = 0;
  localparam int unsigned PORT_LDPC = 1;
  localparam int unsigned FEED_GAPS = 0;
  localparam int unsigned FEED_BURST = 1;
  localparam int unsigned FEED_CHAINED = 2;
  localparam int unsigned FEED_CONTIGUOUS = 3;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned DRAIN_CYCLES = 40;
  // A burst with a sink that never stalls must leave its last beat this soon after its last bit
  localparam int unsigned BURST_DRAIN_LIMIT = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  kd_cfg_t cfg;
  string build_dir;
  int passed = 0;
  int failed = 0;
  int case_number = 0;
  int out_file;
  int stall_mode = STALL_RANDOM;
  logic event_seen;
  int event_code_seen;
  int events_in_case;
  longint cycle_count = 0;
  longint last_in_cycle;
  longint last_out_cycle;
  int last_queue_wait;
  int queue_peak = 0;
  logic drain_watch = 1'b0;
  logic drain_stalled;
  logic drain_started;
  logic drain_ended;
  int drain_beats;
  int drain_failures = 0;

  always #5 clk = !clk;

  kd_unit_if unit ();
  kd_sig_if sig_result ();
  kd_bit_if bits ();
  kd_bit_if ldpc_bits ();
  kd_axis_if axis ();
  kd_event_if event_out ();

  kd_mpdu u_mpdu (
      .clk(clk),
      .rst_n(rst_n),
      .unit(unit),
      .cfg(cfg),
      .sig_result(sig_result),
      .bits(bits),
      .ldpc_bits(ldpc_bits),
      .axis(axis),
      .event_out(event_out)
  );

  // Sink with the stall pattern of the case
  always @(posedge clk) begin
    case (stall_mode)
      STALL_NONE: axis.tready <= 1'b1;
      STALL_UNTIL_EVENT: axis.tready <= event_seen;
      STALL_KEEP: axis.tready <= 1'b0;
      default: axis.tready <= $urandom_range(0, 9) < 7;
    endcase
  end

  always @(posedge clk) cycle_count <= cycle_count + 1;

  // Record beats and events for the checker
  always @(posedge clk) begin
    if (rst_n && axis.tvalid && axis.tready && axis.tlast) begin
      last_out_cycle <= cycle_count;
    end
    if (rst_n && axis.tvalid && axis.tready) begin
      $fdisplay(out_file, "beat %0d %08x %x %0d %04x", case_number, axis.tdata, axis.tkeep,
                axis.tlast, axis.tuser);
    end
    if (rst_n && event_out.valid) begin
      $fdisplay(out_file, "event %0d %0d %0d", case_number, event_out.event_code, event_out.tag);
    end
    // Events of PPDUs still finishing behind a later case belong to their own case
    if (rst_n && event_out.valid && event_out.tag == unit.tag) begin
      event_seen <= 1'b1;
      event_code_seen <= int'(event_out.event_code);
      events_in_case <= events_in_case + 1;
    end
  end

  // Track how many beats wait in the start queue, and how long the framer takes to be free for
  // the next PPDU after a last beat
  int free_wait = -1;
  int free_wait_peak = 0;

  always @(posedge clk) begin
    if (rst_n && int'(u_mpdu.u_queue.count) > queue_peak) begin
      queue_peak <= int'(u_mpdu.u_queue.count);
    end
    if (!rst_n || unit.flush) begin
      free_wait <= -1;
    end else if (u_mpdu.beat_valid && u_mpdu.beat_last) begin
      free_wait <= 1;
    end else if (free_wait >= 0 && u_mpdu.start_ready) begin
      if (free_wait > free_wait_peak) free_wait_peak <= free_wait;
      free_wait <= -1;
    end else if (free_wait >= 0 && unit.enable) begin
      free_wait <= free_wait + 1;
    end
  end

  // After a stall the held words leave one per cycle, the first in the cycle tready rises
  always @(posedge clk) begin
    if (rst_n && drain_watch && !axis.tready) begin
      drain_stalled <= 1'b1;
    end
    if (rst_n && drain_watch && drain_stalled && axis.tready) begin
      if (!drain_started) begin
        drain_started <= 1'b1;
        if (!axis.tvalid) begin
          drain_failures <= drain_failures + 1;
          $display("tb_mpdu: FAIL case %0d: no beat in the cycle tready rose", case_number);
        end
      end
      if (!axis.tvalid) begin
        drain_ended <= 1'b1;
      end else if (drain_ended) begin
        drain_failures <= drain_failures + 1;
        $display("tb_mpdu: FAIL case %0d: idle cycle in the drain after %0d beats", case_number,
                 drain_beats);
      end else begin
        drain_beats <= drain_beats + 1;
      end
    end
  end

  task automatic idle_inputs();
    bits.valid <= 1'b0;
    bits.sig_mode <= 1'b0;
    bits.last <= 1'b0;
    bits.count <= '0;
    bits.bits <= '0;
    bits.tag <= '0;
    ldpc_bits.valid <= 1'b0;
    ldpc_bits.sig_mode <= 1'b0;
    ldpc_bits.last <= 1'b0;
    ldpc_bits.count <= '0;
    ldpc_bits.bits <= '0;
    ldpc_bits.tag <= '0;
    unit.flush <= 1'b0;
  endtask

  task automatic drive_beat(int port, int count, int value, logic last, logic sig_mode);
    if (port == PORT_LDPC) begin
      bits.valid <= 1'b0;
      bits.last <= 1'b0;
      ldpc_bits.valid <= 1'b1;
      ldpc_bits.count <= BEAT_COUNT_W'(count);
      ldpc_bits.bits <= MAX_BITS_PER_BEAT'(value);
      ldpc_bits.last <= last;
      ldpc_bits.sig_mode <= sig_mode;
    end else begin
      ldpc_bits.valid <= 1'b0;
      ldpc_bits.last <= 1'b0;
      bits.valid <= 1'b1;
      bits.count <= BEAT_COUNT_W'(count);
      bits.bits <= MAX_BITS_PER_BEAT'(value);
      bits.last <= last;
      bits.sig_mode <= sig_mode;
    end
  endtask

  task automatic stop_beats();
    bits.valid <= 1'b0;
    bits.last <= 1'b0;
    bits.sig_mode <= 1'b0;
    ldpc_bits.valid <= 1'b0;
    ldpc_bits.last <= 1'b0;
  endtask

  initial begin
    int file;
    string word;
    int tag;
    int aggregation;
    int length;
    int ra;
    int stall;
    int flush_bit;
    int reset_bit;
    int port;
    int feed;
    int sig;
    int beats;
    int count;
    int value;
    int last;
    int start;
    int cycles;
    int own_file;
    logic [47:0] own_address;
    logic interrupted;
    logic chained;
    logic gap;
    logic contiguous;
    int start_cycle;

    if (!$value$plusargs("build=%s", build_dir)) build_dir = ".";
    $urandom(3);
    out_file = $fopen({build_dir, "/mpdu_out.txt"}, "w");
    own_file = $fopen({build_dir, "/mpdu_own_address.txt"}, "r");
    if (out_file == 0 || own_file == 0) $fatal(1, "tb_mpdu: cannot open files");
    if ($fscanf(own_file, "%h", own_address) != 1) $fatal(1, "tb_mpdu: bad address file");
    $fclose(own_file);

    cfg = '0;
    cfg.mac_address = own_address;
    sig_result.ctx = '0;
    idle_inputs();
    unit.enable <= 1'b1;
    unit.tag <= '0;
    event_seen = 1'b0;
    events_in_case = 0;
    chained = 1'b0;
    contiguous = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    file = $fopen({build_dir, "/mpdu_stream.txt"}, "r");
    if (file == 0) $fatal(1, "tb_mpdu: cannot open mpdu_stream.txt");
    forever begin
      if ($fscanf(
              file,
              "%s %d %d %d %d %d %d %d %d %d %d %d",
              word,
              tag,
              aggregation,
              length,
              ra,
              stall,
              flush_bit,
              reset_bit,
              port,
              feed,
              sig,
              beats
          ) != 12) begin
        $fatal(1, "tb_mpdu: bad case header");
      end
      if (word == "end") break;

      // Set up the PPDU context and configuration, with the first beat after a PPDU sent
      // without a gap
      stall_mode = stall;
      event_seen = 1'b0;
      events_in_case = 0;
      drain_watch = stall == STALL_UNTIL_EVENT;
      drain_stalled = 1'b0;
      drain_started = 1'b0;
      drain_ended = 1'b0;
      drain_beats = 0;
      unit.tag <= TAG_W'(tag);
      sig_result.ctx.aggregation <= aggregation[0];
      sig_result.ctx.length <= LENGTH_W'(length);
      cfg.ra_filter_enable <= ra[0];
      if (!contiguous) @(posedge clk);

      // Send the SIG first where the case asks, which the unit must ignore
      if (sig != 0) begin
        for (int b = 0; b < SIG_BITS / 8; b++) begin
          drive_beat(PORT_VIT, 8, $urandom(), b == SIG_BITS / 8 - 1, 1'b1);
          @(posedge clk);
        end
        stop_beats();
      end

      // Feed the bits, every cycle in a burst, otherwise with gaps and the enable dropped
      interrupted = 1'b0;
      for (int b = 0; b < beats; b++) begin
        if ($fscanf(file, "%d %h %d %d", count, value, last, start) != 4) begin
          $fatal(1, "tb_mpdu: bad beat line");
        end
        if (interrupted) continue;
        if ((flush_bit >= 0 && start >= flush_bit) || (reset_bit >= 0 && start >= reset_bit)) begin
          stop_beats();
          repeat (3) @(posedge clk);
          if (flush_bit >= 0) begin
            unit.flush <= 1'b1;
            @(posedge clk);
            unit.flush <= 1'b0;
          end else begin
            rst_n <= 1'b0;
            @(posedge clk);
            rst_n <= 1'b1;
          end
          interrupted = 1'b1;
          continue;
        end
        if (b == 0 && contiguous) begin
          $display("tb_mpdu: case %0d starts in the cycle after the last beat of the case before",
                   case_number);
        end
        if (b == 0 && chained) begin
          $display("tb_mpdu: case %0d starts %0d cycles after the last bit of the case before",
                   case_number, cycle_count - last_in_cycle);
        end
        if (feed == FEED_GAPS && $urandom_range(0, 9) == 0) begin
          stop_beats();
          unit.enable <= 1'b0;
          repeat ($urandom_range(1, 3)) @(posedge clk);
          unit.enable <= 1'b1;
        end
        drive_beat(port, count, value, last != 0, 1'b0);
        @(posedge clk);
        last_in_cycle = cycle_count;
        last_queue_wait = int'(u_mpdu.u_queue.count);
        gap = feed == FEED_GAPS && $urandom_range(0, 2) == 0;
        if (gap || (last != 0 && feed != FEED_CHAINED && feed != FEED_CONTIGUOUS)) begin
          stop_beats();
          @(posedge clk);
        end
      end

      // Go straight on to the next case's first beat; check.py judges the MPDUs and events
      contiguous = feed == FEED_CONTIGUOUS && !interrupted;
      if (contiguous) begin
        passed++;
        $display("tb_mpdu: case %0d sent, the next case follows without a gap", case_number);
        case_number++;
        continue;
      end
      stop_beats();

      // Start the next case as soon as the unit is idle, the buffer still draining
      chained = feed == FEED_CHAINED && !interrupted;
      if (chained) begin
        start_cycle = 0;
        #1;
        while (!unit.idle && start_cycle < WATCHDOG_CYCLES) begin
          @(posedge clk);
          #1;
          start_cycle++;
        end
        // Let the recorder take an event of the idle cycle under this case's number
        @(posedge clk);
        #1;
        if (events_in_case == 1) begin
          passed++;
        end else begin
          failed++;
          $display("tb_mpdu: FAIL case %0d: %0d events before idle", case_number, events_in_case);
        end
        $display("tb_mpdu: case %0d done, idle %0d cycles after its last bit", case_number,
                 start_cycle);
        case_number++;
        continue;
      end

      // Wait for the terminal event, or for idle after a flush or reset
      cycles = 0;
      if (interrupted) begin
        while (!unit.idle && cycles < WATCHDOG_CYCLES) begin
          @(posedge clk);
          cycles++;
        end
      end else begin
        while (!event_seen && cycles < WATCHDOG_CYCLES) begin
          @(posedge clk);
          cycles++;
        end
      end

      // Drain the buffer, or leave it full for the next PPDU
      if (stall_mode != STALL_KEEP) begin
        stall_mode = STALL_NONE;
        repeat (DRAIN_CYCLES) @(posedge clk);
        while (axis.tvalid && cycles < WATCHDOG_CYCLES) begin
          @(posedge clk);
          cycles++;
        end
      end
      repeat (DRAIN_CYCLES) @(posedge clk);

      drain_watch = 1'b0;
      if (stall == STALL_UNTIL_EVENT) begin
        $display("tb_mpdu: case %0d drained %0d beats, one per cycle from the rise of tready",
                 case_number, drain_beats);
      end
      if (cycles >= WATCHDOG_CYCLES) begin
        failed++;
        $display("tb_mpdu: FAIL case %0d: watchdog", case_number);
      end else if (events_in_case > 1) begin
        failed++;
        $display("tb_mpdu: FAIL case %0d: %0d terminal events", case_number, events_in_case);
      end else if (!unit.idle) begin
        failed++;
        $display("tb_mpdu: FAIL case %0d: not idle at the end", case_number);
      end else if (feed == FEED_BURST && stall == STALL_NONE
                   && last_out_cycle - last_in_cycle - last_queue_wait > BURST_DRAIN_LIMIT) begin
        failed++;
        $display("tb_mpdu: FAIL case %0d: last beat %0d cycles after the last bit, %0d in the queue",
                 case_number, last_out_cycle - last_in_cycle, last_queue_wait);
      end else begin
        passed++;
      end
      // The limit counts from the cycle the last bit leaves the start queue
      if (feed == FEED_BURST && stall == STALL_NONE) begin
        $display("tb_mpdu: case %0d, last beat %0d cycles after the last bit, %0d in the queue",
                 case_number, last_out_cycle - last_in_cycle, last_queue_wait);
      end
      $display("tb_mpdu: case %0d done, event %0d", case_number, event_seen ? event_code_seen : -1);
      case_number++;
    end
    $fclose(file);
    $fclose(out_file);
    if (case_number == 0) $fatal(1, "tb_mpdu: no cases read");

    $display("tb_mpdu: start queue held at most %0d of %0d beats", queue_peak,
             kd_mpdu_pkg::START_QUEUE_DEPTH);
    $display("tb_mpdu: framer free for a first beat at most %0d enabled cycles after a last beat",
             free_wait_peak);
    if (drain_failures != 0) begin
      failed++;
      $display("tb_mpdu: FAIL %0d drain checks", drain_failures);
    end
    $display("tb_mpdu: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mpdu: failures");
    $finish;
  end

endmodule
