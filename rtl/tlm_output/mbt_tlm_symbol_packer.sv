// Symbol packets. The first symbol taken while no packet is open opens one,
// latches its modulation and length, and reserves the longest slot in the
// symbol FIFO, or starts a dropped packet that only counts its symbols. Soft
// values are packed into beats that are written into the slot as they fill.
// At close the last beat, the trailer, the time and then the header are
// written, and the header write commits the packet with its true length.
module mbt_tlm_symbol_packer
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
#(
    parameter  int unsigned DEPTH      = 2048,
    parameter  int unsigned PACKET_MIN = PACKET_SYMBOLS_MIN,
    parameter  int unsigned PACKET_MAX = PACKET_SYMBOLS_MAX,
    parameter  int unsigned GAP_W      = 20,
    localparam int unsigned ADDR_W     = $clog2(DEPTH),
    localparam int unsigned BEATS_W    = 10
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            symbol_i,
    input  logic       [        SOFT_W-1:0] soft_re_i,
    input  logic       [        SOFT_W-1:0] soft_im_i,
    input  logic                            sat_re_i,
    input  logic                            sat_im_i,
    input  logic                            disabled_i,
    input  logic                            symbols_off_i,
    input  logic                            left_track_i,
    input  logic                            close_req_i,
    input  tlm_mod_e                        modulation_i,
    input  logic       [PACKET_COUNT_W-1:0] packet_symbols_i,
    input  timestamp_t                      time_i,
    input  logic       [               7:0] flags_i,
    output logic                            busy_o,
    output logic                            drop_o,
    output logic       [              15:0] drop_total_o,
    output logic                            reserve_req_o,
    output logic       [       BEATS_W-1:0] reserve_beats_o,
    input  logic                            reserve_ok_i,
    input  logic       [        ADDR_W-1:0] base_i,
    output logic                            wr_valid_o,
    output logic       [        ADDR_W-1:0] wr_addr_o,
    output logic       [              63:0] wr_data_o,
    output logic                            wr_commit_o,
    output logic       [       BEATS_W-1:0] wr_beats_o,
    input  logic                            wr_ready_i
);

  `include "mbt_assert.svh"

  localparam int unsigned CountW = PACKET_COUNT_W;
  localparam int unsigned DataBeatsW = BEATS_W - 1;
  localparam logic [15:0] DropMax = 16'hFFFF;
  localparam int unsigned SoftSatBit = 2;

  typedef enum logic [2:0] {
    CLOSE_FULL        = 3'd0,
    CLOSE_DISABLED    = 3'd1,
    CLOSE_SYMBOLS_OFF = 3'd2,
    CLOSE_LEFT_TRACK  = 3'd3,
    CLOSE_REQUEST     = 3'd4,
    CLOSE_GAP         = 3'd5
  } close_e;

  typedef enum logic [2:0] {
    STEP_IDLE    = 3'd0,
    STEP_DATA    = 3'd1,
    STEP_TRAILER = 3'd2,
    STEP_TIME    = 3'd3,
    STEP_HEADER  = 3'd4
  } step_e;

  // Packet state
  logic                        open_q;
  logic                        admitted_q;
  logic       [    CountW-1:0] count_q;
  logic       [    CountW-1:0] length_q;
  tlm_mod_e                    mod_q;
  logic       [     GAP_W-1:0] gap_q;
  logic       [           7:0] flags_q;
  logic       [          15:0] sequence_q;
  logic                        admit_q;
  logic       [          15:0] packet_sequence_q;
  logic       [          15:0] drop_count_q;
  logic       [          15:0] packet_drops_q;
  logic       [          15:0] drop_total_q;
  logic                        drop_q;
  logic       [    ADDR_W-1:0] base_q;
  timestamp_t                  time_q;

  // Beat buffer
  logic       [          63:0] beat_q;
  logic       [           3:0] fill_q;
  logic       [DataBeatsW-1:0] data_beats_q;

  // Closing writes
  step_e                       step_q;
  logic       [DataBeatsW-1:0] close_beats_q;
  logic       [          63:0] header_q;
  logic       [          63:0] trailer_q;

  // Write request
  logic                        wr_valid_q;
  logic       [    ADDR_W-1:0] wr_addr_q;
  logic       [          63:0] wr_data_q;
  logic                        wr_commit_q;
  logic       [   BEATS_W-1:0] wr_beats_q;

  logic                        closing;
  logic                        request_free;

  assign closing = (step_q != STEP_IDLE) || (wr_valid_q && wr_commit_q);
  assign request_free = !wr_valid_q || wr_ready_i;

  // Length and slot of a packet opening now
  logic [ CountW-1:0] length_in;
  logic [BEATS_W-1:0] slot_beats;

  always_comb begin
    length_in = packet_symbols_i;
    if (packet_symbols_i < CountW'(PACKET_MIN)) begin
      length_in = CountW'(PACKET_MIN);
    end else if (packet_symbols_i > CountW'(PACKET_MAX)) begin
      length_in = CountW'(PACKET_MAX);
    end
  end

  assign slot_beats = (modulation_i == TLM_QPSK) ?
      BEATS_W'((length_in + CountW'(3)) >> 2) + BEATS_W'(3) :
      BEATS_W'((length_in + CountW'(7)) >> 3) + BEATS_W'(3);

  // Open and admit
  logic opening;
  logic admit;
  logic dropping;

  assign opening = symbol_i && !open_q;
  assign reserve_req_o = opening && !close_req_i && !closing;
  assign reserve_beats_o = slot_beats;
  assign admit = reserve_req_o && reserve_ok_i;
  assign dropping = opening && !admit;

  // This clock's view of the packet
  logic                      active;
  logic                      admitted_now;
  tlm_mod_e                  mod_now;
  logic     [    CountW-1:0] count_now;
  logic     [          15:0] sequence_now;
  logic     [          15:0] drops_now;
  logic     [          63:0] beat_now;
  logic     [           3:0] fill_now;
  logic     [DataBeatsW-1:0] data_beats_now;
  logic     [           7:0] flags_now;
  logic                      soft_sat;

  assign active = open_q || opening;
  assign admitted_now = opening ? admit : admitted_q;
  assign mod_now = opening ? modulation_i : mod_q;
  assign count_now = (opening ? '0 : count_q) + CountW'(symbol_i);
  assign sequence_now = opening ? sequence_q : packet_sequence_q;
  assign drops_now = opening ? drop_count_q : packet_drops_q;
  assign beat_now = opening ? '0 : beat_q;
  assign fill_now = opening ? '0 : fill_q;
  assign data_beats_now = opening ? '0 : data_beats_q;
  assign soft_sat = symbol_i && (sat_re_i || (mod_now == TLM_QPSK && sat_im_i));
  assign flags_now = (opening ? '0 : flags_q) | flags_i | (8'(soft_sat) << SoftSatBit);

  // Place the symbol in the beat, first symbol in the lowest byte
  logic [63:0] beat_next;
  logic [ 3:0] fill_next;
  logic [ 3:0] per_beat;
  logic        beat_full;

  assign per_beat = (mod_now == TLM_QPSK) ? 4'd4 : 4'd8;

  always_comb begin
    beat_next = beat_now;
    fill_next = fill_now;
    if (symbol_i) begin
      if (mod_now == TLM_QPSK) begin
        beat_next[fill_now[1:0]*16+:16] = {soft_im_i, soft_re_i};
      end else begin
        beat_next[fill_now[2:0]*8+:8] = soft_re_i;
      end
      fill_next = fill_now + 1'b1;
    end
  end

  assign beat_full = symbol_i && (fill_next == per_beat);

  // Close
  logic   gap_hit;
  logic   full;
  logic   close;
  close_e reason;

  assign gap_hit = open_q && !symbol_i && (gap_q == '1);

  // Past the open clock the full compare reads registers only
  assign full = symbol_i &&
      (opening ? (length_in == CountW'(1)) : (count_q + CountW'(1) == length_q));
  assign close = active &&
      (full || disabled_i || symbols_off_i || left_track_i || close_req_i || gap_hit);

  always_comb begin
    if (full) begin
      reason = CLOSE_FULL;
    end else if (disabled_i) begin
      reason = CLOSE_DISABLED;
    end else if (symbols_off_i) begin
      reason = CLOSE_SYMBOLS_OFF;
    end else if (left_track_i) begin
      reason = CLOSE_LEFT_TRACK;
    end else if (close_req_i) begin
      reason = CLOSE_REQUEST;
    end else begin
      reason = CLOSE_GAP;
    end
  end

  // Header and trailer of a packet closing now
  logic [DataBeatsW-1:0] close_data_beats;
  logic [   BEATS_W-1:0] close_packet_beats;
  logic [          63:0] header_word;
  logic [          63:0] trailer_word;

  assign close_data_beats = data_beats_now + DataBeatsW'(fill_next != '0);
  assign close_packet_beats = BEATS_W'(close_data_beats) + BEATS_W'(3);
  assign header_word = {
    TLM_PKT_SYMBOL, close_packet_beats, sequence_now, mod_now, count_now, reason, 3'b000, drops_now
  };
  assign trailer_word = {TLM_PKT_SYMBOL, 10'd0, sequence_now, mod_now, count_now, 14'd0, flags_now};

  // Beat written while the packet stays open
  // A beat never fills in the open clock, so the admission of that clock,
  // which the symbol FIFO answers late, is not needed here.
  logic data_write;

  assign data_write = admitted_q && beat_full && !close;

  // Next closing write
  logic               step_write;
  logic  [ADDR_W-1:0] step_addr;
  logic  [      63:0] step_data;
  step_e              step_after;

  assign step_write = (step_q != STEP_IDLE) && request_free;

  // Between closes the address is that of the next data beat. A data beat is
  // only written with no closing write left, so the step alone picks the
  // address and data of the next write, and the late write decision only
  // enables the request register.
  always_comb begin
    step_addr  = base_q;
    step_data  = header_q;
    step_after = STEP_IDLE;
    unique case (step_q)
      STEP_IDLE: begin
        step_addr = base_q + ADDR_W'(2) + ADDR_W'(data_beats_q);
        step_data = beat_next;
      end
      STEP_DATA: begin
        step_addr  = base_q + ADDR_W'(2) + ADDR_W'(data_beats_q);
        step_data  = beat_q;
        step_after = STEP_TRAILER;
      end
      STEP_TRAILER: begin
        step_addr  = base_q + ADDR_W'(2) + ADDR_W'(close_beats_q);
        step_data  = trailer_q;
        step_after = STEP_TIME;
      end
      STEP_TIME: begin
        step_addr  = base_q + ADDR_W'(1);
        step_data  = {time_q.seconds, time_q.free_running, 1'b0, time_q.ticks};
        step_after = STEP_HEADER;
      end
      default: begin
        step_addr  = base_q;
        step_data  = header_q;
        step_after = STEP_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q            <= 1'b0;
      admitted_q        <= 1'b0;
      count_q           <= '0;
      length_q          <= '0;
      mod_q             <= TLM_BPSK;
      gap_q             <= '0;
      flags_q           <= '0;
      sequence_q        <= '0;
      admit_q           <= 1'b0;
      packet_sequence_q <= '0;
      drop_count_q      <= '0;
      packet_drops_q    <= '0;
      drop_total_q      <= '0;
      drop_q            <= 1'b0;
      base_q            <= '0;
      time_q            <= '0;
      beat_q            <= '0;
      fill_q            <= '0;
      data_beats_q      <= '0;
      step_q            <= STEP_IDLE;
      close_beats_q     <= '0;
      header_q          <= '0;
      trailer_q         <= '0;
      wr_valid_q        <= 1'b0;
      wr_addr_q         <= '0;
      wr_data_q         <= '0;
      wr_commit_q       <= 1'b0;
      wr_beats_q        <= '0;
    end else begin
      // Packet
      open_q <= active && !close;
      if (opening) begin
        admitted_q <= admit;
        length_q   <= length_in;
        mod_q      <= modulation_i;
      end
      if (active) begin
        count_q <= count_now;
        flags_q <= flags_now;
        gap_q   <= symbol_i ? '0 : gap_q + 1'b1;
      end

      // Admission and drops
      // The admission is known late, so the sequence number moves on in the
      // next clock, and the packet's own registers are loaded at every open
      // between closing writes. Two admissions are never in consecutive
      // clocks, and the values of a dropped packet are never read.
      drop_q     <= dropping;
      admit_q    <= admit;
      sequence_q <= sequence_q + 16'(admit_q);
      if (opening && !closing) begin
        packet_sequence_q <= sequence_q;
        packet_drops_q    <= drop_count_q;
        base_q            <= base_i;
        time_q            <= time_i;
      end
      if (admit) begin
        drop_count_q <= '0;
      end else if (dropping && drop_count_q != DropMax) begin
        drop_count_q <= drop_count_q + 1'b1;
      end
      if (dropping && drop_total_q != DropMax) begin
        drop_total_q <= drop_total_q + 1'b1;
      end

      // Beat buffer of an admitted packet, also started by a dropped packet
      // between closing writes, where it is not read
      if (symbol_i && (opening ? !closing : admitted_q)) begin
        if (data_write) begin
          beat_q       <= '0;
          fill_q       <= '0;
          data_beats_q <= data_beats_now + 1'b1;
        end else begin
          beat_q       <= beat_next;
          fill_q       <= fill_next;
          data_beats_q <= data_beats_now;
        end
      end

      // Closing writes, whose words are taken at any close while none are pending
      if (admitted_now && close) begin
        step_q <= (fill_next != '0) ? STEP_DATA : STEP_TRAILER;
      end else if (step_write) begin
        step_q <= step_after;
      end
      if (close && !closing) begin
        close_beats_q <= close_data_beats;
        header_q      <= header_word;
        trailer_q     <= trailer_word;
      end

      // Write request, held until granted
      if (data_write || step_write) begin
        wr_valid_q  <= 1'b1;
        wr_addr_q   <= step_addr;
        wr_data_q   <= step_data;
        wr_commit_q <= (step_q == STEP_HEADER);
        wr_beats_q  <= (step_q == STEP_IDLE) ? '0 : BEATS_W'(close_beats_q) + BEATS_W'(3);
      end else if (wr_ready_i) begin
        wr_valid_q <= 1'b0;
      end
    end
  end

  assign busy_o = open_q || closing;
  assign drop_o = drop_q;
  assign drop_total_o = drop_total_q;
  assign wr_valid_o = wr_valid_q;
  assign wr_addr_o = wr_addr_q;
  assign wr_data_o = wr_data_q;
  assign wr_commit_o = wr_commit_q;
  assign wr_beats_o = wr_beats_q;

  // Checks
  `MBT_ASSERT(count_bound_a, open_q |-> count_q < length_q && count_q != '0, clk_i, rst_ni)
  `MBT_ASSERT(length_range_a,
              open_q |-> length_q >= CountW'(PACKET_MIN) && length_q <= CountW'(PACKET_MAX), clk_i,
              rst_ni)
  `MBT_ASSERT(fill_bound_a, admitted_q && open_q |-> fill_q < per_beat, clk_i, rst_ni)
  `MBT_ASSERT(
      placed_count_a,
      admitted_q && open_q |-> count_q == CountW'(data_beats_q) * CountW'(per_beat) + CountW'(fill_q),
      clk_i, rst_ni)
  `MBT_ASSERT(request_free_a, data_write |-> request_free && !closing, clk_i, rst_ni)
  `MBT_ASSERT(close_after_step_a, admitted_now && close |-> !closing, clk_i, rst_ni)
  `MBT_ASSERT(admit_not_closing_a, admit |-> !closing, clk_i, rst_ni)
  `MBT_ASSERT(admit_apart_a, admit |-> !admit_q, clk_i, rst_ni)
  `MBT_ASSERT(data_write_idle_a, data_write |-> step_q == STEP_IDLE, clk_i, rst_ni)
  `MBT_ASSERT(write_hold_a, wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable
                            ({wr_addr_o, wr_data_o, wr_commit_o, wr_beats_o}), clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(busy_known_a, busy_o, clk_i, rst_ni)
  `MBT_COVER(drop_c, dropping, clk_i, rst_ni)
  `MBT_COVER(short_packet_c, admitted_now && close && !full, clk_i, rst_ni)
  `MBT_COVER(full_and_request_c, full && close_req_i && admitted_now, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Life of an open packet and of its closing writes
  localparam longint unsigned LifeMax = longint'(PACKET_MAX) * (longint'(1) << GAP_W);
  localparam int unsigned ClosingMax = 12;

  longint unsigned life_q;
  int unsigned     closing_clocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      life_q           <= '0;
      closing_clocks_q <= '0;
    end else begin
      life_q           <= (open_q && !close) ? life_q + 1 : '0;
      closing_clocks_q <= closing ? closing_clocks_q + 1 : '0;
    end
  end

  `MBT_ASSERT(packet_life_a, life_q < LifeMax, clk_i, rst_ni)
  `MBT_ASSERT(closing_time_a, closing_clocks_q <= ClosingMax, clk_i, rst_ni)
`endif

endmodule
