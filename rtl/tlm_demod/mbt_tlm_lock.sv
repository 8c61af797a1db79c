// Carrier lock detector with thresholds, dwells and hysteresis
//
// The receiver's running average turns the cos(M phi) of each symbol into the
// lock metric. Each new metric is tested once, and the state changes only
// after a dwell of consecutive metrics on the far side of its threshold. A
// clear, a load or a handover restarts the average and takes the confirmation
// away, but only a clear puts the detector out of lock. A lock kept through a
// restart is confirmed again by a full lock dwell on the new average. The lock
// dwell is never shorter than 2^(avg_shift+2) metrics, which covers the
// settling of the average. The slow beats of a narrow Costas loop still
// pulling in can last longer, and the host's lock_dwell has to cover those.
module mbt_tlm_lock
  import mbt_pkg::*;
  import mbt_tlm_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  tlm_lock_cfg_t      cfg_i,
    input  logic               run_i,
    input  logic               clear_i,
    input  logic               restart_i,
    input  logic               update_i,
    input  logic signed [15:0] cos_i,
    output logic signed [15:0] metric_o,
    output logic               locked_o,
    output logic               confirmed_o
);

  `include "mbt_assert.svh"

  localparam int unsigned METRIC_DELAY = 3;

  logic restart;
  logic unused_locked;

  assign restart = clear_i || restart_i;

  mbt_lock_detect u_average (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (restart),
      .update_i       (update_i && run_i),
      .cos_i          (cos_i),
      .avg_shift_i    (cfg_i.avg_shift),
      .lock_thresh_i  (cfg_i.lock_thresh),
      .unlock_thresh_i(cfg_i.unlock_thresh),
      .metric_o       (metric_o),
      .locked_o       (unused_locked)
  );

  logic [3:0] unused_esn0_block;
  assign unused_esn0_block = cfg_i.esn0_block_log2;

  // Dwells
  logic [METRIC_DELAY-1:0] test_q;
  logic [            15:0] lock_count_q;
  logic [            15:0] unlock_count_q;
  logic [            15:0] dwell_floor;
  logic [            15:0] lock_dwell;
  logic [            15:0] unlock_dwell;
  logic                    lock_counting;
  logic                    above_lock;
  logic                    below_unlock;
  logic                    lock_done;
  logic                    unlock_done;

  // The floor 2^(avg_shift+2) is held at 65,535, where the counts stop
  assign dwell_floor   = (cfg_i.avg_shift >= 4'd14) ? 16'hFFFF : 16'd4 << cfg_i.avg_shift;
  assign lock_dwell    = (cfg_i.lock_dwell < dwell_floor) ? dwell_floor : cfg_i.lock_dwell;
  assign unlock_dwell  = (cfg_i.unlock_dwell == '0) ? 16'd1 : cfg_i.unlock_dwell;
  assign lock_counting = !locked_o || !confirmed_o;
  assign above_lock    = metric_o >= $signed(cfg_i.lock_thresh);
  assign below_unlock  = metric_o < $signed(cfg_i.unlock_thresh);
  assign lock_done     = lock_counting && above_lock && lock_count_q + 16'd1 >= lock_dwell;
  assign unlock_done   = locked_o && below_unlock && unlock_count_q + 16'd1 >= unlock_dwell;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_q         <= '0;
      lock_count_q   <= '0;
      unlock_count_q <= '0;
      locked_o       <= 1'b0;
      confirmed_o    <= 1'b0;
    end else if (restart) begin
      // A load or a handover keeps the state, because the sequencer would
      // read a lock dropped there as a lost lock and freeze the loops
      test_q         <= '0;
      lock_count_q   <= '0;
      unlock_count_q <= '0;
      confirmed_o    <= 1'b0;
      if (clear_i) begin
        locked_o <= 1'b0;
      end
    end else begin
      test_q <= {test_q[METRIC_DELAY-2:0], update_i && run_i};
      if (test_q[METRIC_DELAY-1]) begin
        if (lock_done) begin
          lock_count_q   <= '0;
          unlock_count_q <= '0;
          locked_o       <= 1'b1;
          confirmed_o    <= 1'b1;
        end else if (unlock_done) begin
          lock_count_q   <= '0;
          unlock_count_q <= '0;
          locked_o       <= 1'b0;
          confirmed_o    <= 1'b0;
        end else begin
          lock_count_q   <= (lock_counting && above_lock) ? lock_count_q + 16'd1 : '0;
          unlock_count_q <= (locked_o && below_unlock) ? unlock_count_q + 16'd1 : '0;
        end
      end
    end
  end

  `MBT_ASSERT_KNOWN(locked_known_a, locked_o, clk_i, rst_ni)
  `MBT_ASSERT_KNOWN(confirmed_known_a, confirmed_o, clk_i, rst_ni)
  `MBT_ASSERT(change_on_test_a, (locked_o != $past(locked_o)) |-> $past(test_q[METRIC_DELAY-1] || clear_i),
              clk_i, rst_ni)
  `MBT_ASSERT(confirm_on_test_a, (confirmed_o && !$past(confirmed_o)) |-> $past(
              test_q[METRIC_DELAY-1] && !restart), clk_i, rst_ni)
  `MBT_ASSERT(confirmed_locked_a, confirmed_o |-> locked_o, clk_i, rst_ni)
  `MBT_ASSERT(confirm_after_floor_a, (confirmed_o && !$past(confirmed_o)) |-> $past(
              lock_count_q) + 16'd1 >= $past(dwell_floor), clk_i, rst_ni)
  `MBT_ASSERT(unlock_on_clear_a, clear_i |=> !locked_o, clk_i, rst_ni)
  `MBT_ASSERT(keep_on_restart_a, restart_i && !clear_i |=> locked_o == $past(locked_o), clk_i,
              rst_ni)
  `MBT_ASSERT(unconfirm_on_restart_a, restart |=> !confirmed_o, clk_i, rst_ni)
  `MBT_ASSERT(restart_empties_tests_a,
              restart |=> test_q == '0 && lock_count_q == '0 && unlock_count_q == '0, clk_i,
              rst_ni)
  `MBT_ASSERT(update_spacing_a, (update_i && run_i) |-> test_q == '0, clk_i, rst_ni)
  `MBT_COVER(lock_c, !locked_o ##1 locked_o, clk_i, rst_ni)
  `MBT_COVER(unlock_c, locked_o ##1 !locked_o, clk_i, rst_ni)
  `MBT_COVER(confirm_kept_lock_c, locked_o && !confirmed_o ##1 confirmed_o, clk_i, rst_ni)

endmodule
