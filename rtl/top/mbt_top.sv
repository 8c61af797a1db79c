// Mashhad-BTR beacon tracking receiver, top level
module mbt_top
  import mbt_pkg::*;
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

    // Records
    output logic        m_axis_tvalid_o,
    input  logic        m_axis_tready_i,
    output logic [63:0] m_axis_tdata_o,
    output logic        m_axis_tlast_o,

    // Time
    input logic pps_i
);

  `include "mbt_assert.svh"

  // A reload makes the first tracking write continue the NCO ramp, so the
  // loop must know how many samples lie between the status it samples and the
  // sample that takes its write. The status is four samples old, the loop
  // writes 27 clocks after it samples it, and the steering adds two clocks
  // before the NCO applies the write on the following sample.
  localparam int unsigned NCO_STATUS_LAG = 4;
  localparam int unsigned TRACK_WRITE_DELAY = 27;
  localparam int unsigned STEER_LATENCY = 2;
  localparam int unsigned TRACK_LOAD_LEAD = NCO_STATUS_LAG + TRACK_WRITE_DELAY + STEER_LATENCY + 1;

  logic                                 rst_n;
  logic                                 pps;

  frontend_cfg_t                        frontend_cfg;
  decim_cfg_t                           decim_cfg;
  track_cfg_t                           track_cfg;
  agc_cfg_t                             agc_cfg;
  acq_cfg_t                             acq_cfg;
  seq_cfg_t                             seq_cfg;
  logic                                 enable;
  logic                                 flush;
  logic                                 restart;

  nco_cmd_t                             host_cmd;
  nco_cmd_t                             acq_cmd;
  nco_cmd_t                             track_cmd;
  nco_cmd_t                             nco_cmd;
  nco_status_t                          nco_status;
  logic                                 steer_clamp;
  logic          [         PHASE_W-1:0] nco_phase;

  lane_sample_t                         lane;
  sat_flags_t                           frontend_sat;
  loop_set_t                            decim_set;
  loop_set_t                            agc_set;
  coh_sum_t                             coh_sum;
  agc_status_t                          agc_status;
  track_status_t                        track_status;
  acq_status_t                          acq_status;

  seq_state_e                           seq_state;
  nco_owner_e                           owner;
  acq_ctrl_t                            acq_ctrl;
  track_ctrl_t                          track_ctrl;
  logic                                 agc_freeze;
  logic                                 agc_reset_gain;
  logic          [RECOVERY_COUNT_W-1:0] recovery_count;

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
  mbt_apb_regs u_regs (
      .clk_i,
      .rst_ni          (rst_n),
      .psel_i,
      .penable_i,
      .pwrite_i,
      .paddr_i,
      .pwdata_i,
      .pstrb_i,
      .pready_o,
      .prdata_o,
      .pslverr_o,
      .loop_strobe_i   (decim_set.valid),
      .seq_state_i     (seq_state),
      .owner_i         (owner),
      .recovery_count_i(recovery_count),
      .nco_status_i    (nco_status),
      .frontend_sat_i  (frontend_sat),
      .decim_flags_i   (decim_set.flags),
      .agc_set_valid_i (agc_set.valid),
      .agc_flags_i     (agc_set.flags),
      .agc_status_i    (agc_status),
      .track_status_i  (track_status),
      .acq_status_i    (acq_status),
      .steer_clamp_i   (steer_clamp),
      .pps_i           (pps),
      .frontend_cfg_o  (frontend_cfg),
      .decim_cfg_o     (decim_cfg),
      .track_cfg_o     (track_cfg),
      .agc_cfg_o       (agc_cfg),
      .acq_cfg_o       (acq_cfg),
      .seq_cfg_o       (seq_cfg),
      .enable_o        (enable),
      .flush_o         (flush),
      .restart_o       (restart),
      .host_cmd_o      (host_cmd)
  );

  mbt_sequencer u_sequencer (
      .clk_i,
      .rst_ni          (rst_n),
      .enable_i        (enable),
      .restart_i       (restart),
      .loop_strobe_i   (decim_set.valid),
      .update_strobe_i (coh_sum.valid),
      .cfg_i           (seq_cfg),
      .acq_event_i     (acq_status.event_kind),
      .fll_converged_i (track_status.fll_converged),
      .pll_locked_i    (track_status.pll_locked),
      .state_o         (seq_state),
      .owner_o         (owner),
      .acq_ctrl_o      (acq_ctrl),
      .track_ctrl_o    (track_ctrl),
      .agc_freeze_o    (agc_freeze),
      .agc_reset_gain_o(agc_reset_gain),
      .recovery_count_o(recovery_count)
  );

  // The holdover unit is not part of this release, so its port is idle
  mbt_nco_steer u_nco_steer (
      .clk_i,
      .rst_ni        (rst_n),
      .owner_i       (owner),
      .host_cmd_i    (host_cmd),
      .acq_cmd_i     (acq_cmd),
      .track_cmd_i   (track_cmd),
      .holdover_cmd_i('0),
      .limit_lo_i    (frontend_cfg.limit_lo),
      .limit_hi_i    (frontend_cfg.limit_hi),
      .nco_cmd_o     (nco_cmd),
      .clamp_o       (steer_clamp)
  );

  // Signal path
  mbt_frontend u_frontend (
      .clk_i,
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .cfg_i       (frontend_cfg),
      .adc_valid_i,
      .adc_data_i,
      .nco_cmd_i   (nco_cmd),
      .nco_status_o(nco_status),
      .nco_phase_o (nco_phase),
      .lane_o      (lane),
      .sat_o       (frontend_sat)
  );

  mbt_decim u_decim (
      .clk_i,
      .rst_ni (rst_n),
      .flush_i(flush),
      .cfg_i  (decim_cfg),
      .lane_i (lane),
      .sat_i  (frontend_sat),
      .set_o  (decim_set)
  );

  mbt_agc u_agc (
      .clk_i,
      .rst_ni      (rst_n),
      .cfg_i       (agc_cfg),
      .freeze_i    (agc_freeze),
      .reset_gain_i(agc_reset_gain),
      .set_i       (decim_set),
      .sum_i       (coh_sum),
      .set_o       (agc_set),
      .status_o    (agc_status)
  );

  mbt_track #(
      .LOAD_LEAD(TRACK_LOAD_LEAD)
  ) u_track (
      .clk_i,
      .rst_ni      (rst_n),
      .cfg_i       (track_cfg),
      .ctrl_i      (track_ctrl),
      .set_i       (agc_set),
      .nco_status_i(nco_status),
      .nco_cmd_o   (track_cmd),
      .sum_o       (coh_sum),
      .status_o    (track_status)
  );

  mbt_acq u_acq (
      .clk_i,
      .rst_ni      (rst_n),
      .cfg_i       (acq_cfg),
      .centre_i    (seq_cfg.nominal),
      .ctrl_i      (acq_ctrl),
      .set_i       (agc_set),
      .nco_status_i(nco_status),
      .nco_cmd_o   (acq_cmd),
      .status_o    (acq_status)
  );

  // The record unit is not part of this release, so the stream stays idle
  assign m_axis_tvalid_o = 1'b0;
  assign m_axis_tdata_o  = '0;
  assign m_axis_tlast_o  = 1'b0;

  // The NCO phase is only observed by testbenches. The protection bits are
  // ignored, and the stream handshake waits for the record unit.
  logic unused_inputs;
  assign unused_inputs = ^{nco_phase, pprot_i, m_axis_tready_i};

  `MBT_ASSERT(stream_idle_a, !m_axis_tvalid_o, clk_i, rst_n)
  `MBT_ASSERT(ready_low_in_reset_a, !rst_n |-> !pready_o, clk_i, rst_ni)

endmodule
