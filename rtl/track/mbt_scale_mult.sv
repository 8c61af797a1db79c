// Exact product of two 33-bit operands with a signed power-of-two scale
//
// The four 17 x 17 limb products go through one multiplier in turn, each
// formed from four 9 x 9 pieces of two half pieces each, and a chunked
// accumulator takes the outer and middle pieces of each limb product as two
// addends, so the product is exact before the final shift. The result is floor(a * b * 2^shift), and
// the latency is fixed.
module mbt_scale_mult #(
    parameter int unsigned OP_W  = 33,
    parameter int unsigned OUT_W = 72
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    start_i,
    input  logic signed [ OP_W-1:0] a_i,
    input  logic signed [ OP_W-1:0] b_i,
    input  logic signed [      6:0] shift_i,
    output logic                    done_o,
    output logic signed [OUT_W-1:0] product_o,
    output logic signed [OUT_W-1:0] result_o
);

  `include "mbt_assert.svh"

  localparam int unsigned LIMB_W = 16;
  localparam int unsigned MUL_W = LIMB_W + 1;
  localparam int unsigned LAST_STEP = 12;
  localparam int unsigned LOW_W = 8;
  localparam int unsigned HIGH_W = MUL_W - LOW_W;
  localparam int unsigned PIECE_W = 2 * HIGH_W;
  localparam int unsigned CHUNK_W = 18;
  localparam int unsigned CHUNKS = OUT_W / CHUNK_W;

  // The last limb product reaches the accumulator at step 6, and the carries
  // need CHUNKS - 1 more clocks before the sum is read at step LAST_STEP - 2
  if (CHUNKS * CHUNK_W != OUT_W || CHUNKS > 4) begin : g_width_check
    $error("mbt_scale_mult: OUT_W must be 18, 36, 54 or 72");
  end

  // Operand capture
  logic signed [OP_W-1:0] a_q;
  logic signed [OP_W-1:0] b_q;
  logic signed [     6:0] shift_q;
  logic        [     3:0] step_q;
  logic                   busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      step_q <= '0;
    end else if (busy_q) begin
      step_q <= step_q + 4'd1;
      if (step_q == 4'(LAST_STEP)) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      a_q     <= a_i;
      b_q     <= b_i;
      shift_q <= shift_i;
    end
  end

  // Limb feed, from the start clock to step 2
  // The first limb pair is taken straight from the operand inputs in the
  // start clock, because the pieces need one more stage than the feed had and
  // the latency must not change.
  logic       feed;
  logic [1:0] pair;
  logic [1:0] weight_q;
  logic [2:0] token_q;
  logic [2:0] first_q;

  assign feed = start_i || (busy_q && step_q < 4'd3);
  assign pair = start_i ? 2'd0 : step_q[1:0] + 2'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
      first_q <= '0;
    end else begin
      token_q <= {token_q[1:0], feed};
      first_q <= {first_q[1:0], start_i};
    end
  end

  // Every half piece takes its own copy of the operand halves, so that no
  // operand flop drives two arrays. The second operand of a piece is split
  // in nibbles, and each nibble feeds one array only.
  logic signed [MUL_W-1:0] limb_a;
  logic signed [MUL_W-1:0] limb_b;
  logic signed [MUL_W-1:0] first_a;
  logic signed [MUL_W-1:0] first_b;
  logic signed [MUL_W-1:0] next_a;
  logic signed [MUL_W-1:0] next_b;
  (* keep *) logic [3:0][LOW_W-1:0] a_low_q;
  (* keep *) logic [1:0][LOW_W-1:0] b_low_q;
  (* keep *) logic [3:0][HIGH_W-1:0] a_high_q;
  (* keep *) logic [1:0][HIGH_W-1:0] b_high_q;

  assign first_a = $signed({1'b0, a_i[LIMB_W-1:0]});
  assign first_b = $signed({1'b0, b_i[LIMB_W-1:0]});
  assign next_a  = pair[1] ? MUL_W'(a_q[OP_W-1:LIMB_W]) : $signed({1'b0, a_q[LIMB_W-1:0]});
  assign next_b  = pair[0] ? MUL_W'(b_q[OP_W-1:LIMB_W]) : $signed({1'b0, b_q[LIMB_W-1:0]});
  assign limb_a  = start_i ? first_a : next_a;
  assign limb_b  = start_i ? first_b : next_b;

  always_ff @(posedge clk_i) begin
    a_low_q  <= {4{limb_a[LOW_W-1:0]}};
    b_low_q  <= {2{limb_b[LOW_W-1:0]}};
    a_high_q <= {4{limb_a[MUL_W-1:LOW_W]}};
    b_high_q <= {2{limb_b[MUL_W-1:LOW_W]}};
    weight_q <= 2'(pair[1]) + 2'(pair[0]);
  end

  // Half pieces, by the low and high nibble of the second operand
  localparam int unsigned NIBBLE_W = 4;

  logic        [LOW_W+NIBBLE_W-1:0] half_ll_lo_q;
  logic        [LOW_W+NIBBLE_W-1:0] half_ll_hi_q;
  logic        [LOW_W+NIBBLE_W-1:0] half_lh_lo_q;
  logic signed [       PIECE_W-1:0] half_lh_hi_q;
  logic signed [       PIECE_W-1:0] half_hl_lo_q;
  logic signed [       PIECE_W-1:0] half_hl_hi_q;
  logic signed [       PIECE_W-1:0] half_hh_lo_q;
  logic signed [       PIECE_W-1:0] half_hh_hi_q;
  logic        [               1:0] weight_h_q;

  always_ff @(posedge clk_i) begin
    half_ll_lo_q <= a_low_q[0] * b_low_q[0][NIBBLE_W-1:0];
    half_ll_hi_q <= a_low_q[1] * b_low_q[0][LOW_W-1:NIBBLE_W];
    half_lh_lo_q <= a_low_q[2] * b_high_q[0][NIBBLE_W-1:0];
    half_lh_hi_q <= PIECE_W'($signed({1'b0, a_low_q[3]}) * $signed(b_high_q[0][HIGH_W-1:NIBBLE_W]));
    half_hl_lo_q <= PIECE_W'($signed(a_high_q[0]) * $signed({1'b0, b_low_q[1][NIBBLE_W-1:0]}));
    half_hl_hi_q <= PIECE_W'($signed(a_high_q[1]) * $signed({1'b0, b_low_q[1][LOW_W-1:NIBBLE_W]}));
    half_hh_lo_q <= PIECE_W'($signed(a_high_q[2]) * $signed({1'b0, b_high_q[1][NIBBLE_W-1:0]}));
    half_hh_hi_q <= PIECE_W'($signed(a_high_q[3]) * $signed(b_high_q[1][HIGH_W-1:NIBBLE_W]));
    weight_h_q <= weight_q;
  end

  // Pieces: low 8 bits unsigned, high 9 bits signed
  logic        [2*LOW_W-1:0] piece_ll_q;
  logic signed [PIECE_W-1:0] piece_lh_q;
  logic signed [PIECE_W-1:0] piece_hl_q;
  logic signed [PIECE_W-1:0] piece_hh_q;
  logic        [        1:0] weight_p_q;

  always_ff @(posedge clk_i) begin
    piece_ll_q <= (2 * LOW_W)'(half_ll_lo_q) + ((2 * LOW_W)'(half_ll_hi_q) << NIBBLE_W);
    piece_lh_q <= $signed(PIECE_W'(half_lh_lo_q)) + (half_lh_hi_q <<< NIBBLE_W);
    piece_hl_q <= half_hl_lo_q + (half_hl_hi_q <<< NIBBLE_W);
    piece_hh_q <= half_hh_lo_q + (half_hh_hi_q <<< NIBBLE_W);
    weight_p_q <= weight_h_q;
  end

  // Aligned addends, zero between limb products
  logic signed [PIECE_W:0] middle;
  logic signed [OUT_W-1:0] outer_q;
  logic signed [OUT_W-1:0] middle_q;

  // The middle sum is a prefix add, because the plain add in front of the
  // shift missed the clock with margin
  logic unused_middle_carry;

  mbt_prefix_add #(
      .WIDTH(PIECE_W + 1)
  ) u_middle_add (
      .a_i    ((PIECE_W + 1)'(piece_lh_q)),
      .b_i    ((PIECE_W + 1)'(piece_hl_q)),
      .carry_i(1'b0),
      .sum_o  (middle),
      .carry_o(unused_middle_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outer_q  <= '0;
      middle_q <= '0;
    end else if (token_q[2]) begin
      outer_q  <= OUT_W'($signed({piece_hh_q, piece_ll_q})) <<< (LIMB_W * weight_p_q);
      middle_q <= OUT_W'(middle) <<< (LOW_W + LIMB_W * weight_p_q);
    end else begin
      outer_q  <= '0;
      middle_q <= '0;
    end
  end

  // Accumulate both addends in 18-bit chunks with registered carries
  // A chunk adds two addends, so its carry out can be up to 3. Every chunk
  // has its own copy of the clear, so that one flop does not drive them all.
  logic [CHUNKS-1:0][CHUNK_W-1:0] chunk_q;
  logic [CHUNKS-1:0][        1:0] carry_q;
  (* keep *)logic [CHUNKS-1:0]              clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else begin
      clear_q <= {CHUNKS{first_q[2]}};
    end
  end

  // Each chunk compresses its four addends to two with carry-save rows and
  // ends in one prefix add, because the plain three-operand add misses the
  // clock.
  localparam int unsigned TOTAL_W = CHUNK_W + 2;

  logic [CHUNKS-1:0][TOTAL_W-1:0] chunk_total;

  for (genvar i = 0; i < CHUNKS; i++) begin : g_chunk
    logic [TOTAL_W-1:0] base_addend;
    logic [TOTAL_W-1:0] outer_addend;
    logic [TOTAL_W-1:0] middle_addend;
    logic [TOTAL_W-1:0] carry_in;
    logic [TOTAL_W-1:0] sum_1;
    logic [TOTAL_W-1:0] carry_1;
    logic [TOTAL_W-1:0] sum_2;
    logic [TOTAL_W-1:0] carry_2;
    logic               unused_carry;

    assign base_addend = TOTAL_W'(clear_q[i] ? '0 : chunk_q[i]);
    assign outer_addend = TOTAL_W'(outer_q[i*CHUNK_W+:CHUNK_W]);
    assign middle_addend = TOTAL_W'(middle_q[i*CHUNK_W+:CHUNK_W]);
    assign carry_in = (i == 0 || clear_q[i]) ? '0 : TOTAL_W'(carry_q[(i+CHUNKS-1)%CHUNKS]);

    assign sum_1 = base_addend ^ outer_addend ^ middle_addend;
    assign carry_1 = ((base_addend & outer_addend) | (base_addend & middle_addend)
        | (outer_addend & middle_addend)) << 1;
    assign sum_2 = sum_1 ^ carry_1 ^ carry_in;
    assign carry_2 = ((sum_1 & carry_1) | (sum_1 & carry_in) | (carry_1 & carry_in)) << 1;

    mbt_prefix_add #(
        .WIDTH(TOTAL_W)
    ) u_add (
        .a_i    (sum_2),
        .b_i    (carry_2),
        .carry_i(1'b0),
        .sum_o  (chunk_total[i]),
        .carry_o(unused_carry)
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_q <= '0;
      carry_q <= '0;
    end else begin
      for (int i = 0; i < CHUNKS; i++) begin
        chunk_q[i] <= chunk_total[i][CHUNK_W-1:0];
        carry_q[i] <= (i == CHUNKS - 1) ? 2'd0 : chunk_total[i][CHUNK_W+1:CHUNK_W];
      end
    end
  end

  logic signed [OUT_W-1:0] exact;

  assign exact = OUT_W'(chunk_q);

  // Scale in two steps, the fine left shift first so that no bit is lost
  // before the coarse shift floors the result
  logic signed [OUT_W-1:0] fine_q;
  logic signed [      6:0] coarse_q;
  logic signed [OUT_W-1:0] product_hold_q;

  always_ff @(posedge clk_i) begin
    if (step_q == 4'(LAST_STEP - 2)) begin
      fine_q <= exact <<< shift_q[2:0];
      coarse_q <= shift_q >>> 3;
      product_hold_q <= exact;
    end
    if (step_q == 4'(LAST_STEP - 1)) begin
      result_o <= coarse_q[6] ? fine_q >>> ($unsigned(
          -coarse_q
      ) * 8) : fine_q <<< ($unsigned(
          coarse_q
      ) * 8);
      product_o <= product_hold_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= busy_q && step_q == 4'(LAST_STEP - 1);
    end
  end

  `MBT_ASSERT(no_start_while_busy_a, !(start_i && busy_q), clk_i, rst_ni)
  `MBT_ASSERT(settled_at_read_a, busy_q && step_q == 4'(LAST_STEP - 2) |-> carry_q == '0, clk_i,
              rst_ni)

endmodule
