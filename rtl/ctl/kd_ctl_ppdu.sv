// PPDU bookkeeping and receive events

module kd_ctl_ppdu
  import kd_pkg::*;
#(
    parameter int unsigned DRAIN_LIMIT = 4096
) (
    input logic clk,
    input logic rst_n,

    // New PPDU
    input logic             detect_accept,
    input logic [TAG_W-1:0] new_tag,

    // Terminal event sources, in priority order
    input logic                  local_event_valid,
    input logic      [TAG_W-1:0] local_event_tag,
    input kd_event_e             local_event_code,
    input logic                  sig_event_valid,
    input logic      [TAG_W-1:0] sig_event_tag,
    input kd_event_e             sig_event_code,
    input logic                  mpdu_event_valid,
    input logic      [TAG_W-1:0] mpdu_event_tag,
    input kd_event_e             mpdu_event_code,
    input logic                  forced_end_valid,
    input logic      [TAG_W-1:0] forced_end_tag,

    // End of a PPDU's data, which starts its drain count
    input logic             drain_start,
    input logic [TAG_W-1:0] drain_tag,

    // SIG fields and measurements
    input logic                        sig_known,
    input logic           [ TAG_W-1:0] sig_known_tag,
    input kd_sig_fields_t              sig_fields,
    input logic signed    [RSSI_W-1:0] rssi,
    input logic signed    [ CFO_W-1:0] cfo,
    input logic                        quality_valid,
    input logic           [ TAG_W-1:0] quality_tag,
    input logic           [ SNR_W-1:0] snr,
    input logic signed    [ SFO_W-1:0] sfo,

    // Queries
    input  logic [TAG_W-1:0] query_tag,
    output logic             query_ended,
    output logic             query_open,
    output logic             start_pending,
    output logic             outstanding,
    output logic             ra_accept,
    output logic [TAG_W-1:0] ra_accept_tag,
    output logic             forced_accept,

    // Receive events and vector
    output logic    rx_start,
    output logic    rx_end,
    output kd_end_e rx_end_reason,
    output logic    rxv_sig_valid,
    output logic    rxv_quality_valid,
    output kd_rxv_t rxv
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned OPEN = 0;
  localparam int unsigned PENDING = 1;
  localparam int unsigned SOURCES = 4;
  localparam int unsigned SOURCE_MPDU = 2;
  localparam int unsigned SOURCE_FORCED = 3;
  localparam int unsigned AGE_W = $clog2(DRAIN_LIMIT);

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
    logic             ended;
    kd_end_e          reason;
    logic             no_data;
    logic             sig_known;
    logic             sig_sent;
    logic             quality_known;
    logic             draining;
    logic [AGE_W-1:0] age;
  } slot_t;

  typedef struct packed {
    kd_sig_fields_t           fields;
    logic signed [RSSI_W-1:0] rssi;
    logic signed [CFO_W-1:0]  cfo;
    logic [SNR_W-1:0]         snr;
    logic signed [SFO_W-1:0]  sfo;
  } slot_data_t;

  slot_t                  slot        [  SLOTS];
  slot_t                  slot_marked [  SLOTS];
  slot_data_t             data        [  SLOTS];
  slot_data_t             data_marked [  SLOTS];

  logic                   source_valid[SOURCES];
  logic       [TAG_W-1:0] source_tag  [SOURCES];
  kd_event_e              source_code [SOURCES];
  logic                   slot_hit    [  SLOTS];
  logic                   slot_ra     [  SLOTS];
  logic                   slot_forced [  SLOTS];
  kd_end_e                slot_reason [  SLOTS];
  logic                   slot_no_data[  SLOTS];
  logic                   slot_expired[  SLOTS];

  logic                   issue_start;
  logic                   issue_sig;
  logic                   issue_end;

  // Map an event to its rx_end reason
  function automatic kd_end_e end_reason(kd_event_e code);
    unique case (code)
      EV_SIG_CRC:      return END_SIG_CRC;
      EV_UNSUPPORTED:  return END_UNSUPPORTED;
      EV_ID_FILTER:    return END_FILTERED;
      EV_RA_FILTER:    return END_FILTERED;
      EV_CARRIER_LOST: return END_CARRIER_LOST;
      EV_OVERFLOW:     return END_OVERFLOW;
      default:         return END_GOOD;
    endcase
  endfunction

  // Gather sources
  assign source_valid[0] = local_event_valid;
  assign source_tag[0] = local_event_tag;
  assign source_code[0] = local_event_code;
  assign source_valid[1] = sig_event_valid && (sig_event_code != kd_event_e'(3'd7));
  assign source_tag[1] = sig_event_tag;
  assign source_code[1] = sig_event_code;
  assign source_valid[SOURCE_MPDU] = mpdu_event_valid && (mpdu_event_code != kd_event_e'(3'd7));
  assign source_tag[SOURCE_MPDU] = mpdu_event_tag;
  assign source_code[SOURCE_MPDU] = mpdu_event_code;
  assign source_valid[SOURCE_FORCED] = forced_end_valid;
  assign source_tag[SOURCE_FORCED] = forced_end_tag;
  assign source_code[SOURCE_FORCED] = EV_CARRIER_LOST;

  // Latch the first terminal event of each slot
  for (genvar index = 0; index < SLOTS; index++) begin : g_slot
    // Cut a PPDU that has no terminal event DRAIN_LIMIT cycles after its data ended. The count
    // belongs to the slot, so it runs on when the next PPDU enters its data.
    assign slot_expired[index] = slot[index].valid && slot[index].draining &&
        !slot[index].ended && (slot[index].age == AGE_W'(DRAIN_LIMIT - 1));

    always_comb begin
      slot_hit[index] = 1'b0;
      slot_ra[index] = 1'b0;
      slot_forced[index] = 1'b0;
      slot_reason[index] = END_GOOD;
      slot_no_data[index] = 1'b0;
      for (int source = SOURCES - 1; source >= 0; source--) begin
        if (source_valid[source] && slot[index].valid && !slot[index].ended &&
            (source_tag[source] == slot[index].tag)) begin
          slot_hit[index] = 1'b1;
          slot_ra[index] = (source == SOURCE_MPDU) && (source_code[source] == EV_RA_FILTER);
          slot_forced[index] = (source == SOURCE_FORCED);
          slot_reason[index] = end_reason(source_code[source]);
          slot_no_data[index] = source_code[source] inside {EV_SIG_CRC, EV_UNSUPPORTED, EV_ID_FILTER};
        end
      end
      if (slot_expired[index] && !slot_hit[index]) begin
        slot_hit[index] = 1'b1;
        slot_forced[index] = 1'b1;
        slot_reason[index] = END_CARRIER_LOST;
      end
    end

    always_comb begin
      slot_marked[index] = slot[index];
      data_marked[index] = data[index];
      if (slot_hit[index]) begin
        slot_marked[index].ended   = 1'b1;
        slot_marked[index].reason  = slot_reason[index];
        slot_marked[index].no_data = slot_no_data[index];
      end
      if (sig_known && slot[index].valid && (sig_known_tag == slot[index].tag)) begin
        slot_marked[index].sig_known = 1'b1;
        data_marked[index].fields = sig_fields;
        data_marked[index].rssi = rssi;
        data_marked[index].cfo = cfo;
      end
      if (quality_valid && slot[index].valid && (quality_tag == slot[index].tag)) begin
        slot_marked[index].quality_known = 1'b1;
        data_marked[index].snr = snr;
        data_marked[index].sfo = sfo;
      end

      // Count the drain
      if (drain_start && slot[index].valid && (drain_tag == slot[index].tag)) begin
        slot_marked[index].draining = 1'b1;
      end
      if (slot[index].draining && !slot[index].ended) begin
        slot_marked[index].age = slot[index].age + 1'b1;
      end
    end
  end

  assign ra_accept = slot_ra[OPEN] || slot_ra[PENDING];
  assign ra_accept_tag = mpdu_event_tag;
  assign forced_accept = slot_forced[OPEN] || slot_forced[PENDING];

  // Order the port events
  assign issue_sig = slot[OPEN].valid && slot[OPEN].sig_known && !slot[OPEN].sig_sent;
  assign issue_end = slot[OPEN].valid && slot[OPEN].ended && !issue_sig;
  assign issue_start = !slot[OPEN].valid && slot[PENDING].valid;

  // Advance the slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot[OPEN]    <= '0;
      slot[PENDING] <= '0;
    end else begin
      if (issue_start) begin
        slot[OPEN] <= slot_marked[PENDING];
      end else if (issue_end) begin
        slot[OPEN] <= '0;
      end else begin
        slot[OPEN] <= slot_marked[OPEN];
        if (issue_sig) begin
          slot[OPEN].sig_sent <= 1'b1;
        end
      end
      if (detect_accept) begin
        slot[PENDING] <= '{
            valid: 1'b1,
            tag: new_tag,
            ended: 1'b0,
            reason: END_GOOD,
            no_data: 1'b0,
            sig_known: 1'b0,
            sig_sent: 1'b0,
            quality_known: 1'b0,
            draining: 1'b0,
            age: '0
        };
      end else if (issue_start) begin
        slot[PENDING] <= '0;
      end else begin
        slot[PENDING] <= slot_marked[PENDING];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_start) begin
      data[OPEN] <= data_marked[PENDING];
    end else begin
      data[OPEN] <= data_marked[OPEN];
    end
    data[PENDING] <= data_marked[PENDING];
  end

  // Drive the receive events and vector
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_start          <= 1'b0;
      rx_end            <= 1'b0;
      rx_end_reason     <= END_GOOD;
      rxv_sig_valid     <= 1'b0;
      rxv_quality_valid <= 1'b0;
      rxv               <= '0;
    end else begin
      rx_start          <= issue_start;
      rx_end            <= issue_end;
      rxv_sig_valid     <= issue_sig;
      rxv_quality_valid <= issue_end && slot[OPEN].sig_known && !slot[OPEN].no_data;
      if (issue_start) begin
        rxv.seq <= slot[PENDING].tag;
      end
      if (issue_sig) begin
        rxv.sig  <= data[OPEN].fields;
        rxv.rssi <= data[OPEN].rssi;
        rxv.cfo  <= data[OPEN].cfo;
      end
      // Report zero quality for a PPDU that ended before its own measurement
      if (issue_end) begin
        rx_end_reason <= slot[OPEN].reason;
        rxv.snr <= slot_marked[OPEN].quality_known ? data_marked[OPEN].snr : '0;
        rxv.sfo <= slot_marked[OPEN].quality_known ? data_marked[OPEN].sfo : '0;
      end
    end
  end

  // Answer queries
  assign query_ended = (slot[OPEN].valid && slot[OPEN].ended && (slot[OPEN].tag == query_tag)) ||
      (slot[PENDING].valid && slot[PENDING].ended && (slot[PENDING].tag == query_tag));
  assign query_open = (slot[OPEN].valid && (slot[OPEN].tag == query_tag)) ||
      (slot[PENDING].valid && (slot[PENDING].tag == query_tag));
  assign start_pending = slot[PENDING].valid;
  assign outstanding = slot[OPEN].valid || slot[PENDING].valid;

endmodule
