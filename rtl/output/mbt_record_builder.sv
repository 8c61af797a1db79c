// Record assembly. The inputs are registered once, then each trigger
// (sequencer transition, acquisition event, measurement result, status
// request) is caught together with its time and its body beats, and goes into
// a four-entry queue that takes up
// to four triggers per clock. The record at the head asks the FIFO for room,
// is written beat by beat if admitted and dropped whole otherwise, and the drop
// count rides in the header of the next admitted record.
module mbt_record_builder
  import mbt_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic          [            2:0] enable_i,
    input  timestamp_t                      time_i,
    input  logic                            pps_reject_i,
    input  logic                            set_valid_i,
    input  logic          [SET_INDEX_W-1:0] set_index_i,
    input  meas_result_t                    meas_i,
    input  seq_state_e                      seq_state_i,
    input  acq_status_t                     acq_status_i,
    input  logic                            status_req_i,
    input  nco_status_t                     nco_status_i,
    input  agc_status_t                     agc_status_i,
    input  track_status_t                   track_status_i,
    input  cn0_db_t                         cn0_i,
    output logic                            admit_req_o,
    output logic          [            3:0] admit_beats_o,
    input  logic                            admit_ok_i,
    output logic                            wr_valid_o,
    output logic          [           63:0] wr_data_o,
    output logic                            wr_last_o,
    input  logic                            wr_ready_i,
    output logic                            record_drop_o
);

  `include "mbt_assert.svh"

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueW = $clog2(QueueDepth);
  localparam int unsigned Sources = 4;
  localparam int unsigned SetSlots = 4;
  localparam int unsigned SlotW = $clog2(SetSlots);
  localparam int unsigned TagW = SET_INDEX_W - SlotW;
  localparam int unsigned DropW = 16;
  localparam int unsigned MaxDrops = 5;

  // Source order inside one clock
  localparam int unsigned SrcTransition = 0;
  localparam int unsigned SrcAcq = 1;
  localparam int unsigned SrcMeas = 2;
  localparam int unsigned SrcStatus = 3;

  typedef struct packed {
    logic [1:0]  record_type;
    logic [3:0]  beats;
    seq_state_e  state;
    logic        time_late;
    logic        meas_sat;
    sat_flags_t  sat;
    timestamp_t  stamp;
    logic [63:0] body2;
    logic [63:0] body3;
    logic [63:0] body4;
    logic [31:0] body5;        // channel 3 phase and power of a full measurement
  } entry_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    timestamp_t      stamp;
  } set_time_t;

  // Input register
  timestamp_t                      time_q;
  logic                            pps_reject_q;
  logic                            set_valid_q;
  logic          [SET_INDEX_W-1:0] set_index_q;
  meas_result_t                    meas_q;
  seq_state_e                      seq_state_q;
  acq_status_t                     acq_status_q;
  logic          [    Sources-1:0] trigger_q;
  nco_status_t                     nco_status_q;
  agc_status_t                     agc_status_q;
  track_status_t                   track_status_q;
  cn0_db_t                         cn0_q;

  // Set times
  logic       [SetSlots-1:0] set_slot_valid_q;
  set_time_t                 set_slot_q        [   SetSlots];
  set_time_t                 meas_slot;
  logic                      meas_time_hit;

  // Triggers
  seq_state_e                prev_state_q;
  logic       [ Sources-1:0] trigger;
  entry_t                    source_entry      [    Sources];
  logic       [        63:0] meas_channel      [   CHANNELS];
  logic       [         2:0] active_count;

  // Queue
  entry_t                    queue_q           [ QueueDepth];
  logic       [  QueueW-1:0] head_q;
  logic       [  QueueW-1:0] tail_q;
  logic       [         3:0] queue_beats_q     [ QueueDepth];
  logic       [    QueueW:0] count_q;
  logic       [    QueueW:0] free_slots;
  logic       [    QueueW:0] rank              [    Sources];
  logic       [ Sources-1:0] queued;
  logic       [ Sources-1:0] refused;
  logic       [    QueueW:0] queued_count;
  logic                      pop;
  entry_t                    head;
  logic       [         3:0] head_beats_q;
  logic       [         3:0] head_beats_d;
  logic       [         3:0] first_beats;

  // Writer
  logic                      writing_q;
  logic       [         2:0] beat_q;
  logic       [        15:0] sequence_q;
  logic       [   DropW-1:0] drop_count_q;
  logic       [         2:0] drops_q;
  logic                      admitted_q;
  logic                      reject_seen_q;
  logic       [        15:0] header_sequence_q;
  logic       [   DropW-1:0] header_dropped_q;
  logic                      header_reject_q;
  logic                      admitted;
  logic                      refused_admit;
  logic       [         2:0] queue_drops;
  logic       [         2:0] drops_now;
  logic       [   DropW-1:0] drop_sum;
  logic                      drop_carry;
  logic       [   DropW-1:0] drop_count;
  logic       [        63:0] header_beat;
  logic       [        63:0] time_beat;

  // Every input goes through one register, so that no trigger reaches the
  // queue in the clock it leaves another unit. The whole view moves by the
  // same clock, so record contents and order do not change.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_reject_q <= 1'b0;
      set_valid_q  <= 1'b0;
      meas_q       <= '0;
      seq_state_q  <= SEQ_IDLE;
      acq_status_q <= '0;
      trigger_q    <= '0;
    end else begin
      pps_reject_q <= pps_reject_i;
      set_valid_q  <= set_valid_i;
      meas_q       <= meas_i;
      seq_state_q  <= seq_state_i;
      acq_status_q <= acq_status_i;
      trigger_q[SrcTransition] <= enable_i[1] && (seq_state_i != seq_state_q);
      trigger_q[SrcAcq]        <= enable_i[1] && (acq_status_i.event_kind != ACQ_EV_NONE);
      trigger_q[SrcMeas]       <= enable_i[0] && meas_i.valid;
      trigger_q[SrcStatus]     <= enable_i[2] && status_req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    time_q         <= time_i;
    set_index_q    <= set_index_i;
    nco_status_q   <= nco_status_i;
    agc_status_q   <= agc_status_i;
    track_status_q <= track_status_i;
    cn0_q          <= cn0_i;
  end

  // Time of each loop set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_slot_valid_q <= '0;
    end else if (set_valid_q) begin
      set_slot_valid_q[set_index_q[SlotW-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (set_valid_q) begin
      set_slot_q[set_index_q[SlotW-1:0]] <= '{
          tag: set_index_q[SET_INDEX_W-1:SlotW],
          stamp: time_q
      };
    end
  end

  assign meas_slot = set_slot_q[meas_q.last_index[SlotW-1:0]];
  assign meas_time_hit = set_slot_valid_q[meas_q.last_index[SlotW-1:0]]
      && meas_slot.tag == meas_q.last_index[SET_INDEX_W-1:SlotW];

  // Triggers of this clock, decoded in the input register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_state_q <= SEQ_IDLE;
    end else begin
      prev_state_q <= seq_state_q;
    end
  end

  assign trigger = trigger_q;

  // Channel beats of a measurement, packed to the front
  always_comb begin
    meas_channel[0] = '0;
    for (int k = 1; k < CHANNELS; k++) begin
      meas_channel[k] = {2'(k), 30'd0, meas_q.rel_phase[k], meas_q.rel_db[k]};
    end
  end

  assign active_count = 3'(meas_q.active[1]) + 3'(meas_q.active[2]) + 3'(meas_q.active[3]);

  always_comb begin
    entry_t common;
    common = '0;
    common.state = seq_state_q;
    common.stamp = time_q;

    source_entry[SrcTransition] = common;
    source_entry[SrcTransition].record_type = 2'(REC_EVENT);
    source_entry[SrcTransition].beats = 4'd3;
    source_entry[SrcTransition].body2 = {2'd1, 56'd0, prev_state_q, seq_state_q};

    source_entry[SrcAcq] = common;
    source_entry[SrcAcq].record_type = 2'(REC_EVENT);
    source_entry[SrcAcq].beats = 4'd4;
    source_entry[SrcAcq].body2 = {
      2'd2,
      acq_status_q.event_kind,
      acq_status_q.sweep_count,
      acq_status_q.peak_bin,
      1'b0,
      acq_status_q.frac_bin,
      acq_status_q.peak_log2
    };
    source_entry[SrcAcq].body3 = acq_status_q.freq;

    source_entry[SrcMeas] = common;
    source_entry[SrcMeas].record_type = 2'(REC_MEASUREMENT);
    source_entry[SrcMeas].beats = 4'd3 + 4'(active_count);
    source_entry[SrcMeas].time_late = !meas_time_hit;
    source_entry[SrcMeas].meas_sat = meas_q.sat;
    source_entry[SrcMeas].sat = meas_q.flags;
    if (meas_time_hit) begin
      source_entry[SrcMeas].stamp = meas_slot.stamp;
    end
    source_entry[SrcMeas].body2 = {meas_q.active, meas_q.last_index, 28'd0, meas_q.power_db};
    if (meas_q.active[1]) begin
      source_entry[SrcMeas].body3 = meas_channel[1];
      source_entry[SrcMeas].body4 = meas_q.active[2] ? meas_channel[2] : meas_channel[3];
    end else begin
      source_entry[SrcMeas].body3 = meas_q.active[2] ? meas_channel[2] : meas_channel[3];
      source_entry[SrcMeas].body4 = meas_channel[3];
    end
    source_entry[SrcMeas].body5 = meas_channel[3][31:0];

    source_entry[SrcStatus] = common;
    source_entry[SrcStatus].record_type = 2'(REC_STATUS);
    source_entry[SrcStatus].beats = 4'd5;
    source_entry[SrcStatus].body2 = nco_status_q.freq;
    source_entry[SrcStatus].body3 = {nco_status_q.rate, agc_status_q.gain_log2, cn0_q};
    source_entry[SrcStatus].body4 = {
      track_status_q.lock_metric,
      track_status_q.phase_error,
      28'd0,
      agc_status_q.frozen,
      track_status_q.pll_locked,
      track_status_q.handover_done,
      track_status_q.fll_converged
    };
  end

  // Queue entry of each trigger
  assign free_slots = (QueueW + 1)'(QueueDepth) - count_q;

  always_comb begin
    logic [QueueW:0] seen;
    seen = '0;
    for (int s = 0; s < Sources; s++) begin
      rank[s]    = seen;
      queued[s]  = trigger[s] && (seen < free_slots);
      refused[s] = trigger[s] && !queued[s];
      seen       = seen + (QueueW + 1)'(trigger[s]);
    end
  end

  assign queued_count = (QueueW + 1)'(queued[0]) + (QueueW + 1)'(queued[1])
      + (QueueW + 1)'(queued[2]) + (QueueW + 1)'(queued[3]);

  // The beat counts are kept apart as well, for the head register below
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Sources; s++) begin
      if (queued[s]) begin
        queue_q[QueueW'(tail_q+QueueW'(rank[s]))]       <= source_entry[s];
        queue_beats_q[QueueW'(tail_q+QueueW'(rank[s]))] <= source_entry[s].beats;
      end
    end
  end

  assign head = queue_q[head_q];

  // Beats of the head record, kept in a register so that the FIFO's room
  // check starts at a flop and not at the queue read. The next head is an
  // entry already queued, or else the first trigger queued in this clock.
  always_comb begin
    if (trigger[SrcTransition]) begin
      first_beats = source_entry[SrcTransition].beats;
    end else if (trigger[SrcAcq]) begin
      first_beats = source_entry[SrcAcq].beats;
    end else if (trigger[SrcMeas]) begin
      first_beats = source_entry[SrcMeas].beats;
    end else begin
      first_beats = source_entry[SrcStatus].beats;
    end

    if (count_q > (QueueW + 1)'(pop)) begin
      head_beats_d = pop ? queue_beats_q[QueueW'(head_q+QueueW'(1))] : head_beats_q;
    end else begin
      head_beats_d = first_beats;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_beats_q <= '0;
    end else begin
      head_beats_q <= head_beats_d;
    end
  end

  // Admission and writing
  assign admit_req_o = !writing_q && (count_q != '0);
  assign admit_beats_o = head_beats_q;
  assign admitted = admit_req_o && admit_ok_i;
  assign refused_admit = admit_req_o && !admit_ok_i;
  assign wr_valid_o = writing_q;
  assign wr_last_o = writing_q && (4'(beat_q) == head_beats_q - 4'd1);
  assign pop = refused_admit || (wr_valid_o && wr_ready_i && wr_last_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + QueueW'(pop);
      tail_q  <= tail_q + QueueW'(queued_count);
      count_q <= count_q + queued_count - (QueueW + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q <= 1'b0;
      beat_q    <= '0;
    end else if (admitted) begin
      writing_q <= 1'b1;
      beat_q    <= '0;
    end else if (wr_valid_o && wr_ready_i) begin
      writing_q <= !wr_last_o;
      beat_q    <= beat_q + 1'b1;
    end
  end

  // Sequence, drops and the reject flag
  assign queue_drops = 3'(refused[0]) + 3'(refused[1]) + 3'(refused[2]) + 3'(refused[3]);
  assign drops_now   = queue_drops + 3'(refused_admit);

  // The admission result comes late, after the FIFO's room compare, so the
  // drops and the admission of each clock are registered and reach the count
  // one clock later. drop_count holds every drop up to the previous clock,
  // which is the value an admission puts in its header.
  mbt_prefix_add #(
      .WIDTH(DropW)
  ) u_drop_add (
      .a_i    (drop_count_q),
      .b_i    (DropW'(drops_q)),
      .carry_i(1'b0),
      .sum_o  (drop_sum),
      .carry_o(drop_carry)
  );

  // An admission restarts the count from the queue drops of its own clock
  assign drop_count = admitted_q ? DropW'(drops_q) : (drop_carry ? '1 : drop_sum);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequence_q        <= '0;
      drop_count_q      <= '0;
      drops_q           <= '0;
      admitted_q        <= 1'b0;
      reject_seen_q     <= 1'b0;
      header_sequence_q <= '0;
      header_dropped_q  <= '0;
      header_reject_q   <= 1'b0;
      record_drop_o     <= 1'b0;
    end else begin
      drop_count_q  <= drop_count;
      drops_q       <= drops_now;
      admitted_q    <= admitted;
      reject_seen_q <= pps_reject_q || (reject_seen_q && !admitted);
      record_drop_o <= (drops_now != '0);
      if (admitted) begin
        sequence_q        <= sequence_q + 1'b1;
        header_sequence_q <= sequence_q;
        header_dropped_q  <= drop_count;
        header_reject_q   <= reject_seen_q;
      end
    end
  end

  // Beats
  assign header_beat = {
    2'b00,
    head.record_type,
    head.beats,
    header_sequence_q,
    5'd0,
    head.state,
    5'd0,
    header_reject_q,
    head.time_late,
    head.meas_sat,
    head.sat,
    header_dropped_q
  };
  assign time_beat = {head.stamp.seconds, head.stamp.free_running, 1'b0, head.stamp.ticks};

  always_comb begin
    unique case (beat_q)
      3'd0: wr_data_o = header_beat;
      3'd1: wr_data_o = time_beat;
      3'd2: wr_data_o = head.body2;
      3'd3: wr_data_o = head.body3;
      3'd4: wr_data_o = head.body4;
      default: wr_data_o = {2'd3, 30'd0, head.body5};
    endcase
  end

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{
    nco_status_q.clamp_hit,
    nco_status_q.valid_gap,
    agc_status_q.gain_limit,
    track_status_q.integrator_sat,
    track_status_q.loop_rate_valid,
    track_status_q.loop_rate,
    acq_status_q.verifying,
    acq_status_q.busy,
    acq_status_q.line_offset,
    meas_q.active[0],
    meas_q.valid
  };

  // Checks
  function automatic logic [DropW-1:0] count_after(logic [DropW-1:0] count, logic [2:0] drops);
    logic [DropW:0] sum;
    sum = (DropW + 1)'(count) + (DropW + 1)'(drops);
    return sum[DropW] ? '1 : sum[DropW-1:0];
  endfunction

  `MBT_ASSERT(queue_bound_a, count_q <= (QueueW + 1)'(QueueDepth), clk_i, rst_ni)
  `MBT_ASSERT(no_admit_while_writing_a, writing_q |-> !admit_req_o, clk_i, rst_ni)
  `MBT_ASSERT(writing_has_head_a, writing_q |-> count_q != '0, clk_i, rst_ni)
  `MBT_ASSERT(tail_a, tail_q == QueueW'(head_q + QueueW'(count_q)), clk_i, rst_ni)
  `MBT_ASSERT(head_beats_a, count_q != '0 |-> head_beats_q == head.beats, clk_i, rst_ni)
  `MBT_ASSERT(beats_range_a, admit_req_o |-> head.beats >= 4'd3 && head.beats <= 4'd6, clk_i,
              rst_ni)
  `MBT_ASSERT(beat_in_record_a, writing_q |-> 4'(beat_q) < head.beats, clk_i, rst_ni)
  `MBT_ASSERT(write_hold_a, wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(wr_data_o), clk_i,
              rst_ni)
  `MBT_ASSERT(drops_bounded_a, drops_now <= 3'(MaxDrops), clk_i, rst_ni)
  `MBT_ASSERT(drop_counted_a, (|refused) |=> drop_count != '0, clk_i, rst_ni)
  `MBT_ASSERT(refusal_counted_a, refused_admit |=> drop_count != '0, clk_i, rst_ni)
  `MBT_ASSERT(count_restart_a, admitted |=> drop_count == DropW'($past(queue_drops)), clk_i, rst_ni)
  `MBT_ASSERT(count_step_a, !admitted |=> drop_count == count_after($past(drop_count), $past(
              drops_now)), clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(write_known_a, wr_valid_o ? wr_data_o : '0, clk_i, rst_ni)
  `MBT_COVER(burst_c, trigger[SrcTransition] && trigger[SrcAcq], clk_i, rst_ni)
  `MBT_COVER(queue_full_c, |refused, clk_i, rst_ni)

endmodule
