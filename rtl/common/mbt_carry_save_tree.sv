// Wallace reduction of ROWS words to a sum word and a carry word. Each level
// of full adders turns three words into two, so the depth grows with the log
// of ROWS and no carry runs along a word. The two outputs add up to the total
// of the rows modulo 2^WIDTH.
module mbt_carry_save_tree #(
    parameter int unsigned ROWS  = 3,
    parameter int unsigned WIDTH = 32
) (
    input  logic [ ROWS-1:0][WIDTH-1:0] rows_i,
    output logic [WIDTH-1:0]            sum_o,
    output logic [WIDTH-1:0]            carry_o
);

  `include "mbt_assert.svh"

  typedef logic [WIDTH-1:0] word_t;
  typedef word_t [ROWS-1:0] rows_t;
  typedef word_t [1:0] pair_t;

  // Three words into two per level, until two are left
  function automatic pair_t reduce(rows_t in_rows);
    rows_t work;
    rows_t next;
    int    count;
    int    taken;
    int    index;
    work  = in_rows;
    count = ROWS;
    for (int level = 0; level < ROWS; level++) begin
      if (count > 2) begin
        taken = 0;
        index = 0;
        next  = '0;
        for (int group = 0; group < (ROWS + 2) / 3; group++) begin
          if (index + 2 < count) begin
            next[taken] = work[index] ^ work[index+1] ^ work[index+2];
            next[taken+1] = (work[index] & work[index+1] | work[index] & work[index+2]
                | work[index+1] & work[index+2]) << 1;
            taken += 2;
            index += 3;
          end
        end
        for (int rest = 0; rest < 2; rest++) begin
          if (index < count) begin
            next[taken] = work[index];
            taken += 1;
            index += 1;
          end
        end
        work  = next;
        count = taken;
      end
    end
    return {work[1], work[0]};
  endfunction

  pair_t reduced;

  assign reduced = reduce(rows_i);
  assign sum_o   = reduced[0];
  assign carry_o = reduced[1];

`ifndef SYNTHESIS
  function automatic word_t total(rows_t in_rows);
    word_t result;
    result = '0;
    for (int row = 0; row < ROWS; row++) begin
      result += in_rows[row];
    end
    return result;
  endfunction

  if (ROWS < 2) begin : g_rows_check
    $error("mbt_carry_save_tree: ROWS must be 2 or more");
  end

`ifndef MBT_ADDERS_PROVED
  // The top-level testbench defines MBT_ADDERS_PROVED to drop this check,
  // because make formal proves it for every size the design uses
  always_comb begin
    if (!$isunknown(rows_i)) begin
      tree_exact_a :
      assert final (word_t'(sum_o + carry_o) == total(rows_i))
      else $error("assertion %s failed", "tree_exact_a");
    end
  end
`endif
`endif

endmodule
