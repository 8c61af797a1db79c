// Parallel-prefix adder, sum_o = a_i + b_i + carry_i
//
// Synthesis maps the + operator to a ripple chain, about 55 ps a bit at the
// slow corner, which does not fit 600 MHz past about 20 bits. We write the
// Kogge-Stone carry network out as logic so that the carries take log2(WIDTH)
// levels.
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

  logic [WIDTH-1:0] half;
  logic [WIDTH-1:0] generate_bits;
  logic [WIDTH-1:0] propagate_bits;

  // Group generate and propagate, updated from the top down so that each level
  // reads the level before
  always_comb begin
    half             = a_i ^ b_i;
    generate_bits    = a_i & b_i;
    propagate_bits   = half;
    generate_bits[0] = generate_bits[0] | (half[0] & carry_i);
    for (int distance = 1; distance < WIDTH; distance = distance * 2) begin
      for (int i = WIDTH - 1; i >= distance; i--) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-distance]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-distance];
      end
    end
  end

  assign sum_o   = half ^ {generate_bits[WIDTH-2:0], carry_i};
  assign carry_o = generate_bits[WIDTH-1];

  if (WIDTH < 2) begin : g_bad_width
    $error("mbt_prefix_add needs WIDTH of 2 or more");
  end

endmodule
