// Pipelined multiply-accumulate for the decimation engines. PRODUCTS products
// of 18 x 25 bits per valid clock are reduced to carry-save form and added
// into one 48-bit accumulator that stays in carry-save form, so neither stage
// holds a carry chain. After the last product the sum is resolved in two
// 24-bit chunks and leaves four clocks after that product. With INTERLEAVE
// above one, that many sums are built in turn in a ring.
module mbt_decim_mac #(
    parameter  int unsigned PRODUCTS   = 1,
    parameter  int unsigned INTERLEAVE = 1,
    localparam int unsigned DATA_W     = 25
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      flush_i,
    input  logic                                      valid_i,
    input  logic                                      first_i,
    input  logic                                      last_i,
    input  mbt_pkg::coef_t [PRODUCTS-1:0]             coef_i,
    input  logic           [PRODUCTS-1:0][DATA_W-1:0] data_i,
    output logic                                      valid_o,
    output logic signed    [        47:0]             sum_o
);

  `include "mbt_assert.svh"

  localparam int unsigned ACC_W = 48;
  localparam int unsigned CHUNK_W = ACC_W / 2;
  localparam int unsigned COEF_W = $bits(mbt_pkg::coef_t);
  localparam int unsigned DATA_ROWS = COEF_W;
  localparam int unsigned FIX_ROWS = 2 * PRODUCTS;
  localparam int unsigned ACC_ROWS = 2 * PRODUCTS + 4;

  typedef logic [ACC_W-1:0] word_t;

  typedef struct packed {
    word_t sum_word;
    word_t carry_word;
  } redundant_t;

  // Partial products
  // The data sign bit is flipped, which makes every row a plain unsigned
  // copy, and the row of coefficient bit 17 is negated. A correction that
  // depends on the coefficient alone restores the signed product:
  // c * d = sum(rows) - c * 2^24 + c[17] (mod 2^48). This keeps the data
  // sign bit off the wide sign extension, whose fan-out set the clock.
  word_t [PRODUCTS-1:0][DATA_ROWS-1:0] rows;
  word_t [FIX_ROWS-1:0]                fix_rows;

  always_comb begin
    for (int p = 0; p < PRODUCTS; p++) begin
      for (int j = 0; j < COEF_W - 1; j++) begin
        rows[p][j] = coef_i[p][j] ? word_t'({~data_i[p][DATA_W-1], data_i[p][DATA_W-2:0]}) << j
            : '0;
      end
      rows[p][COEF_W-1] = coef_i[p][COEF_W-1] ?
          ~(word_t'({~data_i[p][DATA_W-1], data_i[p][DATA_W-2:0]}) << (COEF_W - 1)) : '0;
      fix_rows[2*p] = {~word_t'($signed(coef_i[p]))} << (DATA_W - 1);
      fix_rows[2*p+1] = (word_t'(1) << (DATA_W - 1)) | word_t'(coef_i[p][COEF_W-1]);
    end
  end

  // Product stage
  redundant_t [PRODUCTS-1:0] product;
  redundant_t [PRODUCTS-1:0] product_q;
  redundant_t                fix;
  redundant_t                fix_q;
  logic                      product_valid_q;
  logic                      product_first_q;
  logic                      product_last_q;

  for (genvar p = 0; p < PRODUCTS; p++) begin : g_product
    mbt_carry_save_tree #(
        .ROWS (DATA_ROWS),
        .WIDTH(ACC_W)
    ) u_tree (
        .rows_i (rows[p]),
        .sum_o  (product[p].sum_word),
        .carry_o(product[p].carry_word)
    );
  end

  mbt_carry_save_tree #(
      .ROWS (FIX_ROWS),
      .WIDTH(ACC_W)
  ) u_fix_tree (
      .rows_i (fix_rows),
      .sum_o  (fix.sum_word),
      .carry_o(fix.carry_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      product_first_q <= 1'b0;
      product_last_q  <= 1'b0;
      product_q       <= '0;
      fix_q           <= '0;
    end else begin
      product_valid_q <= valid_i && !flush_i;
      product_first_q <= first_i;
      product_last_q  <= last_i;
      if (valid_i) begin
        product_q <= product;
        fix_q     <= fix;
      end
    end
  end

  // Accumulator ring
  redundant_t ring_q      [INTERLEAVE];
  redundant_t previous;
  redundant_t next;
  logic       acc_valid_q;
  logic       acc_last_q;

  assign previous = product_first_q ? '0 : ring_q[INTERLEAVE-1];

  mbt_carry_save_tree #(
      .ROWS (ACC_ROWS),
      .WIDTH(ACC_W)
  ) u_acc_tree (
      .rows_i ({product_q, fix_q, previous}),
      .sum_o  (next.sum_word),
      .carry_o(next.carry_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < INTERLEAVE; i++) begin
        ring_q[i] <= '0;
      end
      acc_valid_q <= 1'b0;
      acc_last_q  <= 1'b0;
    end else begin
      acc_valid_q <= product_valid_q && !flush_i;
      acc_last_q  <= product_last_q;
      if (product_valid_q) begin
        ring_q[0] <= next;
        for (int i = 1; i < INTERLEAVE; i++) begin
          ring_q[i] <= ring_q[i-1];
        end
      end
    end
  end

  // Lower chunk
  logic               low_valid_q;
  logic [CHUNK_W-1:0] low_q;
  logic               low_carry_q;
  logic [CHUNK_W-1:0] high_sum_q;
  logic [CHUNK_W-1:0] high_carry_q;
  logic [  CHUNK_W:0] low_total;

  mbt_prefix_add #(
      .WIDTH(CHUNK_W)
  ) u_low_add (
      .a_i    (ring_q[0].sum_word[CHUNK_W-1:0]),
      .b_i    (ring_q[0].carry_word[CHUNK_W-1:0]),
      .carry_i(1'b0),
      .sum_o  (low_total[CHUNK_W-1:0]),
      .carry_o(low_total[CHUNK_W])
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q  <= 1'b0;
      low_q        <= '0;
      low_carry_q  <= 1'b0;
      high_sum_q   <= '0;
      high_carry_q <= '0;
    end else begin
      low_valid_q <= acc_valid_q && acc_last_q && !flush_i;
      if (acc_valid_q && acc_last_q) begin
        low_q        <= low_total[CHUNK_W-1:0];
        low_carry_q  <= low_total[CHUNK_W];
        high_sum_q   <= ring_q[0].sum_word[ACC_W-1:CHUNK_W];
        high_carry_q <= ring_q[0].carry_word[ACC_W-1:CHUNK_W];
      end
    end
  end

  // Upper chunk
  // Both carries from the lower chunk are added ahead and the carry only
  // selects, because a carry-in can be built to ripple across the whole add.
  logic [CHUNK_W-1:0] high_total;
  logic [CHUNK_W-1:0] high_plain;
  logic [CHUNK_W-1:0] high_carried;
  logic               unused_high_plain_carry;
  logic               unused_high_carried_carry;

  mbt_prefix_add #(
      .WIDTH(CHUNK_W)
  ) u_high_add (
      .a_i    (high_sum_q),
      .b_i    (high_carry_q),
      .carry_i(1'b0),
      .sum_o  (high_plain),
      .carry_o(unused_high_plain_carry)
  );

  mbt_prefix_add #(
      .WIDTH(CHUNK_W)
  ) u_high_carried_add (
      .a_i    (high_sum_q),
      .b_i    (high_carry_q),
      .carry_i(1'b1),
      .sum_o  (high_carried),
      .carry_o(unused_high_carried_carry)
  );

  assign high_total = low_carry_q ? high_carried : high_plain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      sum_o   <= '0;
    end else begin
      valid_o <= low_valid_q && !flush_i;
      if (low_valid_q) begin
        sum_o <= {high_total, low_q};
      end
    end
  end

  // Checks
  // A behavioural accumulator follows the ring and must match every sum,
  // which also shows that no sum leaves the 48-bit range.
`ifndef SYNTHESIS
  longint reference_product;
  longint reference_product_q;
  longint reference_ring_q    [INTERLEAVE];
  longint reference_low_q;
  longint reference_q;

  always_comb begin
    reference_product = 0;
    for (int p = 0; p < PRODUCTS; p++) begin
      reference_product += longint'($signed(data_i[p])) * longint'($signed(coef_i[p]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reference_product_q <= 0;
      for (int i = 0; i < INTERLEAVE; i++) begin
        reference_ring_q[i] <= 0;
      end
      reference_low_q <= 0;
      reference_q     <= 0;
    end else begin
      if (valid_i) begin
        reference_product_q <= reference_product;
      end
      if (product_valid_q) begin
        reference_ring_q[0] <= reference_product_q
            + (product_first_q ? 0 : reference_ring_q[INTERLEAVE-1]);
        for (int i = 1; i < INTERLEAVE; i++) begin
          reference_ring_q[i] <= reference_ring_q[i-1];
        end
      end
      reference_low_q <= reference_ring_q[0];
      reference_q     <= reference_low_q;
    end
  end

  `MBT_ASSERT(mac_sum_exact_a, valid_o |-> (longint'(sum_o) == reference_q), clk_i, rst_ni)
  `MBT_ASSERT(
      mac_sum_range_a,
      valid_o |-> (reference_q < (64'sd1 <<< (ACC_W - 1))) && (reference_q >= -(64'sd1 <<< (ACC_W - 1))),
      clk_i, rst_ni)
`endif
  `MBT_ASSERT_KNOWN(mac_valid_known_a, valid_o, clk_i, rst_ni)

endmodule
