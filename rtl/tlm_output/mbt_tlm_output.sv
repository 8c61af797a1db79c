// Output unit of the telemetry demodulator. Every input goes through one
// register, symbols are rounded to soft decisions while the controls of their
// clock travel beside them, and the packer fills symbol packets into the
// symbol FIFO. Status and event packets go to the record FIFO, and the stream
// transmitter reads whole packets from the two queues in turn.
module mbt_tlm_output
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
#(
    parameter int unsigned SYMBOL_DEPTH = 2048,
    parameter int unsigned PACKET_MIN   = PACKET_SYMBOLS_MIN,
    parameter int unsigned PACKET_MAX   = PACKET_SYMBOLS_MAX,
    parameter int unsigned GAP_W        = 20
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  tlm_out_cfg_t                      cfg_i,
    input  tlm_mod_e                          modulation_i,
    input  tlm_state_e                        state_i,
    input  logic                              enable_i,
    input  logic                              close_i,
    output logic                              packet_open_o,
    input  tlm_interp_t                       symbol_i,
    input  tlm_event_t                        event_i,
    input  tlm_demod_status_t                 demod_status_i,
    input  nco_status_t                       nco_status_i,
    input  logic                              status_req_i,
    input  logic                              pps_i,
    input  logic              [  TICKS_W-1:0] pps_period_i,
    input  logic              [  TICKS_W-1:0] pps_window_i,
    input  logic                              pps_rearm_i,
    input  logic                              seconds_load_i,
    input  logic              [SECONDS_W-1:0] seconds_i,
    output timestamp_t                        time_o,
    output logic                              pps_accept_o,
    output logic                              pps_reject_o,
    output logic                              pps_missing_o,
    output logic                              symbol_drop_o,
    output logic                              record_drop_o,
    output logic                              soft_sat_o,
    output logic              [         15:0] symbol_level_o,
    output logic              [         15:0] record_level_o,
    output logic                              m_axis_tvalid_o,
    input  logic                              m_axis_tready_i,
    output logic              [         63:0] m_axis_tdata_o,
    output logic                              m_axis_tlast_o
);

  `include "mbt_assert.svh"

  localparam int unsigned BeatsLsb = 50;
  localparam int unsigned BeatsW = 10;
  localparam int unsigned SequenceLsb = 34;
  localparam int unsigned RecordDepth = 128;
  localparam int unsigned SoftLatency = 3;
  localparam int unsigned SymbolAddrW = $clog2(SYMBOL_DEPTH);
  localparam int unsigned SymbolLevelW = SymbolAddrW + 1;
  localparam int unsigned RecordLevelW = $clog2(RecordDepth) + 1;

  // Time
  mbt_timestamp u_timestamp (
      .clk_i,
      .rst_ni,
      .pps_i,
      .period_i(pps_period_i),
      .window_i(pps_window_i),
      .rearm_i (pps_rearm_i),
      .seconds_load_i,
      .seconds_i,
      .time_o,
      .pps_accept_o,
      .pps_reject_o,
      .pps_missing_o
  );

  // Input register
  tlm_out_cfg_t      cfg_q;
  tlm_mod_e          modulation_q;
  tlm_state_e        state_q;
  logic              enable_q;
  logic              close_q;
  tlm_interp_t       symbol_q;
  tlm_event_t        event_q;
  tlm_demod_status_t demod_status_q;
  nco_status_t       nco_status_q;
  logic              status_req_q;
  timestamp_t        time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q          <= '0;
      modulation_q   <= TLM_BPSK;
      state_q        <= TLM_IDLE;
      enable_q       <= 1'b0;
      close_q        <= 1'b0;
      symbol_q       <= '0;
      event_q        <= '0;
      demod_status_q <= '0;
      nco_status_q   <= '0;
      status_req_q   <= 1'b0;
      time_q         <= '0;
    end else begin
      cfg_q          <= cfg_i;
      modulation_q   <= modulation_i;
      state_q        <= state_i;
      enable_q       <= enable_i;
      close_q        <= close_i;
      symbol_q       <= symbol_i;
      event_q        <= event_i;
      demod_status_q <= demod_status_i;
      nco_status_q   <= nco_status_i;
      status_req_q   <= status_req_i;
      time_q         <= time_o;
    end
  end

  // Controls of each clock, delayed with its symbol
  typedef struct packed {
    logic                      take;
    logic                      disabled;
    logic                      symbols_off;
    logic                      left_track;
    logic                      close;
    tlm_mod_e                  modulation;
    logic [PACKET_COUNT_W-1:0] packet_symbols;
    timestamp_t                stamp;
    logic [7:0]                flags;
  } control_t;

  logic     on_time;
  control_t control_in;
  control_t control_out;

  assign on_time = symbol_q.valid && symbol_q.on_time;
  assign control_in = '{
          take: on_time && state_q == TLM_TRACK && enable_q && cfg_q.symbol_enable,
          disabled: !enable_q,
          symbols_off: !cfg_q.symbol_enable,
          left_track: state_q != TLM_TRACK,
          close: close_q,
          modulation: modulation_q,
          packet_symbols: cfg_q.packet_symbols,
          stamp: time_q,
          flags: {
            demod_status_q.loop_sat,
            demod_status_q.timing_sat,
            demod_status_q.sat,
            demod_status_q.be_alarm,
            demod_status_q.timing_flag,
            1'b0,
            demod_status_q.symbol_slip,
            !demod_status_q.carrier_locked
          }
      };

  // Soft decisions
  logic              soft_valid;
  logic [SOFT_W-1:0] soft_re;
  logic [SOFT_W-1:0] soft_im;
  logic              sat_re;
  logic              sat_im;
  logic              soft_sat_q;

  mbt_tlm_soft #(
      .TAG_W($bits(control_t))
  ) u_soft (
      .clk_i,
      .rst_ni,
      .valid_i  (on_time),
      .data_i   (symbol_q.data),
      .shift_i  (cfg_q.soft_shift),
      .tag_i    (control_in),
      .valid_o  (soft_valid),
      .soft_re_o(soft_re),
      .soft_im_o(soft_im),
      .sat_re_o (sat_re),
      .sat_im_o (sat_im),
      .tag_o    (control_out)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_sat_q <= 1'b0;
    end else begin
      soft_sat_q <= soft_valid && (sat_re || (control_out.modulation == TLM_QPSK && sat_im));
    end
  end

  assign soft_sat_o = soft_sat_q;

  // Symbols on their way to the packer that will open or join a packet
  logic [SoftLatency-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= {pending_q[SoftLatency-2:0], control_in.take && !control_in.close};
    end
  end

  // Symbol packets
  logic                    packer_busy;
  logic [            15:0] symbol_drops;
  logic                    reserve_req;
  logic [      BeatsW-1:0] reserve_beats;
  logic                    reserve_ok;
  logic [ SymbolAddrW-1:0] symbol_base;
  logic                    symbol_wr_valid;
  logic [ SymbolAddrW-1:0] symbol_wr_addr;
  logic [            63:0] symbol_wr_data;
  logic                    symbol_wr_commit;
  logic [      BeatsW-1:0] symbol_wr_beats;
  logic                    symbol_wr_ready;
  logic [SymbolLevelW-1:0] symbol_level;

  mbt_tlm_symbol_packer #(
      .DEPTH     (SYMBOL_DEPTH),
      .PACKET_MIN(PACKET_MIN),
      .PACKET_MAX(PACKET_MAX),
      .GAP_W     (GAP_W)
  ) u_packer (
      .clk_i,
      .rst_ni,
      .symbol_i        (soft_valid && control_out.take),
      .soft_re_i       (soft_re),
      .soft_im_i       (soft_im),
      .sat_re_i        (sat_re),
      .sat_im_i        (sat_im),
      .disabled_i      (control_out.disabled),
      .symbols_off_i   (control_out.symbols_off),
      .left_track_i    (control_out.left_track),
      .close_req_i     (control_out.close),
      .modulation_i    (control_out.modulation),
      .packet_symbols_i(control_out.packet_symbols),
      .time_i          (control_out.stamp),
      .flags_i         (control_out.flags),
      .busy_o          (packer_busy),
      .drop_o          (symbol_drop_o),
      .drop_total_o    (symbol_drops),
      .reserve_req_o   (reserve_req),
      .reserve_beats_o (reserve_beats),
      .reserve_ok_i    (reserve_ok),
      .base_i          (symbol_base),
      .wr_valid_o      (symbol_wr_valid),
      .wr_addr_o       (symbol_wr_addr),
      .wr_data_o       (symbol_wr_data),
      .wr_commit_o     (symbol_wr_commit),
      .wr_beats_o      (symbol_wr_beats),
      .wr_ready_i      (symbol_wr_ready)
  );

  assign packet_open_o = packer_busy || (|pending_q) || (control_in.take && !control_in.close);

  logic [1:0]       queue_req;
  logic [1:0]       queue_grant;
  logic [1:0]       queue_valid;
  logic [1:0][63:0] queue_data;

  mbt_tlm_symbol_fifo #(
      .DEPTH  (SYMBOL_DEPTH),
      .BEATS_W(BeatsW)
  ) u_symbol_fifo (
      .clk_i,
      .rst_ni,
      .reserve_req_i  (reserve_req),
      .reserve_beats_i(reserve_beats),
      .reserve_ok_o   (reserve_ok),
      .base_o         (symbol_base),
      .wr_valid_i     (symbol_wr_valid),
      .wr_addr_i      (symbol_wr_addr),
      .wr_data_i      (symbol_wr_data),
      .wr_commit_i    (symbol_wr_commit),
      .wr_beats_i     (symbol_wr_beats),
      .wr_ready_o     (symbol_wr_ready),
      .rd_req_i       (queue_req[0]),
      .rd_grant_o     (queue_grant[0]),
      .rd_valid_o     (queue_valid[0]),
      .rd_data_o      (queue_data[0]),
      .level_o        (symbol_level)
  );

  // Status and event packets
  logic                    admit_req;
  logic [             3:0] admit_beats;
  logic                    admit_ok;
  logic                    record_wr_valid;
  logic [            63:0] record_wr_data;
  logic                    record_wr_last;
  logic                    record_wr_ready;
  logic [RecordLevelW-1:0] record_level;

  mbt_tlm_record_builder u_builder (
      .clk_i,
      .rst_ni,
      .event_enable_i   (cfg_q.event_enable),
      .status_enable_i  (cfg_q.status_enable),
      .status_interval_i(cfg_q.status_interval),
      .event_i          (event_q),
      .status_req_i     (status_req_q),
      .symbol_i         (on_time),
      .state_i          (state_q),
      .modulation_i     (modulation_q),
      .enable_i         (enable_q),
      .packet_open_i    (packet_open_o),
      .demod_status_i   (demod_status_q),
      .nco_status_i     (nco_status_q),
      .symbol_drops_i   (symbol_drops),
      .time_i           (time_q),
      .pps_reject_i     (pps_reject_o),
      .admit_req_o      (admit_req),
      .admit_beats_o    (admit_beats),
      .admit_ok_i       (admit_ok),
      .wr_valid_o       (record_wr_valid),
      .wr_data_o        (record_wr_data),
      .wr_last_o        (record_wr_last),
      .wr_ready_i       (record_wr_ready),
      .record_drop_o
  );

  mbt_record_fifo #(
      .DEPTH(RecordDepth)
  ) u_record_fifo (
      .clk_i,
      .rst_ni,
      .admit_req_i  (admit_req),
      .admit_beats_i(admit_beats),
      .admit_ok_o   (admit_ok),
      .wr_valid_i   (record_wr_valid),
      .wr_data_i    (record_wr_data),
      .wr_last_i    (record_wr_last),
      .wr_ready_o   (record_wr_ready),
      .rd_req_i     (queue_req[1]),
      .rd_grant_o   (queue_grant[1]),
      .rd_valid_o   (queue_valid[1]),
      .rd_data_o    (queue_data[1]),
      .level_o      (record_level)
  );

  // Stream
  logic        tx_req;
  logic        tx_grant;
  logic        tx_valid;
  logic [63:0] tx_data;

  mbt_tlm_queue_arbiter #(
      .BEATS_LSB(BeatsLsb),
      .BEATS_W  (BeatsW)
  ) u_arbiter (
      .clk_i,
      .rst_ni,
      .rd_req_i     (tx_req),
      .rd_grant_o   (tx_grant),
      .rd_valid_o   (tx_valid),
      .rd_data_o    (tx_data),
      .queue_req_o  (queue_req),
      .queue_grant_i(queue_grant),
      .queue_valid_i(queue_valid),
      .queue_data_i (queue_data)
  );

  mbt_axis_tx #(
      .BEATS_LSB     (BeatsLsb),
      .BEATS_W       (BeatsW),
      .SEQUENCE_CHECK(1'b0)
  ) u_tx (
      .clk_i,
      .rst_ni,
      .rd_req_o  (tx_req),
      .rd_grant_i(tx_grant),
      .rd_valid_i(tx_valid),
      .rd_data_i (tx_data),
      .m_axis_tvalid_o,
      .m_axis_tready_i,
      .m_axis_tdata_o,
      .m_axis_tlast_o
  );

  assign symbol_level_o = 16'(symbol_level);
  assign record_level_o = 16'(record_level);

  // Stream handshake
  `MBT_ASSERT(tvalid_hold_a, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o, clk_i, rst_ni)
  `MBT_ASSERT(tdata_stable_a, m_axis_tvalid_o && !m_axis_tready_i |=> $stable({m_axis_tlast_o,
                                                                               m_axis_tdata_o}),
              clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(tvalid_known_a, m_axis_tvalid_o, clk_i, rst_ni)
  `MBT_COVER(open_during_status_c, packet_open_o && status_req_q, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Packets as seen on the stream
  logic              started_q      [2];
  logic [      15:0] sequence_q     [2];
  logic [BeatsW-1:0] beat_index_q;
  logic [BeatsW-1:0] packet_beats_q;
  logic              packet_queue_q;
  logic              first_beat;
  logic              transfer;
  logic [BeatsW-1:0] beats_now;
  logic              queue_now;
  logic [       3:0] type_now;

  assign transfer   = m_axis_tvalid_o && m_axis_tready_i;
  assign first_beat = (beat_index_q == '0);
  assign type_now   = m_axis_tdata_o[63:60];
  assign queue_now  = first_beat ? (type_now != TLM_PKT_SYMBOL) : packet_queue_q;
  assign beats_now  = first_beat ? m_axis_tdata_o[BeatsLsb+:BeatsW] : packet_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q      <= '{default: 1'b0};
      sequence_q     <= '{default: '0};
      beat_index_q   <= '0;
      packet_beats_q <= '0;
      packet_queue_q <= 1'b0;
    end else if (transfer) begin
      beat_index_q <= m_axis_tlast_o ? '0 : beat_index_q + 1'b1;
      if (first_beat) begin
        started_q[queue_now]  <= 1'b1;
        sequence_q[queue_now] <= m_axis_tdata_o[SequenceLsb+:16];
        packet_beats_q        <= beats_now;
        packet_queue_q        <= queue_now;
      end
    end
  end

  `MBT_ASSERT(
      packet_type_a,
      transfer && first_beat |-> type_now inside {TLM_PKT_SYMBOL, TLM_PKT_STATUS, TLM_PKT_EVENT},
      clk_i, rst_ni)
  `MBT_ASSERT(tlast_position_a, transfer |-> m_axis_tlast_o == (beat_index_q + 1'b1 == beats_now),
              clk_i, rst_ni)
  `MBT_ASSERT(
      sequence_order_a,
      transfer && first_beat && started_q[queue_now] |-> m_axis_tdata_o[SequenceLsb+:16] == sequence_q[queue_now] + 1'b1,
      clk_i, rst_ni)

  // Symbols at least 16 clocks apart
  localparam int unsigned SymbolSpacing = 16;

  int unsigned symbol_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      symbol_gap_q <= SymbolSpacing;
    end else if (on_time) begin
      symbol_gap_q <= 1;
    end else if (symbol_gap_q < SymbolSpacing) begin
      symbol_gap_q <= symbol_gap_q + 1;
    end
  end

  `MBT_ASSERT(symbol_spacing_a, on_time |-> symbol_gap_q >= SymbolSpacing, clk_i, rst_ni)

  // A close request is answered within a bound
  localparam int unsigned CloseAnswerMax = 16;

  int unsigned close_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_wait_q <= '0;
    end else begin
      close_wait_q <= (close_i && packet_open_o) ? close_wait_q + 1 : '0;
    end
  end

  `MBT_ASSERT(close_answer_a, close_wait_q <= CloseAnswerMax, clk_i, rst_ni)

  reset_quiet_a :
  assert property (@(posedge clk_i) !rst_ni |-> !m_axis_tvalid_o)
  else $error("assertion reset_quiet_a failed");
`endif

endmodule
