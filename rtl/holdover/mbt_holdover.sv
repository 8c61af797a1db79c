// Holdover: frequency and rate estimate, loss and recovery, open-loop NCO load
//
// The interval sums and the tracker learn the carrier frequency and rate while
// the PLL lock has held for its dwell. Here we count C/N0 results against the
// loss and recovery thresholds when a loop or the holdover unit owned the NCO
// on every tick of the result's interval, take the seed from VERIFY, and arm the one NCO load of each HOLDOVER visit.
module mbt_holdover
  import mbt_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  holdover_cfg_t    cfg_i,
    input  freq_t            limit_lo_i,
    input  freq_t            limit_hi_i,
    input  logic             third_order_i,
    input  cn0_status_t      cn0_i,
    input  nco_status_t      nco_status_i,
    input  rate_t            loop_rate_i,
    input  logic             loop_rate_valid_i,
    input  nco_owner_e       owner_i,
    input  logic             locked_i,
    input  logic             seed_i,
    input  logic             hold_i,
    output nco_cmd_t         nco_cmd_o,
    output holdover_status_t status_o
);

  `include "mbt_assert.svh"

  typedef logic [TIME_W-1:0] label_t;

  // Seed arming
  logic seed_armed_q;
  logic seed_take;

  assign seed_take = cn0_i.tick && (seed_armed_q || seed_i);

  // Interval sums
  label_t                           tau;
  logic                             interval_end;
  label_t                           tau_last;
  logic   [CN0_INTERVAL_LOG2_W-1:0] interval;
  logic   [                   19:0] decim;
  logic   [                   95:0] freq_sum;
  logic                             interval_locked;
  logic                             interval_owned;
  rate_t                            interval_loop_rate;
  logic                             owned;

  assign owned = owner_i == OWNER_TRACK || owner_i == OWNER_HOLDOVER;

  mbt_holdover_sums u_sums (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .loop_decim_i     (cfg_i.loop_decim),
      .cn0_i            (cn0_i),
      .nco_freq_i       (nco_status_i.freq),
      .locked_i         (locked_i),
      .owned_i          (owned),
      .seed_take_i      (seed_take),
      .loop_rate_i      (loop_rate_i),
      .loop_rate_valid_i(loop_rate_valid_i),
      .tau_o            (tau),
      .end_o            (interval_end),
      .tau_last_o       (tau_last),
      .interval_o       (interval),
      .decim_o          (decim),
      .freq_sum_o       (freq_sum),
      .locked_o         (interval_locked),
      .owned_o          (interval_owned),
      .loop_rate_o      (interval_loop_rate)
  );

  // C/N0 counts
  cn0_db_t        cn0_q;
  logic           cn0_bad_q;
  logic    [ 7:0] below_q;
  logic    [ 7:0] above_q;
  logic    [15:0] held_q;
  logic           below;
  logic           above;
  logic           counting;

  assign below    = cn0_i.no_signal || cn0_i.cn0 < cfg_i.loss_thresh;
  assign above    = !cn0_i.no_signal && cn0_i.cn0 >= cfg_i.recovery_thresh;
  // The sums hold the owner flag of the result's interval until the tracker
  // has taken the result, so it is valid in the result's clock.
  assign counting = owned && interval_owned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cn0_q     <= '0;
      cn0_bad_q <= 1'b1;
      below_q   <= '0;
      above_q   <= '0;
      held_q    <= '0;
    end else begin
      if (cn0_i.valid) begin
        cn0_q     <= cn0_i.cn0;
        cn0_bad_q <= cn0_i.no_signal || cn0_i.cn0 < cfg_i.qualify_thresh;
      end

      // A search at low C/N0 must not leave a loss behind for the new line
      if (seed_i) begin
        below_q <= '0;
        above_q <= '0;
      end else if (cn0_i.valid && counting) begin
        below_q <= below ? ((below_q == 8'hff) ? below_q : below_q + 1'b1) : '0;
        above_q <= above ? ((above_q == 8'hff) ? above_q : above_q + 1'b1) : '0;
      end

      if (!hold_i) begin
        held_q <= '0;
      end else if (cn0_i.valid && held_q != 16'hffff) begin
        held_q <= held_q + 1'b1;
      end
    end
  end

  // Seed capture and load arming
  logic   seed_pending_q;
  logic   seed_done;
  freq_t  seed_freq_q;
  rate_t  seed_rate_q;
  label_t seed_tau_q;
  logic   hold_q;
  logic   load_armed_q;
  logic   load_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_armed_q   <= 1'b0;
      seed_pending_q <= 1'b0;
      hold_q         <= 1'b0;
      load_armed_q   <= 1'b0;
    end else begin
      if (seed_take) begin
        seed_armed_q   <= 1'b0;
        seed_pending_q <= 1'b1;
      end else begin
        if (seed_i) begin
          seed_armed_q <= 1'b1;
        end
        if (seed_done) begin
          seed_pending_q <= 1'b0;
        end
      end

      hold_q <= hold_i;
      if (!hold_i || load_start) begin
        load_armed_q <= 1'b0;
      end else if (!hold_q) begin
        load_armed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (seed_take) begin
      seed_freq_q <= nco_status_i.freq;
      seed_rate_q <= nco_status_i.rate;
      seed_tau_q  <= tau;
    end
  end

  // Tracker and NCO load
  logic loaded;

  mbt_holdover_tracker u_tracker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .limit_lo_i    (limit_lo_i),
      .limit_hi_i    (limit_hi_i),
      .third_order_i (third_order_i),
      .hold_i        (hold_i),
      .tick_i        (cn0_i.tick),
      .tau_i         (tau),
      .end_i         (interval_end),
      .tau_last_i    (tau_last),
      .interval_i    (interval),
      .decim_i       (decim),
      .freq_sum_i    (freq_sum),
      .locked_i      (interval_locked),
      .loop_rate_i   (interval_loop_rate),
      .cn0_valid_i   (cn0_i.valid),
      .cn0_bad_i     (cn0_bad_q),
      .seed_pending_i(seed_pending_q),
      .seed_freq_i   (seed_freq_q),
      .seed_rate_i   (seed_rate_q),
      .seed_tau_i    (seed_tau_q),
      .seed_done_o   (seed_done),
      .load_armed_i  (load_armed_q),
      .load_start_o  (load_start),
      .nco_cmd_o     (nco_cmd_o),
      .freq_o        (status_o.freq),
      .rate_o        (status_o.rate),
      .fresh_o       (status_o.fresh),
      .seeded_o      (status_o.seeded),
      .updated_o     (status_o.updated),
      .qualified_o   (status_o.qualified),
      .sat_o         (status_o.sat),
      .loaded_o      (loaded)
  );

  // Status
  assign status_o.low       = below_q != '0;
  assign status_o.loss      = below_q >= cfg_i.loss_count;
  assign status_o.recovered = above_q >= cfg_i.recovery_count;
  assign status_o.timeout   = hold_i && held_q >= cfg_i.timeout;
  assign status_o.loaded    = loaded;
  assign status_o.cn0       = cn0_q;

  logic unused;
  assign unused = ^{nco_status_i.clamp_hit, nco_status_i.valid_gap, cn0_i.sat};

  `MBT_ASSERT(counts_hold_a, cn0_i.valid && !counting && !seed_i |=> $stable(below_q) && $stable
                             (above_q), clk_i, rst_ni)
  `MBT_ASSERT(counts_need_owned_interval_a, cn0_i.valid && !interval_owned && !seed_i |=> $stable
                                            (below_q) && $stable(above_q), clk_i, rst_ni)
  `MBT_ASSERT(counts_clear_on_seed_a, seed_i |=> below_q == '0 && above_q == '0, clk_i, rst_ni)
  `MBT_ASSERT(no_load_outside_hold_a, !hold_i |-> !nco_cmd_o.valid, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(status_known_a, {status_o.loss, status_o.recovered, status_o.timeout}, clk_i,
                    rst_ni)

endmodule
