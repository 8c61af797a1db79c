// Held status for the register file: coherent 64-bit snapshots and the
// results of the last acquisition event
module mbt_status_capture
  import mbt_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               snapshot_nco_i,
    input  logic               snapshot_acq_i,
    input  logic               snapshot_hold_i,
    input  logic               snapshot_time_i,
    input  logic        [31:0] nco_freq_hi_i,
    input  rate_t              nco_rate_i,
    input  acq_status_t        acq_status_i,
    input  logic        [31:0] hold_freq_hi_i,
    input  rate_t              hold_rate_i,
    input  logic        [31:0] time_ticks_i,
    output logic        [31:0] nco_freq_hi_o,
    output logic        [31:0] nco_rate_o,
    output logic        [31:0] acq_freq_lo_o,
    output logic        [31:0] acq_freq_hi_o,
    output logic        [31:0] acq_peak_o,
    output logic        [31:0] acq_metric_o,
    output logic        [31:0] acq_offset_o,
    output logic        [31:0] hold_freq_hi_o,
    output logic        [31:0] hold_rate_o,
    output logic        [31:0] time_ticks_o
);

  `include "mbt_assert.svh"

  freq_t                      acq_freq_q;
  acq_event_e                 event_q;
  logic        [   BIN_W-1:0] peak_bin_q;
  logic signed [        15:0] frac_bin_q;
  log2_t                      peak_log2_q;
  logic        [        15:0] sweep_count_q;
  logic signed [OFFSET_W-1:0] line_offset_q;
  logic                       event_seen;

  // Snapshots taken by a read of the low word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nco_freq_hi_o <= '0;
      nco_rate_o    <= '0;
      acq_freq_hi_o <= '0;
      hold_freq_hi_o <= '0;
      hold_rate_o    <= '0;
      time_ticks_o   <= '0;
    end else begin
      if (snapshot_nco_i) begin
        nco_freq_hi_o <= nco_freq_hi_i;
        nco_rate_o    <= nco_rate_i;
      end
      if (snapshot_acq_i) begin
        acq_freq_hi_o <= acq_freq_q[63:32];
      end
      if (snapshot_hold_i) begin
        hold_freq_hi_o <= hold_freq_hi_i;
        hold_rate_o    <= hold_rate_i;
      end
      if (snapshot_time_i) begin
        time_ticks_o <= time_ticks_i;
      end
    end
  end

  // Acquisition results. The busy and verifying levels are read live by the
  // register file.
  logic unused_levels;
  assign unused_levels = ^{acq_status_i.busy, acq_status_i.verifying};
  assign event_seen = acq_status_i.event_kind != ACQ_EV_NONE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_freq_q    <= '0;
      event_q       <= ACQ_EV_NONE;
      peak_bin_q    <= '0;
      frac_bin_q    <= '0;
      peak_log2_q   <= '0;
      sweep_count_q <= '0;
      line_offset_q <= '0;
    end else if (event_seen) begin
      event_q       <= acq_status_i.event_kind;
      peak_bin_q    <= acq_status_i.peak_bin;
      frac_bin_q    <= acq_status_i.frac_bin;
      peak_log2_q   <= acq_status_i.peak_log2;
      sweep_count_q <= acq_status_i.sweep_count;
      line_offset_q <= acq_status_i.line_offset;
      if (acq_status_i.event_kind == ACQ_EV_VERIFIED) begin
        acq_freq_q <= acq_status_i.freq;
      end
    end
  end

  always_comb begin
    acq_peak_o            = '0;
    acq_peak_o[BIN_W-1:0] = peak_bin_q;
    acq_peak_o[14:12]     = event_q;
    acq_peak_o[31:16]     = frac_bin_q;
  end

  assign acq_freq_lo_o = acq_freq_q[31:0];
  assign acq_metric_o  = {sweep_count_q, peak_log2_q};
  assign acq_offset_o  = 32'(line_offset_q);

  `MBT_ASSERT(event_captured_a, event_seen |=> event_q == $past(acq_status_i.event_kind), clk_i,
              rst_ni)

endmodule
