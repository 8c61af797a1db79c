// Status and event packets. Each trigger captures its time and fields into
// its own waiting place, one for an event and one for a status packet, and the
// older of the two asks the record FIFO for room for the whole packet. An
// admitted packet is written beat by beat, a refused one is dropped and
// counted, and the builder never waits for room.
module mbt_tlm_record_builder
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     event_enable_i,
    input  logic                     status_enable_i,
    input  logic              [31:0] status_interval_i,
    input  tlm_event_t               event_i,
    input  logic                     status_req_i,
    input  logic                     symbol_i,
    input  tlm_state_e               state_i,
    input  tlm_mod_e                 modulation_i,
    input  logic                     enable_i,
    input  logic                     packet_open_i,
    input  tlm_demod_status_t        demod_status_i,
    input  nco_status_t              nco_status_i,
    input  logic              [15:0] symbol_drops_i,
    input  timestamp_t               time_i,
    input  logic                     pps_reject_i,
    output logic                     admit_req_o,
    output logic              [ 3:0] admit_beats_o,
    input  logic                     admit_ok_i,
    output logic                     wr_valid_o,
    output logic              [63:0] wr_data_o,
    output logic                     wr_last_o,
    input  logic                     wr_ready_i,
    output logic                     record_drop_o
);

  `include "mbt_assert.svh"

  localparam logic [3:0] EventBeats = 4'd3;
  localparam logic [3:0] StatusBeats = 4'd6;
  localparam logic [15:0] CountMax = 16'hFFFF;

  // Fields common to both headers
  typedef struct packed {
    tlm_state_e state;
    tlm_mod_e   modulation;
    logic       enable;
    logic       packet_open;
  } context_t;

  typedef struct packed {
    timestamp_t stamp;
    context_t info;
    tlm_state_e from;
    tlm_state_e to;
    tlm_cause_e cause;
  } event_slot_t;

  typedef struct packed {
    timestamp_t         stamp;
    context_t           info;
    freq_t              freq;
    rate_t              rate;
    logic signed [31:0] rate_offset;
    logic signed [15:0] esn0;
    logic signed [15:0] agc_gain;
    logic signed [15:0] lock_metric;
    logic signed [15:0] be_error;
    logic [15:0]        symbol_drops;
    logic [15:0]        record_drops;
    logic [5:0]         flags;
  } status_slot_t;

  // Status interval, a down count in two halves with a registered borrow
  logic        interval_run;
  logic [15:0] remaining_low_q;
  logic [15:0] remaining_high_q;
  logic        borrow_q;
  logic        interval_reload;
  logic        interval_end;

  assign interval_run = status_enable_i && (status_interval_i != '0);
  assign interval_reload = !interval_run ||
      (remaining_low_q == '0 && remaining_high_q == '0 && !borrow_q);
  assign interval_end = !interval_reload && symbol_i && !borrow_q &&
      remaining_high_q == '0 && remaining_low_q == 16'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_low_q  <= '0;
      remaining_high_q <= '0;
      borrow_q         <= 1'b0;
    end else if (interval_reload || interval_end) begin
      remaining_low_q  <= status_interval_i[15:0];
      remaining_high_q <= status_interval_i[31:16];
      borrow_q         <= 1'b0;
    end else if (symbol_i) begin
      remaining_low_q <= remaining_low_q - 1'b1;
      borrow_q        <= (remaining_low_q == '0);
    end else if (borrow_q) begin
      remaining_high_q <= remaining_high_q - 1'b1;
      borrow_q         <= 1'b0;
    end
  end

  // Triggers
  logic     event_trigger;
  logic     status_trigger;
  context_t context_now;

  assign event_trigger = event_i.valid && event_enable_i;
  assign status_trigger = status_enable_i && (status_req_i || interval_end);
  assign context_now = '{
          state: state_i,
          modulation: modulation_i,
          enable: enable_i,
          packet_open: packet_open_i
      };

  // Waiting places and the writer
  typedef enum logic {
    BUILD_IDLE  = 1'b0,
    BUILD_WRITE = 1'b1
  } build_e;

  event_slot_t         event_q;
  status_slot_t        status_q;
  logic                event_valid_q;
  logic                status_valid_q;
  logic                status_older_q;
  build_e              build_q;
  logic                writing_event_q;
  logic         [ 3:0] beat_q;
  logic         [15:0] sequence_q;
  logic         [15:0] header_sequence_q;
  logic         [15:0] drop_count_q;
  logic         [15:0] header_drops_q;
  logic         [15:0] drop_total_q;
  logic                refused_q;
  logic                admitted_q;
  logic         [ 1:0] admitted_drops_q;
  logic                reject_q;
  logic                header_reject_q;
  logic                drop_pulse_q;

  logic                event_fill;
  logic                status_fill;
  logic                serve_event;
  logic                asking;
  logic                refused;
  logic                last_write;
  logic                event_free;
  logic                status_free;
  logic         [ 1:0] place_drops;

  assign event_fill = event_trigger && !event_valid_q;
  assign status_fill = status_trigger && !status_valid_q;
  assign serve_event = event_valid_q && (!status_valid_q || !status_older_q);
  assign asking = (build_q == BUILD_IDLE) && (event_valid_q || status_valid_q);
  assign admit_req_o = asking;
  assign admit_beats_o = serve_event ? EventBeats : StatusBeats;
  assign refused = asking && !admit_ok_i;
  assign wr_valid_o = (build_q == BUILD_WRITE);
  assign wr_last_o = beat_q == ((writing_event_q ? EventBeats : StatusBeats) - 1'b1);
  assign last_write = wr_valid_o && wr_ready_i && wr_last_o;
  assign event_free = (refused && serve_event) || (last_write && writing_event_q);
  assign status_free = (refused && !serve_event) || (last_write && !writing_event_q);
  assign place_drops = 2'(event_trigger && event_valid_q) + 2'(status_trigger && status_valid_q);

  // Drop counts held at their largest value
  // The record FIFO answers the request late in the clock, after its room
  // compare, so a refusal and an admission are registered first and reach the
  // counts one clock later. The count and total of this clock are the
  // registers with the previous clock's refusal or admission applied.
  logic [15:0] count_now;
  logic [15:0] total_now;
  logic [15:0] count_step;
  logic        count_step_carry;
  logic [15:0] count_refused;
  logic        count_refused_carry;
  logic [15:0] total_step;
  logic        total_step_carry;
  logic [15:0] total_refused;
  logic        total_refused_carry;

  mbt_prefix_add #(
      .WIDTH(16)
  ) u_count_now_add (
      .a_i    (drop_count_q),
      .b_i    ('0),
      .carry_i(refused_q),
      .sum_o  (count_refused),
      .carry_o(count_refused_carry)
  );

  mbt_prefix_add #(
      .WIDTH(16)
  ) u_total_now_add (
      .a_i    (drop_total_q),
      .b_i    ('0),
      .carry_i(refused_q),
      .sum_o  (total_refused),
      .carry_o(total_refused_carry)
  );

  mbt_prefix_add #(
      .WIDTH(16)
  ) u_count_add (
      .a_i    (drop_count_q),
      .b_i    (16'(place_drops)),
      .carry_i(refused_q),
      .sum_o  (count_step),
      .carry_o(count_step_carry)
  );

  mbt_prefix_add #(
      .WIDTH(16)
  ) u_total_add (
      .a_i    (drop_total_q),
      .b_i    (16'(place_drops)),
      .carry_i(refused_q),
      .sum_o  (total_step),
      .carry_o(total_step_carry)
  );

  // A refusal and an admission never share a clock
  assign count_now = admitted_q ? 16'(admitted_drops_q) :
      (count_refused_carry ? CountMax : count_refused);
  assign total_now = total_refused_carry ? CountMax : total_refused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q           <= '0;
      status_q          <= '0;
      event_valid_q     <= 1'b0;
      status_valid_q    <= 1'b0;
      status_older_q    <= 1'b0;
      build_q           <= BUILD_IDLE;
      writing_event_q   <= 1'b0;
      beat_q            <= '0;
      sequence_q        <= '0;
      header_sequence_q <= '0;
      drop_count_q      <= '0;
      header_drops_q    <= '0;
      drop_total_q      <= '0;
      refused_q         <= 1'b0;
      admitted_q        <= 1'b0;
      admitted_drops_q  <= '0;
      reject_q          <= 1'b0;
      header_reject_q   <= 1'b0;
      drop_pulse_q      <= 1'b0;
    end else begin
      // Capture in the trigger clock
      if (event_fill) begin
        event_q <= '{
            stamp: time_i,
            info: context_now,
            from : event_i.from,
            to: event_i.to,
            cause: event_i.cause
        };
      end
      if (status_fill) begin
        status_q <= '{
            stamp: time_i,
            info: context_now,
            freq: nco_status_i.freq,
            rate: nco_status_i.rate,
            rate_offset: demod_status_i.rate_offset,
            esn0: demod_status_i.esn0_db,
            agc_gain: demod_status_i.agc_gain,
            lock_metric: demod_status_i.lock_metric,
            be_error: demod_status_i.be_error,
            symbol_drops: symbol_drops_i,
            record_drops: total_now,
            flags: {
              demod_status_i.be_alarm,
              demod_status_i.timing_flag,
              demod_status_i.timing_settled,
              demod_status_i.handover_done,
              demod_status_i.fll_converged,
              demod_status_i.carrier_locked
            }
        };
      end
      event_valid_q  <= event_fill || (event_valid_q && !event_free);
      status_valid_q <= status_fill || (status_valid_q && !status_free);
      if (status_fill) begin
        status_older_q <= 1'b0;
      end else if (event_fill) begin
        status_older_q <= 1'b1;
      end

      // Admission
      if (admit_ok_i) begin
        build_q           <= BUILD_WRITE;
        writing_event_q   <= serve_event;
        beat_q            <= '0;
        sequence_q        <= sequence_q + 1'b1;
        header_sequence_q <= sequence_q;
        header_drops_q    <= count_now;
        header_reject_q   <= reject_q;
      end else if (wr_valid_o && wr_ready_i) begin
        beat_q <= beat_q + 1'b1;
        if (wr_last_o) begin
          build_q <= BUILD_IDLE;
        end
      end

      // Drops and the PPS reject flag
      refused_q        <= refused;
      admitted_q       <= admit_ok_i;
      admitted_drops_q <= place_drops;
      if (admitted_q) begin
        drop_count_q <= 16'(admitted_drops_q) + 16'(place_drops);
      end else begin
        drop_count_q <= count_step_carry ? CountMax : count_step;
      end
      drop_total_q <= total_step_carry ? CountMax : total_step;
      drop_pulse_q <= (place_drops != '0) || refused;
      reject_q     <= pps_reject_i || (reject_q && !admit_ok_i);
    end
  end

  // Beats
  logic [63:0] header_word;
  context_t    context_out;

  assign context_out = writing_event_q ? event_q.info : status_q.info;
  assign header_word = {
    writing_event_q ? TLM_PKT_EVENT : TLM_PKT_STATUS,
    10'(writing_event_q ? EventBeats : StatusBeats),
    header_sequence_q,
    context_out.state,
    context_out.modulation,
    context_out.enable,
    context_out.packet_open,
    10'd0,
    header_reject_q,
    1'b0,
    header_drops_q
  };

  function automatic logic [63:0] time_beat(input timestamp_t stamp);
    return {stamp.seconds, stamp.free_running, 1'b0, stamp.ticks};
  endfunction

  always_comb begin
    wr_data_o = header_word;
    unique case (beat_q)
      4'd0: wr_data_o = header_word;
      4'd1: wr_data_o = time_beat(writing_event_q ? event_q.stamp : status_q.stamp);
      4'd2: begin
        if (writing_event_q) begin
          wr_data_o = {52'd0, event_q.cause, 2'b00, event_q.from, event_q.to};
        end else begin
          wr_data_o = 64'(status_q.freq);
        end
      end
      4'd3: wr_data_o = {status_q.rate, status_q.rate_offset};
      4'd4: wr_data_o = {status_q.esn0, status_q.agc_gain, status_q.lock_metric, status_q.be_error};
      default: wr_data_o = {status_q.symbol_drops, status_q.record_drops, 26'd0, status_q.flags};
    endcase
  end

  assign record_drop_o = drop_pulse_q;

  // Checks
  `MBT_ASSERT(admit_when_idle_a, admit_ok_i |-> asking, clk_i, rst_ni)
  `MBT_ASSERT(admitted_not_refused_a, !(admitted_q && refused_q), clk_i, rst_ni)
  `MBT_ASSERT(beat_range_a, wr_valid_o |-> beat_q < (writing_event_q ? EventBeats : StatusBeats),
              clk_i, rst_ni)
  `MBT_ASSERT(writing_slot_a, wr_valid_o |-> (writing_event_q ? event_valid_q : status_valid_q),
              clk_i, rst_ni)
  `MBT_ASSERT(write_hold_a, wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(wr_data_o), clk_i,
              rst_ni)
  `MBT_ASSERT(interval_settled_a, symbol_i && interval_run |-> !borrow_q, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(request_known_a, {admit_req_o, wr_valid_o}, clk_i, rst_ni)
  `MBT_COVER(both_waiting_c, event_valid_q && status_valid_q, clk_i, rst_ni)
  `MBT_COVER(refused_c, refused, clk_i, rst_ni)
  `MBT_COVER(interval_c, interval_end, clk_i, rst_ni)

endmodule
