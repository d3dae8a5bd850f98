// LDPC cover points

module kd_ldpc_cover
  import kd_pkg::*;
#(
    parameter int unsigned COLUMNS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,

    // PPDU context at the first beat
    input logic                          ppdu_start,
    input kd_ldpc_params_t               ctx_params,
    input logic            [ NSYM_W-1:0] ctx_n_sym,
    input logic            [NDBPS_W-1:0] ctx_n_dbps,

    // LLR input and the filling bank
    input logic ppdu_open,
    input logic in_valid,
    input logic in_ready,
    input logic bank_free,

    // Line-write selection of the assembly
    input logic fill_write,
    input logic write_beat,
    input logic write_constant,
    input logic write_repeat,

    // Decoder
    input logic                           decode_start,
    input kd_ldpc_len_e                   length,
    input kd_rate_e                       rate,
    input logic                           slot_write    [COLUMNS],
    input logic                           iteration_stop,
    input logic                           iteration_ok,
    input logic         [LDPC_ITER_W-1:0] stop_iteration,
    input logic         [LDPC_ITER_W-1:0] job_cap,
    input logic                           check_end,
    input logic                           check_failed
);

  typedef enum int {
    SPLIT_NONE   = 0,
    SPLIT_EVEN   = 1,
    SPLIT_UNEVEN = 2
  } split_e;

  typedef enum int {
    USER_LLR_HELD    = 0,
    USER_LLR_BEAT    = 1,
    USER_REPEAT_HELD = 2,
    USER_REPEAT_BEAT = 3,
    USER_CONSTANT    = 4
  } user_e;

  typedef enum int {
    OUTCOME_EARLY_STOP  = 0,
    OUTCOME_STOP_AT_CAP = 1,
    OUTCOME_CAP_REACHED = 2,
    OUTCOME_CHECK_HOLDS = 3,
    OUTCOME_CHECK_FAILS = 4
  } outcome_e;

  // Sampled values
  int       decoder_columns;
  int       code_length;
  int       code_rate;
  split_e   shortening;
  split_e   puncturing;
  split_e   repetition;
  bit       repeat_whole;
  bit       extra_symbol;
  bit       symbols_known;
  bit       input_stalled;
  user_e    fill_user;
  bit       write_back_alone;
  outcome_e outcome;

  // Code of every decoded codeword, by decoder width (4 slots in kd_rx_ap, 2 in kd_rx_sta)
  covergroup cg_ldpc_codes;
    option.per_instance = 1;
    decoder: coverpoint decoder_columns {bins access_point = {4}; bins station = {2};}
    length: coverpoint code_length {
      bins n648 = {LDPC_648}; bins n1296 = {LDPC_1296}; bins n1944 = {LDPC_1944};
    }
    rate: coverpoint code_rate {
      bins r1_2 = {RATE_1_2};
      bins r2_3 = {RATE_2_3};
      bins r3_4 = {RATE_3_4};
      bins r5_6 = {RATE_5_6};
    }
    codes: cross decoder, length, rate;
  endgroup
  cg_ldpc_codes codes = new();

  // Layout of every PPDU. Repetition never wraps under the adopted N_pld reading, so no bin
  // is kept for a wrap.
  covergroup cg_ldpc_layouts;
    option.per_instance = 1;
    shortened: coverpoint shortening {
      bins none = {SPLIT_NONE}; bins even = {SPLIT_EVEN}; bins uneven = {SPLIT_UNEVEN};
    }
    punctured: coverpoint puncturing {
      bins none = {SPLIT_NONE}; bins even = {SPLIT_EVEN}; bins uneven = {SPLIT_UNEVEN};
    }
    repeated: coverpoint repetition {
      bins none = {SPLIT_NONE}; bins even = {SPLIT_EVEN}; bins uneven = {SPLIT_UNEVEN};
    }
    repeated_whole: coverpoint repeat_whole {bins every_sent_bit = {1};}
    extra: coverpoint extra_symbol iff (symbols_known) {
      bins without_extra = {0}; bins with_extra = {1};
    }
  endgroup
  cg_ldpc_layouts layouts = new();

  // Assembly holding LLRs while both banks are taken
  covergroup cg_ldpc_banks;
    option.per_instance = 1;
    input_state: coverpoint input_stalled {bins beat_taken = {0}; bins input_stalled = {1};}
  endgroup
  cg_ldpc_banks banks = new();

  // Users of the bank line-write ports
  covergroup cg_ldpc_writes;
    option.per_instance = 1;
    fill: coverpoint fill_user {
      bins llr_held = {USER_LLR_HELD};
      bins llr_from_beat = {USER_LLR_BEAT};
      bins repeat_held = {USER_REPEAT_HELD};
      bins repeat_from_beat = {USER_REPEAT_BEAT};
      bins constant = {USER_CONSTANT};
    }
  endgroup
  cg_ldpc_writes writes = new();

  covergroup cg_ldpc_write_backs;
    option.per_instance = 1;
    write_back: coverpoint write_back_alone {bins alone = {1}; bins beside_fill = {0};}
  endgroup
  cg_ldpc_write_backs write_backs = new();

  // End of every decoder iteration that stops, and of every check pass
  covergroup cg_ldpc_outcomes;
    option.per_instance = 1;
    outcomes: coverpoint outcome {
      bins early_stop = {OUTCOME_EARLY_STOP};
      bins stop_at_cap = {OUTCOME_STOP_AT_CAP};
      bins cap_reached = {OUTCOME_CAP_REACHED};
      bins check_holds = {OUTCOME_CHECK_HOLDS};
      bins check_fails = {OUTCOME_CHECK_FAILS};
    }
  endgroup
  cg_ldpc_outcomes outcomes = new();

  function automatic int unsigned code_bits(kd_ldpc_len_e code);
    int unsigned bits;
    case (code)
      LDPC_648:  bits = 648;
      LDPC_1296: bits = 1296;
      default:   bits = 1944;
    endcase
    return bits;
  endfunction

  function automatic split_e split_of(int unsigned base, int unsigned extra);
    split_e split;
    if (extra != 0) split = SPLIT_UNEVEN;
    else if (base != 0) split = SPLIT_EVEN;
    else split = SPLIT_NONE;
    return split;
  endfunction

  // Repetition of all the sent bits, in the first codeword or in the last
  function automatic bit whole_repeat(kd_ldpc_params_t params);
    int unsigned length_bits;
    int unsigned first_sent;
    int unsigned last_sent;
    int unsigned first_repeat;
    length_bits = code_bits(params.length);
    first_sent = length_bits - params.shorten_base - int'(params.shorten_extra != 0)
        - params.puncture_base - int'(params.puncture_extra != 0);
    last_sent = length_bits - params.shorten_base - params.puncture_base;
    first_repeat = params.repeat_base + int'(params.repeat_extra != 0);
    return (params.repeat_base != 0 || params.repeat_extra != 0) &&
        (first_repeat == first_sent || params.repeat_base == last_sent);
  endfunction

  // Sample the layout with the first beat
  always @(posedge clk) begin
    if (rst_n === 1'b1 && enable === 1'b1 && flush !== 1'b1 && ppdu_start === 1'b1) begin
      shortening = split_of(ctx_params.shorten_base, ctx_params.shorten_extra);
      puncturing = split_of(ctx_params.puncture_base, ctx_params.puncture_extra);
      repetition = split_of(ctx_params.repeat_base, ctx_params.repeat_extra);
      repeat_whole = whole_repeat(ctx_params);
      // A context without a symbol count, as the unit bench gives, tells no extra symbol
      symbols_known = ctx_n_sym != '0 && ctx_n_dbps != '0;
      extra_symbol = int'(ctx_n_sym) * int'(ctx_n_dbps) > int'(ctx_params.n_pld);
      layouts.sample();
    end
  end

  // Sample the decoder's code, stops and port users
  always @(posedge clk) begin
    if (rst_n === 1'b1 && enable === 1'b1 && flush !== 1'b1) begin
      if (decode_start === 1'b1) begin
        decoder_columns = COLUMNS;
        code_length = int'(length);
        code_rate = int'(rate);
        codes.sample();
      end

      if (ppdu_open === 1'b1 && bank_free === 1'b0 && in_valid === 1'b1) begin
        input_stalled = in_ready !== 1'b1;
        banks.sample();
      end

      if (fill_write === 1'b1) begin
        if (write_constant === 1'b1) fill_user = USER_CONSTANT;
        else if (write_repeat === 1'b1)
          fill_user = write_beat ? USER_REPEAT_BEAT : USER_REPEAT_HELD;
        else fill_user = write_beat ? USER_LLR_BEAT : USER_LLR_HELD;
        writes.sample();
      end

      for (int slot = 0; slot < COLUMNS; slot++) begin
        if (slot_write[slot] === 1'b1) begin
          write_back_alone = fill_write !== 1'b1;
          write_backs.sample();
          break;
        end
      end

      if (iteration_stop === 1'b1) begin
        if (iteration_ok !== 1'b1) outcome = OUTCOME_CAP_REACHED;
        else if (stop_iteration < job_cap) outcome = OUTCOME_EARLY_STOP;
        else outcome = OUTCOME_STOP_AT_CAP;
        outcomes.sample();
      end else if (check_end === 1'b1) begin
        outcome = check_failed ? OUTCOME_CHECK_FAILS : OUTCOME_CHECK_HOLDS;
        outcomes.sample();
      end
    end
  end

endmodule
