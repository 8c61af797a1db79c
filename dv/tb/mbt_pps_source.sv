// PPS source with jitter, late edges, glitches and removal
module mbt_pps_source (
    input  logic clk_i,
    output logic pps_o
);

  // Settings, in clocks unless named otherwise
  bit enabled = 1'b0;
  int unsigned period = 600_000;
  int unsigned width = 100;
  int unsigned jitter = 0;
  // Edges move this far after the clock edge, since the input is asynchronous.
  int unsigned skew_ps = 300;

  // Record of true rising edges, as clock counts
  longint unsigned edges[$];
  longint unsigned cycle = 0;

  longint unsigned next_nominal = 0;
  longint unsigned next_edge = 0;
  int unsigned high_left = 0;

  initial pps_o = 1'b0;

  task automatic start(input int unsigned period_clocks, input int unsigned width_clocks = 100,
                       input int unsigned first_after = 0);
    period = period_clocks;
    width = (width_clocks == 0) ? 1 : width_clocks;
    next_nominal = cycle + 64'((first_after == 0) ? period_clocks : first_after);
    next_edge = next_nominal;
    enabled = 1'b1;
  endtask

  task automatic remove();
    enabled = 1'b0;
  endtask

  // Holds pps_o at a level, with the pulses off, until start() or drop()
  task automatic hold(input bit level);
    enabled = 1'b0;
    high_left = 0;
    if (level && !pps_o) edges.push_back(cycle);
    pps_o = level;
  endtask

  task automatic drop();
    hold(1'b0);
  endtask

  // Next edge one clock late, later edges back on the grid
  task automatic late_edge();
    next_edge = next_edge + 1;
  endtask

  // Extra pulse of width_ps picoseconds, after_clocks from now
  task automatic glitch(input int unsigned after_clocks, input int unsigned width_ps);
    fork
      begin
        repeat (after_clocks) @(posedge clk_i);
        #(skew_ps * 1ps);
        edges.push_back(cycle);
        pps_o = 1'b1;
        #(width_ps * 1ps);
        pps_o = 1'b0;
      end
    join_none
  endtask

  function automatic longint unsigned draw_jitter(input longint unsigned nominal);
    if (jitter == 0) return nominal;
    return nominal + 64'($urandom_range(2 * jitter, 0)) - 64'(jitter);
  endfunction

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (high_left != 0) begin
      high_left = high_left - 1;
      if (high_left == 0) #(skew_ps * 1ps) pps_o = 1'b0;
    end else if (enabled && cycle >= next_edge) begin
      edges.push_back(cycle);
      next_nominal = next_nominal + 64'(period);
      next_edge = draw_jitter(next_nominal);
      high_left = width;
      #(skew_ps * 1ps) pps_o = 1'b1;
    end
  end

endmodule
