// Lock detector on the running average of the normalized in-phase component
module mbt_lock_detect (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  logic               update_i,
    input  logic signed [15:0] cos_i,
    input  logic        [ 3:0] avg_shift_i,
    input  logic signed [15:0] lock_thresh_i,
    input  logic signed [15:0] unlock_thresh_i,
    output logic signed [15:0] metric_o,
    output logic               locked_o
);

  `include "mbt_assert.svh"

  // Average in Q2.22, so the difference below cannot overflow 24 bits
  logic signed [23:0] average_q;
  logic signed [23:0] step;
  logic signed [23:0] next_average;
  logic signed [15:0] next_metric;

  assign step = ($signed({cos_i[15], cos_i, 7'd0}) - average_q) >>> avg_shift_i;
  assign next_average = average_q + step;
  assign next_metric = 16'(next_average >>> 7);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      average_q <= '0;
      locked_o  <= 1'b0;
    end else if (clear_i) begin
      average_q <= '0;
      locked_o  <= 1'b0;
    end else if (update_i) begin
      average_q <= next_average;
      if (!locked_o && next_metric >= lock_thresh_i) begin
        locked_o <= 1'b1;
      end else if (locked_o && next_metric < unlock_thresh_i) begin
        locked_o <= 1'b0;
      end
    end
  end

  assign metric_o = 16'(average_q >>> 7);

  `MBT_ASSERT(average_bounded_a, average_q < 24'sd4194304 && average_q >= -24'sd4194304, clk_i,
              rst_ni)

endmodule
