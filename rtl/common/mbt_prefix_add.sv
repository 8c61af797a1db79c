// Parallel-prefix (Kogge-Stone) adder, sum_o = a_i + b_i + carry_i
//
// Synthesis builds a plain add as small as its timing estimate allows, which
// for 24 bits often ends as a ripple chain that misses the clock, and it reads
// a carry-select add back as one add. Written out bit by bit, the carry network
// takes log2(WIDTH) levels of plain logic.
module mbt_prefix_add #(
    parameter int unsigned WIDTH = 24
) (
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    input  logic             carry_i,
    output logic [WIDTH-1:0] sum_o,
    output logic             carry_o
);

  `include "mbt_assert.svh"

  localparam int unsigned LEVELS = $clog2(WIDTH);

  logic [WIDTH-1:0] propagate;
  logic [LEVELS:0][WIDTH-1:0] group_generate;
  logic [LEVELS-1:0][WIDTH-1:0] group_propagate;

  assign propagate = a_i ^ b_i;

  // Bit 0 takes the carry-in into its generate term
  assign group_generate[0] = {
    a_i[WIDTH-1:1] & b_i[WIDTH-1:1], a_i[0] & b_i[0] | propagate[0] & carry_i
  };
  assign group_propagate[0] = propagate;

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned SPAN = 2 ** (level - 1);

    assign group_generate[level][SPAN-1:0] = group_generate[level-1][SPAN-1:0];
    assign group_generate[level][WIDTH-1:SPAN] = group_generate[level-1][WIDTH-1:SPAN]
        | group_propagate[level-1][WIDTH-1:SPAN] & group_generate[level-1][WIDTH-1-SPAN:0];

    if (level < LEVELS) begin : g_propagate
      assign group_propagate[level][SPAN-1:0] = group_propagate[level-1][SPAN-1:0];
      assign group_propagate[level][WIDTH-1:SPAN] = group_propagate[level-1][WIDTH-1:SPAN]
          & group_propagate[level-1][WIDTH-1-SPAN:0];
    end
  end

  assign sum_o   = propagate ^ {group_generate[LEVELS][WIDTH-2:0], carry_i};
  assign carry_o = group_generate[LEVELS][WIDTH-1];

`ifndef SYNTHESIS
`ifndef MBT_ADDERS_PROVED
  // Deferred, so that a settling input does not fire it. The top-level
  // testbench defines MBT_ADDERS_PROVED to drop it, because make formal
  // proves the same sum for every width the design uses.
  sum_exact_a :
  assert final ($isunknown(
      {a_i, b_i, carry_i}
  ) || {carry_o, sum_o} == (WIDTH + 1)'(a_i) + (WIDTH + 1)'(b_i) + (WIDTH + 1)'(carry_i))
  else $error("assertion sum_exact_a failed");
`endif
`endif

endmodule
