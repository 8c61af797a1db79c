// Mashhad-BTR telemetry demodulator, top level
module mbt_tlm_top
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ADC samples
    input logic                     adc_valid_i,
    input adc_word_t [CHANNELS-1:0] adc_data_i,

    // APB4
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    // Packets
    output logic        m_axis_tvalid_o,
    input  logic        m_axis_tready_i,
    output logic [63:0] m_axis_tdata_o,
    output logic        m_axis_tlast_o,

    // Time
    input logic pps_i
);

  `include "mbt_assert.svh"

  logic                    rst_n;
  logic                    pps;

  tlm_front_cfg_t          front_cfg;
  tlm_demod_cfg_t          demod_cfg;
  tlm_seq_cfg_t            seq_cfg;
  tlm_out_cfg_t            out_cfg;
  logic                    enable;
  logic                    flush;
  logic                    close;
  logic                    packet_open;

  nco_cmd_t                host_cmd;
  nco_cmd_t                loop_cmd;
  nco_cmd_t                nco_cmd;
  nco_status_t             nco_status;
  logic                    steer_clamp;
  logic      [PHASE_W-1:0] nco_phase;

  lane_sample_t            lane;
  tlm_chain_flags_t        front_sat;
  tlm_chain_sample_t       chain_sample;
  tlm_interp_t             symbol;
  tlm_demod_status_t       demod_status;

  tlm_state_e              state;
  tlm_owner_e              owner;
  tlm_loop_ctrl_t          loop_ctrl;
  tlm_event_t              seq_event;
  tlm_cause_e              cause;
  logic                    settled;
  logic      [        8:0] sweep_index;
  logic                    sweep_start;
  logic                    frame_recentre;
  logic                    lock_lost;

  logic      [  TICKS_W-1:0] pps_period;
  logic      [  TICKS_W-1:0] pps_window;
  logic                      pps_rearm;
  logic                      seconds_load;
  logic      [SECONDS_W-1:0] seconds;
  logic                      status_req;
  timestamp_t                time_now;
  logic                      pps_accept;
  logic                      pps_reject;
  logic                      pps_missing;
  logic                      symbol_drop;
  logic                      record_drop;
  logic                      soft_sat;
  logic      [         15:0] symbol_level;
  logic      [         15:0] record_level;

  // Reset and PPS
  mbt_reset_sync u_reset_sync (
      .clk_i,
      .rst_ni,
      .rst_no(rst_n)
  );

  mbt_sync u_pps_sync (
      .clk_i,
      .rst_ni (rst_n),
      .async_i(pps_i),
      .sync_o (pps)
  );

  // Registers and control
  mbt_tlm_regs u_regs (
      .clk_i,
      .rst_ni           (rst_n),
      .psel_i,
      .penable_i,
      .pwrite_i,
      .paddr_i,
      .pwdata_i,
      .pstrb_i,
      .pready_o,
      .prdata_o,
      .pslverr_o,
      .state_i          (state),
      .owner_i          (owner),
      .cause_i          (cause),
      .settled_i        (settled),
      .sweep_index_i    (sweep_index),
      .lock_lost_i      (lock_lost),
      .nco_status_i     (nco_status),
      .front_sat_i      (front_sat),
      .chain_sample_i   (chain_sample),
      .demod_status_i   (demod_status),
      .symbol_boundary_i(symbol.valid),
      .steer_clamp_i    (steer_clamp),
      .pps_i            (pps),
      .time_i           (time_now),
      .symbol_level_i   (symbol_level),
      .record_level_i   (record_level),
      .soft_sat_i       (soft_sat),
      .pps_reject_i     (pps_reject),
      .pps_missing_i    (pps_missing),
      .symbol_drop_i    (symbol_drop),
      .record_drop_i    (record_drop),
      .packet_open_i    (packet_open),
      .close_o          (close),
      .front_cfg_o      (front_cfg),
      .demod_cfg_o      (demod_cfg),
      .seq_cfg_o        (seq_cfg),
      .out_cfg_o        (out_cfg),
      .enable_o         (enable),
      .flush_o          (flush),
      .host_cmd_o       (host_cmd),
      .pps_period_o     (pps_period),
      .pps_window_o     (pps_window),
      .pps_rearm_o      (pps_rearm),
      .seconds_load_o   (seconds_load),
      .seconds_o        (seconds),
      .status_req_o     (status_req)
  );

  mbt_tlm_sequencer u_sequencer (
      .clk_i,
      .rst_ni          (rst_n),
      .enable_i        (enable),
      .restart_i       (flush),
      .cfg_i           (seq_cfg),
      .symbol_clocks_i (demod_cfg.carrier.symbol_clocks),
      .be_clocks_i     (demod_cfg.carrier.be_clocks),
      .fll_converged_i (demod_status.fll_converged),
      .carrier_locked_i(demod_status.carrier_locked),
      .lock_confirmed_i(demod_status.lock_confirmed),
      .handover_done_i (demod_status.handover_done),
      .be_alarm_i      (demod_status.be_alarm),
      .state_o         (state),
      .owner_o         (owner),
      .ctrl_o          (loop_ctrl),
      .event_o         (seq_event),
      .cause_o         (cause),
      .settled_o       (settled),
      .sweep_index_o   (sweep_index),
      .sweep_start_o   (sweep_start),
      .frame_recentre_o(frame_recentre),
      .lock_lost_o     (lock_lost)
  );

  mbt_tlm_nco_steer u_nco_steer (
      .clk_i,
      .rst_ni       (rst_n),
      .owner_i      (owner),
      .host_cmd_i   (host_cmd),
      .loop_cmd_i   (loop_cmd),
      .limit_lo_i   (front_cfg.limit_lo),
      .limit_hi_i   (front_cfg.limit_hi),
      .advance_i    (adc_valid_i),
      .recentre_i   (frame_recentre),
      .sweep_start_i(sweep_start),
      .sweep_index_i(sweep_index),
      .sweep_step_i (seq_cfg.sweep_step),
      .nco_freq_i   (nco_status.freq),
      .nco_rate_i   (nco_status.rate),
      .nco_cmd_o    (nco_cmd),
      .clamp_o      (steer_clamp)
  );

  // Signal path
  mbt_tlm_frontend u_frontend (
      .clk_i,
      .rst_ni      (rst_n),
      .cfg_i       (front_cfg),
      .flush_i     (flush),
      .adc_valid_i,
      .adc_data_i,
      .nco_cmd_i   (nco_cmd),
      .nco_status_o(nco_status),
      .nco_phase_o (nco_phase),
      .lane_o      (lane),
      .sat_o       (front_sat)
  );

  mbt_tlm_decim u_decim (
      .clk_i,
      .rst_ni  (rst_n),
      .cfg_i   (front_cfg),
      .flush_i (flush),
      .lane_i  (lane),
      .sat_i   (front_sat),
      .sample_o(chain_sample)
  );

  mbt_tlm_demod u_demod (
      .clk_i,
      .rst_ni      (rst_n),
      .cfg_i       (demod_cfg),
      .ctrl_i      (loop_ctrl),
      .settled_i   (settled),
      .sample_i    (chain_sample),
      .nco_status_i(nco_status),
      .nco_cmd_o   (loop_cmd),
      .symbol_o    (symbol),
      .status_o    (demod_status)
  );

  mbt_tlm_output u_output (
      .clk_i,
      .rst_ni          (rst_n),
      .cfg_i           (out_cfg),
      .modulation_i    (demod_cfg.carrier.modulation),
      .state_i         (state),
      .enable_i        (enable),
      .close_i         (close),
      .packet_open_o   (packet_open),
      .symbol_i        (symbol),
      .event_i         (seq_event),
      .demod_status_i  (demod_status),
      .nco_status_i    (nco_status),
      .status_req_i    (status_req),
      .pps_i           (pps),
      .pps_period_i    (pps_period),
      .pps_window_i    (pps_window),
      .pps_rearm_i     (pps_rearm),
      .seconds_load_i  (seconds_load),
      .seconds_i       (seconds),
      .time_o          (time_now),
      .pps_accept_o    (pps_accept),
      .pps_reject_o    (pps_reject),
      .pps_missing_o   (pps_missing),
      .symbol_drop_o   (symbol_drop),
      .record_drop_o   (record_drop),
      .soft_sat_o      (soft_sat),
      .symbol_level_o  (symbol_level),
      .record_level_o  (record_level),
      .m_axis_tvalid_o,
      .m_axis_tready_i,
      .m_axis_tdata_o,
      .m_axis_tlast_o
  );

  // The phase word is for the front end's own mixer, the protection bits are
  // ignored and an accepted PPS edge needs no flag of its own
  logic unused;
  assign unused = ^{nco_phase, pprot_i, pps_accept};

  // -------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------
  // A write already inside the steering when the owner changes still passes,
  // so HOLD is quiet from its third clock on
  `MBT_ASSERT(hold_no_nco_write_a, owner == TLM_OWNER_NONE && $past(owner == TLM_OWNER_NONE) &&
              $past(owner == TLM_OWNER_NONE, 2) |-> !nco_cmd.valid, clk_i, rst_n)
  `MBT_ASSERT(loops_quiet_in_hold_a, loop_ctrl.hold && $past(loop_ctrl.hold) |-> !loop_cmd.valid,
              clk_i, rst_n)
  `MBT_ASSERT(idle_host_owner_a, state == TLM_IDLE |-> owner == TLM_OWNER_HOST, clk_i, rst_n)
  `MBT_ASSERT(no_packet_opens_while_closing_a, close && $past(close) && !$past(packet_open) |->
              !packet_open, clk_i, rst_n)
  `MBT_ASSERT(quiet_stream_in_reset_a, !rst_n |-> !m_axis_tvalid_o, clk_i, 1'b1)
  `MBT_ASSERT(no_ready_in_reset_a, !rst_n |-> !pready_o, clk_i, 1'b1)
  `MBT_ASSERT_KNOWN(event_valid_known_a, seq_event.valid, clk_i, rst_n)

`ifndef SYNTHESIS
  // Raw PPS input seen low at a clock edge since rst_ni rose. The
  // synchronizer samples through the reset, so that is the earliest sample an
  // edge detector can see after the release.
  logic pps_low_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_low_seen_q <= 1'b0;
    end else if (!pps_i) begin
      pps_low_seen_q <= 1'b1;
    end
  end

  `MBT_ASSERT(pps_edge_after_low_a, pps_accept || pps_reject |-> pps_low_seen_q, clk_i, rst_n)
`endif

endmodule
