// Formal harnesses of the prefix adder and the carry-save tree at one size

// Exact sum of the prefix adder
module mbt_prefix_add_props #(
    parameter int unsigned WIDTH = 24
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [WIDTH-1:0] a_i,
    input logic [WIDTH-1:0] b_i,
    input logic             carry_i
);

  `include "mbt_assert.svh"

  logic [WIDTH-1:0] sum;
  logic             carry;
  logic [  WIDTH:0] expected;

  mbt_prefix_add #(
      .WIDTH(WIDTH)
  ) u_add (
      .a_i,
      .b_i,
      .carry_i,
      .sum_o  (sum),
      .carry_o(carry)
  );

  assign expected = (WIDTH + 1)'(a_i) + (WIDTH + 1)'(b_i) + (WIDTH + 1)'(carry_i);

  always_comb begin
    sum_exact_f : assert ({carry, sum} == expected);
  end

  `MBT_ASSERT(sum_exact_a, {carry, sum} == expected, clk_i, rst_ni)

endmodule

// One full-adder level as the tree builds it, added to a running sum. Both
// statements hold for any running sums, so the tree proof below may assume
// them wherever its words meet this shape.
module mbt_carry_save_step_props #(
    parameter int unsigned WIDTH = 48
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [WIDTH-1:0] sum_a_i,
    input logic [WIDTH-1:0] sum_b_i,
    input logic [WIDTH-1:0] x_i,
    input logic [WIDTH-1:0] y_i,
    input logic [WIDTH-1:0] z_i
);

  `include "mbt_assert.svh"

  logic [WIDTH-1:0] sum;
  logic [WIDTH-1:0] carry;

  assign sum   = x_i ^ y_i ^ z_i;
  assign carry = (x_i & y_i | x_i & z_i | y_i & z_i) << 1;

  always_comb begin
    step_f : assert (sum_a_i != sum_b_i || sum_a_i + sum + carry == sum_b_i + x_i + y_i + z_i);
    pass_f : assert (sum_a_i != sum_b_i || sum_a_i + x_i == sum_b_i + x_i);
  end

  `MBT_ASSERT(step_a, sum_a_i != sum_b_i || sum_a_i + sum + carry == sum_b_i + x_i + y_i + z_i,
              clk_i, rst_ni)
  `MBT_ASSERT(pass_a, sum_a_i != sum_b_i || sum_a_i + x_i == sum_b_i + x_i, clk_i, rst_ni)

endmodule

// The sum and carry words of the tree add up to the total of its rows.
//
// A solver cannot close this in one step beyond a few narrow rows, because
// the tree and a chain of adds share no inner signal. So the harness rebuilds
// the tree's levels and keeps a running sum over the words of every level.
// Each full adder or passed word then links the running sums of two levels
// by an instance of mbt_carry_save_step_props, which is assumed here and
// proved for the same width in its own task.
module mbt_carry_save_tree_props #(
    parameter int unsigned ROWS  = 3,
    parameter int unsigned WIDTH = 32
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [ROWS-1:0][WIDTH-1:0] rows_i
);

  `include "mbt_assert.svh"

  typedef logic [WIDTH-1:0] word_t;

  // Words left after the given number of levels
  function automatic int unsigned words_after(int unsigned levels);
    int unsigned count;
    count = ROWS;
    for (int level = 0; level < levels; level++) begin
      if (count > 2) count = count / 3 * 2 + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels;
    levels = 0;
    while (words_after(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned LEVELS = level_count();

  word_t sum;
  word_t carry;
  word_t words  [LEVELS+1][  ROWS];
  word_t running[LEVELS+1][ROWS+1];

  mbt_carry_save_tree #(
      .ROWS (ROWS),
      .WIDTH(WIDTH)
  ) u_tree (
      .rows_i,
      .sum_o  (sum),
      .carry_o(carry)
  );

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    assign words[0][row] = rows_i[row];
  end

  // Running sum over the words of each level
  for (genvar level = 0; level <= LEVELS; level++) begin : g_running
    localparam int unsigned COUNT = words_after(level);

    assign running[level][0] = '0;
    for (genvar index = 0; index < COUNT; index++) begin : g_word
      assign running[level][index+1] = running[level][index] + words[level][index];
    end
    for (genvar index = COUNT; index < ROWS; index++) begin : g_unused
      assign running[level][index+1] = '0;
      if (level > 0) begin : g_zero
        assign words[level][index] = '0;
      end
    end
  end

  // Levels of full adders, each step tied to the running sums
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = words_after(level);
    localparam int unsigned GROUPS = COUNT / 3;

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      word_t x, y, z;
      assign x = words[level][3*group];
      assign y = words[level][3*group+1];
      assign z = words[level][3*group+2];
      assign words[level+1][2*group] = x ^ y ^ z;
      assign words[level+1][2*group+1] = (x & y | x & z | y & z) << 1;

      always_comb begin
        step_m :
        assume (running[level+1][2*group] != running[level][3*group]
            || running[level+1][2*group+2] == running[level][3*group+3]);
      end
    end

    for (genvar index = 3 * GROUPS; index < COUNT; index++) begin : g_pass
      assign words[level+1][index-GROUPS] = words[level][index];

      always_comb begin
        pass_m :
        assume (running[level+1][index-GROUPS] != running[level][index]
            || running[level+1][index-GROUPS+1] == running[level][index+1]);
      end
    end
  end

  always_comb begin
    tree_exact_f : assert (WIDTH'(sum + carry) == running[0][ROWS]);
  end

  `MBT_ASSERT(tree_exact_a, WIDTH'(sum + carry) == running[0][ROWS], clk_i, rst_ni)

endmodule
