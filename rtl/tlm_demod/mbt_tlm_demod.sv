// Telemetry demodulator from the chain output to the on-time symbols
//
// The AGC, matched filter, band-edge detector and timing loop of the symbol
// sync feed the carrier loops, the lock detector and the Es/N0 estimator. Only
// the on-time interpolants leave, and the carrier loops steer the NCO.
module mbt_tlm_demod
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
#(
    parameter int unsigned LOAD_LEAD = 35
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  tlm_demod_cfg_t    cfg_i,
    input  tlm_loop_ctrl_t    ctrl_i,
    input  logic              settled_i,
    input  tlm_chain_sample_t sample_i,
    input  nco_status_t       nco_status_i,
    output nco_cmd_t          nco_cmd_o,
    output tlm_interp_t       symbol_o,
    output tlm_demod_status_t status_o
);

  `include "mbt_assert.svh"

  // Symbol sync
  tlm_sample_t              agc_sample;
  tlm_sample_t              mf_sample;
  logic signed [LOG2_W-1:0] agc_gain;
  logic                     agc_limit;
  logic                     agc_sat;
  logic                     mf_sat;
  tlm_be_error_t            be_error;
  tlm_interp_t              interp;
  logic                     timing_flag;
  logic                     timing_sat;
  logic signed [      31:0] rate_offset;
  logic                     symbol_slip;

  mbt_tlm_agc u_agc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .cfg_i   (cfg_i.agc),
      .run_i   (ctrl_i.run),
      .hold_i  (ctrl_i.hold),
      .clear_i (ctrl_i.clear),
      .sample_i(sample_i),
      .mf_i    (mf_sample),
      .sample_o(agc_sample),
      .gain_o  (agc_gain),
      .limit_o (agc_limit),
      .sat_o   (agc_sat)
  );

  mbt_tlm_mf u_mf (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .coef_i  (cfg_i.filter.mf_coef),
      .clear_i (ctrl_i.clear),
      .sample_i(agc_sample),
      .sample_o(mf_sample),
      .sat_o   (mf_sat)
  );

  // The band-edge block restarts on a load, so the first error after a sweep
  // step or an owner change is measured from the new NCO frequency
  mbt_tlm_band_edge u_band_edge (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .cfg_i   (cfg_i.filter),
      .clear_i (ctrl_i.clear || ctrl_i.load),
      .sample_i(agc_sample),
      .error_o (be_error)
  );

  mbt_tlm_timing u_timing (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i.timing),
      .run_i        (ctrl_i.run),
      .hold_i       (ctrl_i.hold),
      .clear_i      (ctrl_i.clear),
      .sample_i     (mf_sample),
      .interp_o     (interp),
      .flag_o       (timing_flag),
      .sat_o        (timing_sat),
      .rate_offset_o(rate_offset),
      .slip_o       (symbol_slip)
  );

  // On-time symbols
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      symbol_o <= '0;
    end else begin
      symbol_o.valid <= interp.valid && interp.on_time;
      if (interp.valid && interp.on_time) begin
        symbol_o.on_time <= 1'b1;
        symbol_o.data    <= interp.data;
      end
    end
  end

  // Carrier, lock and Es/N0
  logic               lock_valid;
  logic signed [15:0] lock_cos;
  logic               fll_converged;
  logic               be_alarm;
  logic               handover_done;
  logic               loop_sat;
  freq_t              loop_freq;
  rate_t              loop_rate;
  logic signed [15:0] lock_metric;
  logic               carrier_locked;
  logic               lock_confirmed;
  logic               esn0_valid;
  logic signed [15:0] esn0_db;

  mbt_tlm_carrier #(
      .LOAD_LEAD(LOAD_LEAD)
  ) u_carrier (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i.carrier),
      .ctrl_i         (ctrl_i),
      .symbol_i       (symbol_o),
      .be_error_i     (be_error),
      .nco_status_i   (nco_status_i),
      .nco_cmd_o      (nco_cmd_o),
      .lock_valid_o   (lock_valid),
      .lock_cos_o     (lock_cos),
      .fll_converged_o(fll_converged),
      .be_alarm_o     (be_alarm),
      .handover_done_o(handover_done),
      .loop_sat_o     (loop_sat),
      .loop_freq_o    (loop_freq),
      .loop_rate_o    (loop_rate)
  );

  mbt_tlm_lock u_lock (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i.lock),
      .run_i      (ctrl_i.run),
      .clear_i    (ctrl_i.clear),
      .restart_i  (ctrl_i.load || ctrl_i.handover),
      .update_i   (lock_valid),
      .cos_i      (lock_cos),
      .metric_o   (lock_metric),
      .locked_o   (carrier_locked),
      .confirmed_o(lock_confirmed)
  );

  mbt_tlm_esn0 u_esn0 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .run_i       (ctrl_i.run),
      .clear_i     (ctrl_i.clear),
      .block_log2_i(cfg_i.lock.esn0_block_log2),
      .symbol_i    (symbol_o),
      .valid_o     (esn0_valid),
      .esn0_o      (esn0_db)
  );

  // Status
  logic signed [15:0] be_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      be_error_q <= '0;
    end else if (be_error.valid) begin
      be_error_q <= be_error.error[23:8];
    end
  end

  always_comb begin
    status_o                = '0;
    status_o.agc_gain       = agc_gain;
    status_o.agc_limit      = agc_limit;
    status_o.sat            = agc_sat || mf_sat;
    status_o.be_error       = be_error_q;
    status_o.fll_converged  = fll_converged;
    status_o.be_alarm       = be_alarm;
    status_o.handover_done  = handover_done;
    status_o.timing_settled = settled_i;
    status_o.timing_flag    = timing_flag;
    status_o.timing_sat     = timing_sat;
    status_o.rate_offset    = rate_offset;
    status_o.carrier_locked = carrier_locked;
    status_o.lock_confirmed = lock_confirmed;
    status_o.lock_metric    = lock_metric;
    status_o.loop_sat       = loop_sat;
    status_o.esn0_valid     = esn0_valid;
    status_o.esn0_db        = esn0_db;
    status_o.symbol_slip    = symbol_slip;
    status_o.loop_freq      = loop_freq;
    status_o.loop_rate      = loop_rate;
  end

  `MBT_ASSERT_KNOWN(symbol_valid_known_a, symbol_o.valid, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(cmd_valid_known_a, nco_cmd_o.valid, clk_i, rst_ni)
  `MBT_ASSERT(no_write_in_hold_a, nco_cmd_o.valid |-> !$past(ctrl_i.hold), clk_i, rst_ni)
  `MBT_ASSERT(symbol_on_time_a, symbol_o.valid |-> symbol_o.on_time, clk_i, rst_ni)

endmodule
